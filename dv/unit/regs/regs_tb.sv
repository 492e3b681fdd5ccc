// Unit testbench of the register block
module regs_tb;

  import regs_tb_pkg::*;

  localparam time ClockPeriod = 2.5ns;
  localparam int unsigned WatchdogCycles = 200000;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = ~clk;
  end

  regs_tb_if #(.Cfg(Cfg)) bus (.clk(clk));

  hyd_regs #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .apb_req_i     (bus.apb_req),
      .apb_rsp_o     (bus.apb_rsp),
      .reg_cfg_o     (bus.reg_cfg),
      .slice_status_i(bus.slice_status),
      .mem_err_i     (bus.mem_err),
      .idle_i        (bus.idle),
      .power_fail_i  (bus.power_fail),
      .flush_done_o  (bus.flush_done),
      .irq_o         (bus.irq)
  );

  hyd_regs_counter #(
      .Width   (4),
      .IncWidth(3)
  ) u_small_counter (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .clear_i(bus.sat_clear),
      .inc_i  (bus.sat_inc),
      .count_o(bus.sat_count)
  );

  // Watchdog: a hang is a failure
  int unsigned cycle_count;

  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (cycle_count > WatchdogCycles)
      $fatal(1, "FAIL regs_tb: watchdog after %0d cycles", cycle_count);
  end

  initial begin
    reg_table regmap;
    regs_test test;
    string path;
    cycle_count = 0;
    rst_n = 1'b0;
    if (!$value$plusargs("TABLE=%s", path)) path = "rtl/regs/hyd_regs.csv";
    regmap = new();
    if (!regmap.load(path)) $fatal(1, "FAIL regs_tb: no register regmap");
    test = new(bus, regmap);
    test.quiet();
    test.apb.idle_bus();
    bus.sat_clear = 1'b0;
    bus.sat_inc   = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    test.run();
    $display("%0d passed, %0d failed", test.passed, test.failed);
    if (test.failed != 0) $fatal(1, "FAIL regs_tb");
    $finish;
  end

endmodule
