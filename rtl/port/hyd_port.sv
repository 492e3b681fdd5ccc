// Requester port front end
//
// The AXI4 slave side splits reads into line pieces with reorder-buffer entries
// and collects writes into whole-line requests, each stamped with the age count
// at its AR or AW handshake. Reads and writes use separate credits per slice
// bank, so neither side waits for the other's buffers. One line request goes
// out per cycle, the read ahead of the write unless the write has been passed
// over 16 cycles in a row. The AXI outputs come from the port's queues, the
// reorder-buffer room flag and accept_i, never from the hash, the slots or the
// credits.
module hyd_port #(
    parameter hyd_pkg::hyd_cfg_t Cfg = hyd_pkg::HydArrayCfg,
    parameter type axi_req_t = hyd_pkg::hyd_req_axi_req_t,
    parameter type axi_rsp_t = hyd_pkg::hyd_req_axi_rsp_t,
    parameter int unsigned PortId = 0
) (
    input logic clk_i,
    input logic rst_ni,
    input axi_req_t axi_req_i,
    output axi_rsp_t axi_rsp_o,
    input hyd_pkg::hyd_reg_cfg_t reg_cfg_i,
    input logic accept_i,
    output logic line_req_valid_o,
    output hyd_pkg::hyd_line_req_t line_req_o,
    input logic [Cfg.NumSlices-1:0][hyd_pkg::BanksPerSlice-1:0][hyd_pkg::NumReqKinds-1:0] credit_i,
    input logic rd_line_valid_i,
    input hyd_pkg::hyd_rd_line_t rd_line_i,
    input logic [Cfg.NumSlices-1:0] ack_valid_i,
    input hyd_pkg::hyd_wr_ack_t [Cfg.NumSlices-1:0] ack_i,
    output logic idle_o
);

  import hyd_pkg::*;

  localparam int unsigned SliceBits = $clog2(Cfg.NumSlices);
  localparam int unsigned RobIdxBits = $clog2(Cfg.RobEntries);
  localparam int unsigned TrackEntries = 32;
  localparam int unsigned TrackIdxBits = $clog2(TrackEntries);
  localparam int unsigned CreditWidth = $clog2(Cfg.ReqBufDepth + 1);
  localparam int unsigned WriteHoldLimit = 16;
  localparam int unsigned WriteHoldWidth = $clog2(WriteHoldLimit);

  // Accept
  //
  // accept_i leaves a flop at the top, so it gates AWREADY and ARREADY
  // directly. A register here would cost the bank map drain a cycle.
  logic out_of_reset_q;
  logic accept;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  assign accept = accept_i && out_of_reset_q;

  // Age count, the same in every port because all leave reset together
  logic [AgeWidth-1:0] age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q <= '0;
    end else begin
      age_q <= age_q + 1'b1;
    end
  end

  // Read side
  logic [Cfg.NumSlices-1:0][BanksPerSlice-1:0] credit_ok;
  logic ar_ready;
  logic rob_free_valid;
  logic [RobIdxBits-1:0] rob_free_idx;
  logic rob_release;
  logic rob_alloc;
  logic [ReqIdWidth-1:0] rob_alloc_id;
  logic [LineOffsetWidth-1:0] rob_alloc_offset;
  logic [2:0] rob_alloc_size;
  logic [LineOffsetWidth-1:0] rob_alloc_wrap;
  logic [LineOffsetWidth:0] rob_alloc_beats;
  logic rob_alloc_last;
  logic rd_req_valid;
  hyd_line_req_t rd_req;
  logic rd_req_ready;
  logic ar_idle;
  logic r_valid;
  hyd_req_r_t r_beat;
  logic rob_idle;
  logic [LineAddrWidth-1:0] check_line;
  logic [ReqIdWidth-1:0] check_id;
  logic own_valid;
  logic [RobIdxBits-1:0] own_idx;
  logic park;
  hyd_line_req_t emit_req;
  logic unpark_valid;
  hyd_line_req_t unpark_req;
  logic unpark_take;
  logic [Cfg.RobEntries-1:0][ReqIdWidth-1:0] rob_entry_id;

  hyd_port_ar #(
      .Cfg(Cfg),
      .PortId(PortId)
  ) u_ar (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .age_i(age_q),
      .ar_i(axi_req_i.ar),
      .ar_valid_i(axi_req_i.ar_valid),
      .ar_ready_o(ar_ready),
      .accept_i(accept),
      .bankmap_i(reg_cfg_i.bankmap),
      .windows_i(reg_cfg_i.window),
      .default_part_i(reg_cfg_i.default_part[PortId]),
      .rob_free_valid_i(rob_free_valid),
      .rob_free_idx_i(rob_free_idx),
      .rob_release_i(rob_release),
      .rob_alloc_o(rob_alloc),
      .rob_alloc_id_o(rob_alloc_id),
      .rob_alloc_offset_o(rob_alloc_offset),
      .rob_alloc_size_o(rob_alloc_size),
      .rob_alloc_wrap_o(rob_alloc_wrap),
      .rob_alloc_beats_o(rob_alloc_beats),
      .rob_alloc_last_o(rob_alloc_last),
      .check_line_o(check_line),
      .check_id_o(check_id),
      .own_valid_o(own_valid),
      .own_idx_o(own_idx),
      .park_i(park),
      .emit_req_o(emit_req),
      .unpark_valid_i(unpark_valid),
      .unpark_req_i(unpark_req),
      .unpark_take_o(unpark_take),
      .credit_ok_i(credit_ok),
      .req_valid_o(rd_req_valid),
      .req_o(rd_req),
      .req_ready_i(rd_req_ready),
      .idle_o(ar_idle)
  );

  hyd_port_rob #(
      .Cfg(Cfg)
  ) u_rob (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .free_valid_o(rob_free_valid),
      .free_idx_o(rob_free_idx),
      .release_o(rob_release),
      .alloc_i(rob_alloc),
      .alloc_id_i(rob_alloc_id),
      .alloc_offset_i(rob_alloc_offset),
      .alloc_size_i(rob_alloc_size),
      .alloc_wrap_i(rob_alloc_wrap),
      .alloc_beats_i(rob_alloc_beats),
      .alloc_last_i(rob_alloc_last),
      .rd_line_valid_i(rd_line_valid_i),
      .rd_line_i(rd_line_i),
      .r_valid_o(r_valid),
      .r_o(r_beat),
      .r_ready_i(axi_req_i.r_ready),
      .entry_id_o(rob_entry_id),
      .idle_o(rob_idle)
  );

  hyd_port_park #(
      .Cfg(Cfg),
      .PortId(PortId)
  ) u_park (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .check_line_i(check_line),
      .check_id_i(check_id),
      .own_valid_i(own_valid),
      .own_idx_i(own_idx),
      .park_o(park),
      .alloc_i(rob_alloc),
      .alloc_idx_i(rob_free_idx),
      .alloc_req_i(emit_req),
      .entry_id_i(rob_entry_id),
      .rd_line_valid_i(rd_line_valid_i),
      .rd_line_tag_i(rd_line_i.tag),
      .unpark_valid_o(unpark_valid),
      .unpark_req_o(unpark_req),
      .unpark_take_i(unpark_take)
  );

  // Write side
  logic aw_ready;
  logic w_ready;
  logic track_free_valid;
  logic [TrackIdxBits-1:0] track_free_idx;
  logic track_alloc;
  logic [ReqIdWidth-1:0] track_alloc_id;
  logic issue;
  logic [TrackIdxBits-1:0] issue_tag;
  logic issue_last;
  logic wr_req_valid;
  hyd_line_req_t wr_req;
  logic wr_req_ready;
  logic wr_idle;
  logic b_valid;
  hyd_req_b_t b_beat;
  logic bresp_idle;

  hyd_port_wr #(
      .PortId(PortId),
      .TrackEntries(TrackEntries)
  ) u_wr (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .age_i(age_q),
      .aw_i(axi_req_i.aw),
      .aw_valid_i(axi_req_i.aw_valid),
      .aw_ready_o(aw_ready),
      .w_i(axi_req_i.w),
      .w_valid_i(axi_req_i.w_valid),
      .w_ready_o(w_ready),
      .accept_i(accept),
      .bankmap_i(reg_cfg_i.bankmap),
      .windows_i(reg_cfg_i.window),
      .default_part_i(reg_cfg_i.default_part[PortId]),
      .track_free_valid_i(track_free_valid),
      .track_free_idx_i(track_free_idx),
      .track_alloc_o(track_alloc),
      .track_alloc_id_o(track_alloc_id),
      .issue_o(issue),
      .issue_tag_o(issue_tag),
      .issue_last_o(issue_last),
      .req_valid_o(wr_req_valid),
      .req_o(wr_req),
      .req_ready_i(wr_req_ready),
      .idle_o(wr_idle)
  );

  hyd_port_bresp #(
      .Cfg(Cfg),
      .TrackEntries(TrackEntries)
  ) u_bresp (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .free_valid_o(track_free_valid),
      .free_idx_o(track_free_idx),
      .alloc_i(track_alloc),
      .alloc_id_i(track_alloc_id),
      .issue_i(issue),
      .issue_tag_i(issue_tag),
      .issue_last_i(issue_last),
      .ack_valid_i(ack_valid_i),
      .ack_i(ack_i),
      .b_valid_o(b_valid),
      .b_o(b_beat),
      .b_ready_i(axi_req_i.b_ready),
      .idle_o(bresp_idle)
  );

  // AXI responses
  always_comb begin
    axi_rsp_o = '0;
    axi_rsp_o.aw_ready = aw_ready;
    axi_rsp_o.ar_ready = ar_ready;
    axi_rsp_o.w_ready = w_ready;
    axi_rsp_o.b_valid = b_valid;
    axi_rsp_o.b = b_beat;
    axi_rsp_o.r_valid = r_valid;
    axi_rsp_o.r = r_beat;
  end

  // Credits per slice bank and kind
  logic [Cfg.NumSlices-1:0][BanksPerSlice-1:0][NumReqKinds-1:0][CreditWidth-1:0] credit_q;
  logic [SliceBits-1:0] wr_slice;
  logic wr_bank;
  logic [SliceBits-1:0] out_slice;
  logic out_bank;
  logic out_kind;
  logic wr_credit_ok;
  logic [Cfg.NumSlices-1:0][BanksPerSlice-1:0][NumReqKinds-1:0] spend;

  assign wr_slice = wr_req.line[SliceBits-1:0];
  assign wr_bank = wr_req.line[SliceBits];
  assign out_slice = line_req_o.line[SliceBits-1:0];
  assign out_bank = line_req_o.line[SliceBits];
  assign out_kind = line_req_o.write;
  assign wr_credit_ok = credit_q[wr_slice][wr_bank][KindWrite] != '0;

  always_comb begin
    for (int unsigned s = 0; s < Cfg.NumSlices; s++) begin
      for (int unsigned b = 0; b < BanksPerSlice; b++) begin
        credit_ok[s][b] = credit_q[s][b][KindRead] != '0;
        for (int unsigned k = 0; k < NumReqKinds; k++) begin
          spend[s][b][k] = line_req_valid_o && (out_slice == SliceBits'(s)) &&
              (out_bank == b[0]) && (out_kind == k[0]);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= {(Cfg.NumSlices * BanksPerSlice * NumReqKinds) {CreditWidth'(Cfg.ReqBufDepth)}};
    end else begin
      for (int unsigned s = 0; s < Cfg.NumSlices; s++) begin
        for (int unsigned b = 0; b < BanksPerSlice; b++) begin
          for (int unsigned k = 0; k < NumReqKinds; k++) begin
            credit_q[s][b][k] <= credit_q[s][b][k] + CreditWidth'(credit_i[s][b][k]) -
                CreditWidth'(spend[s][b][k]);
          end
        end
      end
    end
  end

  // One line request per cycle, reads first
  //
  // A write that has been offered with its credit and passed over 16 cycles in
  // a row goes next, and its count restarts. A write without a credit is not
  // offered, so it never holds the link from the reads. The press flag is a
  // flop to keep the count compare off the pick path.
  logic rd_offer;
  logic wr_offer;
  logic wr_passed;
  logic pick_write;
  logic [WriteHoldWidth-1:0] wr_hold_q;
  logic wr_pressed_q;

  assign rd_offer   = rd_req_valid;
  assign wr_offer   = wr_req_valid && wr_credit_ok;
  assign pick_write = wr_offer && (!rd_offer || wr_pressed_q);
  assign wr_passed  = wr_offer && !pick_write;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_hold_q <= '0;
      wr_pressed_q <= 1'b0;
    end else if (!wr_passed) begin
      wr_hold_q <= '0;
      wr_pressed_q <= 1'b0;
    end else if (wr_hold_q == WriteHoldWidth'(WriteHoldLimit - 1)) begin
      wr_pressed_q <= 1'b1;
    end else begin
      wr_hold_q <= wr_hold_q + 1'b1;
    end
  end

  assign rd_req_ready = rd_offer && !pick_write;
  assign wr_req_ready = pick_write;
  assign line_req_valid_o = rd_offer || wr_offer;
  assign line_req_o = pick_write ? wr_req : rd_req;

  assign idle_o = ar_idle && rob_idle && wr_idle && bresp_idle;

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  initial begin
    assert (Cfg.NumSlices >= 2 && (Cfg.NumSlices & (Cfg.NumSlices - 1)) == 0)
    else $error("hyd_port: slice count must be a power of two, at least 2");
    assert (Cfg.RobEntries <= (1 << RobIdxWidth) && TrackEntries <= (1 << RobIdxWidth))
    else $error("hyd_port: tags do not fit the line request");
  end

  // Credits stay within the buffer depth
  for (genvar s = 0; s < Cfg.NumSlices; s++) begin : gen_credit_check
    for (genvar b = 0; b < BanksPerSlice; b++) begin : gen_bank
      for (genvar k = 0; k < NumReqKinds; k++) begin : gen_kind
        assert property (credit_q[s][b][k] <= CreditWidth'(Cfg.ReqBufDepth))
        else $error("hyd_port: credit counter overflow");
        assert property (credit_q[s][b][k] == '0 |-> !spend[s][b][k])
        else $error("hyd_port: line request sent without a credit");
        assert property (credit_q[s][b][k] == CreditWidth'(Cfg.ReqBufDepth) |-> !credit_i[s][b][k])
        else $error("hyd_port: credit returned to a full counter");
      end
    end
  end

  // Reads first, pressed writes next
  assert property (rd_offer && !(wr_offer && wr_pressed_q) |-> rd_req_ready)
  else $error("hyd_port: offered read not taken while no write is pressed");
  assert property ((wr_offer && !wr_req_ready) [* WriteHoldLimit] ##1 wr_offer |-> wr_req_ready)
  else $error("hyd_port: write offered %0d cycles in a row not taken", WriteHoldLimit + 1);
  assert property (rd_offer || wr_offer |-> rd_req_ready || wr_req_ready)
  else $error("hyd_port: link idle while a request is offered");
  assert property (line_req_valid_o && !line_req_o.write |-> rd_req_valid)
  else $error("hyd_port: read sent while none is offered");

  assert property (line_req_valid_o |-> line_req_o.port == PortIdWidth'(PortId))
  else $error("hyd_port: wrong port number on a line request");
  assert property (!accept_i |-> !axi_rsp_o.ar_ready && !axi_rsp_o.aw_ready)
  else $error("hyd_port: AWREADY or ARREADY while accept_i is low");
`endif

endmodule
