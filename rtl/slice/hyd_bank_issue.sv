// Issue stage of one bank
//
// Every cycle one operation goes to S0: a fill pass first, then a request,
// with the walker in its guaranteed slots and otherwise behind the requests.
// Each port's read entries, each port's write entries and the wait queue's
// head are requesters of their own, served round robin, and inside a requester
// the oldest eligible entry goes. Array reservations are kept per sub-bank by
// hyd_bank_resv. A waiter for any MSHR issues with the MSHR reserved for its
// bank, the oldest by the port's stamps, or a queue head takes an unreserved
// one while the reservations allow it.
module hyd_bank_issue
  import hyd_pkg::*;
  import hyd_slice_pkg::*;
#(
    parameter hyd_cfg_t Cfg = HydArrayCfg,
    parameter int unsigned BankId = 0
) (
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    input  logic                                                 init_done_i,
    input  logic          [Cfg.NumReqPorts-1:0]                  req_valid_i,
    input  hyd_line_req_t [Cfg.NumReqPorts-1:0]                  req_i,
    output logic          [Cfg.NumReqPorts-1:0][NumReqKinds-1:0] credit_o,
    input  logic                                                 fill_valid_i,
    input  logic          [   MshrIdxWidth-1:0]                  fill_idx_i,
    input  logic          [  LineAddrWidth-1:0]                  fill_line_i,
    input  logic                                                 fill_hold_i,
    output logic                                                 fill_issue_o,
    input  logic                                                 walk_valid_i,
    input  hyd_op_e                                              walk_op_i,
    input  logic          [  LineAddrWidth-1:0]                  walk_line_i,
    output logic                                                 walk_issue_o,
    input  logic                                                 walk_slot_i,
    input  logic                                                 walk_urgent_i,
    input  logic                                                 wbb_ok_i,
    input  logic                                                 wbb_walker_ok_i,
    input  logic                                                 wbb_spare_i,
    input  logic                                                 wbb_walker_first_i,
    output logic                                                 wbb_want_o,
    output logic                                                 wbb_hint_o,
    output logic                                                 wbb_reserve_o,
    input  logic          [  NumPartitions-1:0]                  at_cap_i,
    input  logic                                                 write_through_i,
    input  logic                                                 hold_writes_i,
    input  logic          [   Cfg.NumMshrs-1:0]                  mshr_release_i,
    input  logic          [   Cfg.NumMshrs-1:0]                  mshr_full_i,
    input  logic                                                 token_valid_i,
    input  logic          [   MshrIdxWidth-1:0]                  token_idx_i,
    output logic                                                 token_done_o,
    input  logic                                                 head_take_ok_i,
    input  logic                                                 pool_closed_i,
    output logic                                                 waiter_valid_o,
    output logic          [       AgeWidth-1:0]                  waiter_age_o,
    output logic                                                 waiting_o,
    output logic                                                 queue_busy_o,
    input  logic          [Cfg.NumReqPorts-1:0]                  rd_pop_i,
    input  logic          [Cfg.NumReqPorts-1:0]                  ack_pop_i,
    output hyd_op_t                                              s0_o,
    output logic          [  LineMaskWidth-1:0]                  s0_mask_o,
    output logic          [  LineDataWidth-1:0]                  s0_data_o,
    input  logic                                                 s1_req_i,
    input  logic          [   SlotIdxWidth-1:0]                  s1_slot_i,
    input  logic                                                 s1_accept_i,
    input  logic                                                 s1_wait_any_i,
    input  logic                                                 s1_wait_mshr_i,
    input  logic                                                 s1_retry_i,
    input  logic          [   MshrIdxWidth-1:0]                  s1_wait_idx_i,
    input  logic                                                 s1_rd_release_i,
    input  logic                                                 s1_ack_release_i,
    input  logic                                                 s1_token_i,
    output logic                                                 idle_o
);

  localparam int unsigned NumPorts = Cfg.NumReqPorts;
  localparam int unsigned Depth = Cfg.ReqBufDepth;
  localparam int unsigned PerKind = NumPorts * Depth;
  localparam int unsigned NumEntries = 2 * PerKind;
  localparam int unsigned HeadSlot = NumEntries;
  localparam int unsigned NumSlots = NumEntries + 1;
  localparam int unsigned EntryIdxWidth = $clog2(NumEntries);
  localparam int unsigned SlotBits = $clog2(NumSlots);
  localparam int unsigned SliceBits = $clog2(Cfg.NumSlices);
  localparam int unsigned SetBits = $clog2(Cfg.SetsPerSlice);
  localparam int unsigned BankSetBits = SetBits - 1;
  localparam int unsigned BankSetLsb = SliceBits + 1;
  localparam int unsigned RdCreditWidth = $clog2(RspDepth + 1);
  localparam int unsigned AckCreditWidth = $clog2(AckDepth + 1);
  localparam int unsigned WalkWaitWidth = $clog2(AgeLimit + 1);
  localparam int unsigned PipeStages = 4;
  localparam int unsigned StageWidth = 3;

  // Requesters: read entries of each port, write entries of each port, the head
  localparam int unsigned NumRequesters = 2 * NumPorts + 1;
  localparam int unsigned HeadRequester = 2 * NumPorts;

  // Waiters for any MSHR: the write entries, then the queue head
  localparam int unsigned NumWaitSlots = PerKind + 1;
  localparam int unsigned HeadWait = PerKind;
  localparam int unsigned NumSources = NumPorts + 1;
  localparam int unsigned HeadSource = NumPorts;

  // Stage of the last array write, which ends the set hazard
  localparam logic [StageWidth-1:0] LastRead = 3'd2;
  localparam logic [StageWidth-1:0] LastWriteFull = 3'd2;
  localparam logic [StageWidth-1:0] LastWritePartial = 3'd4;
  localparam logic [StageWidth-1:0] LastFill = 3'd3;
  localparam logic [StageWidth-1:0] LastInit = 3'd0;
  localparam logic [StageWidth-1:0] LastWalk = 3'd3;

  typedef struct packed {
    logic valid;
    logic [SlotIdxWidth-1:0] slot;
    logic accept;
    logic wait_any;
    logic wait_mshr;
    logic retry;
    logic [MshrIdxWidth-1:0] wait_idx;
    logic rd_release;
    logic ack_release;
    logic token;
  } outcome_t;

  typedef struct packed {
    logic valid;
    logic [StageWidth-1:0] last;
    logic [BankSetBits-1:0] set;
  } hazard_t;

  function automatic logic [BankSetBits-1:0] bank_set(logic [LineAddrWidth-1:0] line);
    return line[BankSetLsb+:BankSetBits];
  endfunction

  function automatic int unsigned wait_slot(int unsigned place);
    return (place == HeadWait) ? HeadSlot : PerKind + place;
  endfunction

  function automatic int unsigned wait_source(int unsigned place);
    return (place == HeadWait) ? HeadSource : place / Depth;
  endfunction

  // Set hazard against every operation before its last write
  function automatic logic set_busy(hazard_t [PipeStages:1] hazard, logic [BankSetBits-1:0] set);
    logic busy;
    busy = 1'b0;
    for (int unsigned stage = 1; stage <= PipeStages; stage++) begin
      if (hazard[stage].valid && (hazard[stage].last >= StageWidth'(stage)) &&
          (hazard[stage].set == set)) begin
        busy = 1'b1;
      end
    end
    return busy;
  endfunction

  // Request buffers
  logic [NumEntries-1:0] entry_valid;
  logic [NumEntries-1:0] entry_arrive;
  logic [NumEntries-1:0] entry_inflight;
  logic [NumEntries-1:0] entry_blocked;
  logic [NumEntries-1:0][Depth-1:0] entry_ahead;
  logic [NumEntries-1:0] entry_wait_any;
  logic [NumEntries-1:0] entry_wait_mshr;
  logic [NumEntries-1:0] entry_wb_need;
  logic [NumEntries-1:0] entry_full;
  hyd_line_req_t [NumEntries-1:0] entry_view;
  logic [LineMaskWidth-1:0] entry_mask;
  logic [LineDataWidth-1:0] entry_data;
  logic entry_idle;

  // Wait queue
  logic queue_push;
  logic queue_requeue;
  hyd_wait_entry_t queue_entry;
  logic head_valid;
  logic head_ready;
  hyd_wait_entry_t head;
  logic head_issue;
  logic head_leave;
  logic head_order_load;
  logic [AgeWidth-1:0] head_order_age;
  logic head_next_pending;
  logic queue_busy;

  // Issue state
  logic [NumWaitSlots-1:0][NumWaitSlots-1:0] older_q;
  logic [NumPorts-1:0][RdCreditWidth-1:0] rd_credit_q;
  logic [NumPorts-1:0][AckCreditWidth-1:0] ack_credit_q;
  outcome_t outcome_q;
  logic [NumPartitions-1:0] at_cap_q;
  hazard_t [PipeStages:1] hazard_q;
  logic token_spent_q;
  logic waiter_valid_q;
  logic [AgeWidth-1:0] waiter_age_q;
  logic waiting_q;
  logic [AgeWidth-1:0] report_age;
  logic report_valid;
  logic [WalkWaitWidth-1:0] walk_wait_q;
  logic wbb_hint_q;
  logic [LineAddrWidth-1:0] issue_line;

  logic [NumSlots-1:0][LineAddrWidth-1:0] slot_line;
  logic [NumSlots-1:0] slot_write;
  logic [NumSlots-1:0] slot_reserve;
  logic [NumSlots-1:0] slot_partial;
  logic [NumSlots-1:0] slot_full;
  logic [NumSlots-1:0] slot_sub;
  hyd_line_info_t [NumSlots-1:0] slot_info;
  logic [NumWaitSlots-1:0] wait_load;
  logic [NumWaitSlots-1:0][AgeWidth-1:0] wait_age;
  logic [NumWaitSlots-1:0] waiter;
  logic [NumWaitSlots-1:0] oldest_waiter;
  logic [NumWaitSlots-1:0] second_waiter;
  logic [NumWaitSlots-1:0][NumWaitSlots-1:0] waiters_ahead;
  logic [NumSlots-1:0] slot_oldest_waiter;
  logic [NumSlots-1:0] ready;
  logic [NumSlots-1:0] short_hold;
  logic [NumSlots-1:0] pending;
  logic [NumSlots-1:0] oldest_pending;
  logic [NumSlots-1:0] resv_ok;
  logic [NumSlots-1:0] candidate;
  logic [NumSlots-1:0] eligible;
  logic [NumSlots-1:0] first_in_requester;
  logic [NumRequesters-1:0] requester_ready;
  logic [NumRequesters-1:0] requester_pending;
  logic [NumRequesters-1:0] turn_ready;
  logic [NumRequesters-1:0] owner;
  logic owner_ready;
  logic [NumRequesters-1:0] fill_in_grant;
  logic [NumRequesters-1:0] grant;
  logic [NumSlots-1:0] pick_any;
  logic [NumSlots-1:0] pick;
  hyd_line_info_t pick_info;
  logic pick_partial;
  logic pick_full;
  logic pick_reserve;
  logic pick_write;
  logic token_usable;
  logic head_take;
  logic fill_ready;
  logic walk_ready;
  logic fill_candidate;
  logic walk_candidate;
  logic fill_eligible;
  logic walk_eligible;
  logic walk_aged;
  logic walk_first;
  logic fill_yield;
  logic fill_yielded_q;
  logic owner_light;
  logic request_ready;
  logic wbb_ok_other;
  logic [SubBanks-1:0][NumResvKinds-1:0] sub_ok;
  hyd_resv_e issue_kind;
  hyd_resv_e walk_kind;
  logic issue_request;
  logic issue_entry;
  logic [SlotBits-1:0] issue_slot;
  logic [EntryIdxWidth-1:0] issue_entry_idx;
  logic [PortIdWidth-1:0] issue_port;
  logic issue_write;
  logic issue_token;
  logic outcome_entry;
  logic outcome_head;
  logic outcome_read;
  logic [PortIdWidth-1:0] outcome_port;
  hazard_t issue_hazard;

  hyd_req_buf #(
      .Cfg(Cfg),
      .BankId(BankId)
  ) u_req_buf (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_valid_i(req_valid_i),
      .req_i(req_i),
      .credit_o(credit_o),
      .valid_o(entry_valid),
      .arrive_o(entry_arrive),
      .inflight_o(entry_inflight),
      .blocked_o(entry_blocked),
      .ahead_o(entry_ahead),
      .wait_any_o(entry_wait_any),
      .wait_mshr_o(entry_wait_mshr),
      .wb_need_o(entry_wb_need),
      .full_o(entry_full),
      .view_o(entry_view),
      .issue_i(issue_entry),
      .issue_slot_i(issue_entry_idx),
      .data_pick_i(pick_any[NumEntries-1:PerKind]),
      .issue_mask_o(entry_mask),
      .issue_data_o(entry_data),
      .outcome_valid_i(outcome_q.valid && outcome_entry),
      .outcome_slot_i(EntryIdxWidth'(outcome_q.slot)),
      .outcome_free_i(outcome_q.accept || outcome_read),
      .outcome_wait_any_i(outcome_q.wait_any),
      .outcome_wait_mshr_i(outcome_q.wait_mshr),
      .outcome_retry_i(outcome_q.retry),
      .outcome_wait_idx_i(outcome_q.wait_idx),
      .mshr_release_i(mshr_release_i),
      .idle_o(entry_idle)
  );

  // Reads that S1 turned away enter the queue, the head among them
  assign outcome_entry = int'(outcome_q.slot) < NumEntries;
  assign outcome_head  = int'(outcome_q.slot) == HeadSlot;
  assign outcome_read  = int'(outcome_q.slot) < PerKind;

  // Entry S1 answered, by compare, because the slot code can name entries past
  // the last one
  hyd_wait_entry_t outcome_view;

  always_comb begin
    outcome_view = '0;
    for (int unsigned i = 0; i < NumEntries; i++) begin
      if (int'(outcome_q.slot) == i) begin
        outcome_view = '{
            line: entry_view[i].line,
            port: entry_view[i].port,
            tag: entry_view[i].tag,
            age: entry_view[i].age,
            crit_beat: entry_view[i].crit_beat,
            part: entry_view[i].part,
            stash: entry_view[i].stash,
            window_hit: entry_view[i].window_hit,
            wait_any: 1'b0,
            wait_idx: '0
        };
      end
    end
    outcome_view.wait_any = outcome_q.wait_any;
    outcome_view.wait_idx = outcome_q.wait_idx;
  end

  assign outcome_port = outcome_head ? head.port : outcome_view.port;
  assign queue_push = outcome_q.valid && !outcome_q.accept && (outcome_read || outcome_head);
  assign queue_requeue = outcome_head;
  assign head_leave = outcome_q.valid && outcome_head;

  always_comb begin
    queue_entry = outcome_view;
    if (outcome_head) begin
      queue_entry = head;
      queue_entry.wait_any = outcome_q.wait_any;
      queue_entry.wait_idx = outcome_q.wait_idx;
    end
  end

  hyd_wait_queue #(
      .Cfg(Cfg)
  ) u_wait_queue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_i(queue_push),
      .push_requeue_i(queue_requeue),
      .push_entry_i(queue_entry),
      .mshr_full_i(mshr_full_i),
      .head_valid_o(head_valid),
      .head_ready_o(head_ready),
      .head_o(head),
      .head_issue_i(head_issue),
      .head_leave_i(head_leave),
      .order_load_o(head_order_load),
      .order_age_o(head_order_age),
      .next_pending_o(head_next_pending),
      .busy_o(queue_busy)
  );

  // A new read that misses goes behind the queued ones while any is waiting,
  // and while the pool is closed
  assign queue_busy_o = pool_closed_i || queue_busy || queue_push;

  // Fields of every slot: the entries, then the queue head
  always_comb begin
    for (int unsigned i = 0; i < NumEntries; i++) begin
      slot_line[i] = entry_view[i].line;
      slot_write[i] = entry_view[i].write;
      slot_reserve[i] = entry_view[i].write &&
          (write_through_i || at_cap_q[entry_view[i].part] || (entry_valid[i] && entry_wb_need[i]));
      slot_partial[i] = entry_view[i].write && !entry_full[i];
      slot_full[i] = entry_full[i];
      slot_info[i] = line_info(entry_view[i]);
    end
    slot_line[HeadSlot] = head.line;
    slot_write[HeadSlot] = 1'b0;
    slot_reserve[HeadSlot] = 1'b0;
    slot_partial[HeadSlot] = 1'b0;
    slot_full[HeadSlot] = 1'b0;
    slot_info[HeadSlot] = '{
        write: 1'b0,
        line: head.line,
        port: head.port,
        tag: head.tag,
        age: head.age,
        crit_beat: head.crit_beat,
        part: head.part,
        stash: head.stash,
        window_hit: head.window_hit,
        event_id: '0,
        event_en: 1'b0
    };
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      slot_sub[slot] = sub_bank(Cfg, slot_line[slot]);
    end
  end

  // Age order of the waiters for any MSHR: older_q[a][b] is set while waiter
  // slot a holds an older request than slot b. A landing write, or a new stamp
  // of the head's place, is compared once with the stamps held, and those
  // landing together with each other, ties going to the lower slot.
  logic [NumSources-1:0][AgeWidth-1:0] source_age;
  logic [NumSources-1:0][NumWaitSlots-1:0] source_older;
  logic [NumSources-1:0][NumSources-1:0] source_before;

  always_comb begin
    for (int unsigned waiter_idx = 0; waiter_idx < PerKind; waiter_idx++) begin
      wait_load[waiter_idx] = entry_arrive[PerKind+waiter_idx];
      wait_age[waiter_idx]  = entry_view[PerKind+waiter_idx].age;
    end
    wait_load[HeadWait] = head_order_load;
    wait_age[HeadWait]  = head_order_age;
    for (int unsigned port = 0; port < NumPorts; port++) begin
      source_age[port] = req_i[port].age;
    end
    source_age[HeadSource] = head_order_age;
    for (int unsigned source = 0; source < NumSources; source++) begin
      for (int unsigned slot = 0; slot < NumWaitSlots; slot++) begin
        source_older[source][slot] = age_older(source_age[source], wait_age[slot]);
      end
      for (int unsigned other = 0; other < NumSources; other++) begin
        source_before[source][other] = age_older(source_age[source], source_age[other]) ||
            ((source_age[source] == source_age[other]) && (source < other));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      older_q <= '0;
    end else begin
      for (int unsigned a = 0; a < NumWaitSlots; a++) begin
        for (int unsigned b = 0; b < NumWaitSlots; b++) begin
          if (a != b) begin
            if (wait_load[a] && wait_load[b]) begin
              older_q[a][b] <= source_before[wait_source(a)][wait_source(b)];
            end else if (wait_load[a]) begin
              older_q[a][b] <= source_older[wait_source(a)][b];
            end else if (wait_load[b]) begin
              older_q[a][b] <= !source_older[wait_source(b)][a];
            end
          end
        end
      end
    end
  end

  // Waiters for any MSHR: the oldest issues with its bank's reservation. Writes
  // held by a FLUSH_ALL don't count, so they never sit on a reservation that a
  // queued read could use.
  assign token_usable = token_valid_i && !token_spent_q;

  always_comb begin
    for (int unsigned waiter_idx = 0; waiter_idx < PerKind; waiter_idx++) begin
      waiter[waiter_idx] = entry_valid[PerKind+waiter_idx] && entry_wait_any[PerKind+waiter_idx] &&
          !entry_inflight[PerKind+waiter_idx] && !hold_writes_i;
    end
    // While the head is in flight, its place is kept for the read that follows
    // it. Otherwise a younger write would take the MSHR in the two cycles before
    // the next head shows.
    waiter[HeadWait] = (head_valid && head.wait_any) || head_next_pending;
    for (int unsigned slot = 0; slot < NumWaitSlots; slot++) begin
      for (int unsigned other = 0; other < NumWaitSlots; other++) begin
        waiters_ahead[slot][other] = waiter[other] && older_q[other][slot];
      end
      oldest_waiter[slot] = waiter[slot] && (waiters_ahead[slot] == '0);
    end

    // The next waiter has only the oldest ahead of it
    for (int unsigned slot = 0; slot < NumWaitSlots; slot++) begin
      second_waiter[slot] = waiter[slot] && !oldest_waiter[slot] &&
          ((waiters_ahead[slot] & ~oldest_waiter) == '0);
    end

    slot_oldest_waiter = '0;
    for (int unsigned waiter_idx = 0; waiter_idx < NumWaitSlots; waiter_idx++) begin
      slot_oldest_waiter[wait_slot(waiter_idx)] = oldest_waiter[waiter_idx];
    end
  end

  // Without a usable reservation the head may take an unreserved MSHR, once the
  // reservations have found it the oldest waiter left without one
  assign head_take = head.wait_any && oldest_waiter[HeadWait] && !token_usable && head_take_ok_i;

  // Array reservations of the operations in flight
  hyd_bank_resv u_resv (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .issue_i(s0_o.valid),
      .kind_i(issue_kind),
      .sub_i(sub_bank(Cfg, issue_line)),
      .ok_o(sub_ok)
  );

  assign walk_kind = (walk_op_i == OpInit) ? ResvInit : ResvWalk;

  // Write-back buffer entries: while the walker has first claim, the others
  // take an entry only when one per bank is left over for it. Waiting for the
  // walker to ask is not enough, because between two of its operations the
  // others would take every entry that frees.
  assign wbb_ok_other = wbb_walker_first_i ? wbb_spare_i : wbb_ok_i;

  // Read credit flags padded to every port code for the queue head's port
  logic [(1<<PortIdWidth)-1:0] head_credit_ok;

  always_comb begin
    head_credit_ok = '0;
    for (int unsigned port = 0; port < NumPorts; port++) begin
      head_credit_ok[port] = rd_credit_q[port] != '0;
    end
  end

  // Hold rules other than the array reservations
  always_comb begin
    for (int unsigned i = 0; i < NumEntries; i++) begin
      automatic int unsigned port = (i % PerKind) / Depth;
      automatic logic waiting;
      automatic logic credit_ok;
      waiting = entry_wait_mshr[i] ||
          (entry_wait_any[i] && !(token_usable && slot_oldest_waiter[i]));
      credit_ok = slot_write[i] ? (ack_credit_q[port] != '0) : (rd_credit_q[port] != '0);
      ready[i] = init_done_i && (entry_valid[i] || (entry_arrive[i] && !slot_reserve[i])) &&
          !entry_inflight[i] && !entry_blocked[i] && !waiting && credit_ok &&
          !(slot_write[i] && hold_writes_i);
    end
    ready[HeadSlot] = init_done_i && head_ready &&
        (!head.wait_any || (token_usable && oldest_waiter[HeadWait]) || head_take) &&
        head_credit_ok[head.port];
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      short_hold[slot] = set_busy(hazard_q, bank_set(slot_line[slot]));
    end
    fill_ready = init_done_i && fill_valid_i && !fill_hold_i &&
        !set_busy(hazard_q, bank_set(fill_line_i));
    walk_ready = walk_valid_i && !set_busy(hazard_q, bank_set(walk_line_i));
  end

  // Array reservations, from flops of hyd_bank_resv
  always_comb begin
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      resv_ok[slot] = sub_ok[slot_sub[slot]][slot_partial[slot]?ResvPartial : ResvLookup];
    end
    candidate = ready & ~short_hold & resv_ok;
    fill_candidate = fill_ready && sub_ok[sub_bank(Cfg, fill_line_i)][ResvFill];
    walk_candidate = walk_ready && ((walk_op_i == OpInit) ? sub_ok[sub_bank(Cfg, walk_line_i)][
                                    ResvInit] : sub_ok[sub_bank(Cfg, walk_line_i)][ResvWalk]);
  end

  always_comb begin
    wbb_want_o = fill_candidate || (walk_candidate && (walk_op_i == OpWalk));
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      pending[slot]  = ready[slot] && (!slot_reserve[slot] || wbb_ok_other);
      eligible[slot] = candidate[slot];
      if (slot_reserve[slot]) begin
        eligible[slot] = candidate[slot] && wbb_ok_other;
        wbb_want_o = wbb_want_o || candidate[slot];
      end
    end
    fill_eligible = fill_candidate && wbb_ok_other;
    walk_eligible = walk_candidate && ((walk_op_i != OpWalk) || (wbb_ok_i && wbb_walker_ok_i));
  end

  // Write-back entry hint for the other bank, straight from a flop. Every
  // request that can ask for an entry is a stored write, because a write that
  // arrives needing one waits a cycle in its buffer, so the hint covers every
  // request that asks in the next cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wbb_hint_q <= 1'b0;
    end else begin
      wbb_hint_q <= |(entry_valid[NumEntries-1:PerKind] | entry_arrive[NumEntries-1:PerKind]);
    end
  end

  assign wbb_hint_o = wbb_hint_q;

  // Oldest eligible entry of each requester; arrivals are younger than every
  // stored entry
  always_comb begin
    for (int unsigned i = 0; i < NumEntries; i++) begin
      first_in_requester[i] = eligible[i] &&
          ((eligible[(i/Depth)*Depth+:Depth] & entry_ahead[i]) == '0);
    end
    first_in_requester[HeadSlot] = eligible[HeadSlot];
    for (int unsigned requester = 0; requester < HeadRequester; requester++) begin
      requester_ready[requester] = eligible[requester*Depth+:Depth] != '0;
    end
    requester_ready[HeadRequester] = eligible[HeadSlot];
  end

  // Oldest pending entry of each requester: held only by its sub-bank's
  // reservations or its set's hazard, if at all. A requester's turn is taken
  // by this entry alone.
  always_comb begin
    for (int unsigned i = 0; i < NumEntries; i++) begin
      oldest_pending[i] = pending[i] && ((pending[(i/Depth)*Depth+:Depth] & entry_ahead[i]) == '0);
    end
    oldest_pending[HeadSlot] = pending[HeadSlot];
    for (int unsigned requester = 0; requester < HeadRequester; requester++) begin
      requester_pending[requester] = pending[requester*Depth+:Depth] != '0;
      turn_ready[requester] =
          (oldest_pending[requester*Depth+:Depth] & eligible[requester*Depth+:Depth]) != '0;
    end
    requester_pending[HeadRequester] = pending[HeadSlot];
    turn_ready[HeadRequester] = eligible[HeadSlot];
  end

  // Turns: the read requesters and the queue head take part, and a write
  // requester while it is pressed. The owner is the first requester from the
  // turn pointer that takes part and has a pending entry, and it is granted
  // once that entry is eligible. While a short hold keeps it back, or nothing
  // that takes part is pending, the pointer stays and the cycle goes to the
  // requesters with an eligible entry in a rotation of their own, from the
  // fill-in pointer. Otherwise a fill pass's reservations that land on the
  // owner's turn would send it to the back of the rotation every time.
  localparam int unsigned WriteWaitLimit = 32;
  localparam int unsigned WriteWaitWidth = $clog2(WriteWaitLimit + 1);

  logic [NumRequesters-1:0] turn_q;
  logic [NumRequesters-1:0] fill_in_q;
  logic [NumRequesters-1:0] turn_next;
  logic [NumRequesters-1:0] in_turns;
  logic [NumPorts-1:0][WriteWaitWidth-1:0] write_wait_q;
  logic [NumPorts-1:0] read_behind_write_q;
  logic [NumPorts-1:0] pressed;

  // First requester of a mask from a pointer on, wrapping around, one-hot
  function automatic logic [NumRequesters-1:0] first_from(logic [NumRequesters-1:0] request,
                                                          logic [NumRequesters-1:0] from);
    logic [NumRequesters-1:0] first;
    logic [NumRequesters-1:0] upper;
    first = '0;
    upper = request & from;
    for (int requester = NumRequesters - 1; requester >= 0; requester--) begin
      if (upper != '0 ? upper[requester] : request[requester]) begin
        first = '0;
        first[requester] = 1'b1;
      end
    end
    return first;
  endfunction

  // Pressed writes: the turn entry pending for the wait limit, a read of the
  // port waiting on one of the writes, or a write holding the bank's reserved
  // MSHR. The wait counts the cycles in which the requester has a pending
  // entry and ends only when its turn entry issues, so fill-ins of younger
  // writes of the port can't keep the oldest one out of the turns.
  logic [NumPorts-1:0] token_write_q;
  logic [ PerKind-1:0] mshr_waited_q;
  logic [ PerKind-1:0] released_q;
  logic [ PerKind-1:0] mshr_waiting;
  logic [ PerKind-1:0] outcome_mshr;
  logic [ PerKind-1:0] write_issue;
  logic [ PerKind-1:0] released_entry;
  logic [NumPorts-1:0] released;
  logic [NumPorts-1:0] turn_issue;

  // A write entry whose wait for the MSHR of its line has just ended takes its
  // requester's turns alone, with no other requester in them, until it issues.
  // Reads of another port that miss on the line would otherwise take a new
  // MSHR as the old one frees and send the write back to wait, every time.
  // Writes of the port that still wait are not pending, so they never hold the
  // released entry back from its requester's turn.
  always_comb begin
    for (int unsigned waiter_idx = 0; waiter_idx < PerKind; waiter_idx++) begin
      mshr_waiting[waiter_idx] = entry_valid[PerKind+waiter_idx] &&
          entry_wait_mshr[PerKind+waiter_idx];
      // An MSHR that frees between the lookup and its outcome also ends the
      // wait, which the buffer then never records
      outcome_mshr[waiter_idx] = outcome_q.valid && outcome_q.wait_mshr &&
          (int'(outcome_q.slot) == PerKind + waiter_idx);
      write_issue[waiter_idx] = pick[PerKind+waiter_idx];
      released_entry[waiter_idx] = (mshr_waited_q[waiter_idx] && !mshr_waiting[waiter_idx]) ||
          released_q[waiter_idx];
    end
    for (int unsigned port = 0; port < NumPorts; port++) begin
      released[port] = released_entry[port*Depth+:Depth] != '0;
      turn_issue[port] = issue_request &&
          ((pick_any[PerKind+port*Depth+:Depth] & oldest_pending[PerKind+port*Depth+:Depth]) != '0);
      pressed[port] = (write_wait_q[port] == WriteWaitWidth'(WriteWaitLimit)) ||
          read_behind_write_q[port] || token_write_q[port];
    end
    in_turns = '1;
    for (int unsigned port = 0; port < NumPorts; port++) begin
      in_turns[NumPorts+port] = pressed[port];
    end
    if (released != '0) begin
      in_turns = '0;
      for (int unsigned port = 0; port < NumPorts; port++) begin
        in_turns[NumPorts+port] = released[port];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_wait_q <= '0;
      read_behind_write_q <= '0;
      token_write_q <= '0;
      mshr_waited_q <= '0;
      released_q <= '0;
    end else begin
      mshr_waited_q <= mshr_waiting | outcome_mshr;
      released_q <= released_entry & entry_valid[NumEntries-1:PerKind] & ~mshr_waiting & ~write_issue;
      for (int unsigned port = 0; port < NumPorts; port++) begin
        automatic logic writes_left;
        writes_left = entry_valid[PerKind+port*Depth+:Depth] != '0;
        if (turn_issue[port] || !writes_left) begin
          write_wait_q[port] <= '0;
        end else if (requester_pending[NumPorts+port] &&
                     (write_wait_q[port] != WriteWaitWidth'(WriteWaitLimit))) begin
          write_wait_q[port] <= write_wait_q[port] + 1'b1;
        end
        read_behind_write_q[port] <=
            (entry_valid[port*Depth+:Depth] & entry_blocked[port*Depth+:Depth]) != '0;
        token_write_q[port] <= token_usable &&
            (slot_oldest_waiter[PerKind+port*Depth+:Depth] != '0);
      end
    end
  end

  assign owner = first_from(requester_pending & in_turns, turn_q);
  assign fill_in_grant = first_from(requester_ready, fill_in_q);
  assign owner_ready = (owner & turn_ready) != '0;
  assign grant = owner_ready ? owner : fill_in_grant;

  // A fill pass yields to an owner whose turn entry is eligible, at most once
  // between two passes of the bank. The limit counts passes, because the MSHR
  // file offers a bank a pass at most every other cycle. An entry that may
  // take a write-back entry gets no yield, because the two would race for it.
  // The yield selects between the pass's line and the picked line, which comes
  // later, so the path to the tag RAM address gains no gate.
  always_comb begin
    owner_light = owner[HeadRequester] && eligible[HeadSlot];
    for (int unsigned i = 0; i < NumEntries; i++) begin
      if (owner[i/Depth] && oldest_pending[i] && eligible[i] && !slot_reserve[i]) begin
        owner_light = 1'b1;
      end
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < NumEntries; i++) begin
      pick_any[i] = first_in_requester[i] && grant[i/Depth];
    end
    pick_any[HeadSlot] = first_in_requester[HeadSlot] && grant[HeadRequester];
    turn_next = '0;
    for (int unsigned requester = 1; requester < NumRequesters; requester++) begin
      turn_next[requester] = turn_next[requester-1] || grant[requester-1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_q <= '1;
      fill_in_q <= '1;
    end else if (issue_request) begin
      if (owner_ready) begin
        turn_q <= turn_next;
      end else begin
        fill_in_q <= turn_next;
      end
    end
  end

  // Fill passes first, then the walker in its guaranteed slot or when aged,
  // then requests. A guaranteed slot also goes ahead of a fill pass, and a
  // power-fail flush ranks directly below fill passes.
  assign walk_aged = walk_wait_q == WalkWaitWidth'(AgeLimit);

  // Which kind of operation goes is settled from the candidates alone. Every
  // requester with an eligible entry has a first one, so any eligible request
  // means a pick, and the round robin stays off the tag RAM enable.
  assign request_ready = eligible != '0;
  assign walk_first = walk_eligible && (walk_slot_i || walk_urgent_i || walk_aged);

  always_comb begin
    walk_issue_o = walk_eligible &&
        (walk_slot_i || (!fill_eligible && (walk_urgent_i || walk_aged || !request_ready)));
    fill_yield = fill_eligible && owner_light && !fill_yielded_q && !walk_first;
    fill_issue_o = fill_eligible && !(walk_slot_i && walk_eligible) && !fill_yield;
    issue_request = request_ready && (!fill_eligible || fill_yield) && !walk_first;
    pick = issue_request ? pick_any : '0;
  end

  always_comb begin
    issue_slot = '0;
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      if (pick[slot]) begin
        issue_slot = SlotBits'(slot);
      end
    end
  end

  assign issue_entry = issue_request && !pick[HeadSlot];
  assign head_issue = pick[HeadSlot];
  assign issue_write = pick_write;
  assign issue_entry_idx = EntryIdxWidth'(issue_slot);
  assign issue_port = pick_info.port;

  // Fields of the picked request as an AND-OR of the one-hot pick taken before
  // the issue decision, so the wide select does not wait for that decision
  always_comb begin
    pick_info = '0;
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      pick_info = pick_info | ({$bits(hyd_line_info_t) {pick_any[slot]}} & slot_info[slot]);
    end
    pick_partial = (pick_any & slot_partial) != '0;
    pick_full = (pick_any & slot_full) != '0;
    pick_reserve = (pick_any & slot_reserve) != '0;
    pick_write = (pick_any & slot_write) != '0;
  end
  assign issue_token = issue_request && token_usable && (pick & slot_oldest_waiter) != '0;

  // Line of the operation as an AND-OR of the one-hot pick, which keeps the
  // binary slot index off the way to the tag RAM. Fill passes and the walker's
  // first claim are settled without the requests, so only the request pick
  // itself is late. With nothing issued the line is the walker's and unused.
  logic [LineAddrWidth-1:0] pick_line;

  always_comb begin
    pick_line = '0;
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      pick_line = pick_line | ({LineAddrWidth{pick_any[slot]}} & slot_line[slot]);
    end
    if (fill_issue_o) begin
      issue_line = fill_line_i;
    end else if (walk_first || !request_ready) begin
      issue_line = walk_line_i;
    end else begin
      issue_line = pick_line;
    end
  end

  always_comb begin
    s0_o = '0;
    s0_o.line = issue_line;
    s0_mask_o = entry_mask;
    s0_data_o = entry_data;
    issue_hazard = '0;
    issue_kind = walk_kind;
    if (issue_request) begin
      s0_o.valid = 1'b1;
      s0_o.op = issue_write ? OpWrite : OpRead;
      s0_o.slot = SlotIdxWidth'(issue_slot);
      s0_o.port = issue_port;
      s0_o.token = issue_token;
      s0_o.mshr = token_idx_i;
      s0_o.queued = head_issue;
      s0_o.reserved = pick_reserve;
      s0_o.partial = pick_partial;
      s0_o.full = pick_full;
      s0_o.tag = pick_info.tag;
      s0_o.age = pick_info.age;
      s0_o.crit_beat = pick_info.crit_beat;
      s0_o.part = pick_info.part;
      s0_o.stash = pick_info.stash;
      s0_o.window_hit = pick_info.window_hit;
      s0_o.event_id = pick_info.event_id;
      s0_o.event_en = pick_info.event_en;
      issue_hazard.last = !issue_write ? LastRead :
          (pick_partial ? LastWritePartial : LastWriteFull);
      issue_kind = pick_partial ? ResvPartial : ResvLookup;
    end else if (fill_issue_o) begin
      s0_o.valid = 1'b1;
      s0_o.op = OpFill;
      s0_o.reserved = 1'b1;
      s0_o.mshr = fill_idx_i;
      issue_hazard.last = LastFill;
      issue_kind = ResvFill;
    end else if (walk_issue_o) begin
      s0_o.valid = 1'b1;
      s0_o.op = walk_op_i;
      s0_o.reserved = walk_op_i == OpWalk;
      issue_hazard.last = (walk_op_i == OpWalk) ? LastWalk : LastInit;
    end
    issue_hazard.valid = s0_o.valid;
    issue_hazard.set   = bank_set(s0_o.line);
  end

  assign wbb_reserve_o = s0_o.valid && s0_o.reserved;

  // The reservation ends in the cycle after its lookup issues, while that
  // lookup is in S1, or goes back when no waiter is left to use it
  assign token_done_o  = token_spent_q || (token_usable && (waiter == '0));

  // Report the oldest waiter that the reservation does not cover
  always_comb begin
    report_valid = '0;
    report_age   = '0;
    for (int unsigned slot = 0; slot < NumWaitSlots; slot++) begin
      if (token_usable ? second_waiter[slot] : oldest_waiter[slot]) begin
        report_valid = 1'b1;
        report_age   = report_age | wait_age[slot];
      end
    end
  end

  // Partitions at their cap, a copy per bank
  (* dont_touch = "true" *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      at_cap_q <= '0;
    end else begin
      at_cap_q <= at_cap_i;
    end
  end

  // Operations in S1..S4
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hazard_q <= '0;
      outcome_q <= '0;
      token_spent_q <= 1'b0;
      waiter_valid_q <= 1'b0;
      waiter_age_q <= '0;
      waiting_q <= 1'b0;
      walk_wait_q <= '0;
      fill_yielded_q <= 1'b0;
    end else begin
      if (fill_issue_o) begin
        fill_yielded_q <= 1'b0;
      end else if (fill_yield) begin
        fill_yielded_q <= 1'b1;
      end
      hazard_q[1] <= issue_hazard;
      for (int unsigned stage = 2; stage <= PipeStages; stage++) begin
        hazard_q[stage] <= hazard_q[stage-1];
      end
      outcome_q <= '{
          valid: s1_req_i,
          slot: s1_slot_i,
          accept: s1_accept_i,
          wait_any: s1_wait_any_i,
          wait_mshr: s1_wait_mshr_i,
          retry: s1_retry_i,
          wait_idx: s1_wait_idx_i,
          rd_release: s1_rd_release_i,
          ack_release: s1_ack_release_i,
          token: s1_token_i
      };
      if (token_done_o) begin
        token_spent_q <= 1'b0;
      end else if (issue_token) begin
        token_spent_q <= 1'b1;
      end
      waiter_valid_q <= report_valid;
      waiter_age_q   <= report_age;
      waiting_q      <= queue_busy || (waiter != '0);
      if (walk_issue_o || !walk_eligible) begin
        walk_wait_q <= '0;
      end else if (!walk_aged) begin
        walk_wait_q <= walk_wait_q + 1'b1;
      end
    end
  end

  // Response space held from issue until the line leaves
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned port = 0; port < NumPorts; port++) begin
        rd_credit_q[port]  <= RdCreditWidth'(RspDepth);
        ack_credit_q[port] <= AckCreditWidth'(AckDepth);
      end
    end else begin
      for (int unsigned port = 0; port < NumPorts; port++) begin
        automatic logic retire_port;
        automatic logic rd_take;
        automatic logic ack_take;
        retire_port = outcome_q.valid && (outcome_port == PortIdWidth'(port));
        rd_take = issue_request && (issue_port == PortIdWidth'(port)) && !issue_write;
        ack_take = issue_request && (issue_port == PortIdWidth'(port)) && issue_write;
        rd_credit_q[port] <= rd_credit_q[port] - RdCreditWidth'(rd_take) +
            RdCreditWidth'(rd_pop_i[port]) + RdCreditWidth'(retire_port && outcome_q.rd_release);
        ack_credit_q[port] <= ack_credit_q[port] - AckCreditWidth'(ack_take) +
            AckCreditWidth'(ack_pop_i[port]) + AckCreditWidth'(retire_port && outcome_q.ack_release);
      end
    end
  end

  assign waiter_valid_o = waiter_valid_q;
  assign waiter_age_o = waiter_age_q;
  assign waiting_o = waiting_q;
  assign idle_o = entry_idle && !queue_busy && !hazard_q[1].valid && !hazard_q[2].valid &&
      !hazard_q[3].valid && !hazard_q[4].valid;

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  for (genvar port = 0; port < NumPorts; port++) begin : gen_port_assert
    assert property (rd_credit_q[port] <= RdCreditWidth'(RspDepth))
    else $error("hyd_bank_issue: read credit overflow");
    assert property (ack_credit_q[port] <= AckCreditWidth'(AckDepth))
    else $error("hyd_bank_issue: ack credit overflow");
  end

  // Waiters in place in the age order: write entries stored, and the head's
  // place while it stands for a read
  logic [NumWaitSlots-1:0] wait_stored;

  always_comb begin
    for (int unsigned waiter_idx = 0; waiter_idx < PerKind; waiter_idx++) begin
      wait_stored[waiter_idx] = entry_valid[PerKind+waiter_idx];
    end
    wait_stored[HeadWait] = head_valid || head_next_pending;
  end

  for (genvar a = 0; a < NumWaitSlots; a++) begin : gen_age_assert
    for (genvar b = a + 1; b < NumWaitSlots; b++) begin : gen_pair
      assert property (wait_stored[a] && wait_stored[b] |-> older_q[a][b] != older_q[b][a])
      else $error("hyd_bank_issue: waiter slots %0d and %0d have no age order", a, b);
    end
  end

  // Turns: a requester that takes part in the turns and stays ready is passed
  // at most once by each other owner and once by each other requester filling
  // in. A write requester is counted only while it is pressed.
  localparam int unsigned PassLimit = 2 * NumRequesters - 2;
  localparam int unsigned PassWidth = $clog2(PassLimit + 1);
  logic [NumRequesters-1:0][PassWidth-1:0] passed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passed_q <= '0;
    end else begin
      for (int unsigned requester = 0; requester < NumRequesters; requester++) begin
        if (!requester_ready[requester] || !in_turns[requester] ||
            (issue_request && grant[requester])) begin
          passed_q[requester] <= '0;
        end else if (issue_request) begin
          passed_q[requester] <= passed_q[requester] + 1'b1;
        end
      end
    end
  end

  for (genvar requester = 0; requester < NumRequesters; requester++) begin : gen_turn_assert
    assert property (passed_q[requester] <= PassWidth'(PassLimit))
    else $error("hyd_bank_issue: requester %0d passed more than %0d times", requester, PassLimit);
  end

  // Released writes: in place, neither waiting nor in flight, released until
  // they issue, and alone in the turns with their requesters
  for (genvar waiter_idx = 0; waiter_idx < PerKind; waiter_idx++) begin : gen_release_assert
    assert property (released_q[waiter_idx] |-> entry_valid[PerKind+waiter_idx] &&
        !entry_wait_mshr[PerKind+waiter_idx] && !entry_inflight[PerKind+waiter_idx])
    else $error("hyd_bank_issue: write %0d released while gone, waiting or in flight", waiter_idx);
    assert property (released_entry[waiter_idx] && entry_valid[PerKind+waiter_idx] &&
        !write_issue[waiter_idx] && !mshr_waiting[waiter_idx] |=> released_q[waiter_idx])
    else $error("hyd_bank_issue: write %0d released and dropped before it issued", waiter_idx);
    assert property (write_issue[waiter_idx] |=> !released_q[waiter_idx])
    else $error("hyd_bank_issue: write %0d still released after it issued", waiter_idx);
  end

  assert property (released != '0 |-> in_turns == (NumRequesters'(released) << NumPorts))
  else $error("hyd_bank_issue: requester in the turns beside a released write");

  assert property (issue_request |-> pick != '0)
  else $error("hyd_bank_issue: eligible requests without a pick");
  assert property ($onehot0(pick))
  else $error("hyd_bank_issue: two requests issued at once");
  assert property ($onehot0(grant))
  else $error("hyd_bank_issue: two requesters granted at once");
  assert property ($onehot0({issue_request, fill_issue_o, walk_issue_o}))
  else $error("hyd_bank_issue: two operations issued at once");
  assert property (s1_req_i && (int'(s1_slot_i) == HeadSlot) |-> !s1_retry_i)
  else $error("hyd_bank_issue: queued read sent back for a write-back entry");
  assert property (s1_req_i |-> int'(s1_slot_i) < NumSlots)
  else $error("hyd_bank_issue: S1 outcome for no slot");
  assert property (issue_request && !head_issue |-> (pick_info == line_info(
      entry_view[issue_entry_idx]
  )) && (pick_partial == slot_partial[issue_slot]) && (pick_full == entry_full[issue_entry_idx]) &&
      (pick_reserve == slot_reserve[issue_slot]) && (pick_write == slot_write[issue_slot]))
  else $error("hyd_bank_issue: one-hot fields differ from the issued entry");
  assert property (head_issue |-> (pick_info.tag == head.tag) && (pick_info.age == head.age) &&
      (pick_info.port == head.port) && (pick_info.part == head.part) && !pick_partial &&
      !pick_full && !pick_reserve && !pick_write)
  else $error("hyd_bank_issue: one-hot fields differ from the issued queue head");
  assert property (issue_request && slot_write[issue_slot] |-> s0_o.partial == !s0_o.full)
  else $error("hyd_bank_issue: write that is not a full line issued without read-merge-write");
  assert property (fill_issue_o |-> issue_line == fill_line_i)
  else $error("hyd_bank_issue: fill pass issued with another line");
  assert property (walk_issue_o |-> issue_line == walk_line_i)
  else $error("hyd_bank_issue: walker operation issued with another line");
  assert property (request_ready == (pick_any != '0))
  else $error("hyd_bank_issue: eligible requests and the pick disagree");
  assert property (issue_request |-> issue_line == slot_line[issue_slot])
  else $error("hyd_bank_issue: issued line differs from the chosen slot");
  assert property (s0_o.valid |-> sub_ok[sub_bank(Cfg, issue_line)][issue_kind])
  else $error("hyd_bank_issue: operation issued into reserved array cycles");
  assert property ((candidate & slot_reserve) != '0 |-> wbb_hint_q)
  else $error("hyd_bank_issue: write-back entry asked for without the hint");
  assert property (wbb_reserve_o |-> wbb_ok_i)
  else $error("hyd_bank_issue: write-back entry reserved without room");
  assert property (walk_slot_i && walk_eligible |-> walk_issue_o)
  else $error("hyd_bank_issue: walker missed its guaranteed slot");
  assert property (s1_req_i && !s1_accept_i |-> s1_wait_any_i || s1_wait_mshr_i || s1_retry_i)
  else $error("hyd_bank_issue: request rejected without a reason");
  assert property (issue_token |-> token_usable && $onehot(pick & slot_oldest_waiter))
  else $error("hyd_bank_issue: reservation used by a request that does not wait for it");
  assert property (issue_token |=> token_spent_q)
  else $error("hyd_bank_issue: reservation used twice");
  assert property (outcome_q.valid && outcome_q.token |-> $past(token_spent_q))
  else $error("hyd_bank_issue: reservation ended before its lookup left S1");
  assert property (head_issue && head.wait_any && !issue_token |-> ##2 !outcome_q.wait_any)
  else $error("hyd_bank_issue: head that took an unreserved MSHR found none");
  assert property (waiter != '0 && !token_usable |-> report_valid)
  else $error("hyd_bank_issue: waiter left out of the report");
  // Stamps held past their window leave the order without an oldest, and the
  // bank would sit on its reservation with no waiter allowed to use it
  assert property (waiter != '0 |-> $onehot(oldest_waiter))
  else $error("hyd_bank_issue: waiters for any MSHR have no single oldest");
  assert property (NumSlots <= (1 << SlotIdxWidth))
  else $error("hyd_bank_issue: too many issue slots");
`endif

endmodule
