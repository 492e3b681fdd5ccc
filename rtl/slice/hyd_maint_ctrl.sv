// Maintenance sequencer of one slice around the two bank walkers
//
// A START from the registers or the first cycle of the power-fail input begins
// an operation. We switch to write-through first for FLUSH_ALL, mark the MSHRs
// in scope, let every operation already in the bank pipelines finish its state
// and dirty-mark writes, and only then release the walkers. Once both walkers
// have finished, we wait for the marked MSHRs (for FLUSH_ALL every MSHR holding
// written bytes, with dirtying writes held at issue) and then for the B of the
// last write-back queued by that point, and report the operation done. After
// FLUSH_ALL we keep holding those writes until every slice has reported done,
// because a write released early in one slice could get its B before the
// block's flush_done rises. A power failure replaces a running operation with
// FLUSH_ALL and leaves the slice in write-through until reset.
//
// The walkers start on walk_start_o with cmd_o and pulse walk_done_i at the end
// of their pass. A retiring MSHR's write-back must show in wb_queued_i by the
// cycle its marked or written bit falls.
module hyd_maint_ctrl
  import hyd_pkg::*;
  import hyd_slice_pkg::*;
#(
    parameter int unsigned PipeStages = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // Command, power failure and initialization
    input hyd_maint_cmd_t maint_i,
    input logic           power_fail_i,
    input logic           init_done_i,
    input logic           flush_release_i,

    // Operations in S1 to S4 of each bank
    input logic [BanksPerSlice-1:0][PipeStages-1:0] stage_valid_i,

    // Walkers
    output logic                               walk_start_o,
    output hyd_maint_cmd_t                     cmd_o,
    input  logic           [BanksPerSlice-1:0] walk_done_i,

    // MSHR flush marks, reads too when mark_reads_o
    output logic mark_o,
    output logic mark_reads_o,
    input  logic marked_any_i,
    input  logic written_any_i,

    // Write-back buffer: lines queued, B received, entries taken
    input logic [WbSeqWidth-1:0] wb_queued_i,
    input logic [WbSeqWidth-1:0] wb_acked_i,
    input logic                  wbb_take_walker_i,
    input logic                  wbb_take_other_i,

    // Throttle and issue
    input  logic dirty_nonzero_at_cap_i,
    output logic write_through_o,
    output logic hold_writes_o,
    output logic walk_slot_o,
    output logic walk_urgent_o,
    output logic wbb_walker_first_o,

    // Status
    output logic busy_o,
    output logic maint_done_o,
    output logic flush_done_o,
    output logic power_failed_o
);

  localparam int unsigned NumBanks = BanksPerSlice;
  localparam int unsigned SlotPeriod = 4;
  localparam int unsigned SlotWidth = $clog2(SlotPeriod);

  typedef enum logic [2:0] {
    StIdle,
    StMark,
    StDrain,
    StWalk,
    StSettle,
    StWaitB,
    StHold
  } state_e;

  state_e state_q;
  state_e state_d;
  hyd_maint_cmd_t cmd_q;
  logic flush_q;
  logic power_failed_q;
  logic write_through_q;
  logic software_pending_q;
  logic maint_done_q;
  logic flush_done_q;
  logic [PipeStages-1:0] drain_q;
  logic [NumBanks-1:0] walk_seen_q;
  logic [WbSeqWidth-1:0] wb_last_q;
  logic walker_turn_q;
  logic [SlotWidth-1:0] slot_q;
  logic hold_settle_q;
  logic hold_until_release_q;
  logic slot_zero_q;
  logic walk_slot_q;
  logic walk_urgent_q;
  logic wbb_walker_first_q;

  logic software_start;
  logic power_start;
  logic begin_op;
  logic [PipeStages-1:0] stages_busy;
  logic walkers_done;
  logic mshrs_retired;
  logic wb_all_acked;
  logic finish;
  hyd_maint_cmd_t start_cmd;

  // Starts
  assign power_start = power_fail_i && !power_failed_q;
  assign software_start = maint_i.start && !power_failed_q;
  assign begin_op = power_start || software_start;

  always_comb begin
    start_cmd = maint_i;
    start_cmd.start = 1'b0;
    if (power_start || (maint_i.op == MaintFlushAll)) begin
      start_cmd.op = MaintFlushAll;
      start_cmd.scope = ScopeAll;
    end
  end

  // Completion terms
  always_comb begin
    stages_busy = '0;
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      stages_busy |= stage_valid_i[bank];
    end
  end

  assign walkers_done  = &(walk_seen_q | walk_done_i);
  assign mshrs_retired = !marked_any_i && !(flush_q && written_any_i);

  // B of the last write-back queued at the snapshot: one AWID per slice, so the
  // responses come in order and a modular difference of at most 80 suffices.
  logic [WbSeqWidth-1:0] wb_outstanding;
  assign wb_outstanding = wb_last_q - wb_acked_i;
  assign wb_all_acked = (wb_outstanding == '0) || wb_outstanding[WbSeqWidth-1];
  assign finish = (state_q == StWaitB) && wb_all_acked;

  // Sequence
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      StIdle:  state_d = StIdle;
      StMark:  state_d = StDrain;
      StDrain: begin
        if ((drain_q == '0) && init_done_i) begin
          state_d = StWalk;
        end
      end
      StWalk: begin
        if (walkers_done) begin
          state_d = StSettle;
        end
      end
      StSettle: begin
        if (mshrs_retired) begin
          state_d = StWaitB;
        end
      end
      StWaitB: begin
        if (wb_all_acked) begin
          state_d = flush_q ? StHold : StIdle;
        end
      end
      StHold: begin
        if (flush_release_i) begin
          state_d = StIdle;
        end
      end
      default: state_d = StIdle;
    endcase
    if (begin_op) begin
      state_d = StMark;
    end
  end

  assign walk_start_o = (state_q == StDrain) && (state_d == StWalk);

  // Next values of the flags that the outputs to the banks are built from
  logic flush_d;
  logic power_failed_d;
  logic walker_turn_d;
  logic [SlotWidth-1:0] slot_d;

  always_comb begin
    flush_d = begin_op ? (start_cmd.op == MaintFlushAll) : flush_q;
    power_failed_d = power_failed_q || power_start;
    walker_turn_d = walker_turn_q;

    // Every second freed write-back entry during a walk
    if (wbb_take_walker_i) begin
      walker_turn_d = 1'b0;
    end else if (wbb_take_other_i) begin
      walker_turn_d = 1'b1;
    end else if (begin_op) begin
      walker_turn_d = 1'b0;
    end
    slot_d = slot_q + 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      cmd_q <= '0;
      flush_q <= 1'b0;
      power_failed_q <= 1'b0;
      write_through_q <= 1'b0;
      software_pending_q <= 1'b0;
      maint_done_q <= 1'b0;
      flush_done_q <= 1'b0;
      drain_q <= '0;
      walk_seen_q <= '0;
      wb_last_q <= '0;
      walker_turn_q <= 1'b0;
      slot_q <= '0;
    end else begin
      state_q <= state_d;
      slot_q <= slot_d;
      flush_q <= flush_d;
      power_failed_q <= power_failed_d;
      walker_turn_q <= walker_turn_d;

      // Operation start and power-fail replacement
      if (begin_op) begin
        cmd_q <= start_cmd;
        write_through_q <= write_through_q || (start_cmd.op == MaintFlushAll);
        flush_done_q <= 1'b0;
      end
      if (software_start) begin
        software_pending_q <= 1'b1;
        maint_done_q <= 1'b0;
      end

      // Pipeline drain
      // We capture the occupancy in the marking cycle, when write-through is
      // already on, and let each captured operation move one stage per cycle
      // until it has passed its last state write.
      if (state_q == StMark) begin
        drain_q <= stages_busy << 1;
      end else begin
        drain_q <= drain_q << 1;
      end

      // Walker passes
      if (walk_start_o) begin
        walk_seen_q <= '0;
      end else if (state_q == StWalk) begin
        walk_seen_q <= walk_seen_q | walk_done_i;
      end

      // Write-back snapshot
      if ((state_q == StSettle) && mshrs_retired) begin
        wb_last_q <= wb_queued_i;
      end

      // Done
      if (finish && !begin_op) begin
        if (software_pending_q) begin
          maint_done_q <= 1'b1;
        end
        software_pending_q <= 1'b0;
        flush_done_q <= flush_q;
        if (!flush_q) begin
          write_through_q <= power_failed_q;
        end
      end
      if ((state_q == StHold) && flush_release_i && !begin_op) begin
        write_through_q <= power_failed_q;
      end
    end
  end

  // Issue controls, registered from their next values so that the banks read
  // them from flops. The flush release and the cap flag come from flops of the
  // slice and pass one gate.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_settle_q <= 1'b0;
      hold_until_release_q <= 1'b0;
      slot_zero_q <= 1'b1;
      walk_slot_q <= 1'b0;
      walk_urgent_q <= 1'b0;
      wbb_walker_first_q <= 1'b0;
    end else begin
      hold_settle_q <= flush_d && (state_d inside {StSettle, StWaitB});
      hold_until_release_q <= flush_d && (state_d == StHold);
      slot_zero_q <= slot_d == '0;
      walk_slot_q <= (slot_d == '0) && (state_d == StWalk);
      walk_urgent_q <= power_failed_d && (state_d == StWalk);
      wbb_walker_first_q <= (state_d == StWalk) && (power_failed_d || walker_turn_d);
    end
  end

  // Outputs
  assign cmd_o = cmd_q;
  assign mark_o = state_q == StMark;
  assign mark_reads_o = cmd_q.op == MaintCleanInv;
  assign write_through_o = write_through_q;
  assign hold_writes_o = hold_settle_q || (hold_until_release_q && !flush_release_i);
  assign walk_slot_o = walk_slot_q || (slot_zero_q && dirty_nonzero_at_cap_i);
  assign walk_urgent_o = walk_urgent_q;
  assign wbb_walker_first_o = wbb_walker_first_q;
  assign busy_o = state_q != StIdle;
  assign maint_done_o = maint_done_q;
  assign flush_done_o = flush_done_q;
  assign power_failed_o = power_failed_q;

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // The registered controls equal their forms on the current state
  assert property (hold_writes_o == (flush_q && ((state_q inside {StSettle, StWaitB}) ||
                                                 ((state_q == StHold) && !flush_release_i))))
  else $error("hyd_maint_ctrl: held writes differ from the state");
  assert property (walk_slot_o == ((slot_q == '0) &&
                                   ((state_q == StWalk) || dirty_nonzero_at_cap_i)))
  else $error("hyd_maint_ctrl: walker slot differs from the state");
  assert property (walk_urgent_q == (power_failed_q && (state_q == StWalk)))
  else $error("hyd_maint_ctrl: urgent walker differs from the state");
  assert property (wbb_walker_first_q == ((state_q == StWalk) && (power_failed_q || walker_turn_q)))
  else $error("hyd_maint_ctrl: walker claim differs from the state");

  // Software starts arrive only while idle
  assert property (maint_i.start && !power_failed_q |-> state_q inside {StIdle, StHold})
  else $error("hyd_maint_ctrl: START while an operation runs");

  // The walkers start only after the pipelines drained
  assert property (walk_start_o |-> drain_q == '0)
  else $error("hyd_maint_ctrl: walkers released before the pipelines drained");

  // Done only after the walkers, the MSHRs and the B of the last write-back
  logic walk_finished_q;
  logic retire_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_finished_q <= 1'b0;
      retire_seen_q   <= 1'b0;
    end else if (begin_op || walk_start_o) begin
      walk_finished_q <= 1'b0;
      retire_seen_q   <= 1'b0;
    end else begin
      if ((state_q == StWalk) && walkers_done) begin
        walk_finished_q <= 1'b1;
      end
      if (walk_finished_q && mshrs_retired) begin
        retire_seen_q <= 1'b1;
      end
    end
  end

  assert property ($rose(maint_done_q) |-> $past(walk_finished_q && retire_seen_q && wb_all_acked))
  else $error("hyd_maint_ctrl: done before the walkers, the MSHRs and the B");
  assert property ($rose(
      flush_done_q
  ) |-> $past(
      walk_finished_q && retire_seen_q && wb_all_acked && flush_q
  ))
  else $error("hyd_maint_ctrl: flush done before the walkers, the MSHRs and the B");

  // Write-through covers every FLUSH_ALL and stays after a power failure
  assert property (busy_o && flush_q && (state_q != StMark) |-> write_through_q)
  else $error("hyd_maint_ctrl: FLUSH_ALL without write-through");
  assert property (power_failed_q |=> write_through_q && power_failed_q)
  else $error("hyd_maint_ctrl: write-through dropped after a power failure");
  assert property (hold_writes_o |-> flush_q)
  else $error("hyd_maint_ctrl: writes held outside FLUSH_ALL");
  assert property (mark_o |-> write_through_q || !flush_q)
  else $error("hyd_maint_ctrl: MSHRs marked before write-through");
`endif

endmodule
