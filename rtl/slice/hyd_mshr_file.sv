// Miss status holding registers shared by the two banks of a slice
//
// An MSHR holds one missing line: its requests, a line buffer with the written
// bytes and a poison bit per word, and the state of its fill, which comes from
// memory by MSHR index or is copied from the write-back buffer. A complete MSHR
// offers its bank a fill pass, and after the pass it stops matching lookups,
// answers its merged reads from the line buffer one per cycle, and frees. The
// line data is in RAMs with one read port, so passes are offered to one bank
// per cycle and a pass that issues takes the port ahead of the responses.
module hyd_mshr_file
  import hyd_pkg::*;
  import hyd_slice_pkg::*;
#(
    parameter hyd_cfg_t Cfg = HydArrayCfg
) (
    input  logic                                                    clk_i,
    input  logic                                                    rst_ni,
    input  hyd_reg_cfg_t                                            reg_cfg_i,
    input  logic           [  BanksPerSlice-1:0][LineAddrWidth-1:0] lookup_line_i,
    input  logic           [  BanksPerSlice-1:0]                    lookup_valid_i,
    output logic           [  BanksPerSlice-1:0]                    lookup_match_o,
    output logic           [  BanksPerSlice-1:0][ MshrIdxWidth-1:0] lookup_idx_o,
    input  logic           [  BanksPerSlice-1:0]                    alloc_intent_i,
    output logic           [  BanksPerSlice-1:0]                    free_ok_o,
    output logic           [  BanksPerSlice-1:0][ MshrIdxWidth-1:0] free_idx_o,
    input  logic           [   Cfg.NumMshrs-1:0]                    reserved_i,
    output logic           [   Cfg.NumMshrs-1:0]                    free_o,
    output logic           [   Cfg.NumMshrs-1:0]                    full_o,
    input  hyd_mshr_upd_t  [  BanksPerSlice-1:0]                    upd_i,
    input  logic           [  BanksPerSlice-1:0][ MshrIdxWidth-1:0] view_idx_i,
    output hyd_mshr_view_t [  BanksPerSlice-1:0]                    view_o,
    output logic           [  BanksPerSlice-1:0]                    pass_valid_o,
    output logic           [  BanksPerSlice-1:0][ MshrIdxWidth-1:0] pass_idx_o,
    output logic           [  BanksPerSlice-1:0][LineAddrWidth-1:0] pass_line_o,
    output hyd_pass_view_t [  BanksPerSlice-1:0]                    pass_view_o,
    input  logic           [  BanksPerSlice-1:0]                    pass_issue_i,
    input  logic           [  BanksPerSlice-1:0]                    pass_done_i,
    input  logic           [  BanksPerSlice-1:0][ MshrIdxWidth-1:0] pass_done_idx_i,
    input  logic           [   Cfg.NumMshrs-1:0]                    flush_mark_i,
    output logic           [   Cfg.NumMshrs-1:0]                    release_o,
    output logic                                                    fill_req_valid_o,
    output hyd_fill_req_t                                           fill_req_o,
    input  logic                                                    fill_req_ready_i,
    input  logic                                                    fill_beat_valid_i,
    input  hyd_fill_beat_t                                          fill_beat_i,
    output logic                                                    copy_valid_o,
    output logic           [    WbbIdxWidth-1:0]                    copy_idx_o,
    input  logic           [  LineDataWidth-1:0]                    copy_data_i,
    input  logic           [   WordsPerLine-1:0]                    copy_poison_i,
    input  logic           [     WbSeqWidth-1:0]                    wb_done_count_i,
    output logic                                                    rsp_valid_o,
    output logic           [    PortIdWidth-1:0]                    rsp_port_o,
    output hyd_rsp_line_t                                           rsp_line_o,
    input  logic           [Cfg.NumReqPorts-1:0]                    rsp_pop_i,
    output logic                                                    idle_o
);

  localparam int unsigned NumMshrs = Cfg.NumMshrs;
  localparam int unsigned IdxBits = $clog2(NumMshrs);
  localparam int unsigned NumPorts = Cfg.NumReqPorts;
  localparam int unsigned SliceBits = $clog2(Cfg.NumSlices);
  localparam int unsigned CreditWidth = $clog2(MshrRspDepth + 1);
  localparam int unsigned CopyWaitWidth = $clog2(AgeLimit + 1);

  // Control state
  logic [NumMshrs-1:0] valid_q;
  logic [NumMshrs-1:0] matchable_q;
  logic [NumMshrs-1:0] fill_needed_q;
  logic [NumMshrs-1:0] fill_sent_q;
  logic [NumMshrs-1:0][BeatsPerLine-1:0] beat_done_q;
  logic [NumMshrs-1:0] fill_err_q;
  logic [NumMshrs-1:0] pass_issued_q;
  logic [NumMshrs-1:0] responding_q;
  logic [NumMshrs-1:0] wbb_copy_q;
  logic [NumMshrs-1:0] wbb_wait_q;
  logic [NumMshrs-1:0] flush_mark_q;
  logic [NumMshrs-1:0][WbbIdxWidth-1:0] wbb_idx_q;
  logic [NumMshrs-1:0][WbSeqWidth-1:0] wbb_seq_q;
  logic [NumMshrs-1:0][MergeCountWidth-1:0] merged_q;
  logic [NumMshrs-1:0][NumReadSlots-1:0] slot_valid_q;

  // Request fields
  logic [NumMshrs-1:0][LineAddrWidth-1:0] line_q;
  logic [NumMshrs-1:0][PartIdWidth-1:0] part_q;
  logic [NumMshrs-1:0] stash_q;
  logic [NumMshrs-1:0] window_q;
  logic [NumMshrs-1:0][EventIdWidth-1:0] event_id_q;
  logic [NumMshrs-1:0] event_en_q;
  logic [NumMshrs-1:0][NumReadSlots-1:0][PortIdWidth-1:0] slot_port_q;
  logic [NumMshrs-1:0][NumReadSlots-1:0][RobIdxWidth-1:0] slot_tag_q;

  // Written bytes and poison; the line data is in the RAMs
  logic [NumMshrs-1:0][LineMaskWidth-1:0] written_q;
  logic [NumMshrs-1:0][WordsPerLine-1:0] poison_q;

  // Line buffer ports
  logic [BanksPerSlice-1:0] buf_write;
  logic [BanksPerSlice-1:0][MshrIdxWidth-1:0] buf_write_idx;
  logic [BanksPerSlice-1:0][LineMaskWidth-1:0] buf_write_mask;
  logic [BanksPerSlice-1:0][LineDataWidth-1:0] buf_write_data;
  logic buf_copy_ok;
  logic buf_copy_land;
  logic [MshrIdxWidth-1:0] buf_copy_land_idx;
  logic buf_read;
  logic [MshrIdxWidth-1:0] buf_read_idx;
  logic buf_read_bank;
  logic [MshrIdxWidth-1:0] buf_read_idx_q;
  logic [LineDataWidth-1:0] buf_read_data;

  // Free MSHRs for the two banks
  logic [NumMshrs-1:0] free_vec;
  logic free_any;
  logic [IdxBits-1:0] free_low;
  logic [IdxBits-1:0] free_high;
  logic free_multi;
  logic alloc_priority_q;

  // Reserved MSHRs are kept out of the pool that S1 allocates from
  assign free_o   = ~valid_q;
  assign free_vec = ~valid_q & ~reserved_i;
  assign free_any = |free_vec;

  // An MSHR that can take no more reads sends a read to the wait queue
  always_comb begin
    for (int unsigned i = 0; i < NumMshrs; i++) begin
      full_o[i] = valid_q[i] && matchable_q[i] && (merged_q[i] == MergeCountWidth'(MaxMerged));
    end
  end

  always_comb begin
    free_low  = '0;
    free_high = '0;
    for (int i = NumMshrs - 1; i >= 0; i--) begin
      if (free_vec[i]) begin
        free_low = IdxBits'(i);
      end
    end
    for (int i = 0; i < NumMshrs; i++) begin
      if (free_vec[i]) begin
        free_high = IdxBits'(i);
      end
    end
  end

  // With one MSHR left and both banks asking, the banks take turns
  assign free_multi = free_low != free_high;
  assign free_ok_o[0] = free_any && (free_multi || !alloc_intent_i[1] || !alloc_priority_q);
  assign free_ok_o[1] = free_any && (free_multi || !alloc_intent_i[0] || alloc_priority_q);
  assign free_idx_o[0] = MshrIdxWidth'(free_low);
  assign free_idx_o[1] = MshrIdxWidth'(free_high);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_priority_q <= 1'b0;
    end else if (free_any && !free_multi && (&alloc_intent_i)) begin
      alloc_priority_q <= !alloc_priority_q;
    end
  end

  // Lookups: a line is in one MSHR at most, so the index is an OR of the hits
  // rather than a priority chain, which keeps the CAM short on the S0 path
  logic [BanksPerSlice-1:0][NumMshrs-1:0] lookup_hit;

  always_comb begin
    for (int unsigned bank = 0; bank < BanksPerSlice; bank++) begin
      lookup_idx_o[bank] = '0;
      for (int unsigned i = 0; i < NumMshrs; i++) begin
        lookup_hit[bank][i] = lookup_valid_i[bank] && valid_q[i] && matchable_q[i] &&
            (line_q[i] == lookup_line_i[bank]);
        lookup_idx_o[bank] = lookup_idx_o[bank] |
            (lookup_hit[bank][i] ? MshrIdxWidth'(i) : MshrIdxWidth'(0));
      end
      lookup_match_o[bank] = |lookup_hit[bank];
    end
  end

  // Views for S1
  always_comb begin
    for (int unsigned bank = 0; bank < BanksPerSlice; bank++) begin
      automatic logic [IdxBits-1:0] idx = IdxBits'(view_idx_i[bank]);
      view_o[bank].has_reads = |slot_valid_q[idx];
      view_o[bank].merged = merged_q[idx];
      view_o[bank].written_any = |written_q[idx];
      view_o[bank].fill_err = fill_err_q[idx];
      view_o[bank].flush_mark = flush_mark_q[idx];
      view_o[bank].line = line_q[idx];
      view_o[bank].part = part_q[idx];
      view_o[bank].stash = stash_q[idx];
      view_o[bank].window_hit = window_q[idx];
      view_o[bank].event_id = event_id_q[idx];
      view_o[bank].event_en = event_en_q[idx];
      view_o[bank].poison = poison_q[idx];
      view_o[bank].mask = written_q[idx];
      view_o[bank].data = buf_read_data;
    end
  end

  // Fill pass offered to each bank
  logic [BanksPerSlice-1:0][NumMshrs-1:0] pass_cand;
  logic [BanksPerSlice-1:0][NumMshrs-1:0] pass_other_sub;
  logic [BanksPerSlice-1:0][NumMshrs-1:0] pass_req;
  logic [BanksPerSlice-1:0][SubBanks-1:0] pass_sub_busy;
  logic [BanksPerSlice-1:0][SubBanks-1:0] pass_sub_busy_q;
  logic [BanksPerSlice-1:0][IdxBits-1:0] pass_grant_idx;
  logic [BanksPerSlice-1:0] pass_grant_valid;
  logic [BanksPerSlice-1:0] pass_take;
  logic [BanksPerSlice-1:0] pass_valid_q;
  logic [BanksPerSlice-1:0][IdxBits-1:0] pass_idx_q;
  logic [BanksPerSlice-1:0][LineAddrWidth-1:0] pass_line_q;
  logic pass_turn_q;
  logic rsp_blocked;
  logic [NumMshrs-1:0] complete;

  always_comb begin
    for (int unsigned i = 0; i < NumMshrs; i++) begin
      complete[i] = valid_q[i] && matchable_q[i] && !pass_issued_q[i] &&
          (!fill_needed_q[i] || (&beat_done_q[i]));
    end
    for (int unsigned bank = 0; bank < BanksPerSlice; bank++) begin
      for (int unsigned i = 0; i < NumMshrs; i++) begin
        pass_cand[bank][i] = complete[i] && (line_q[i][SliceBits] == bank[0]);
      end
    end
  end

  // A bank's passes of one sub-bank must be three cycles apart (the tag write
  // and the install), and a bank is offered a pass at most every other cycle.
  // So the next offer prefers the sub-bank that the pass issued a cycle ago
  // leaves free, and takes the other only when no pass of a free one is
  // complete.
  always_comb begin
    for (int unsigned bank = 0; bank < BanksPerSlice; bank++) begin
      pass_sub_busy[bank] = pass_sub_busy_q[bank];
      for (int unsigned i = 0; i < NumMshrs; i++) begin
        pass_other_sub[bank][i] = pass_cand[bank][i] &&
            !pass_sub_busy[bank][sub_bank(Cfg, line_q[i])];
      end
      pass_req[bank] = (pass_other_sub[bank] != '0) ? pass_other_sub[bank] : pass_cand[bank];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_sub_busy_q <= '0;
    end else begin
      for (int unsigned bank = 0; bank < BanksPerSlice; bank++) begin
        pass_sub_busy_q[bank] <= '0;
        if (pass_issue_i[bank]) begin
          pass_sub_busy_q[bank][sub_bank(Cfg, pass_line_q[bank])] <= 1'b1;
        end
      end
    end
  end

  // MSHRs with merged reads are offered first, because the reads wait for the
  // pass. They take turns with the MSHRs that have been candidates of the
  // sub-bank choice for AgeLimit cycles in a row. After ReadStreak offers in a row to MSHRs with
  // reads a bank's offers follow the rotation alone until one goes to an MSHR
  // without reads, so passes of full-line writes are not held back for good.
  // Offers that the bank turns down or yields count as well.
  localparam int unsigned ReadStreak = 3;
  localparam int unsigned StreakWidth = $clog2(ReadStreak + 1);

  logic [NumMshrs-1:0] has_reads;
  logic [BanksPerSlice-1:0][NumMshrs-1:0] pass_urgent;
  logic [BanksPerSlice-1:0][StreakWidth-1:0] read_streak_q;

  always_comb begin
    for (int unsigned i = 0; i < NumMshrs; i++) begin
      has_reads[i] = slot_valid_q[i] != '0;
    end
    for (int unsigned bank = 0; bank < BanksPerSlice; bank++) begin
      pass_urgent[bank] = (read_streak_q[bank] != StreakWidth'(ReadStreak)) ? has_reads : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_streak_q <= '0;
    end else begin
      for (int unsigned bank = 0; bank < BanksPerSlice; bank++) begin
        if (pass_take[bank]) begin
          if (!has_reads[pass_grant_idx[bank]]) begin
            read_streak_q[bank] <= '0;
          end else if (read_streak_q[bank] != StreakWidth'(ReadStreak)) begin
            read_streak_q[bank] <= read_streak_q[bank] + 1'b1;
          end
        end
      end
    end
  end

  for (genvar bank = 0; bank < BanksPerSlice; bank++) begin : gen_pass_arb
    hyd_rr_arb #(
        .N(NumMshrs),
        .AgeLimit(AgeLimit),
        .UrgentInTurn(1'b1)
    ) u_pass_arb (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .req_i(pass_req[bank]),
        .urgent_i(pass_urgent[bank]),
        .advance_i(pass_take[bank]),
        .grant_o(),
        .grant_idx_o(pass_grant_idx[bank]),
        .grant_valid_o(pass_grant_valid[bank])
    );

    assign pass_valid_o[bank] = pass_valid_q[bank];
    assign pass_idx_o[bank] = MshrIdxWidth'(pass_idx_q[bank]);
    assign pass_line_o[bank] = pass_line_q[bank];

    // What S1 of the pass needs of the MSHR, taken at S0. Nothing changes it in
    // between, because the set hazard keeps merges of the line away.
    assign pass_view_o[bank] = '{
            written_any: |written_q[pass_idx_q[bank]],
            fill_err: fill_err_q[pass_idx_q[bank]],
            part: part_q[pass_idx_q[bank]],
            stash: stash_q[pass_idx_q[bank]]
        };
  end

  // One bank is offered a pass per cycle, in turns when both have one, and
  // never in the cycle in which it decides on its last offer. The pass that
  // issues then is out of the candidates by the next offer through its
  // issued flag, so the bank's issue decision stays off the offer's path. No
  // pass is offered in the cycle after a response lost the read port to a
  // pass.
  logic [BanksPerSlice-1:0] pass_open;

  assign pass_open = pass_grant_valid & ~pass_valid_q;
  assign pass_take[0] = !rsp_blocked && pass_open[0] && (!pass_open[1] || !pass_turn_q);
  assign pass_take[1] = !rsp_blocked && pass_open[1] && (!pass_open[0] || pass_turn_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_valid_q <= '0;
      pass_idx_q   <= '0;
      pass_line_q  <= '0;
      pass_turn_q  <= 1'b0;
    end else begin
      pass_valid_q <= pass_take;
      pass_idx_q   <= pass_grant_idx;
      for (int unsigned bank = 0; bank < BanksPerSlice; bank++) begin
        pass_line_q[bank] <= line_q[pass_grant_idx[bank]];
      end
      if (&pass_open && (pass_take != '0)) begin
        pass_turn_q <= pass_take[0];
      end
    end
  end

  // Fill read requests
  logic [NumMshrs-1:0] ar_cand;
  logic [IdxBits-1:0] ar_grant_idx;
  logic ar_grant_valid;
  logic ar_load;
  logic ar_valid_q;
  logic [IdxBits-1:0] ar_idx_q;
  logic [LineAddrWidth-1:0] ar_line_q;
  logic [CopyWaitWidth-1:0] copy_wait_q;
  logic copy_starved;

  always_comb begin
    for (int unsigned i = 0; i < NumMshrs; i++) begin
      ar_cand[i] = valid_q[i] && fill_needed_q[i] && !fill_sent_q[i] && !wbb_copy_q[i] &&
          !wbb_wait_q[i];
    end
  end

  hyd_rr_arb #(
      .N(NumMshrs),
      .AgeLimit(AgeLimit)
  ) u_ar_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(ar_cand),
      .urgent_i('0),
      .advance_i(ar_load),
      .grant_o(),
      .grant_idx_o(ar_grant_idx),
      .grant_valid_o(ar_grant_valid)
  );

  assign ar_load = ar_grant_valid && (!ar_valid_q || fill_req_ready_i) && !copy_starved;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      ar_idx_q   <= '0;
      ar_line_q  <= '0;
    end else if (ar_load) begin
      ar_valid_q <= 1'b1;
      ar_idx_q   <= ar_grant_idx;
      ar_line_q  <= line_unhash(line_q[ar_grant_idx], reg_cfg_i.bankmap);
    end else if (fill_req_ready_i) begin
      ar_valid_q <= 1'b0;
    end
  end

  assign fill_req_valid_o = ar_valid_q;
  assign fill_req_o = '{line: ar_line_q, mshr: MshrIdxWidth'(ar_idx_q)};

  // Copy from the write-back buffer: the entry is read now and its data lands
  // in the fill RAM next cycle. A copy kept waiting by back-to-back fill beats
  // stops new fill reads, so the beats end and the copy gets its slot.
  logic [NumMshrs-1:0] copy_cand;
  logic [ IdxBits-1:0] copy_sel;

  always_comb begin
    copy_sel = '0;
    for (int unsigned i = 0; i < NumMshrs; i++) begin
      copy_cand[i] = valid_q[i] && wbb_copy_q[i] && !fill_sent_q[i];
    end
    for (int i = NumMshrs - 1; i >= 0; i--) begin
      if (copy_cand[i]) begin
        copy_sel = IdxBits'(i);
      end
    end
  end

  assign copy_valid_o = (|copy_cand) && buf_copy_ok;
  assign copy_idx_o   = wbb_idx_q[copy_sel];
  assign copy_starved = copy_wait_q == CopyWaitWidth'(AgeLimit);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_wait_q <= '0;
    end else if (!(|copy_cand) || copy_valid_o) begin
      copy_wait_q <= '0;
    end else if (!copy_starved) begin
      copy_wait_q <= copy_wait_q + 1'b1;
    end
  end

  // Responses from the line buffers
  logic [NumPorts-1:0][CreditWidth-1:0] rsp_credit_q;
  logic [NumMshrs-1:0] rsp_cand;
  logic [NumMshrs-1:0][NumReadSlots-1:0] slot_ready;
  logic [IdxBits-1:0] rsp_sel;
  logic rsp_want;
  logic rsp_fire;
  logic [BanksPerSlice-1:0] pass_read;
  logic [ReadSlotWidth-1:0] rsp_slot;
  logic rsp_valid_q;
  logic [IdxBits-1:0] rsp_idx_q;
  logic [PortIdWidth-1:0] rsp_port_q;
  logic [RobIdxWidth-1:0] rsp_tag_q;
  logic rsp_err_q;

  // Credit flags padded to every port code, so a slot's port never indexes past them
  logic [(1<<PortIdWidth)-1:0] rsp_credit_ok;

  always_comb begin
    rsp_credit_ok = '0;
    for (int unsigned port = 0; port < NumPorts; port++) begin
      rsp_credit_ok[port] = rsp_credit_q[port] != '0;
    end
    for (int unsigned i = 0; i < NumMshrs; i++) begin
      for (int unsigned slot = 0; slot < NumReadSlots; slot++) begin
        slot_ready[i][slot] = slot_valid_q[i][slot] && rsp_credit_ok[slot_port_q[i][slot]];
      end
      rsp_cand[i] = valid_q[i] && responding_q[i] && (|slot_ready[i]);
    end
  end

  hyd_rr_arb #(
      .N(NumMshrs),
      .AgeLimit(AgeLimit)
  ) u_rsp_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(rsp_cand),
      .urgent_i('0),
      .advance_i(rsp_fire),
      .grant_o(),
      .grant_idx_o(rsp_sel),
      .grant_valid_o(rsp_want)
  );

  // A pass that issues owns the read port
  assign pass_read = pass_issue_i & pass_valid_q;
  assign rsp_fire = rsp_want && (pass_read == '0);
  assign rsp_blocked = rsp_want && (pass_read != '0);

  // First ready slot of the chosen MSHR, with its port and tag picked in the same loop
  logic [PortIdWidth-1:0] rsp_slot_port;
  logic [RobIdxWidth-1:0] rsp_slot_tag;

  always_comb begin
    rsp_slot = '0;
    rsp_slot_port = '0;
    rsp_slot_tag = '0;
    for (int slot = NumReadSlots - 1; slot >= 0; slot--) begin
      if (slot_ready[rsp_sel][slot]) begin
        rsp_slot = ReadSlotWidth'(slot);
        rsp_slot_port = slot_port_q[rsp_sel][slot];
        rsp_slot_tag = slot_tag_q[rsp_sel][slot];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      rsp_idx_q   <= '0;
      rsp_port_q  <= '0;
      rsp_tag_q   <= '0;
      rsp_err_q   <= 1'b0;
      for (int unsigned port = 0; port < NumPorts; port++) begin
        rsp_credit_q[port] <= CreditWidth'(MshrRspDepth);
      end
    end else begin
      rsp_valid_q <= rsp_fire;
      if (rsp_fire) begin
        rsp_idx_q  <= rsp_sel;
        rsp_port_q <= rsp_slot_port;
        rsp_tag_q  <= rsp_slot_tag;
        rsp_err_q  <= fill_err_q[rsp_sel] || (|poison_q[rsp_sel]);
      end
      for (int unsigned port = 0; port < NumPorts; port++) begin
        rsp_credit_q[port] <= rsp_credit_q[port] + CreditWidth'(rsp_pop_i[port]) -
            CreditWidth'(rsp_fire && (rsp_slot_port == PortIdWidth'(port)));
      end
    end
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_port_o  = rsp_port_q;
  assign rsp_line_o  = '{tag: rsp_tag_q, err: rsp_err_q, data: buf_read_data};

  // Per-MSHR events of this cycle
  logic [NumMshrs-1:0] alloc_now;
  logic [NumMshrs-1:0] merge_now;
  logic [NumMshrs-1:0] pass_done_now;
  logic [NumMshrs-1:0] pass_issue_now;
  logic [NumMshrs-1:0] beat_now;
  logic [NumMshrs-1:0] copy_now;
  logic [NumMshrs-1:0] copy_land;
  logic [NumMshrs-1:0] free_now;
  logic [NumMshrs-1:0] wait_over;
  hyd_mshr_upd_t [NumMshrs-1:0] upd_sel;
  logic [NumMshrs-1:0][LineMaskWidth-1:0] write_mask;
  logic [NumMshrs-1:0][LineMaskWidth-1:0] written_next;
  logic [NumMshrs-1:0][WordsPerLine-1:0] beat_poison;
  logic [NumMshrs-1:0][NumReadSlots-1:0] slot_free_first;

  always_comb begin
    for (int unsigned i = 0; i < NumMshrs; i++) begin
      automatic logic [WbSeqWidth-1:0] since;
      alloc_now[i] = 1'b0;
      merge_now[i] = 1'b0;
      upd_sel[i]   = upd_i[0];
      for (int unsigned bank = 0; bank < BanksPerSlice; bank++) begin
        if ((upd_i[bank].alloc || upd_i[bank].merge) &&
            (IdxBits'(upd_i[bank].idx) == IdxBits'(i))) begin
          alloc_now[i] = upd_i[bank].alloc;
          merge_now[i] = upd_i[bank].merge;
          upd_sel[i]   = upd_i[bank];
        end
      end
      pass_done_now[i]  = 1'b0;
      pass_issue_now[i] = 1'b0;
      for (int unsigned bank = 0; bank < BanksPerSlice; bank++) begin
        if (pass_done_i[bank] && (IdxBits'(pass_done_idx_i[bank]) == IdxBits'(i))) begin
          pass_done_now[i] = 1'b1;
        end
        if (pass_issue_i[bank] && (pass_idx_q[bank] == IdxBits'(i))) begin
          pass_issue_now[i] = 1'b1;
        end
      end
      beat_now[i] = fill_beat_valid_i && (IdxBits'(fill_beat_i.mshr) == IdxBits'(i));
      copy_now[i] = copy_valid_o && (copy_sel == IdxBits'(i));
      copy_land[i] = buf_copy_land && (IdxBits'(buf_copy_land_idx) == IdxBits'(i));

      // Written bytes always win over fill or copied data
      write_mask[i] = ((alloc_now[i] || merge_now[i]) && upd_sel[i].write) ? upd_sel[i].mask : '0;
      written_next[i] = alloc_now[i] ? write_mask[i] : (written_q[i] | write_mask[i]);
      beat_poison[i] = '0;
      if (beat_now[i]) begin
        beat_poison[i][fill_beat_i.beat*WordsPerBeat+:WordsPerBeat] = fill_beat_i.poison;
      end
      if (copy_land[i]) begin
        beat_poison[i] = copy_poison_i;
      end

      since = wb_done_count_i - wbb_seq_q[i];
      wait_over[i] = wbb_wait_q[i] && (since != '0) && !since[WbSeqWidth-1];

      free_now[i] = valid_q[i] && responding_q[i] && (slot_valid_q[i] == '0) &&
          !(rsp_valid_q && (rsp_idx_q == IdxBits'(i)));

      slot_free_first[i] = '0;
      for (int slot = NumReadSlots - 1; slot >= 0; slot--) begin
        if (!slot_valid_q[i][slot]) begin
          slot_free_first[i] = '0;
          slot_free_first[i][slot] = 1'b1;
        end
      end
    end
  end

  assign release_o = pass_done_now;

  // Control state updates
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      matchable_q <= '0;
      fill_needed_q <= '0;
      fill_sent_q <= '0;
      beat_done_q <= '0;
      fill_err_q <= '0;
      pass_issued_q <= '0;
      responding_q <= '0;
      wbb_copy_q <= '0;
      wbb_wait_q <= '0;
      flush_mark_q <= '0;
      wbb_idx_q <= '0;
      wbb_seq_q <= '0;
      merged_q <= '0;
      slot_valid_q <= '0;
      written_q <= '0;
      poison_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NumMshrs; i++) begin
        if (alloc_now[i]) begin
          valid_q[i] <= 1'b1;
          matchable_q[i] <= 1'b1;
          fill_needed_q[i] <= upd_sel[i].fill_needed;
          fill_sent_q[i] <= 1'b0;
          beat_done_q[i] <= '0;
          fill_err_q[i] <= 1'b0;
          pass_issued_q[i] <= 1'b0;
          responding_q[i] <= 1'b0;
          wbb_copy_q[i] <= upd_sel[i].wbb_copy;
          wbb_wait_q[i] <= upd_sel[i].wbb_wait;
          flush_mark_q[i] <= flush_mark_i[i];
          wbb_idx_q[i] <= upd_sel[i].wbb_idx;
          wbb_seq_q[i] <= upd_sel[i].wbb_seq;
          merged_q[i] <= '0;
          slot_valid_q[i] <= upd_sel[i].write ? '0 : NumReadSlots'(1);
          written_q[i] <= written_next[i];
          poison_q[i] <= '0;
        end else begin
          if (merge_now[i]) begin
            merged_q[i] <= merged_q[i] + 1'b1;
            if (!upd_sel[i].write) begin
              slot_valid_q[i] <= slot_valid_q[i] | slot_free_first[i];
            end
          end
          if (flush_mark_i[i]) begin
            flush_mark_q[i] <= 1'b1;
          end
          if (pass_issue_now[i]) begin
            pass_issued_q[i] <= 1'b1;
          end
          if (pass_done_now[i]) begin
            matchable_q[i]  <= 1'b0;
            responding_q[i] <= 1'b1;
          end
          if (beat_now[i]) begin
            beat_done_q[i][fill_beat_i.beat] <= 1'b1;
            if (fill_beat_i.err) begin
              fill_err_q[i] <= 1'b1;
            end
          end
          if (copy_now[i]) begin
            beat_done_q[i] <= '1;
            fill_sent_q[i] <= 1'b1;
          end
          if (ar_load && (ar_grant_idx == IdxBits'(i))) begin
            fill_sent_q[i] <= 1'b1;
          end
          if (wait_over[i]) begin
            wbb_wait_q[i] <= 1'b0;
          end
          if (rsp_fire && (rsp_sel == IdxBits'(i))) begin
            slot_valid_q[i][rsp_slot] <= 1'b0;
          end
          if (free_now[i]) begin
            valid_q[i] <= 1'b0;
            matchable_q[i] <= 1'b0;
            responding_q[i] <= 1'b0;
          end
          written_q[i] <= written_next[i];
          for (int unsigned word = 0; word < WordsPerLine; word++) begin
            automatic logic covered = &write_mask[i][word*8+:8];
            automatic logic kept_by_write = &written_next[i][word*8+:8];
            if (covered) begin
              poison_q[i][word] <= 1'b0;
            end
            if (beat_poison[i][word] && !kept_by_write) begin
              poison_q[i][word] <= 1'b1;
            end
          end
        end
      end
    end
  end

  // Request fields, taken at allocation and merge
  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < NumMshrs; i++) begin
      if (alloc_now[i]) begin
        line_q[i] <= upd_sel[i].line;
        part_q[i] <= upd_sel[i].part;
        stash_q[i] <= upd_sel[i].stash;
        window_q[i] <= upd_sel[i].window_hit;
        event_id_q[i] <= upd_sel[i].event_id;
        event_en_q[i] <= upd_sel[i].event_en;
        slot_port_q[i][0] <= upd_sel[i].port;
        slot_tag_q[i][0] <= upd_sel[i].tag;
      end else if (merge_now[i] && !upd_sel[i].write) begin
        for (int unsigned slot = 0; slot < NumReadSlots; slot++) begin
          if (slot_free_first[i][slot]) begin
            slot_port_q[i][slot] <= upd_sel[i].port;
            slot_tag_q[i][slot]  <= upd_sel[i].tag;
          end
        end
      end
    end
  end

  // Line buffer data
  for (genvar bank = 0; bank < BanksPerSlice; bank++) begin : gen_buf_write
    assign buf_write[bank] = (upd_i[bank].alloc || upd_i[bank].merge) && upd_i[bank].write;
    assign buf_write_idx[bank] = upd_i[bank].idx;
    assign buf_write_mask[bank] = upd_i[bank].mask;
    assign buf_write_data[bank] = upd_i[bank].data;
  end

  // The line of a pass is read as it issues, for S1 in the next cycle
  always_comb begin
    buf_read = (pass_read != '0) || rsp_fire;
    buf_read_idx = MshrIdxWidth'(rsp_sel);
    buf_read_bank = line_q[rsp_sel][SliceBits];
    if (pass_read[1]) begin
      buf_read_idx  = MshrIdxWidth'(pass_idx_q[1]);
      buf_read_bank = 1'b1;
    end else if (pass_read[0]) begin
      buf_read_idx  = MshrIdxWidth'(pass_idx_q[0]);
      buf_read_bank = 1'b0;
    end
  end

  hyd_mshr_line_buf #(
      .Cfg(Cfg)
  ) u_line_buf (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .write_valid_i  (buf_write),
      .write_idx_i    (buf_write_idx),
      .write_mask_i   (buf_write_mask),
      .write_data_i   (buf_write_data),
      .fill_valid_i   (fill_beat_valid_i),
      .fill_idx_i     (fill_beat_i.mshr),
      .fill_beat_i    (fill_beat_i.beat),
      .fill_data_i    (fill_beat_i.data),
      .copy_ok_o      (buf_copy_ok),
      .copy_start_i   (copy_valid_o),
      .copy_idx_i     (MshrIdxWidth'(copy_sel)),
      .copy_data_i    (copy_data_i),
      .copy_land_o    (buf_copy_land),
      .copy_land_idx_o(buf_copy_land_idx),
      .read_i         (buf_read),
      .read_idx_i     (buf_read_idx),
      .read_bank_i    (buf_read_bank),
      .read_idx_o     (buf_read_idx_q),
      .read_written_i (written_q[IdxBits'(buf_read_idx_q)]),
      .read_data_o    (buf_read_data)
  );

  assign idle_o = (valid_q == '0) && !ar_valid_q && !rsp_valid_q;

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  for (genvar i = 0; i < NumMshrs; i++) begin : gen_mshr_assert
    assert property (alloc_now[i] |-> !valid_q[i])
    else $error("hyd_mshr_file: MSHR %0d allocated twice", i);
    assert property (alloc_now[i] && reserved_i[i] |-> upd_sel[i].token)
    else $error("hyd_mshr_file: reserved MSHR %0d taken without its reservation", i);
    assert property (alloc_now[i] && upd_sel[i].token |-> reserved_i[i])
    else $error("hyd_mshr_file: MSHR %0d taken with a reservation that ended", i);
    assert property (merge_now[i] |-> valid_q[i] && matchable_q[i] && !pass_issued_q[i])
    else $error("hyd_mshr_file: merge into MSHR %0d that is not open", i);
    assert property (merge_now[i] |-> merged_q[i] < MergeCountWidth'(MaxMerged))
    else $error("hyd_mshr_file: MSHR %0d merged past its limit", i);
    assert property (merge_now[i] && upd_sel[i].write |-> (slot_valid_q[i] == '0))
    else $error("hyd_mshr_file: write merged into MSHR %0d holding reads", i);
    assert property (beat_now[i] |-> valid_q[i] && fill_sent_q[i] && !wbb_copy_q[i] &&
                     !beat_done_q[i][fill_beat_i.beat])
    else $error("hyd_mshr_file: unexpected fill beat for MSHR %0d", i);
    assert property (free_now[i] |-> !fill_needed_q[i] || (&beat_done_q[i]))
    else $error("hyd_mshr_file: MSHR %0d freed with fill beats outstanding", i);
    assert property (pass_issue_now[i] |-> complete[i])
    else $error("hyd_mshr_file: pass issued for MSHR %0d that is not complete", i);
    assert property (pass_done_now[i] |-> valid_q[i] && pass_issued_q[i] && matchable_q[i])
    else $error("hyd_mshr_file: pass done for MSHR %0d without a pass", i);
  end

  // The CAM sees every MSHR that either bank allocated up to the cycle before,
  // so a line that S1 allocates is in no MSHR yet
  logic [BanksPerSlice-1:0][NumMshrs-1:0] alloc_clash;

  always_comb begin
    for (int unsigned bank = 0; bank < BanksPerSlice; bank++) begin
      for (int unsigned i = 0; i < NumMshrs; i++) begin
        alloc_clash[bank][i] = upd_i[bank].alloc && valid_q[i] && matchable_q[i] &&
            (line_q[i] == upd_i[bank].line);
      end
    end
  end

  for (genvar bank = 0; bank < BanksPerSlice; bank++) begin : gen_bank_assert
    assert property ($onehot0(lookup_hit[bank]))
    else $error("hyd_mshr_file: line in two MSHRs");
    assert property (alloc_clash[bank] == '0)
    else $error("hyd_mshr_file: line allocated while an MSHR holds it");
  end

  for (genvar bank = 0; bank < BanksPerSlice; bank++) begin : gen_pass_assert
    // Only the bank of a line can wait for its MSHR, so its release goes to that bank
    assert property (pass_done_i[bank] |->
                     line_q[IdxBits'(pass_done_idx_i[bank])][SliceBits] == bank[0])
    else $error("hyd_mshr_file: pass of MSHR %0d done by the other bank", pass_done_idx_i[bank]);
    assert property (pass_issue_i[bank] |-> pass_valid_q[bank])
    else $error("hyd_mshr_file: pass issued without an offer");
    // The set hazard keeps a merge away from a pass of the same line
    assert property (pass_issue_i[bank] |-> !(buf_write[bank] &&
                     (IdxBits'(upd_i[bank].idx) == pass_idx_q[bank])))
    else $error("hyd_mshr_file: merge into MSHR %0d as its pass reads the line", pass_idx_q[bank]);
    assert property (pass_issue_i[bank] |=> buf_read_idx_q == view_idx_i[bank])
    else $error("hyd_mshr_file: pass view does not match the line read");
  end

  assert property ($onehot0(pass_valid_q))
  else $error("hyd_mshr_file: passes offered to both banks");
  assert property (upd_i[0].alloc && upd_i[1].alloc |-> upd_i[0].idx != upd_i[1].idx)
  else $error("hyd_mshr_file: both banks allocated one MSHR");
  assert property (fill_req_valid_o && !fill_req_ready_i |=> fill_req_valid_o && $stable(
      fill_req_o
  ))
  else $error("hyd_mshr_file: fill request changed before its handshake");
  for (genvar port = 0; port < NumPorts; port++) begin : gen_credit_assert
    assert property (rsp_credit_q[port] <= CreditWidth'(MshrRspDepth))
    else $error("hyd_mshr_file: response credit overflow");
  end
`endif

endmodule
