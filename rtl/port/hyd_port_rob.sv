// Read reorder buffer and R channel
//
// Every read line piece owns one entry from its request until its last beat has
// moved into the R queue. The slice returns a whole line in one cycle, which is
// written into a line-wide RAM, while flops keep the piece and a link to the
// next entry of the same ARID, so an entry can start on R once its line is in
// and its predecessor has drained. At each piece boundary the engine starts the
// chain whose turn it is (hyd_port_turn), and a beat of a line that arrives for
// an idle engine bypasses the RAM.
//
// We give each chain a slot for its whole life. A chain is new until its first
// piece starts and started after that, and ready chains queue in the order they
// became ready, in one FIFO per class. The head of the new FIFO starts unless a
// started chain waits and the last two starts (bypass starts included) were both
// of new chains, so a waiting started piece lets at most two first pieces of new
// chains ahead of each turn of its class.
module hyd_port_rob #(
    parameter hyd_pkg::hyd_cfg_t Cfg = hyd_pkg::HydArrayCfg
) (
    input logic clk_i,
    input logic rst_ni,
    output logic free_valid_o,
    output logic [$clog2(Cfg.RobEntries)-1:0] free_idx_o,
    output logic release_o,
    input logic alloc_i,
    input logic [hyd_pkg::ReqIdWidth-1:0] alloc_id_i,
    input logic [hyd_pkg::LineOffsetWidth-1:0] alloc_offset_i,
    input logic [2:0] alloc_size_i,
    input logic [hyd_pkg::LineOffsetWidth-1:0] alloc_wrap_i,
    input logic [hyd_pkg::LineOffsetWidth:0] alloc_beats_i,
    input logic alloc_last_i,
    input logic rd_line_valid_i,
    input hyd_pkg::hyd_rd_line_t rd_line_i,
    output logic r_valid_o,
    output hyd_pkg::hyd_req_r_t r_o,
    input logic r_ready_i,
    output logic [Cfg.RobEntries-1:0][hyd_pkg::ReqIdWidth-1:0] entry_id_o,
    output logic idle_o
);

  import hyd_pkg::*;

  localparam int unsigned Entries = Cfg.RobEntries;
  localparam int unsigned IdxWidth = $clog2(Entries);
  localparam int unsigned OffsetWidth = LineOffsetWidth;
  localparam int unsigned CountWidth = LineOffsetWidth + 1;
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned QueueCountWidth = $clog2(QueueDepth + 1);

  // A chain never outlives its last entry, so there are as many slots as entries
  localparam int unsigned Slots = Entries;
  localparam int unsigned SlotWidth = IdxWidth;

  typedef logic [BeatsPerLine-1:0][DataWidth-1:0] line_halves_t;

  // Entry state
  logic [Entries-1:0] valid_q;
  logic [Entries-1:0][ReqIdWidth-1:0] id_q;
  logic [Entries-1:0][OffsetWidth-1:0] offset_q;
  logic [Entries-1:0][2:0] size_q;
  logic [Entries-1:0][OffsetWidth-1:0] wrap_q;
  logic [Entries-1:0][CountWidth-1:0] beats_q;
  logic [Entries-1:0] last_q;
  logic [Entries-1:0] arrived_q;
  logic [Entries-1:0][BeatsPerLine-1:0] err_q;
  logic [Entries-1:0] head_q;
  logic [Entries-1:0] tail_q;
  logic [Entries-1:0] has_next_q;
  logic [Entries-1:0][IdxWidth-1:0] next_q;
  logic [Entries-1:0] started_q;
  logic [Entries-1:0][SlotWidth-1:0] slot_q;

  // Free entry, found one cycle ahead
  logic free_valid_q;
  logic [IdxWidth-1:0] free_idx_q;
  logic [Entries-1:0] free_after_alloc;
  logic free_found;
  logic [IdxWidth-1:0] free_next;

  always_comb begin
    free_after_alloc = ~valid_q;
    if (alloc_i) begin
      free_after_alloc[free_idx_q] = 1'b0;
    end
    free_found = |free_after_alloc;
    free_next  = '0;
    for (int e = Entries - 1; e >= 0; e--) begin
      if (free_after_alloc[e]) begin
        free_next = IdxWidth'(e);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_valid_q <= 1'b0;
      free_idx_q   <= '0;
    end else begin
      free_valid_q <= free_found;
      free_idx_q   <= free_next;
    end
  end

  assign free_valid_o = free_valid_q;
  assign free_idx_o   = free_idx_q;

  logic [IdxWidth-1:0] alloc_idx;

  assign alloc_idx = free_idx_q;

  // Same-ID tail lookup
  logic [Entries-1:0] tail_match;
  logic pred_found;
  logic [IdxWidth-1:0] pred_idx;

  always_comb begin
    pred_idx = '0;
    for (int unsigned e = 0; e < Entries; e++) begin
      tail_match[e] = valid_q[e] && tail_q[e] && (id_q[e] == alloc_id_i);
      if (tail_match[e]) begin
        pred_idx = IdxWidth'(e);
      end
    end
    pred_found = |tail_match;
  end

  // Arriving line
  logic [IdxWidth-1:0] line_entry;
  line_halves_t line_halves;
  logic arrive_head;

  assign line_entry = rd_line_i.tag[IdxWidth-1:0];
  assign line_halves = line_halves_t'(rd_line_i.data);
  assign arrive_head = rd_line_valid_i && valid_q[line_entry] && head_q[line_entry] &&
      !started_q[line_entry];

  // Ready chain heads
  logic [Entries-1:0] ready;
  logic turn_any;
  logic [SlotWidth-1:0] turn_slot;
  logic [Entries-1:0] turn_match;
  logic [IdxWidth-1:0] turn_entry;

  // One ready head per slot, so the match is one-hot
  always_comb begin
    turn_entry = '0;
    for (int unsigned e = 0; e < Entries; e++) begin
      ready[e] = valid_q[e] && head_q[e] && !started_q[e] && arrived_q[e];
      turn_match[e] = ready[e] && (slot_q[e] == turn_slot);
      turn_entry |= {IdxWidth{turn_match[e]}} & IdxWidth'(e);
    end
  end

  // R engine state
  logic eng_active_q;
  logic [IdxWidth-1:0] eng_entry_q;
  logic [OffsetWidth-1:0] eng_offset_q;
  logic [2:0] eng_size_q;
  logic [OffsetWidth-1:0] eng_wrap_q;
  logic [CountWidth-1:0] eng_left_q;
  logic eng_last_q;
  logic [ReqIdWidth-1:0] eng_id_q;
  logic [SlotWidth-1:0] eng_slot_q;

  // RAM read in flight and its beat
  logic ram_pending_q;
  logic ram_half_q;
  hyd_req_r_t ram_beat_q;

  // Half line kept from the last arrival
  logic hold_valid_q;
  logic [IdxWidth-1:0] hold_entry_q;
  logic hold_half_q;
  logic [DataWidth-1:0] hold_data_q;

  // R queue
  hyd_req_r_t queue_data;
  hyd_req_r_t queue_out;
  logic queue_push;
  logic queue_empty;
  logic queue_full;
  logic [QueueCountWidth-1:0] queue_count;
  logic queue_space;

  assign queue_space = (QueueCountWidth'(queue_count) + QueueCountWidth'(ram_pending_q)) <
      QueueCountWidth'(QueueDepth);

  // Start straight from the arriving line when nothing else waits
  logic direct_start;

  assign direct_start = arrive_head && !eng_active_q && !turn_any && queue_space && !ram_pending_q;

  // Current beat
  logic cur_active;
  logic [IdxWidth-1:0] cur_entry;
  logic [OffsetWidth-1:0] cur_offset;
  logic [2:0] cur_size;
  logic [OffsetWidth-1:0] cur_wrap;
  logic [CountWidth-1:0] cur_left;
  logic cur_last;
  logic [ReqIdWidth-1:0] cur_id;
  logic [SlotWidth-1:0] cur_slot;
  logic cur_half;
  logic from_line;
  logic from_hold;
  logic from_ram;
  logic issue;
  logic finish;
  logic cur_err;
  logic [DataWidth-1:0] direct_data;
  logic [OffsetWidth-1:0] next_offset;

  always_comb begin
    if (eng_active_q) begin
      cur_entry = eng_entry_q;
      cur_offset = eng_offset_q;
      cur_size = eng_size_q;
      cur_wrap = eng_wrap_q;
      cur_left = eng_left_q;
      cur_last = eng_last_q;
      cur_id = eng_id_q;
      cur_slot = eng_slot_q;
    end else begin
      cur_entry = line_entry;
      cur_offset = offset_q[line_entry];
      cur_size = size_q[line_entry];
      cur_wrap = wrap_q[line_entry];
      cur_left = beats_q[line_entry];
      cur_last = last_q[line_entry];
      cur_id = id_q[line_entry];
      cur_slot = slot_q[line_entry];
    end
  end

  // A started entry always has its line in the RAM by the next cycle. The held
  // half saves the RAM read in the cycle after the arrival, which would
  // otherwise leave a gap on R behind a bypassed first beat.
  assign cur_active = eng_active_q || direct_start;
  assign cur_half = cur_offset[OffsetWidth-1];
  assign from_line = !eng_active_q;
  assign from_hold = eng_active_q && hold_valid_q && (hold_entry_q == cur_entry) &&
      (hold_half_q == cur_half) && !ram_pending_q;
  assign from_ram = eng_active_q && !from_hold;
  assign issue = cur_active && queue_space;
  assign finish = issue && (cur_left == CountWidth'(1));
  assign cur_err = from_line ? rd_line_i.err[cur_half] : err_q[cur_entry][cur_half];
  assign direct_data = from_hold ? hold_data_q : line_halves[cur_half];

  // Next beat address inside the line; the wrap mask keeps FIXED and short WRAP in place
  function automatic logic [OffsetWidth-1:0] step_offset(
      logic [OffsetWidth-1:0] offset, logic [2:0] size, logic [OffsetWidth-1:0] wrap);
    logic [OffsetWidth-1:0] mask;
    logic [OffsetWidth-1:0] aligned;
    logic [OffsetWidth-1:0] stepped;
    mask = OffsetWidth'((7'd1 << size) - 7'd1);
    aligned = offset & ~mask;
    stepped = aligned + OffsetWidth'(7'd1 << size);
    return (aligned & ~wrap) | (stepped & wrap);
  endfunction

  assign next_offset = step_offset(cur_offset, cur_size, cur_wrap);

  // Next piece
  //
  // Waiting chains go first in turn order. With none waiting, a line arriving
  // for a chain head starts next, and then the successor of the finishing
  // piece, which has just had its turn.
  logic [IdxWidth-1:0] wake_entry;
  logic wake_ready;
  logic arrive_ready;
  logic load_grant;
  logic [IdxWidth-1:0] grant_idx;
  logic [SlotWidth-1:0] grant_slot;

  assign wake_entry = next_q[cur_entry];
  assign wake_ready = finish && has_next_q[cur_entry] &&
      (arrived_q[wake_entry] || (rd_line_valid_i && (line_entry == wake_entry)));
  assign arrive_ready = arrive_head && !direct_start;
  assign load_grant = (turn_any || arrive_ready || wake_ready) && (!eng_active_q || finish);

  always_comb begin
    if (turn_any) begin
      grant_idx  = turn_entry;
      grant_slot = turn_slot;
    end else if (arrive_ready) begin
      grant_idx  = line_entry;
      grant_slot = slot_q[line_entry];
    end else begin
      grant_idx  = wake_entry;
      grant_slot = cur_slot;
    end
  end

  // Look-ahead start
  //
  // A piece that finishes on a direct beat leaves the RAM read port idle, so
  // the first beat of the next entry is read in that same cycle when its line
  // is already in the RAM. Otherwise R idles for a cycle at every such
  // hand-over. A one-beat entry takes the normal start instead.
  logic look_ahead;
  logic head_half;
  logic queue_room_two;
  hyd_req_r_t look_beat;

  assign head_half = offset_q[grant_idx][OffsetWidth-1];
  assign queue_room_two = (QueueCountWidth'(queue_count) + QueueCountWidth'(2)) <=
      QueueCountWidth'(QueueDepth);
  assign look_ahead = load_grant && finish && !from_ram && queue_room_two &&
      arrived_q[grant_idx] && (beats_q[grant_idx] > CountWidth'(1));

  always_comb begin
    look_beat.id   = id_q[grant_idx];
    look_beat.data = '0;
    look_beat.resp = err_q[grant_idx][head_half] ? RespSlverr : RespOkay;
    look_beat.last = 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eng_active_q <= 1'b0;
      eng_entry_q <= '0;
      eng_offset_q <= '0;
      eng_size_q <= '0;
      eng_wrap_q <= '0;
      eng_left_q <= '0;
      eng_last_q <= 1'b0;
      eng_id_q <= '0;
      eng_slot_q <= '0;
    end else if (load_grant) begin
      eng_active_q <= 1'b1;
      eng_entry_q  <= grant_idx;
      eng_size_q   <= size_q[grant_idx];
      eng_wrap_q   <= wrap_q[grant_idx];
      if (look_ahead) begin
        eng_offset_q <= step_offset(offset_q[grant_idx], size_q[grant_idx], wrap_q[grant_idx]);
        eng_left_q   <= beats_q[grant_idx] - 1'b1;
      end else begin
        eng_offset_q <= offset_q[grant_idx];
        eng_left_q   <= beats_q[grant_idx];
      end
      eng_last_q <= last_q[grant_idx];
      eng_id_q   <= id_q[grant_idx];
      eng_slot_q <= grant_slot;
    end else if (finish) begin
      eng_active_q <= 1'b0;
    end else if (issue) begin
      eng_active_q <= 1'b1;
      eng_entry_q <= cur_entry;
      eng_offset_q <= next_offset;
      eng_size_q <= cur_size;
      eng_wrap_q <= cur_wrap;
      eng_left_q <= cur_left - 1'b1;
      eng_last_q <= cur_last;
      eng_id_q <= cur_id;
      eng_slot_q <= cur_slot;
    end
  end

  // Line data RAM, a line per entry. A read returns both halves and the
  // pending half picks one, which keeps one macro width for the reduced and
  // full entry counts.
  logic ram_read;
  logic [IdxWidth-1:0] ram_entry;
  logic ram_half;
  line_halves_t ram_rdata;

  assign ram_read  = (issue && from_ram) || look_ahead;
  assign ram_entry = look_ahead ? grant_idx : cur_entry;
  assign ram_half  = look_ahead ? head_half : cur_half;

  hyd_ram_1r1w #(
      .Depth(Entries),
      .Width(LineDataWidth),
      .MaskWidth(1)
  ) u_data (
      .clk_i(clk_i),
      .re_i(ram_read),
      .raddr_i(ram_entry),
      .rdata_o(ram_rdata),
      .we_i(rd_line_valid_i),
      .waddr_i(line_entry),
      .wmask_i(1'b1),
      .wdata_i(rd_line_i.data)
  );

  // Beat description
  hyd_req_r_t issue_beat;

  always_comb begin
    issue_beat.id   = cur_id;
    issue_beat.data = direct_data;
    issue_beat.resp = cur_err ? RespSlverr : RespOkay;
    issue_beat.last = cur_last && (cur_left == CountWidth'(1));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_pending_q <= 1'b0;
      ram_half_q <= 1'b0;
      ram_beat_q <= '0;
    end else begin
      ram_pending_q <= ram_read;
      if (ram_read) begin
        ram_half_q <= ram_half;
      end
      if (look_ahead) begin
        ram_beat_q <= look_beat;
      end else if (ram_read) begin
        ram_beat_q <= issue_beat;
      end
    end
  end

  // Held half: the second beat of a piece started from the line, or else the
  // first beat of the arriving entry, which may start in the next cycle
  logic hold_half;

  assign hold_half = direct_start ? next_offset[OffsetWidth-1] : offset_q[line_entry][OffsetWidth-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= 1'b0;
      hold_entry_q <= '0;
      hold_half_q  <= 1'b0;
    end else begin
      hold_valid_q <= rd_line_valid_i;
      if (rd_line_valid_i) begin
        hold_entry_q <= line_entry;
        hold_half_q  <= hold_half;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_line_valid_i) begin
      hold_data_q <= line_halves[hold_half];
    end
  end

  // RAM reads and direct beats never push in the same cycle: a direct beat
  // waits for an idle RAM read port, and a look-ahead read only follows a
  // direct push
  always_comb begin
    if (ram_pending_q) begin
      queue_data = ram_beat_q;
      queue_data.data = ram_rdata[ram_half_q];
    end else begin
      queue_data = issue_beat;
    end
  end

  assign queue_push = ram_pending_q || (issue && !from_ram);

  hyd_fifo #(
      .Depth(QueueDepth),
      .T(hyd_req_r_t)
  ) u_r_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (queue_push),
      .data_i (queue_data),
      .full_o (queue_full),
      .pop_i  (r_valid_o && r_ready_i),
      .data_o (queue_out),
      .empty_o(queue_empty),
      .count_o(queue_count)
  );

  assign r_valid_o = !queue_empty;
  assign r_o = queue_out;

  // An entry is freed with its last beat, because its line came before its start
  assign release_o = finish;

  // Chain slots
  //
  // A new entry joins the chain of its ARID's tail and takes the chain's slot,
  // even when that tail finishes in this very cycle. Otherwise it opens a
  // chain in a free slot. A chain gives its slot back when its last entry
  // finishes with no successor.
  logic pred_drains;
  logic new_chain;
  logic [SlotWidth-1:0] free_slot;
  logic [SlotWidth-1:0] alloc_slot;
  logic chain_ends;
  logic start;
  logic [SlotWidth-1:0] start_slot;

  assign pred_drains = finish && (cur_entry == pred_idx);
  assign new_chain = alloc_i && !pred_found;
  assign alloc_slot = pred_found ? slot_q[pred_idx] : free_slot;
  assign chain_ends = finish && !has_next_q[cur_entry] && !(alloc_i && pred_found && pred_drains);
  assign start = load_grant || direct_start;
  assign start_slot = load_grant ? grant_slot : cur_slot;

  hyd_port_turn #(
      .Slots(Slots)
  ) u_turn (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .free_slot_o  (free_slot),
      .open_i       (new_chain),
      .close_i      (chain_ends),
      .close_slot_i (cur_slot),
      .arrive_i     (arrive_head),
      .arrive_slot_i(slot_q[line_entry]),
      .wake_i       (wake_ready),
      .wake_slot_i  (cur_slot),
      .turn_valid_o (turn_any),
      .turn_slot_o  (turn_slot),
      .start_i      (start),
      .start_slot_i (start_slot)
  );

  // Entry updates
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      id_q <= '0;
      offset_q <= '0;
      size_q <= '0;
      wrap_q <= '0;
      beats_q <= '0;
      last_q <= '0;
      arrived_q <= '0;
      err_q <= '0;
      head_q <= '0;
      tail_q <= '0;
      has_next_q <= '0;
      next_q <= '0;
      started_q <= '0;
      slot_q <= '0;
    end else begin
      // Line arrival
      if (rd_line_valid_i) begin
        arrived_q[line_entry] <= 1'b1;
        err_q[line_entry] <= rd_line_i.err;
      end

      // Start
      if (load_grant) begin
        started_q[grant_idx] <= 1'b1;
      end
      if (direct_start) begin
        started_q[line_entry] <= 1'b1;
      end

      // Drained on R: free the entry and wake the same-ID successor
      if (finish) begin
        valid_q[cur_entry] <= 1'b0;
        tail_q[cur_entry]  <= 1'b0;
        if (has_next_q[cur_entry]) begin
          head_q[next_q[cur_entry]] <= 1'b1;
        end
      end

      // Allocation links behind the same-ID tail
      if (alloc_i) begin
        valid_q[alloc_idx] <= 1'b1;
        id_q[alloc_idx] <= alloc_id_i;
        offset_q[alloc_idx] <= alloc_offset_i;
        size_q[alloc_idx] <= alloc_size_i;
        wrap_q[alloc_idx] <= alloc_wrap_i;
        beats_q[alloc_idx] <= alloc_beats_i;
        last_q[alloc_idx] <= alloc_last_i;
        arrived_q[alloc_idx] <= 1'b0;
        err_q[alloc_idx] <= '0;
        started_q[alloc_idx] <= 1'b0;
        tail_q[alloc_idx] <= 1'b1;
        has_next_q[alloc_idx] <= 1'b0;
        head_q[alloc_idx] <= !pred_found || pred_drains;
        slot_q[alloc_idx] <= alloc_slot;
        if (pred_found && !pred_drains) begin
          tail_q[pred_idx] <= 1'b0;
          has_next_q[pred_idx] <= 1'b1;
          next_q[pred_idx] <= alloc_idx;
        end
      end
    end
  end

  assign entry_id_o = id_q;
  assign idle_o = !(|valid_q) && queue_empty && !ram_pending_q;

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // R handshake stability
  assert property (r_valid_o && !r_ready_i |=> r_valid_o && $stable(r_o))
  else $error("hyd_port_rob: R changed before RREADY");

  // No overflow, no stray lines
  assert property (alloc_i |-> free_valid_q && !valid_q[alloc_idx])
  else $error("hyd_port_rob: allocation into a busy entry");
  assert property (rd_line_valid_i |-> valid_q[line_entry] && !arrived_q[line_entry])
  else $error("hyd_port_rob: line for a free entry or arrived twice");
  assert property (queue_push |-> !queue_full)
  else $error("hyd_port_rob: R queue overflow");
  assert property (ram_pending_q |-> !(issue && !from_ram))
  else $error("hyd_port_rob: two pushes in one cycle");
  assert property ($onehot0(tail_match))
  else $error("hyd_port_rob: two tails for one ARID");
  assert property (eng_active_q |-> valid_q[eng_entry_q] && arrived_q[eng_entry_q])
  else $error("hyd_port_rob: engine on an entry without its line");
  assert property (release_o |-> valid_q[cur_entry] && (arrived_q[cur_entry] || from_line))
  else $error("hyd_port_rob: entry freed before its line arrived");

  // Slots follow the chains
  logic [Slots-1:0] slot_has_entry;
  logic [Slots-1:0] slot_has_ready;
  logic [Slots-1:0] slot_heads_ok;

  always_comb begin
    slot_has_entry = '0;
    slot_has_ready = '0;
    for (int unsigned s = 0; s < Slots; s++) begin
      int unsigned heads;
      heads = 0;
      for (int unsigned e = 0; e < Entries; e++) begin
        if (valid_q[e] && slot_q[e] == SlotWidth'(s)) begin
          slot_has_entry[s] = 1'b1;
          heads += int'(head_q[e]);
        end
        if (ready[e] && slot_q[e] == SlotWidth'(s)) begin
          slot_has_ready[s] = 1'b1;
        end
      end
      slot_heads_ok[s] = !slot_has_entry[s] || heads == 1;
    end
  end

  assert property (u_turn.busy_q == slot_has_entry)
  else $error("hyd_port_rob: slot busy flags differ from the chains");
  assert property (u_turn.ready_q == slot_has_ready)
  else $error("hyd_port_rob: slot ready flags differ from the chain heads");
  assert property (&slot_heads_ok)
  else $error("hyd_port_rob: a chain without exactly one head");
  assert property (turn_any |-> $onehot(turn_match))
  else $error("hyd_port_rob: no single ready head in the turn slot");
  assert property (load_grant |-> valid_q[grant_idx] && !started_q[grant_idx])
  else $error("hyd_port_rob: started an entry that is not waiting");
  assert property (direct_start |-> !turn_any)
  else $error("hyd_port_rob: arriving line started ahead of a waiting chain");
  assert property (look_ahead |-> !ram_pending_q)
  else $error("hyd_port_rob: look-ahead read beside a pending read");
  assert property (look_ahead |=> queue_push)
  else $error("hyd_port_rob: look-ahead beat lost");

  // A started piece is streamed to its end before another starts
  logic open_q;
  logic [IdxWidth-1:0] open_entry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      open_entry_q <= '0;
    end else if (look_ahead) begin
      open_q <= 1'b1;
      open_entry_q <= grant_idx;
    end else if (issue) begin
      open_q <= !finish;
      open_entry_q <= cur_entry;
    end
  end

  assert property (issue && open_q |-> cur_entry == open_entry_q)
  else $error("hyd_port_rob: R interleaved inside a line piece");
`endif

endmodule
