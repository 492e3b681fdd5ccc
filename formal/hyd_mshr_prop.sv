// MSHR and write-back buffer ownership, copy and accounting properties
module hyd_mshr_prop #(
    parameter int unsigned Mshrs = 4,
    parameter int unsigned WbbEntries = 4,
    parameter hyd_pkg::hyd_cfg_t Cfg = '{
        NumSlices: hyd_pkg::HydReducedCfg.NumSlices,
        NumReqPorts: hyd_pkg::HydReducedCfg.NumReqPorts,
        NumMemPorts: hyd_pkg::HydReducedCfg.NumMemPorts,
        SetsPerSlice: hyd_pkg::HydReducedCfg.SetsPerSlice,
        NumWays: hyd_pkg::HydReducedCfg.NumWays,
        NumMshrs: Mshrs,
        NumWbbEntries: WbbEntries,
        RobEntries: hyd_pkg::HydReducedCfg.RobEntries,
        TrackerEntries: hyd_pkg::HydReducedCfg.TrackerEntries,
        ReqBufDepth: hyd_pkg::HydReducedCfg.ReqBufDepth
    }
) (
    input  logic                                                        clk_i,
    input  logic                                                        rst_ni,
    input  logic [hyd_pkg::BanksPerSlice-1:0]                           op_valid_i,
    input  logic [hyd_pkg::BanksPerSlice-1:0][                     1:0] op_line_i,
    input  logic [hyd_pkg::BanksPerSlice-1:0]                           op_write_i,
    input  logic [hyd_pkg::BanksPerSlice-1:0]                           op_full_i,
    input  logic [hyd_pkg::BanksPerSlice-1:0][hyd_pkg::PortIdWidth-1:0] op_port_i,
    input  logic [hyd_pkg::BanksPerSlice-1:0]                           pass_issue_i,
    input  logic [hyd_pkg::BanksPerSlice-1:0]                           victim_i,
    input  logic [hyd_pkg::BanksPerSlice-1:0][                     1:0] victim_line_i,
    input  logic [hyd_pkg::BanksPerSlice-1:0]                           victim_full_i,
    input  logic                                                        fill_ready_i,
    input  logic                                                        fill_beat_valid_i,
    input  logic [         $clog2(Mshrs)-1:0]                           fill_beat_idx_i,
    input  logic                                                        fill_beat_half_i,
    input  logic                                                        wb_ready_i,
    input  logic                                                        wb_done_i,
    input  logic [       Cfg.NumReqPorts-1:0]                           rsp_pop_i,
    output logic [hyd_pkg::BanksPerSlice-1:0]                           op_legal_o,
    output logic [hyd_pkg::BanksPerSlice-1:0]                           pass_valid_o,
    output logic [hyd_pkg::BanksPerSlice-1:0]                           reserve_ok_o,
    output logic                                                        fill_valid_o,
    output logic [                 Mshrs-1:0][                     1:0] fill_owed_o,
    output logic                                                        wb_valid_o,
    output logic                                                        wb_owed_o,
    output logic [       Cfg.NumReqPorts-1:0]                           rsp_held_o
);
  import hyd_pkg::*;
  import hyd_slice_pkg::*;

  localparam int unsigned NumBanks = BanksPerSlice;
  localparam int unsigned NumPorts = Cfg.NumReqPorts;
  localparam int unsigned IdxBits = $clog2(Mshrs);
  localparam int unsigned WbbBits = $clog2(WbbEntries);
  localparam int unsigned SliceBits = $clog2(Cfg.NumSlices);
  localparam int unsigned GenWidth = 2;
  localparam int unsigned TokenWidth = GenWidth + WbbBits;
  localparam int unsigned ReadBits = 3;
  localparam int unsigned HeldWidth = 3;
  localparam int unsigned QuietWidth = $clog2(WbbEntries + 3);

  typedef logic [TokenWidth-1:0] token_t;

  // Lines of a bank differ only in two bits, so requests meet often
  function automatic logic [LineAddrWidth-1:0] bank_line(int unsigned bank, logic [1:0] low);
    logic [LineAddrWidth-1:0] line;
    line = '0;
    line[1:0] = low;
    line[SliceBits] = 1'(bank);
    return line;
  endfunction

  // Units under proof, connected as in the slice
  hyd_reg_cfg_t reg_cfg;
  logic [NumBanks-1:0][LineAddrWidth-1:0] lookup_line;
  logic [NumBanks-1:0] mshr_match;
  logic [NumBanks-1:0][MshrIdxWidth-1:0] mshr_idx;
  logic [NumBanks-1:0] alloc_intent;
  logic [NumBanks-1:0] free_ok;
  logic [NumBanks-1:0][MshrIdxWidth-1:0] free_idx;
  hyd_mshr_upd_t [NumBanks-1:0] upd;
  hyd_mshr_view_t [NumBanks-1:0] view;
  logic [NumBanks-1:0][MshrIdxWidth-1:0] view_idx;
  logic [NumBanks-1:0][MshrIdxWidth-1:0] pass_idx;
  logic [NumBanks-1:0][LineAddrWidth-1:0] pass_line;
  logic [NumBanks-1:0] pass_done_q;
  logic [NumBanks-1:0][MshrIdxWidth-1:0] pass_done_idx_q;
  hyd_fill_req_t fill_req;
  hyd_fill_beat_t fill_beat;
  logic copy_valid;
  logic [WbbIdxWidth-1:0] copy_idx;
  logic [LineDataWidth-1:0] copy_data;
  logic [WordsPerLine-1:0] copy_poison;
  logic [WbSeqWidth-1:0] done_count;
  logic rsp_valid;
  logic [PortIdWidth-1:0] rsp_port;
  hyd_rsp_line_t rsp_line;
  logic mshr_idle;
  logic [NumBanks-1:0][WbbEntries-1:0] wbb_match;
  logic [NumBanks-1:0][WbbIdxWidth-1:0] youngest_idx;
  logic [NumBanks-1:0] youngest_full;
  logic [NumBanks-1:0][WbSeqWidth-1:0] youngest_seq;
  logic [NumBanks-1:0] copy_set;
  logic [NumBanks-1:0] wbb_write;
  hyd_wb_req_t [NumBanks-1:0] wbb_line;
  hyd_wb_req_t wb;
  logic wbb_idle;

  assign reg_cfg = '0;

  hyd_mshr_file #(
      .Cfg(Cfg)
  ) u_mshr (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .reg_cfg_i        (reg_cfg),
      .lookup_line_i    (lookup_line),
      .lookup_valid_i   (op_valid_i),
      .lookup_match_o   (mshr_match),
      .lookup_idx_o     (mshr_idx),
      .alloc_intent_i   (alloc_intent),
      .free_ok_o        (free_ok),
      .free_idx_o       (free_idx),
      .reserved_i       ('0),
      .free_o           (),
      .full_o           (),
      .upd_i            (upd),
      .view_idx_i       (view_idx),
      .view_o           (view),
      .pass_valid_o     (pass_valid_o),
      .pass_idx_o       (pass_idx),
      .pass_line_o      (pass_line),
      .pass_view_o      (),
      .pass_issue_i     (pass_issue_i),
      .pass_done_i      (pass_done_q),
      .pass_done_idx_i  (pass_done_idx_q),
      .flush_mark_i     ('0),
      .release_o        (),
      .fill_req_valid_o (fill_valid_o),
      .fill_req_o       (fill_req),
      .fill_req_ready_i (fill_ready_i),
      .fill_beat_valid_i(fill_beat_valid_i),
      .fill_beat_i      (fill_beat),
      .copy_valid_o     (copy_valid),
      .copy_idx_o       (copy_idx),
      .copy_data_i      (copy_data),
      .copy_poison_i    (copy_poison),
      .wb_done_count_i  (done_count),
      .rsp_valid_o      (rsp_valid),
      .rsp_port_o       (rsp_port),
      .rsp_line_o       (rsp_line),
      .rsp_pop_i        (rsp_pop_i),
      .idle_o           (mshr_idle)
  );

  hyd_wbb #(
      .Cfg(Cfg)
  ) u_wbb (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .reg_cfg_i      (reg_cfg),
      .lookup_line_i  (lookup_line),
      .lookup_valid_i (op_valid_i),
      .lookup_match_o (wbb_match),
      .s1_match_i     (wbb_match),
      .youngest_idx_o (youngest_idx),
      .youngest_full_o(youngest_full),
      .youngest_seq_o (youngest_seq),
      .copy_set_i     (copy_set),
      .copy_done_i    (copy_valid),
      .copy_idx_i     (copy_idx),
      .copy_data_o    (copy_data),
      .copy_poison_o  (copy_poison),
      .reserve_i      (pass_issue_i),
      .wants_i        (pass_valid_o),
      .walker_issue_i ('0),
      .others_hint_i  ('0),
      .power_failed_i (1'b0),
      .reserve_ok_o   (reserve_ok_o),
      .walker_ok_o    (),
      .spare_ok_o     (),
      .pass_end_i     (pass_done_q),
      .write_i        (wbb_write),
      .line_i         (wbb_line),
      .wb_valid_o     (wb_valid_o),
      .wb_o           (wb),
      .wb_ready_i     (wb_ready_i),
      .wb_done_valid_i(wb_done_i),
      .done_count_o   (done_count),
      .idle_o         (wbb_idle)
  );

  // Shadow of the MSHRs: open from allocation to the end of the fill pass,
  // busy until every read it took has its response
  logic [Mshrs-1:0] open_q;
  logic [Mshrs-1:0][1:0] line_q;
  logic [Mshrs-1:0][NumBanks-1:0] bank_q;
  logic [Mshrs-1:0][NumReadSlots-1:0] reads_q;
  logic [Mshrs-1:0][NumReadSlots-1:0][PortIdWidth-1:0] read_port_q;
  logic [Mshrs-1:0][1:0] fill_owed_q;
  logic [Mshrs-1:0] copy_owed_q;
  logic [Mshrs-1:0][WbbBits-1:0] copy_src_q;
  token_t [Mshrs-1:0] copy_token_q;
  logic [Mshrs-1:0] busy;
  logic [Mshrs-1:0] busy_q;

  always_comb begin
    for (int unsigned i = 0; i < Mshrs; i++) begin
      busy[i] = open_q[i] || reads_q[i] != '0;
    end
  end

  // Shadow of the write-back buffer in allocation order
  logic [WbbEntries-1:0] wbb_held_q;
  logic [WbbEntries-1:0] wbb_sent_q;
  logic [WbbEntries-1:0][LineAddrWidth-1:0] wbb_line_q;
  logic [WbbEntries-1:0] wbb_full_q;
  logic [WbbEntries-1:0][GenWidth-1:0] wbb_gen_q;
  logic [WbbBits-1:0] wbb_alloc_ptr_q;
  logic [WbbBits-1:0] wbb_send_ptr_q;
  logic [WbSeqWidth-1:0] wb_owed_q;

  // Bank decisions, as the tag pipeline makes them at S1
  logic [NumBanks-1:0] merge;
  logic [NumBanks-1:0] alloc;
  logic [NumBanks-1:0] copy;
  logic [NumBanks-1:0][ReadBits-1:0] read_number;
  logic [NumBanks-1:0][WbbBits-1:0] young;
  logic [NumBanks-1:0] young_found;

  always_comb begin
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      lookup_line[bank] = bank_line(bank, op_line_i[bank]);
      view_idx[bank] = pass_done_q[bank] ? pass_done_idx_q[bank] : mshr_idx[bank];

      // Youngest unsent entry of the line, from the shadow
      young[bank] = '0;
      young_found[bank] = 1'b0;
      for (int unsigned offset = 0; offset < WbbEntries; offset++) begin
        automatic logic [WbbBits-1:0] e = wbb_alloc_ptr_q - WbbBits'(offset + 1);
        if (!young_found[bank] && wbb_held_q[e] && !wbb_sent_q[e] &&
            wbb_line_q[e] == lookup_line[bank]) begin
          young[bank] = e;
          young_found[bank] = 1'b1;
        end
      end

      merge[bank] = op_valid_i[bank] && mshr_match[bank];
      copy[bank] = op_valid_i[bank] && !mshr_match[bank] && (wbb_match[bank] != '0) &&
          !(op_write_i[bank] && op_full_i[bank]);
      alloc[bank] = op_valid_i[bank] && !mshr_match[bank];
      alloc_intent[bank] = alloc[bank];
      read_number[bank] = merge[bank] ? ReadBits'(view[bank].merged) + 1'b1 : '0;

      // Merges and allocations the bank is allowed to make
      op_legal_o[bank] = !op_valid_i[bank] || (!pass_done_q[bank] &&
          ((merge[bank] && view[bank].merged < MergeCountWidth'(MaxMerged) &&
          (!op_write_i[bank] || !view[bank].has_reads)) ||
          (alloc[bank] && free_ok[bank] && (!copy[bank] || youngest_full[bank]))));

      upd[bank] = '0;
      upd[bank].alloc = alloc[bank];
      upd[bank].merge = merge[bank];
      upd[bank].idx = alloc[bank] ? free_idx[bank] : mshr_idx[bank];
      upd[bank].write = op_write_i[bank];
      upd[bank].line = lookup_line[bank];
      upd[bank].port = op_port_i[bank];
      upd[bank].tag = RobIdxWidth'({read_number[bank], upd[bank].idx[IdxBits-1:0]});
      upd[bank].fill_needed = !(op_write_i[bank] && op_full_i[bank]);
      upd[bank].wbb_copy = copy[bank];
      upd[bank].wbb_idx = youngest_idx[bank];
      upd[bank].mask = op_write_i[bank] ? (op_full_i[bank] ? '1 : LineMaskWidth'(1)) : '0;
      copy_set[bank] = copy[bank];

      wbb_write[bank] = pass_done_q[bank] && victim_i[bank];
      wbb_line[bank] = '0;
      wbb_line[bank].line = bank_line(bank, victim_line_i[bank]);
      wbb_line[bank].mask = victim_full_i[bank] ? '1 : LineMaskWidth'(1);
    end

    // Tokens name the entry by allocation order, bank 0 first
    wbb_line[0].data[TokenWidth-1:0] = {wbb_gen_q[wbb_alloc_ptr_q] + 1'b1, wbb_alloc_ptr_q};
    begin
      automatic logic [WbbBits-1:0] e1 = wbb_alloc_ptr_q + WbbBits'(wbb_write[0]);
      wbb_line[1].data[TokenWidth-1:0] = {wbb_gen_q[e1] + 1'b1, e1};
    end
  end

  always_comb begin
    fill_beat = '0;
    fill_beat.mshr = MshrIdxWidth'(fill_beat_idx_i);
    fill_beat.beat = fill_beat_half_i;
  end

  assign fill_owed_o = fill_owed_q;

  // Fill passes complete one cycle after they issue
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_done_q <= '0;
      pass_done_idx_q <= '0;
    end else begin
      pass_done_q <= pass_issue_i;
      pass_done_idx_q <= pass_idx;
    end
  end

  // Copy in flight: data lands the cycle after the read
  logic copy_land_q;
  token_t copy_expect_q;
  logic copy_found;
  token_t copy_expect;
  logic [IdxBits-1:0] copy_mshr;

  always_comb begin
    copy_found  = 1'b0;
    copy_expect = '0;
    copy_mshr   = '0;
    for (int unsigned i = 0; i < Mshrs; i++) begin
      if (copy_owed_q[i] && copy_src_q[i] == WbbBits'(copy_idx)) begin
        copy_found  = 1'b1;
        copy_expect = copy_token_q[i];
        copy_mshr   = IdxBits'(i);
      end
    end
  end

  // Responses held by the return path, per port
  logic [NumPorts-1:0][HeldWidth-1:0] held_q;
  logic [ReadBits-1:0] rsp_read;
  logic [IdxBits-1:0] rsp_mshr;

  assign rsp_read = rsp_line.tag[IdxBits+:ReadBits];
  assign rsp_mshr = rsp_line.tag[IdxBits-1:0];

  always_comb begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      rsp_held_o[port] = held_q[port] != '0;
    end
  end

  // Shadow updates
  logic fill_take;

  assign fill_take = fill_valid_o && fill_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
      line_q <= '0;
      bank_q <= '0;
      reads_q <= '0;
      read_port_q <= '0;
      fill_owed_q <= '0;
      copy_owed_q <= '0;
      copy_src_q <= '0;
      copy_token_q <= '0;
      busy_q <= '0;
      copy_land_q <= 1'b0;
      copy_expect_q <= '0;
      held_q <= '0;
    end else begin
      busy_q <= busy;
      copy_land_q <= copy_valid;
      copy_expect_q <= copy_expect;
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        automatic logic [IdxBits-1:0] i = upd[bank].idx[IdxBits-1:0];
        if (alloc[bank]) begin
          open_q[i] <= 1'b1;
          line_q[i] <= op_line_i[bank];
          bank_q[i] <= NumBanks'(1) << bank;
          reads_q[i] <= op_write_i[bank] ? '0 : NumReadSlots'(1);
          read_port_q[i][0] <= op_port_i[bank];
          copy_owed_q[i] <= copy[bank];
          copy_src_q[i] <= young[bank];
          copy_token_q[i] <= {wbb_gen_q[young[bank]], young[bank]};
        end
        if (merge[bank] && !op_write_i[bank]) begin
          reads_q[i][read_number[bank]] <= 1'b1;
          read_port_q[i][read_number[bank]] <= op_port_i[bank];
        end
        if (pass_done_q[bank]) begin
          open_q[IdxBits'(pass_done_idx_q[bank])] <= 1'b0;
        end
      end
      if (fill_take) begin
        fill_owed_q[IdxBits'(fill_req.mshr)] <= 2'b11;
      end
      if (fill_beat_valid_i) begin
        fill_owed_q[fill_beat_idx_i][fill_beat_half_i] <= 1'b0;
      end
      if (copy_valid && copy_found) begin
        copy_owed_q[copy_mshr] <= 1'b0;
      end
      if (rsp_valid) begin
        reads_q[rsp_mshr][rsp_read] <= 1'b0;
      end
      for (int unsigned port = 0; port < NumPorts; port++) begin
        held_q[port] <= held_q[port] + HeldWidth'(rsp_valid && rsp_port == PortIdWidth'(port)) -
            HeldWidth'(rsp_pop_i[port]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wbb_held_q <= '0;
      wbb_sent_q <= '0;
      wbb_line_q <= '0;
      wbb_full_q <= '0;
      wbb_gen_q <= '0;
      wbb_alloc_ptr_q <= '0;
      wbb_send_ptr_q <= '0;
      wb_owed_q <= '0;
    end else begin
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        if (wbb_write[bank]) begin
          automatic logic [WbbBits-1:0] e = wbb_alloc_ptr_q + WbbBits'(bank == 1 && wbb_write[0]);
          wbb_held_q[e] <= 1'b1;
          wbb_sent_q[e] <= 1'b0;
          wbb_line_q[e] <= wbb_line[bank].line;
          wbb_full_q[e] <= victim_full_i[bank];
          wbb_gen_q[e]  <= wbb_gen_q[e] + 1'b1;
        end
      end
      wbb_alloc_ptr_q <= wbb_alloc_ptr_q + WbbBits'(wbb_write[0]) + WbbBits'(wbb_write[1]);
      if (wb_valid_o && wb_ready_i) begin
        wbb_sent_q[wbb_send_ptr_q] <= 1'b1;
        wbb_send_ptr_q <= wbb_send_ptr_q + 1'b1;
      end
      wb_owed_q <= wb_owed_q + WbSeqWidth'(wb_valid_o && wb_ready_i) - WbSeqWidth'(wb_done_i);
    end
  end

  assign wb_owed_o = wb_owed_q != '0;

  // Quiet cycles for the bound on freeing entries
  logic [QuietWidth-1:0] quiet_q;
  logic wbb_active;

  always_comb begin
    wbb_active = (wbb_write != '0) || (op_valid_i != '0) || (copy_owed_q != '0) || copy_land_q ||
        (pass_issue_i != '0) || (pass_done_q != '0);
    for (int unsigned e = 0; e < WbbEntries; e++) begin
      wbb_active |= wbb_held_q[e] && !wbb_sent_q[e];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_q <= '0;
    end else if (wbb_active) begin
      quiet_q <= '0;
    end else if (quiet_q != QuietWidth'(WbbEntries + 2)) begin
      quiet_q <= quiet_q + 1'b1;
    end
  end

  // Checked conditions
  logic exclusive_ok;
  logic merge_ok;
  logic grant_ok;
  logic freed_ok;
  logic rsp_ok;
  logic copy_named_ok;
  logic copy_held_ok;
  logic copy_data_ok;
  logic young_ok;
  logic send_ok;
  logic drain_ok;

  always_comb begin
    exclusive_ok = 1'b1;
    for (int unsigned i = 0; i < Mshrs; i++) begin
      for (int unsigned j = i + 1; j < Mshrs; j++) begin
        exclusive_ok &= !(open_q[i] && open_q[j] && bank_q[i] == bank_q[j] &&
            line_q[i] == line_q[j]);
      end
    end

    merge_ok = 1'b1;
    grant_ok = 1'b1;
    young_ok = 1'b1;
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      automatic logic [IdxBits-1:0] i = IdxBits'(mshr_idx[bank]);
      merge_ok &= !merge[bank] || (open_q[i] && bank_q[i][bank] && line_q[i] == op_line_i[bank]);
      grant_ok &= !free_ok[bank] || !busy[IdxBits'(free_idx[bank])];
      young_ok &= !copy[bank] || (young_found[bank] && WbbBits'(youngest_idx[bank]) == young[bank]);
    end
    grant_ok &= !(alloc[0] && alloc[1] && free_ok[0] && free_ok[1]) || free_idx[0] != free_idx[1];

    // An MSHR leaves two cycles after its last response at most
    freed_ok = 1'b1;
    for (int unsigned i = 0; i < Mshrs; i++) begin
      freed_ok &= busy[i] || busy_q[i] || !u_mshr.valid_q[i];
    end
  end

  assign rsp_ok = !rsp_valid || (reads_q[rsp_mshr][rsp_read] &&
      read_port_q[rsp_mshr][rsp_read] == rsp_port);
  assign copy_named_ok = !copy_valid || copy_found;
  assign copy_data_ok = !copy_land_q || copy_data[TokenWidth-1:0] == copy_expect_q;
  assign send_ok = !wb_valid_o || (wbb_held_q[wbb_send_ptr_q] && !wbb_sent_q[wbb_send_ptr_q] &&
      wb.data[TokenWidth-1:0] == {wbb_gen_q[wbb_send_ptr_q], wbb_send_ptr_q} &&
      wb.line == wbb_line_q[wbb_send_ptr_q]);
  assign drain_ok = quiet_q != QuietWidth'(WbbEntries + 2) || (wbb_idle && reserve_ok_o == '1);

  always_comb begin
    copy_held_ok = 1'b1;
    for (int unsigned i = 0; i < Mshrs; i++) begin
      copy_held_ok &= !copy_owed_q[i] || u_wbb.valid_q[copy_src_q[i]];
    end
  end

  // Legal stimulus
  logic stimulus_legal;

  always_comb begin
    stimulus_legal = 1'b1;
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      stimulus_legal &= op_legal_o[bank];
      stimulus_legal &= !pass_issue_i[bank] || (pass_valid_o[bank] && reserve_ok_o[bank]);
      // A fill pass holds S0 and then S1 of its bank, so no request meets it
      stimulus_legal &= !(op_valid_i[bank] && (pass_issue_i[bank] || pass_done_q[bank]));
    end
    stimulus_legal &= !fill_beat_valid_i || fill_owed_q[fill_beat_idx_i][fill_beat_half_i];
    stimulus_legal &= !wb_done_i || wb_owed_q != '0;
    for (int unsigned port = 0; port < NumPorts; port++) begin
      stimulus_legal &= !rsp_pop_i[port] || held_q[port] != '0;
    end
  end

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  // The proof reads immediate assertions only
  always_comb begin
    assume (rst_ni == !init_q);
    if (rst_ni) begin
      assume (stimulus_legal);
      assert (exclusive_ok);
      assert (merge_ok);
      assert (grant_ok);
      assert (freed_ok);
      assert (rsp_ok);
      assert (copy_named_ok);
      assert (copy_held_ok);
      assert (copy_data_ok);
      assert (young_ok);
      assert (send_ok);
      assert (drain_ok);
    end
  end
`else
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  assume property (stimulus_legal)
  else $error("illegal stimulus");

  assert property (exclusive_ok)
  else $error("two open MSHRs hold one line");
  assert property (merge_ok)
  else $error("merge into an MSHR that does not hold the line");
  for (genvar bank = 0; bank < NumBanks; bank++) begin : gen_bank_assert
    assert property (free_ok[bank] |-> !busy[IdxBits'(free_idx[bank])])
    else $error("MSHR %0d offered to bank %0d while busy", free_idx[bank], bank);
    assert property (copy[bank] |-> young_found[bank] && WbbBits'(youngest_idx[bank]) == young[bank])
    else
      $error(
          "bank %0d copies entry %0d, the youngest of its line is %0d",
          bank,
          youngest_idx[bank],
          young[bank]
      );
  end
  assert property (alloc[0] && alloc[1] && free_ok[0] && free_ok[1] |-> free_idx[0] != free_idx[1])
  else $error("MSHR %0d offered to both banks", free_idx[0]);
  for (genvar i = 0; i < Mshrs; i++) begin : gen_mshr_assert
    assert property (!busy[i] && !busy_q[i] |-> !u_mshr.valid_q[i])
    else $error("MSHR %0d not freed two cycles after its last response", i);
    assert property (copy_owed_q[i] |-> u_wbb.valid_q[copy_src_q[i]])
    else $error("entry %0d freed before MSHR %0d copied it", copy_src_q[i], i);
  end
  assert property (rsp_valid |-> reads_q[rsp_mshr][rsp_read] &&
                   read_port_q[rsp_mshr][rsp_read] == rsp_port)
  else $error("response %0d of MSHR %0d not owed", rsp_read, rsp_mshr);
  assert property (copy_valid |-> copy_found)
  else $error("copy from entry %0d that no MSHR waits for", copy_idx);
  assert property (copy_land_q |-> copy_data[TokenWidth-1:0] == copy_expect_q)
  else $error("copy landed %h, expected %h", copy_data[TokenWidth-1:0], copy_expect_q);
  assert property (wb_valid_o |-> wbb_held_q[wbb_send_ptr_q] && !wbb_sent_q[wbb_send_ptr_q] &&
                   wb.data[TokenWidth-1:0] == {wbb_gen_q[wbb_send_ptr_q], wbb_send_ptr_q} &&
                   wb.line == wbb_line_q[wbb_send_ptr_q])
  else
    $error(
        "write-back %h out of order, expected entry %0d", wb.data[TokenWidth-1:0], wbb_send_ptr_q
    );
  assert property (quiet_q == QuietWidth'(WbbEntries + 2) |-> wbb_idle && reserve_ok_o == '1)
  else $error("write-back buffer holds entries after it drained");
`endif

endmodule
