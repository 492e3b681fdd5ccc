// Request buffers and issue stage of one bank
//
// Each requester port owns ReqBufDepth entries. An entry stays until the tag
// pipeline accepts it at S1, so a request that must wait for an MSHR returns to
// its entry and tries again later, and only younger entries of the same port to
// the same line wait behind it. Every cycle one operation is chosen among the
// entries, the fill pass offered by the MSHRs and the walker, by round robin
// with an age bound. A fill pass goes ahead of the rotation, behind aged
// entries only. A request that finds its port's entries empty can issue in the
// cycle it arrives. The S1 outcome is registered before the entries see it, so
// no S1 decision steers the next S0 in the same cycle. Operations that may
// write a line into the write-back buffer reserve an entry at issue.
module hyd_bank_issue
  import hyd_pkg::*;
  import hyd_slice_pkg::*;
#(
    parameter hyd_cfg_t Cfg = HydArrayCfg,
    parameter int unsigned BankId = 0
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                init_done_i,
    input  logic          [Cfg.NumReqPorts-1:0] req_valid_i,
    input  hyd_line_req_t [Cfg.NumReqPorts-1:0] req_i,
    output logic          [Cfg.NumReqPorts-1:0] credit_o,
    input  logic                                fill_valid_i,
    input  logic          [   MshrIdxWidth-1:0] fill_idx_i,
    input  logic          [  LineAddrWidth-1:0] fill_line_i,
    input  logic                                fill_hold_i,
    output logic                                fill_issue_o,
    input  logic                                walk_valid_i,
    input  hyd_op_e                             walk_op_i,
    input  logic          [  LineAddrWidth-1:0] walk_line_i,
    output logic                                walk_issue_o,
    input  logic                                walk_slot_i,
    input  logic                                walk_urgent_i,
    input  logic                                wbb_ok_i,
    input  logic                                wbb_spare_i,
    input  logic                                wbb_walker_first_i,
    output logic                                wbb_want_o,
    output logic                                wbb_reserve_o,
    input  logic          [  NumPartitions-1:0] at_cap_i,
    input  logic                                write_through_i,
    input  logic                                hold_writes_i,
    input  logic                                mshr_free_any_i,
    input  logic          [   Cfg.NumMshrs-1:0] mshr_release_i,
    input  logic          [Cfg.NumReqPorts-1:0] rd_pop_i,
    input  logic          [Cfg.NumReqPorts-1:0] ack_pop_i,
    output hyd_op_t                             s0_o,
    output logic          [  LineMaskWidth-1:0] s0_mask_o,
    output logic          [  LineDataWidth-1:0] s0_data_o,
    input  logic                                s1_req_i,
    input  logic          [   SlotIdxWidth-1:0] s1_slot_i,
    input  logic                                s1_accept_i,
    input  logic                                s1_wait_any_i,
    input  logic                                s1_wait_mshr_i,
    input  logic                                s1_retry_i,
    input  logic          [   MshrIdxWidth-1:0] s1_wait_idx_i,
    input  logic                                s1_rd_release_i,
    input  logic                                s1_ack_release_i,
    output logic                                idle_o
);

  localparam int unsigned NumPorts = Cfg.NumReqPorts;
  localparam int unsigned Depth = Cfg.ReqBufDepth;
  localparam int unsigned DepthBits = $clog2(Depth);
  localparam int unsigned NumEntries = NumPorts * Depth;
  localparam int unsigned FillCand = NumEntries;
  localparam int unsigned WalkCand = NumEntries + 1;
  localparam int unsigned NumCand = NumEntries + 2;
  localparam int unsigned CandBits = $clog2(NumCand);
  localparam int unsigned SliceBits = $clog2(Cfg.NumSlices);
  localparam int unsigned SetBits = $clog2(Cfg.SetsPerSlice);
  localparam int unsigned BankSetBits = SetBits - 1;
  localparam int unsigned BankSetLsb = SliceBits + 1;
  localparam int unsigned RdCreditWidth = $clog2(RspDepth + 1);
  localparam int unsigned AckCreditWidth = $clog2(AckDepth + 1);
  localparam int unsigned PipeStages = 4;
  localparam int unsigned StageWidth = 3;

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
  } outcome_t;

  typedef struct packed {
    logic valid;
    hyd_op_e op;
    logic partial;
    logic [StageWidth-1:0] last;
    logic [BankSetBits-1:0] set;
  } hazard_t;

  function automatic logic [BankSetBits-1:0] bank_set(logic [LineAddrWidth-1:0] line);
    return line[BankSetLsb+:BankSetBits];
  endfunction

  function automatic logic line_bank(logic [LineAddrWidth-1:0] line);
    return line[SliceBits];
  endfunction

  // Some 64-bit word is neither untouched nor fully written
  function automatic logic mask_partial(logic [LineMaskWidth-1:0] mask);
    logic partial;
    partial = 1'b0;
    for (int unsigned word = 0; word < WordsPerLine; word++) begin
      if ((mask[word*8+:8] != 8'h00) && (mask[word*8+:8] != 8'hff)) begin
        partial = 1'b1;
      end
    end
    return partial;
  endfunction

  hyd_line_req_t entry_q[NumEntries];
  logic [NumEntries-1:0] valid_q;
  logic [NumEntries-1:0] inflight_q;
  logic [NumEntries-1:0] partial_q;
  logic [NumEntries-1:0] full_q;
  logic [NumEntries-1:0] wait_any_q;
  logic [NumEntries-1:0] wait_mshr_q;
  logic [NumEntries-1:0] wb_need_q;
  logic [NumEntries-1:0][MshrIdxWidth-1:0] wait_idx_q;
  logic [NumEntries-1:0][Depth-1:0] dep_q;
  logic [NumPorts-1:0][RdCreditWidth-1:0] rd_credit_q;
  logic [NumPorts-1:0][AckCreditWidth-1:0] ack_credit_q;
  logic [Cfg.NumMshrs-1:0] release_q;
  logic [Cfg.NumMshrs-1:0] release_q2;
  outcome_t outcome_q;
  logic [NumPartitions-1:0] at_cap_q;
  hazard_t [PipeStages:1] hazard_q;

  logic [NumPorts-1:0] arrive_port;
  logic [NumPorts-1:0][DepthBits-1:0] arrive_slot;
  logic [NumPorts-1:0] arrive_has_slot;
  logic [NumEntries-1:0] arrive;
  logic [NumEntries-1:0] present;
  logic [NumEntries-1:0][Depth-1:0] dep_new;
  logic [NumEntries-1:0] freeing;
  logic [NumEntries-1:0][LineAddrWidth-1:0] view_line;
  logic [NumEntries-1:0] view_write;
  logic [NumEntries-1:0] view_partial;
  logic [NumEntries-1:0] view_full;
  logic [NumEntries-1:0] view_blocked;
  logic [NumEntries-1:0] view_reserve;
  logic wbb_ok_other;
  logic [NumCand-1:0] candidate;
  logic [NumCand-1:0] eligible;
  logic [CandBits-1:0] grant_idx;
  logic grant_valid;
  logic tag_busy;
  logic data2_busy;
  logic data3_busy;
  logic state0_busy;
  logic issue_entry;
  logic [SlotIdxWidth-1:0] issue_slot;
  logic [PortIdWidth-1:0] issue_port;
  logic [PortIdWidth-1:0] outcome_port;
  hyd_line_req_t issue_req;
  hazard_t issue_hazard;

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

  // Arrivals take the first free entry of their port
  always_comb begin
    arrive = '0;
    for (int unsigned port = 0; port < NumPorts; port++) begin
      arrive_port[port] = req_valid_i[port] && (line_bank(req_i[port].line) == BankId[0]);
      arrive_slot[port] = '0;
      arrive_has_slot[port] = 1'b0;
      for (int k = Depth - 1; k >= 0; k--) begin
        if (!valid_q[port*Depth+k]) begin
          arrive_slot[port] = DepthBits'(k);
          arrive_has_slot[port] = 1'b1;
        end
      end
      if (arrive_port[port] && arrive_has_slot[port]) begin
        arrive[port*Depth+int'(arrive_slot[port])] = 1'b1;
      end
    end
  end

  always_comb begin
    freeing = '0;
    if (outcome_q.valid && outcome_q.accept) begin
      freeing[outcome_q.slot] = 1'b1;
    end
  end

  // Entry view: stored request, or the one arriving now. An arrival issues at
  // once only into an empty port buffer, else it waits a cycle for its same-line
  // check, which keeps the line compare off the issue path. The cap flags are a
  // cycle old for the same reason. A write that meets a fresh cap without a
  // reserved write-back entry retries from S1.
  always_comb begin
    for (int unsigned i = 0; i < NumEntries; i++) begin
      automatic int unsigned port = i >> DepthBits;
      present[i] = valid_q[i] || arrive[i];
      if (valid_q[i]) begin
        view_line[i] = entry_q[i].line;
        view_write[i] = entry_q[i].write;
        view_partial[i] = partial_q[i];
        view_full[i] = full_q[i];
        view_reserve[i] = entry_q[i].write &&
            (write_through_i || wb_need_q[i] || at_cap_q[entry_q[i].part]);
      end else begin
        view_line[i] = req_i[port].line;
        view_write[i] = req_i[port].write;
        view_partial[i] = mask_partial(req_i[port].mask);
        view_full[i] = &req_i[port].mask;
        view_reserve[i] = req_i[port].write && (write_through_i || at_cap_q[req_i[port].part]);
      end
      dep_new[i] = '0;
      for (int unsigned k = 0; k < Depth; k++) begin
        if (valid_q[port*Depth+k] && !freeing[port*Depth+k] &&
            (entry_q[port*Depth+k].line == req_i[port].line)) begin
          dep_new[i][k] = 1'b1;
        end
      end
      view_blocked[i] = valid_q[i] ? (|dep_q[i]) : (valid_q[port*Depth+:Depth] != '0);
    end
  end

  // Array reservations by the operations in flight
  assign tag_busy = hazard_q[2].valid && (hazard_q[2].op == OpFill);
  assign data2_busy = (hazard_q[1].valid && (hazard_q[1].op == OpFill)) ||
      (hazard_q[2].valid && (hazard_q[2].op == OpWrite) && hazard_q[2].partial);
  assign data3_busy = hazard_q[1].valid && (hazard_q[1].op == OpWrite) && hazard_q[1].partial;
  assign state0_busy = hazard_q[2].valid && (hazard_q[2].op != OpInit);

  // Write-back buffer entries: while the walker has first claim, the others
  // take an entry only when one per bank is left over for it. Waiting for the
  // walker to ask is not enough, because between two of its operations the
  // others would take every entry that frees.
  assign wbb_ok_other = wbb_walker_first_i ? wbb_spare_i : wbb_ok_i;

  // Candidates and their hold rules, before the write-back buffer check
  always_comb begin
    candidate = '0;
    for (int unsigned i = 0; i < NumEntries; i++) begin
      automatic int unsigned port = i >> DepthBits;
      automatic logic waiting;
      automatic logic credit_ok;
      waiting = wait_mshr_q[i] || (wait_any_q[i] && !mshr_free_any_i);
      credit_ok = view_write[i] ? (ack_credit_q[port] != '0) : (rd_credit_q[port] != '0);
      candidate[i] = init_done_i && present[i] && !inflight_q[i] && !view_blocked[i] &&
          !waiting && credit_ok && !tag_busy && !data2_busy &&
          !(view_write[i] && hold_writes_i) && !set_busy(hazard_q, bank_set(view_line[i]));
    end
    candidate[FillCand] = init_done_i && fill_valid_i && !fill_hold_i && !tag_busy &&
        !data2_busy && !data3_busy && !set_busy(hazard_q, bank_set(fill_line_i));
    if (walk_op_i == OpInit) begin
      candidate[WalkCand] = walk_valid_i && !tag_busy && !state0_busy &&
          !set_busy(hazard_q, bank_set(walk_line_i));
    end else begin
      candidate[WalkCand] = walk_valid_i && !tag_busy && !data2_busy &&
          !set_busy(hazard_q, bank_set(walk_line_i));
    end
  end

  always_comb begin
    eligible   = candidate;
    wbb_want_o = candidate[FillCand] || (candidate[WalkCand] && (walk_op_i == OpWalk));
    for (int unsigned i = 0; i < NumEntries; i++) begin
      if (view_reserve[i]) begin
        eligible[i] = candidate[i] && wbb_ok_other;
        wbb_want_o  = wbb_want_o || candidate[i];
      end
    end
    eligible[FillCand] = candidate[FillCand] && wbb_ok_other;
    if (walk_op_i == OpWalk) begin
      eligible[WalkCand] = candidate[WalkCand] && wbb_ok_i;
    end

    // The walker's guaranteed slot, and a power-fail flush directly below fill passes
    if ((walk_slot_i || walk_urgent_i) && eligible[WalkCand]) begin
      eligible[NumEntries-1:0] = '0;
      if (walk_slot_i) begin
        eligible[FillCand] = 1'b0;
      end
    end
    if (walk_urgent_i && eligible[FillCand]) begin
      eligible[NumEntries-1:0] = '0;
    end
  end

  // A fill pass is urgent because its writes already have their B. Left in the
  // rotation it trails a stream of new requests by many cycles, and the line
  // counts lag the acknowledged writes.
  hyd_rr_arb #(
      .N(NumCand),
      .AgeLimit(AgeLimit)
  ) u_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(eligible),
      .urgent_i(NumCand'(1) << FillCand),
      .advance_i(grant_valid),
      .grant_o(),
      .grant_idx_o(grant_idx),
      .grant_valid_o(grant_valid)
  );

  // Chosen operation
  assign issue_entry  = grant_valid && (int'(grant_idx) < NumEntries);
  assign issue_slot   = SlotIdxWidth'(grant_idx);
  assign issue_port   = PortIdWidth'(issue_slot >> DepthBits);
  assign outcome_port = PortIdWidth'(outcome_q.slot >> DepthBits);
  assign fill_issue_o = grant_valid && (int'(grant_idx) == FillCand);
  assign walk_issue_o = grant_valid && (int'(grant_idx) == WalkCand);

  always_comb begin
    issue_req = req_i[issue_port];
    if (valid_q[issue_slot]) begin
      issue_req = entry_q[issue_slot];
    end
  end

  always_comb begin
    s0_o = '0;
    s0_mask_o = issue_req.mask;
    s0_data_o = issue_req.data;
    issue_hazard = '0;
    if (issue_entry) begin
      s0_o.valid = 1'b1;
      s0_o.op = issue_req.write ? OpWrite : OpRead;
      s0_o.slot = issue_slot;
      s0_o.line = issue_req.line;
      s0_o.reserved = view_reserve[issue_slot];
      s0_o.partial = view_partial[issue_slot] ||
          (view_reserve[issue_slot] && !view_full[issue_slot]);
      s0_o.full = view_full[issue_slot];
      s0_o.port = issue_req.port;
      s0_o.tag = issue_req.tag;
      s0_o.crit_beat = issue_req.crit_beat;
      s0_o.part = issue_req.part;
      s0_o.stash = issue_req.stash;
      s0_o.window_hit = issue_req.window_hit;
      s0_o.event_id = issue_req.event_id;
      s0_o.event_en = issue_req.event_en;
      issue_hazard.last = !issue_req.write ? LastRead :
          (s0_o.partial ? LastWritePartial : LastWriteFull);
    end else if (fill_issue_o) begin
      s0_o.valid = 1'b1;
      s0_o.op = OpFill;
      s0_o.reserved = 1'b1;
      s0_o.mshr = fill_idx_i;
      s0_o.line = fill_line_i;
      issue_hazard.last = LastFill;
    end else if (walk_issue_o) begin
      s0_o.valid = 1'b1;
      s0_o.op = walk_op_i;
      s0_o.reserved = walk_op_i == OpWalk;
      s0_o.line = walk_line_i;
      issue_hazard.last = (walk_op_i == OpWalk) ? LastWalk : LastInit;
    end
    issue_hazard.valid = s0_o.valid;
    issue_hazard.op = s0_o.op;
    issue_hazard.partial = s0_o.partial;
    issue_hazard.set = bank_set(s0_o.line);
  end

  assign wbb_reserve_o = s0_o.valid && s0_o.reserved;

  // Operations in S1..S4
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hazard_q   <= '0;
      release_q  <= '0;
      release_q2 <= '0;
      outcome_q  <= '0;
      at_cap_q   <= '0;
    end else begin
      hazard_q[1] <= issue_hazard;
      for (int unsigned stage = 2; stage <= PipeStages; stage++) begin
        hazard_q[stage] <= hazard_q[stage-1];
      end
      release_q <= mshr_release_i;
      release_q2 <= release_q;
      at_cap_q <= at_cap_i;
      outcome_q <= '{
          valid: s1_req_i,
          slot: s1_slot_i,
          accept: s1_accept_i,
          wait_any: s1_wait_any_i,
          wait_mshr: s1_wait_mshr_i,
          retry: s1_retry_i,
          wait_idx: s1_wait_idx_i,
          rd_release: s1_rd_release_i,
          ack_release: s1_ack_release_i
      };
    end
  end

  // Entry state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      inflight_q <= '0;
      partial_q <= '0;
      full_q <= '0;
      wait_any_q <= '0;
      wait_mshr_q <= '0;
      wait_idx_q <= '0;
      wb_need_q <= '0;
      dep_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NumEntries; i++) begin
        automatic int unsigned port = i >> DepthBits;
        if (wait_mshr_q[i] && mshr_release_i[wait_idx_q[i]]) begin
          wait_mshr_q[i] <= 1'b0;
        end
        if (arrive[i]) begin
          valid_q[i] <= 1'b1;
          partial_q[i] <= mask_partial(req_i[port].mask);
          full_q[i] <= &req_i[port].mask;
          dep_q[i] <= dep_new[i];
          wait_any_q[i] <= 1'b0;
          wait_mshr_q[i] <= 1'b0;
          wb_need_q[i] <= 1'b0;
        end
        for (int unsigned k = 0; k < Depth; k++) begin
          if (freeing[port*Depth+k]) begin
            dep_q[i][k] <= 1'b0;
          end
        end
      end
      if (issue_entry) begin
        inflight_q[issue_slot] <= 1'b1;
      end
      if (outcome_q.valid) begin
        inflight_q[outcome_q.slot] <= 1'b0;
        if (outcome_q.accept) begin
          valid_q[outcome_q.slot] <= 1'b0;
          wait_any_q[outcome_q.slot] <= 1'b0;
          wait_mshr_q[outcome_q.slot] <= 1'b0;
        end else begin
          // A release seen since the lookup means the MSHR already moved on
          wait_any_q[outcome_q.slot] <= outcome_q.wait_any;
          wait_mshr_q[outcome_q.slot] <= outcome_q.wait_mshr &&
              !mshr_release_i[outcome_q.wait_idx] && !release_q[outcome_q.wait_idx] &&
              !release_q2[outcome_q.wait_idx];
          wait_idx_q[outcome_q.slot] <= outcome_q.wait_idx;
          if (outcome_q.retry) begin
            wb_need_q[outcome_q.slot] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < NumEntries; i++) begin
      if (arrive[i]) begin
        entry_q[i] <= req_i[i>>DepthBits];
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
        rd_take = issue_entry && (issue_port == PortIdWidth'(port)) && !issue_req.write;
        ack_take = issue_entry && (issue_port == PortIdWidth'(port)) && issue_req.write;
        rd_credit_q[port] <= rd_credit_q[port] - RdCreditWidth'(rd_take) +
            RdCreditWidth'(rd_pop_i[port]) + RdCreditWidth'(retire_port && outcome_q.rd_release);
        ack_credit_q[port] <= ack_credit_q[port] - AckCreditWidth'(ack_take) +
            AckCreditWidth'(ack_pop_i[port]) + AckCreditWidth'(retire_port && outcome_q.ack_release);
      end
    end
  end

  always_comb begin
    credit_o = '0;
    if (outcome_q.valid && outcome_q.accept) begin
      credit_o[outcome_port] = 1'b1;
    end
  end

  assign idle_o = (valid_q == '0) && !hazard_q[1].valid && !hazard_q[2].valid &&
      !hazard_q[3].valid && !hazard_q[4].valid;

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  for (genvar port = 0; port < NumPorts; port++) begin : gen_port_assert
    assert property (arrive_port[port] |-> arrive_has_slot[port])
    else $error("hyd_bank_issue: request without a free entry on port %0d", port);
    assert property (rd_credit_q[port] <= RdCreditWidth'(RspDepth))
    else $error("hyd_bank_issue: read credit overflow");
    assert property (ack_credit_q[port] <= AckCreditWidth'(AckDepth))
    else $error("hyd_bank_issue: ack credit overflow");
    assert property (arrive_port[port] |-> req_i[port].port == PortIdWidth'(port))
    else $error("hyd_bank_issue: request port field differs from its port");
  end

  assert property (s1_req_i |-> valid_q[s1_slot_i] && inflight_q[s1_slot_i])
  else $error("hyd_bank_issue: S1 outcome for an entry not in flight");
  assert property (outcome_q.valid |-> valid_q[outcome_q.slot] && inflight_q[outcome_q.slot])
  else $error("hyd_bank_issue: S1 outcome for an entry not in flight");
  assert property (wbb_reserve_o |-> wbb_ok_i)
  else $error("hyd_bank_issue: write-back entry reserved without room");
  assert property (walk_slot_i && eligible[WalkCand] |-> walk_issue_o)
  else $error("hyd_bank_issue: walker missed its guaranteed slot");
  assert property (issue_entry |-> !inflight_q[issue_slot])
  else $error("hyd_bank_issue: entry issued twice");
  assert property (s1_req_i && !s1_accept_i |-> s1_wait_any_i || s1_wait_mshr_i || s1_retry_i)
  else $error("hyd_bank_issue: request rejected without a reason");
  assert property ((Depth & (Depth - 1)) == 0)
  else $error("hyd_bank_issue: ReqBufDepth must be a power of two");
  assert property (NumEntries <= (1 << SlotIdxWidth))
  else $error("hyd_bank_issue: too many request-buffer entries");
`endif

endmodule
