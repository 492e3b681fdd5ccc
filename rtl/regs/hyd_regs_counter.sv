// Saturating event counter with clear
module hyd_regs_counter #(
    parameter int unsigned Width = 32,
    parameter int unsigned IncWidth = 3
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                clear_i,
    input  logic [IncWidth-1:0] inc_i,
    output logic [   Width-1:0] count_o
);

  logic [Width-1:0] count_q;
  logic [  Width:0] sum;

  assign sum = {1'b0, count_q} + (Width + 1)'(inc_i);

  // Events of the clearing cycle are kept, so none is lost
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (clear_i) begin
      count_q <= Width'(inc_i);
    end else if (sum[Width]) begin
      count_q <= '1;
    end else begin
      count_q <= sum[Width-1:0];
    end
  end

  assign count_o = count_q;

`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_saturated_stays :
  assert property (count_q == '1 && !clear_i |=> count_q == '1);
`endif

endmodule
