// Cover points of a memory port

module hyd_cover_mem
  import hyd_pkg::*;
#(
    parameter int unsigned NumClients = 1
) (
    input logic clk_i,
    input logic rst_ni,
    input hyd_mem_axi_req_t axi_req_i,
    input hyd_mem_axi_rsp_t axi_rsp_i,
    input logic [NumClients-1:0] fill_req_valid_i,
    input logic [NumClients-1:0] wb_valid_i,
    input logic tracker_full_i,
    input logic fill_held_i
);
  logic w_take;
  logic r_take;
  logic b_take;

  assign w_take = axi_req_i.w_valid && axi_rsp_i.w_ready;
  assign r_take = axi_rsp_i.r_valid && axi_req_i.r_ready;
  assign b_take = axi_rsp_i.b_valid && axi_req_i.b_ready;

  // Error responses, by direction
  typedef enum logic [2:0] {
    NoError,
    FillSlverr,
    FillDecerr,
    WriteSlverr,
    WriteDecerr
  } mem_error_e;

  mem_error_e fill_error;
  mem_error_e write_error;

  always_comb begin
    fill_error  = NoError;
    write_error = NoError;
    if (r_take && axi_rsp_i.r.resp == RespSlverr) fill_error = FillSlverr;
    if (r_take && axi_rsp_i.r.resp == RespDecerr) fill_error = FillDecerr;
    if (b_take && axi_rsp_i.b.resp == RespSlverr) write_error = WriteSlverr;
    if (b_take && axi_rsp_i.b.resp == RespDecerr) write_error = WriteDecerr;
  end

  // verilog_format: off
  covergroup mem_error_cg @(posedge clk_i);
    mem_error_fill: coverpoint fill_error iff (rst_ni) {
      bins slverr = {FillSlverr};
      bins decerr = {FillDecerr};
    }
    mem_error_write: coverpoint write_error iff (rst_ni) {
      bins slverr = {WriteSlverr};
      bins decerr = {WriteDecerr};
    }
  endgroup
  // verilog_format: on

  mem_error_cg mem_error_cov = new();

  default clocking @(posedge clk_i);
  endclocking

  // verilog_format: off
  default disable iff (!rst_ni);

  tracker_full: cover property (tracker_full_i);
  fill_held_by_tracker: cover property (fill_held_i);
  fill_error_partial_write: cover property (w_take && axi_req_i.w.strb != '1);
  poison_wuser: cover property (w_take && axi_req_i.w.user != '0);
  poison_ruser: cover property (r_take && axi_rsp_i.r.user != '0);

  if (NumClients > 1) begin : gen_shared
    edge_arbitration: cover property ((&fill_req_valid_i) || (&wb_valid_i) ||
                                      (fill_req_valid_i[0] && wb_valid_i[1]) ||
                                      (fill_req_valid_i[1] && wb_valid_i[0]));
  end
  // verilog_format: on
endmodule

bind hyd_mem_port hyd_cover_mem #(
    .NumClients(NumClients)
) u_cover (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .axi_req_i       (axi_req_o),
    .axi_rsp_i       (axi_rsp_i),
    .fill_req_valid_i(fill_req_valid_i),
    .wb_valid_i      (wb_valid_i),
    .tracker_full_i  (tracker_full_q),
    .fill_held_i     (u_fill.compare_valid && u_fill.compare_waits)
);
