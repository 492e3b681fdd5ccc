// One cache slice: two banks sharing MSHRs, a write-back buffer and a walker
//
// Each bank has its own request buffers, issue stage and tag pipeline with its
// tag, state and data arrays; even sets live in bank 0 and odd sets in bank 1.
// Misses from both banks allocate in the shared MSHR file, which fetches lines
// from memory or copies them from the write-back buffer and hands complete lines
// back to their bank as fill passes.
module hyd_slice
  import hyd_pkg::*;
  import hyd_slice_pkg::*;
#(
    parameter hyd_cfg_t Cfg = HydArrayCfg,
    parameter int unsigned SliceId = 0
) (
    input logic clk_i,
    input logic rst_ni,
    input hyd_reg_cfg_t reg_cfg_i,
    input logic power_fail_i,
    input logic [Cfg.NumReqPorts-1:0] req_valid_i,
    input hyd_line_req_t [Cfg.NumReqPorts-1:0] req_i,
    output logic [Cfg.NumReqPorts-1:0][BanksPerSlice-1:0][NumReqKinds-1:0] credit_o,
    output logic [Cfg.NumReqPorts-1:0] rd_valid_o,
    output hyd_rd_line_t [Cfg.NumReqPorts-1:0] rd_line_o,
    input logic [Cfg.NumReqPorts-1:0] rd_ready_i,
    output logic [Cfg.NumReqPorts-1:0] ack_valid_o,
    output hyd_wr_ack_t [Cfg.NumReqPorts-1:0] ack_o,
    output logic fill_req_valid_o,
    output hyd_fill_req_t fill_req_o,
    input logic fill_req_ready_i,
    input logic fill_beat_valid_i,
    input hyd_fill_beat_t fill_beat_i,
    output logic wb_valid_o,
    output hyd_wb_req_t wb_o,
    input logic wb_ready_i,
    input logic wb_done_valid_i,
    input hyd_wb_done_t wb_done_i,
    output logic [NumEvents-1:0] event_o,
    output hyd_slice_status_t status_o
);

  localparam int unsigned NumPorts = Cfg.NumReqPorts;
  localparam int unsigned NumWbb = Cfg.NumWbbEntries;
  localparam int unsigned NumMshrs = Cfg.NumMshrs;
  localparam int unsigned BankSetBits = $clog2(Cfg.SetsPerSlice) - 1;
  // A failed fill is logged by the memory port alone, which holds its R channel
  // rather than lose an event
  localparam int unsigned NumErrSources = 2 * BanksPerSlice;

  // Local copy of the partition and bank map settings
  // The registers fan out to every slice and into the S1 decisions, so each
  // slice takes them one cycle late. The registers never rely on a slice seeing
  // a new setting in the cycle it is written. The copies of all slices are
  // equal, and the attribute keeps synthesis from joining them into one copy
  // that the other slices would reach across the die.
  hyd_part_cfg_t [NumPartitions-1:0] part_cfg_q;
  hyd_bankmap_t bankmap_q;
  hyd_reg_cfg_t reg_cfg;

  (* dont_touch = "true" *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_cfg_q <= '0;
      bankmap_q  <= '0;
    end else begin
      part_cfg_q <= reg_cfg_i.part;
      bankmap_q  <= reg_cfg_i.bankmap;
    end
  end

  always_comb begin
    reg_cfg = reg_cfg_i;
    reg_cfg.part = part_cfg_q;
    reg_cfg.bankmap = bankmap_q;
  end

  // Walker and maintenance
  logic [BanksPerSlice-1:0] walk_valid;
  hyd_op_e [BanksPerSlice-1:0] walk_op;
  logic [BanksPerSlice-1:0][LineAddrWidth-1:0] walk_line;
  hyd_walk_scope_t [BanksPerSlice-1:0] walk_scope;
  logic [BanksPerSlice-1:0] walk_issue;
  logic [BanksPerSlice-1:0] walk_done;
  logic [BanksPerSlice-1:0] walk_feedback;
  logic [BanksPerSlice-1:0] walk_more;
  logic [BanksPerSlice-1:0] dirty_mark;
  logic [BanksPerSlice-1:0] dirty_clear;
  logic [BanksPerSlice-1:0][BankSetBits-1:0] dirty_set;
  logic init_done;
  logic walker_idle;
  logic walk_start;
  hyd_maint_cmd_t maint_cmd;
  logic maint_mark;
  logic maint_mark_reads;
  logic maint_busy;
  logic maint_done;
  logic flush_done;
  logic write_through;
  logic hold_writes;
  logic walk_slot;
  logic walk_urgent;
  logic wbb_walker_first;
  logic [BanksPerSlice-1:0][3:0] stage_valid;
  logic [NumPartitions-1:0] clean_parts;
  logic [BanksPerSlice-1:0][1:0] write_busy;

  // Partition counters
  logic [BanksPerSlice-1:0] dirty_req;
  logic [BanksPerSlice-1:0][PartIdWidth-1:0] dirty_part;
  logic [BanksPerSlice-1:0] dirty_grant;
  logic [BanksPerSlice-1:0] stash_req;
  logic [BanksPerSlice-1:0][PartIdWidth-1:0] stash_part;
  logic [BanksPerSlice-1:0] stash_grant;
  logic [NumPartitions-1:0] at_cap;
  logic [NumPartitions-1:0] above_high_wm;
  logic clean_at_cap_q;
  logic flush_release_q;
  hyd_part_count_t [NumPartitions-1:0] part_count;
  logic slice_empty;

  // Bank to MSHR file
  logic [BanksPerSlice-1:0][LineAddrWidth-1:0] mshr_lookup_line;
  logic [BanksPerSlice-1:0] mshr_lookup_valid;
  logic [BanksPerSlice-1:0] mshr_lookup_match;
  logic [BanksPerSlice-1:0][MshrIdxWidth-1:0] mshr_lookup_idx;
  logic [BanksPerSlice-1:0] alloc_intent;
  logic [BanksPerSlice-1:0] free_ok;
  logic [BanksPerSlice-1:0][MshrIdxWidth-1:0] free_idx;
  logic [NumMshrs-1:0] mshr_free;
  logic [NumMshrs-1:0] mshr_full;
  logic [NumMshrs-1:0] mshr_reserved;
  logic [BanksPerSlice-1:0] token_valid;
  logic [BanksPerSlice-1:0][MshrIdxWidth-1:0] token_idx;
  logic [BanksPerSlice-1:0] token_done;
  logic [BanksPerSlice-1:0] waiter_valid;
  logic [BanksPerSlice-1:0][AgeWidth-1:0] waiter_age;
  logic [BanksPerSlice-1:0] bank_waiting;
  logic [BanksPerSlice-1:0] head_take_ok;
  logic pool_closed;
  hyd_mshr_upd_t [BanksPerSlice-1:0] mshr_upd;
  logic [BanksPerSlice-1:0][MshrIdxWidth-1:0] mshr_view_idx;
  hyd_mshr_view_t [BanksPerSlice-1:0] mshr_view;
  hyd_pass_info_t [BanksPerSlice-1:0] pass_info;
  hyd_pass_view_t [BanksPerSlice-1:0] pass_view;
  logic [BanksPerSlice-1:0] pass_valid;
  logic [BanksPerSlice-1:0][MshrIdxWidth-1:0] pass_idx;
  logic [BanksPerSlice-1:0][LineAddrWidth-1:0] pass_line;
  logic [BanksPerSlice-1:0] pass_issue;
  logic [BanksPerSlice-1:0] pass_done;
  logic [BanksPerSlice-1:0][MshrIdxWidth-1:0] pass_done_idx;
  logic [NumMshrs-1:0] mshr_release;
  logic [BanksPerSlice-1:0][NumMshrs-1:0] bank_release;
  logic [NumMshrs-1:0] flush_mark;
  logic marked_any;
  logic written_any;

  // Bank to write-back buffer
  logic [BanksPerSlice-1:0][LineAddrWidth-1:0] wbb_lookup_line;
  logic [BanksPerSlice-1:0] wbb_lookup_valid;
  logic [BanksPerSlice-1:0][NumWbb-1:0] wbb_lookup_match;
  logic [BanksPerSlice-1:0][NumWbb-1:0] wbb_s1_match;
  logic [BanksPerSlice-1:0][WbbIdxWidth-1:0] wbb_youngest_idx;
  logic [BanksPerSlice-1:0] wbb_youngest_full;
  logic [BanksPerSlice-1:0][WbSeqWidth-1:0] wbb_youngest_seq;
  logic [BanksPerSlice-1:0] wbb_copy_set;
  logic [BanksPerSlice-1:0] wbb_reserve;
  logic [BanksPerSlice-1:0] wbb_want;
  logic [BanksPerSlice-1:0] wbb_hint;
  logic [BanksPerSlice-1:0] wbb_may_want;
  logic [BanksPerSlice-1:0] wbb_reserve_ok;
  logic [BanksPerSlice-1:0] wbb_walker_ok;
  logic power_failed;
  logic [BanksPerSlice-1:0] wbb_spare_ok;
  logic [BanksPerSlice-1:0] wbb_pass_end;
  logic [BanksPerSlice-1:0] wbb_write;
  hyd_wb_req_t [BanksPerSlice-1:0] wbb_line;
  logic copy_valid;
  logic [WbbIdxWidth-1:0] copy_idx;
  logic [LineDataWidth-1:0] copy_data;
  logic [WordsPerLine-1:0] copy_poison;
  logic [WbSeqWidth-1:0] wb_done_count;
  logic [WbSeqWidth-1:0] wb_queued;

  // Responses and events
  logic [BanksPerSlice-1:0] bank_rd_push;
  logic [BanksPerSlice-1:0][PortIdWidth-1:0] bank_rd_port;
  hyd_rsp_line_t [BanksPerSlice-1:0] bank_rd_line;
  logic [BanksPerSlice-1:0] bank_ack_push;
  logic [BanksPerSlice-1:0][PortIdWidth-1:0] bank_ack_port;
  hyd_wr_ack_t [BanksPerSlice-1:0] bank_ack;
  logic [BanksPerSlice-1:0][NumPorts-1:0] bank_rd_pop;
  logic [BanksPerSlice-1:0][NumPorts-1:0] bank_ack_pop;
  logic mshr_rd_push;
  logic [PortIdWidth-1:0] mshr_rd_port;
  hyd_rsp_line_t mshr_rd_line;
  logic [NumPorts-1:0] mshr_rd_pop;
  logic [BanksPerSlice-1:0][NumEvents-1:0] bank_event;
  logic [BanksPerSlice-1:0] event_after_b;
  logic [BanksPerSlice-1:0][EventIdWidth-1:0] event_after_b_id;
  logic [BanksPerSlice-1:0] event_room;
  logic event_idle;

  // Statistics and errors
  hyd_count_upd_t [BanksPerSlice-1:0] count_upd;
  logic [BanksPerSlice-1:0] read_hit;
  logic [BanksPerSlice-1:0] read_miss;
  logic [BanksPerSlice-1:0][PartIdWidth-1:0] read_part;
  hyd_err_event_t [NumErrSources-1:0] err_events;

  // Error injection
  logic [BanksPerSlice-1:0][1:0] inject_data;
  logic [BanksPerSlice-1:0] inject_tag;
  logic [BanksPerSlice-1:0] data_write;
  logic [BanksPerSlice-1:0] tag_write;

  logic [BanksPerSlice-1:0] issue_idle;
  logic mshr_idle;
  logic wbb_idle;
  logic rsp_idle;

  hyd_walker #(
      .Cfg(Cfg),
      .SliceId(SliceId)
  ) u_walker (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .walk_start_i(walk_start),
      .walk_abort_i(maint_mark),
      .cmd_i(maint_cmd),
      .walk_done_o(walk_done),
      .maint_busy_i(maint_busy),
      .clean_parts_i(clean_parts),
      .mark_i(dirty_mark),
      .clear_i(dirty_clear),
      .set_i(dirty_set),
      .feedback_valid_i(walk_feedback),
      .feedback_more_i(walk_more),
      .walk_valid_o(walk_valid),
      .walk_op_o(walk_op),
      .walk_line_o(walk_line),
      .walk_scope_o(walk_scope),
      .walk_issue_i(walk_issue),
      .init_done_o(init_done),
      .idle_o(walker_idle)
  );

  // Writes still in the pipelines count as unretired MSHR bytes, so the B
  // snapshot of FLUSH_ALL covers lines they write through after the hold.
  hyd_maint_ctrl #(
      .PipeStages(4)
  ) u_maint (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .maint_i(reg_cfg_i.maint),
      .power_fail_i(power_fail_i),
      .init_done_i(init_done),
      .flush_release_i(flush_release_q),
      .stage_valid_i(stage_valid),
      .walk_start_o(walk_start),
      .cmd_o(maint_cmd),
      .walk_done_i(walk_done),
      .mark_o(maint_mark),
      .mark_reads_o(maint_mark_reads),
      .marked_any_i(marked_any),
      .written_any_i(written_any || (write_busy != '0)),
      .wb_queued_i(wb_queued),
      .wb_acked_i(wb_done_count),
      .wbb_take_walker_i(|(wbb_reserve & walk_issue)),
      .wbb_take_other_i(|(wbb_reserve & ~walk_issue)),
      .dirty_nonzero_at_cap_i(clean_at_cap_q),
      .write_through_o(write_through),
      .hold_writes_o(hold_writes),
      .walk_slot_o(walk_slot),
      .walk_urgent_o(walk_urgent),
      .wbb_walker_first_o(wbb_walker_first),
      .busy_o(maint_busy),
      .maint_done_o(maint_done),
      .flush_done_o(flush_done),
      .power_failed_o(power_failed)
  );

  // Count changes come from S1 of both banks after the victim choice, so they
  // are registered before the counters apply them.
  hyd_part_counters #(
      .Cfg(Cfg),
      .UpdateStage(1'b1)
  ) u_part_counters (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .part_cfg_i(reg_cfg.part),
      .write_through_i(write_through),
      .count_upd_i(count_upd),
      .dirty_req_i(dirty_req),
      .dirty_part_i(dirty_part),
      .dirty_grant_o(dirty_grant),
      .dirty_cancel_i('0),
      .dirty_cancel_part_i('0),
      .stash_req_i(stash_req),
      .stash_part_i(stash_part),
      .stash_grant_o(stash_grant),
      .at_cap_o(at_cap),
      .above_high_wm_o(above_high_wm),
      .stash_full_o(),
      .dirty_nonzero_at_cap_o(),
      .count_o(part_count),
      .empty_o(slice_empty)
  );

  // The block's flush_done comes from the registers across the die, so it is
  // registered before it releases the held writes, in a copy of each slice's own
  (* dont_touch = "true" *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_release_q <= 1'b0;
    end else begin
      flush_release_q <= reg_cfg_i.flush_done;
    end
  end

  // Background cleaning from the high watermark only. A partition at its cap but
  // below its watermark is written through and keeps its dirty lines.
  assign clean_parts = above_high_wm;

  // The walker's guaranteed slot while it cleans a partition at its cap, taken a
  // cycle late
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clean_at_cap_q <= 1'b0;
    end else begin
      clean_at_cap_q <= |(above_high_wm & at_cap);
    end
  end

  hyd_flush_marks #(
      .Cfg(Cfg)
  ) u_marks (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .bankmap_i(reg_cfg.bankmap),
      .upd_i(mshr_upd),
      .pass_done_i(pass_done),
      .pass_idx_i(pass_done_idx),
      .mark_i(maint_mark),
      .mark_reads_i(maint_mark_reads),
      .cmd_i(maint_cmd),
      .flush_mark_o(flush_mark),
      .marked_any_o(marked_any),
      .written_any_o(written_any),
      .view_idx_i(pass_idx),
      .pass_info_o(pass_info)
  );

  for (genvar bank = 0; bank < BanksPerSlice; bank++) begin : gen_bank
    hyd_op_t s0_op;
    logic [LineMaskWidth-1:0] s0_mask;
    logic [LineDataWidth-1:0] s0_data;
    logic s1_req;
    logic [SlotIdxWidth-1:0] s1_slot;
    logic s1_accept;
    logic s1_wait_any;
    logic s1_wait_mshr;
    logic s1_retry;
    logic [MshrIdxWidth-1:0] s1_wait_idx;
    logic s1_rd_release;
    logic s1_ack_release;
    logic s1_token;
    logic queue_busy;
    logic [NumPorts-1:0][NumReqKinds-1:0] bank_credit;
    hyd_stage_t s2_stage;
    logic s2_data_write_next;
    logic [LineMaskWidth-1:0] s2_mask;
    logic [LineDataWidth-1:0] s2_data;
    logic [WordsPerLine-1:0] s2_poison;

    hyd_bank_issue #(
        .Cfg(Cfg),
        .BankId(bank)
    ) u_issue (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .init_done_i(init_done),
        .req_valid_i(req_valid_i),
        .req_i(req_i),
        .credit_o(bank_credit),
        .fill_valid_i(pass_valid[bank]),
        .fill_idx_i(pass_idx[bank]),
        .fill_line_i(pass_line[bank]),
        .fill_hold_i(!event_room[bank]),
        .fill_issue_o(pass_issue[bank]),
        .walk_valid_i(walk_valid[bank]),
        .walk_op_i(walk_op[bank]),
        .walk_line_i(walk_line[bank]),
        .walk_issue_o(walk_issue[bank]),
        .walk_slot_i(walk_slot),
        .walk_urgent_i(walk_urgent),
        .wbb_ok_i(wbb_reserve_ok[bank]),
        .wbb_walker_ok_i(wbb_walker_ok[bank]),
        .wbb_spare_i(wbb_spare_ok[bank]),
        .wbb_walker_first_i(wbb_walker_first),
        .wbb_want_o(wbb_want[bank]),
        .wbb_hint_o(wbb_hint[bank]),
        .wbb_reserve_o(wbb_reserve[bank]),
        .at_cap_i(at_cap),
        .write_through_i(write_through),
        .hold_writes_i(hold_writes),
        .mshr_release_i(bank_release[bank]),
        .mshr_full_i(mshr_full),
        .token_valid_i(token_valid[bank]),
        .token_idx_i(token_idx[bank]),
        .token_done_o(token_done[bank]),
        .head_take_ok_i(head_take_ok[bank]),
        .pool_closed_i(pool_closed),
        .waiter_valid_o(waiter_valid[bank]),
        .waiter_age_o(waiter_age[bank]),
        .waiting_o(bank_waiting[bank]),
        .queue_busy_o(queue_busy),
        .rd_pop_i(bank_rd_pop[bank]),
        .ack_pop_i(bank_ack_pop[bank]),
        .s0_o(s0_op),
        .s0_mask_o(s0_mask),
        .s0_data_o(s0_data),
        .s1_req_i(s1_req),
        .s1_slot_i(s1_slot),
        .s1_accept_i(s1_accept),
        .s1_wait_any_i(s1_wait_any),
        .s1_wait_mshr_i(s1_wait_mshr),
        .s1_retry_i(s1_retry),
        .s1_wait_idx_i(s1_wait_idx),
        .s1_rd_release_i(s1_rd_release),
        .s1_ack_release_i(s1_ack_release),
        .s1_token_i(s1_token),
        .idle_o(issue_idle[bank])
    );

    for (genvar port = 0; port < NumPorts; port++) begin : gen_credit
      assign credit_o[port][bank] = bank_credit[port];
    end

    hyd_tag_pipe #(
        .Cfg(Cfg),
        .SliceId(SliceId),
        .BankId(bank)
    ) u_pipe (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .reg_cfg_i(reg_cfg),
        .s0_i(s0_op),
        .s0_mask_i(s0_mask),
        .s0_data_i(s0_data),
        .walk_scope_i(walk_scope[bank]),
        .s1_req_o(s1_req),
        .s1_slot_o(s1_slot),
        .s1_accept_o(s1_accept),
        .s1_wait_any_o(s1_wait_any),
        .s1_wait_mshr_o(s1_wait_mshr),
        .s1_retry_o(s1_retry),
        .s1_wait_idx_o(s1_wait_idx),
        .s1_rd_release_o(s1_rd_release),
        .s1_ack_release_o(s1_ack_release),
        .s1_token_o(s1_token),
        .queue_busy_i(queue_busy),
        .mshr_lookup_line_o(mshr_lookup_line[bank]),
        .mshr_lookup_valid_o(mshr_lookup_valid[bank]),
        .mshr_lookup_match_i(mshr_lookup_match[bank]),
        .mshr_lookup_idx_i(mshr_lookup_idx[bank]),
        .alloc_intent_o(alloc_intent[bank]),
        .free_ok_i(free_ok[bank]),
        .free_idx_i(free_idx[bank]),
        .mshr_upd_o(mshr_upd[bank]),
        .mshr_view_idx_o(mshr_view_idx[bank]),
        .mshr_view_i(mshr_view[bank]),
        .pass_view_i(pass_view[bank]),
        .pass_info_i(pass_info[bank]),
        .pass_done_o(pass_done[bank]),
        .pass_idx_o(pass_done_idx[bank]),
        .wbb_lookup_line_o(wbb_lookup_line[bank]),
        .wbb_lookup_valid_o(wbb_lookup_valid[bank]),
        .wbb_lookup_match_i(wbb_lookup_match[bank]),
        .wbb_s1_match_o(wbb_s1_match[bank]),
        .wbb_youngest_idx_i(wbb_youngest_idx[bank]),
        .wbb_youngest_full_i(wbb_youngest_full[bank]),
        .wbb_youngest_seq_i(wbb_youngest_seq[bank]),
        .wbb_copy_set_o(wbb_copy_set[bank]),
        .dirty_req_o(dirty_req[bank]),
        .dirty_part_o(dirty_part[bank]),
        .dirty_grant_i(dirty_grant[bank]),
        .stash_req_o(stash_req[bank]),
        .stash_part_o(stash_part[bank]),
        .stash_grant_i(stash_grant[bank]),
        .ack_push_o(bank_ack_push[bank]),
        .ack_port_o(bank_ack_port[bank]),
        .ack_o(bank_ack[bank]),
        .count_o(count_upd[bank]),
        .read_hit_o(read_hit[bank]),
        .read_miss_o(read_miss[bank]),
        .read_part_o(read_part[bank]),
        .tag_err_o(err_events[2*bank]),
        .inject_tag_i(inject_tag[bank]),
        .tag_write_o(tag_write[bank]),
        .walk_done_valid_o(walk_feedback[bank]),
        .walk_more_o(walk_more[bank]),
        .dirty_mark_o(dirty_mark[bank]),
        .dirty_clear_o(dirty_clear[bank]),
        .dirty_set_o(dirty_set[bank]),
        .s2_o(s2_stage),
        .s2_data_write_next_o(s2_data_write_next),
        .s2_mask_o(s2_mask),
        .s2_data_o(s2_data),
        .s2_poison_o(s2_poison),
        .stage_valid_o(stage_valid[bank][1:0]),
        .write_busy_o(write_busy[bank][0])
    );

    hyd_data_pipe #(
        .Cfg(Cfg),
        .SliceId(SliceId)
    ) u_data (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .reg_cfg_i(reg_cfg),
        .s2_i(s2_stage),
        .s2_data_write_next_i(s2_data_write_next),
        .s2_mask_i(s2_mask),
        .s2_data_i(s2_data),
        .s2_poison_i(s2_poison),
        .inject_data_i(inject_data[bank]),
        .data_write_o(data_write[bank]),
        .wbb_pass_end_o(wbb_pass_end[bank]),
        .wbb_write_o(wbb_write[bank]),
        .wbb_line_o(wbb_line[bank]),
        .rd_push_o(bank_rd_push[bank]),
        .rd_port_o(bank_rd_port[bank]),
        .rd_line_o(bank_rd_line[bank]),
        .data_err_o(err_events[2*bank+1]),
        .event_o(bank_event[bank]),
        .event_after_b_o(event_after_b[bank]),
        .event_after_b_id_o(event_after_b_id[bank]),
        .stage_valid_o(stage_valid[bank][3:2]),
        .write_busy_o(write_busy[bank][1])
    );
  end

  // Bank boundary
  // Neither bank's issue stage sees the other bank's choice of the same cycle.
  // The write-back buffer splits its last entry by hints that each bank
  // registers a cycle ahead (a superset of what it will ask for), and an
  // MSHR's release goes only to the bank of its line, which is the only bank
  // that can wait for it.
  for (genvar bank = 0; bank < BanksPerSlice; bank++) begin : gen_boundary
    assign wbb_may_want[bank] = wbb_hint[bank] || pass_valid[bank] ||
        (walk_valid[bank] && (walk_op[bank] == OpWalk));
    for (genvar i = 0; i < NumMshrs; i++) begin : gen_release
      assign bank_release[bank][i] = pass_done[bank] && (pass_done_idx[bank] == MshrIdxWidth'(i));
    end
  end

  hyd_mshr_file #(
      .Cfg(Cfg)
  ) u_mshr_file (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .reg_cfg_i(reg_cfg),
      .lookup_line_i(mshr_lookup_line),
      .lookup_valid_i(mshr_lookup_valid),
      .lookup_match_o(mshr_lookup_match),
      .lookup_idx_o(mshr_lookup_idx),
      .alloc_intent_i(alloc_intent),
      .free_ok_o(free_ok),
      .free_idx_o(free_idx),
      .reserved_i(mshr_reserved),
      .free_o(mshr_free),
      .full_o(mshr_full),
      .upd_i(mshr_upd),
      .view_idx_i(mshr_view_idx),
      .view_o(mshr_view),
      .pass_valid_o(pass_valid),
      .pass_idx_o(pass_idx),
      .pass_line_o(pass_line),
      .pass_view_o(pass_view),
      .pass_issue_i(pass_issue),
      .pass_done_i(pass_done),
      .pass_done_idx_i(pass_done_idx),
      .flush_mark_i(flush_mark),
      .release_o(mshr_release),
      .fill_req_valid_o(fill_req_valid_o),
      .fill_req_o(fill_req_o),
      .fill_req_ready_i(fill_req_ready_i),
      .fill_beat_valid_i(fill_beat_valid_i),
      .fill_beat_i(fill_beat_i),
      .copy_valid_o(copy_valid),
      .copy_idx_o(copy_idx),
      .copy_data_i(copy_data),
      .copy_poison_i(copy_poison),
      .wb_done_count_i(wb_done_count),
      .rsp_valid_o(mshr_rd_push),
      .rsp_port_o(mshr_rd_port),
      .rsp_line_o(mshr_rd_line),
      .rsp_pop_i(mshr_rd_pop),
      .idle_o(mshr_idle)
  );

  hyd_mshr_reserve #(
      .Cfg(Cfg)
  ) u_reserve (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .waiter_valid_i(waiter_valid),
      .waiter_age_i(waiter_age),
      .waiting_i(bank_waiting),
      .done_i(token_done),
      .free_i(mshr_free),
      .pool_intent_i(alloc_intent),
      .pool_idx_i(free_idx),
      .token_valid_o(token_valid),
      .token_idx_o(token_idx),
      .reserved_o(mshr_reserved),
      .head_take_ok_o(head_take_ok),
      .pool_closed_o(pool_closed)
  );

  hyd_wbb #(
      .Cfg(Cfg)
  ) u_wbb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .reg_cfg_i(reg_cfg),
      .lookup_line_i(wbb_lookup_line),
      .lookup_valid_i(wbb_lookup_valid),
      .lookup_match_o(wbb_lookup_match),
      .s1_match_i(wbb_s1_match),
      .youngest_idx_o(wbb_youngest_idx),
      .youngest_full_o(wbb_youngest_full),
      .youngest_seq_o(wbb_youngest_seq),
      .copy_set_i(wbb_copy_set),
      .copy_done_i(copy_valid),
      .copy_idx_i(copy_idx),
      .copy_data_o(copy_data),
      .copy_poison_o(copy_poison),
      .reserve_i(wbb_reserve),
      .wants_i(wbb_may_want),
      .walker_issue_i(walk_issue),
      .others_hint_i(wbb_hint | pass_valid),
      .power_failed_i(power_failed),
      .reserve_ok_o(wbb_reserve_ok),
      .walker_ok_o(wbb_walker_ok),
      .spare_ok_o(wbb_spare_ok),
      .pass_end_i(wbb_pass_end),
      .write_i(wbb_write),
      .line_i(wbb_line),
      .wb_valid_o(wb_valid_o),
      .wb_o(wb_o),
      .wb_ready_i(wb_ready_i),
      .wb_done_valid_i(wb_done_valid_i),
      .done_count_o(wb_done_count),
      .idle_o(wbb_idle)
  );

  hyd_slice_rsp #(
      .Cfg(Cfg)
  ) u_rsp (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .bank_rd_push_i(bank_rd_push),
      .bank_rd_port_i(bank_rd_port),
      .bank_rd_line_i(bank_rd_line),
      .bank_ack_push_i(bank_ack_push),
      .bank_ack_port_i(bank_ack_port),
      .bank_ack_i(bank_ack),
      .mshr_rd_push_i(mshr_rd_push),
      .mshr_rd_port_i(mshr_rd_port),
      .mshr_rd_line_i(mshr_rd_line),
      .rd_valid_o(rd_valid_o),
      .rd_line_o(rd_line_o),
      .rd_ready_i(rd_ready_i),
      .ack_valid_o(ack_valid_o),
      .ack_o(ack_o),
      .bank_rd_pop_o(bank_rd_pop),
      .bank_ack_pop_o(bank_ack_pop),
      .mshr_rd_pop_o(mshr_rd_pop),
      .idle_o(rsp_idle)
  );

  // Error injection: armed by a register pulse, used by the next write
  logic inject_data_armed_q;
  logic inject_tag_armed_q;
  logic inject_double_q;
  logic [1:0] inject_code;
  logic inject_arm;

  assign inject_arm = reg_cfg_i.inject.arm && (reg_cfg_i.inject.slice == SliceIdWidth'(SliceId));
  assign inject_code = inject_double_q ? 2'd2 : 2'd1;
  assign inject_data[0] = inject_data_armed_q ? inject_code : 2'd0;
  assign inject_data[1] = (inject_data_armed_q && !data_write[0]) ? inject_code : 2'd0;

  // A tag injection flips one bit whatever DOUBLE holds, because parity can't
  // see two
  assign inject_tag[0] = inject_tag_armed_q;
  assign inject_tag[1] = inject_tag_armed_q && !tag_write[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inject_data_armed_q <= 1'b0;
      inject_tag_armed_q <= 1'b0;
      inject_double_q <= 1'b0;
    end else begin
      if (|data_write) begin
        inject_data_armed_q <= 1'b0;
      end
      if (|tag_write) begin
        inject_tag_armed_q <= 1'b0;
      end
      if (inject_arm) begin
        inject_double_q <= reg_cfg_i.inject.double_bit;
        if (reg_cfg_i.inject.tag_target) begin
          inject_tag_armed_q <= 1'b1;
        end else begin
          inject_data_armed_q <= 1'b1;
        end
      end
    end
  end

  hyd_slice_event u_event (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .bank_event_i(bank_event),
      .wbb_write_i(wbb_write),
      .after_b_i(event_after_b),
      .after_b_id_i(event_after_b_id),
      .wb_done_count_i(wb_done_count),
      .wb_queued_o(wb_queued),
      .room_o(event_room),
      .event_o(event_o),
      .idle_o(event_idle)
  );

  hyd_slice_count #(
      .NumErrSources(NumErrSources)
  ) u_count (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .count_i(part_count),
      .empty_i(slice_empty),
      .read_hit_i(read_hit),
      .read_miss_i(read_miss),
      .read_part_i(read_part),
      .err_i(err_events),
      .init_done_i(init_done),
      .idle_i((&issue_idle) && (stage_valid == '0) && mshr_idle && wbb_idle && rsp_idle &&
              walker_idle && !maint_busy && event_idle),
      .maint_done_i(maint_done),
      .flush_done_i(flush_done),
      .status_o(status_o)
  );

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  assert property (fill_req_valid_o && !fill_req_ready_i |=> fill_req_valid_o)
  else $error("hyd_slice: fill request dropped before its handshake");
  assert property (wb_valid_o && !wb_ready_i |=> wb_valid_o)
  else $error("hyd_slice: write-back dropped before its handshake");
  assert property (!init_done |-> req_valid_i == '0)
  else $error("hyd_slice: request before initialization finished");
  assert property (wb_done_valid_i |-> !$isunknown(wb_done_i))
  else $error("hyd_slice: unknown write-back response");
  for (genvar bank = 0; bank < BanksPerSlice; bank++) begin : gen_boundary_assert
    assert property (wbb_want[bank] |-> wbb_may_want[bank])
    else $error("hyd_slice: bank %0d asked for a write-back entry without its hint", bank);
  end
  // The release of an MSHR reaches its own bank in the cycle of the pass
  assert property (mshr_release == (bank_release[0] | bank_release[1]))
  else $error("hyd_slice: MSHR release lost at the bank boundary");

  assert property (!$isunknown(power_fail_i))
  else $error("hyd_slice: unknown power-fail input");
`endif

endmodule
