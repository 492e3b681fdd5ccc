// Write address queue and line collector
//
// An accepted AW waits in a two-entry queue, takes a write tracking entry and
// then owns the W channel until its last beat. Beats are merged per 64-byte
// line (data, and a byte mask from WSTRB and the narrow lane) in beat order,
// and the line goes into a two-entry request queue when the burst leaves the
// line or ends. AWREADY and WREADY look only at the fill of those queues.
module hyd_port_wr #(
    parameter int unsigned PortId = 0,
    parameter int unsigned TrackEntries = 32
) (
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    input  logic                     [   hyd_pkg::AgeWidth-1:0] age_i,
    input  hyd_pkg::hyd_req_ax_t                                aw_i,
    input  logic                                                aw_valid_i,
    output logic                                                aw_ready_o,
    input  hyd_pkg::hyd_req_w_t                                 w_i,
    input  logic                                                w_valid_i,
    output logic                                                w_ready_o,
    input  logic                                                accept_i,
    input  hyd_pkg::hyd_bankmap_t                               bankmap_i,
    input  hyd_pkg::hyd_window_cfg_t [ hyd_pkg::NumWindows-1:0] windows_i,
    input  logic                     [hyd_pkg::PartIdWidth-1:0] default_part_i,
    input  logic                                                track_free_valid_i,
    input  logic                     [$clog2(TrackEntries)-1:0] track_free_idx_i,
    output logic                                                track_alloc_o,
    output logic                     [ hyd_pkg::ReqIdWidth-1:0] track_alloc_id_o,
    output logic                                                issue_o,
    output logic                     [$clog2(TrackEntries)-1:0] issue_tag_o,
    output logic                                                issue_last_o,
    output logic                                                req_valid_o,
    output hyd_pkg::hyd_line_req_t                              req_o,
    input  logic                                                req_ready_i,
    output logic                                                idle_o
);

  import hyd_pkg::*;

  localparam int unsigned TagWidth = $clog2(TrackEntries);
  localparam int unsigned BeatCountWidth = 9;
  localparam int unsigned PageWidth = PageOffsetWidth;
  localparam int unsigned LaneWidth = $clog2(StrbWidth);
  localparam logic [2:0] MaxSize = 3'd5;
  localparam int unsigned AwQueueDepth = 2;
  localparam int unsigned ReqQueueDepth = 2;

  typedef struct packed {
    logic [AddrWidth-1:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [ReqIdWidth-1:0] id;
    logic [ReqUserWidth-1:0] user;
    logic [PageWidth-1:0] wrap;
    logic [AgeWidth-1:0] age;
  } aw_entry_t;

  // AW queue
  aw_entry_t aw_in;
  aw_entry_t aw_head;
  logic aw_queue_full;
  logic aw_queue_empty;
  logic [PageWidth-1:0] aw_wrap;
  logic [PageWidth-1:0] container;
  logic aw_handshake;
  logic aw_move;

  // Address bits that advance: the page for INCR, the container for WRAP.
  // FIXED advances none, so its beats merge into one line in beat order.
  assign container = PageWidth'({1'b0, aw_i.len[3:0]} + 5'd1) << aw_i.size;
  always_comb begin
    unique case (aw_i.burst)
      BurstFixed: aw_wrap = '0;
      BurstWrap: aw_wrap = container - 1'b1;
      default: aw_wrap = '1;
    endcase
  end

  // Collector state
  logic coll_valid_q;
  logic [AddrWidth-1:0] coll_addr_q;
  logic [BeatCountWidth-1:0] coll_left_q;
  logic [2:0] coll_size_q;
  logic [PageWidth-1:0] coll_wrap_q;
  logic [TagWidth-1:0] coll_tag_q;
  logic [ReqUserWidth-1:0] coll_user_q;
  logic [AgeWidth-1:0] coll_age_q;
  logic [LineDataWidth-1:0] acc_data_q;
  logic [LineMaskWidth-1:0] acc_mask_q;
  logic acc_open_q;

  logic w_handshake;
  logic coll_finish;
  logic req_queue_full;

  assign aw_move = !aw_queue_empty && track_free_valid_i && (!coll_valid_q || coll_finish);
  assign aw_ready_o = accept_i && !aw_queue_full;
  assign aw_handshake = aw_valid_i && aw_ready_o;

  always_comb begin
    aw_in.addr = aw_i.addr;
    aw_in.len  = aw_i.len;
    aw_in.size = aw_i.size;
    aw_in.id   = aw_i.id;
    aw_in.user = aw_i.user;
    aw_in.wrap = aw_wrap;
    aw_in.age  = age_i;
  end

  hyd_fifo #(
      .Depth(AwQueueDepth),
      .T(aw_entry_t)
  ) u_aw_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (aw_handshake),
      .data_i (aw_in),
      .full_o (aw_queue_full),
      .pop_i  (aw_move),
      .data_o (aw_head),
      .empty_o(aw_queue_empty),
      .count_o()
  );

  assign track_alloc_o = aw_move;
  assign track_alloc_id_o = aw_head.id;

  // Current beat
  logic [PageWidth-1:0] size_mask;
  logic [PageWidth-1:0] aligned;
  logic [PageWidth-1:0] stepped;
  logic [PageWidth-1:0] next_page_offset;
  logic line_done;
  logic [LaneWidth-1:0] lane_low;
  logic [LaneWidth-1:0] lane_high;
  logic [StrbWidth-1:0] lanes;
  logic [StrbWidth-1:0] strobe;
  logic [LineMaskWidth-1:0] beat_mask;
  logic [LineDataWidth-1:0] base_data;
  logic [LineDataWidth-1:0] merged_data;
  logic [LineMaskWidth-1:0] merged_mask;

  assign size_mask = (PageWidth'(1) << coll_size_q) - 1'b1;
  assign aligned = coll_addr_q[PageWidth-1:0] & ~size_mask;
  assign stepped = aligned + (PageWidth'(1) << coll_size_q);
  assign next_page_offset = (aligned & ~coll_wrap_q) | (stepped & coll_wrap_q);
  assign line_done = (coll_left_q == BeatCountWidth'(1)) ||
      (next_page_offset[PageWidth-1:LineOffsetWidth] !=
       coll_addr_q[PageWidth-1:LineOffsetWidth]);

  assign lane_low = coll_addr_q[LaneWidth-1:0];
  assign lane_high = coll_addr_q[LaneWidth-1:0] | size_mask[LaneWidth-1:0];

  always_comb begin
    for (int unsigned lane = 0; lane < StrbWidth; lane++) begin
      lanes[lane] = (LaneWidth'(lane) >= lane_low) && (LaneWidth'(lane) <= lane_high);
    end
  end

  assign strobe = w_i.strb & lanes;
  assign beat_mask = coll_addr_q[LaneWidth] ? {strobe, {StrbWidth{1'b0}}} :
      {{StrbWidth{1'b0}}, strobe};

  // A fresh line starts from the beat itself, so no byte of the request is unknown
  assign base_data = acc_open_q ? acc_data_q : {BeatsPerLine{w_i.data}};

  always_comb begin
    for (int unsigned b = 0; b < LineBytes; b++) begin
      merged_data[b*8+:8] = beat_mask[b] ? w_i.data[(b%StrbWidth)*8+:8] : base_data[b*8+:8];
    end
  end

  assign merged_mask = acc_mask_q | beat_mask;

  // W flow control
  //
  // WREADY asks for a free request entry even for a beat that does not end its
  // line, so it never waits on the arbiter or the credits.
  assign w_ready_o   = coll_valid_q && !req_queue_full;
  assign w_handshake = w_valid_i && w_ready_o;
  assign coll_finish = w_handshake && (coll_left_q == BeatCountWidth'(1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coll_valid_q <= 1'b0;
      coll_addr_q  <= '0;
      coll_left_q  <= '0;
      coll_size_q  <= '0;
      coll_wrap_q  <= '0;
      coll_tag_q   <= '0;
      coll_user_q  <= '0;
      coll_age_q   <= '0;
      acc_mask_q   <= '0;
      acc_open_q   <= 1'b0;
    end else begin
      if (w_handshake) begin
        coll_addr_q[PageWidth-1:0] <= next_page_offset;
        coll_left_q <= coll_left_q - 1'b1;
        acc_open_q <= !line_done;
        acc_mask_q <= line_done ? '0 : merged_mask;
      end
      if (aw_move) begin
        coll_valid_q <= 1'b1;
        coll_addr_q  <= aw_head.addr;
        coll_left_q  <= BeatCountWidth'(aw_head.len) + 1'b1;
        coll_size_q  <= aw_head.size;
        coll_wrap_q  <= aw_head.wrap;
        coll_tag_q   <= track_free_idx_i;
        coll_user_q  <= aw_head.user;
        coll_age_q   <= aw_head.age;
      end else if (coll_finish) begin
        coll_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_handshake && !line_done) begin
      acc_data_q <= merged_data;
    end
  end

  // Line issue to the tracking entries
  //
  // The tracker hears of an issued line a cycle late, which keeps WVALID off
  // its entry logic. The slice acknowledge comes several cycles later still.
  logic issue;
  logic issue_q;
  logic [TagWidth-1:0] issue_tag_q;
  logic issue_last_q;

  assign issue = w_handshake && line_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q <= 1'b0;
      issue_tag_q <= '0;
      issue_last_q <= 1'b0;
    end else begin
      issue_q <= issue;
      issue_tag_q <= coll_tag_q;
      issue_last_q <= coll_left_q == BeatCountWidth'(1);
    end
  end

  assign issue_o = issue_q;
  assign issue_tag_o = issue_tag_q;
  assign issue_last_o = issue_last_q;

  // Window match on the real line
  logic [PartIdWidth-1:0] win_part;
  logic win_stash;
  logic win_hit;
  logic [EventIdWidth-1:0] win_event_id;
  logic win_event_en;

  hyd_port_window u_window (
      .line_i(coll_addr_q[AddrWidth-1:LineOffsetWidth]),
      .write_i(1'b1),
      .user_i(coll_user_q),
      .windows_i(windows_i),
      .default_part_i(default_part_i),
      .part_o(win_part),
      .stash_o(win_stash),
      .window_hit_o(win_hit),
      .event_id_o(win_event_id),
      .event_en_o(win_event_en)
  );

  // Request queue
  hyd_line_req_t issue_req;
  logic req_queue_empty;

  always_comb begin
    issue_req.write = 1'b1;
    issue_req.line = line_hash(coll_addr_q[AddrWidth-1:LineOffsetWidth], bankmap_i);
    issue_req.port = PortIdWidth'(PortId);
    issue_req.tag = RobIdxWidth'(coll_tag_q);
    issue_req.age = coll_age_q;
    issue_req.crit_beat = 1'b0;
    issue_req.part = win_part;
    issue_req.stash = win_stash;
    issue_req.window_hit = win_hit;
    issue_req.event_id = win_event_id;
    issue_req.event_en = win_event_en;
    issue_req.mask = merged_mask;
    issue_req.data = merged_data;
  end

  hyd_fifo #(
      .Depth(ReqQueueDepth),
      .T(hyd_line_req_t)
  ) u_req_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (issue),
      .data_i (issue_req),
      .full_o (req_queue_full),
      .pop_i  (req_ready_i),
      .data_o (req_o),
      .empty_o(req_queue_empty),
      .count_o()
  );

  assign req_valid_o = !req_queue_empty;
  assign idle_o = aw_queue_empty && !coll_valid_q && req_queue_empty && !issue_q;

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // AW and W handshake stability
  assert property (aw_valid_i && !aw_ready_o |=> aw_valid_i)
  else $error("hyd_port_wr: AWVALID dropped before AWREADY");
  assert property (aw_valid_i && !aw_ready_o |=> $stable(aw_i))
  else $error("hyd_port_wr: AW payload changed before AWREADY");
  assert property (w_valid_i && !w_ready_o |=> w_valid_i)
  else $error("hyd_port_wr: WVALID dropped before WREADY");
  assert property (w_valid_i && !w_ready_o |=> $stable(w_i))
  else $error("hyd_port_wr: W payload changed before WREADY");

  // Burst rules
  assert property (aw_handshake |-> aw_i.size <= MaxSize)
  else $error("hyd_port_wr: AWSIZE wider than the bus");
  assert property (aw_handshake && aw_i.burst == BurstWrap |->
      aw_i.len inside {8'd1, 8'd3, 8'd7, 8'd15})
  else $error("hyd_port_wr: WRAP length not 2, 4, 8 or 16");
  assert property (w_handshake |-> w_i.last == (coll_left_q == BeatCountWidth'(1)))
  else $error("hyd_port_wr: WLAST does not match AWLEN");

  // Request register holds until taken
  assert property (req_valid_o && !req_ready_i |=> req_valid_o && $stable(req_o))
  else $error("hyd_port_wr: line request changed while waiting");
  assert property (track_alloc_o |-> track_free_valid_i)
  else $error("hyd_port_wr: tracking entry taken while none is free");
  assert property (req_ready_i |-> req_valid_o)
  else $error("hyd_port_wr: line request taken while none waits");
`endif

endmodule
