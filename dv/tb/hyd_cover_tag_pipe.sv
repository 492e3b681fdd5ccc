// Cover points of a bank's tag pipeline, from its S1 ports

module hyd_cover_tag_pipe
  import hyd_pkg::*;
  import hyd_slice_pkg::*;
#(
    parameter hyd_cfg_t Cfg = HydArrayCfg
) (
    input logic clk_i,
    input logic rst_ni,
    input logic s1_req_i,
    input logic [SlotIdxWidth-1:0] s1_slot_i,
    input logic s1_token_i,
    input logic free_ok_i,
    input logic queue_busy_i,
    input logic s1_accept_i,
    input logic s1_wait_any_i,
    input logic s1_wait_mshr_i,
    input logic s1_retry_i,
    input hyd_mshr_upd_t mshr_upd_i,
    input hyd_mshr_view_t mshr_view_i,
    input logic read_hit_i,
    input logic read_miss_i,
    input logic parity_i,
    input logic fill_pass_i,
    input logic no_install_i,
    input logic dirty_req_i,
    input logic dirty_grant_i,
    input logic stash_req_i,
    input logic stash_grant_i
);

  typedef enum logic [2:0] {
    None,
    Hit,
    Merge,
    WaitMshr,
    Alloc,
    WaitAny,
    Retry,
    Parity
  } outcome_e;

  // Slot numbers of the issue stage: read entries, write entries, queue head
  localparam int unsigned PerKind = Cfg.NumReqPorts * Cfg.ReqBufDepth;
  localparam int unsigned HeadSlot = 2 * PerKind;

  outcome_e outcome;
  logic write;
  logic write_hit;
  logic head_lookup;
  logic entry_read;
  logic no_free_mshr;

  assign write = mshr_upd_i.write;
  assign head_lookup = s1_req_i && (int'(s1_slot_i) == HeadSlot);
  assign entry_read = s1_req_i && (int'(s1_slot_i) < PerKind);

  // A read that finds a free MSHR still waits while others are queued, so only
  // an empty pool counts as every MSHR busy
  assign no_free_mshr = !free_ok_i;

  always_comb begin
    outcome = None;
    if (s1_req_i) begin
      if (parity_i) outcome = Parity;
      else if (s1_retry_i) outcome = Retry;
      else if (s1_wait_any_i) outcome = WaitAny;
      else if (s1_wait_mshr_i) outcome = WaitMshr;
      else if (mshr_upd_i.alloc) outcome = Alloc;
      else if (mshr_upd_i.merge) outcome = Merge;
      else if (s1_accept_i) outcome = Hit;
    end
  end

  assign write_hit = write && (outcome == Hit);

  // verilog_format: off
  covergroup s1_outcome_cg @(posedge clk_i);
    s1_outcome: coverpoint outcome iff (rst_ni) {
      bins hit = {Hit};
      bins merge = {Merge};
      bins wait_mshr = {WaitMshr};
      bins alloc = {Alloc};
      bins wait_any = {WaitAny};
      bins retry = {Retry};
      bins parity = {Parity};
    }
  endgroup
  // verilog_format: on

  // Reads entering the wait queue from their entries, and the head leaving it
  typedef enum logic [1:0] {
    NoEntry,
    EnterNoMshr,
    EnterMergeFull,
    EnterBehind
  } enter_e;

  typedef enum logic [1:0] {
    NoLeave,
    LeaveAllocate,
    LeaveHit,
    LeaveMerge
  } leave_e;

  enter_e enter;
  leave_e leave;

  always_comb begin
    enter = NoEntry;
    if (entry_read && outcome == WaitAny) enter = no_free_mshr ? EnterNoMshr : EnterBehind;
    if (entry_read && outcome == WaitMshr) enter = EnterMergeFull;
    leave = NoLeave;
    if (head_lookup && outcome == Alloc) leave = LeaveAllocate;
    if (head_lookup && outcome == Merge) leave = LeaveMerge;
    if (head_lookup && outcome == Hit) leave = LeaveHit;
  end

  covergroup wait_queue_cg @(posedge clk_i);
    wait_queue_enter: coverpoint enter iff (rst_ni) {
      bins no_mshr = {EnterNoMshr};
      bins merge_full = {EnterMergeFull};
      bins behind = {EnterBehind};
    }
    wait_queue_leave: coverpoint leave iff (rst_ni) {
      bins allocate = {LeaveAllocate};
      bins hit = {LeaveHit};
      bins merge = {LeaveMerge};
    }
  endgroup

  s1_outcome_cg s1_outcome_cov = new();
  wait_queue_cg wait_queue_cov = new();

  default clocking @(posedge clk_i);
  endclocking

  // verilog_format: off
  default disable iff (!rst_ni);

  // Hits, misses and merges
  read_hit: cover property (read_hit_i);
  read_miss: cover property (read_miss_i && mshr_upd_i.alloc);
  write_hit_clean: cover property (write_hit && dirty_req_i);
  write_hit_dirty: cover property (write_hit && !dirty_req_i);
  full_line_write_miss: cover property (mshr_upd_i.alloc && write && !mshr_upd_i.fill_needed);
  merge_read: cover property (mshr_upd_i.merge && !write);
  merge_write: cover property (mshr_upd_i.merge && write);

  // Waits
  write_waits_for_reads: cover property (outcome == WaitMshr && write && mshr_view_i.has_reads);
  mshr_full: cover property (outcome == WaitAny && no_free_mshr);
  mshr_merge_full: cover property (outcome == WaitMshr && mshr_view_i.merged >= MaxMerged);

  // Reserved MSHRs
  reserve_to_head: cover property (head_lookup && s1_token_i);
  reserve_to_write: cover property (s1_token_i && write);
  reserve_pass_on: cover property (s1_token_i && (outcome inside {Hit, Merge}));
  head_takes_unreserved: cover property (head_lookup && outcome == Alloc && !s1_token_i);

  // Write-back entries of the same line
  copy_from_writeback: cover property (mshr_upd_i.alloc && mshr_upd_i.wbb_copy);
  wait_partial_writeback: cover property (mshr_upd_i.alloc && mshr_upd_i.wbb_wait);

  // Partition limits
  write_through_cap: cover property (dirty_req_i && !dirty_grant_i);
  stash_install: cover property (stash_req_i && stash_grant_i);
  stash_over_limit: cover property (stash_req_i && !stash_grant_i);
  no_allowed_way: cover property (fill_pass_i && no_install_i);
  // verilog_format: on
endmodule

bind hyd_tag_pipe hyd_cover_tag_pipe #(
    .Cfg(Cfg)
) u_cover (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .s1_req_i      (s1_req_o),
    .s1_slot_i     (s1_slot_o),
    .s1_token_i    (s1_token_o),
    .free_ok_i     (free_ok_i),
    .queue_busy_i  (queue_busy_i),
    .s1_accept_i   (s1_accept_o),
    .s1_wait_any_i (s1_wait_any_o),
    .s1_wait_mshr_i(s1_wait_mshr_o),
    .s1_retry_i    (s1_retry_o),
    .mshr_upd_i    (mshr_upd_o),
    .mshr_view_i   (mshr_view_i),
    .read_hit_i    (read_hit_o),
    .read_miss_i   (read_miss_o),
    .parity_i      (tag_err_o.valid),
    .fill_pass_i   (pass_done_o),
    .no_install_i  (u_fill_victim.no_install_o),
    .dirty_req_i   (dirty_req_o),
    .dirty_grant_i (dirty_grant_i),
    .stash_req_i   (stash_req_o),
    .stash_grant_i (stash_grant_i)
);
