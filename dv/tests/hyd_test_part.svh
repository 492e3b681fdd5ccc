// Partition tests: way and stash masks, small dirty caps, cap rejection and the high watermark

class hyd_test_partition_ways extends hyd_test_ext;
  function new(hyd_env e);
    super.new(e);
  endfunction

  task body();
    hyd_axi_txn list[$];
    bit [ReqUserWidth-1:0] users[$];
    int unsigned n;
    n = NumSlices;
    wait_ready();
    start_monitors();
    set_part(0, 16'h8000);
    set_part(1, 16'h000f);
    set_part(2, 16'h00f0);
    set_part(3, 16'h0f00, 16'h0300);
    set_part(5, 16'h7000, 16'h7000, CacheLines, MaxLineLimit, NumSlices);

    // Six lines of partition 1 in one set of each slice keep four, in its four ways
    for (int s = 0; s < NumSlices; s++) begin
      for (int k = 0; k < 6; k++)
      list.push_back(wr_line(k % NumReq, addr_of(s, 100 + s, 1 + k), part_user(1), 0, 0));
    end
    wait_all(list);
    list.delete();
    quiesce();
    expect_counts("partition 1 in four ways", 1, 4 * n, 4 * n, 0);

    // Partition 2 has its own ways, so partition 1 keeps its lines
    for (int s = 0; s < NumSlices; s++) begin
      for (int k = 0; k < 3; k++)
      list.push_back(wr_line(k % NumReq, addr_of(s, 100 + s, 11 + k), part_user(2), 0, 0));
    end
    wait_all(list);
    list.delete();
    quiesce();
    expect_counts("partition 2 beside partition 1", 2, 3 * n, 3 * n, 0);
    expect_counts("partition 1 after partition 2", 1, 4 * n, 4 * n, 0);

    // Partition 3: stash lines in its two stash ways, ordinary lines in the other two
    for (int s = 0; s < NumSlices; s++) begin
      for (int k = 0; k < 3; k++)
      list.push_back(wr_line(k % NumReq, addr_of(s, 100 + s, 21 + k), part_user(3, 1), 0, 0));
    end
    wait_all(list);
    list.delete();
    quiesce();
    expect_counts("partition 3 stash lines", 3, 2 * n, 2 * n, 2 * n);
    for (int s = 0; s < NumSlices; s++) begin
      for (int k = 0; k < 3; k++)
      list.push_back(wr_line(k % NumReq, addr_of(s, 100 + s, 31 + k), part_user(3), 0, 0));
    end
    wait_all(list);
    list.delete();
    quiesce();
    expect_counts("partition 3 ordinary lines", 3, 4 * n, 4 * n, 2 * n);
    expect_counts("partition 1 after partition 3", 1, 4 * n, 4 * n, 0);
    expect_counts("partition 2 after partition 3", 2, 3 * n, 3 * n, 0);

    // Partition 4 is uncached: its writes go to memory and nothing is installed
    for (int s = 0; s < NumSlices; s++) begin
      addr_t a;
      a = addr_of(s, 150 + s, 3);
      list.push_back(wr_line(0, a, part_user(4), 0, 0));
      list.push_back(wr_bytes(1 % NumReq, a + 64 * NumSlices + 8, 16, part_user(4), 0));
    end
    wait_all(list);
    list.delete();
    for (int s = 0; s < NumSlices; s++)
      list.push_back(rd_line(2 % NumReq, addr_of(s, 150 + s, 3), part_user(4), 1, 0));
    wait_all(list);
    list.delete();
    quiesce();
    expect_counts("uncached partition 4", 4, 0, 0, 0);
    for (int s = 0; s < NumSlices; s++) begin
      addr_t a;
      a = addr_of(s, 150 + s, 3);
      if (!memory_matches(line_of(a)) || !memory_matches(line_of(a + 64 * NumSlices))) begin
        tb_error($sformatf("uncached partition 4: the writes near %010h are not in memory", a));
      end
    end

    // Partition 5 may hold one stash line per slice; the others install as ordinary lines
    for (int s = 0; s < NumSlices; s++) begin
      for (int k = 0; k < 3; k++) begin
        list.push_back(wr_line(0, addr_of(s, 200 + s, 41 + k), part_user(5, 1), 0, 0));
        wait_all(list);
      end
    end
    list.delete();
    quiesce();
    expect_counts("partition 5 past its stash limit", 5, 3 * n, 3 * n, n);

    // Everything reads back, evicted lines from memory
    for (int s = 0; s < NumSlices; s++) begin
      for (int k = 0; k < 6; k++)
      list.push_back(rd_line(k % NumReq, addr_of(s, 100 + s, 1 + k), part_user(1), 1, 0));
    end
    wait_all(list);
    list.delete();
    quiesce();
    expect_counts("partition 1 after reading six lines", 1, 4 * n, -1, 0);
    expect_counts("partition 2 after partition 1 reads", 2, 3 * n, 3 * n, 0);
    check_caps("directed phases");

    // Traffic from several partitions keeps every partition inside its ways
    users = '{
        part_user(1),
        part_user(2),
        part_user(3),
        part_user(3, 1),
        part_user(4),
        part_user(5, 1),
        6'h0
    };
    knobs.user_percent = 0;
    tagged_traffic(3000, 30, users);
    quiesce();
    check_caps("after traffic");
    for (int p = 0; p < 6; p++) begin
      bit [31:0] valid;
      bit [31:0] stash;
      rd(OffCntValid + CntStride * p, valid);
      rd(OffCntStash + CntStride * p, stash);
      if (valid > $countones(pm.ways[p]) * Cfg.SetsPerSlice * n) begin
        tb_error($sformatf(
                 "partition %0d holds %0d lines in %0d ways", p, valid, $countones(pm.ways[p])));
      end
      if (stash > $countones(
              pm.ways[p] & pm.stash_ways[p]
          ) * Cfg.SetsPerSlice * n || stash > pm.share(
              pm.stash_limit[p]
          ) * n) begin
        tb_error($sformatf("partition %0d holds %0d stash lines", p, stash));
      end
    end
    expect_counts("uncached partition 4 after traffic", 4, 0, 0, 0);
    finish_checks();
  endtask
endclass

// Lines left in ways that a shrunk mask excludes still hit, count, and are written back
class hyd_test_way_mask_shrink extends hyd_test_ext;
  function new(hyd_env e);
    super.new(e);
  endfunction

  task body();
    hyd_axi_txn  list[$];
    int unsigned n;
    n = NumSlices;
    wait_ready();
    start_monitors();
    set_part(0, 16'h0000);
    set_part(1, 16'h00ff);
    set_part(2, 16'h00ff);

    // Ways 0 to 7 of two sets per slice hold dirty lines of partition 1
    for (int s = 0; s < NumSlices; s++) begin
      for (int k = 1; k <= 8; k++) begin
        list.push_back(wr_line(k % NumReq, addr_of(s, 300 + s, k), part_user(1)));
        list.push_back(wr_line(k % NumReq, addr_of(s, 340 + s, k), part_user(1)));
      end
    end
    wait_all(list);
    list.delete();
    quiesce();
    check_caps("ways 0 to 7 filled", 1);

    // The mask moves to ways 8 to 15; the old lines still hit and count
    set_part(1, 16'hff00);
    for (int s = 0; s < NumSlices; s++) begin
      for (int k = 1; k <= 8; k++)
      list.push_back(rd_line(k % NumReq, addr_of(s, 300 + s, k), part_user(1)));
    end
    wait_all(list);
    foreach (list[i])
      if (!was_hit(list[i]))
        tb_error($sformatf("line outside the new mask missed: %s", list[i].describe()));
    list.delete();
    check_caps("after the mask shrank", 1);

    // New lines go to ways 8 to 15 beside the old ones
    for (int s = 0; s < NumSlices; s++) begin
      for (int k = 11; k <= 18; k++) begin
        list.push_back(wr_line(k % NumReq, addr_of(s, 300 + s, k), part_user(1)));
        list.push_back(wr_line(k % NumReq, addr_of(s, 340 + s, k), part_user(1)));
      end
    end
    wait_all(list);
    list.delete();
    quiesce();
    check_caps("sixteen lines per set", 1);

    // More lines of partition 1 evict only inside its mask, so the old lines stay
    for (int s = 0; s < NumSlices; s++) begin
      for (int k = 21; k <= 24; k++)
      list.push_back(wr_line(k % NumReq, addr_of(s, 300 + s, k), part_user(1), 0, 0));
    end
    wait_all(list);
    list.delete();
    for (int s = 0; s < NumSlices; s++) begin
      for (int k = 1; k <= 8; k++)
      list.push_back(rd_line(k % NumReq, addr_of(s, 300 + s, k), part_user(1), 1, 0));
    end
    wait_all(list);
    foreach (list[i])
      if (!was_hit(list[i]))
        tb_error($sformatf("old line evicted by its own partition: %s", list[i].describe()));
    list.delete();
    quiesce();
    expect_counts("after evictions inside the new mask", 1, 32 * n, 32 * n, 0);

    // Partition 2 allocates in ways 0 to 7 and evicts the old lines, which reach memory
    for (int s = 0; s < NumSlices; s++) begin
      for (int k = 41; k <= 48; k++)
      list.push_back(wr_line(k % NumReq, addr_of(s, 300 + s, k), part_user(2), 0, 0));
    end
    wait_all(list);
    list.delete();
    quiesce();
    expect_counts("old lines evicted by partition 2", 1, 24 * n, 24 * n, 0);
    expect_counts("partition 2 in ways 0 to 7", 2, 8 * n, 8 * n, 0);
    for (int s = 0; s < NumSlices; s++) begin
      for (int k = 1; k <= 8; k++) begin
        if (!memory_matches(line_of(addr_of(s, 300 + s, k)))) begin
          tb_error($sformatf(
                   "evicted line %010h of an excluded way is not in memory", addr_of(s, 300 + s, k)
                   ));
        end
      end
    end

    // FLUSH_ALL writes back the old lines of the other set
    maint(OpFlushAll);
    quiesce();
    for (int s = 0; s < NumSlices; s++) begin
      for (int k = 1; k <= 8; k++) begin
        if (!memory_matches(line_of(addr_of(s, 340 + s, k)))) begin
          tb_error($sformatf(
                   "line %010h of an excluded way is not in memory after FLUSH_ALL",
                   addr_of(
                       s, 340 + s, k
                   )
                   ));
        end
      end
    end
    expect_counts("after FLUSH_ALL", 1, 24 * n, 0, 0);
    expect_counts("after FLUSH_ALL", 2, 8 * n, 0, 0);
    finish_checks();
  endtask
endclass

// Caps of 0, 1 and 3 under traffic: shares of zero write everything through
class hyd_test_dr06_small_caps extends hyd_test_ext;
  function new(hyd_env e);
    super.new(e);
  endfunction

  task body();
    hyd_axi_txn list[$];
    bit [ReqUserWidth-1:0] users[$];
    int unsigned caps[3];
    longint lat_max;
    caps = '{0, 1, 3};
    wait_ready();
    start_monitors();
    set_part(0, 16'h0000);
    set_part(1, 16'h000f, 0, caps[0]);
    set_part(2, 16'h00f0, 0, caps[1]);
    set_part(3, 16'h0f00, 0, caps[2]);

    // A full-line miss, a partial miss and a write hit on a clean line per partition and slice
    for (int p = 1; p <= 3; p++) begin
      for (int s = 0; s < NumSlices; s++) begin
        hyd_axi_txn r;
        list.push_back(wr_line(p % NumReq, addr_of(s, 500 + 8 * p, 1), part_user(p)));
        list.push_back(wr_bytes((p + 1) % NumReq, addr_of(s, 501 + 8 * p, 1) + 16, 16, part_user(p)
                       ));
        r = rd_line((p + 2) % NumReq, addr_of(s, 502 + 8 * p, 1), part_user(p));
        env.wait_txn(r);
        list.push_back(wr_bytes((p + 3) % NumReq, addr_of(s, 502 + 8 * p, 1) + 40, 8, part_user(p)
                       ));
      end
    end
    wait_all(list);
    list.delete();
    quiesce();
    check_caps("directed writes", pm.share(caps[2]) == 0, 4);

    // A zero share writes every dirtying write through to memory
    for (int p = 1; p <= 3; p++) begin
      if (pm.share(caps[p-1]) != 0) continue;
      for (int s = 0; s < NumSlices; s++) begin
        for (int k = 0; k < 3; k++) begin
          addr_t a;
          a = addr_of(s, 500 + 8 * p + k, 1);
          if (!memory_matches(line_of(a))) begin
            tb_error(
                $sformatf(
                "partition %0d with cap %0d: line %010h was not written through", p, caps[p-1], a));
          end
        end
      end
    end

    // Traffic of the three partitions; hits must not wait behind the cleaner
    foreach (env.req[p]) env.req[p].clear_figures();
    users = '{part_user(1), part_user(2), part_user(3)};
    knobs.user_percent = 0;
    tagged_traffic(4000, 35, users);
    quiesce();
    check_caps("after traffic", 0, 4);
    lat_max = 0;
    foreach (env.req[p]) if (env.req[p].hit_wait_max > lat_max) lat_max = env.req[p].hit_wait_max;
    tb_measure("small_caps_max_hit_wait", real'(lat_max), "cycles");
    if (lat_max > MaxHitWait)
      tb_miss($sformatf("a hit waited %0d cycles with small caps", lat_max));

    // An idle hit of each partition takes the specified latency
    for (int p = 1; p <= 3; p++) begin
      for (int s = 0; s < NumSlices; s++) begin
        hyd_axi_txn w;
        hyd_axi_txn r;
        w = wr_line(0, addr_of(s, 900 + p, 77), part_user(p), 0, 0);
        env.wait_txn(w);
        quiesce();
        env.wait_cycles(40);
        r = rd_line(1 % NumReq, addr_of(s, 900 + p, 77), part_user(p), 1, 0);
        env.wait_txn(r);
        if (r.t_first_r - r.t_ax != IdleHitLatency) begin
          tb_error($sformatf(
                   "partition %0d (cap %0d) idle hit in slice %0d took %0d cycles",
                   p,
                   caps[p-1],
                   s,
                   r.t_first_r - r.t_ax
                   ));
        end
      end
    end
    finish_checks();
  endtask
endclass

// A cap below a slice's dirty count answers PSLVERR and keeps the old cap, quiet and under traffic
class hyd_test_cap_reject extends hyd_test_ext;
  bit traffic_on;

  function new(hyd_env e);
    super.new(e);
  endfunction

  task cap_traffic();
    int unsigned k;
    k = 0;
    while (traffic_on) begin
      env.wait_cycles(1);
      for (int p = 0; p < NumReq; p++) begin
        if (env.req[p].aw_q.size() < 3 && chance(40)) begin
          addr_t a;
          a = addr_of(
              $urandom_range(
                  NumSlices - 1, 0
              ),
              16 + $urandom_range(
                  200, 0
              ),
              30 + $urandom_range(
                  3, 0)
          );
          if (chance(50)) void'(wr_line(p, a, part_user(1), 0, 0));
          else void'(wr_bytes(p, a + 8 * $urandom_range(3, 0), 8, part_user(1), 0));
        end
      end
      k++;
    end
  endtask

  task body();
    hyd_axi_txn list[$];
    hyd_axi_txn t;
    bit [31:0] v;
    bit [31:0] cap_now;
    wait_ready();
    start_monitors();
    set_part(0, 16'h0000);
    set_part(1, 16'hffff, 0, 64 << SliceShift);

    // Ten dirty lines in slice 0 and three in the others
    for (int k = 0; k < 10; k++)
      list.push_back(wr_line(k % NumReq, addr_of(0, 10 + k, 5), part_user(1)));
    for (int s = 1; s < NumSlices; s++) begin
      for (int k = 0; k < 3; k++)
      list.push_back(wr_line(k % NumReq, addr_of(s, 10 + k, 5), part_user(1)));
    end
    wait_all(list);
    list.delete();
    quiesce();
    check_caps("thirteen dirty lines", 1, 2);

    // Shares below ten are refused; ten is accepted. Once a slice sits at its cap it may clean
    // the partition, which the specification leaves open, so the counts are bounded from here on.
    wr(OffPartDirtyCap + PartStride, 5 << SliceShift, 1);
    expect_reg(OffPartDirtyCap + PartStride, 64 << SliceShift, '1, "cap after a refused write:");
    wr(OffPartDirtyCap + PartStride, 0, 1);
    wr(OffPartDirtyCap + PartStride, 9 << SliceShift, 1);
    expect_reg(OffPartDirtyCap + PartStride, 64 << SliceShift, '1, "cap after a refused write:");
    wr(OffPartDirtyCap + PartStride, 10 << SliceShift);
    pm.cap[1] = 10 << SliceShift;
    expect_reg(OffPartDirtyCap + PartStride, 10 << SliceShift, '1, "accepted cap:");

    // Writes at the cap keep every slice within it
    t = wr_line(0, addr_of(0, 700, 1), part_user(1), 0, 0);
    env.wait_txn(t);
    t = wr_bytes(1 % NumReq, addr_of(0, 3, 5) + 8, 8, part_user(1), 0);
    env.wait_txn(t);
    quiesce();
    check_caps("at the cap", 0, 2);

    // Cap writes under traffic are accepted or refused whole, and the count keeps below the cap
    wr(OffPartDirtyCap + PartStride, 64 << SliceShift);
    pm.cap[1] = 64 << SliceShift;
    cap_now = 64 << SliceShift;
    traffic_on = 1;
    fork
      cap_traffic();
    join_none
    for (int i = 0; i < 16; i++) begin
      bit [31:0] unused;
      bit err;
      longint a;
      longint d;
      bit [31:0] want;
      env.wait_cycles($urandom_range(300, 50));
      want = $urandom_range(24, 0) << SliceShift;
      apb_access(1, OffPartDirtyCap + PartStride, want, unused, err, a, d);
      rd(OffPartDirtyCap + PartStride, v);
      if (err && v != cap_now)
        tb_error($sformatf("refused cap %0d changed the cap to %0d", want, v));
      if (!err && v != want) tb_error($sformatf("accepted cap %0d reads back %0d", want, v));
      if (!err) cap_now = want;
      pm.cap[1] = cap_now;
      rd(OffCntDirty + CntStride, v);
      if (v > cap_now) tb_error($sformatf("%0d dirty lines under a cap of %0d", v, cap_now));
      tb_info($sformatf(
              "cap %0d under traffic: %s, %0d dirty", want, err ? "refused" : "accepted", v));
    end
    traffic_on = 0;
    quiesce();
    check_caps("after traffic", 0, 2);
    finish_checks();
  endtask
endclass

// The high watermark starts background cleaning until the slice is below its share
class hyd_test_high_watermark extends hyd_test_ext;
  function new(hyd_env e);
    super.new(e);
  endfunction

  task body();
    hyd_axi_txn list[$];
    bit [31:0] dirty;
    bit [31:0] valid;
    int unsigned in_memory;
    int unsigned wm;
    wm = 16;
    wait_ready();
    start_monitors();
    set_part(0, 16'h0000);
    set_part(1, 16'hffff, 0, 64 << SliceShift, wm << SliceShift);
    for (int s = 0; s < NumSlices; s++) begin
      for (int k = 0; k < 40; k++)
      list.push_back(wr_line(k % NumReq, addr_of(s, 10 + k, 9), part_user(1), 0, 0));
    end
    wait_all(list);
    list.delete();
    quiesce();
    env.wait_cycles(3000);
    quiesce();
    rd(OffCntDirty + CntStride, dirty);
    rd(OffCntValid + CntStride, valid);
    tb_measure("dirty_after_high_watermark", real'(dirty), "lines");
    if (dirty > (wm - 1) * NumSlices) begin
      tb_error(
          $sformatf(
          "%0d dirty lines left, the high watermark allows at most %0d", dirty, (wm - 1) * NumSlices
          ));
    end
    if (valid != 40 * NumSlices)
      tb_error($sformatf("%0d valid lines after cleaning, %0d expected", valid, 40 * NumSlices));
    in_memory = 0;
    for (int s = 0; s < NumSlices; s++) begin
      for (int k = 0; k < 40; k++) if (memory_matches(line_of(addr_of(s, 10 + k, 9)))) in_memory++;
    end
    if (in_memory + dirty < 40 * NumSlices) begin
      tb_error(
          $sformatf(
          "only %0d cleaned lines in memory with %0d dirty of %0d", in_memory, dirty, 40 * NumSlices
          ));
    end

    // Cleaned lines stay valid and hit
    for (int s = 0; s < NumSlices; s++) begin
      for (int k = 0; k < 40; k++)
      list.push_back(rd_line(k % NumReq, addr_of(s, 10 + k, 9), part_user(1), 1, 0));
    end
    wait_all(list);
    foreach (list[i])
      if (!was_hit(list[i])) tb_error($sformatf("cleaned line missed: %s", list[i].describe()));
    finish_checks();
  endtask
endclass
