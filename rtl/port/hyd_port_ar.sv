// Read address stage and read line splitter
//
// An AR is accepted only while the reorder buffer has an entry that no earlier
// AR has claimed, and it claims an entry for every line piece it will need. It
// then waits in a two-entry queue, or goes straight to the splitter when that
// is free. Each cycle the splitter cuts the next line piece off the
// burst, takes a reorder-buffer entry for it and registers the hashed line
// request with its window attributes in the slot of its slice and bank, unless
// the piece parks behind an older same-ID read of its line. The oldest slot
// whose bank has a read credit is offered, so a request waiting for a full
// buffer holds up only later pieces to that same buffer. A released parked read
// takes its slot ahead of the splitter.
module hyd_port_ar #(
    parameter hyd_pkg::hyd_cfg_t Cfg = hyd_pkg::HydArrayCfg,
    parameter int unsigned PortId = 0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [hyd_pkg::AgeWidth-1:0] age_i,
    input hyd_pkg::hyd_req_ax_t ar_i,
    input logic ar_valid_i,
    output logic ar_ready_o,
    input logic accept_i,
    input hyd_pkg::hyd_bankmap_t bankmap_i,
    input hyd_pkg::hyd_window_cfg_t [hyd_pkg::NumWindows-1:0] windows_i,
    input logic [hyd_pkg::PartIdWidth-1:0] default_part_i,
    input logic rob_free_valid_i,
    input logic [$clog2(Cfg.RobEntries)-1:0] rob_free_idx_i,
    input logic rob_release_i,
    output logic rob_alloc_o,
    output logic [hyd_pkg::ReqIdWidth-1:0] rob_alloc_id_o,
    output logic [hyd_pkg::LineOffsetWidth-1:0] rob_alloc_offset_o,
    output logic [2:0] rob_alloc_size_o,
    output logic [hyd_pkg::LineOffsetWidth-1:0] rob_alloc_wrap_o,
    output logic [hyd_pkg::LineOffsetWidth:0] rob_alloc_beats_o,
    output logic rob_alloc_last_o,
    output logic [hyd_pkg::LineAddrWidth-1:0] check_line_o,
    output logic [hyd_pkg::ReqIdWidth-1:0] check_id_o,
    output logic own_valid_o,
    output logic [$clog2(Cfg.RobEntries)-1:0] own_idx_o,
    input logic park_i,
    output hyd_pkg::hyd_line_req_t emit_req_o,
    input logic unpark_valid_i,
    input hyd_pkg::hyd_line_req_t unpark_req_i,
    output logic unpark_take_o,
    input logic [Cfg.NumSlices-1:0][hyd_pkg::BanksPerSlice-1:0] credit_ok_i,
    output logic req_valid_o,
    output hyd_pkg::hyd_line_req_t req_o,
    input logic req_ready_i,
    output logic idle_o
);

  import hyd_pkg::*;

  localparam int unsigned BeatCountWidth = 9;
  localparam int unsigned PieceBeatWidth = LineOffsetWidth + 1;
  localparam int unsigned ContainerWidth = 10;
  localparam int unsigned WrapLineWidth = 3;
  localparam logic [2:0] MaxSize = 3'd5;
  localparam int unsigned SliceBits = $clog2(Cfg.NumSlices);
  localparam int unsigned NumSlots = Cfg.NumSlices * BanksPerSlice;
  localparam int unsigned SlotBits = $clog2(NumSlots);
  localparam int unsigned ArQueueDepth = 2;
  localparam int unsigned RobIdxBits = $clog2(Cfg.RobEntries);
  localparam int unsigned PieceCountWidth = 8;
  localparam int unsigned RoomWidth = PieceCountWidth + 2;
  localparam int unsigned BurstBytesWidth = 14;

  typedef struct packed {
    logic [ReqIdWidth-1:0] id;
    logic [AddrWidth-1:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic [ReqUserWidth-1:0] user;
    logic [AgeWidth-1:0] age;
  } ar_entry_t;

  // Splitter state (the AR register)
  logic split_valid_q;
  logic [LineAddrWidth-1:0] line_q;
  logic [LineOffsetWidth-1:0] offset_q;
  logic [BeatCountWidth-1:0] left_q;
  logic [2:0] size_q;
  logic single_q;
  logic wrap_q;
  logic [WrapLineWidth-1:0] wrap_lines_q;
  logic [LineOffsetWidth-1:0] beat_wrap_q;
  logic [ReqIdWidth-1:0] id_q;
  logic [ReqUserWidth-1:0] user_q;
  logic [AgeWidth-1:0] age_q;
  logic first_piece_q;
  logic [RobIdxBits-1:0] first_idx_q;

  // Stage-2 request slots, one per slice and bank
  logic [NumSlots-1:0] slot_valid_q;
  hyd_line_req_t [NumSlots-1:0] slot_req_q;
  logic [NumSlots-1:0][NumSlots-1:0] slot_older_q;

  logic ar_handshake;
  logic emit;
  logic stage2_free;
  logic last_piece;

  // AR queue
  //
  // ARREADY is the queue's free slot, the room flag and accept_i, all flops, so
  // it never waits on the hash, the request slots, the credits or R. An AR that
  // finds the queue empty and the splitter taking goes straight in, which keeps
  // the two-cycle path from AR to line request.
  ar_entry_t ar_in;
  ar_entry_t ar_head;
  ar_entry_t ar_next;
  logic ar_queue_full;
  logic ar_queue_empty;
  logic split_take;
  logic ar_bypass;
  logic ar_push;
  logic ar_pop;
  logic split_load;

  always_comb begin
    ar_in.id = ar_i.id;
    ar_in.addr = ar_i.addr;
    ar_in.len = ar_i.len;
    ar_in.size = ar_i.size;
    ar_in.burst = ar_i.burst;
    ar_in.user = ar_i.user;
    ar_in.age = age_i;
  end

  logic room_ok_q;

  assign ar_ready_o = accept_i && !ar_queue_full && room_ok_q;
  assign ar_handshake = ar_valid_i && ar_ready_o;
  assign split_take = !split_valid_q || (emit && last_piece);
  assign ar_bypass = split_take && ar_queue_empty;
  assign ar_push = ar_handshake && !ar_bypass;
  assign ar_pop = split_take && !ar_queue_empty;
  assign split_load = ar_pop || (ar_bypass && ar_handshake);
  assign ar_next = ar_queue_empty ? ar_in : ar_head;

  hyd_fifo #(
      .Depth(ArQueueDepth),
      .T(ar_entry_t)
  ) u_ar_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (ar_push),
      .data_i (ar_in),
      .full_o (ar_queue_full),
      .pop_i  (ar_pop),
      .data_o (ar_head),
      .empty_o(ar_queue_empty),
      .count_o()
  );

  // Line pieces of the AR in the handshake
  logic [LineOffsetWidth-1:0] ar_size_mask;
  logic [LineOffsetWidth-1:0] ar_offset;
  logic [BurstBytesWidth-1:0] ar_bytes;
  logic [BurstBytesWidth-1:0] ar_span;
  logic [PieceCountWidth-1:0] ar_pieces;

  assign ar_size_mask = LineOffsetWidth'((7'd1 << ar_i.size) - 7'd1);
  assign ar_offset = ar_i.addr[LineOffsetWidth-1:0] & ~ar_size_mask;
  assign ar_bytes = BurstBytesWidth'({1'b0, ar_i.len} + 9'd1) << ar_i.size;
  assign ar_span = BurstBytesWidth'(ar_offset) + ar_bytes + BurstBytesWidth'(LineBytes - 1);

  always_comb begin
    if (ar_i.burst == BurstFixed || (ar_i.burst == BurstWrap &&
        ar_bytes <= BurstBytesWidth'(LineBytes))) begin
      ar_pieces = PieceCountWidth'(1);
    end else if (ar_i.burst == BurstWrap) begin
      ar_pieces = PieceCountWidth'(ar_bytes >> LineOffsetWidth) + PieceCountWidth'(ar_offset != '0);
    end else begin
      ar_pieces = PieceCountWidth'(ar_span >> LineOffsetWidth);
    end
  end

  // Reorder-buffer room
  //
  // room_q is the number of free entries less the pieces that accepted ARs
  // still have to take, so an allocation changes neither side. A burst longer
  // than the room is accepted while one entry is unclaimed and drives the count
  // negative, and ARREADY stays low until frees have covered all its pieces.
  logic signed [RoomWidth-1:0] room_q;
  logic signed [RoomWidth-1:0] room_next;

  always_comb begin
    room_next = room_q + RoomWidth'(rob_release_i);
    if (ar_handshake) begin
      room_next = room_next - RoomWidth'(ar_pieces);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_q <= RoomWidth'(Cfg.RobEntries);
      room_ok_q <= 1'b1;
    end else begin
      room_q <= room_next;
      room_ok_q <= room_next > 0;
    end
  end

  // Burst decode as the splitter loads
  logic [ContainerWidth-1:0] container;
  logic is_fixed;
  logic is_wrap;
  logic wrap_in_line;

  assign container = ContainerWidth'({1'b0, ar_next.len[3:0]} + 5'd1) << ar_next.size;
  assign is_fixed = (ar_next.burst == BurstFixed);
  assign is_wrap = (ar_next.burst == BurstWrap);
  assign wrap_in_line = is_wrap && (container <= ContainerWidth'(LineBytes));

  // Current piece
  logic [LineOffsetWidth-1:0] size_mask;
  logic [LineOffsetWidth-1:0] aligned_offset;
  logic [ PieceBeatWidth-1:0] line_beats;
  logic [ BeatCountWidth-1:0] piece_beats;
  logic [  LineAddrWidth-1:0] line_inc;
  logic [  LineAddrWidth-1:0] next_line;
  logic [  LineAddrWidth-1:0] wrap_mask_line;

  assign size_mask = LineOffsetWidth'((7'd1 << size_q) - 7'd1);
  assign aligned_offset = offset_q & ~size_mask;
  assign line_beats = (PieceBeatWidth'(LineBytes) - {1'b0, aligned_offset}) >> size_q;
  assign last_piece = single_q || (left_q <= BeatCountWidth'(line_beats));
  assign piece_beats = last_piece ? left_q : BeatCountWidth'(line_beats);

  assign line_inc = line_q + 1'b1;
  assign wrap_mask_line = LineAddrWidth'(wrap_lines_q);
  assign next_line = wrap_q ? ((line_q & ~wrap_mask_line) | (line_inc & wrap_mask_line)) : line_inc;

  // Window match on the real line
  logic [PartIdWidth-1:0] win_part;
  logic win_stash;
  logic win_hit;
  logic [EventIdWidth-1:0] win_event_id;
  logic win_event_en;

  hyd_port_window u_window (
      .line_i(line_q),
      .write_i(1'b0),
      .user_i(user_q),
      .windows_i(windows_i),
      .default_part_i(default_part_i),
      .part_o(win_part),
      .stash_o(win_stash),
      .window_hit_o(win_hit),
      .event_id_o(win_event_id),
      .event_en_o(win_event_en)
  );

  // Hashed line and its slot
  logic [LineAddrWidth-1:0] hashed_line;
  logic [SlotBits-1:0] emit_slot;

  assign hashed_line = line_hash(line_q, bankmap_i);
  assign emit_slot   = hashed_line[SlotBits-1:0];

  // Offered slot: the oldest one whose buffer has a credit
  logic [NumSlots-1:0] slot_ready;
  logic [NumSlots-1:0] slot_pick;
  logic [SlotBits-1:0] pick_idx;
  logic [NumSlots-1:0] slot_send;

  always_comb begin
    for (int unsigned k = 0; k < NumSlots; k++) begin
      slot_ready[k] = slot_valid_q[k] && credit_ok_i[k[SliceBits-1:0]][k[SliceBits]];
    end
    pick_idx = '0;
    for (int unsigned k = 0; k < NumSlots; k++) begin
      slot_pick[k] = slot_ready[k] && !(|(slot_ready & slot_older_q[k]));
      if (slot_pick[k]) begin
        pick_idx = SlotBits'(k);
      end
    end
  end

  assign slot_send = req_ready_i ? slot_pick : '0;

  // Released reads go ahead of the splitter into a free slot
  logic [SlotBits-1:0] unpark_slot;
  logic unpark_take;

  assign unpark_slot = unpark_req_i.line[SlotBits-1:0];
  assign unpark_take = unpark_valid_i && (!slot_valid_q[unpark_slot] || slot_send[unpark_slot]);
  assign unpark_take_o = unpark_take;

  // Flow control
  assign stage2_free = (!slot_valid_q[emit_slot] || slot_send[emit_slot]) &&
      !(unpark_take && (unpark_slot == emit_slot));
  assign emit = split_valid_q && rob_free_valid_i && stage2_free;

  // Splitter
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      split_valid_q <= 1'b0;
      line_q <= '0;
      offset_q <= '0;
      left_q <= '0;
      size_q <= '0;
      single_q <= 1'b0;
      wrap_q <= 1'b0;
      wrap_lines_q <= '0;
      beat_wrap_q <= '0;
      id_q <= '0;
      user_q <= '0;
      age_q <= '0;
    end else if (split_load) begin
      split_valid_q <= 1'b1;
      line_q <= ar_next.addr[AddrWidth-1:LineOffsetWidth];
      offset_q <= ar_next.addr[LineOffsetWidth-1:0];
      left_q <= BeatCountWidth'(ar_next.len) + 1'b1;
      size_q <= ar_next.size;
      // A FIXED read is one line request whose beats all return the same bytes.
      // That is a legal answer, because AXI orders no beat of a burst against
      // writes from elsewhere. A WRAP inside one line is one piece as well.
      single_q <= is_fixed || wrap_in_line;
      wrap_q <= is_wrap && !wrap_in_line;
      wrap_lines_q <= WrapLineWidth'((container >> LineOffsetWidth) - 1'b1);
      beat_wrap_q <= is_fixed ? '0 : LineOffsetWidth'(container - 1'b1);
      id_q <= ar_next.id;
      user_q <= ar_next.user;
      age_q <= ar_next.age;
    end else if (emit) begin
      split_valid_q <= !last_piece;
      line_q <= next_line;
      offset_q <= '0;
      left_q <= left_q - piece_beats;
    end
  end

  // First piece of the burst, which a later piece of the same line never waits for
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_piece_q <= 1'b0;
      first_idx_q   <= '0;
    end else if (split_load) begin
      first_piece_q <= 1'b1;
    end else if (emit) begin
      first_piece_q <= 1'b0;
      if (first_piece_q) begin
        first_idx_q <= rob_free_idx_i;
      end
    end
  end

  // Parking check
  assign check_line_o = hashed_line;
  assign check_id_o = id_q;
  assign own_valid_o = !first_piece_q;
  assign own_idx_o = first_idx_q;

  // Reorder-buffer entry
  assign rob_alloc_o = emit;
  assign rob_alloc_id_o = id_q;
  assign rob_alloc_offset_o = offset_q;
  assign rob_alloc_size_o = size_q;
  assign rob_alloc_wrap_o = single_q ? beat_wrap_q : '1;
  assign rob_alloc_beats_o = PieceBeatWidth'(piece_beats);
  assign rob_alloc_last_o = last_piece;

  // Stage-2 request slots
  hyd_line_req_t emit_req;

  always_comb begin
    emit_req = '0;
    emit_req.write = 1'b0;
    emit_req.line = hashed_line;
    emit_req.port = PortIdWidth'(PortId);
    emit_req.tag = RobIdxWidth'(rob_free_idx_i);
    emit_req.age = age_q;
    emit_req.crit_beat = offset_q[LineOffsetWidth-1];
    emit_req.part = win_part;
    emit_req.stash = win_stash;
    emit_req.window_hit = win_hit;
    emit_req.event_id = win_event_id;
    emit_req.event_en = win_event_en;
  end

  assign emit_req_o = emit_req;

  logic slot_write;
  logic [NumSlots-1:0] slot_left;

  assign slot_write = emit && !park_i;
  assign slot_left  = slot_valid_q & ~slot_send;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
      slot_older_q <= '0;
    end else begin
      slot_valid_q <= slot_left;

      // New requests are younger than every waiting one, and a released read
      // is older than a piece written in the same cycle
      if (unpark_take) begin
        slot_valid_q[unpark_slot] <= 1'b1;
        for (int unsigned k = 0; k < NumSlots; k++) begin
          slot_older_q[k][unpark_slot] <= 1'b0;
        end
        for (int unsigned k = 0; k < NumSlots; k++) begin
          slot_older_q[unpark_slot][k] <= slot_left[k] && (k != int'(unpark_slot));
        end
      end
      if (slot_write) begin
        slot_valid_q[emit_slot] <= 1'b1;
        for (int unsigned k = 0; k < NumSlots; k++) begin
          slot_older_q[k][emit_slot] <= 1'b0;
        end
        for (int unsigned k = 0; k < NumSlots; k++) begin
          slot_older_q[emit_slot][k] <= (slot_left[k] || (unpark_take && (k == int'(unpark_slot))))
              && (k != int'(emit_slot));
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (unpark_take) begin
      slot_req_q[unpark_slot] <= unpark_req_i;
    end
    if (slot_write) begin
      slot_req_q[emit_slot] <= emit_req;
    end
  end

  assign req_valid_o = |slot_ready;
  assign req_o = slot_req_q[pick_idx];
  assign idle_o = ar_queue_empty && !split_valid_q && !(|slot_valid_q);

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // AR handshake stability
  assert property (ar_valid_i && !ar_ready_o |=> ar_valid_i)
  else $error("hyd_port_ar: ARVALID dropped before ARREADY");
  assert property (ar_valid_i && !ar_ready_o |=> $stable(ar_i))
  else $error("hyd_port_ar: AR payload changed before ARREADY");
  assert property (ar_handshake |-> ar_i.size <= MaxSize)
  else $error("hyd_port_ar: ARSIZE wider than the bus");
  assert property (ar_handshake && ar_i.burst == BurstWrap |->
      ar_i.len inside {8'd1, 8'd3, 8'd7, 8'd15})
  else $error("hyd_port_ar: WRAP length not 2, 4, 8 or 16");

  // Claimed pieces: every AR takes exactly the entries it claimed, and the
  // first piece of an accepted AR finds a free entry
  int signed owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= 0;
    end else begin
      owed_q <= owed_q + (ar_handshake ? int'(ar_pieces) : 0) - (emit ? 1 : 0);
    end
  end

  assert property (owed_q >= 0)
  else $error("hyd_port_ar: more pieces split than claimed");
  assert property (split_valid_q |-> owed_q > 0)
  else $error("hyd_port_ar: splitting a piece nobody claimed");
  assert property (ar_queue_empty && !split_valid_q |-> owed_q == 0)
  else $error("hyd_port_ar: claimed pieces left after the splitter drained");
  assert property (split_valid_q && first_piece_q |-> rob_free_valid_i)
  else $error("hyd_port_ar: first piece of an accepted AR waits for a reorder entry");
  assert property (room_ok_q == (room_q > 0))
  else $error("hyd_port_ar: room flag out of step");
  assert property (room_q <= $signed(RoomWidth'(Cfg.RobEntries)))
  else $error("hyd_port_ar: more room than reorder entries");

  // Queued ARs wait only behind a busy splitter
  assert property (!ar_queue_empty |-> split_valid_q)
  else $error("hyd_port_ar: AR queued while the splitter is free");

  // A waiting slot keeps its request until it is sent
  for (genvar k = 0; k < NumSlots; k++) begin : gen_slot_check
    assert property (slot_valid_q[k] && !slot_send[k] |=> slot_valid_q[k] && $stable(slot_req_q[k]))
    else $error("hyd_port_ar: waiting line request changed");
    assert property (slot_valid_q[k] |-> slot_req_q[k].line[SlotBits-1:0] == SlotBits'(k))
    else $error("hyd_port_ar: line request in the wrong slot");
  end
  assert property ($onehot0(slot_pick))
  else $error("hyd_port_ar: two oldest slots");
  assert property (req_valid_o |-> $onehot(slot_pick))
  else $error("hyd_port_ar: request offered without a slot");
  assert property (slot_write |-> !slot_valid_q[emit_slot] || slot_send[emit_slot])
  else $error("hyd_port_ar: line request written over a waiting one");
  assert property (unpark_take |-> !slot_valid_q[unpark_slot] || slot_send[unpark_slot])
  else $error("hyd_port_ar: released read written over a waiting one");
  assert property (unpark_take && slot_write |-> unpark_slot != emit_slot)
  else $error("hyd_port_ar: two requests written into one slot");
  assert property (emit |-> piece_beats != '0)
  else $error("hyd_port_ar: empty line piece");
  assert property (rob_alloc_o |-> rob_free_valid_i)
  else $error("hyd_port_ar: reorder entry taken while none is free");
`endif

endmodule
