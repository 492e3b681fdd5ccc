// Unit testbench of the partition counters, dirty vector, way choice and maintenance sequencer
`timescale 1ns / 1ps
module throttle_tb;

  import throttle_tb_pkg::*;

  localparam int NumBenches = 7;

  logic clk;
  logic start;
  logic [NumBenches-1:0] done;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  part_counters_bench #(
      .Cfg (hyd_pkg::HydArrayCfg),
      .Name("part_counters_array")
  ) u_counters_array (
      .clk_i  (clk),
      .start_i(start),
      .done_o (done[0])
  );

  part_counters_bench #(
      .Cfg (hyd_pkg::HydEdgeCfg),
      .Name("part_counters_edge")
  ) u_counters_edge (
      .clk_i  (clk),
      .start_i(start),
      .done_o (done[1])
  );

  dirty_vec_bench #(
      .Cfg (hyd_pkg::HydArrayCfg),
      .Name("dirty_vec_array")
  ) u_dirty_vec_array (
      .clk_i  (clk),
      .start_i(start),
      .done_o (done[2])
  );

  dirty_vec_bench #(
      .Cfg (hyd_pkg::HydReducedCfg),
      .Name("dirty_vec_reduced")
  ) u_dirty_vec_reduced (
      .clk_i  (clk),
      .start_i(start),
      .done_o (done[3])
  );

  way_alloc_bench #(
      .Cfg (hyd_pkg::HydArrayCfg),
      .Name("way_alloc_array")
  ) u_way_alloc_array (
      .clk_i  (clk),
      .start_i(start),
      .done_o (done[4])
  );

  way_alloc_bench #(
      .Cfg (hyd_pkg::HydReducedCfg),
      .Name("way_alloc_reduced")
  ) u_way_alloc_reduced (
      .clk_i  (clk),
      .start_i(start),
      .done_o (done[5])
  );

  maint_ctrl_bench #(
      .Name("maint_ctrl")
  ) u_maint_ctrl (
      .clk_i  (clk),
      .start_i(start),
      .done_o (done[6])
  );

  // A bench that stops making progress fails the run
  initial begin
    #5ms;
    $fatal(1, "throttle_tb: time-out, %0d benches finished", $countones(done));
  end

  initial begin
    start = 1'b0;
    #20 start = 1'b1;
    wait (&done);
    #10;
    $display("%0d passed, %0d failed", tb_results::passed, tb_results::failed);
    if (tb_results::failed != 0) $fatal(1, "throttle_tb: %0d tests failed", tb_results::failed);
    $finish;
  end

endmodule
