// Reduced build for proofs and layout: the array geometry with fewer sets, ways and buffer entries
module hyd_llc_reduced (
    input logic clk_i,
    input logic rst_ni,
    input hyd_pkg::hyd_req_axi_req_t req_axi_req_i[hyd_pkg::HydReducedCfg.NumReqPorts],
    output hyd_pkg::hyd_req_axi_rsp_t req_axi_rsp_o[hyd_pkg::HydReducedCfg.NumReqPorts],
    output hyd_pkg::hyd_mem_axi_req_t mem_axi_req_o[hyd_pkg::HydReducedCfg.NumMemPorts],
    input hyd_pkg::hyd_mem_axi_rsp_t mem_axi_rsp_i[hyd_pkg::HydReducedCfg.NumMemPorts],
    input hyd_pkg::hyd_apb_req_t apb_req_i,
    output hyd_pkg::hyd_apb_rsp_t apb_rsp_o,
    input logic power_fail_i,
    output logic [hyd_pkg::NumEvents-1:0] event_o,
    output logic flush_done_o,
    output logic irq_o
);

  hyd_llc #(
      .Cfg          (hyd_pkg::HydReducedCfg),
      .req_axi_req_t(hyd_pkg::hyd_req_axi_req_t),
      .req_axi_rsp_t(hyd_pkg::hyd_req_axi_rsp_t),
      .mem_axi_req_t(hyd_pkg::hyd_mem_axi_req_t),
      .mem_axi_rsp_t(hyd_pkg::hyd_mem_axi_rsp_t),
      .apb_req_t    (hyd_pkg::hyd_apb_req_t),
      .apb_rsp_t    (hyd_pkg::hyd_apb_rsp_t)
  ) u_llc (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_axi_req_i(req_axi_req_i),
      .req_axi_rsp_o(req_axi_rsp_o),
      .mem_axi_req_o(mem_axi_req_o),
      .mem_axi_rsp_i(mem_axi_rsp_i),
      .apb_req_i    (apb_req_i),
      .apb_rsp_o    (apb_rsp_o),
      .power_fail_i (power_fail_i),
      .event_o      (event_o),
      .flush_done_o (flush_done_o),
      .irq_o        (irq_o)
  );

endmodule
