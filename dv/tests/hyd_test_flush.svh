// Maintenance and flush tests: FLUSH_ALL with and without traffic, the flush targets,
// clean and invalidate scopes, power failure and reset during a flush

class hyd_test_flush_base extends hyd_test_ext;
  bit stream_on;
  longint streamed;

  function new(hyd_env e);
    super.new(e);
  endfunction

  // Writes from every port until stream_on drops, over tags first_tag to first_tag + tags - 1
  task write_stream(bit [ReqUserWidth-1:0] user, int unsigned first_tag, int unsigned tags,
                    bit full_only, int unsigned percent);
    while (stream_on) begin
      env.wait_cycles(1);
      for (int p = 0; p < NumReq; p++) begin
        if (env.req[p].aw_q.size() < 4 && chance(percent)) begin
          addr_t a;
          a = addr_of(
              $urandom_range(
                  NumSlices - 1, 0
              ),
              $urandom_range(
                  Cfg.SetsPerSlice - 1, 0
              ),
              first_tag + $urandom_range(
                  tags - 1, 0)
          );
          if (full_only || chance(50)) void'(wr_line(p, a, user, 0, 0));
          else void'(wr_bytes(p, a + 16 * $urandom_range(1, 0), 16, user, 0));
          streamed++;
        end
      end
    end
  endtask

  task start_stream(bit [ReqUserWidth-1:0] user, int unsigned first_tag, int unsigned tags,
                    bit full_only = 0, int unsigned percent = 50);
    stream_on = 1;
    fork
      write_stream(user, first_tag, tags, full_only, percent);
    join_none
  endtask

  task flush_and_wait(output longint start, output longint took, input longint limit);
    longint rises;
    rises = flush_rises;
    maint_start(OpFlushAll, ScopeAllLines, 0, start);
    tb_info($sformatf("FLUSH_ALL accepted in cycle %0d", start));
    wait_flush_rise(rises, start, limit, took);
  endtask
endclass

// FLUSH_ALL with every slice holding many dirty lines
class hyd_test_flush_all_dirty extends hyd_test_flush_base;
  function new(hyd_env e);
    super.new(e);
  endfunction

  task body();
    addr_t lines[$];
    hyd_axi_txn list[$];
    longint start;
    longint took;
    bit [31:0] status;
    wait_ready();
    start_monitors();
    dirty_lines(256, 0, 1, lines);
    write_lines(lines);
    quiesce();
    check_caps("dirty lines written", 1, 1);
    flush_and_wait(start, took, 20000);
    tb_measure("flush_256_per_slice", real'(took), "cycles");
    wait_maint_done();
    pm.maint_done(OpFlushAll, 0, 0, 0, 0);
    quiesce();
    check_caps("after FLUSH_ALL", 1, 1);
    foreach (lines[i])
      if (!memory_matches(line_of(lines[i])))
        tb_error($sformatf("line %010h not in memory after FLUSH_ALL", lines[i]));
    rd(OffMaintStatus, status);
    if (status[3:0] != 4'b0110)
      tb_error($sformatf("MAINT_STATUS %08h after FLUSH_ALL, DONE and FLUSH_DONE expected", status
               ));

    // After a software flush the slices make lines dirty again
    for (int k = 0; k < 8; k++) list.push_back(wr_bytes(k % NumReq, lines[k] + 8, 8));
    wait_all(list);
    quiesce();
    check_caps("writes after the flush", 1, 1);

    // flush_done stays high until the next START
    if (env.ctrl.flush_done !== 1'b1) tb_error("flush_done fell before the next START");
    maint(OpClean);
    rd(OffMaintStatus, status);
    if (status[StatusFlushDone] || env.ctrl.flush_done !== 1'b0) begin
      tb_error($sformatf("FLUSH_DONE still set after a CLEAN started (MAINT_STATUS %08h)", status));
    end
    finish_checks();
  endtask
endclass

// FLUSH_ALL at the cap while every port keeps writing; it ends within 4 x D + 1,000 cycles
class hyd_test_dr07_flush_at_cap extends hyd_test_flush_base;
  function new(hyd_env e);
    super.new(e);
  endfunction

  task body();
    addr_t lines[$];
    longint start;
    longint took;
    int unsigned d;
    int unsigned bound;

    // The shared memory port of the edge build frees one entry per slice every 4 cycles, and
    // the writes at the cap get every second one, so the walker gets one line in 8 cycles there
    if (NumMem < NumSlices) begin
      d = 512;
      bound = 8 * d + 1000;
    end else begin
      d = 64;
      bound = 4 * d + 1000;
    end
    wait_ready();
    start_monitors();
    set_part(0, 16'h0000);
    set_part(1, 16'hffff, 0, d << SliceShift);
    dirty_lines(d, 0, 1, lines);
    write_lines(lines, part_user(1));
    quiesce();
    check_caps("at the cap", 0, 2);
    start_stream(part_user(1), 1, 6, 0, 60);
    env.wait_cycles(200);
    flush_and_wait(start, took, bound);
    tb_measure("flush_at_cap_cycles", real'(took), "cycles");
    tb_info($sformatf(
            "bound %0d cycles, %0d dirty lines per slice, %0d writes streamed", bound, d, streamed
            ));
    env.wait_cycles(300);
    stream_on = 0;
    quiesce();
    wait_maint_done();
    finish_checks();
  endtask
endclass

// FLUSH_ALL with acknowledged partial write misses still waiting for their fills
class hyd_test_dr08_flush_partial_misses extends hyd_test_flush_base;
  function new(hyd_env e);
    super.new(e);
  endfunction

  task body();
    addr_t lines[$];
    hyd_axi_txn list[$];
    longint start;
    longint took;
    env.set_latency(200);
    wait_ready();
    start_monitors();
    dirty_lines(16, 0, 1, lines);
    write_lines(lines);
    quiesce();
    for (int s = 0; s < NumSlices; s++) begin
      for (int k = 0; k < 8; k++) begin
        addr_t a;
        a = addr_of(s, 40 + 7 * k, 50 + k);
        snap_watch[line_of(a)] = 1;
        list.push_back(wr_bytes((s + k) % NumReq, a + 16 * (k % 2), 16));
      end
    end
    wait_all(list);
    flush_and_wait(start, took, 5000);
    tb_measure("flush_partial_misses_cycles", real'(took), "cycles");
    foreach (list[i]) begin
      line_t l;
      l = line_of(list[i].addr);
      if (!snap.exists(l) || snap[l] != line_image(list[i].addr)) begin
        tb_error($sformatf(
                 "acknowledged partial write to %010h not in memory at flush_done", list[i].addr));
      end
    end
    quiesce();
    wait_maint_done();
    pm.maint_done(OpFlushAll, 0, 0, 0, 0);
    check_caps("after FLUSH_ALL", 1, 1);
    finish_checks();
  endtask
endclass

// FLUSH_ALL while every port keeps writing, twice
class hyd_test_dr08_flush_with_writes extends hyd_test_flush_base;
  function new(hyd_env e);
    super.new(e);
  endfunction

  task body();
    addr_t  lines [$];
    longint start;
    longint took;
    env.set_latency(60, 20);
    wait_ready();
    start_monitors();
    dirty_lines(128, 0, 1, lines);
    write_lines(lines);
    quiesce();
    start_stream(0, 1, 3, 0, 60);
    for (int i = 0; i < 2; i++) begin
      env.wait_cycles(300);
      flush_and_wait(start, took, 20000);
      tb_measure($sformatf("flush_with_writes_cycles_%0d", i), real'(took), "cycles");
      wait_maint_done();
    end
    env.wait_cycles(200);
    stream_on = 0;
    finish_checks();
  endtask
endclass

// A 16-byte write miss acknowledged during the flush is in memory at flush_done
class hyd_test_sr1_flush_done_pending_write extends hyd_test_flush_base;
  function new(hyd_env e);
    super.new(e);
  endfunction

  task body();
    int unsigned delays[3];
    delays = '{20, 40, 60};
    env.set_latency(100);
    wait_ready();
    start_monitors();
    for (int s = 0; s < NumSlices; s++) begin
      foreach (delays[i]) begin
        hyd_axi_txn t;
        hyd_axi_txn w;
        addr_t x;
        addr_t y;
        longint start;
        longint took;
        longint rises;
        x = addr_of(s, 20 + 4 * i, 1 + s);
        y = addr_of((s + 1) % NumSlices, 60 + 4 * i, 2 + s);
        t = wr_line(0, x);
        env.wait_txn(t);
        quiesce();
        snap_watch[line_of(y)] = 1;
        rises = flush_rises;
        maint_start(OpFlushAll, ScopeAllLines, 0, start);
        while (tb_cycle < start + delays[i]) env.wait_cycles(1);
        w = wr_bytes(1 % NumReq, y + 16, 16);
        wait_flush_rise(rises, start, 5000, took);
        env.wait_txn(w);
        if (w.t_b < flush_rise_cycle && snap[line_of(y)] != line_image(y)) begin
          tb_error($sformatf(
                   "16-byte write to %010h acknowledged in cycle %0d is not in memory at flush_done (cycle %0d)",
                   y,
                   w.t_b,
                   flush_rise_cycle
                   ));
        end
        tb_info($sformatf(
                "slice %0d delay %0d: write B in cycle %0d, flush_done in %0d",
                s,
                delays[i],
                w.t_b,
                flush_rise_cycle
                ));
        quiesce();
        wait_maint_done();
      end
    end
    finish_checks();
  endtask
endclass

// FLUSH_ALL started around a write hit on a clean line and around a fill pass
class hyd_test_sr4_flush_inflight_dirty extends hyd_test_flush_base;
  function new(hyd_env e);
    super.new(e);
  endfunction

  task body();
    addr_t lines[$];
    env.set_latency(60);
    wait_ready();
    start_monitors();
    for (int d = 0; d < 12; d++) begin
      hyd_axi_txn r;
      hyd_axi_txn w;
      addr_t x;
      addr_t y;
      longint start;
      longint took;
      longint rises;
      longint ar;

      // Some dirty lines so the walker takes a while
      lines.delete();
      for (int s = 0; s < NumSlices; s++) lines.push_back(addr_of(s, 200 + d, 40));
      write_lines(lines);

      // A write hit on a clean line
      x = addr_of(d % NumSlices, 600 + d, 3);
      r = rd_line(0, x);
      env.wait_txn(r);
      quiesce();
      rises = flush_rises;
      fork
        begin
          env.wait_cycles(d);
          maint_start(OpFlushAll, ScopeAllLines, 0, start);
        end
        begin
          env.wait_cycles(6);
          w = wr_bytes(1 % NumReq, x + 8, 8);
        end
      join
      wait_flush_rise(rises, start, 5000, took);
      env.wait_txn(w);
      quiesce();
      wait_maint_done();

      // The fill pass of a partial write miss
      lines.delete();
      for (int s = 0; s < NumSlices; s++) lines.push_back(addr_of(s, 250 + d, 40));
      write_lines(lines);
      quiesce();
      y = addr_of((d + 1) % NumSlices, 640 + d, 3);
      w = wr_bytes(2 % NumReq, y + 16, 16);
      while (!(env.dram.last_ar.exists(line_of(y)))) env.wait_cycles(1);
      ar = env.dram.last_ar[line_of(y)];
      while (tb_cycle < ar + 52 + d) env.wait_cycles(1);
      rises = flush_rises;
      maint_start(OpFlushAll, ScopeAllLines, 0, start);
      wait_flush_rise(rises, start, 5000, took);
      env.wait_txn(w);
      quiesce();
      wait_maint_done();
    end
    finish_checks();
  endtask
endclass

// CLEAN_INV with a partial write miss and a read miss outstanding empties the cache
class hyd_test_sr5_clean_inv_outstanding_miss extends hyd_test_flush_base;
  function new(hyd_env e);
    super.new(e);
  endfunction

  task body();
    addr_t lines[$];
    hyd_axi_txn writes[$];
    hyd_axi_txn reads[$];
    longint start;
    hyd_bankmap_t map;
    env.set_latency(300);
    wait_ready();
    start_monitors();
    dirty_lines(8, 0, 1, lines);
    write_lines(lines);
    quiesce();
    for (int s = 0; s < NumSlices; s++) begin
      writes.push_back(wr_bytes(s % NumReq, addr_of(s, 900, 5) + 16, 16));
      reads.push_back(rd_line((s + 1) % NumReq, addr_of(s, 910, 5)));
    end
    wait_all(writes);
    foreach (reads[i]) while (reads[i].t_ax < 0) env.wait_cycles(1);
    maint_start(OpCleanInv, ScopeAllLines, 0, start);
    wait_maint_done();
    wait_all(reads);
    pm.maint_done(OpCleanInv, ScopeAllLines, 0, 0, 0);
    quiesce();
    check_caps("after CLEAN_INV of everything", 1);
    foreach (writes[i]) begin
      if (!memory_matches(line_of(writes[i].addr)))
        tb_error($sformatf("partial write to %010h not in memory after CLEAN_INV", writes[i].addr));
    end
    foreach (lines[i])
      if (!memory_matches(line_of(lines[i])))
        tb_error($sformatf("dirty line %010h not in memory after CLEAN_INV", lines[i]));

    // The empty cache takes a bank map, and traffic follows the new hash
    wr(OffBankmap, 32'h9190_8e8d);
    map.enable = 4'hf;
    map.position[0] = 13;
    map.position[1] = 14;
    map.position[2] = 16;
    map.position[3] = 17;
    tb_bankmap = map;
    expect_reg(OffBankmap, 32'h9190_8e8d);
    random_traffic(1500, 25);
    finish_checks();
  endtask
endclass

// CLEAN and CLEAN_INV by partition and by range, range edges, and START while busy
class hyd_test_maint_scopes extends hyd_test_flush_base;
  function new(hyd_env e);
    super.new(e);
  endfunction

  function addr_t rline(int i);
    return 40'h20_0000_0000 + addr_t'(64 * i);
  endfunction

  task body();
    hyd_axi_txn list[$];
    longint start;
    wait_ready();
    start_monitors();
    set_part(1, 16'h00ff);
    set_part(2, 16'hff00);
    set_part(0, 16'hffff);
    for (int s = 0; s < NumSlices; s++) begin
      for (int k = 0; k < 8; k++) begin
        list.push_back(wr_line(k % NumReq, addr_of(s, 700 + k, 1), part_user(1)));
        list.push_back(wr_line((k + 1) % NumReq, addr_of(s, 700 + k, 2), part_user(2)));
      end
    end
    for (int i = 0; i < 32; i++) list.push_back(wr_line(i % NumReq, rline(i)));
    wait_all(list);
    list.delete();
    quiesce();
    check_caps("lines written", 1, 3);

    // CLEAN of partition 1 writes only its lines
    maint(OpClean, ScopePartition, 1);
    quiesce();
    check_caps("CLEAN of partition 1", 1, 3);
    for (int s = 0; s < NumSlices; s++) begin
      for (int k = 0; k < 8; k++) begin
        if (!memory_matches(line_of(addr_of(s, 700 + k, 1))))
          tb_error($sformatf("CLEAN of partition 1 left %010h out of memory", addr_of(s, 700 + k, 1)
                   ));
        if (memory_matches(line_of(addr_of(s, 700 + k, 2))))
          tb_error($sformatf(
                   "CLEAN of partition 1 wrote %010h of partition 2", addr_of(s, 700 + k, 2)));
      end
    end

    // CLEAN_INV of partition 2
    maint(OpCleanInv, ScopePartition, 2);
    quiesce();
    check_caps("CLEAN_INV of partition 2", 1, 3);
    for (int s = 0; s < NumSlices; s++) begin
      for (int k = 0; k < 8; k++) begin
        if (!memory_matches(line_of(addr_of(s, 700 + k, 2))))
          tb_error($sformatf(
                   "CLEAN_INV of partition 2 left %010h out of memory", addr_of(s, 700 + k, 2)));
      end
    end

    // CLEAN of lines 8 to 23 of the range
    maint(OpClean, ScopeAddrRange, 0, rline(8), rline(23));
    quiesce();
    check_caps("CLEAN of a range", 1, 3);
    for (int i = 0; i < 32; i++) begin
      bit in_range;
      in_range = (i >= 8 && i <= 23);
      if (memory_matches(line_of(rline(i))) != in_range) begin
        tb_error($sformatf(
                 "CLEAN of lines 8 to 23: line %0d (%010h) %s memory",
                 i,
                 rline(
                     i
                 ),
                 in_range ? "is not in" : "was written to"
                 ));
      end
    end

    // CLEAN_INV of lines 4 to 27: the edges are in, their neighbours out
    maint(OpCleanInv, ScopeAddrRange, 0, rline(4), rline(27));
    quiesce();
    check_caps("CLEAN_INV of a range", 1, 3);
    for (int i = 2; i < 30; i++) begin
      hyd_axi_txn r;
      bit in_range;
      in_range = (i >= 4 && i <= 27);
      if (!(i <= 5 || i >= 26)) continue;
      r = rd_line(0, rline(i), 0, 1, 0);
      env.wait_txn(r);
      if (was_hit(r) == in_range) begin
        tb_error($sformatf(
                 "CLEAN_INV of lines 4 to 27: line %0d %s",
                 i,
                 in_range ? "still hits" : "was invalidated"
                 ));
      end
    end
    for (int i = 0; i < 4; i++)
      if (memory_matches(line_of(rline(i))))
        tb_error($sformatf("line %0d outside both ranges was written", i));

    // A second START, or a range register write, while an operation runs
    maint_start(OpCleanInv, ScopeAllLines, 0, start);
    maint_start(OpClean, ScopeAllLines, 0, start, 0, 0, 1);
    wr(OffMaintBaseLo, 32'h1000, 1);
    wait_maint_done();
    pm.maint_done(OpCleanInv, ScopeAllLines, 0, 0, 0);
    quiesce();
    check_caps("after CLEAN_INV of everything", 1, 3);
    begin
      addr_t b;
      b = rline(4);
      expect_reg(OffMaintBaseLo, {b[31:6], 6'b0}, '1, "MAINT_BASE_LO after a refused write:");
    end

    // Commands the specification refuses
    wr(OffMaintCmd, MaintStart | 32'h3, 1);
    wr(OffMaintCmd, MaintStart | 32'h30, 1);
    wr(OffMaintBaseLo, 32'h0000_2000);
    wr(OffMaintLimitLo, 32'h0000_1000);
    wr(OffMaintCmd, MaintStart | 32'h20, 1);
    finish_checks();
  endtask
endclass

// A power failure on a quiet cache, and during a software operation
class hyd_test_power_fail_flush extends hyd_test_flush_base;
  function new(hyd_env e);
    super.new(e);
  endfunction

  task body();
    addr_t lines[$];
    hyd_axi_txn list[$];
    longint start;
    longint took;
    longint rises;
    bit [31:0] status;
    wait_ready();
    start_monitors();
    dirty_lines(32, 0, 1, lines);
    write_lines(lines);
    quiesce();

    // A long operation is running when power fails
    maint_start(OpCleanInv, ScopeAddrRange, 0, start, 40'h30_0000_0000, 40'h30_0000_0fc0);
    env.wait_cycles(50);
    rises = flush_rises;
    @(negedge env.ctrl.clk_i);
    #(0.3);
    env.ctrl.power_fail = 1'b1;
    start = tb_cycle;
    wait_flush_rise(rises, start, 5000, took);
    tb_measure("power_fail_flush_cycles", real'(took), "cycles");
    pm.write_through_all = 1;
    pm.maint_done(OpFlushAll, 0, 0, 0, 0);
    quiesce();
    rd(OffMaintStatus, status);
    if (status[3:0] != 4'b1110)
      tb_error($sformatf(
               "MAINT_STATUS %08h after a power-fail flush, POWER_FAIL, FLUSH_DONE and DONE expected",
               status
               ));
    expect_reg(OffIrqStatus, 32'h6, 32'h6, "IRQ_STATUS after a power failure:");
    foreach (lines[i])
      if (!memory_matches(line_of(lines[i])))
        tb_error($sformatf("line %010h not in memory after the power-fail flush", lines[i]));

    // Later writes go through to memory; START is refused
    for (int k = 0; k < 8; k++) begin
      list.push_back(wr_bytes(k % NumReq, lines[k] + 32, 8));
      list.push_back(wr_line(k % NumReq, addr_of(k % NumSlices, 990, 7 + k)));
    end
    wait_all(list);
    quiesce();
    foreach (list[i])
      if (!memory_matches(line_of(list[i].addr)))
        tb_error($sformatf("write to %010h after the power failure not in memory", list[i].addr));
    check_caps("after the power failure", 1, 1);
    maint_start(OpClean, ScopeAllLines, 0, start, 0, 0, 1);

    // Reset ends it
    env.ctrl.power_fail = 1'b0;
    env.reset(16);
    pm.reset();
    wait_ready();
    if (env.ctrl.flush_done !== 1'b0) tb_error("flush_done high after reset");
    expect_reg(OffMaintStatus, 0, '1, "MAINT_STATUS after reset:");
    list.delete();
    for (int k = 0; k < 4; k++) list.push_back(wr_line(k % NumReq, addr_of(k % NumSlices, 991, 7)));
    wait_all(list);
    quiesce();
    check_caps("writes after reset", 1, 1);
    maint(OpClean);
    finish_checks();
  endtask
endclass

// Power fails with 2,048 dirty lines per memory port's worth while every port streams write misses
class hyd_test_sr2_power_fail_under_writes extends hyd_test_flush_base;
  function new(hyd_env e);
    super.new(e);
  endfunction

  task body();
    addr_t lines[$];
    longint start;
    longint took;
    longint rises;
    int unsigned per_slice;
    bit [31:0] v;
    per_slice = 2048 * NumMem / NumSlices;
    wait_ready();
    start_monitors();
    set_part(0, 16'h0000);
    set_part(1, 16'hffff);
    set_part(2, 16'hffff);
    dirty_lines(per_slice, 0, 1, lines);
    write_lines(lines, part_user(1));
    quiesce();
    start_stream(part_user(2), 100, 50, 1, 100);
    env.wait_cycles(200);
    rises = flush_rises;
    @(negedge env.ctrl.clk_i);
    #(0.7);
    env.ctrl.power_fail = 1'b1;
    start = tb_cycle;
    wait_flush_rise(rises, start, 5000, took);
    tb_measure("power_fail_under_writes_cycles", real'(took), "cycles");
    env.wait_cycles(300);
    stream_on = 0;
    quiesce();
    pm.write_through_all = 1;
    for (int p = 0; p < 3; p++) begin
      rd(OffCntDirty + CntStride * p, v);
      if (v != 0)
        tb_error($sformatf("partition %0d has %0d dirty lines after a power-fail flush", p, v));
    end
    env.ctrl.power_fail = 1'b0;
    finish_checks();
  endtask
endclass

// Reset during FLUSH_ALL and during a bank map drain
class hyd_test_reset_mid_flush extends hyd_test_flush_base;
  bit apb_done;

  function new(hyd_env e);
    super.new(e);
  endfunction

  task after_reset(string what);
    hyd_axi_txn list[$];
    longint start;
    longint took;
    pm.reset();
    wait_ready();
    for (int i = 0; i < 100; i++) begin
      if (env.ctrl.flush_done !== 1'b0) begin
        tb_error($sformatf("flush_done high after reset %s", what));
        break;
      end
      env.wait_cycles(1);
    end
    expect_reg(OffMaintStatus, 0, '1, {"MAINT_STATUS after reset ", what, ":"});
    expect_reg(OffBankmap, 0, '1, {"BANKMAP after reset ", what, ":"});
    tb_bankmap = '0;
    for (int k = 0; k < 16; k++)
      list.push_back(wr_line(k % NumReq, addr_of(k % NumSlices, 30 + k, 8)));
    wait_all(list);
    random_traffic(800, 25);
    quiesce();
    flush_and_wait(start, took, 20000);
    wait_maint_done();
  endtask

  task body();
    addr_t lines[$];
    longint start;
    hyd_axi_txn t;
    wait_ready();
    start_monitors();
    dirty_lines(256, 0, 1, lines);
    write_lines(lines);
    quiesce();
    maint_start(OpFlushAll, ScopeAllLines, 0, start);
    env.wait_cycles($urandom_range(300, 40));
    if (env.ctrl.flush_done === 1'b1) tb_info("the flush ended before the reset");
    env.reset(16);
    after_reset("during FLUSH_ALL");

    // A write burst stalled between its beats keeps the bank map write draining
    t = new();
    t.make_line(1, addr_of(0, 60, 9), 2);
    env.req[0].push(t);
    while (t.t_first_w < 0) env.wait_cycles(1);
    env.req[0].w_valid_percent = 0;
    apb_done = 0;
    fork
      begin
        bit [31:0] unused;
        bit err;
        longint a;
        longint d;
        apb_access(1, OffBankmap, 32'h9190_8e8d, unused, err, a, d);
        apb_done = 1;
      end
    join_none
    env.wait_cycles(30);
    if (apb_done) tb_error("bank map write ended while a write burst was half received");
    env.reset(16);
    env.req[0].w_valid_percent = 100;
    while (!apb_done) env.wait_cycles(1);
    after_reset("during a bank map drain");
    finish_checks();
  endtask
endclass

// The flush target: 2,048 dirty lines per slice, last memory B within 4,400 cycles of START
class hyd_test_flush_target extends hyd_test_flush_base;
  bit packed_colors;
  string measure_name = "flush_all_cycles_spread";

  function new(hyd_env e);
    super.new(e);
  endfunction

  task body();
    addr_t  lines  [$];
    longint start;
    longint took;
    longint cycles;
    env.set_latency(60);
    env.set_backpressure(100, 100);
    wait_ready();
    start_monitors();
    dirty_lines(2048, packed_colors, 1, lines);
    write_lines(lines);
    quiesce();
    env.wait_cycles(50);
    check_caps("dirty lines written", 1, 1);
    flush_and_wait(start, took, 40000);
    wait_memory_idle(100);
    cycles = last_mem_b - start;
    tb_measure(measure_name, real'(cycles), "cycles");
    tb_measure("flush_all_cycles", real'(cycles), "cycles");
    tb_info($sformatf("flush_done %0d cycles after START, last memory B %0d", took, cycles));
    if (BuildName == "array" && cycles > 4400) begin
      tb_miss($sformatf("FLUSH_ALL took %0d cycles to its last B, the target is 4,400", cycles));
    end else if (BuildName != "array") begin
      tb_info("the flush target applies to the array build; figure reported only");
    end
    wait_maint_done();
    pm.maint_done(OpFlushAll, 0, 0, 0, 0);
    check_caps("after FLUSH_ALL", 1, 1);
    finish_checks();
  endtask
endclass

// The flush target with the dirty lines packed into the top eight page colors
class hyd_test_dr14_flush_packed extends hyd_test_flush_target;
  function new(hyd_env e);
    super.new(e);
    packed_colors = 1;
    measure_name  = "flush_all_cycles_packed";
  endfunction
endclass
