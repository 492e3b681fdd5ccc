// Tag pipeline of one bank, S0 to S4
//
// S0 reads the tag RAM and the line state and presents the line to the MSHR and
// write-back CAMs. S1 checks parity, compares all ways and settles the
// operation once: hit, merge, allocate, wait, or for a fill pass the victim and
// the install. S2 reads or writes the data array, S3 sees the corrected data
// (and installs a fill), S4 hands a read to the response queue or writes the
// merged words of a partial write. Every operation takes the same stages, so
// the hit latency never depends on MSHR or write-back traffic.
module hyd_tag_pipe
  import hyd_pkg::*;
  import hyd_slice_pkg::*;
#(
    parameter hyd_cfg_t Cfg = HydArrayCfg,
    parameter int unsigned SliceId = 0,
    parameter int unsigned BankId = 0
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  hyd_reg_cfg_t                            reg_cfg_i,
    input  hyd_op_t                                 s0_i,
    input  logic           [     LineMaskWidth-1:0] s0_mask_i,
    input  logic           [     LineDataWidth-1:0] s0_data_i,
    output logic                                    s1_req_o,
    output logic           [      SlotIdxWidth-1:0] s1_slot_o,
    output logic                                    s1_accept_o,
    output logic                                    s1_wait_any_o,
    output logic                                    s1_wait_mshr_o,
    output logic           [      MshrIdxWidth-1:0] s1_wait_idx_o,
    output logic                                    s1_rd_release_o,
    output logic                                    s1_ack_release_o,
    output logic           [     LineAddrWidth-1:0] mshr_lookup_line_o,
    output logic                                    mshr_lookup_valid_o,
    input  logic                                    mshr_lookup_match_i,
    input  logic           [      MshrIdxWidth-1:0] mshr_lookup_idx_i,
    output logic                                    alloc_intent_o,
    input  logic                                    free_ok_i,
    input  logic           [      MshrIdxWidth-1:0] free_idx_i,
    output hyd_mshr_upd_t                           mshr_upd_o,
    output logic           [      MshrIdxWidth-1:0] mshr_view_idx_o,
    input  hyd_mshr_view_t                          mshr_view_i,
    output logic                                    pass_done_o,
    output logic           [      MshrIdxWidth-1:0] pass_idx_o,
    output logic           [     LineAddrWidth-1:0] wbb_lookup_line_o,
    output logic                                    wbb_lookup_valid_o,
    input  logic           [ Cfg.NumWbbEntries-1:0] wbb_lookup_match_i,
    output logic           [ Cfg.NumWbbEntries-1:0] wbb_s1_match_o,
    input  logic           [       WbbIdxWidth-1:0] wbb_youngest_idx_i,
    input  logic                                    wbb_youngest_full_i,
    input  logic           [        WbSeqWidth-1:0] wbb_youngest_seq_i,
    output logic                                    wbb_copy_set_o,
    output logic                                    wbb_pass_end_o,
    output logic                                    wbb_write_o,
    output hyd_wb_line_t                            wbb_line_o,
    output logic                                    rd_push_o,
    output logic           [       PortIdWidth-1:0] rd_port_o,
    output hyd_rsp_line_t                           rd_line_o,
    output logic                                    ack_push_o,
    output logic           [       PortIdWidth-1:0] ack_port_o,
    output hyd_wr_ack_t                             ack_o,
    output hyd_count_upd_t                          count_o,
    output logic                                    read_hit_o,
    output logic                                    read_miss_o,
    output logic           [       PartIdWidth-1:0] read_part_o,
    output hyd_err_event_t                          tag_err_o,
    output hyd_err_event_t                          data_err_o,
    input  logic           [                   1:0] inject_data_i,
    output logic                                    data_write_o,
    input  logic           [                   1:0] inject_tag_i,
    output logic                                    tag_write_o,
    output logic           [Cfg.SetsPerSlice/2-1:0] dirty_sets_o,
    output logic                                    idle_o
);

  localparam int unsigned NumWays = Cfg.NumWays;
  localparam int unsigned WayBits = $clog2(NumWays);
  localparam int unsigned NumWbb = Cfg.NumWbbEntries;
  localparam int unsigned SliceBits = $clog2(Cfg.NumSlices);
  localparam int unsigned SetBits = $clog2(Cfg.SetsPerSlice);
  localparam int unsigned BankSets = Cfg.SetsPerSlice / 2;
  localparam int unsigned BankSetBits = SetBits - 1;
  localparam int unsigned BankSetLsb = SliceBits + 1;
  localparam int unsigned TagLsb = SliceBits + SetBits;
  localparam int unsigned TagBits = LineAddrWidth - TagLsb;
  localparam int unsigned TagEntryWidth = TagBits + 1;
  localparam int unsigned StateWidth = $bits(hyd_way_state_t);
  localparam int unsigned DataIndexBits = BankSetBits + WayBits;
  localparam logic [RrpvWidth-1:0] RrpvHit = '0;

  typedef enum logic [2:0] {
    OutParity,
    OutHit,
    OutMerge,
    OutWaitMshr,
    OutAlloc,
    OutWaitAny
  } outcome_e;

  // What a lookup does in S2..S4
  typedef struct packed {
    logic valid;
    hyd_op_e op;
    logic respond;
    logic rsp_err;
    logic data_read;
    logic data_write;
    logic merge_write;
    logic install;
    logic victim_wb;
    logic write_through;
    logic [WayBits-1:0] way;
    logic [BankSetBits-1:0] set;
    logic [LineAddrWidth-1:0] line;
    logic [LineAddrWidth-1:0] victim_line;
    logic [PortIdWidth-1:0] port;
    logic [RobIdxWidth-1:0] tag;
    logic crit_beat;
  } stage_t;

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

  // Arrays
  logic tag_req;
  logic tag_we;
  logic [BankSetBits-1:0] tag_addr;
  logic [NumWays-1:0] tag_wmask;
  logic [NumWays-1:0][TagEntryWidth-1:0] tag_wdata;
  logic [NumWays-1:0][TagEntryWidth-1:0] tag_rdata;
  logic state_re;
  logic state_we;
  logic [BankSetBits-1:0] state_waddr;
  logic [NumWays-1:0] state_wmask;
  hyd_way_state_t [NumWays-1:0] state_wdata;
  hyd_way_state_t [NumWays-1:0] state_rdata;
  logic data_req;
  logic data_we;
  logic [DataIndexBits-1:0] data_index;
  logic [WordsPerLine-1:0] data_word_we;
  logic [LineDataWidth-1:0] data_wdata;
  logic [WordsPerLine-1:0] data_wpoison;
  logic [1:0] data_inject;
  logic [LineDataWidth-1:0] data_rdata;
  logic [WordsPerLine-1:0] data_rsingle;
  logic [WordsPerLine-1:0] data_rdouble;

  // Stage registers
  hyd_op_t s1_q;
  logic [LineMaskWidth-1:0] s1_mask_q;
  logic [LineDataWidth-1:0] s1_data_q;
  logic s1_mshr_match_q;
  logic [MshrIdxWidth-1:0] s1_mshr_idx_q;
  logic [NumWbb-1:0] s1_wbb_match_q;
  stage_t s2_q;
  stage_t s3_q;
  stage_t s4_q;
  logic [LineMaskWidth-1:0] s2_mask_q;
  logic [LineDataWidth-1:0] s2_data_q;
  logic [WordsPerLine-1:0] s2_poison_q;
  logic [LineMaskWidth-1:0] s3_mask_q;
  logic [LineDataWidth-1:0] s3_data_q;
  logic [WordsPerLine-1:0] s3_poison_q;
  logic [LineDataWidth-1:0] s4_data_q;
  logic [WordsPerLine-1:0] s4_word_we_q;
  logic [WordsPerLine-1:0] s4_poison_q;
  logic s4_err_q;
  logic s2_tag_we_q;
  logic [TagEntryWidth-1:0] s2_tag_entry_q;
  logic s2_state_we_q;
  logic [NumWays-1:0] s2_state_mask_q;
  hyd_way_state_t [NumWays-1:0] s2_state_q;
  logic [BankSets-1:0] dirty_sets_q;

  // S1 signals
  logic s1_is_req;
  logic s1_is_fill;
  logic s1_write;
  logic [TagBits-1:0] s1_tag;
  logic [NumWays-1:0] way_valid;
  logic [NumWays-1:0] parity_err;
  logic [NumWays-1:0] hit_vec;
  logic parity_any;
  logic [WayBits-1:0] parity_way;
  logic hit_any;
  logic [WayBits-1:0] hit_way;
  logic can_merge;
  outcome_e outcome;
  logic [NumWays-1:0] allowed;
  logic [NumWays-1:0] select_valid;
  logic [NumWays-1:0][RrpvWidth-1:0] way_rrpv;
  logic [NumWays-1:0][RrpvWidth-1:0] aged_rrpv;
  logic victim_found;
  logic [WayBits-1:0] victim_way;
  logic install;
  hyd_way_state_t victim_state;
  logic victim_dirty;
  logic fill_needed;
  stage_t s2_next;
  logic s2_tag_we_next;
  logic [TagEntryWidth-1:0] s2_tag_entry_next;
  logic s2_state_we_next;
  logic [NumWays-1:0] s2_state_mask_next;
  hyd_way_state_t [NumWays-1:0] s2_state_next;
  logic [LineMaskWidth-1:0] s2_mask_next;
  logic [LineDataWidth-1:0] s2_data_next;
  logic [WordsPerLine-1:0] s2_poison_next;
  logic dirty_set_next;

  // S3 and S4 signals
  logic [LineDataWidth-1:0] merged_data;
  logic [WordsPerLine-1:0] merged_word_we;
  logic [WordsPerLine-1:0] merged_poison;
  logic s2_data_read;
  logic s2_data_write;
  logic s3_data_write;
  logic s4_data_write;

  // ---------------------------------------------------------------------------
  // S0: tag and state read, CAM lookups
  // ---------------------------------------------------------------------------
  logic s0_lookup;
  logic s0_init;

  assign s0_lookup = s0_i.valid && (s0_i.op inside {OpRead, OpWrite, OpFill});
  assign s0_init = s0_i.valid && (s0_i.op == OpInit);

  assign mshr_lookup_line_o = s0_i.line;
  assign mshr_lookup_valid_o = s0_i.valid && (s0_i.op inside {OpRead, OpWrite});
  assign wbb_lookup_line_o = s0_i.line;
  assign wbb_lookup_valid_o = mshr_lookup_valid_o;

  // Tag RAM: fill writes at S2 and reads at S0 never meet (issue reservation)
  always_comb begin
    tag_req = s0_lookup || s0_init || s2_tag_we_q;
    tag_we = s0_init || s2_tag_we_q;
    tag_addr = s2_tag_we_q ? s2_q.set : bank_set(s0_i.line);
    tag_wmask = '1;
    tag_wdata = '0;
    if (s2_tag_we_q) begin
      tag_wmask = '0;
      tag_wmask[s2_q.way] = 1'b1;
      for (int unsigned way = 0; way < NumWays; way++) begin
        tag_wdata[way] = s2_tag_entry_q;
        if (inject_tag_i != 2'd0) begin
          tag_wdata[way][0] = ~s2_tag_entry_q[0];
        end
        if (inject_tag_i == 2'd2) begin
          tag_wdata[way][1] = ~s2_tag_entry_q[1];
        end
      end
    end
  end

  assign tag_write_o = s2_tag_we_q;

  hyd_ram_1p #(
      .Depth(BankSets),
      .Width(NumWays * TagEntryWidth),
      .MaskWidth(NumWays)
  ) u_tag_ram (
      .clk_i(clk_i),
      .req_i(tag_req),
      .we_i(tag_we),
      .addr_i(tag_addr),
      .wmask_i(tag_wmask),
      .wdata_i(tag_wdata),
      .rdata_o(tag_rdata)
  );

  // Line state: one read port at S0, one write port at S2 (or S0 for the walker)
  always_comb begin
    state_re = s0_lookup;
    state_we = s0_init || s2_state_we_q;
    state_waddr = s2_state_we_q ? s2_q.set : bank_set(s0_i.line);
    state_wmask = s2_state_we_q ? s2_state_mask_q : '1;
    state_wdata = s2_state_q;
    if (!s2_state_we_q) begin
      for (int unsigned way = 0; way < NumWays; way++) begin
        state_wdata[way] = with_parity('{valid: 1'b0, dirty: 1'b0, stash: 1'b0, owner: '0, rrpv: '1,
                                         parity: 1'b0});
      end
    end
  end

  hyd_ram_1r1w #(
      .Depth(BankSets),
      .Width(NumWays * StateWidth),
      .MaskWidth(NumWays)
  ) u_state_ram (
      .clk_i(clk_i),
      .re_i(state_re),
      .raddr_i(bank_set(s0_i.line)),
      .rdata_o(state_rdata),
      .we_i(state_we),
      .waddr_i(state_waddr),
      .wmask_i(state_wmask),
      .wdata_i(state_wdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_q <= '0;
      s1_mshr_match_q <= 1'b0;
      s1_mshr_idx_q <= '0;
      s1_wbb_match_q <= '0;
    end else begin
      s1_q <= s0_i;
      s1_mshr_match_q <= mshr_lookup_valid_o && mshr_lookup_match_i;
      s1_mshr_idx_q <= mshr_lookup_idx_i;
      s1_wbb_match_q <= wbb_lookup_valid_o ? wbb_lookup_match_i : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s0_i.valid) begin
      s1_mask_q <= s0_mask_i;
      s1_data_q <= s0_data_i;
    end
  end

  // ---------------------------------------------------------------------------
  // S1: parity, compare, outcome
  // ---------------------------------------------------------------------------
  assign s1_is_req = s1_q.valid && (s1_q.op inside {OpRead, OpWrite});
  assign s1_is_fill = s1_q.valid && (s1_q.op == OpFill);
  assign s1_write = s1_q.op == OpWrite;
  assign s1_tag = line_tag(s1_q.line);

  always_comb begin
    for (int unsigned way = 0; way < NumWays; way++) begin
      way_valid[way] = state_rdata[way].valid;
      way_rrpv[way] = state_rdata[way].rrpv;
      parity_err[way] = (^state_rdata[way]) || (state_rdata[way].valid && (^tag_rdata[way]));
      hit_vec[way] = state_rdata[way].valid && !parity_err[way] &&
          (tag_rdata[way][TagBits-1:0] == s1_tag);
    end
    parity_any = |parity_err;
    hit_any = |hit_vec;
    parity_way = '0;
    hit_way = '0;
    for (int way = NumWays - 1; way >= 0; way--) begin
      if (parity_err[way]) begin
        parity_way = WayBits'(way);
      end
      if (hit_vec[way]) begin
        hit_way = WayBits'(way);
      end
    end
  end

  // The MSHR view follows the CAM match for a request, the pass index for a fill
  assign mshr_view_idx_o = s1_is_fill ? s1_q.mshr : s1_mshr_idx_q;

  assign can_merge = (mshr_view_i.merged < MergeCountWidth'(MaxMerged)) &&
      !(s1_write && mshr_view_i.has_reads);

  always_comb begin
    if (parity_any) begin
      outcome = OutParity;
    end else if (hit_any) begin
      outcome = OutHit;
    end else if (s1_mshr_match_q) begin
      outcome = can_merge ? OutMerge : OutWaitMshr;
    end else if (free_ok_i) begin
      outcome = OutAlloc;
    end else begin
      outcome = OutWaitAny;
    end
  end

  assign alloc_intent_o = s1_is_req && !s1_mshr_match_q;
  assign fill_needed = !(s1_write && s1_q.full);

  // Fill pass: victim among the partition's ways
  assign allowed = reg_cfg_i.part[mshr_view_i.part].way_mask[NumWays-1:0];
  assign select_valid = way_valid & ~parity_err;

  hyd_victim_sel #(
      .NumWays(NumWays)
  ) u_victim_sel (
      .valid_i(select_valid),
      .rrpv_i(way_rrpv),
      .allowed_i(allowed),
      .found_o(victim_found),
      .way_o(victim_way),
      .rrpv_o(aged_rrpv)
  );

  assign install = victim_found && !mshr_view_i.fill_err;
  assign victim_state = state_rdata[victim_way];
  assign victim_dirty = victim_state.valid && victim_state.dirty && !parity_err[victim_way];

  // Outcome to issue
  assign s1_req_o = s1_is_req;
  assign s1_slot_o = s1_q.slot;
  assign s1_accept_o = !(outcome inside {OutWaitMshr, OutWaitAny});
  assign s1_wait_any_o = outcome == OutWaitAny;
  assign s1_wait_mshr_o = outcome == OutWaitMshr;
  assign s1_wait_idx_o = s1_mshr_idx_q;
  assign s1_rd_release_o = !s1_write && !(outcome inside {OutParity, OutHit});
  assign s1_ack_release_o = s1_write && !s1_accept_o;

  // MSHR allocation and merge
  always_comb begin
    mshr_upd_o = '0;
    mshr_upd_o.alloc = s1_is_req && (outcome == OutAlloc);
    mshr_upd_o.merge = s1_is_req && (outcome == OutMerge);
    mshr_upd_o.idx = (outcome == OutAlloc) ? free_idx_i : s1_mshr_idx_q;
    mshr_upd_o.write = s1_write;
    mshr_upd_o.line = s1_q.line;
    mshr_upd_o.port = s1_q.port;
    mshr_upd_o.tag = s1_q.tag;
    mshr_upd_o.crit_beat = s1_q.crit_beat;
    mshr_upd_o.part = s1_q.part;
    mshr_upd_o.stash = s1_q.stash;
    mshr_upd_o.window_hit = s1_q.window_hit;
    mshr_upd_o.event_id = s1_q.event_id;
    mshr_upd_o.event_en = s1_q.event_en;
    mshr_upd_o.fill_needed = fill_needed;
    mshr_upd_o.wbb_idx = wbb_youngest_idx_i;
    mshr_upd_o.wbb_seq = wbb_youngest_seq_i;
    if (fill_needed && (s1_wbb_match_q != '0)) begin
      mshr_upd_o.wbb_copy = wbb_youngest_full_i;
      mshr_upd_o.wbb_wait = !wbb_youngest_full_i;
    end
    mshr_upd_o.mask = s1_write ? s1_mask_q : '0;
    mshr_upd_o.data = s1_data_q;
  end

  assign wbb_s1_match_o = s1_wbb_match_q;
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
    s2_next.set = bank_set(s1_q.line);
    s2_next.line = s1_q.line;
    s2_next.port = s1_q.port;
    s2_next.tag = s1_q.tag;
    s2_next.crit_beat = s1_q.crit_beat;
    s2_next.way = hit_way;
    s2_tag_we_next = 1'b0;
    s2_tag_entry_next = {^s1_tag, s1_tag};
    s2_state_we_next = 1'b0;
    s2_state_mask_next = '0;
    s2_state_next = state_rdata;
    s2_mask_next = s1_mask_q;
    s2_data_next = s1_data_q;
    s2_poison_next = '0;
    dirty_set_next = 1'b0;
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
            s2_state_next[hit_way].dirty = 1'b1;
            s2_next.data_read = s1_q.partial;
            s2_next.merge_write = s1_q.partial;
            s2_next.data_write = !s1_q.partial;
            dirty_set_next = 1'b1;
            count_o.dirty_inc = !state_rdata[hit_way].dirty;
            count_o.dirty_part = state_rdata[hit_way].owner;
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
      s2_next.way = victim_way;
      s2_next.install = install;
      s2_next.victim_wb = install && victim_dirty;
      s2_next.data_read = install && victim_dirty;
      s2_next.victim_line = rebuild_line(tag_rdata[victim_way][TagBits-1:0], s2_next.set);
      s2_next.write_through = !install && mshr_view_i.written_any;
      s2_mask_next = mshr_view_i.mask;
      s2_data_next = mshr_view_i.data;
      s2_poison_next = mshr_view_i.poison;
      if (install) begin
        s2_tag_we_next   = 1'b1;
        s2_state_we_next = 1'b1;
        for (int unsigned way = 0; way < NumWays; way++) begin
          if (allowed[way]) begin
            s2_state_mask_next[way] = 1'b1;
            s2_state_next[way].rrpv = aged_rrpv[way];
            s2_state_next[way] = with_parity(s2_state_next[way]);
          end
        end
        s2_state_next[victim_way] = with_parity(
          '{
              valid: 1'b1,
              dirty: mshr_view_i.written_any,
              stash: mshr_view_i.stash,
              owner: mshr_view_i.part,
              rrpv: RrpvWidth'(RrpvInsert),
              parity: 1'b0
          }
        );
        dirty_set_next = mshr_view_i.written_any;
        count_o.add = 1'b1;
        count_o.add_part = mshr_view_i.part;
        count_o.add_dirty = mshr_view_i.written_any;
        count_o.add_stash = mshr_view_i.stash;
        count_o.remove = victim_state.valid;
        count_o.remove_part = victim_state.owner;
        count_o.remove_dirty = victim_state.dirty;
        count_o.remove_stash = victim_state.stash;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_q <= '0;
      s2_tag_we_q <= 1'b0;
      s2_state_we_q <= 1'b0;
      dirty_sets_q <= '0;
    end else begin
      s2_q <= s2_next;
      s2_tag_we_q <= s2_tag_we_next;
      s2_state_we_q <= s2_state_we_next;
      if (dirty_set_next) begin
        dirty_sets_q[bank_set(s1_q.line)] <= 1'b1;
      end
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

  assign dirty_sets_o  = dirty_sets_q;

  // ---------------------------------------------------------------------------
  // S2..S4: data array
  // ---------------------------------------------------------------------------
  assign s2_data_read  = s2_q.valid && s2_q.data_read;
  assign s2_data_write = s2_q.valid && s2_q.data_write;
  assign s3_data_write = s3_q.valid && s3_q.install;
  assign s4_data_write = s4_q.valid && s4_q.merge_write;

  always_comb begin
    data_req = s2_data_read || s2_data_write || s3_data_write || s4_data_write;
    data_we = s2_data_write || s3_data_write || s4_data_write;
    data_index = {s2_q.set, s2_q.way};
    data_word_we = '0;
    data_wdata = s2_data_q;
    data_wpoison = '0;
    if (s2_data_write) begin
      for (int unsigned word = 0; word < WordsPerLine; word++) begin
        data_word_we[word] = |s2_mask_q[word*8+:8];
      end
    end else if (s3_data_write) begin
      data_index   = {s3_q.set, s3_q.way};
      data_word_we = '1;
      data_wdata   = s3_data_q;
      data_wpoison = s3_poison_q;
    end else if (s4_data_write) begin
      data_index   = {s4_q.set, s4_q.way};
      data_word_we = s4_word_we_q;
      data_wdata   = s4_data_q;
      data_wpoison = s4_poison_q;
    end
    data_inject = data_we ? inject_data_i : 2'd0;
  end

  assign data_write_o = data_we;

  hyd_data_array #(
      .Cfg(Cfg)
  ) u_data_array (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(data_req),
      .we_i(data_we),
      .index_i(data_index),
      .word_we_i(data_word_we),
      .wdata_i(data_wdata),
      .wpoison_i(data_wpoison),
      .inject_i(data_inject),
      .rdata_o(data_rdata),
      .rsingle_o(data_rsingle),
      .rdouble_o(data_rdouble)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_q <= '0;
      s4_q <= '0;
    end else begin
      s3_q <= s2_q;
      s4_q <= s3_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_q.valid) begin
      s3_mask_q   <= s2_mask_q;
      s3_data_q   <= s2_data_q;
      s3_poison_q <= s2_poison_q;
    end
  end

  // S3: merge a partial write into the corrected line
  always_comb begin
    for (int unsigned word = 0; word < WordsPerLine; word++) begin
      automatic logic [7:0] bytes = s3_mask_q[word*8+:8];
      for (int unsigned byte_idx = 0; byte_idx < 8; byte_idx++) begin
        merged_data[(word*8+byte_idx)*8+:8] = bytes[byte_idx] ?
            s3_data_q[(word*8+byte_idx)*8+:8] : data_rdata[(word*8+byte_idx)*8+:8];
      end
      merged_word_we[word] = |bytes;
      merged_poison[word]  = data_rdouble[word] && (bytes != 8'hff);
    end
  end

  always_ff @(posedge clk_i) begin
    if (s3_q.valid) begin
      s4_data_q <= s3_q.merge_write ? merged_data : data_rdata;
      s4_word_we_q <= merged_word_we;
      s4_poison_q <= merged_poison;
      s4_err_q <= s3_q.rsp_err || (s3_q.data_read && (|data_rdouble));
    end
  end

  // Victim or written-through line into the write-back buffer
  always_comb begin
    wbb_write_o = s3_q.valid && (s3_q.victim_wb || s3_q.write_through);
    wbb_line_o.line = s3_q.victim_wb ? s3_q.victim_line : s3_q.line;
    wbb_line_o.mask = s3_q.victim_wb ? '1 : s3_mask_q;
    wbb_line_o.poison = s3_q.victim_wb ? data_rdouble : s3_poison_q;
    wbb_line_o.data = s3_q.victim_wb ? data_rdata : s3_data_q;
  end

  assign wbb_pass_end_o = s3_q.valid && (s3_q.op == OpFill);

  always_comb begin
    data_err_o = '0;
    data_err_o.valid = s3_q.valid && s3_q.data_read && ((|data_rsingle) || (|data_rdouble));
    data_err_o.kind = (|data_rdouble) ? ErrDataDouble : ErrDataSingle;
    data_err_o.slice = SliceIdWidth'(SliceId);
    data_err_o.set = slice_set(s3_q.line);
    data_err_o.way = 4'(s3_q.way);
    data_err_o.line = line_unhash(s3_q.victim_wb ? s3_q.victim_line : s3_q.line, reg_cfg_i.bankmap);
  end

  // S4: read response
  assign rd_push_o = s4_q.valid && s4_q.respond;
  assign rd_port_o = s4_q.port;
  assign rd_line_o = '{
          tag: s4_q.tag,
          crit_beat: s4_q.crit_beat,
          err: s4_err_q,
          data: s4_data_q
      };

  assign idle_o = !s1_q.valid && !s2_q.valid && !s3_q.valid && !s4_q.valid;

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  assert property ($onehot0({s2_data_read || s2_data_write, s3_data_write, s4_data_write}))
  else $error("hyd_tag_pipe: data array used twice in one cycle");
  assert property (s2_tag_we_q |-> !s0_lookup && !s0_init)
  else $error("hyd_tag_pipe: tag RAM used twice in one cycle");
  assert property (s2_state_we_q |-> !s0_init)
  else $error("hyd_tag_pipe: state write port used twice in one cycle");
  assert property (s1_is_req |-> !(hit_any && s1_mshr_match_q))
  else $error("hyd_tag_pipe: line both cached and in an MSHR");
  assert property (s1_is_req |-> $onehot0(hit_vec))
  else $error("hyd_tag_pipe: line cached in two ways");
  assert property (mshr_upd_o.alloc |-> free_ok_i)
  else $error("hyd_tag_pipe: allocation without a free MSHR");
  assert property (s1_is_fill |-> !s1_mshr_match_q)
  else $error("hyd_tag_pipe: fill pass matched an MSHR");
  assert property (s1_is_fill && install |-> !hit_any)
  else $error("hyd_tag_pipe: fill of a line already cached");
`endif

endmodule
