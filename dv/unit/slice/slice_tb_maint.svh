// Partition, throttle, maintenance, power-fail and window event tests of the slice bench

  localparam int unsigned SliceShift = $clog2(Cfg.NumSlices);
  localparam int unsigned FlushBound = 20000;

  longint event_cycles[NumEvents][$];

  // Every cycle: no partition passes its dirty or stash share, and event pulses are recorded
  function automatic void monitor_throttle();
    for (int part = 0; part < NumPartitions; part++) begin
      automatic int dirty_share = int'(tb_if.reg_cfg.part[part].dirty_cap >> SliceShift);
      automatic int stash_share = int'(tb_if.reg_cfg.part[part].stash_limit >> SliceShift);
      if (int'(tb_if.status.count[part].dirty_lines) > dirty_share) begin
        $error("partition %0d holds %0d dirty lines, share %0d", part,
               tb_if.status.count[part].dirty_lines, dirty_share);
        failures++;
      end
      if (int'(tb_if.status.count[part].stash_lines) > stash_share) begin
        $error("partition %0d holds %0d stash lines, share %0d", part,
               tb_if.status.count[part].stash_lines, stash_share);
        failures++;
      end
    end
    for (int id = 0; id < NumEvents; id++) begin
      if (tb_if.events[id]) event_cycles[id].push_back(cycle);
    end
  endfunction

  function automatic void fail_check(string msg);
    $error("%s", msg);
    failures++;
  endfunction

  // START for one cycle; the done levels of the last operation must drop within three cycles
  task automatic start_maint(hyd_maint_op_e op, hyd_maint_scope_e scope = ScopeAll, int part = 0,
                             line_t base = '0, line_t limit = '0);
    @(negedge clk);
    tb_if.reg_cfg.maint.op = op;
    tb_if.reg_cfg.maint.scope = scope;
    tb_if.reg_cfg.maint.part = PartIdWidth'(part);
    tb_if.reg_cfg.maint.range_base = base;
    tb_if.reg_cfg.maint.range_limit = limit;
    tb_if.reg_cfg.maint.start = 1'b1;
    @(negedge clk);
    tb_if.reg_cfg.maint.start = 1'b0;
    repeat (2) @(negedge clk);
    if (tb_if.status.maint_done || tb_if.status.flush_done) begin
      fail_check("done level still high three cycles after START");
    end
  endtask

  task automatic wait_done(bit flush, int limit, output longint at);
    int waited = 0;
    while (flush ? !tb_if.status.flush_done : !tb_if.status.maint_done) begin
      @(negedge clk);
      waited++;
      if (waited > limit) begin
        fail_check($sformatf("%s not reached within %0d cycles", flush ? "flush_done" : "DONE",
                             limit));
        finish_test();
      end
    end
    at = cycle;
  endtask

  // Memory must hold every write acknowledged up to the cut, and may hold later ones
  function automatic void check_memory_at(line_t lines[$], longint cut);
    foreach (lines[k]) begin
      string msg;
      data_t got;
      got = memory.read_data(line_unhash(lines[k], model.bankmap));
      if (!model.check_read(lines[k], -1, cut, cycle + 1, got, msg)) begin
        fail_check($sformatf("memory after the flush: %s", msg));
      end
    end
  endfunction

  function automatic int dirty_count(int part);
    return int'(tb_if.status.count[part].dirty_lines);
  endfunction

  // Random writes and reads on a pool, each line written by one port only
  task automatic queue_traffic(line_t pool[$], int requests, int part = 0);
    for (int n = 0; n < requests; n++) begin
      for (int p = 0; p < NumPorts; p++) begin
        automatic int pick = $urandom_range(pool.size() - 1);
        line_op op;
        if ((pick % NumPorts) == p && ($urandom_range(2) != 0)) begin
          mask_t mask;
          mask = ($urandom_range(2) == 0) ? '1 : {$urandom(), $urandom()};
          op = queue_write(p, pool[pick], mask, random_data());
        end else begin
          op = queue_read(p, pool[pick], -1);
        end
        op.part = part;
      end
    end
  endtask

  function automatic void make_pool(output line_t pool[$], input int first_set, input int sets,
                                    input int per_set);
    pool = {};
    for (int k = 0; k < sets; k++) begin
      for (int t = 0; t < per_set; t++) begin
        pool.push_back(make_line(300 + t, (first_set + 5 * k) % Cfg.SetsPerSlice));
      end
    end
  endfunction

  task automatic idle_hit_check(int port, line_t line);
    line_op op;
    op = queue_write(port, line, '1, random_data());
    wait_op(op);
    wait_idle();
    ports[port].send_pct = 100;
    ports[port].ready_pct = 100;
    op = queue_read(port, line);
    wait_op(op);
    ports[port].ready_pct = 80;
    if (op.done_cycle - op.send_cycle != 5) begin
      fail_check($sformatf("read hit took %0d cycles, expected 5", op.done_cycle - op.send_cycle));
    end
    wait_idle();
  endtask

  // DR-6: caps whose share is zero write every dirtying write through
  task automatic test_caps();
    int caps[4] = '{0, 1, 3, 8 << SliceShift};
    line_t pool[$];
    longint at;
    make_pool(pool, 2, 4, Cfg.NumWays + 2);
    memory.min_latency = 2;
    memory.max_latency = 40;
    foreach (caps[c]) begin
      int share = caps[c] >> SliceShift;
      int write_backs_before;
      tb_if.reg_cfg.part[0].dirty_cap = LineCountWidth'(caps[c]);
      write_backs_before = memory.write_backs;
      queue_traffic(pool, 60);
      wait_idle(60000);
      if (dirty_count(0) > share) begin
        fail_check($sformatf("cap %0d: %0d dirty lines", caps[c], dirty_count(0)));
      end
      if (memory.write_backs == write_backs_before) begin
        fail_check($sformatf("cap %0d: nothing written to memory", caps[c]));
      end
      if (share == 0) begin
        compare_memory(pool);
      end else begin
        start_maint(MaintClean);
        wait_done(0, FlushBound, at);
        wait_idle();
        compare_memory(pool);
      end
      idle_hit_check(c % NumPorts, pool[c]);
      $display("MEASURE slice_caps_cap%0d_write_backs %0d", caps[c],
               memory.write_backs - write_backs_before);
    end
  endtask

  // DR-8 and case 1: FLUSH_ALL with acknowledged partial write misses still waiting for fills
  task automatic test_flush_pending();
    line_t pool[$];
    line_op ops[$];
    line_op late;
    longint at;
    longint start_cycle;
    make_pool(pool, 3, 3, 4);
    // Dirty lines first
    foreach (pool[k]) ops.push_back(queue_write(k % NumPorts, pool[k], '1, random_data()));
    foreach (ops[k]) wait_op(ops[k]);
    wait_idle();
    ops = {};
    memory.min_latency = 150;
    memory.max_latency = 150;
    for (int k = 0; k < 4; k++) begin
      ops.push_back(queue_write(k % NumPorts, make_line(900 + k, 9 + k), 64'h0000_00ff_0000_ff00,
                                random_data()));
      pool.push_back(make_line(900 + k, 9 + k));
    end
    foreach (ops[k]) wait_op(ops[k]);
    start_cycle = cycle;
    start_maint(MaintFlushAll);
    // A write miss during the flush (second review, case 1)
    wait_cycles(30);
    late = queue_write(1, make_line(950, 17), 64'h00f0, random_data());
    pool.push_back(make_line(950, 17));
    wait_done(1, FlushBound, at);
    check_memory_at(pool, at - 1);
    if (dirty_count(0) != 0 && !late.done) begin
      fail_check("dirty lines remain at flush_done");
    end
    $display("MEASURE slice_flush_pending_cycles %0d", at - start_cycle);
    wait_op(late);
    wait_idle();
    // A second FLUSH_ALL drops flush_done first, then ends again
    memory.min_latency = 4;
    memory.max_latency = 40;
    start_maint(MaintFlushAll);
    wait_done(1, FlushBound, at);
    wait_idle();
    compare_memory(pool);
    // After a software flush, writes dirty lines again
    begin
      line_op op;
      op = queue_write(0, pool[0], '1, random_data());
      wait_op(op);
      wait_idle();
      if (dirty_count(0) == 0) fail_check("write after FLUSH_ALL did not dirty its line");
    end
  endtask

  // DR-7: FLUSH_ALL at the cap while every port keeps writing; it must end
  task automatic test_flush_writes();
    line_t pool[$];
    longint at;
    longint start_cycle;
    make_pool(pool, 1, 6, Cfg.NumWays + 1);
    tb_if.reg_cfg.part[0].dirty_cap = LineCountWidth'(6 << SliceShift);
    memory.wb_ready_pct = 60;
    queue_traffic(pool, 40);
    wait_cycles(200);
    queue_traffic(pool, 400);
    wait_cycles(100);
    start_cycle = cycle;
    start_maint(MaintFlushAll);
    wait_done(1, FlushBound, at);
    check_memory_at(pool, at - 1);
    $display("MEASURE slice_flush_writes_cycles %0d", at - start_cycle);
    wait_idle(400000);
    start_maint(MaintFlushAll);
    wait_done(1, FlushBound, at);
    wait_idle();
    compare_memory(pool);
  endtask

  // Case 5: CLEAN_INV of scope all empties a quiet cache, misses in flight included
  task automatic test_clean_inv();
    line_t pool[$];
    line_op ops[$];
    line_op pending_read;
    line_op pending_write;
    longint at;
    make_pool(pool, 4, 3, Cfg.NumWays);
    foreach (pool[k]) begin
      if (k % 2 == 0) ops.push_back(queue_write(k % NumPorts, pool[k], {$urandom(), $urandom()},
                                                random_data()));
      else ops.push_back(queue_read(k % NumPorts, pool[k]));
    end
    foreach (ops[k]) wait_op(ops[k]);
    wait_idle();
    memory.min_latency = 120;
    memory.max_latency = 120;
    pending_write = queue_write(0, make_line(990, 6), 64'h0ff0, random_data());
    pending_read = queue_read(1, make_line(991, 8));
    pool.push_back(make_line(990, 6));
    wait_op(pending_write);
    wait_cycles(10);
    start_maint(MaintCleanInv);
    wait_done(0, FlushBound, at);
    wait_op(pending_read);
    wait_idle();
    if (!tb_if.status.empty) fail_check("CLEAN_INV of scope all left valid lines");
    compare_memory(pool);
  endtask

  // CLEAN of one partition, CLEAN of a range and CLEAN_INV of a range
  task automatic test_clean_scope();
    line_t pool[$];
    line_op ops[$];
    longint at;
    int part1_lines;
    int in_range;
    line_t base;
    line_t limit;
    make_pool(pool, 5, 4, 3);
    foreach (pool[k]) begin
      line_op op;
      op = queue_write(k % NumPorts, pool[k], '1, random_data());
      op.part = k % 2;
      ops.push_back(op);
    end
    foreach (ops[k]) wait_op(ops[k]);
    wait_idle();
    part1_lines = dirty_count(1);
    if (part1_lines == 0 || dirty_count(0) == 0) fail_check("no dirty lines to clean");
    start_maint(MaintClean, ScopePart, 1);
    wait_done(0, FlushBound, at);
    wait_idle();
    if (dirty_count(1) != 0) fail_check("CLEAN of partition 1 left dirty lines");
    if (dirty_count(0) == 0) fail_check("CLEAN of partition 1 cleaned partition 0");
    // Range: the lines of tag 300 and 301 in every set of the pool
    base = line_unhash(make_line(300, 0), model.bankmap);
    limit = line_unhash(make_line(301, Cfg.SetsPerSlice - 1), model.bankmap);
    in_range = 0;
    foreach (pool[k]) begin
      automatic line_t real_line = line_unhash(pool[k], model.bankmap);
      if (real_line >= base && real_line <= limit && (k % 2 == 0)) in_range++;
    end
    begin
      int count_before = dirty_count(0);
      start_maint(MaintClean, ScopeRange, 0, base, limit);
      wait_done(0, FlushBound, at);
      wait_idle();
      if (dirty_count(0) != count_before - in_range) begin
        fail_check($sformatf("CLEAN of a range left %0d dirty lines, expected %0d", dirty_count(0),
                             count_before - in_range));
      end
    end
    begin
      int count_before = int'(tb_if.status.count[0].valid_lines) + int'(tb_if.status.count[1].valid_lines);
      int after;
      int expected = 0;
      foreach (pool[k]) begin
        automatic line_t real_line = line_unhash(pool[k], model.bankmap);
        if (real_line >= base && real_line <= limit) expected++;
      end
      start_maint(MaintCleanInv, ScopeRange, 0, base, limit);
      wait_done(0, FlushBound, at);
      wait_idle();
      after = int'(tb_if.status.count[0].valid_lines) + int'(tb_if.status.count[1].valid_lines);
      if (after != count_before - expected) begin
        fail_check($sformatf("CLEAN_INV of a range left %0d lines, expected %0d", after,
                             count_before - expected));
      end
    end
    start_maint(MaintClean);
    wait_done(0, FlushBound, at);
    wait_idle();
    if (dirty_count(0) != 0 || dirty_count(1) != 0) fail_check("CLEAN of scope all left dirty lines");
    compare_memory(pool);
  endtask

  // Power failure during a software CLEAN: FLUSH_ALL replaces it, then write-through until reset
  task automatic test_power_fail();
    line_t pool[$];
    line_op ops[$];
    longint at;
    make_pool(pool, 6, 6, Cfg.NumWays);
    foreach (pool[k]) ops.push_back(queue_write(k % NumPorts, pool[k], '1, random_data()));
    foreach (ops[k]) wait_op(ops[k]);
    wait_idle();
    memory.min_latency = 60;
    memory.max_latency = 60;
    start_maint(MaintClean);
    wait_cycles(20);
    queue_traffic(pool, 30);
    @(negedge clk);
    tb_if.power_fail = 1'b1;
    wait_done(1, FlushBound, at);
    if (!tb_if.status.maint_done) begin
      wait_cycles(2);
      if (!tb_if.status.maint_done) fail_check("the replaced CLEAN was not reported done");
    end
    check_memory_at(pool, at - 1);
    wait_idle(100000);
    if (dirty_count(0) != 0) fail_check("a line turned dirty after the power failure");
    compare_memory(pool);
    begin
      line_op op;
      op = queue_write(0, pool[1], 64'h00ff, random_data());
      wait_op(op);
      wait_idle();
      if (dirty_count(0) != 0) fail_check("write after the power failure dirtied a line");
      compare_memory(pool);
    end
  endtask

  function automatic int pulses(int id, longint after);
    int count = 0;
    for (int k = 0; k < event_cycles[id].size(); k++) if (event_cycles[id][k] > after) count++;
    return count;
  endfunction

  // Window events: hit, full and partial miss, fill error, uncached partition, tagged write
  task automatic test_events();
    line_op op;
    line_op rd;
    longint mark;
    line_t line;
    data_t data;
    data_t expected;
    memory.min_latency = 30;
    memory.max_latency = 30;

    // Full-line miss installs without a fill; the event follows the install
    line = make_line(1200, 12);
    mark = cycle;
    op = queue_write(0, line, '1, random_data());
    op.window = 1;
    op.event_id = 5;
    op.part = 0;
    wait_op(op);
    wait_cycles(20);
    if (pulses(5, mark) != 1) fail_check("full-line window write: no single event");
    if (event_cycles[5][$] < op.done_cycle) fail_check("event before the acknowledge");
    wait_idle();

    // Partial miss: the event follows the fill and install
    line = make_line(1201, 14);
    mark = cycle;
    data = random_data();
    op = queue_write(1, line, 64'h0000_ffff, data);
    op.window = 1;
    op.event_id = 7;
    wait_op(op);
    if (pulses(7, mark) != 0) fail_check("partial window miss: event before the fill");
    while (pulses(7, mark) == 0 && cycle < mark + 400) @(negedge clk);
    if (pulses(7, mark) != 1) fail_check("partial window miss: no event after the fill");
    rd = queue_read(2, line);
    wait_op(rd);
    expected = initial_data(line);
    for (int b = 0; b < 16; b++) expected[b*8+:8] = data[b*8+:8];
    if (rd.got !== expected) fail_check("read after the event misses the written bytes");
    if (memory.fills == 0) fail_check("no fill seen");
    wait_idle();

    // Hit on the same line, event once the line is written
    mark = cycle;
    op = queue_write(2, line, 64'hff00_0000_0000_0000, random_data());
    op.window = 1;
    op.event_id = 7;
    wait_op(op);
    wait_cycles(10);
    if (pulses(7, mark) != 1) fail_check("window write hit: no single event");

    // Tagged write: no event
    mark = cycle;
    op = queue_write(3, line, 64'h00ff, random_data());
    wait_op(op);
    wait_cycles(10);
    if (pulses(7, mark) != 0) fail_check("tagged window write gave an event");
    wait_idle();

    // Fill error: the event follows the B of the partial-strobe write
    line = make_line(1202, 16);
    memory.err_fills[line_unhash(line, model.bankmap)] = 1;
    mark = cycle;
    data = random_data();
    op = queue_write(0, line, 64'h00ff_0000, data);
    op.window = 1;
    op.event_id = 9;
    wait_op(op);
    while (pulses(9, mark) == 0 && cycle < mark + 600) begin
      @(negedge clk);
    end
    if (pulses(9, mark) != 1) fail_check("fill error: no event");
    begin
      data_t stored;
      stored = memory.read_data(line_unhash(line, model.bankmap));
      for (int b = 16; b < 24; b++) begin
        if (stored[b*8+:8] !== data[b*8+:8]) begin
          fail_check("fill error: event before the written bytes reached memory");
          break;
        end
      end
    end
    wait_idle();

    // Uncached partition: the event follows the B of the full-line write
    tb_if.reg_cfg.part[3].way_mask = '0;
    line = make_line(1203, 18);
    mark = cycle;
    data = random_data();
    op = queue_write(1, line, 64'hffff_0000_0000_0000, data);
    op.window = 1;
    op.event_id = 11;
    op.part = 3;
    wait_op(op);
    while (pulses(11, mark) == 0 && cycle < mark + 600) @(negedge clk);
    if (pulses(11, mark) != 1) fail_check("uncached partition: no event");
    begin
      data_t stored;
      stored = memory.read_data(line_unhash(line, model.bankmap));
      if (stored[LineDataWidth-1-:128] !== data[LineDataWidth-1-:128]) begin
        fail_check("uncached partition: event before the line reached memory");
      end
    end
    wait_idle();
    if (memory.partial_write_backs != 1) begin
      fail_check($sformatf("%0d partial-strobe writes, expected the fill error's one",
                           memory.partial_write_backs));
    end
  endtask

  // Stash ways and the stash share
  task automatic test_stash();
    line_op ops[$];
    int share;
    share = 2;
    tb_if.reg_cfg.part[2].way_mask = '1;
    tb_if.reg_cfg.part[2].stash_mask = 16'h0003;
    tb_if.reg_cfg.part[2].stash_limit = LineCountWidth'(share << SliceShift);
    for (int k = 0; k < 6; k++) begin
      line_op op;
      op = queue_write(k % NumPorts, make_line(1300 + k, 20 + 2 * k), '1, random_data());
      op.window = 1;
      op.part = 2;
      ops.push_back(op);
    end
    foreach (ops[k]) wait_op(ops[k]);
    wait_idle();
    if (int'(tb_if.status.count[2].stash_lines) != share) begin
      fail_check($sformatf("%0d stash lines, expected the share %0d",
                           tb_if.status.count[2].stash_lines, share));
    end
    if (int'(tb_if.status.count[2].valid_lines) != 6) fail_check("stash lines past the share lost");
    // Three stash lines of one set share the two stash ways
    tb_if.reg_cfg.part[3].way_mask = '1;
    tb_if.reg_cfg.part[3].stash_mask = 16'h000c;
    ops = {};
    for (int k = 0; k < 3; k++) begin
      line_op op;
      op = queue_write(k % NumPorts, make_line(1400 + k, 40), '1, random_data());
      op.window = 1;
      op.part = 3;
      ops.push_back(op);
      wait_op(op);
      wait_idle();
    end
    if (int'(tb_if.status.count[3].valid_lines) != 2) begin
      fail_check($sformatf("%0d lines of partition 3 in one set, expected 2 stash ways",
                           tb_if.status.count[3].valid_lines));
    end
    if (int'(tb_if.status.count[3].stash_lines) != 2) fail_check("stash count of partition 3");
  endtask

  // The background cleaner brings a partition below its high watermark
  task automatic test_watermark();
    line_op ops[$];
    int share = 4;
    tb_if.reg_cfg.part[0].high_watermark = LineCountWidth'(share << SliceShift);
    for (int k = 0; k < 12; k++) begin
      ops.push_back(queue_write(k % NumPorts, make_line(1500 + k, 3 * k + 1), '1, random_data()));
    end
    foreach (ops[k]) wait_op(ops[k]);
    wait_idle();
    wait_cycles(200);
    wait_idle();
    if (dirty_count(0) >= share) begin
      fail_check($sformatf("%0d dirty lines at a watermark share of %0d", dirty_count(0), share));
    end
    if (memory.write_backs == 0) fail_check("the cleaner wrote nothing");
    begin
      longint at;
      line_t lines[$];
      start_maint(MaintClean);
      wait_done(0, FlushBound, at);
      wait_idle();
      for (int k = 0; k < 12; k++) lines.push_back(make_line(1500 + k, 3 * k + 1));
      compare_memory(lines);
    end
  endtask

  // DR-16: two written-through copies of a line wait in the buffer, and a miss copies the younger
  task automatic test_youngest_cap();
    line_t line;
    line_op op;
    line_op rd;
    data_t second;
    int set = 22;
    line = make_line(1600, set);
    op = queue_read(0, line);
    wait_op(op);
    wait_idle();
    tb_if.reg_cfg.part[0].dirty_cap = '0;
    memory.wb_hold = 1;
    op = queue_write(1, line, 64'h0000_00ff, random_data());
    wait_op(op);
    second = random_data();
    op = queue_write(1, line, 64'h0000_ffff, second);
    wait_op(op);
    wait_cycles(10);
    // Push the clean line out of its set, then read it again
    for (int t = 0; t < 3 * Cfg.NumWays; t++) void'(queue_read(t % NumPorts, make_line(1700 + t, set)));
    wait_cycles(600);
    rd = queue_read(2, line);
    wait_cycles(200);
    memory.wb_hold = 0;
    wait_op(rd);
    wait_idle();
    begin
      line_t lines[$];
      lines.push_back(line);
      compare_memory(lines);
    end
    if (copies == 0) fail_check("the miss did not copy from the write-back buffer");
  endtask

  // The slice holds dirtying writes after its own flush until the block's flush_done
  task automatic test_flush_hold();
    line_t pool[$];
    line_op ops[$];
    line_op late;
    line_t late_line;
    longint at;
    make_pool(pool, 2, 4, 2);
    foreach (pool[k]) ops.push_back(queue_write(k % NumPorts, pool[k], '1, random_data()));
    foreach (ops[k]) wait_op(ops[k]);
    wait_idle();
    withhold_release = 1;
    start_maint(MaintFlushAll);
    wait_done(1, FlushBound, at);
    late_line = make_line(700, 9);
    late = queue_write(0, late_line, 64'h00ff, random_data());
    pool.push_back(late_line);
    wait_cycles(80);
    if (late.done) fail_check("write acknowledged before the block's flush_done rose");
    if (!tb_if.status.flush_done) fail_check("the slice withdrew its flush done while held");
    withhold_release = 0;
    wait_op(late);
    wait_idle();
    if (dirty_count(0) != 1) fail_check("the write released after the flush did not dirty its line");
    start_maint(MaintFlushAll);
    wait_done(1, FlushBound, at);
    wait_idle();
    compare_memory(pool);
  endtask

  // FLUSH_ALL with two dirty lines in every set: the walker moves between sets without a gap
  task automatic test_walk_rate();
    line_t lines[$];
    line_op ops[$];
    longint at;
    longint start_cycle;
    int took;
    int bound;
    for (int set = 0; set < Cfg.SetsPerSlice; set++) begin
      for (int t = 0; t < 2; t++) lines.push_back(make_line(1800 + t, set));
    end
    foreach (lines[k]) ops.push_back(queue_write(k % NumPorts, lines[k], '1, random_data()));
    foreach (ops[k]) wait_op(ops[k], 50000);
    wait_idle();
    memory.min_latency = 4;
    memory.max_latency = 4;
    memory.wb_ready_pct = 100;
    start_cycle = cycle;
    start_maint(MaintFlushAll);
    wait_done(1, FlushBound, at);
    took = int'(at - start_cycle);
    // Each bank cleans a set of two dirty lines in six cycles: four for the
    // set hazard between them and two to enter the next set
    bound = 3 * lines.size() / 2 + 60;
    $display("MEASURE slice_walk_rate_cycles %0d for %0d lines, bound %0d", took, lines.size(),
             bound);
    if (took > bound) fail_check($sformatf("FLUSH_ALL took %0d cycles, bound %0d", took, bound));
    wait_idle();
    compare_memory(lines);
  endtask

  // A partition at its cap but below its watermark keeps its dirty lines and
  // writes the rest through; only the watermark starts the cleaner
  task automatic test_cap_keep();
    line_t lines[$];
    line_op ops[$];
    longint at;
    int share = 2;
    int write_backs_before;
    tb_if.reg_cfg.part[0].dirty_cap = LineCountWidth'(share << SliceShift);
    write_backs_before = memory.write_backs;
    for (int k = 0; k < 6; k++) begin
      lines.push_back(make_line(1900 + k, 4 * k + 2));
      ops.push_back(queue_write(k % NumPorts, lines[k], '1, random_data()));
      wait_op(ops[k]);
      wait_idle();
    end
    wait_cycles(200);
    wait_idle();
    if (dirty_count(0) != share) begin
      fail_check($sformatf("%0d dirty lines at a cap share of %0d below the watermark",
                           dirty_count(0), share));
    end
    if (memory.write_backs - write_backs_before != 6 - share) begin
      fail_check($sformatf("%0d lines written to memory, expected the %0d written through",
                           memory.write_backs - write_backs_before, 6 - share));
    end
    start_maint(MaintClean);
    wait_done(0, FlushBound, at);
    wait_idle();
    compare_memory(lines);
  endtask

  // Full-line write misses to one bank: the line counts follow the acknowledges closely
  task automatic test_count_lag();
    line_op ops[$];
    longint last_ack;
    int lines;
    lines = 2 * Cfg.NumWays;
    for (int k = 0; k < lines; k++) begin
      ops.push_back(queue_write(k % NumPorts, make_line(1700 + k, (k % 2 == 0) ? 5 : 7), '1,
                                random_data()));
    end
    foreach (ops[k]) wait_op(ops[k]);
    last_ack = 0;
    foreach (ops[k]) if (ops[k].done_cycle > last_ack) last_ack = ops[k].done_cycle;
    while (cycle < last_ack + 12) @(negedge clk);
    if (int'(tb_if.status.count[0].valid_lines) != lines ||
        int'(tb_if.status.count[0].dirty_lines) != lines) begin
      fail_check($sformatf("12 cycles after the last acknowledge: %0d valid and %0d dirty, expected %0d",
                           tb_if.status.count[0].valid_lines, tb_if.status.count[0].dirty_lines,
                           lines));
    end
    wait_idle();
  endtask
