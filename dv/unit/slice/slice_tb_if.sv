// Signals between the slice unit testbench and one slice
interface hyd_slice_tb_if (
    input logic clk
);
  import hyd_pkg::*;

  logic rst_n;
  hyd_reg_cfg_t reg_cfg;
  logic [MaxReqPorts-1:0] req_valid;
  hyd_line_req_t [MaxReqPorts-1:0] req;
  logic [MaxReqPorts-1:0][BanksPerSlice-1:0][NumReqKinds-1:0] credit;
  logic [MaxReqPorts-1:0] rd_valid;
  hyd_rd_line_t [MaxReqPorts-1:0] rd_line;
  logic [MaxReqPorts-1:0] rd_ready;
  logic [MaxReqPorts-1:0] ack_valid;
  hyd_wr_ack_t [MaxReqPorts-1:0] ack;
  logic fill_req_valid;
  hyd_fill_req_t fill_req;
  logic fill_req_ready;
  logic fill_beat_valid;
  hyd_fill_beat_t fill_beat;
  logic wb_valid;
  hyd_wb_req_t wb;
  logic wb_ready;
  logic wb_done_valid;
  hyd_wb_done_t wb_done;
  hyd_slice_status_t status;
  logic power_fail;
  logic [NumEvents-1:0] events;
endinterface
