// Control outputs of the netlist, started from X, after reset

module hyd_gate_xreset_tb;
  timeunit 1ns; timeprecision 1ps;

  import hyd_pkg::*;

  localparam hyd_cfg_t Cfg = HydReducedCfg;
  localparam int unsigned NumReq = Cfg.NumReqPorts;
  localparam int unsigned NumMem = Cfg.NumMemPorts;
  localparam int unsigned ResetCycles = 16;

  // Longer than the tag clear of the reduced build, so the checks span its end
  localparam int unsigned CheckCycles = 2000;

  logic clk;
  logic rst_n;
  logic power_fail;
  hyd_req_axi_req_t req_axi_req[NumReq];
  hyd_req_axi_rsp_t req_axi_rsp[NumReq];
  hyd_mem_axi_req_t mem_axi_req[NumMem];
  hyd_mem_axi_rsp_t mem_axi_rsp[NumMem];
  hyd_apb_req_t apb_req;
  hyd_apb_rsp_t apb_rsp;
  logic [NumEvents-1:0] event_pulse;
  logic flush_done;
  logic irq;

  initial clk = 1'b0;
  always #1.25 clk = ~clk;

  hyd_gate_top #(
      .Cfg(Cfg)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .req_axi_req_i(req_axi_req),
      .req_axi_rsp_o(req_axi_rsp),
      .mem_axi_req_o(mem_axi_req),
      .mem_axi_rsp_i(mem_axi_rsp),
      .apb_req_i    (apb_req),
      .apb_rsp_o    (apb_rsp),
      .power_fail_i (power_fail),
      .event_o      (event_pulse),
      .flush_done_o (flush_done),
      .irq_o        (irq)
  );

  // Control outputs by name
  typedef struct {
    string name;
    logic  value;
  } control_t;

  function automatic void sample (ref control_t controls[$]);
    controls.delete();
    for (int p = 0; p < NumReq; p++) begin
      controls.push_back('{$sformatf("req_axi_rsp_o[%0d].aw_ready", p), req_axi_rsp[p].aw_ready});
      controls.push_back('{$sformatf("req_axi_rsp_o[%0d].w_ready", p), req_axi_rsp[p].w_ready});
      controls.push_back('{$sformatf("req_axi_rsp_o[%0d].ar_ready", p), req_axi_rsp[p].ar_ready});
      controls.push_back('{$sformatf("req_axi_rsp_o[%0d].b_valid", p), req_axi_rsp[p].b_valid});
      controls.push_back('{$sformatf("req_axi_rsp_o[%0d].r_valid", p), req_axi_rsp[p].r_valid});
    end
    for (int m = 0; m < NumMem; m++) begin
      controls.push_back('{$sformatf("mem_axi_req_o[%0d].aw_valid", m), mem_axi_req[m].aw_valid});
      controls.push_back('{$sformatf("mem_axi_req_o[%0d].w_valid", m), mem_axi_req[m].w_valid});
      controls.push_back('{$sformatf("mem_axi_req_o[%0d].ar_valid", m), mem_axi_req[m].ar_valid});
      controls.push_back('{$sformatf("mem_axi_req_o[%0d].b_ready", m), mem_axi_req[m].b_ready});
      controls.push_back('{$sformatf("mem_axi_req_o[%0d].r_ready", m), mem_axi_req[m].r_ready});
    end
    controls.push_back('{"apb_rsp_o.pready", apb_rsp.pready});
    controls.push_back('{"apb_rsp_o.pslverr", apb_rsp.pslverr});
    for (int e = 0; e < NumEvents; e++) begin
      controls.push_back('{$sformatf("event_o[%0d]", e), event_pulse[e]});
    end
    controls.push_back('{"flush_done_o", flush_done});
    controls.push_back('{"irq_o", irq});
  endfunction

  // Inputs are known and idle from time zero; nothing else is set
  initial begin
    rst_n = 1'b0;
    power_fail = 1'b0;
    apb_req = '0;
    for (int p = 0; p < NumReq; p++) req_axi_req[p] = '0;
    for (int m = 0; m < NumMem; m++) mem_axi_rsp[m] = '0;
  end

  initial begin : main
    control_t controls[$];
    int unsigned first_bad[string];
    int unsigned bad_cycles[string];
    int unsigned failures;

    repeat (ResetCycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    $display("INFO reset released at %0t", $time);

    for (int cycle = 0; cycle < CheckCycles; cycle++) begin
      @(negedge clk);
      sample (controls);
      foreach (controls[i]) begin
        if ($isunknown(controls[i].value)) begin
          if (!bad_cycles.exists(controls[i].name)) begin
            first_bad[controls[i].name]  = cycle;
            bad_cycles[controls[i].name] = 0;
            $display("ERROR cycle %0d after reset: %s is %b", cycle, controls[i].name,
                     controls[i].value);
          end
          bad_cycles[controls[i].name]++;
        end
      end
    end

    failures = bad_cycles.num();
    foreach (bad_cycles[name]) begin
      $display("FAIL %s unknown in %0d of %0d cycles, first %0d cycles after reset", name,
               bad_cycles[name], CheckCycles, first_bad[name]);
    end
    if (failures == 0) begin
      $display("INFO %0d control outputs known in each of %0d cycles after reset", controls.size(),
               CheckCycles);
      $display("PASS gate_xreset");
    end else begin
      $error("%0d control outputs unknown after reset", failures);
    end
    $finish;
  end

endmodule
