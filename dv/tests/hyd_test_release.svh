// Release audit tests: rules of the specification that no earlier test checked at the top

// The driver's calls in order: bank map, partition, window, CLEAN_INV by partition, FLUSH_ALL
class hyd_test_rel_driver_calls extends hyd_test_regs_base;
  function new(hyd_env e);
    super.new(e);
  endfunction

  task body();
    addr_t lines[$];
    addr_t extra[$];
    hyd_axi_txn list[$];
    longint access_cycle;
    longint done_cycle;
    int unsigned sets;
    int unsigned in_memory;
    bit [31:0] value;
    wait_ready();
    start_monitors();
    start_ready_watch();
    wr(OffIrqEnable, 32'h1e03);

    // hyd_bankmap(bits = {13, 14, 16, 17}) on the empty cache
    bankmap_write(32'h9190_8e8d, 0, access_cycle, done_cycle);
    expect_reg(OffBankmap, 32'h9190_8e8d, '1, "BANKMAP after hyd_bankmap:");
    tb_bankmap = map_of(32'h9190_8e8d);

    // hyd_part(3, ...) and hyd_cqwin(5, ...)
    set_part(3, 16'h00f0, 16'h0030, 512);
    set_window(5, CqBase, 12, 3, 5);

    // Queue zeroed, then completions polled after their pulses
    for (int i = 0; i < 64; i++) list.push_back(wr_line(i % NumReq, CqBase + 64 * i, 0, 1));
    wait_all(list);
    quiesce();
    list.delete();
    for (int i = 0; i < 8; i++) begin
      hyd_axi_txn w;
      hyd_axi_txn r;
      int unsigned seen;
      longint start;
      seen  = event_cycles[5].size();
      w     = wr_bytes(0, CqBase + 64 * (3 * i) + 16 * (i % 4), 16);
      start = tb_cycle;
      while (event_cycles[5].size() == seen && tb_cycle - start < 2000) env.wait_cycles(1);
      if (event_cycles[5].size() == seen) begin
        tb_error($sformatf("completion %0d gave no pulse of event 5", i));
        continue;
      end
      r = rd_line(1 % NumReq, CqBase + 64 * (3 * i));
      env.wait_txn(r);
      env.wait_txn(w);
      if (!was_hit(r)) tb_error($sformatf("poll of completion %0d missed", i));
    end
    expect_counts("after the queue was zeroed", 3, 64, 64, 64);

    // Ordinary lines of partition 3 (ways 6 and 7) well past its cap share
    sets = pm.share(512) / 2 + 16;
    for (int unsigned set = 0; set < sets; set++)
      for (int s = 0; s < NumSlices; s++)
        for (int tag = 1; tag <= 2; tag++) lines.push_back(addr_of(s, 64 + set, tag));
    write_lines(lines, part_user(3));
    quiesce();
    expect_reg(OffCntDirty + CntStride * 3, 512, '1, "CNT_DIRTY 3 at its cap:");
    check_caps("partition 3 at its cap", 1, 4);

    // Lines beyond the share were written through
    in_memory = 0;
    foreach (lines[i]) if (memory_matches(line_of(lines[i]))) in_memory++;
    if (in_memory != lines.size() - (512 - 64))
      tb_error($sformatf(
               "%0d of %0d lines of partition 3 are in memory, %0d written through expected",
               in_memory,
               lines.size(),
               lines.size() - (512 - 64)
               ));

    // hyd_maint(CLEAN_INV, part = 3)
    wr(OffIrqStatus, 32'h7);
    maint(OpCleanInv, ScopePartition, 3);
    quiesce();
    expect_counts("after CLEAN_INV of partition 3", 3, 0, 0, 0);
    foreach (lines[i])
      if (!memory_matches(line_of(lines[i])))
        tb_error($sformatf("line %010h of partition 3 not in memory after CLEAN_INV", lines[i]));
    for (int i = 0; i < 64; i++)
      if (!memory_matches(line_of(CqBase + 64 * i)))
        tb_error($sformatf("queue line %010h not in memory after CLEAN_INV", CqBase + 64 * i));
    expect_reg(OffIrqStatus, 32'h1, 32'h7, "IRQ_STATUS after CLEAN_INV:");
    env.wait_cycles(3);
    if (env.ctrl.irq !== 1'b1) tb_error("irq_o low with MAINT_DONE set and enabled");
    wr(OffIrqStatus, 32'h1);
    env.wait_cycles(3);
    if (env.ctrl.irq !== 1'b0) tb_error("irq_o high after MAINT_DONE was cleared");

    // hyd_maint(FLUSH_ALL), then wait for flush_done
    dirty_lines(32, 0, 40, extra);
    write_lines(extra);
    quiesce();
    maint(OpFlushAll);
    quiesce();
    expect_reg(OffMaintStatus, 32'h6, 32'hf, "MAINT_STATUS after FLUSH_ALL:");
    expect_reg(OffIrqStatus, 32'h3, 32'h7, "IRQ_STATUS after FLUSH_ALL:");
    expect_reg(OffCntDirty, 0, '1, "CNT_DIRTY 0 after FLUSH_ALL:");
    if (env.ctrl.flush_done !== 1'b1) tb_error("flush_done_o low after FLUSH_ALL");
    if (env.ctrl.irq !== 1'b1) tb_error("irq_o low with FLUSH_DONE set and enabled");
    wr(OffIrqStatus, 32'h3);
    env.wait_cycles(3);
    if (env.ctrl.irq !== 1'b0) tb_error("irq_o high after IRQ_STATUS was cleared");

    // hyd_bankmap again on the full cache: refused, the old hash stays
    bankmap_write(32'h0, 1, access_cycle, done_cycle);
    rd(OffBankmap, value);
    if (value != 32'h9190_8e8d) tb_error($sformatf("BANKMAP %08h after a refused write", value));
    random_traffic(1000, 25);
    finish_checks();
  endtask
endclass

// A write-through miss is installed only in a clean or invalid allowed way
class hyd_test_rel_cap_allowed_ways extends hyd_test_ext;
  function new(hyd_env e);
    super.new(e);
  endfunction

  task body();
    hyd_axi_txn list[$];
    hyd_axi_txn reads[$];
    addr_t through[$];
    addr_t installed[$];
    addr_t kept[$];
    env.set_latency(40);
    wait_ready();
    start_monitors();

    // Partition 5 fills ways 0 and 1, partition 4 shares them with a cap of zero
    set_part(5, 16'h0003);
    set_part(4, 16'h0003, 0, 0);
    for (int s = 0; s < NumSlices; s++) begin
      list.push_back(wr_line(s % NumReq, addr_of(s, 300 + s, 1), part_user(5), 0, 0));
      list.push_back(wr_line((s + 1) % NumReq, addr_of(s, 300 + s, 2), part_user(5), 0, 0));
      list.push_back(wr_line(s % NumReq, addr_of(s, 340 + s, 1), part_user(5), 0, 0));
      list.push_back(rd_line((s + 1) % NumReq, addr_of(s, 340 + s, 2), part_user(5), 1, 0));
      list.push_back(wr_line(s % NumReq, addr_of(s, 380 + s, 1), part_user(5), 0, 0));
      list.push_back(wr_line((s + 1) % NumReq, addr_of(s, 380 + s, 2), part_user(5), 0, 0));
      kept.push_back(addr_of(s, 300 + s, 1));
      kept.push_back(addr_of(s, 340 + s, 1));
    end
    wait_all(list);
    quiesce();
    expect_counts("partition 5 set up", 5, 6 * NumSlices, 5 * NumSlices);
    list.delete();

    // Full-line and partial misses into two dirty ways, and a full-line miss with one clean way
    for (int s = 0; s < NumSlices; s++) begin
      list.push_back(wr_line((s + 2) % NumReq, addr_of(s, 300 + s, 3), part_user(4), 0, 0));
      list.push_back(wr_line((s + 2) % NumReq, addr_of(s, 340 + s, 3), part_user(4), 0, 0));
      list.push_back(wr_bytes((s + 3) % NumReq, addr_of(s, 380 + s, 3) + 40, 16, part_user(4), 0));
      through.push_back(addr_of(s, 300 + s, 3));
      through.push_back(addr_of(s, 380 + s, 3));
      installed.push_back(addr_of(s, 340 + s, 3));
    end
    wait_all(list);
    quiesce();
    expect_counts("after the write-through misses", 4, NumSlices, 0);
    expect_counts("after the write-through misses", 5, 5 * NumSlices, 5 * NumSlices);
    foreach (through[i])
      if (!memory_matches(line_of(through[i])))
        tb_error($sformatf("write-through line %010h not in memory", through[i]));
    foreach (installed[i])
      if (!memory_matches(line_of(installed[i])))
        tb_error($sformatf("write-through line %010h not in memory", installed[i]));

    // Uncached reads hit only lines that are installed
    foreach (through[i]) reads.push_back(rd_line(i % NumReq, through[i], part_user(6), 1, 0));
    wait_all(reads);
    foreach (reads[i])
      if (was_hit(reads[i]))
        tb_error($sformatf("line %010h hit although every allowed way held a dirty line", through[i]
                 ));
    reads.delete();
    foreach (installed[i]) reads.push_back(rd_line(i % NumReq, installed[i], part_user(6), 1, 0));
    foreach (kept[i]) reads.push_back(rd_line(i % NumReq, kept[i], part_user(6), 1, 0));
    wait_all(reads);
    foreach (reads[i])
      if (!was_hit(reads[i])) tb_error($sformatf("line %010h missed", reads[i].addr));
    quiesce();
    expect_counts("after the reads", 4, NumSlices, 0);
    expect_counts("after the reads", 5, 5 * NumSlices, 5 * NumSlices);
    finish_checks();
  endtask
endclass

// A disabled or moved window leaves its lines' owner and stash flag; counters follow the request
class hyd_test_rel_window_change extends hyd_test_stash_base;
  function new(hyd_env e);
    super.new(e);
  endfunction

  task body();
    addr_t lines[$];
    hyd_axi_txn list[$];
    int unsigned n;
    int unsigned pulses;
    longint pulse;
    wait_ready();
    start_monitors();
    set_part(3, 16'h00f0, 16'h0030);
    set_window(5, CqBase, 12, 3, 5);
    for (int s = 0; s < NumSlices; s++)
      for (int k = 0; k < 4; k++) lines.push_back(window_line(CqBase, s, k));
    n = lines.size();
    foreach (lines[i]) list.push_back(wr_line(i % NumReq, lines[i], 0, 1));
    wait_all(list);
    quiesce();
    maint(OpClean);
    quiesce();
    expect_counts("queue lines installed and cleaned", 3, n, 0, n);

    // Window disabled
    set_window(5, CqBase, 12, 3, 5, 0);
    expect_counts("after the window was disabled", 3, n, 0, n);
    for (int p = 0; p < 4; p++) begin
      wr(OffCntReadHit + CntStride * p, 0);
      wr(OffCntReadMiss + CntStride * p, 0);
    end
    list.delete();
    foreach (lines[i]) list.push_back(rd_line(0, lines[i]));
    wait_all(list);
    foreach (list[i]) if (!was_hit(list[i])) tb_error($sformatf("line %010h missed", lines[i]));
    expect_reg(OffCntReadHit, n, '1, "CNT_READ_HIT 0 after untagged reads of partition 3 lines:");
    expect_reg(OffCntReadHit + CntStride * 3, 0, '1, "CNT_READ_HIT 3:");
    expect_reg(OffCntReadMiss, 0, '1, "CNT_READ_MISS 0:");

    // Writes to the old lines dirty them for their owner and pulse nothing
    pulses = event_cycles[5].size();
    list.delete();
    foreach (lines[i]) list.push_back(wr_bytes((i + 1) % NumReq, lines[i] + 16, 16));
    wait_all(list);
    quiesce();
    env.wait_cycles(100);
    if (event_cycles[5].size() != pulses)
      tb_error($sformatf(
               "%0d pulses of event 5 from writes after the window was disabled",
               event_cycles[5].size() - pulses
               ));
    expect_counts("after writes to the old lines", 3, n, n, n);
    expect_counts("after writes to the old lines", 0, 0, 0, 0);
    check_caps("window disabled", 1, 4);

    // Window enabled again one page up
    set_window(5, CqBase + 40'h1000, 12, 3, 5);
    expect_counts("after the window moved", 3, n, n, n);
    list.delete();
    foreach (lines[i]) list.push_back(wr_bytes(i % NumReq, lines[i] + 32, 8));
    wait_all(list);
    quiesce();
    env.wait_cycles(100);
    if (event_cycles[5].size() != pulses)
      tb_error("a write outside the moved window pulsed its event");
    list.delete();
    list.push_back(wr_line(0, CqBase + 40'h1040));
    wait_pulse(5, pulses, 2000, pulse);
    if (pulse < 0) tb_error("no pulse from a write into the moved window");
    wait_all(list);
    quiesce();
    expect_counts("after a write into the moved window", 3, n + 1, n + 1, n + 1);
    check_caps("window moved", 1, 4);
    finish_checks();
  endtask
endclass

// ERR_COUNT 0 counts a dirty eviction and a clean of a corrected line, and memory gets good data
class hyd_test_rel_err_count_evict extends hyd_test_err_base;
  function new(hyd_env e);
    super.new(e);
  endfunction

  task body();
    int unsigned slices[$];
    wait_ready();
    start_monitors();
    slices.push_back(0);
    if (NumSlices > 1) slices.push_back(NumSlices - 1);
    foreach (slices[i]) begin
      int unsigned s;
      addr_t x;
      addr_t y;
      hyd_axi_txn t;
      s = slices[i];
      x = addr_of(s, 420 + s, 3);
      y = addr_of(s, 460 + s, 3);

      // Read three times, then evicted dirty: four
      clear_errors();
      wr(OffErrInject, s);
      t = wr_line(0, x);
      env.wait_txn(t);
      quiesce();
      for (int k = 0; k < 3; k++) begin
        t = rd_line(k % NumReq, x);
        env.wait_txn(t);
      end
      expect_reg(OffErrCount, 3, '1, "ERR_COUNT 0 after three reads:");
      evict_set_lines(s, set_of(x), 100);
      quiesce();
      expect_reg(OffErrCount, 4, '1, "ERR_COUNT 0 after the dirty eviction:");
      expect_reg(OffErrCount + 4, 0, '1, "ERR_COUNT 1:");
      if (!memory_matches(line_of(x)))
        tb_error($sformatf("memory holds %010h with its flipped bit after the eviction", x));
      t = rd_line(1 % NumReq, x);
      env.wait_txn(t);
      if (was_hit(t)) tb_error($sformatf("line %010h was not evicted", x));
      quiesce();
      expect_reg(OffErrCount, 4, '1, "ERR_COUNT 0 after the refetch:");

      // A clean of the line reads it once
      clear_errors();
      wr(OffErrInject, s);
      t = wr_line(0, y);
      env.wait_txn(t);
      quiesce();
      maint(OpClean, ScopeAddrRange, 0, y, y);
      quiesce();
      expect_reg(OffErrCount, 1, '1, "ERR_COUNT 0 after CLEAN:");
      if (!memory_matches(line_of(y)))
        tb_error($sformatf("memory holds %010h with its flipped bit after CLEAN", y));
      t = rd_line(2 % NumReq, y);
      env.wait_txn(t);
      expect_reg(OffErrCount, 2, '1, "ERR_COUNT 0 after a read of the cleaned line:");
    end
    clear_errors();
    finish_checks();
  endtask
endclass

// Reset during a power-fail flush under traffic, with an access in the first cycle after it
class hyd_test_rel_power_fail_reset extends hyd_test_flush_base;
  function new(hyd_env e);
    super.new(e);
  endfunction

  function longint memory_writes();
    longint n;
    n = 0;
    foreach (env.mem[m]) n += env.mem[m].aw_count;
    return n;
  endfunction

  task body();
    addr_t lines[$];
    hyd_axi_txn first_rd[NumReq];
    hyd_axi_txn first_wr[NumReq];
    hyd_axi_txn list[$];
    longint writes_before;
    longint start;
    longint took;
    env.set_latency(60);
    wait_ready();
    start_monitors();
    dirty_lines(256, 0, 1, lines);
    write_lines(lines);
    quiesce();

    // Power fails under traffic and reset comes before the flush ends
    start_stream(0, 20, 4);
    env.wait_cycles(200);
    @(negedge env.ctrl.clk_i);
    #(0.3);
    env.ctrl.power_fail = 1'b1;
    env.wait_cycles($urandom_range(400, 60));
    if (env.ctrl.flush_done === 1'b1) tb_info("the power-fail flush ended before the reset");
    stream_on = 0;
    env.wait_cycles(2);
    tb_info($sformatf("reset with %0d transfers open", env.open_count()));
    fork
      env.reset(10);
    join_none
    env.wait_cycles(2);
    env.ctrl.power_fail = 1'b0;
    pm.reset();
    for (int p = 0; p < NumReq; p++) begin
      first_rd[p] = new();
      first_rd[p].make_line(0, lines[p]);
      env.req[p].push_front(first_rd[p]);
      first_wr[p] = new();
      first_wr[p].make_line(1, addr_of(p % NumSlices, 900 + p, 60));
      env.req[p].push_front(first_wr[p]);
      pm.access(p, first_rd[p].addr, 0, 0);
      pm.access(p, first_wr[p].addr, 0, 1);
    end
    while (env.ctrl.rst_n !== 1'b1) env.wait_cycles(1);
    writes_before = memory_writes();
    for (int p = 0; p < NumReq; p++) begin
      env.wait_txn(first_rd[p]);
      env.wait_txn(first_wr[p]);
      if (first_rd[p].t_ax != env.req[p].first_accept || first_wr[p].t_ax != env.req[p].first_accept)
        tb_error($sformatf(
                 "port %0d: first read in cycle %0d, first write in %0d, port accepted from %0d",
                 p,
                 first_rd[p].t_ax,
                 first_wr[p].t_ax,
                 env.req[p].first_accept
                 ));
      if (!env.dram.line_was_fetched(first_rd[p].first_line(), first_rd[p].t_ax))
        tb_error($sformatf("port %0d: the first read after reset did not miss", p));
    end
    quiesce();
    env.wait_cycles(200);

    // Nothing of the discarded lines is written back, and the power failure is forgotten
    if (memory_writes() != writes_before)
      tb_error($sformatf(
               "%0d memory writes after reset with only write misses since",
               memory_writes() - writes_before
               ));
    if (env.ctrl.flush_done !== 1'b0) tb_error("flush_done_o high after reset");
    expect_reg(OffMaintStatus, 0, '1, "MAINT_STATUS after reset:");
    expect_reg(OffIrqStatus, 0, '1, "IRQ_STATUS after reset:");
    check_caps("writes after reset", 1, 1);

    // Software operations work again, and lines turn dirty after the flush
    flush_and_wait(start, took, 20000);
    wait_maint_done();
    pm.maint_done(OpFlushAll, 0, 0, 0, 0);
    expect_reg(OffMaintStatus, 32'h6, 32'hf, "MAINT_STATUS after FLUSH_ALL:");
    for (int k = 0; k < 2 * NumReq; k++)
      list.push_back(wr_line(k % NumReq, addr_of(k % NumSlices, 950 + k, 61)));
    wait_all(list);
    quiesce();
    check_caps("writes after FLUSH_ALL", 1, 1);
    random_traffic(800, 30);
    finish_checks();
  endtask
endclass

// Register access timing, a bank map refused without a drain, and maintenance registers
// while an operation runs
class hyd_test_rel_apb_rules extends hyd_test_regs_base;
  function new(hyd_env e);
    super.new(e);
  endfunction

  // An access whose setup cycle falls while the reset release passes the
  // synchronizer may take up to extra_waits more wait states
  task timed(bit write, bit [11:0] addr, bit [31:0] wdata, bit expect_err, string what,
             output bit [31:0] rdata, input int unsigned limit = 200000,
             input int unsigned extra_waits = 0);
    bit err;
    longint access_cycle;
    longint done_cycle;
    apb_access(write, addr, wdata, rdata, err, access_cycle, done_cycle, 4'hf, limit);
    if (done_cycle < 0) return;
    if (err !== expect_err)
      tb_error($sformatf("%s: PSLVERR %0d, expected %0d", what, err, expect_err));
    if (done_cycle - access_cycle < 2 || done_cycle - access_cycle > 2 + extra_waits)
      tb_error($sformatf(
               "%s: PREADY in cycle %0d of the access phase, the third expected%s",
               what,
               done_cycle - access_cycle + 1,
               extra_waits > 0 ? $sformatf(" (or up to %0d later)", extra_waits) : ""
               ));
  endtask

  task body();
    addr_t lines[$];
    longint access_cycle;
    longint done_cycle;
    longint start;
    longint took;
    bit [31:0] data;
    bit [31:0] status;

    // During initialization
    env.wait_cycles(10);
    timed(0, OffId, 0, 0, "ID read during initialization", data);
    if (data != 32'h4859_444c) tb_error($sformatf("ID reads %08h during initialization", data));
    timed(1, OffPartWays + PartStride * 2, 32'h00f0, 0, "PART_WAYS write during initialization",
          data);
    pm.ways[2] = 16'h00f0;
    if (env.req[0].first_accept >= 0) tb_info("initialization ended before the first accesses");
    wait_ready();
    start_monitors();
    start_ready_watch();

    // Ordinary accesses, including refused ones
    timed(0, OffMaintStatus, 0, 0, "MAINT_STATUS read", data);
    timed(0, OffCntValid + CntStride * 7, 0, 0, "CNT_VALID read", data);
    timed(1, OffDefaultPart, 0, 0, "DEFAULT_PART write", data);
    timed(1, OffCqwinBaseLo + WinStride * 3, 32'h1000, 0, "CQWIN_BASE_LO write", data);
    timed(1, OffIrqEnable, 32'h1e00, 0, "IRQ_ENABLE write", data);
    timed(1, OffId, 0, 1, "ID write", data);
    timed(0, 12'h5fc, 0, 1, "unmapped read", data);
    timed(1, OffMaintCmd, 32'h3, 1, "MAINT_CMD write with OP 3", data);
    wr(OffCqwinBaseLo + WinStride * 3, 0);

    // A bad bit position is refused at once, without the drain
    lines.push_back(addr_of(0, 12, 5));
    write_lines(lines);
    quiesce();
    bankmap_write(32'h0000_008b, 1, access_cycle, done_cycle);
    if (done_cycle - access_cycle != 2)
      tb_error($sformatf(
               "refused BANKMAP write ended in cycle %0d of its access phase, the third expected",
               done_cycle - access_cycle + 1
               ));
    expect_reg(OffBankmap, 0, '1, "BANKMAP after a refused write:");

    // MAINT_CMD and MAINT_LIMIT_HI writes while a CLEAN runs
    lines.delete();
    dirty_lines(64, 0, 3, lines);
    write_lines(lines);
    quiesce();
    maint_start(OpClean, ScopeAllLines, 0, start);
    rd(OffMaintStatus, status);
    if (!status[StatusBusy]) tb_error("CLEAN ended before the busy checks");
    wr(OffMaintCmd, 32'h0000_0121, 1);
    wr(OffMaintLimitHi, 32'h12, 1);
    wr(OffMaintBaseLo, 32'h40, 1);
    rd(OffMaintStatus, status);
    if (!status[StatusBusy]) tb_info("CLEAN ended during the busy checks");
    expect_reg(OffMaintCmd, 0, 32'hf33, "MAINT_CMD after a refused write:");
    expect_reg(OffMaintLimitHi, 0, '1, "MAINT_LIMIT_HI after a refused write:");
    expect_reg(OffMaintBaseLo, 0, '1, "MAINT_BASE_LO after a refused write:");
    wait_maint_done();
    pm.maint_done(OpClean, ScopeAllLines, 0, 0, 0);

    // FLUSH_ALL ignores a range whose limit is below its base; CLEAN does not
    wr(OffMaintBaseLo, 32'h0000_2000);
    wr(OffMaintLimitLo, 32'h0000_1000);
    wr(OffMaintCmd, MaintStart | (32'(ScopeAddrRange) << 4) | 32'(OpClean), 1);
    begin
      longint rises;
      bit err;
      rises = flush_rises;
      apb_access(1, OffMaintCmd, MaintStart | (32'(ScopeAddrRange) << 4) | 32'(OpFlushAll), data,
                 err, access_cycle, start);
      if (err) tb_error("FLUSH_ALL refused for its range scope");
      else wait_flush_rise(rises, start, 20000, took);
    end
    wait_maint_done();
    pm.maint_done(OpFlushAll, 0, 0, 0, 0);
    check_caps("after FLUSH_ALL", 1, 3);
    random_traffic(600, 25);
    finish_checks();
  endtask
endclass

// Register accesses whose setup phase falls in each of the first cycles after reset
class hyd_test_rel_apb_first_cycle extends hyd_test_rel_apb_rules;
  localparam int unsigned ResetSyncCycles = 2;

  function new(hyd_env e);
    super.new(e);
  endfunction

  task body();
    bit [31:0] data;
    for (int unsigned delay = 0; delay < 4; delay++) begin
      int unsigned errors_before;
      if (delay > 0) env.reset(8);
      env.wait_cycles(delay);
      errors_before = tb_errors;
      timed(0, OffId, 0, 0, $sformatf("ID read %0d cycles after reset", delay + 1), data, 200,
            delay < ResetSyncCycles ? ResetSyncCycles - delay : 0);
      if (tb_errors == errors_before && data != 32'h4859_444c)
        tb_error($sformatf("ID reads %08h %0d cycles after reset", data, delay + 1));
      tb_info($sformatf(
              "setup phase %0d cycles after the release of reset: %s",
              delay + 1,
              tb_errors == errors_before ? "answered" : "not answered"
              ));
    end
    env.reset(8);
    wait_ready();
    expect_reg(OffId, 32'h4859_444c, '1, "ID after initialization:");
    random_traffic(300, 20);
  endtask
endclass

// Memory port rules: interleaved fill beats, back-to-back write-back data, and in the edge
// build write bursts alternating between the slices
class hyd_test_rel_mem_port_rules extends hyd_test_flush_base;
  bit watch;
  longint aw_cycle[NumMem][$];
  int unsigned aw_slice[NumMem][$];
  longint w_cycle[NumMem][$];

  function new(hyd_env e);
    super.new(e);
  endfunction

  task start_port_watch();
    fork
      forever begin
        @(negedge env.ctrl.clk_i);
        #1.1;
        if (watch && env.ctrl.rst_n === 1'b1) begin
          foreach (env.mem[m]) begin
            hyd_mem_axi_req_t q;
            hyd_mem_axi_rsp_t r;
            q = env.mem[m].vif.req;
            r = env.mem[m].vif.rsp;
            if (q.aw_valid && r.aw_ready) begin
              aw_cycle[m].push_back(tb_cycle - 1);
              aw_slice[m].push_back(q.aw.id[MemIdWidth-1:MshrIdxWidth]);
            end
            if (q.w_valid && r.w_ready) w_cycle[m].push_back(tb_cycle - 1);
          end
        end
      end
    join_none
  endtask

  // A write-back whose AW was in before the previous one's data started sends its beats
  // right behind that data
  function void check_w_stream(int m);
    int unsigned bursts;
    int unsigned gaps;
    bursts = w_cycle[m].size() / 2;
    if (aw_cycle[m].size() < bursts) bursts = aw_cycle[m].size();
    gaps = 0;
    for (int unsigned k = 0; k < bursts; k++) begin
      longint first;
      longint last;
      first = w_cycle[m][2*k];
      last  = w_cycle[m][2*k+1];
      if (aw_cycle[m][k] <= first && last != first + 1) gaps++;
      if (k > 0 && aw_cycle[m][k] <= w_cycle[m][2*k-2] && first != w_cycle[m][2*k-1] + 1) begin
        gaps++;
        if (gaps <= 4)
          tb_error($sformatf(
                   "memory port %0d: write-back %0d starts its data in cycle %0d, %0d cycles after the previous one ended, its AW was in from cycle %0d",
                   m,
                   k,
                   first,
                   first - w_cycle[m][2*k-1] - 1,
                   aw_cycle[m][k]
                   ));
      end
    end
    if (bursts < 100)
      tb_error($sformatf("memory port %0d: only %0d write-backs seen during the flush", m, bursts));
    tb_measure($sformatf("mem%0d_writeback_w_gaps", m), real'(gaps), "");
    if (gaps > 4) tb_error($sformatf("memory port %0d: %0d idle W gaps in all", m, gaps));
  endfunction

  // Both slices are backlogged through the middle of the flush, so grants alternate
  function void check_alternation();
    int unsigned n;
    int unsigned repeats;
    n = aw_slice[0].size();
    repeats = 0;
    if (n < 100) tb_error($sformatf("only %0d write bursts seen on the shared port", n));
    for (int unsigned i = n / 10 + 1; i < n - n / 10; i++)
    if (aw_slice[0][i] == aw_slice[0][i-1]) repeats++;
    tb_measure("edge_aw_same_slice_repeats", real'(repeats), "");
    if (repeats != 0)
      tb_error($sformatf(
               "%0d write bursts in the middle of the flush followed one of the same slice", repeats
               ));
  endfunction

  task body();
    addr_t  lines [$];
    longint start;
    longint took;
    wait_ready();
    start_monitors();
    start_port_watch();

    // Fill beats of different reads interleaved, with latency jitter and backpressure
    foreach (env.mem[m]) env.mem[m].r_interleave = 1;
    env.set_latency(30, 60);
    env.set_backpressure(85, 80);
    fp.hot_percent = 25;
    fp.conflict_percent = 25;
    random_traffic(4000, 45);
    quiesce();
    flush_and_wait(start, took, 40000);
    wait_maint_done();
    foreach (env.mem[m]) env.mem[m].r_interleave = 0;

    // Write-back data on a memory that never stalls
    env.set_latency(60);
    env.set_backpressure(100, 100);
    dirty_lines(512, 0, 200, lines);
    write_lines(lines);
    quiesce();
    watch = 1;
    flush_and_wait(start, took, 40000);
    wait_maint_done();
    quiesce();
    watch = 0;
    foreach (env.mem[m]) check_w_stream(m);
    if (NumMem == 1 && NumSlices > 1) check_alternation();
    random_traffic(500, 25);
    finish_checks();
  endtask
endclass

// Reset values at work: tagged partitions are uncached, no window matches, no stash lines
class hyd_test_rel_reset_defaults extends hyd_test_stash_base;
  function new(hyd_env e);
    super.new(e);
  endfunction

  task body();
    hyd_axi_txn list[$];
    hyd_axi_txn reads[$];
    addr_t uncached[$];
    wait_ready();
    start_monitors();

    // Tagged writes and reads of partitions other than 0 go to memory
    for (int s = 0; s < NumSlices; s++) begin
      list.push_back(wr_line(s % NumReq, addr_of(s, 500 + s, 1), part_user(7)));
      list.push_back(wr_bytes((s + 1) % NumReq, addr_of(s, 520 + s, 1) + 8, 16, part_user(9)));
      list.push_back(rd_line((s + 2) % NumReq, addr_of(s, 540 + s, 1), part_user(12)));
      uncached.push_back(addr_of(s, 500 + s, 1));
      uncached.push_back(addr_of(s, 520 + s, 1));
      uncached.push_back(addr_of(s, 540 + s, 1));
    end

    // Untagged requests, one with the stash hint, and writes where a window would be
    for (int s = 0; s < NumSlices; s++) begin
      list.push_back(wr_line(s % NumReq, addr_of(s, 560 + s, 1)));
      list.push_back(wr_line((s + 1) % NumReq, addr_of(s, 580 + s, 1), 6'h20));
      list.push_back(wr_bytes((s + 2) % NumReq, window_line(CqBase, s), 16));
    end
    wait_all(list);
    quiesce();
    env.wait_cycles(50);
    foreach (uncached[i])
      if (i % 3 != 2 && !memory_matches(line_of(uncached[i])))
        tb_error($sformatf("write of an uncached partition to %010h not in memory", uncached[i]));
    for (int e = 0; e < NumEvents; e++)
      if (event_cycles[e].size() != 0)
        tb_error($sformatf("event %0d pulsed with every window disabled", e));
    expect_counts("reset values", 0, 3 * NumSlices, 3 * NumSlices, 0);
    foreach (uncached[i]) reads.push_back(rd_line(i % NumReq, uncached[i]));
    wait_all(reads);
    foreach (reads[i])
      if (was_hit(reads[i]))
        tb_error($sformatf("line %010h of an uncached partition hit", uncached[i]));
    quiesce();
    check_caps("reset values", 1, 16);
    finish_checks();
  endtask
endclass

// A poisoned word from memory: partial overwrite keeps it, whole overwrite clears it, and
// it counts as uncorrectable only when read from the data array
class hyd_test_rel_poison_rules extends hyd_test_err_base;
  function new(hyd_env e);
    super.new(e);
  endfunction

  task body();
    int unsigned slices[$];
    wait_ready();
    start_monitors();
    slices.push_back(0);
    if (NumSlices > 1) slices.push_back(NumSlices - 1);
    foreach (slices[i]) begin
      int unsigned s;
      addr_t x;
      line_t l;
      hyd_axi_txn r;
      hyd_axi_txn w;
      bit [31:0] count;
      s = slices[i];
      x = addr_of(s, 600 + s, 9);
      l = line_of(x);
      clear_errors();
      env.dram.poison[l] = 8'b0000_0100;
      r = rd_line(0, x);
      r.expect_slverr = 1;
      env.wait_txn(r);
      quiesce();
      expect_reg(OffErrCount + 12, 0, '1, "ERR_COUNT 3 after a fill with RUSER poison:");

      // The mark now lives only in the cache
      env.dram.poison[l] = 8'b0;
      rd(OffErrCount + 4, count);
      r = rd_line(1 % NumReq, x);
      r.expect_slverr = 1;
      env.wait_txn(r);
      if (!was_hit(r)) tb_error($sformatf("line %010h missed after its fill", x));
      expect_reg(OffErrCount + 4, count + 1, '1, "ERR_COUNT 1 after a hit on the poisoned line:");

      // Part of the word written: still poisoned, and written back with its mark
      w = wr_bytes(2 % NumReq, x + 18, 4);
      env.wait_txn(w);
      w = wr_bytes(3 % NumReq, x + 40, 8);
      env.wait_txn(w);
      r = rd_line(0, x);
      r.expect_slverr = 1;
      env.wait_txn(r);
      evict_set_lines(s, set_of(x), 300);
      quiesce();
      expect_memory_words(x, 8'b0000_0100, "after eviction of a partly overwritten poisoned word");
      r = rd_line(1 % NumReq, x);
      r.expect_slverr = 1;
      env.wait_txn(r);

      // The whole word written: good again
      w = wr_bytes(2 % NumReq, x + 16, 8);
      env.wait_txn(w);
      r = rd_line(3 % NumReq, x);
      env.wait_txn(r);
      evict_set_lines(s, set_of(x), 400);
      quiesce();
      expect_memory_words(x, 8'b0, "after eviction of the overwritten word");
    end
    clear_errors();
    finish_checks();
  endtask
endclass

// B waits for the slice to accept the write, and same-ID Bs keep AW order across slices
class hyd_test_rel_b_order extends hyd_test_queue_base;
  function new(hyd_env e);
    super.new(e);
  endfunction

  task body();
    env.set_latency(1500);
    set_fills_in_order(1);
    wait_ready();
    start_monitors();
    start_mem_log();
    for (int s = 0; s < NumSlices; s++) begin
      hyd_axi_txn fillers[$];
      line_t filler_lines[$];
      hyd_axi_txn first;
      hyd_axi_txn second;
      hyd_axi_txn other;
      int unsigned t;
      longint from;
      longint fill;
      t = (s + 1) % NumSlices;
      from = tb_cycle;
      fill_mshrs(s, 300 + s, 0, fillers, filler_lines);
      foreach (fillers[k]) wait_started(fillers[k]);
      env.wait_cycles(10);

      // A partial write miss that must wait for an MSHR, then writes to another slice
      first = wr_bytes(0, bank_line(s, 0, 700, 300 + s) + 8, 16, 0, 0);
      first.id = 8'h37;
      second = wr_line(0, bank_line(t, 1, 700, 300 + s), 0, 0, 0);
      second.id = 8'h37;
      other = wr_line(0, bank_line(t, 1, 702, 300 + s), 0, 0, 0);
      other.id = 8'h38;
      env.wait_txn(first);
      env.wait_txn(second);
      env.wait_txn(other);
      wait_all(fillers);
      fill = nth_fill(filler_lines, 0, from);
      if (fill < 0) begin
        tb_error($sformatf("slice %0d: no fill of the MSHR fillers returned", s));
      end else if (first.t_b <= fill) begin
        tb_error($sformatf(
                 "slice %0d: B of a write miss in cycle %0d, before any MSHR could free (first fill in cycle %0d)",
                 s,
                 first.t_b,
                 fill
                 ));
      end
      if (second.t_b <= first.t_b)
        tb_error($sformatf(
                 "slice %0d: B of the younger same-ID write in cycle %0d, the older one's in %0d",
                 s,
                 second.t_b,
                 first.t_b
                 ));
      tb_info($sformatf(
              "slice %0d: first fill %0d, Bs of ID 37h in %0d and %0d, of ID 38h in %0d",
              s,
              fill,
              first.t_b,
              second.t_b,
              other.t_b
              ));
      quiesce();
    end
    finish_checks();
  endtask
endclass

// CLEAN and CLEAN_INV while other lines take traffic: at DONE, memory holds every write to the
// scope whose B came before START, and CLEAN_INV leaves those lines invalid
class hyd_test_rel_maint_under_traffic extends hyd_test_flush_base;
  function new(hyd_env e);
    super.new(e);
  endfunction

  task body();
    string names[3];
    names = '{"CLEAN of all lines", "CLEAN_INV of a range", "CLEAN_INV of partition 0"};
    env.set_backpressure(90, 85);
    env.set_latency(40, 30);
    wait_ready();
    start_monitors();
    for (int round = 0; round < 3; round++) begin
      addr_t lines[$];
      hyd_axi_txn late[$];
      hyd_axi_txn reads[$];
      bit raced[line_t];
      addr_t base;
      addr_t limit;
      longint start;
      int unsigned checked;
      bit traffic_done;
      int unsigned op;
      int unsigned scope;
      op = (round == 0) ? OpClean : OpCleanInv;
      scope = (round == 0) ? ScopeAllLines : (round == 1) ? ScopeAddrRange : ScopePartition;
      for (int k = 0; k < 16; k++)
      for (int s = 0; s < NumSlices; s++) lines.push_back(addr_of(s, 64 * k + 7 * s, 3000 + round));
      base  = lines[0];
      limit = lines[0];
      foreach (lines[i]) begin
        if (lines[i] < base) base = lines[i];
        if (lines[i] > limit) limit = lines[i];
      end
      write_lines(lines);
      quiesce();

      // Traffic elsewhere, and a second wave of partial writes to the scope racing the START
      traffic_done = 0;
      fork
        begin
          random_traffic(2500, 35);
          traffic_done = 1;
        end
      join_none
      env.wait_cycles(300);
      for (int i = 0; i < lines.size(); i += 2)
      late.push_back(wr_bytes(i % NumReq, lines[i] + 16 * (i % 4), 16));
      env.wait_cycles($urandom_range(12, 0));
      if (scope == ScopeAddrRange) maint_start(op, scope, 0, start, base, limit);
      else maint_start(op, scope, 0, start);
      wait_maint_done();
      tb_info($sformatf(
              "%s under traffic: START in cycle %0d, DONE by %0d", names[round], start, tb_cycle));

      // Lines whose every write had its B before START are in memory
      checked = 0;
      foreach (late[i]) begin
        if (late[i].t_b < 0 || late[i].t_b >= start) raced[line_of(late[i].addr)] = 1;
      end
      foreach (lines[i]) begin
        if (raced.exists(line_of(lines[i]))) continue;
        checked++;
        if (!memory_matches(line_of(lines[i])))
          tb_error($sformatf("%s: line %010h not in memory at DONE", names[round], lines[i]));
      end
      tb_measure($sformatf("maint_round%0d_lines_checked", round), real'(checked), "");
      if (checked < lines.size() / 2)
        tb_error($sformatf("%s: only %0d lines could be checked", names[round], checked));

      // CLEAN_INV left them invalid
      if (op == OpCleanInv) begin
        foreach (lines[i]) begin
          if (!raced.exists(line_of(lines[i])))
            reads.push_back(rd_line(i % NumReq, lines[i], 0, 1, 0));
        end
        wait_all(reads);
        foreach (reads[i])
        if (was_hit(reads[i]))
          tb_error($sformatf("%s: line %010h still valid at DONE", names[round], reads[i].addr));
      end
      wait_all(late);
      while (!traffic_done) env.wait_cycles(1);
      quiesce();
    end
    finish_checks();
  endtask
endclass

// W presented ahead of AW, from reset on: no W beat is taken before its AW
class hyd_test_rel_w_after_aw extends hyd_test_base;
  longint aw_taken[NumReq];
  longint bursts_written[NumReq];
  int unsigned early;

  function new(hyd_env e);
    super.new(e);
  endfunction

  task start_w_watch();
    fork
      forever begin
        @(negedge env.ctrl.clk_i);
        #1.1;
        if (env.ctrl.rst_n === 1'b1) begin
          foreach (env.req[p]) begin
            hyd_req_axi_req_t q;
            hyd_req_axi_rsp_t r;
            q = env.req[p].vif.req;
            r = env.req[p].vif.rsp;
            if (q.aw_valid && r.aw_ready) aw_taken[p]++;
            if (q.w_valid && r.w_ready) begin
              if (aw_taken[p] <= bursts_written[p]) begin
                early++;
                if (early <= 4)
                  tb_error($sformatf(
                           "port %0d took a W beat in cycle %0d before its AW", p, tb_cycle - 1));
              end
              if (q.w.last) bursts_written[p]++;
            end
          end
        end
      end
    join_none
  endtask

  task body();
    start_w_watch();
    foreach (env.req[p]) begin
      env.req[p].w_lead_percent   = 100;
      env.req[p].ax_valid_percent = 30;
    end

    // Offered during initialization
    for (int p = 0; p < NumReq; p++) begin
      void'(line_write(p, fp.cold_base + 40'h1_0000 * p, 2));
      void'(line_write(p, fp.hot_base + 40'h100 * p));
    end
    wait_ready();
    random_traffic(2500, 40, 80);
    env.wait_ports_idle();
    foreach (env.req[p])
      if (aw_taken[p] != bursts_written[p])
        tb_error($sformatf(
                 "port %0d: %0d AWs and %0d finished W bursts", p, aw_taken[p], bursts_written[p]));
    tb_measure("w_before_aw", real'(early), "");
  endtask
endclass

// A window disabled while untagged writes to it stream in: each write lands in the old or the
// new window state as a whole, and the timing bounds which
class hyd_test_rel_window_race extends hyd_test_stash_base;
  function new(hyd_env e);
    super.new(e);
  endfunction

  task body();
    hyd_axi_txn list[$];
    bit [31:0] unused;
    bit err;
    longint access_cycle;
    longint done_cycle;
    int unsigned matched_old;
    int unsigned matched_new;
    bit [31:0] valid3;
    bit [31:0] stash3;
    bit [31:0] valid0;
    wait_ready();
    start_monitors();
    set_part(3, 16'h00f0, 16'h0030);
    set_window(5, CqBase, 12, 3, 5);
    fork
      for (int i = 0; i < 64; i++) begin
        list.push_back(wr_line(i % NumReq, CqBase + 64 * i, 0, 0, 0));
        env.wait_cycles(3);
      end
      begin
        env.wait_cycles(90);
        apb_access(1, OffCqwinCtrl + WinStride * 5, {3'b0, 5'd5, 4'b0, 4'd3, 3'b0, 5'd12, 8'h0},
                   unused, err, access_cycle, done_cycle);
        if (err) tb_error("disabling window 5 answered PSLVERR");
      end
    join
    wait_all(list);
    quiesce();
    env.wait_cycles(50);

    // Matched before the write began, or after it ended
    matched_old = 0;
    matched_new = 0;
    foreach (list[i]) begin
      if (list[i].t_b < access_cycle) matched_old++;
      else if (list[i].t_ax > done_cycle) matched_new++;
    end
    rd(OffCntValid + CntStride * 3, valid3);
    rd(OffCntStash + CntStride * 3, stash3);
    rd(OffCntValid, valid0);
    tb_info($sformatf(
            "window disabled from cycle %0d to %0d: %0d writes before it, %0d after, %0d lines in partition 3",
            access_cycle,
            done_cycle,
            matched_old,
            matched_new,
            valid3
            ));
    if (matched_old == 0 || matched_new == 0)
      tb_error("the window change did not fall inside the stream");
    if (valid3 < matched_old || valid3 > 64 - matched_new)
      tb_error($sformatf(
               "%0d lines in partition 3, between %0d and %0d expected",
               valid3,
               matched_old,
               64 - matched_new
               ));
    if (stash3 != valid3)
      tb_error($sformatf("%0d stash lines of %0d in partition 3", stash3, valid3));
    if (valid0 != 64 - valid3)
      tb_error($sformatf("%0d lines in partition 0, %0d expected", valid0, 64 - valid3));
    if (event_cycles[5].size() > valid3)
      tb_error($sformatf(
               "%0d pulses of event 5 for %0d window lines", event_cycles[5].size(), valid3));
    if (event_cycles[5].size() == 0) tb_error("no pulse of event 5");
    random_traffic(500, 25);
    quiesce();
  endtask
endclass

// A bank map write waits for initialization and for a running maintenance operation
class hyd_test_rel_bankmap_drain extends hyd_test_regs_base;
  function new(hyd_env e);
    super.new(e);
  endfunction

  task body();
    addr_t lines[$];
    longint access_cycle;
    longint done_cycle;
    longint start;
    bit [31:0] status;
    start_ready_watch();

    // During initialization: the cache is empty, so the map is taken
    env.wait_cycles(5);
    bankmap_write(32'h9190_8e8d, 0, access_cycle, done_cycle);
    if (env.req[0].first_accept >= 0 && env.req[0].first_accept <= done_cycle)
      tb_error($sformatf(
               "port 0 accepted in cycle %0d, during the bank map write", env.req[0].first_accept));
    tb_bankmap = map_of(32'h9190_8e8d);
    expect_reg(OffBankmap, 32'h9190_8e8d, '1, "BANKMAP written during initialization:");
    wait_ready();
    start_monitors();
    random_traffic(800, 30);
    quiesce();

    // Behind CLEAN_INV of everything on a quiet cache: taken once the cache is empty
    dirty_lines(64, 0, 7, lines);
    write_lines(lines);
    quiesce();
    maint_start(OpCleanInv, ScopeAllLines, 0, start);
    bankmap_write(32'h279e_148c, 0, access_cycle, done_cycle);
    rd(OffMaintStatus, status);
    if (status[StatusBusy] || !status[StatusDone])
      tb_error($sformatf("MAINT_STATUS %08h after a bank map write behind CLEAN_INV", status));
    pm.maint_done(OpCleanInv, ScopeAllLines, 0, 0, 0);
    tb_bankmap = map_of(32'h279e_148c);
    expect_reg(OffBankmap, 32'h279e_148c, '1, "BANKMAP written behind CLEAN_INV:");
    foreach (lines[i])
      if (!memory_matches(line_of(lines[i])))
        tb_error($sformatf("line %010h not in memory after CLEAN_INV", lines[i]));
    random_traffic(800, 30);
    quiesce();

    // Behind CLEAN: lines stay valid, so the map is refused
    maint_start(OpClean, ScopeAllLines, 0, start);
    bankmap_write(32'h0, 1, access_cycle, done_cycle);
    rd(OffMaintStatus, status);
    if (status[StatusBusy] || !status[StatusDone])
      tb_error($sformatf("MAINT_STATUS %08h after a bank map write behind CLEAN", status));
    expect_reg(OffBankmap, 32'h279e_148c, '1, "BANKMAP after a refused write behind CLEAN:");
    random_traffic(600, 30);
    finish_checks();
  endtask
endclass

// Power failure during initialization, and held across a reset
class hyd_test_rel_power_fail_init extends hyd_test_flush_base;
  function new(hyd_env e);
    super.new(e);
  endfunction

  // The flush ends on the empty cache, and later writes go straight through
  task expect_power_fail_state(string what, int unsigned round, longint rises_before);
    hyd_axi_txn list[$];
    longint start;
    longint took;
    start = tb_cycle;
    wait_flush_rise(rises_before, start, 5000, took);
    if (env.ctrl.flush_done !== 1'b1) tb_error($sformatf("flush_done_o low %s", what));
    expect_reg(OffMaintStatus, 32'hc, 32'hf, {"MAINT_STATUS ", what, ":"});
    wait_ready();
    pm.write_through_all = 1;
    for (int k = 0; k < 2 * NumReq; k++) begin
      list.push_back(wr_line(k % NumReq, addr_of(k % NumSlices, 700 + k, 80 + round)));
      list.push_back(wr_bytes((k + 1) % NumReq, addr_of(k % NumSlices, 740 + k, 80 + round) + 8, 16
                     ));
    end
    wait_all(list);
    quiesce();
    foreach (list[i])
      if (!memory_matches(line_of(list[i].addr)))
        tb_error($sformatf("write to %010h %s not in memory", list[i].addr, what));
    check_caps(what, 1, 1);
    maint_start(OpClean, ScopeAllLines, 0, start, 0, 0, 1);
  endtask

  task body();
    hyd_axi_txn list[$];
    longint rises;

    // Rises 50 cycles into initialization
    start_monitors();
    env.wait_cycles(50);
    rises = flush_rises;
    @(negedge env.ctrl.clk_i);
    #(0.3);
    env.ctrl.power_fail = 1'b1;
    expect_power_fail_state("after a power failure during initialization", 0, rises);

    // Held high through a reset
    rises = flush_rises;
    env.reset(10);
    pm.reset();
    expect_power_fail_state("with power_fail_i high through reset", 1, rises);

    // Low again through the next reset: normal operation
    env.ctrl.power_fail = 1'b0;
    env.reset(10);
    pm.reset();
    wait_ready();
    if (env.ctrl.flush_done !== 1'b0) tb_error("flush_done_o high after a reset with power back");
    expect_reg(OffMaintStatus, 0, '1, "MAINT_STATUS after a reset with power back:");
    for (int k = 0; k < 2 * NumReq; k++)
      list.push_back(wr_line(k % NumReq, addr_of(k % NumSlices, 780 + k, 90)));
    wait_all(list);
    quiesce();
    check_caps("writes with power back", 1, 1);
    maint(OpFlushAll);
    random_traffic(600, 25);
    finish_checks();
  endtask
endclass

// Constrained-random mix of partitions, windows, tagged traffic, maintenance and flushes
class hyd_test_rel_soak extends hyd_test_flush_base;
  function new(hyd_env e);
    super.new(e);
  endfunction

  function int unsigned random_cap();
    case ($urandom_range(
        4, 0
    ))
      0: return 0;
      1: return 1 << SliceShift;
      2: return 8 << SliceShift;
      3: return 64 << SliceShift;
      default: return CacheLines;
    endcase
  endfunction

  task configure(ref bit [ReqUserWidth-1:0] users[$]);
    users.delete();
    users.push_back(6'h00);
    users.push_back(6'h20);
    for (int p = 1; p <= 5; p++) begin
      bit [15:0] ways;
      bit [15:0] stash;
      int unsigned cap;
      int unsigned high_wm;
      ways = 16'($urandom);
      if (ways == 0) ways = 16'h1 << p;
      stash = ways & 16'($urandom) & 16'($urandom);
      cap = random_cap();
      high_wm = chance(50) ? cap / 2 : MaxLineLimit;
      set_part(p, ways, stash, cap, high_wm, chance(50) ? CacheLines : (4 << SliceShift));
      users.push_back(part_user(p));
      users.push_back(part_user(p, 1));
    end

    // Windows over pages of the hot region, so traffic meets them
    for (int n = 0; n < 3; n++) begin
      addr_t base;
      base = fp.hot_base + addr_t'($urandom_range(15, 0)) * 40'h1000;
      set_window(n, base, $urandom_range(12, 9), $urandom_range(5, 1), $urandom_range(31, 0));
    end
  endtask

  task body();
    bit [ReqUserWidth-1:0] users[$];
    wait_ready();
    start_monitors();
    for (int round = 0; round < 4; round++) begin
      longint start;
      longint took;
      int unsigned op;
      int unsigned scope;
      int unsigned part;
      addr_t base;
      env.set_latency($urandom_range(80, 20), $urandom_range(40, 0));
      env.set_backpressure($urandom_range(100, 70), $urandom_range(100, 70));
      maint(OpClean);
      quiesce();
      configure(users);
      tb_info($sformatf("round %0d configured", round));

      // Traffic, with one operation started somewhere inside it
      op = $urandom_range(2, 0);
      scope = $urandom_range(2, 0);
      part = $urandom_range(5, 0);
      base = fp.hot_base + addr_t'($urandom_range(15, 0)) * 40'h1000;
      fork
        tagged_traffic(2500, 35, users);
        begin
          env.wait_cycles($urandom_range(2000, 100));
          if (op == OpFlushAll) begin
            flush_and_wait(start, took, 40000);
          end else if (scope == ScopeAddrRange) begin
            maint_start(op, scope, part, start, base, base + 40'h1fc0);
          end else begin
            maint_start(op, scope, part, start);
          end
          wait_maint_done(60000);
          tb_info($sformatf("round %0d: operation %0d scope %0d done", round, op, scope));
        end
      join
      quiesce();
      check_caps($sformatf("round %0d", round));
      if (round % 2 == 1) begin
        flush_and_wait(start, took, 40000);
        wait_maint_done();
      end
    end
    finish_checks();
  endtask
endclass

// The soak's configuration and traffic cut by a reset, with an access in the first cycle after
class hyd_test_rel_soak_reset extends hyd_test_rel_soak;
  bit traffic_on;

  function new(hyd_env e);
    super.new(e);
  endfunction

  task body();
    bit [ReqUserWidth-1:0] users[$];
    for (int round = 0; round < 3; round++) begin
      hyd_axi_txn first_rd[NumReq];
      hyd_axi_txn first_wr[NumReq];
      longint start;
      wait_ready();
      start_monitors();
      env.set_latency($urandom_range(80, 20), $urandom_range(40, 0));
      env.set_backpressure($urandom_range(100, 70), $urandom_range(100, 70));
      configure(users);
      traffic_on = 1;
      fork
        while (traffic_on) tagged_traffic(1, 35, users);
        begin
          env.wait_cycles($urandom_range(1000, 100));
          if (traffic_on) maint_start($urandom_range(1, 0), ScopeAllLines, 0, start);
        end
      join_none
      env.wait_cycles($urandom_range(1400, 200));

      // Traffic stops in the cycle that reset is asserted
      traffic_on = 0;
      tb_info($sformatf("round %0d: reset with %0d transfers open", round, env.open_count()));
      fork
        env.reset(8);
      join_none
      env.wait_cycles(2);
      pm.reset();
      tb_bankmap = '0;
      for (int p = 0; p < NumReq; p++) begin
        first_rd[p] = new();
        first_rd[p].make_line(0, fp.hot_base + 40'h40 * p);
        first_rd[p].user = part_user(1 + p);
        env.req[p].push_front(first_rd[p]);
        first_wr[p] = new();
        first_wr[p].make_line(1, fp.hot_base + 40'h800 + 40'h40 * p);
        env.req[p].push_front(first_wr[p]);
      end
      while (env.ctrl.rst_n !== 1'b1) env.wait_cycles(1);
      for (int p = 0; p < NumReq; p++) begin
        env.wait_txn(first_rd[p]);
        env.wait_txn(first_wr[p]);
        if (first_rd[p].t_ax != env.req[p].first_accept ||
            first_wr[p].t_ax != env.req[p].first_accept)
          tb_error($sformatf(
                   "port %0d: first read in cycle %0d, first write in %0d, port accepted from %0d",
                   p,
                   first_rd[p].t_ax,
                   first_wr[p].t_ax,
                   env.req[p].first_accept
                   ));
        pm.access(p, first_wr[p].addr, 0, 1);
      end
      quiesce();

      // Everything is back at its reset value; the tagged reads were uncached
      expect_reg(OffMaintStatus, 0, '1, "MAINT_STATUS after reset:");
      for (int p = 1; p <= 5; p++) begin
        expect_reg(OffPartWays + PartStride * p, 0, '1, "PART_WAYS after reset:");
        expect_reg(OffCqwinCtrl + WinStride * (p % 3), 32'h600, '1, "CQWIN_CTRL after reset:");
      end
      check_caps($sformatf("after reset %0d", round), 1, 16);
    end
    finish_checks();
  endtask
endclass

function automatic hyd_test_base create_release_test(string name, hyd_env env);
  hyd_test_rel_driver_calls driver_calls;
  hyd_test_rel_cap_allowed_ways cap_allowed_ways;
  hyd_test_rel_window_change window_change;
  hyd_test_rel_err_count_evict err_count_evict;
  hyd_test_rel_power_fail_reset power_fail_reset;
  hyd_test_rel_apb_rules apb_rules;
  hyd_test_rel_apb_first_cycle apb_first_cycle;
  hyd_test_rel_mem_port_rules mem_port_rules;
  hyd_test_rel_reset_defaults reset_defaults;
  hyd_test_rel_poison_rules poison_rules;
  hyd_test_rel_b_order b_order;
  hyd_test_rel_maint_under_traffic maint_under_traffic;
  hyd_test_rel_w_after_aw w_after_aw;
  hyd_test_rel_window_race window_race;
  hyd_test_rel_bankmap_drain bankmap_drain;
  hyd_test_rel_power_fail_init power_fail_init;
  hyd_test_rel_soak soak;
  hyd_test_rel_soak_reset soak_reset;
  case (name)
    "rel_driver_calls": begin
      driver_calls = new(env);
      return driver_calls;
    end
    "rel_cap_allowed_ways": begin
      cap_allowed_ways = new(env);
      return cap_allowed_ways;
    end
    "rel_window_change": begin
      window_change = new(env);
      return window_change;
    end
    "rel_err_count_evict": begin
      err_count_evict = new(env);
      return err_count_evict;
    end
    "rel_power_fail_reset": begin
      power_fail_reset = new(env);
      return power_fail_reset;
    end
    "rel_mem_port_rules": begin
      mem_port_rules = new(env);
      return mem_port_rules;
    end
    "rel_reset_defaults": begin
      reset_defaults = new(env);
      return reset_defaults;
    end
    "rel_poison_rules": begin
      poison_rules = new(env);
      return poison_rules;
    end
    "rel_b_order": begin
      b_order = new(env);
      return b_order;
    end
    "rel_maint_under_traffic": begin
      maint_under_traffic = new(env);
      return maint_under_traffic;
    end
    "rel_w_after_aw": begin
      w_after_aw = new(env);
      return w_after_aw;
    end
    "rel_window_race": begin
      window_race = new(env);
      return window_race;
    end
    "rel_bankmap_drain": begin
      bankmap_drain = new(env);
      return bankmap_drain;
    end
    "rel_power_fail_init": begin
      power_fail_init = new(env);
      return power_fail_init;
    end
    "rel_soak": begin
      soak = new(env);
      return soak;
    end
    "rel_soak_reset": begin
      soak_reset = new(env);
      return soak_reset;
    end
    "rel_apb_first_cycle": begin
      apb_first_cycle = new(env);
      return apb_first_cycle;
    end
    "rel_apb_rules": begin
      apb_rules = new(env);
      return apb_rules;
    end
    default: return create_part_test(name, env);
  endcase
endfunction
