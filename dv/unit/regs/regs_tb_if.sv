// Signals between the register block and its testbench
interface regs_tb_if #(
    parameter hyd_pkg::hyd_cfg_t Cfg = hyd_pkg::HydArrayCfg
) (
    input logic clk
);

  hyd_pkg::hyd_apb_req_t apb_req;
  hyd_pkg::hyd_apb_rsp_t apb_rsp;
  hyd_pkg::hyd_reg_cfg_t reg_cfg;
  hyd_pkg::hyd_slice_status_t [Cfg.NumSlices-1:0] slice_status;
  hyd_pkg::hyd_err_event_t [Cfg.NumMemPorts-1:0] mem_err;
  logic idle;
  logic power_fail;
  logic flush_done;
  logic irq;

  // Small counter for the saturation check
  logic sat_clear;
  logic [2:0] sat_inc;
  logic [3:0] sat_count;

endinterface
