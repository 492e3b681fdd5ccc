// Testbench interfaces of the cache top

interface hyd_req_if (
    input logic clk_i
);
  hyd_pkg::hyd_req_axi_req_t req;
  hyd_pkg::hyd_req_axi_rsp_t rsp;
endinterface

interface hyd_mem_if (
    input logic clk_i
);
  hyd_pkg::hyd_mem_axi_req_t req;
  hyd_pkg::hyd_mem_axi_rsp_t rsp;
endinterface

interface hyd_apb_if (
    input logic clk_i
);
  hyd_pkg::hyd_apb_req_t req;
  hyd_pkg::hyd_apb_rsp_t rsp;
endinterface

interface hyd_ctrl_if (
    input logic clk_i
);
  logic rst_n;
  logic power_fail;
  logic [hyd_pkg::NumEvents-1:0] event_pulse;
  logic flush_done;
  logic irq;
endinterface
