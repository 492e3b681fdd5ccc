// Typed ports around the synthesized netlist of a build top

// Synthesis writes each array or struct port as one vector, element 0 in the high bits
`ifndef HYD_GATE_NETLIST
`define HYD_GATE_NETLIST hyd_llc_reduced
`endif

module hyd_gate_top #(
    parameter hyd_pkg::hyd_cfg_t Cfg = hyd_pkg::HydReducedCfg
) (
    input logic clk_i,
    input logic rst_ni,
    input hyd_pkg::hyd_req_axi_req_t req_axi_req_i[Cfg.NumReqPorts],
    output hyd_pkg::hyd_req_axi_rsp_t req_axi_rsp_o[Cfg.NumReqPorts],
    output hyd_pkg::hyd_mem_axi_req_t mem_axi_req_o[Cfg.NumMemPorts],
    input hyd_pkg::hyd_mem_axi_rsp_t mem_axi_rsp_i[Cfg.NumMemPorts],
    input hyd_pkg::hyd_apb_req_t apb_req_i,
    output hyd_pkg::hyd_apb_rsp_t apb_rsp_o,
    input logic power_fail_i,
    output logic [hyd_pkg::NumEvents-1:0] event_o,
    output logic flush_done_o,
    output logic irq_o
);

  localparam int unsigned NumReq = Cfg.NumReqPorts;
  localparam int unsigned NumMem = Cfg.NumMemPorts;
  localparam int unsigned ReqWidth = $bits(hyd_pkg::hyd_req_axi_req_t);
  localparam int unsigned RspWidth = $bits(hyd_pkg::hyd_req_axi_rsp_t);
  localparam int unsigned MemReqWidth = $bits(hyd_pkg::hyd_mem_axi_req_t);
  localparam int unsigned MemRspWidth = $bits(hyd_pkg::hyd_mem_axi_rsp_t);

  logic [NumReq*ReqWidth-1:0] req_flat;
  logic [NumReq*RspWidth-1:0] rsp_flat;
  logic [NumMem*MemReqWidth-1:0] mem_req_flat;
  logic [NumMem*MemRspWidth-1:0] mem_rsp_flat;

  for (genvar p = 0; p < NumReq; p++) begin : g_req
    assign req_flat[(NumReq-1-p)*ReqWidth+:ReqWidth] = req_axi_req_i[p];
    assign req_axi_rsp_o[p] = rsp_flat[(NumReq-1-p)*RspWidth+:RspWidth];
  end

  for (genvar m = 0; m < NumMem; m++) begin : g_mem
    assign mem_axi_req_o[m] = mem_req_flat[(NumMem-1-m)*MemReqWidth+:MemReqWidth];
    assign mem_rsp_flat[(NumMem-1-m)*MemRspWidth+:MemRspWidth] = mem_axi_rsp_i[m];
  end

  `HYD_GATE_NETLIST u_netlist (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_axi_req_i(req_flat),
      .req_axi_rsp_o(rsp_flat),
      .mem_axi_req_o(mem_req_flat),
      .mem_axi_rsp_i(mem_rsp_flat),
      .apb_req_i    (apb_req_i),
      .apb_rsp_o    (apb_rsp_o),
      .power_fail_i (power_fail_i),
      .event_o      (event_o),
      .flush_done_o (flush_done_o),
      .irq_o        (irq_o)
  );

endmodule
