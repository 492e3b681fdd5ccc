// Cover points of a requester port, from its AXI side, credits, reorder buffer
// and same-ID parking

module hyd_cover_port
  import hyd_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input hyd_req_axi_req_t axi_req_i,
    input hyd_req_axi_rsp_t axi_rsp_i,
    input logic rob_free_valid_i,
    input logic rd_wait_credit_i,
    input logic wr_wait_credit_i
);

  logic ar_take;
  logic aw_take;
  logic r_take;
  logic r_open_q;
  logic [ReqIdWidth-1:0] r_id_q;

  assign ar_take = axi_req_i.ar_valid && axi_rsp_i.ar_ready;
  assign aw_take = axi_req_i.aw_valid && axi_rsp_i.aw_ready;
  assign r_take  = axi_rsp_i.r_valid && axi_req_i.r_ready;

  // Burst whose last R beat is still to come
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_open_q <= 1'b0;
      r_id_q   <= '0;
    end else if (r_take) begin
      r_open_q <= !axi_rsp_i.r.last;
      r_id_q   <= axi_rsp_i.r.id;
    end
  end

  typedef enum logic [1:0] {
    NoWait,
    ReadWait,
    WriteWait
  } credit_wait_e;

  credit_wait_e credit_wait;

  assign credit_wait = rd_wait_credit_i ? ReadWait : (wr_wait_credit_i ? WriteWait : NoWait);

  // verilog_format: off
  covergroup credit_cg @(posedge clk_i);
    credits_exhausted: coverpoint credit_wait iff (rst_ni) {
      bins read = {ReadWait};
      bins write = {WriteWait};
    }
  endgroup
  // verilog_format: on

  credit_cg credit_cov = new();

  default clocking @(posedge clk_i);
  endclocking

  // verilog_format: off
  default disable iff (!rst_ni);

  rob_full: cover property (axi_req_i.ar_valid && !axi_rsp_i.ar_ready && !rob_free_valid_i);
  wrap_mid_line: cover property ((ar_take && axi_req_i.ar.burst == BurstWrap &&
                                  axi_req_i.ar.addr[LineOffsetWidth-1:0] != '0) ||
                                 (aw_take && axi_req_i.aw.burst == BurstWrap &&
                                  axi_req_i.aw.addr[LineOffsetWidth-1:0] != '0));
  r_interleave: cover property (r_take && r_open_q && axi_rsp_i.r.id != r_id_q);
  // verilog_format: on
endmodule

module hyd_cover_port_park (
    input logic clk_i,
    input logic rst_ni,
    input logic alloc_i,
    input logic park_i,
    input logic unpark_valid_i,
    input logic unpark_take_i
);
  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  park_same_id: cover property (alloc_i && park_i);
  park_release: cover property (unpark_valid_i && unpark_take_i);
endmodule

bind hyd_port hyd_cover_port u_cover (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .axi_req_i       (axi_req_i),
    .axi_rsp_i       (axi_rsp_o),
    .rob_free_valid_i(rob_free_valid),
    .rd_wait_credit_i((u_ar.slot_valid_q & ~u_ar.slot_ready) != '0),
    .wr_wait_credit_i(wr_req_valid && !wr_credit_ok)
);

bind hyd_port_park hyd_cover_port_park u_cover (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .alloc_i       (alloc_i),
    .park_i        (park_o),
    .unpark_valid_i(unpark_valid_o),
    .unpark_take_i (unpark_take_i)
);
