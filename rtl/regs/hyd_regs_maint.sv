// Maintenance busy and done tracking, flush_done and the power-fail record
module hyd_regs_maint #(
    parameter hyd_pkg::hyd_cfg_t Cfg = hyd_pkg::HydArrayCfg
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     start_i,
    input  logic [Cfg.NumSlices-1:0] maint_done_i,
    input  logic [Cfg.NumSlices-1:0] flush_done_i,
    input  logic                     power_fail_i,
    output logic                     busy_o,
    output logic                     done_o,
    output logic                     finish_o,
    output logic                     flush_done_o,
    output logic                     flush_rise_o,
    output logic                     power_fail_o,
    output logic                     power_fail_rise_o
);

  // The slices see start two registers later and may show the previous
  // operation's done levels until then, so both levels are ignored this long.
  localparam int unsigned BlankCycles = 4;
  localparam int unsigned BlankWidth = $clog2(BlankCycles + 1);

  logic busy_q;
  logic done_q;
  logic flush_done_q;
  logic power_fail_q;
  logic [BlankWidth-1:0] blank_q;
  logic [Cfg.NumSlices-1:0] slice_done_q;
  logic flush_done_d;

  assign finish_o = busy_q && (&slice_done_q);
  assign flush_done_d = !start_i && (blank_q == '0) && (&flush_done_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      done_q <= 1'b0;
      flush_done_q <= 1'b0;
      power_fail_q <= 1'b0;
      blank_q <= '0;
      slice_done_q <= '0;
    end else begin
      flush_done_q <= flush_done_d;
      power_fail_q <= power_fail_q || power_fail_i;
      if (start_i) begin
        busy_q <= 1'b1;
        done_q <= 1'b0;
        blank_q <= BlankWidth'(BlankCycles);
        slice_done_q <= '0;
      end else begin
        if (blank_q != '0) begin
          blank_q <= blank_q - 1'b1;
        end
        if (blank_q == '0) begin
          slice_done_q <= slice_done_q | maint_done_i;
        end
        if (finish_o) begin
          busy_q <= 1'b0;
          done_q <= 1'b1;
        end
      end
    end
  end

  assign busy_o = busy_q;
  assign done_o = done_q;
  assign flush_done_o = flush_done_q;
  assign flush_rise_o = flush_done_d && !flush_done_q;
  assign power_fail_o = power_fail_q;
  assign power_fail_rise_o = power_fail_i && !power_fail_q;

`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_no_start_while_busy :
  assert property (start_i |-> !busy_q);
  a_done_not_busy :
  assert property (done_q |-> !busy_q);
  a_power_fail_sticky :
  assert property (power_fail_q |=> power_fail_q);
`endif

endmodule
