// Top-level testbench of the cache

// A gate-level run names its own DUT module
`ifndef HYD_DUT
`ifdef HYD_BUILD_EDGE
`define HYD_DUT hyd_llc_edge
`elsif HYD_BUILD_REDUCED
`define HYD_DUT hyd_llc_reduced
`else
`define HYD_DUT hyd_llc_array
`endif
`endif

module hyd_tb;
  timeunit 1ns; timeprecision 1ps;

  import hyd_pkg::*;
  import hyd_tb_pkg::*;

  logic clk;
  initial clk = 1'b0;
  always #1.25 clk = ~clk;

  hyd_ctrl_if ctrl_if (.clk_i(clk));
  hyd_apb_if apb_if (.clk_i(clk));

  hyd_req_axi_req_t req_axi_req[NumReq];
  hyd_req_axi_rsp_t req_axi_rsp[NumReq];
  hyd_mem_axi_req_t mem_axi_req[NumMem];
  hyd_mem_axi_rsp_t mem_axi_rsp[NumMem];

  virtual hyd_req_if req_vif[NumReq];
  virtual hyd_mem_if mem_vif[NumMem];

  for (genvar p = 0; p < NumReq; p++) begin : g_req
    hyd_req_if req_if (.clk_i(clk));
    assign req_axi_req[p] = req_if.req;
    assign req_if.rsp = req_axi_rsp[p];
    initial req_vif[p] = req_if;
  end

  for (genvar m = 0; m < NumMem; m++) begin : g_mem
    hyd_mem_if mem_if (.clk_i(clk));
    assign mem_axi_rsp[m] = mem_if.rsp;
    assign mem_if.req = mem_axi_req[m];
    initial mem_vif[m] = mem_if;
  end

  `HYD_DUT dut (
      .clk_i(clk),
      .rst_ni(ctrl_if.rst_n),
      .req_axi_req_i(req_axi_req),
      .req_axi_rsp_o(req_axi_rsp),
      .mem_axi_req_o(mem_axi_req),
      .mem_axi_rsp_i(mem_axi_rsp),
      .apb_req_i(apb_if.req),
      .apb_rsp_o(apb_if.rsp),
      .power_fail_i(ctrl_if.power_fail),
      .event_o(ctrl_if.event_pulse),
      .flush_done_o(ctrl_if.flush_done),
      .irq_o(ctrl_if.irq)
  );

  // Reset is asserted from time zero; the test releases it
  initial begin
    ctrl_if.rst_n = 1'b0;
    ctrl_if.power_fail = 1'b0;
    apb_if.req = '0;
  end

  initial begin : main
    hyd_env env;
    hyd_test_base test;
    string name;
    int unsigned seed;
    #0.1;
    if (!$value$plusargs("TEST=%s", name)) name = "smoke";
    if ($value$plusargs("SEED=%d", seed)) $display("INFO seed %0d", seed);
    tb_test_name = name;
    $display("INFO test %s on the %s build", name, BuildName);
    env = new();
    env.ctrl = ctrl_if;
    env.apb.vif = apb_if;
    for (int p = 0; p < NumReq; p++) begin
      env.req[p].vif = req_vif[p];
      env.req[p].vif.req = '0;
    end
    for (int m = 0; m < NumMem; m++) begin
      env.mem[m].vif = mem_vif[m];
      env.mem[m].vif.rsp = '0;
    end
    test = create_test(name, env);
    if (test == null) begin
      $display("FAIL %s unknown test", name);
      $fatal(1, "unknown test %s", name);
    end
    test.run();
  end
endmodule
