// Unit testbench of the sub-banked tag and data arrays, at full size and reduced
`timescale 1ns / 1ps
module arrays_tb;

  localparam int NumBenches = 4;

  logic clk;
  logic start;
  logic [NumBenches-1:0] done;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  data_sub_bank_bench #(
      .Cfg (hyd_pkg::HydArrayCfg),
      .Name("data_sub_banks_array")
  ) u_data_array (
      .clk_i  (clk),
      .start_i(start),
      .done_o (done[0])
  );

  data_sub_bank_bench #(
      .Cfg (hyd_pkg::HydReducedCfg),
      .Name("data_sub_banks_reduced")
  ) u_data_reduced (
      .clk_i  (clk),
      .start_i(start),
      .done_o (done[1])
  );

  tag_sub_bank_bench #(
      .Cfg (hyd_pkg::HydEdgeCfg),
      .Name("tag_sub_banks_edge")
  ) u_tag_edge (
      .clk_i  (clk),
      .start_i(start),
      .done_o (done[2])
  );

  tag_sub_bank_bench #(
      .Cfg (hyd_pkg::HydReducedCfg),
      .Name("tag_sub_banks_reduced")
  ) u_tag_reduced (
      .clk_i  (clk),
      .start_i(start),
      .done_o (done[3])
  );

  // A bench that stops making progress fails the run
  initial begin
    #1ms;
    $fatal(1, "arrays_tb: time-out, %0d benches finished", $countones(done));
  end

  initial begin
    start = 1'b0;
    #20 start = 1'b1;
    wait (&done);
    #10;
    $display("%0d passed, %0d failed", arrays_tb_pkg::passed, arrays_tb_pkg::failed);
    if (arrays_tb_pkg::failed != 0) $fatal(1, "arrays_tb: %0d tests failed", arrays_tb_pkg::failed);
    $finish;
  end

endmodule
