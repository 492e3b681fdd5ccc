// Signals around one requester port in its unit testbench
interface port_if #(
    parameter int unsigned NumSlices = 4
) (
    input logic clk_i
);
  logic rst_ni;
  hyd_pkg::hyd_req_axi_req_t axi_req;
  hyd_pkg::hyd_req_axi_rsp_t axi_rsp;
  hyd_pkg::hyd_reg_cfg_t reg_cfg;
  logic accept;
  logic line_req_valid;
  hyd_pkg::hyd_line_req_t line_req;
  logic [NumSlices-1:0][hyd_pkg::BanksPerSlice-1:0][hyd_pkg::NumReqKinds-1:0] credit;
  logic rd_line_valid;
  hyd_pkg::hyd_rd_line_t rd_line;
  logic [NumSlices-1:0] ack_valid;
  hyd_pkg::hyd_wr_ack_t [NumSlices-1:0] ack;
  logic idle;
endinterface
