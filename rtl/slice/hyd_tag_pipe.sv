// Tag pipeline of one bank, S0 and S1, with the tag RAM and the line state
//
// S0 reads the tag RAM and the line state. S1 presents the line to the MSHR and
// write-back CAMs, checks parity, compares all ways and settles the operation
// once: hit, merge, allocate, wait or retry for a request, the victim
// and the install for a fill pass, and the way to clean or invalidate for a
// walker pass. The dirty decision against the partition's cap is made here.
// A fill pass takes its MSHR's partition, flags and marks at S0, so its victim
// choice at S1 starts from flops. Tag and state writes happen at S2, and
// hyd_data_pipe runs S2 to S4.
module hyd_tag_pipe
  import hyd_pkg::*;
  import hyd_slice_pkg::*;
#(
    parameter hyd_cfg_t Cfg = HydArrayCfg,
    parameter int unsigned SliceId = 0,
    parameter int unsigned BankId = 0
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  hyd_reg_cfg_t                                   reg_cfg_i,
    input  hyd_op_t                                        s0_i,
    input  logic            [           LineMaskWidth-1:0] s0_mask_i,
    input  logic            [           LineDataWidth-1:0] s0_data_i,
    input  hyd_walk_scope_t                                walk_scope_i,
    output logic                                           s1_req_o,
    output logic            [            SlotIdxWidth-1:0] s1_slot_o,
    output logic                                           s1_accept_o,
    output logic                                           s1_wait_any_o,
    output logic                                           s1_wait_mshr_o,
    output logic                                           s1_retry_o,
    output logic            [            MshrIdxWidth-1:0] s1_wait_idx_o,
    output logic                                           s1_rd_release_o,
    output logic                                           s1_ack_release_o,
    output logic                                           s1_token_o,
    input  logic                                           queue_busy_i,
    output logic            [           LineAddrWidth-1:0] mshr_lookup_line_o,
    output logic                                           mshr_lookup_valid_o,
    input  logic                                           mshr_lookup_match_i,
    input  logic            [            MshrIdxWidth-1:0] mshr_lookup_idx_i,
    output logic                                           alloc_intent_o,
    input  logic                                           free_ok_i,
    input  logic            [            MshrIdxWidth-1:0] free_idx_i,
    output hyd_mshr_upd_t                                  mshr_upd_o,
    output logic            [            MshrIdxWidth-1:0] mshr_view_idx_o,
    input  hyd_mshr_view_t                                 mshr_view_i,
    input  hyd_pass_view_t                                 pass_view_i,
    input  hyd_pass_info_t                                 pass_info_i,
    output logic                                           pass_done_o,
    output logic            [            MshrIdxWidth-1:0] pass_idx_o,
    output logic            [           LineAddrWidth-1:0] wbb_lookup_line_o,
    output logic                                           wbb_lookup_valid_o,
    input  logic            [       Cfg.NumWbbEntries-1:0] wbb_lookup_match_i,
    output logic            [       Cfg.NumWbbEntries-1:0] wbb_s1_match_o,
    input  logic            [             WbbIdxWidth-1:0] wbb_youngest_idx_i,
    input  logic                                           wbb_youngest_full_i,
    input  logic            [              WbSeqWidth-1:0] wbb_youngest_seq_i,
    output logic                                           wbb_copy_set_o,
    output logic                                           dirty_req_o,
    output logic            [             PartIdWidth-1:0] dirty_part_o,
    input  logic                                           dirty_grant_i,
    output logic                                           stash_req_o,
    output logic            [             PartIdWidth-1:0] stash_part_o,
    input  logic                                           stash_grant_i,
    output logic                                           ack_push_o,
    output logic            [             PortIdWidth-1:0] ack_port_o,
    output hyd_wr_ack_t                                    ack_o,
    output hyd_count_upd_t                                 count_o,
    output logic                                           read_hit_o,
    output logic                                           read_miss_o,
    output logic            [             PartIdWidth-1:0] read_part_o,
    output hyd_err_event_t                                 tag_err_o,
    input  logic                                           inject_tag_i,
    output logic                                           tag_write_o,
    output logic                                           walk_done_valid_o,
    output logic                                           walk_more_o,
    output logic                                           dirty_mark_o,
    output logic                                           dirty_clear_o,
    output logic            [$clog2(Cfg.SetsPerSlice)-2:0] dirty_set_o,
    output hyd_stage_t                                     s2_o,
    output logic                                           s2_data_write_next_o,
    output logic            [           LineMaskWidth-1:0] s2_mask_o,
    output logic            [           LineDataWidth-1:0] s2_data_o,
    output logic            [            WordsPerLine-1:0] s2_poison_o,
    output logic            [                         1:0] stage_valid_o,
    output logic                                           write_busy_o
);

  localparam int unsigned NumWays = Cfg.NumWays;
  localparam int unsigned WayBits = $clog2(NumWays);
  localparam int unsigned NumWbb = Cfg.NumWbbEntries;
  localparam int unsigned SliceBits = $clog2(Cfg.NumSlices);
  localparam int unsigned SetBits = $clog2(Cfg.SetsPerSlice);
  localparam int unsigned BankSetBits = SetBits - 1;
  localparam int unsigned BankSetLsb = SliceBits + 1;
  localparam int unsigned TagLsb = SliceBits + SetBits;
  localparam int unsigned TagBits = LineAddrWidth - TagLsb;
  localparam int unsigned TagEntryWidth = TagBits + 1;
  localparam logic [RrpvWidth-1:0] RrpvHit = '0;

  typedef enum logic [2:0] {
    OutParity,
    OutHit,
    OutMerge,
    OutWaitMshr,
    OutAlloc,
    OutWaitAny,
    OutRetry
  } outcome_e;

  function automatic logic [BankSetBits-1:0] bank_set(logic [LineAddrWidth-1:0] line);
    return line[BankSetLsb+:BankSetBits];
  endfunction

  function automatic logic [TagBits-1:0] line_tag(logic [LineAddrWidth-1:0] line);
    return line[TagLsb+:TagBits];
  endfunction

  function automatic logic [SetIdxWidth-1:0] slice_set(logic [LineAddrWidth-1:0] line);
    return SetIdxWidth'(line[SliceBits+:SetBits]);
  endfunction

  function automatic hyd_way_state_t with_parity(hyd_way_state_t state);
    hyd_way_state_t result;
    result = state;
    result.parity = way_state_parity(state);
    return result;
  endfunction

  // Hashed line from the stored tag and the set
  function automatic logic [LineAddrWidth-1:0] rebuild_line(logic [TagBits-1:0] tag,
                                                            logic [BankSetBits-1:0] set);
    return (LineAddrWidth'(tag) << TagLsb) | (LineAddrWidth'(set) << BankSetLsb) |
        (LineAddrWidth'(BankId) << SliceBits) | LineAddrWidth'(SliceId);
  endfunction

  function automatic logic [NumWays-1:0] lowest_way(logic [NumWays-1:0] ways);
    return ways & (~ways + 1'b1);
  endfunction

  function automatic logic [WayBits-1:0] way_index(logic [NumWays-1:0] onehot);
    logic [WayBits-1:0] index;
    index = '0;
    for (int unsigned way = 0; way < NumWays; way++) begin
      if (onehot[way]) begin
        index = index | WayBits'(way);
      end
    end
    return index;
  endfunction

  function automatic logic [NumWays-1:0][RrpvWidth-1:0] way_rrpv(
      hyd_way_state_t [NumWays-1:0] state);
    logic [NumWays-1:0][RrpvWidth-1:0] rrpv;
    for (int unsigned way = 0; way < NumWays; way++) begin
      rrpv[way] = state[way].rrpv;
    end
    return rrpv;
  endfunction

  // Arrays
  logic [NumWays-1:0][TagEntryWidth-1:0] tag_rdata;
  hyd_way_state_t [NumWays-1:0] state_rdata;

  // Stage registers
  hyd_op_t s1_q;
  logic [LineMaskWidth-1:0] s1_mask_q;
  logic [LineDataWidth-1:0] s1_data_q;
  hyd_walk_scope_t s1_scope_q;
  hyd_pass_view_t s1_pass_view_q;
  hyd_pass_info_t s1_pass_info_q;
  hyd_part_cfg_t s1_part_cfg_q;
  hyd_stage_t s2_q;
  logic [LineMaskWidth-1:0] s2_mask_q;
  logic [LineDataWidth-1:0] s2_data_q;
  logic [WordsPerLine-1:0] s2_poison_q;
  logic s2_tag_we_q;
  logic [TagEntryWidth-1:0] s2_tag_entry_q;
  logic s2_state_we_q;
  logic [NumWays-1:0] s2_state_mask_q;
  hyd_way_state_t [NumWays-1:0] s2_state_q;

  // S1 signals
  logic s1_mshr_match;
  logic [MshrIdxWidth-1:0] s1_mshr_idx;
  logic [NumWbb-1:0] s1_wbb_match;
  logic s1_is_req;
  logic s1_is_fill;
  logic s1_is_walk;
  logic s1_write;
  logic [TagBits-1:0] s1_tag;
  logic [NumWays-1:0] way_valid;
  logic [NumWays-1:0] way_dirty;
  logic [NumWays-1:0] parity_err;
  logic [NumWays-1:0] hit_vec;
  logic parity_any;
  logic [WayBits-1:0] parity_way;
  logic hit_any;
  logic [WayBits-1:0] hit_way;
  hyd_way_state_t hit_state;
  logic can_merge;
  outcome_e outcome;
  logic fill_needed;
  hyd_stage_t s2_next;
  logic s2_tag_we_next;
  logic [TagEntryWidth-1:0] s2_tag_entry_next;
  logic s2_state_we_next;
  logic [NumWays-1:0] s2_state_mask_next;
  hyd_way_state_t [NumWays-1:0] s2_state_next;
  logic [LineMaskWidth-1:0] s2_mask_next;
  logic [LineDataWidth-1:0] s2_data_next;
  logic [WordsPerLine-1:0] s2_poison_next;

  // ---------------------------------------------------------------------------
  // S0: tag and state read
  // ---------------------------------------------------------------------------
  logic s0_lookup;
  logic s0_init;

  assign s0_lookup = s0_i.valid && (s0_i.op inside {OpRead, OpWrite, OpFill, OpWalk});
  assign s0_init   = s0_i.valid && (s0_i.op == OpInit);

  hyd_tag_arrays #(
      .Cfg(Cfg)
  ) u_arrays (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .lookup_i    (s0_lookup),
      .init_i      (s0_init),
      .set_i       (bank_set(s0_i.line)),
      .tag_we_i    (s2_tag_we_q),
      .state_we_i  (s2_state_we_q),
      .write_set_i (BankSetBits'(s2_q.set)),
      .tag_way_i   (WayBits'(s2_q.way)),
      .tag_entry_i (s2_tag_entry_q),
      .inject_i    (inject_tag_i),
      .state_mask_i(s2_state_mask_q),
      .state_i     (s2_state_q),
      .tag_o       (tag_rdata),
      .state_o     (state_rdata)
  );

  assign tag_write_o = s2_tag_we_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_q <= '0;
      s1_pass_view_q <= '0;
      s1_pass_info_q <= '0;
      s1_part_cfg_q <= '0;
    end else begin
      s1_q <= s0_i;
      if (s0_i.valid && (s0_i.op == OpFill)) begin
        s1_pass_view_q <= pass_view_i;
        s1_pass_info_q <= pass_info_i;
        s1_part_cfg_q  <= reg_cfg_i.part[pass_view_i.part];
      end
    end
  end

  // A copy of the S1 line for the MSHR and write-back CAMs alone. The line
  // register also feeds the tag compare and the walker's scope, and with the
  // CAMs on it as well its fan-out set the path into the MSHR file.
  logic [LineAddrWidth-1:0] s1_cam_line_q;

  (* dont_touch = "true" *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_cam_line_q <= '0;
    end else begin
      s1_cam_line_q <= s0_i.line;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s0_i.valid) begin
      s1_mask_q  <= s0_mask_i;
      s1_data_q  <= s0_data_i;
      s1_scope_q <= walk_scope_i;
    end
  end

  // ---------------------------------------------------------------------------
  // S1: CAM lookups, parity, compare, outcome
  // ---------------------------------------------------------------------------

  // The MSHR and write-back CAMs take the line from the S1 register, beside
  // the tag RAM read, rather than from the issue choice. They see the MSHRs and
  // entries one cycle later than S0 would, which changes nothing for this line:
  // only operations on its own set, which the set hazard keeps out of S1 and S2
  // meanwhile, allocate, merge or retire its MSHR or queue it for write-back
  // in a way that a miss can see.
  assign mshr_lookup_line_o = s1_cam_line_q;
  assign mshr_lookup_valid_o = s1_q.valid && (s1_q.op inside {OpRead, OpWrite});
  assign wbb_lookup_line_o = s1_cam_line_q;
  assign wbb_lookup_valid_o = mshr_lookup_valid_o;
  assign s1_mshr_match = mshr_lookup_valid_o && mshr_lookup_match_i;
  assign s1_mshr_idx = mshr_lookup_idx_i;
  assign s1_wbb_match = wbb_lookup_valid_o ? wbb_lookup_match_i : '0;
  assign s1_is_req = s1_q.valid && (s1_q.op inside {OpRead, OpWrite});
  assign s1_is_fill = s1_q.valid && (s1_q.op == OpFill);
  assign s1_is_walk = s1_q.valid && (s1_q.op == OpWalk);
  assign s1_write = s1_q.op == OpWrite;
  assign s1_tag = line_tag(s1_q.line);

  always_comb begin
    for (int unsigned way = 0; way < NumWays; way++) begin
      parity_err[way] = (^state_rdata[way]) || (state_rdata[way].valid && (^tag_rdata[way]));
      way_valid[way] = state_rdata[way].valid && !parity_err[way];
      way_dirty[way] = way_valid[way] && state_rdata[way].dirty;
      hit_vec[way] = way_valid[way] && (tag_rdata[way][TagBits-1:0] == s1_tag);
    end
    parity_any = |parity_err;
    hit_any = |hit_vec;
    parity_way = way_index(lowest_way(parity_err));
    hit_way = way_index(hit_vec);
  end

  assign hit_state = state_rdata[hit_way];

  // The MSHR view follows the CAM match for a request, the pass index for a fill
  assign mshr_view_idx_o = s1_is_fill ? s1_q.mshr : s1_mshr_idx;

  assign can_merge = (mshr_view_i.merged < MergeCountWidth'(MaxMerged)) &&
      !(s1_write && mshr_view_i.has_reads);

  // A write that would dirty a clean line asks the partition counters. Without
  // the grant it is written through, which needs the write-back entry reserved
  // at issue, so a write issued without one goes back to its buffer and retries.
  logic hit_dirtying;
  logic hit_write_through;

  assign hit_dirtying = s1_is_req && s1_write && hit_any && !parity_any && !hit_state.dirty;
  assign hit_write_through = hit_dirtying && !dirty_grant_i;

  // A lookup issued with a reserved MSHR allocates that one. A new read that
  // needs an MSHR while reads wait in the queue goes in behind them, and the
  // queue's own head is exempt.
  logic alloc_ok;
  logic behind_queue;

  assign alloc_ok = s1_q.token || (free_ok_i && !behind_queue);
  assign behind_queue = !s1_write && !s1_q.queued && queue_busy_i;

  always_comb begin
    if (parity_any) begin
      outcome = OutParity;
    end else if (hit_any) begin
      outcome = (hit_write_through && !s1_q.reserved) ? OutRetry : OutHit;
    end else if (s1_mshr_match) begin
      outcome = can_merge ? OutMerge : OutWaitMshr;
    end else if (alloc_ok) begin
      outcome = OutAlloc;
    end else begin
      outcome = OutWaitAny;
    end
  end

  // Only lookups that may take an MSHR from the free pool ask for one; the
  // reservations read this from flops
  assign alloc_intent_o = s1_is_req && !s1_mshr_match && !s1_q.token && !behind_queue;

  assign fill_needed = !(s1_write && s1_q.full);

  // Fill pass: ways of the owner, dirty decision and victim
  hyd_mshr_view_t fill_view;
  logic [NumWays-1:0][RrpvWidth-1:0] state_rrpv;
  logic fill_stash_ask;
  logic fill_no_install;
  logic fill_wants_dirty;
  logic fill_write_through;
  logic fill_as_stash;
  logic [WayBits-1:0] victim_way;
  logic [NumWays-1:0] victim_allowed;
  logic [NumWays-1:0][RrpvWidth-1:0] aged_rrpv;
  logic install;
  logic install_dirty;
  hyd_way_state_t victim_state;
  logic victim_dirty;

  always_comb begin
    fill_view = mshr_view_i;
    fill_view.written_any = s1_pass_view_q.written_any;
    fill_view.fill_err = s1_pass_view_q.fill_err;
    fill_view.part = s1_pass_view_q.part;
    fill_view.stash = s1_pass_view_q.stash;
  end

  hyd_fill_victim #(
      .Cfg(Cfg)
  ) u_fill_victim (
      .part_cfg_i     (s1_part_cfg_q),
      .view_i         (fill_view),
      .pass_info_i    (s1_pass_info_q),
      .way_valid_i    (way_valid),
      .way_dirty_i    (way_dirty),
      .way_rrpv_i     (state_rrpv),
      .dirty_grant_i  (dirty_grant_i),
      .stash_grant_i  (stash_grant_i),
      .stash_ask_o    (fill_stash_ask),
      .no_install_o   (fill_no_install),
      .wants_dirty_o  (fill_wants_dirty),
      .write_through_o(fill_write_through),
      .as_stash_o     (fill_as_stash),
      .install_o      (install),
      .install_dirty_o(install_dirty),
      .victim_way_o   (victim_way),
      .allowed_o      (victim_allowed),
      .rrpv_o         (aged_rrpv)
  );

  assign state_rrpv   = way_rrpv(state_rdata);
  assign victim_state = state_rdata[victim_way];
  assign victim_dirty = way_dirty[victim_way];

  // Requests to the partition counters
  always_comb begin
    dirty_req_o  = 1'b0;
    dirty_part_o = hit_state.owner;
    stash_req_o  = 1'b0;
    stash_part_o = s1_pass_view_q.part;
    if (s1_is_fill) begin
      dirty_req_o  = !fill_no_install && fill_wants_dirty;
      dirty_part_o = s1_pass_view_q.part;
      stash_req_o  = !fill_no_install && fill_stash_ask;
    end else if (hit_dirtying) begin
      dirty_req_o = 1'b1;
    end
  end

  // Walker pass: the first way in scope to clean or invalidate
  logic [NumWays-1:0] walk_in_scope;
  logic [NumWays-1:0] walk_targets;
  logic [NumWays-1:0] walk_pick;
  logic walk_found;
  logic [WayBits-1:0] walk_way;
  hyd_way_state_t walk_state;

  always_comb begin
    for (int unsigned way = 0; way < NumWays; way++) begin
      automatic logic [LineAddrWidth-1:0] real_line;
      real_line = line_unhash(rebuild_line(tag_rdata[way][TagBits-1:0], bank_set(s1_q.line)),
                              reg_cfg_i.bankmap);
      walk_in_scope[way] = way_valid[way] && s1_scope_q.parts[state_rdata[way].owner] &&
          (!s1_scope_q.range_en || ((real_line >= s1_scope_q.range_base) &&
                                    (real_line <= s1_scope_q.range_limit)));
    end
    walk_targets = s1_scope_q.invalidate ? walk_in_scope : (walk_in_scope & way_dirty);
    walk_pick = lowest_way(walk_targets);
    walk_found = walk_targets != '0;
    walk_way = way_index(walk_pick);
  end

  assign walk_state = state_rdata[walk_way];
  assign walk_done_valid_o = s1_is_walk;
  assign walk_more_o = (walk_targets & ~walk_pick) != '0;

  // Dirty marks of the set: raised when a line turns dirty, cleared when a
  // walker pass leaves no dirty way behind
  assign dirty_set_o = bank_set(s1_q.line);
  assign dirty_clear_o = s1_is_walk && ((way_dirty & ~(walk_found ? walk_pick : '0)) == '0);
  assign dirty_mark_o = (s1_is_fill && install && install_dirty && dirty_grant_i) ||
      (hit_dirtying && dirty_grant_i);

  // Outcome to issue
  assign s1_req_o = s1_is_req;
  assign s1_slot_o = s1_q.slot;
  assign s1_accept_o = !(outcome inside {OutWaitMshr, OutWaitAny, OutRetry});
  assign s1_wait_any_o = outcome == OutWaitAny;
  assign s1_wait_mshr_o = outcome == OutWaitMshr;
  assign s1_retry_o = outcome == OutRetry;
  assign s1_wait_idx_o = s1_mshr_idx;
  assign s1_rd_release_o = !s1_write && !(outcome inside {OutParity, OutHit});
  assign s1_ack_release_o = s1_write && !s1_accept_o;
  assign s1_token_o = s1_is_req && s1_q.token;

  // MSHR allocation and merge
  always_comb begin
    mshr_upd_o = '0;
    mshr_upd_o.alloc = s1_is_req && (outcome == OutAlloc);
    mshr_upd_o.merge = s1_is_req && (outcome == OutMerge);
    mshr_upd_o.idx = s1_mshr_idx;
    if (outcome == OutAlloc) begin
      mshr_upd_o.idx = s1_q.token ? s1_q.mshr : free_idx_i;
    end
    mshr_upd_o.token = s1_q.token;
    mshr_upd_o.write = s1_write;
    mshr_upd_o.line = s1_q.line;
    mshr_upd_o.port = s1_q.port;
    mshr_upd_o.tag = s1_q.tag;
    mshr_upd_o.age = s1_q.age;
    mshr_upd_o.crit_beat = s1_q.crit_beat;
    mshr_upd_o.part = s1_q.part;
    mshr_upd_o.stash = s1_q.stash;
    mshr_upd_o.window_hit = s1_q.window_hit;
    mshr_upd_o.event_id = s1_q.event_id;
    mshr_upd_o.event_en = s1_q.event_en;
    mshr_upd_o.fill_needed = fill_needed;
    mshr_upd_o.wbb_idx = wbb_youngest_idx_i;
    mshr_upd_o.wbb_seq = wbb_youngest_seq_i;
    if (fill_needed && (s1_wbb_match != '0)) begin
      mshr_upd_o.wbb_copy = wbb_youngest_full_i;
      mshr_upd_o.wbb_wait = !wbb_youngest_full_i;
    end
    mshr_upd_o.mask = s1_write ? s1_mask_q : '0;
    mshr_upd_o.data = s1_data_q;
  end

  assign wbb_s1_match_o = s1_wbb_match;
  assign wbb_copy_set_o = mshr_upd_o.alloc && mshr_upd_o.wbb_copy;
  assign pass_done_o = s1_is_fill;
  assign pass_idx_o = s1_q.mshr;

  // Write acknowledge
  assign ack_push_o = s1_is_req && s1_write && s1_accept_o;
  assign ack_port_o = s1_q.port;
  assign ack_o = '{tag: s1_q.tag, err: outcome == OutParity};

  // Statistics
  assign read_hit_o = s1_is_req && !s1_write && (outcome == OutHit);
  assign read_miss_o = s1_is_req && !s1_write && (outcome inside {OutMerge, OutAlloc});
  assign read_part_o = s1_q.part;

  always_comb begin
    tag_err_o = '0;
    tag_err_o.valid = s1_is_req && parity_any;
    tag_err_o.kind = ErrTagParity;
    tag_err_o.slice = SliceIdWidth'(SliceId);
    tag_err_o.set = slice_set(s1_q.line);
    tag_err_o.way = 4'(parity_way);
    tag_err_o.line = line_unhash(
        rebuild_line(tag_rdata[parity_way][TagBits-1:0], bank_set(s1_q.line)), reg_cfg_i.bankmap);
  end

  // What S2..S4 do, and the state and tag writes
  always_comb begin
    s2_next = '0;
    s2_next.valid = s1_q.valid;
    s2_next.op = s1_q.op;
    s2_next.reserved = s1_q.reserved;
    s2_next.set = (SetIdxWidth - 1)'(bank_set(s1_q.line));
    s2_next.line = s1_q.line;
    s2_next.port = s1_q.port;
    s2_next.tag = s1_q.tag;
    s2_next.age = s1_q.age;
    s2_next.crit_beat = s1_q.crit_beat;
    s2_next.way = 4'(hit_way);
    s2_next.event_id = s1_q.event_id;
    s2_tag_we_next = 1'b0;
    s2_tag_entry_next = {^s1_tag, s1_tag};
    s2_state_we_next = 1'b0;
    s2_state_mask_next = '0;
    s2_state_next = state_rdata;
    s2_mask_next = s1_mask_q;
    s2_data_next = s1_data_q;
    s2_poison_next = '0;
    count_o = '0;

    if (s1_is_req) begin
      unique case (outcome)
        OutParity: begin
          s2_next.respond = !s1_write;
          s2_next.rsp_err = 1'b1;
          s2_state_we_next = 1'b1;
          s2_state_mask_next[parity_way] = 1'b1;
          s2_state_next[parity_way].valid = 1'b0;
          s2_state_next[parity_way].dirty = 1'b0;
          s2_state_next[parity_way] = with_parity(s2_state_next[parity_way]);
          count_o.remove = state_rdata[parity_way].valid;
          count_o.remove_part = state_rdata[parity_way].owner;
          count_o.remove_dirty = state_rdata[parity_way].dirty;
          count_o.remove_stash = state_rdata[parity_way].stash;
        end
        OutHit: begin
          s2_state_we_next = 1'b1;
          s2_state_mask_next[hit_way] = 1'b1;
          s2_state_next[hit_way].rrpv = RrpvHit;
          if (s1_write) begin
            s2_next.data_read = s1_q.partial;
            s2_next.merge_write = s1_q.partial;
            s2_next.data_write = !s1_q.partial;
            s2_next.wt_hit = hit_write_through;
            s2_next.event_pulse = s1_q.event_en;
            if (hit_dirtying && dirty_grant_i) begin
              s2_state_next[hit_way].dirty = 1'b1;
              count_o.dirty_inc = 1'b1;
              count_o.dirty_part = hit_state.owner;
            end
          end else begin
            s2_next.respond   = 1'b1;
            s2_next.data_read = 1'b1;
          end
          s2_state_next[hit_way] = with_parity(s2_state_next[hit_way]);
        end
        default: ;
      endcase
    end

    if (s1_is_fill) begin
      s2_next.way = 4'(victim_way);
      s2_next.install = install;
      s2_next.victim_wb = install && victim_dirty;
      s2_next.data_read = install && victim_dirty;
      s2_next.victim_line = rebuild_line(tag_rdata[victim_way][TagBits-1:0], bank_set(s1_q.line));
      s2_next.write_through = fill_write_through;
      s2_next.partial_wb = s1_pass_view_q.fill_err;
      s2_next.event_id = s1_pass_info_q.event_id;
      s2_next.event_pulse = s1_pass_info_q.event_en && install;
      s2_next.event_after_b = s1_pass_info_q.event_en && !install && fill_write_through;
      s2_mask_next = mshr_view_i.mask;
      s2_data_next = mshr_view_i.data;
      s2_poison_next = mshr_view_i.poison;
      if (install) begin
        s2_tag_we_next   = 1'b1;
        s2_state_we_next = 1'b1;
        for (int unsigned way = 0; way < NumWays; way++) begin
          if (victim_allowed[way]) begin
            s2_state_mask_next[way] = 1'b1;
            s2_state_next[way].rrpv = aged_rrpv[way];
            s2_state_next[way] = with_parity(s2_state_next[way]);
          end
        end
        s2_state_next[victim_way] = with_parity(
          '{
              valid: 1'b1,
              dirty: install_dirty,
              stash: fill_as_stash,
              owner: s1_pass_view_q.part,
              rrpv: RrpvWidth'(RrpvInsert),
              parity: 1'b0
          }
        );
        count_o.add = 1'b1;
        count_o.add_part = s1_pass_view_q.part;
        count_o.add_dirty = install_dirty;
        count_o.add_stash = fill_as_stash;
        count_o.remove = victim_state.valid;
        count_o.remove_part = victim_state.owner;
        count_o.remove_dirty = victim_state.dirty;
        count_o.remove_stash = victim_state.stash;
      end
    end

    // A walker pass cleans or invalidates one way; a clean counts as a dirty
    // line leaving and a clean one arriving
    if (s1_is_walk && walk_found) begin
      s2_next.way = 4'(walk_way);
      s2_next.victim_wb = way_dirty[walk_way];
      s2_next.data_read = way_dirty[walk_way];
      s2_next.victim_line = rebuild_line(tag_rdata[walk_way][TagBits-1:0], bank_set(s1_q.line));
      s2_state_we_next = 1'b1;
      s2_state_mask_next[walk_way] = 1'b1;
      s2_state_next[walk_way].dirty = 1'b0;
      if (s1_scope_q.invalidate) begin
        s2_state_next[walk_way].valid = 1'b0;
      end
      s2_state_next[walk_way] = with_parity(s2_state_next[walk_way]);
      count_o.remove = 1'b1;
      count_o.remove_part = walk_state.owner;
      count_o.remove_dirty = walk_state.dirty;
      count_o.remove_stash = walk_state.stash;
      count_o.add = !s1_scope_q.invalidate;
      count_o.add_part = walk_state.owner;
      count_o.add_stash = walk_state.stash;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_q <= '0;
      s2_tag_we_q <= 1'b0;
      s2_state_we_q <= 1'b0;
    end else begin
      s2_q <= s2_next;
      s2_tag_we_q <= s2_tag_we_next;
      s2_state_we_q <= s2_state_we_next;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_q.valid) begin
      s2_tag_entry_q <= s2_tag_entry_next;
      s2_state_mask_q <= s2_state_mask_next;
      s2_state_q <= s2_state_next;
      s2_mask_q <= s2_mask_next;
      s2_data_q <= s2_data_next;
      s2_poison_q <= s2_poison_next;
    end
  end

  assign s2_o = s2_q;
  assign s2_data_write_next_o = s2_next.valid && s2_next.data_write;
  assign s2_mask_o = s2_mask_q;
  assign s2_data_o = s2_data_q;
  assign s2_poison_o = s2_poison_q;
  assign stage_valid_o = {s2_q.valid, s1_q.valid};
  assign write_busy_o = (s1_q.valid && (s1_q.op == OpWrite)) || (s2_q.valid && (s2_q.op == OpWrite));

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  assert property (s1_is_req |-> !(hit_any && s1_mshr_match))
  else $error("hyd_tag_pipe: line both cached and in an MSHR");
  assert property (s1_is_req |-> $onehot0(hit_vec))
  else $error("hyd_tag_pipe: line cached in two ways");
  assert property (mshr_upd_o.alloc && !s1_q.token |-> free_ok_i)
  else $error("hyd_tag_pipe: allocation without a free MSHR");
  assert property (s1_is_req && s1_q.token && !parity_any && !hit_any && !s1_mshr_match |->
                   mshr_upd_o.alloc && (mshr_upd_o.idx == s1_q.mshr))
  else $error("hyd_tag_pipe: lookup with a reserved MSHR missed without taking it");
  assert property (s1_is_req && s1_q.queued |-> !s1_write)
  else $error("hyd_tag_pipe: write from the wait queue");
  assert property (s1_is_fill |-> !s1_mshr_match)
  else $error("hyd_tag_pipe: fill pass matched an MSHR");
  assert property (s1_is_fill && install |-> !hit_any)
  else $error("hyd_tag_pipe: fill of a line already cached");
  assert property (s1_is_fill |-> !(s2_next.victim_wb && s2_next.write_through))
  else $error("hyd_tag_pipe: fill pass with two lines for the write-back buffer");
  assert property (s2_next.valid && (s2_next.victim_wb || s2_next.write_through || s2_next.wt_hit)
                   |-> s2_next.reserved)
  else $error("hyd_tag_pipe: write-back buffer line without a reserved entry");
  assert property (dirty_grant_i |-> dirty_req_o)
  else $error("hyd_tag_pipe: dirty grant without a request");
  assert property (s1_is_fill && install && fill_write_through |-> !victim_dirty)
  else $error("hyd_tag_pipe: written-through line evicts a dirty line");
  assert property (s1_is_fill && install_dirty |-> dirty_grant_i)
  else $error("hyd_tag_pipe: line installed dirty without a grant");
  assert property (s1_is_fill && install |-> victim_allowed[victim_way])
  else $error("hyd_tag_pipe: victim outside the allowed ways");
  assert property (s1_is_fill |-> (s1_pass_view_q.written_any == mshr_view_i.written_any) &&
                   (s1_pass_view_q.fill_err == mshr_view_i.fill_err) &&
                   (s1_pass_view_q.part == mshr_view_i.part) &&
                   (s1_pass_view_q.stash == mshr_view_i.stash))
  else $error("hyd_tag_pipe: MSHR of a fill pass changed between S0 and S1");
  assert property (s1_is_walk |-> !s1_mshr_match)
  else $error("hyd_tag_pipe: walker pass matched an MSHR");
  assert property (s1_cam_line_q == s1_q.line)
  else $error("hyd_tag_pipe: CAM copy of the S1 line differs from the S1 register");
  assert property (s0_i.valid |-> 1'(bank_set(s0_i.line)) == sub_bank(Cfg, s0_i.line))
  else $error("hyd_tag_pipe: tag sub-bank differs from the sub-bank of the line");
`endif

endmodule
