// Maintenance sequencer against the rules of the specification, in an emulated slice
//
// The bench emulates both bank pipelines, the walkers, a file of MSHRs and the
// write-back path with its B responses, and checks each operation as it runs:
// write-through before the marks, the walkers released only after the captured
// pipeline operations, the marks by operation, done only after the walkers, the
// marked MSHRs and the B of every write-back queued by then, held writes after
// the walkers of a FLUSH_ALL, the walker's issue slot and write-back claims, and
// the power-fail replacement of a running operation.
module maint_ctrl_bench
  import hyd_pkg::*;
  import hyd_slice_pkg::*;
  import throttle_tb_pkg::*;
#(
    parameter string Name = "maint_ctrl",
    parameter int Ops = 40
) (
    input  logic clk_i,
    input  logic start_i,
    output logic done_o
);

  localparam int NumBanks = BanksPerSlice;
  localparam int Stages = 4;
  localparam int NumMshrs = 16;
  localparam int OpBound = 4000;

  typedef struct {
    bit live;
    bit written;
    bit marked;
    bit in_scope;
  } mshr_t;

  logic rst_n;
  hyd_maint_cmd_t maint;
  logic power_fail;
  logic init_done;
  logic [NumBanks-1:0][Stages-1:0] stage_valid;
  logic walk_start;
  hyd_maint_cmd_t cmd;
  logic [NumBanks-1:0] walk_done;
  logic mark;
  logic mark_reads;
  logic marked_any;
  logic written_any;
  logic [WbSeqWidth-1:0] wb_queued;
  logic [WbSeqWidth-1:0] wb_acked;
  logic take_walker;
  logic take_other;
  logic dirty_nonzero_at_cap;
  logic write_through;
  logic hold_writes;
  logic walk_slot;
  logic walk_urgent;
  logic walker_first;
  logic busy;
  logic maint_done;
  logic flush_done;
  logic power_failed;

  hyd_maint_ctrl #(
      .PipeStages(Stages)
  ) u_dut (
      .clk_i                 (clk_i),
      .rst_ni                (rst_n),
      .maint_i               (maint),
      .power_fail_i          (power_fail),
      .init_done_i           (init_done),
      .flush_release_i       (flush_done),
      .stage_valid_i         (stage_valid),
      .walk_start_o          (walk_start),
      .cmd_o                 (cmd),
      .walk_done_i           (walk_done),
      .mark_o                (mark),
      .mark_reads_o          (mark_reads),
      .marked_any_i          (marked_any),
      .written_any_i         (written_any),
      .wb_queued_i           (wb_queued),
      .wb_acked_i            (wb_acked),
      .wbb_take_walker_i     (take_walker),
      .wbb_take_other_i      (take_other),
      .dirty_nonzero_at_cap_i(dirty_nonzero_at_cap),
      .write_through_o       (write_through),
      .hold_writes_o         (hold_writes),
      .walk_slot_o           (walk_slot),
      .walk_urgent_o         (walk_urgent),
      .wbb_walker_first_o    (walker_first),
      .busy_o                (busy),
      .maint_done_o          (maint_done),
      .flush_done_o          (flush_done),
      .power_failed_o        (power_failed)
  );

  // Counters of the cap test, which feed the walker's slot in that phase
  hyd_part_cfg_t [NumPartitions-1:0] cap_cfg;
  hyd_count_upd_t [NumBanks-1:0] cap_upd;
  logic [NumBanks-1:0] cap_req;
  logic [NumBanks-1:0][PartIdWidth-1:0] cap_part;
  logic [NumBanks-1:0] cap_grant;
  logic [NumBanks-1:0] cap_stash_grant;
  logic [NumPartitions-1:0] cap_at_cap;
  logic [NumPartitions-1:0] cap_above_high_wm;
  logic [NumPartitions-1:0] cap_stash_full;
  logic cap_nonzero_at_cap;
  hyd_part_count_t [NumPartitions-1:0] cap_counts;
  logic cap_empty;
  bit use_counters;
  logic random_at_cap;

  hyd_part_counters #(
      .Cfg(HydArrayCfg)
  ) u_counters (
      .clk_i                 (clk_i),
      .rst_ni                (rst_n),
      .part_cfg_i            (cap_cfg),
      .write_through_i       (write_through),
      .count_upd_i           (cap_upd),
      .dirty_req_i           (cap_req),
      .dirty_part_i          (cap_part),
      .dirty_grant_o         (cap_grant),
      .dirty_cancel_i        ('0),
      .dirty_cancel_part_i   ('0),
      .stash_req_i           ('0),
      .stash_part_i          ('0),
      .stash_grant_o         (cap_stash_grant),
      .at_cap_o              (cap_at_cap),
      .above_high_wm_o       (cap_above_high_wm),
      .stash_full_o          (cap_stash_full),
      .dirty_nonzero_at_cap_o(cap_nonzero_at_cap),
      .count_o               (cap_counts),
      .empty_o               (cap_empty)
  );

  assign dirty_nonzero_at_cap = use_counters ? cap_nonzero_at_cap : random_at_cap;

  // Emulated slice
  int cycle;
  int errors;
  int stage_s1[NumBanks][Stages];  // S1 cycle of the operation in each stage, -1 if none
  int walker_left[NumBanks];
  bit walker_active[NumBanks];
  mshr_t mshrs[NumMshrs];
  int queued_total;
  int acked_total;
  int ack_due[$];
  bit last_take_other;
  bit wb_traffic;
  int walker_shortest;
  bit start_pending;
  bit power_fail_pending;
  bit init_pending;
  logic [NumBanks-1:0] walk_done_next;

  // The operation under way, as the bench sees it
  bit op_active;
  bit op_flush;
  bit op_software;
  bit op_power;
  int op_begin;
  int mark_cycle;
  int walk_start_cycle;
  int walkers_done_cycle;
  int ready_cycle;
  int ready_queued;
  int acked_prev;
  bit pf_seen;
  int software_ops;
  int flush_ops;
  int slots_seen;
  int walker_claims;
  int holds_seen;
  int power_fail_tests;

  // Slot history for the one-in-four rule
  bit need_history[4];
  bit slot_history[4];

  function automatic void error(string text);
    errors++;
    if (errors <= 20) $display("%s: cycle %0d: %s", Name, cycle, text);
  endfunction

  function automatic bit any_marked();
    foreach (mshrs[index]) if (mshrs[index].live && mshrs[index].marked) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit any_written();
    foreach (mshrs[index]) if (mshrs[index].live && mshrs[index].written) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void env_reset();
    foreach (stage_s1[bank, stage]) stage_s1[bank][stage] = -1;
    foreach (walker_left[bank]) begin
      walker_left[bank]   = 0;
      walker_active[bank] = 0;
    end
    walk_done_next = '0;
    foreach (mshrs[index]) mshrs[index] = '{default: 0};
    queued_total = 0;
    acked_total  = 0;
    acked_prev   = 0;
    ack_due.delete();
    last_take_other = 0;
    op_active = 0;
    pf_seen = 0;
    foreach (need_history[index]) begin
      need_history[index] = 0;
      slot_history[index] = 0;
    end
  endfunction

  // Inputs of this cycle from the emulated slice
  task automatic drive_inputs();
    bit freed;
    maint.start   = start_pending;
    start_pending = 0;
    if (power_fail_pending) power_fail = 1'b1;
    power_fail_pending = 0;
    if (init_pending) init_done = 1'b1;
    walk_done = walk_done_next;
    for (int bank = 0; bank < NumBanks; bank++) begin
      for (int stage = 0; stage < Stages; stage++) begin
        stage_valid[bank][stage] = stage_s1[bank][stage] >= 0;
      end
    end
    marked_any = any_marked();
    written_any = any_written();
    wb_queued = WbSeqWidth'(queued_total);
    wb_acked = WbSeqWidth'(acked_total);

    // A freed write-back entry: the walker takes it when it has first claim
    freed = $urandom_range(0, 99) < 40;
    take_walker = freed && (walker_active[0] || walker_active[1]) && walker_first;
    take_other = freed && !take_walker;
  endtask

  // Checks of this cycle's outputs
  task automatic check_outputs();
    bit walking;
    bit need;
    int slots;

    // Starts of the walkers
    if (walk_start) begin
      if (!op_active) error("walkers started without an operation");
      if (!init_done) error("walkers started before initialization");
      for (int bank = 0; bank < NumBanks; bank++) begin
        for (int stage = 0; stage < Stages; stage++) begin
          if (stage_s1[bank][stage] >= 0 && stage_s1[bank][stage] <= mark_cycle) begin
            error($sformatf(
                  "walkers started with bank %0d's S%0d operation from before the marks",
                  bank,
                  stage + 1
                  ));
          end
        end
      end
      walk_start_cycle = cycle;
      walkers_done_cycle = -1;
      ready_cycle = -1;
    end

    // Marks
    if (mark) begin
      if (!op_active) error("MSHRs marked without an operation");
      if (op_flush && !write_through) error("MSHRs marked before write-through");
      if (mark_reads != (cmd.op == MaintCleanInv)) error("reads marked outside CLEAN_INV");
      mark_cycle = cycle;
    end

    // Command in force
    if (op_active && cycle > op_begin) begin
      if (op_flush && (cmd.op != MaintFlushAll || cmd.scope != ScopeAll)) begin
        error("FLUSH_ALL not in force with scope all");
      end
      if (op_flush && !write_through) error("FLUSH_ALL runs without write-through");
    end
    if (pf_seen && cycle > op_begin && !write_through)
      error("write-through off after a power failure");
    if (pf_seen && !power_failed && cycle > op_begin) error("power failure not shown");

    // Held writes only from the walkers' end of a FLUSH_ALL
    if (hold_writes) begin
      holds_seen++;
      if (!op_active || !op_flush) error("writes held outside FLUSH_ALL");
      else if (walkers_done_cycle < 0 || cycle <= walkers_done_cycle)
        error($sformatf(
              "writes held before the walkers finished (%0d %0d %0d)",
              walkers_done_cycle,
              walk_start_cycle,
              op_begin
              ));
    end else if (op_active && op_flush && walkers_done_cycle >= 0 &&
                 cycle > walkers_done_cycle) begin
      error("writes not held after the walkers of FLUSH_ALL");
    end

    // Guaranteed issue slot, one cycle in four while needed
    walking = op_active && walk_start_cycle >= 0 && cycle > walk_start_cycle + 1 &&
        walker_active[0] && walker_active[1];
    need = walking || dirty_nonzero_at_cap;
    for (int index = 3; index > 0; index--) begin
      need_history[index] = need_history[index-1];
      slot_history[index] = slot_history[index-1];
    end
    need_history[0] = need;
    slot_history[0] = walk_slot;
    if (walk_slot) slots_seen++;
    if (walk_slot && !busy && !dirty_nonzero_at_cap) error("walker slot without a need");
    if (need_history[0] && need_history[1] && need_history[2] && need_history[3]) begin
      slots = 0;
      foreach (slot_history[index]) slots += slot_history[index];
      if (slots != 1) error($sformatf("%0d walker slots in four cycles", slots));
    end

    // Rank and write-back claims of the walker
    if (walk_urgent && !(power_failed && op_active))
      error("walker urgent outside a power-fail flush");
    if (walking && op_power && !walk_urgent) error("power-fail walker not urgent");
    if (walking && op_flush && (walker_active[0] || walker_active[1])) begin
      if (take_walker) walker_claims++;
      if (take_other && op_power) error("freed entry went past the power-fail walker");
      if (take_other && last_take_other && !op_power)
        error("two freed entries in a row went past the walker");
    end
    if (!(walking && op_flush)) last_take_other = 0;
    else if (take_walker || take_other) last_take_other = take_other;
  endtask

  // Rules of an operation's end, seen the cycle after the sequencer finished
  task automatic check_finish(bit maint_rise, bit flush_rise);
    if (!op_active) begin
      error("done without an operation");
      return;
    end
    if (walkers_done_cycle < 0) error("done before the walkers finished");
    if (any_marked()) error("done with a marked MSHR live");
    if (op_flush && any_written()) error("flush done with written bytes in an MSHR");
    if (ready_cycle < 0) error("done before the MSHRs retired");
    else if (acked_prev < ready_queued) begin
      error($sformatf("done with %0d write-backs without B", ready_queued - acked_prev));
    end
    if (maint_rise != op_software)
      error($sformatf("maint_done rise %0b for software %0b", maint_rise, op_software));
    if (flush_rise != op_flush)
      error($sformatf("flush_done rise %0b for flush %0b", flush_rise, op_flush));
    if (op_software) software_ops++;
    if (op_flush) flush_ops++;
    op_active = 0;
  endtask

  // Next cycle of the emulated slice
  task automatic advance_env();
    // Pipelines
    for (int bank = 0; bank < NumBanks; bank++) begin
      for (int stage = Stages - 1; stage > 0; stage--) begin
        stage_s1[bank][stage] = stage_s1[bank][stage-1];
      end
      stage_s1[bank][0] = ($urandom_range(0, 99) < 60) ? cycle + 1 : -1;
    end

    // Walkers
    walk_done_next = '0;
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (walk_start) begin
        walker_active[bank] = 1;
        walker_left[bank]   = $urandom_range(walker_shortest, 150);
      end else if (walker_active[bank]) begin
        walker_left[bank]--;
        if (walker_left[bank] == 0) begin
          walker_active[bank]  = 0;
          walk_done_next[bank] = 1'b1;
        end
      end
    end
    if (op_active && walk_start_cycle >= 0 && walkers_done_cycle < 0 && walk_done_next != '0 &&
        !walker_active[0] && !walker_active[1]) begin
      walkers_done_cycle = cycle + 1;
    end

    // MSHRs: marks, retirements with their write-backs, allocations
    foreach (mshrs[index]) begin
      if (mark && mshrs[index].live && (cmd.scope == ScopeAll || mshrs[index].in_scope) &&
          (mark_reads || mshrs[index].written)) begin
        mshrs[index].marked = 1;
      end
    end
    foreach (mshrs[index]) begin
      if (mshrs[index].live && $urandom_range(0, 99) < 3) begin
        if (mshrs[index].written && (mshrs[index].marked || write_through)) begin
          queued_total++;
          ack_due.push_back(cycle + 1 + $urandom_range(20, 80));
        end
        mshrs[index] = '{default: 0};
      end
    end
    if ($urandom_range(0, 99) < 12) begin
      foreach (mshrs[index]) begin
        if (!mshrs[index].live) begin
          mshrs[index].live = 1;
          mshrs[index].written = !hold_writes && ($urandom_range(0, 1) != 0);
          mshrs[index].in_scope = 1'($urandom_range(0, 1));
          break;
        end
      end
    end

    // Other write-backs and B responses, in order
    if (wb_traffic && $urandom_range(0, 99) < 10) begin
      queued_total++;
      ack_due.push_back(cycle + 1 + $urandom_range(20, 80));
    end
    acked_prev = acked_total;
    if (ack_due.size() != 0 && ack_due[0] <= cycle + 1 && (queued_total - acked_total) > 0) begin
      void'(ack_due.pop_front());
      acked_total++;
    end

    // The point at which the operation's write-backs are known
    if (op_active && walkers_done_cycle >= 0 && walkers_done_cycle <= cycle && ready_cycle < 0 &&
        !marked_any && !(op_flush && written_any)) begin
      ready_cycle  = cycle;
      ready_queued = int'(wb_queued);
      ready_queued = queued_total - ((queued_total - ready_queued) & 'hff);
    end
  endtask

  task automatic step();
    bit maint_was;
    bit flush_was;
    maint_was = maint_done;
    flush_was = flush_done;
    @(posedge clk_i);
    #1;
    cycle++;
    drive_inputs();
    #1;
    if ((maint_done && !maint_was) || (flush_done && !flush_was)) begin
      check_finish(maint_done && !maint_was, flush_done && !flush_was);
    end
    if (op_active && cycle - op_begin > OpBound) begin
      error("operation did not end");
      op_active = 0;
    end
    check_outputs();
    advance_env();
  endtask

  // Operation starts
  task automatic begin_software(hyd_maint_op_e op, hyd_maint_scope_e scope);
    start_pending = 1;
    maint.op = op;
    maint.scope = scope;
    maint.part = PartIdWidth'($urandom_range(0, NumPartitions - 1));
    maint.range_base = LineAddrWidth'($urandom());
    maint.range_limit = maint.range_base + LineAddrWidth'($urandom_range(0, 4096));
    op_active = 1;
    op_flush = op == MaintFlushAll;
    op_software = 1;
    op_power = 0;
    op_begin = cycle + 1;
    mark_cycle = -1;
    walk_start_cycle = -1;
    walkers_done_cycle = -1;
    ready_cycle = -1;
  endtask

  task automatic begin_power_fail();
    power_fail_pending = 1;
    pf_seen = 1;
    op_software = op_active && op_software;
    op_active = 1;
    op_flush = 1;
    op_power = 1;
    op_begin = cycle + 1;
    mark_cycle = -1;
    walk_start_cycle = -1;
    walkers_done_cycle = -1;
    ready_cycle = -1;
    power_fail_tests++;
  endtask

  task automatic wait_idle();
    int waited = 0;
    while (op_active && waited < OpBound + 10) begin
      step();
      waited++;
    end
  endtask

  task automatic apply_reset();
    rst_n = 1'b0;
    power_fail = 1'b0;
    maint = '0;
    start_pending = 0;
    power_fail_pending = 0;
    env_reset();
    repeat (2) @(posedge clk_i);
    #1 rst_n = 1'b1;
  endtask

  // Caps 0, 1 and 3 leave the walker without a slot; a share reached with
  // dirty lines gives it one.
  task automatic cap_slot_test();
    int slots_before;
    int slots_capped;
    use_counters = 1;
    cap_cfg = '0;
    cap_cfg[1].dirty_cap = 0;
    cap_cfg[2].dirty_cap = 1;
    cap_cfg[3].dirty_cap = 3;
    cap_cfg[4].dirty_cap = 8;
    for (int part = 0; part < NumPartitions; part++) begin
      cap_cfg[part].high_watermark = '1;
      cap_cfg[part].way_mask = '1;
    end
    slots_before = slots_seen;
    for (int round = 0; round < 200; round++) begin
      cap_req = 2'b11;
      cap_part[0] = PartIdWidth'(1 + round % 3);
      cap_part[1] = PartIdWidth'(1 + (round + 1) % 3);
      step();
      if (cap_grant != '0) error("dirty grant at a zero share");
    end
    if (slots_seen != slots_before) error("walker slot with caps 0, 1 and 3 and no dirty line");

    // Partition 4 fills its share of two lines
    cap_part[0] = PartIdWidth'(4);
    cap_part[1] = PartIdWidth'(4);
    cap_req = 2'b11;
    #1;
    if (cap_grant != 2'b11) error("share of two not granted to both banks");
    cap_upd = '0;
    cap_upd[0].dirty_inc = 1'b1;
    cap_upd[0].dirty_part = PartIdWidth'(4);
    cap_upd[1].dirty_inc = 1'b1;
    cap_upd[1].dirty_part = PartIdWidth'(4);
    step();
    cap_req = '0;
    cap_upd = '0;
    slots_capped = slots_seen;
    repeat (40) step();
    if (slots_seen - slots_capped < 9) error("no walker slot with a partition at its cap");

    // The walker cleans one line and the slot goes
    cap_upd[0].remove = 1'b1;
    cap_upd[0].remove_part = PartIdWidth'(4);
    cap_upd[0].remove_dirty = 1'b1;
    cap_upd[0].add = 1'b1;
    cap_upd[0].add_part = PartIdWidth'(4);
    step();
    cap_upd = '0;
    repeat (3) step();
    slots_capped = slots_seen;
    repeat (40) step();
    if (slots_seen != slots_capped) error("walker slot after the partition left its cap");
    use_counters = 0;
  endtask

  initial begin
    string note;
    errors = 0;
    cycle = 0;
    done_o = 1'b0;
    rst_n = 1'b0;
    maint = '0;
    power_fail = 1'b0;
    init_done = 1'b0;
    init_pending = 0;
    start_pending = 0;
    power_fail_pending = 0;
    random_at_cap = 1'b0;
    use_counters = 0;
    wb_traffic = 1;
    walker_shortest = 3;
    cap_cfg = '0;
    cap_upd = '0;
    cap_req = '0;
    cap_part = '0;
    walk_done = '0;
    walk_done_next = '0;
    take_walker = 1'b0;
    take_other = 1'b0;
    software_ops = 0;
    flush_ops = 0;
    slots_seen = 0;
    walker_claims = 0;
    holds_seen = 0;
    power_fail_tests = 0;
    walk_start_cycle = -1;
    env_reset();
    wait (start_i);
    repeat (2) @(posedge clk_i);
    #1 rst_n = 1'b1;

    // A start during initialization waits for it
    step();
    begin_software(MaintClean, ScopeAll);
    repeat (60) step();
    init_pending = 1;
    wait_idle();

    // Random operations under traffic
    for (int op = 0; op < Ops; op++) begin
      automatic int kind = $urandom_range(0, 2);
      repeat ($urandom_range(1, 40)) step();
      random_at_cap = $urandom_range(0, 3) == 0;
      begin_software(hyd_maint_op_e'(kind), hyd_maint_scope_e'($urandom_range(0, 2)));
      wait_idle();
    end
    random_at_cap = 1'b0;

    // Reset in the middle of an operation, then an access right after it
    begin_software(MaintFlushAll, ScopeAll);
    repeat (30) step();
    apply_reset();
    step();
    if (busy || write_through || maint_done || flush_done || power_failed) begin
      error("state survived a reset");
    end
    begin_software(MaintCleanInv, ScopePart);
    wait_idle();

    // The walker's slot with caps 0, 1 and 3
    repeat (10) step();
    cap_slot_test();

    // Power failure during a software CLEAN_INV, then write-through until reset
    walker_shortest = 60;
    begin_software(MaintCleanInv, ScopeRange);
    for (
        int waited = 0; waited < OpBound && !(walker_active[0] && walker_active[1]); waited++
    ) begin
      step();
    end
    if (!op_active) error("CLEAN_INV ended before the power failure");
    repeat (20) step();
    begin_power_fail();
    wait_idle();
    repeat (300) step();
    if (!write_through || !power_failed) error("write-through ended after the power-fail flush");

    // Power failure while idle after reset
    apply_reset();
    repeat (20) step();
    begin_power_fail();
    wait_idle();
    repeat (50) step();

    if (software_ops < Ops || power_fail_tests != 2 || walker_claims == 0 || holds_seen == 0) begin
      error($sformatf(
            "coverage: %0d operations, %0d power failures, %0d claims, %0d held cycles",
            software_ops,
            power_fail_tests,
            walker_claims,
            holds_seen
            ));
    end
    note = $sformatf(
        "(%0d software operations, %0d flushes, %0d power failures,",
        software_ops,
        flush_ops,
        power_fail_tests
    );
    note = {note, $sformatf(" %0d walker slots, %0d walker claims)", slots_seen, walker_claims)};
    tb_results::report(Name, errors, note);
    rst_n  = 1'b0;
    done_o = 1'b1;
  end

endmodule
