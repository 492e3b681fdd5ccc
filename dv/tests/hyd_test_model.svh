// Directed cases from the protocol models' counterexamples

localparam int unsigned MemEventAr = 0;
localparam int unsigned MemEventAw = 1;
localparam int unsigned MemEventB = 2;
localparam int unsigned MemEventFill = 3;

class hyd_test_model_base extends hyd_test_ext;
  longint ar_log[line_t][$];
  longint aw_log[line_t][$];
  longint b_log[line_t][$];
  longint fill_log[line_t][$];
  bit mem_log_on;

  function new(hyd_env e);
    super.new(e);
  endfunction

  // Memory handshakes by line. We sample before the memory model does, while its current
  // R and B entries still name their lines.
  task start_mem_log();
    if (mem_log_on) return;
    mem_log_on = 1;
    fork
      forever begin
        @(negedge env.ctrl.clk_i);
        #0.95;
        log_mem_cycle();
      end
    join_none
  endtask

  function void log_mem_cycle();
    if (env.ctrl.rst_n !== 1'b1) return;
    foreach (env.mem[m]) begin
      hyd_mem_axi_req_t q;
      hyd_mem_axi_rsp_t s;
      q = env.mem[m].vif.req;
      s = env.mem[m].vif.rsp;
      if (q.ar_valid === 1'b1 && s.ar_ready === 1'b1)
        ar_log[line_t'(q.ar.addr[AddrWidth-1:LineOffsetWidth])].push_back(tb_cycle);
      if (q.aw_valid === 1'b1 && s.aw_ready === 1'b1)
        aw_log[line_t'(q.aw.addr[AddrWidth-1:LineOffsetWidth])].push_back(tb_cycle);
      if (s.b_valid === 1'b1 && q.b_ready === 1'b1 && env.mem[m].b_current >= 0)
        b_log[env.mem[m].bs[env.mem[m].b_current].line].push_back(tb_cycle);
      if (s.r_valid === 1'b1 && q.r_ready === 1'b1 && s.r.last === 1'b1 &&
          env.mem[m].r_current >= 0)
        fill_log[env.mem[m].reads[env.mem[m].r_current].line].push_back(tb_cycle);
    end
  endfunction

  function void mem_events(int unsigned kind, line_t l, ref longint list[$]);
    list.delete();
    case (kind)
      MemEventAr: if (ar_log.exists(l)) list = ar_log[l];
      MemEventAw: if (aw_log.exists(l)) list = aw_log[l];
      MemEventB: if (b_log.exists(l)) list = b_log[l];
      default: if (fill_log.exists(l)) list = fill_log[l];
    endcase
  endfunction

  // First memory event of the line in or after cycle from, or -1
  function longint mem_event_after(int unsigned kind, line_t l, longint from);
    longint list[$];
    mem_events(kind, l, list);
    foreach (list[i]) if (list[i] >= from) return list[i];
    return -1;
  endfunction

  function int unsigned mem_event_count(int unsigned kind, line_t l, longint from);
    longint list[$];
    int unsigned n;
    mem_events(kind, l, list);
    n = 0;
    foreach (list[i]) if (list[i] >= from) n++;
    return n;
  endfunction

  task wait_mem_event(int unsigned kind, line_t l, longint from, output longint cycle,
                      input int unsigned limit = 4000);
    longint start;
    string  names [4];
    names = '{"AR", "AW", "B", "fill"};
    start = tb_cycle;
    cycle = mem_event_after(kind, l, from);
    while (cycle < 0) begin
      env.wait_cycles(1);
      cycle = mem_event_after(kind, l, from);
      if (tb_cycle - start > limit) begin
        tb_error($sformatf(
                 "no memory %s of line %010h within %0d cycles", names[kind], {l, 6'b0}, limit));
        return;
      end
    end
  endtask

  task wait_until(longint cycle);
    while (tb_cycle < cycle) env.wait_cycles(1);
  endtask

  task wait_started(hyd_axi_txn t);
    while (t.t_ax < 0) env.wait_cycles(1);
  endtask

  function int mem_port_of(addr_t a);
    return slice_of(a) / SlicesPerMem;
  endfunction

  function void hold_b(int m, bit hold);
    env.mem[m].b_valid_percent = hold ? 0 : 100;
  endfunction

  // AW and W both held, so every write-back entry stays in the buffer
  function void hold_writes(int m, bit hold);
    env.mem[m].aw_ready_percent = hold ? 0 : 100;
    env.mem[m].w_hold = hold;
  endfunction

  function line_data_t write_data(hyd_axi_txn w);
    return merge_write('0, w);
  endfunction

  // The whole line equals one of two images, never a mix of them
  function int which_image(hyd_axi_txn r, line_data_t first, line_data_t second);
    bit is_first;
    bit is_second;
    is_first  = 1;
    is_second = 1;
    for (int unsigned i = 0; i < r.beats() && i < r.rdata_seen.size(); i++) begin
      addr_t a;
      a = r.beat_addr(i);
      if (r.rdata_seen[i] != first[(a[5]*DataWidth)+:DataWidth]) is_first = 0;
      if (r.rdata_seen[i] != second[(a[5]*DataWidth)+:DataWidth]) is_second = 0;
    end
    if (is_first) return 0;
    if (is_second) return 1;
    return -1;
  endfunction

  // Cache emptied with no traffic, so the partition model can restart from nothing
  task empty_cache(string phase);
    quiesce();
    maint(OpCleanInv);
    quiesce();
    check_caps(phase, 1, 1);
  endtask

  task flush_start_rise(output longint start, output longint rise, input longint limit = 8000);
    longint rises;
    longint took;
    rises = flush_rises;
    maint_start(OpFlushAll, ScopeAllLines, 0, start);
    wait_flush_rise(rises, start, limit, took);
    rise = flush_rise_cycle;
  endtask
endclass

// FLUSH_ALL on a cache with no dirty line, then a partial write miss with a slow fill.
// The write is pushed 0 to 40 cycles after the APB START write begins, which places its AW
// from a few cycles before the START handshake to well after the walkers have finished.
class hyd_test_dr_model_1 extends hyd_test_model_base;
  function new(hyd_env e);
    super.new(e);
  endfunction

  task body();
    int unsigned offsets[$];
    int unsigned written_through;
    offsets = '{0, 1, 2, 3, 4, 5, 6, 7, 8, 10, 12, 16, 24, 40};
    written_through = 0;
    env.set_latency(300);
    wait_ready();
    start_monitors();
    start_mem_log();
    foreach (offsets[i]) begin
      addr_t x;
      line_t l;
      hyd_axi_txn w;
      hyd_axi_txn r;
      longint from;
      longint start;
      longint rise;
      longint took;
      longint rises;
      longint b;
      bit [31:0] dirty;
      x = addr_of(i % NumSlices, 100 + 2 * i, 7 + i);
      l = line_of(x);
      quiesce();
      expect_counts("before FLUSH_ALL", 0, -1, 0);
      snap_watch[l] = 1;
      from = tb_cycle;
      rises = flush_rises;
      fork
        maint_start(OpFlushAll, ScopeAllLines, 0, start);
        begin
          env.wait_cycles(offsets[i]);
          w = wr_bytes(1 % NumReq, x + 16, 16, 0, 0);
        end
      join
      wait_flush_rise(rises, start, 8000, took);
      rise = flush_rise_cycle;
      env.wait_txn(w);
      quiesce();
      wait_maint_done();
      b = mem_event_after(MemEventB, l, from);
      tb_info($sformatf(
              "AW %0d cycles after START, write B in %0d, memory B of the line in %0d, flush_done in %0d",
              w.t_ax - start,
              w.t_b,
              b,
              rise
              ));

      // An acknowledged write is in memory, and its write-through has its B, at flush_done
      rd(OffCntDirty, dirty);
      if (w.t_b < rise) begin
        written_through++;
        if (b < 0 || b >= rise) begin
          tb_error($sformatf(
                   "flush_done in cycle %0d before the B of the write-through of %010h (B in %0d)",
                   rise,
                   x,
                   b
                   ));
        end
        if (snap[l] != line_image(x)) begin
          tb_error($sformatf(
                   "write to %010h acknowledged in cycle %0d is not in memory at flush_done (%0d)",
                   x,
                   w.t_b,
                   rise
                   ));
        end
        if (dirty != 0)
          tb_error($sformatf("CNT_DIRTY %0d after a flush with no later write", dirty));
      end else if (dirty > 1) begin
        tb_error($sformatf("CNT_DIRTY %0d with one write after flush_done", dirty));
      end
      snap_watch.delete(l);

      r = rd_line(2 % NumReq, x, 0, 1, 0);
      env.wait_txn(r);
      expect_line(r, line_image(x), "read after the flush");
      if (dirty != 0) maint(OpClean);
    end
    tb_info($sformatf(
            "%0d of %0d writes were acknowledged before flush_done", written_through, offsets.size()
            ));
    if (written_through == 0) tb_error("no write was acknowledged during the flush");
    finish_checks();
  endtask
endclass

// A partial write miss whose fill answers SLVERR, its bytes held in the write-back buffer by
// a stalled W channel (and then a stalled B), then a read of the line
class hyd_test_dr_model_2 extends hyd_test_model_base;
  function new(hyd_env e);
    super.new(e);
  endfunction

  task body();
    env.set_latency(60);
    wait_ready();
    start_monitors();
    start_mem_log();
    for (int s = 0; s < NumSlices; s++) begin
      for (int hold_after = 0; hold_after < 2; hold_after++) begin
        addr_t x;
        line_t l;
        int m;
        hyd_axi_txn w;
        hyd_axi_txn r;
        hyd_axi_txn r2;
        line_data_t merged;
        longint from;
        longint read_from;
        longint fill;
        longint b;
        longint ar;
        x = addr_of(s, 200 + 2 * hold_after, 20 + s);
        l = line_of(x);
        m = mem_port_of(x);
        env.dram.inject_read_error(l, RespSlverr, 1);
        env.dram.partial_strobe_ok[l] = 1;
        env.mem[m].w_hold = 1;
        from = tb_cycle;
        w = wr_bytes(0, x + 16 + 32 * hold_after, 16, 0, 0);
        env.wait_txn(w);
        wait_mem_event(MemEventFill, l, from, fill);
        env.wait_cycles(10);
        merged = merge_write(env.model.baseline(l), w);

        r = rd_line(1 % NumReq, x, 0, 1, 0);
        read_from = tb_cycle;
        env.wait_cycles(100);
        if (mem_event_after(MemEventAr, l, read_from) >= 0) begin
          tb_error($sformatf("fill read of %010h sent while its partial write-back waits for W", x
                   ));
        end
        if (hold_after) hold_b(m, 1);
        env.mem[m].w_hold = 0;
        if (hold_after) begin
          env.wait_cycles(100);
          if (mem_event_after(MemEventAr, l, read_from) >= 0) begin
            tb_error($sformatf("fill read of %010h sent while its partial write-back waits for B", x
                     ));
          end
          hold_b(m, 0);
        end
        env.wait_txn(r);

        // Memory's bytes merged with the written ones, read after the B
        wait_mem_event(MemEventB, l, from, b);
        ar = mem_event_after(MemEventAr, l, read_from);
        if (ar < 0) begin
          tb_error($sformatf("read of %010h answered without reading memory after the B", x));
        end else if (ar <= b) begin
          tb_error($sformatf("fill read of %010h in cycle %0d, its write's B in %0d", x, ar, b));
        end
        if (r.rresp_seen.size() > 0 && r.rresp_seen[0] == RespOkay)
          expect_line(r, merged, "read after a failed fill");
        tb_info(
            $sformatf(
            "slice %0d: failed fill in %0d, write-back B in %0d, read's AR in %0d", s, fill, b, ar
            ));
        if (env.dram.read_line(l) != merged) begin
          tb_error($sformatf("memory line %010h lacks the bytes of the write whose fill failed", x
                   ));
        end
        r2 = rd_line(2 % NumReq, x, 0, 1, 0);
        env.wait_txn(r2);
        expect_line(r2, merged, "second read after a failed fill");
        clear_errors();
      end
    end
    finish_checks();
  endtask
endclass

// Read misses outstanding when CLEAN_INV of everything starts, with no other traffic. The
// START write is placed from 0 to 120 cycles after the last read's AR.
class hyd_test_dr_model_3 extends hyd_test_model_base;
  function new(hyd_env e);
    super.new(e);
  endfunction

  task body();
    int unsigned  delays[$];
    hyd_bankmap_t map;
    delays = '{0, 2, 4, 8, 30, 120};
    map.enable = 4'hf;
    map.position[0] = 13;
    map.position[1] = 14;
    map.position[2] = 16;
    map.position[3] = 17;
    env.set_latency(300);
    wait_ready();
    start_monitors();
    start_mem_log();
    foreach (delays[i]) begin
      hyd_axi_txn list[$];
      hyd_axi_txn reads[$];
      longint start;
      for (int s = 0; s < NumSlices; s++) begin
        for (int k = 0; k < 3; k++)
        list.push_back(wr_line((s + k) % NumReq, addr_of(s, 20 + 8 * i + k, 1 + i)));
        list.push_back(rd_line((s + 1) % NumReq, addr_of(s, 24 + 8 * i, 1 + i)));
      end
      wait_all(list);
      quiesce();
      for (int s = 0; s < NumSlices; s++) begin
        reads.push_back(rd_line(s % NumReq, addr_of(s, 600 + 4 * i + s % 2, 9 + i), 0, 1, 0));
      end
      foreach (reads[k]) wait_started(reads[k]);
      env.wait_cycles(delays[i]);
      maint_start(OpCleanInv, ScopeAllLines, 0, start);
      wait_maint_done();
      wait_all(reads);
      pm.maint_done(OpCleanInv, ScopeAllLines, 0, 0, 0);
      quiesce();
      check_caps($sformatf("CLEAN_INV %0d cycles after the read misses", delays[i]), 1);
      foreach (list[k])
      if (list[k].write && !memory_matches(line_of(list[k].addr)))
        tb_error($sformatf("dirty line %010h not in memory after CLEAN_INV", list[k].addr));

      // The empty cache takes a bank map, and the reset map again
      wr(OffBankmap, 32'h9190_8e8d);
      tb_bankmap = map;
      expect_reg(OffBankmap, 32'h9190_8e8d);
      if (i + 1 < delays.size()) begin
        wr(OffBankmap, 0);
        tb_bankmap = '0;
      end
    end
    random_traffic(1500, 25);
    finish_checks();
  endtask
endclass

// A dirty line written back by CLEAN_INV with memory's B held, then a read miss on it placed
// 0 to 40 cycles after the write-back's AW
class hyd_test_dr_model_4 extends hyd_test_model_base;
  function new(hyd_env e);
    super.new(e);
  endfunction

  task body();
    int unsigned offsets[$];
    offsets = '{0, 3, 8, 40};
    env.set_latency(60);
    wait_ready();
    start_monitors();
    start_mem_log();
    for (int s = 0; s < NumSlices; s++) begin
      foreach (offsets[j]) begin
        addr_t x;
        line_t l;
        int m;
        hyd_axi_txn w;
        hyd_axi_txn r;
        longint from;
        longint start;
        longint aw;
        longint read_from;
        longint b;
        longint ar;
        x = addr_of(s, 400 + 4 * j + s % 2, 30 + s);
        l = line_of(x);
        m = mem_port_of(x);
        w = wr_line(0, x, 0, 0, 0);
        env.wait_txn(w);
        quiesce();
        hold_b(m, 1);
        from = tb_cycle;
        maint_start(OpCleanInv, ScopeAllLines, 0, start);
        wait_mem_event(MemEventAw, l, from, aw);
        wait_until(aw + offsets[j]);
        r = rd_line(1 % NumReq, x, 0, 1, 0);
        read_from = tb_cycle;
        env.wait_cycles(150);
        if (mem_event_after(MemEventAr, l, read_from) >= 0) begin
          tb_error($sformatf("fill read of %010h sent while its write-back waits for B", x));
        end
        hold_b(m, 0);
        env.wait_txn(r);
        wait_mem_event(MemEventB, l, from, b);
        ar = mem_event_after(MemEventAr, l, read_from);
        if (ar >= 0 && ar <= b) begin
          tb_error($sformatf("fill read of %010h in cycle %0d, its write-back's B in %0d", x, ar, b
                   ));
        end
        expect_line(r, write_data(w), "read after a CLEAN_INV write-back");
        tb_info($sformatf(
                "slice %0d: write-back AW in %0d, read pushed in %0d, B in %0d, fill read in %0d",
                s,
                aw,
                read_from,
                b,
                ar
                ));
        wait_maint_done();
        if (env.dram.read_line(l) != write_data(w))
          tb_error($sformatf("memory line %010h lacks the written-back data", x));
      end
    end
    finish_checks();
  endtask
endclass

// A full-line write placed around the START of CLEAN_INV with memory's AW and W held, then a
// read miss 4 or 40 cycles after the write's B, with the W beats let go slowly 0 to 3 cycles
// after the read's AR. The write's AW goes from 15 cycles before the START handshake to 4
// after it, so that some writes are still in their MSHR when the operation marks them and
// are written through. The two oldest unsent entries are read ahead into the send queue and
// are no longer copied, so every other round first queues two write-throughs of partition 1
// (cap zero) ahead of the line.
class hyd_test_dr_model_5 extends hyd_test_model_base;
  function new(hyd_env e);
    super.new(e);
  endfunction

  task body();
    int offsets[$];
    int unsigned copies;
    int unsigned waited;
    int index;
    offsets = '{-12, -11, -10, -9, -8, -7, -6, -5, -4, -3, -2, -1, 2, 8};
    copies  = 0;
    waited  = 0;
    index   = 0;
    env.set_latency(60);
    wait_ready();
    start_monitors();
    start_mem_log();
    set_part(1, 16'hffff, 0, 0);
    foreach (offsets[j]) begin
      for (int ahead = 0; ahead <= 2; ahead += 2) begin
        addr_t x;
        line_t l;
        int m;
        int s;
        hyd_axi_txn list[$];
        hyd_axi_txn w;
        hyd_axi_txn r;
        longint from;
        longint start;
        longint let_go;
        longint read_from;
        longint ar;
        longint first_aw;
        s = index % NumSlices;
        x = addr_of(s, 500 + index, 40 + index);
        l = line_of(x);
        m = mem_port_of(x);
        index++;
        hold_writes(m, 1);
        for (int k = 0; k < ahead; k++)
        list.push_back(wr_line(k % NumReq, addr_of(s, 700 + 2 * index + k, 5), part_user(1)));
        wait_all(list);
        from = tb_cycle;
        fork
          begin
            if (offsets[j] < 0) env.wait_cycles(-offsets[j]);
            maint_start(OpCleanInv, ScopeAllLines, 0, start);
          end
          begin
            if (offsets[j] > 0) env.wait_cycles(offsets[j]);
            w = wr_line(0, x, 0, 0, 0);
          end
        join
        env.wait_txn(w);
        env.wait_cycles(j % 2 ? 40 : 4);
        r = rd_line(1 % NumReq, x, 0, 1, 0);
        wait_started(r);
        read_from = r.t_ax;
        env.wait_cycles(index % 4);
        let_go = tb_cycle;
        hold_writes(m, 0);
        env.mem[m].w_ready_percent = 25;
        env.wait_txn(r);
        env.mem[m].w_ready_percent = 100;
        expect_line(r, write_data(w), "read while the written-through line drains");
        wait_maint_done();
        quiesce();

        // A line whose AW left only when we let go was in the buffer for the whole read
        ar = mem_event_after(MemEventAr, l, read_from);
        first_aw = mem_event_after(MemEventAw, l, from);
        tb_info($sformatf(
                "AW %0d cycles after START, read %0d after B, %0d entries ahead; first write of the line in %0d, W let go in %0d; read %s",
                w.t_ax - start,
                r.t_ax - w.t_b,
                ahead,
                first_aw,
                let_go,
                ar < 0 ? "served without a fill read" : $sformatf(
                    "with a fill read in %0d", ar
                )
                ));
        if (first_aw >= 0 && first_aw <= let_go + 60) begin
          if (ar < 0) begin
            copies++;
          end else if (ahead == 0) begin
            waited++;
          end else begin
            tb_error($sformatf(
                     "read of %010h sent a fill read in %0d instead of copying the full line that waited behind %0d entries until %0d",
                     x,
                     ar,
                     ahead,
                     first_aw
                     ));
          end
        end
        empty_cache("after CLEAN_INV with no traffic");
        if (!memory_matches(l)) tb_error($sformatf("line %010h not in memory after CLEAN_INV", x));
      end
    end
    tb_info($sformatf(
            "%0d of %0d rounds read a written-through line by a copy, %0d waited for its B from the send queue",
            copies,
            index,
            waited
            ));
    if (copies == 0) tb_error("no round read a written-through line from the buffer");
    finish_checks();
  endtask
endclass

typedef struct {
  int unsigned ahead;
  int unsigned lead;
  int unsigned gap;
  bit evict;
} hyd_model_6_case_t;

// Two write-back entries of one line: a marked MSHR's write at its fill under CLEAN_INV, then
// a second write to the line and the walker's write-back of it, then a read miss. Dirty lines
// in lower sets and a slow W channel delay the walker, the START is placed some cycles before
// the fill returns, and memory's AW and W are held from some cycles after the second write
// until after the read. In the last cases they are held from the START on, so the walker's
// write-backs of the lowest sets fill the send queue first, and misses to the set evict the
// line after the second write, so an eviction takes the walker's place. Which entries exist
// at the read depends on the case, and each case reports it. The read must return both
// writes in every case, and must copy when a write of the line waits behind the send queue.
class hyd_test_dr_model_6 extends hyd_test_model_base;
  function new(hyd_env e);
    super.new(e);
  endfunction

  task body();
    hyd_model_6_case_t cases[$];
    int unsigned two_entries;
    int latency;
    latency = 200;
    two_entries = 0;
    for (int ahead = 8; ahead <= 24; ahead += 8) begin
      for (int lead = 40; lead <= 120; lead += 80) begin
        for (int gap = 20; gap <= 200; gap += 180) cases.push_back('{ahead, lead, gap, 0});
      end
    end
    for (int ahead = 0; ahead <= 8; ahead += 4) cases.push_back('{ahead, 40, 0, 1});
    env.set_latency(latency);
    wait_ready();
    start_monitors();
    start_mem_log();
    foreach (cases[c]) begin
      addr_t x;
      addr_t y;
      line_t l;
      int m;
      int s;
      int unsigned set;
      hyd_axi_txn list[$];
      hyd_axi_txn w1;
      hyd_axi_txn w2;
      hyd_axi_txn r;
      line_data_t expected;
      longint from;
      longint ar;
      longint fill;
      longint start;
      longint let_go;
      longint read_ar;
      int unsigned queued;
      bit copied;
      s   = c % NumSlices;
      set = 900 + c;
      x   = addr_of(s, set, 60);
      y   = addr_of(s, set, 61);
      l   = line_of(x);
      m   = mem_port_of(x);

      // Dirty lines ahead of the walker, and one in the line's own set
      for (int k = 0; k < int'(cases[c].ahead); k++) begin
        int unsigned ahead_set;
        ahead_set = cases[c].evict ? 2 + 2 * k : 100 + 4 * k + c % 4;
        list.push_back(wr_line(k % NumReq, addr_of(s, ahead_set, 62 + c), 0, 0, 0));
      end
      list.push_back(wr_line(0, y, 0, 0, 0));
      wait_all(list);
      quiesce();

      from = tb_cycle;
      w1   = wr_bytes(0, x + 8, 16, 0, 0);
      wait_mem_event(MemEventAr, l, from, ar);
      wait_until(ar + latency - cases[c].lead);
      env.mem[m].w_ready_percent = 10;
      if (cases[c].evict) hold_writes(m, 1);
      maint_start(OpCleanInv, ScopeAllLines, 0, start);
      wait_mem_event(MemEventFill, l, from, fill);
      env.wait_cycles(cases[c].evict ? 30 : 8);
      w2 = wr_bytes(1 % NumReq, x + 40, 16, 0, 0);
      env.wait_txn(w2);
      if (cases[c].evict) begin
        list.delete();
        for (int k = 0; k < 3 * int'(Cfg.NumWays); k++)
        list.push_back(rd_line(k % NumReq, addr_of(s, set, 300 + k), 0, 1, 0));
        wait_all(list);
      end else begin
        env.wait_cycles(cases[c].gap);
        hold_writes(m, 1);
      end
      env.wait_cycles(2);
      r = rd_line(2 % NumReq, x, 0, 1, 0);
      env.wait_cycles(100);
      copied = r.t_last_r >= 0;
      let_go = tb_cycle;
      hold_writes(m, 0);
      env.mem[m].w_ready_percent = 100;
      env.wait_txn(r);
      env.wait_txn(w1);
      expected = merge_write(merge_write(env.model.baseline(l), w1), w2);
      expect_line(r, expected, "read after two write-backs of the line");
      wait_maint_done();
      quiesce();

      // Writes of the line that waited in the buffer while AW was held
      queued = 0;
      foreach (aw_log[l][i]) if (aw_log[l][i] >= let_go && aw_log[l][i] <= let_go + 40) queued++;
      read_ar = mem_event_after(MemEventAr, l, r.t_ax);
      if (queued >= 2) two_entries++;
      tb_info($sformatf(
              "case %0d: %0d lines ahead, START %0d cycles before the fill, %s: %0d writes of the line %0d in all, read %s",
              c,
              cases[c].ahead,
              fill - start,
              cases[c].evict ? "held from the START, line evicted" : $sformatf(
                  "held %0d cycles after the second write", cases[c].gap
              ),
              queued,
              mem_event_count(
                  MemEventAw, l, from
              ),
              copied ? "answered while held" : (read_ar < 0 ? "answered after the hold" : $sformatf(
                  "with a fill read in %0d", read_ar
              ))
              ));
      if (cases[c].evict && cases[c].ahead >= 2 && queued >= 1 && read_ar >= 0) begin
        tb_error($sformatf(
                 "read of %010h sent a fill read in %0d while %0d full writes of the line waited in the write-back buffer",
                 x,
                 read_ar,
                 queued
                 ));
      end
      empty_cache("after CLEAN_INV with no traffic");
      if (env.dram.read_line(l) != expected)
        tb_error($sformatf("memory line %010h lacks one of the two writes", x));
    end
    tb_info($sformatf(
            "%0d of %0d cases held two writes of the line in the buffer at the read",
            two_entries,
            cases.size()
            ));
    finish_checks();
  endtask
endclass

// A partial write miss, a full-line write to the line before its long fill returns, and
// many short misses that take and free every MSHR while that fill is out
class hyd_test_dr_model_7 extends hyd_test_model_base;
  function new(hyd_env e);
    super.new(e);
  endfunction

  task body();
    int unsigned offsets[$];
    offsets = '{2, 20, 100};
    wait_ready();
    start_monitors();
    start_mem_log();
    for (int s = 0; s < NumSlices; s++) begin
      foreach (offsets[j]) begin
        addr_t x;
        line_t l;
        hyd_axi_txn pw;
        hyd_axi_txn fw;
        hyd_axi_txn r;
        hyd_axi_txn list[$];
        hyd_axi_txn writes[$];
        longint from;
        longint ar;
        longint fill;
        longint last_other;
        x = addr_of(s, 700 + 4 * j + s % 2, 70 + s);
        l = line_of(x);
        env.set_latency(400);
        from = tb_cycle;
        pw   = wr_bytes(0, x + 32, 16, 0, 0);
        wait_mem_event(MemEventAr, l, from, ar);

        // Later fills return long before this one
        env.set_latency(20);
        wait_until(ar + offsets[j]);
        fw = wr_line(0, x, 0, 0, 0);
        for (int k = 0; k < 3 * int'(Cfg.NumMshrs); k++) begin
          addr_t a;
          a = addr_of(s, 100 + 2 * k + j % 2, 80 + 3 * s + j);
          if (k % 4 == 3) begin
            hyd_axi_txn w;
            w = wr_bytes((1 + k) % NumReq, a + 8 * (k % 3), 16, 0, 0);
            writes.push_back(w);
            list.push_back(w);
          end else begin
            list.push_back(rd_line((1 + k) % NumReq, a, 0, 1, 0));
          end
        end
        wait_all(list);
        last_other = tb_cycle;
        env.wait_txn(pw);
        env.wait_txn(fw);
        wait_mem_event(MemEventFill, l, from, fill, 1000);
        tb_info($sformatf(
                "slice %0d: full write %0d cycles after the fill read, %0d other requests done by %0d, fill in %0d",
                s,
                offsets[j],
                list.size(),
                last_other,
                fill
                ));
        r = rd_line(2 % NumReq, x, 0, 1, 0);
        env.wait_txn(r);
        expect_line(r, merge_write(merge_write(env.model.baseline(l), pw), fw),
                    "line of the partial then full write");

        // Every other line back, written lines exactly
        list.delete();
        foreach (writes[k]) begin
          hyd_axi_txn rb;
          rb = rd_line((3 + k) % NumReq, writes[k].addr & ~addr_t'(63), 0, 1, 0);
          list.push_back(rb);
        end
        wait_all(list);
        foreach (writes[k]) begin
          expect_line(list[k], merge_write(env.model.baseline(line_of(writes[k].addr)), writes[k]),
                      "line written while the MSHRs were reused");
        end
      end
    end
    env.set_latency(60);
    finish_checks();
  endtask
endclass

// A read miss, then a write to the line from another port 0 to 30 cycles after the read's AR
class hyd_test_dr_model_8 extends hyd_test_model_base;
  function new(hyd_env e);
    super.new(e);
  endfunction

  task body();
    int unsigned offsets[$];
    int unsigned exact;
    offsets = '{0, 2, 4, 8, 12, 16, 30};
    exact   = 0;
    env.set_latency(200);
    wait_ready();
    start_monitors();
    start_mem_log();
    for (int s = 0; s < NumSlices; s++) begin
      for (int full = 0; full < 2; full++) begin
        foreach (offsets[j]) begin
          addr_t x;
          line_t l;
          int p;
          int q;
          hyd_axi_txn r;
          hyd_axi_txn w;
          hyd_axi_txn r2;
          line_data_t old;
          longint from;
          longint ar;
          x = addr_of(s, 200 + 16 * full + 2 * j + s % 2, 90 + s);
          l = line_of(x);
          p = (s + j) % NumReq;
          q = (p + 1) % NumReq;
          old = env.model.baseline(l);
          from = tb_cycle;
          r = rd_line(p, x, 0, 1, 0);
          wait_started(r);
          wait_until(r.t_ax + offsets[j]);
          if (full) w = wr_line(q, x, 0, 0, 0);
          else w = wr_bytes(q, x + 8, 16, 0, 0);
          env.wait_txn(r);
          env.wait_txn(w);

          // A write that arrives while the miss is out waits for it
          ar = mem_event_after(MemEventAr, l, from);
          if (ar >= 0 && w.t_ax > ar) begin
            exact++;
            expect_line(r, old, "read whose miss was out before the write");
          end
          r2 = rd_line((p + 2) % NumReq, x, 0, 1, 0);
          env.wait_txn(r2);
          expect_line(r2, merge_write(old, w), "read after the write");
        end
      end
    end
    tb_info($sformatf("%0d reads had their miss out before the write's AW", exact));
    finish_checks();
  endtask
endclass

// FLUSH_ALL started around the fill pass of a full-line write miss (its AW from 3 cycles
// before the START handshake to 8 after) and of a partial write miss (the START from 7 cycles
// before its fill to 11 after), with no other dirty line and with one dirty line per slice.
// The pass cannot be aimed at S1 from the ports, so the sweep covers the cycles around it.
class hyd_test_dr_model_9 extends hyd_test_model_base;
  function new(hyd_env e);
    super.new(e);
  endfunction

  task body();
    int latency;
    int unsigned case_index;
    latency = 100;
    case_index = 0;
    env.set_latency(latency);
    wait_ready();
    start_monitors();
    start_mem_log();
    for (int others = 0; others < 2; others++) begin
      for (int partial = 0; partial < 2; partial++) begin
        for (int k = 0; k <= 18; k++) begin
          addr_t x;
          line_t l;
          hyd_axi_txn w;
          hyd_axi_txn list[$];
          longint from;
          longint start;
          longint rise;
          longint took;
          longint rises;
          longint ar;
          longint fill;
          bit [31:0] dirty;
          if (!partial && k > 12) continue;
          x = addr_of(case_index % NumSlices, 300 + case_index % 600, 5 + case_index / 600);
          l = line_of(x);
          case_index++;
          if (others) begin
            for (int s = 0; s < NumSlices; s++)
            list.push_back(wr_line(s % NumReq, addr_of(s, 20 + k, 40 + partial), 0, 0, 0));
            wait_all(list);
          end
          quiesce();
          snap_watch[l] = 1;
          from = tb_cycle;
          rises = flush_rises;
          if (partial) begin
            w = wr_bytes(1 % NumReq, x + 16, 16, 0, 0);
            wait_mem_event(MemEventAr, l, from, ar);
            wait_until(ar + latency + k - 10);
            maint_start(OpFlushAll, ScopeAllLines, 0, start);
          end else begin
            fork
              maint_start(OpFlushAll, ScopeAllLines, 0, start);
              begin
                env.wait_cycles(k);
                w = wr_line(1 % NumReq, x, 0, 0, 0);
              end
            join
          end
          wait_flush_rise(rises, start, 8000, took);
          rise = flush_rise_cycle;
          env.wait_txn(w);
          quiesce();
          wait_maint_done();
          fill = mem_event_after(MemEventFill, l, from);
          tb_info($sformatf(
                  "%s write miss, %0d dirty lines: START in %0d, write AW %0d, fill %0d, write B %0d, flush_done %0d",
                  partial ? "partial" : "full-line",
                  others * NumSlices,
                  start,
                  w.t_ax,
                  fill,
                  w.t_b,
                  rise
                  ));

          // No line dirty at flush_done, and the write is in memory
          rd(OffCntDirty, dirty);
          if (w.t_b < rise) begin
            if (dirty != 0)
              tb_error($sformatf("CNT_DIRTY %0d after flush_done with no later write", dirty));
            if (snap[l] != line_image(x)) begin
              tb_error($sformatf(
                       "write to %010h acknowledged in %0d not in memory at flush_done (%0d)",
                       x,
                       w.t_b,
                       rise
                       ));
            end
          end else if (dirty > 1) begin
            tb_error($sformatf("CNT_DIRTY %0d with one write after flush_done", dirty));
          end
          snap_watch.delete(l);
          if (dirty != 0) maint(OpClean);
        end
      end
    end
    finish_checks();
  endtask
endclass

// A cap share of one line, and writes to clean lines of one slice from two ports in the same
// cycle or 1 to 3 cycles apart, in both banks and in one bank, then from every port at once
class hyd_test_dr_model_10 extends hyd_test_model_base;
  function new(hyd_env e);
    super.new(e);
  endfunction

  task one_case(int index, int unsigned count, bit same_bank, int unsigned gap);
    int unsigned s;
    addr_t lines[$];
    hyd_axi_txn list[$];
    int unsigned in_memory;
    bit [31:0] dirty;
    s = index % NumSlices;
    for (int unsigned k = 0; k < count; k++) begin
      int unsigned set;
      set = 40 + 8 * index + (same_bank ? 2 * k : k);
      lines.push_back(addr_of(s, set, 3 + index));
      list.push_back(rd_line(k % NumReq, lines[k]));
    end
    wait_all(list);
    list.delete();
    quiesce();

    // The writes leave their ports in the same cycle, or gap cycles apart
    for (int unsigned k = 0; k < count; k++) begin
      list.push_back(wr_bytes(k % NumReq, lines[k] + 8 * k, 8));
      if (gap > 0 && k + 1 < count) env.wait_cycles(gap);
    end
    wait_all(list);
    quiesce();
    rd(OffCntDirty, dirty);
    in_memory = 0;
    foreach (lines[k]) if (memory_matches(line_of(lines[k]))) in_memory++;
    tb_info($sformatf(
            "%0d writes in %s, %0d cycles apart: CNT_DIRTY %0d, %0d written through",
            count,
            same_bank ? "one bank" : "both banks",
            gap,
            dirty,
            in_memory
            ));
    if (dirty != 1) tb_error($sformatf("CNT_DIRTY %0d with a cap share of one", dirty));
    if (in_memory != count - 1) begin
      tb_error(
          $sformatf(
          "%0d of %0d writes at the cap written through, %0d expected", in_memory, count, count - 1
          ));
    end
    check_caps("writes at the cap", 1, 1);
    maint(OpClean);
    check_caps("after CLEAN", 1, 1);
  endtask

  task body();
    int index;
    index = 0;
    env.set_latency(40);
    wait_ready();
    start_monitors();
    start_mem_log();
    foreach (env.req[p]) env.req[p].w_lead_percent = 100;
    wr(OffPartDirtyCap, 1 << SliceShift);
    pm.cap[0] = 1 << SliceShift;
    for (int same_bank = 0; same_bank < 2; same_bank++) begin
      for (int gap = 0; gap <= 3; gap++) begin
        one_case(index, 2, same_bank, gap);
        index++;
      end
    end
    for (int gap = 0; gap <= 1; gap++) begin
      one_case(index, NumReq, 0, gap);
      index++;
    end
    finish_checks();
  endtask
endclass

// A read miss, then partial writes to the line from the other ports and a second read from
// the first, placed 0 to 150 cycles after the miss's fill read
class hyd_test_dr_model_11 extends hyd_test_model_base;
  function new(hyd_env e);
    super.new(e);
  endfunction

  task body();
    int unsigned offsets[$];
    offsets = '{0, 5, 50, 150};
    env.set_latency(200);
    wait_ready();
    start_monitors();
    start_mem_log();
    for (int s = 0; s < NumSlices; s++) begin
      foreach (offsets[j]) begin
        addr_t x;
        line_t l;
        hyd_axi_txn r1;
        hyd_axi_txn r2;
        hyd_axi_txn r3;
        hyd_axi_txn wa;
        hyd_axi_txn wb;
        line_data_t old;
        longint from;
        longint ar;
        longint fill;
        x = addr_of(s, 800 + 4 * j + s % 2, 110 + s);
        l = line_of(x);
        old = env.model.baseline(l);
        from = tb_cycle;
        r1 = rd_line(0, x, 0, 1, 0);
        wait_mem_event(MemEventAr, l, from, ar);
        wait_until(ar + offsets[j]);
        wa = wr_bytes(1, x + 8, 16, 0, 0);
        wb = wr_bytes(2 % NumReq, x + 40, 8, 0, 0);
        r2 = rd_line(0, x, 0, 1, 0);
        env.wait_txn(r1);
        env.wait_txn(wa);
        env.wait_txn(wb);
        env.wait_txn(r2);
        fill = mem_event_after(MemEventFill, l, from);
        expect_line(r1, old, "read miss ahead of the writes");
        tb_info($sformatf(
                "slice %0d: fill read %0d, writes pushed %0d, fill %0d, write B %0d and %0d, second read done %0d",
                s,
                ar,
                ar + offsets[j],
                fill,
                wa.t_b,
                wb.t_b,
                r2.t_last_r
                ));
        r3 = rd_line(3 % NumReq, x, 0, 1, 0);
        env.wait_txn(r3);
        expect_line(r3, merge_write(merge_write(old, wa), wb), "read after both writes");
      end
    end
    finish_checks();
  endtask
endclass

// Write-back entries nearly used up by write-throughs with memory's W held, then a write
// hit that writes through and the fill pass of a partial write miss into a set of dirty
// lines, 6 cycles apart either way. Partition 1 has a cap of zero, so its writes always
// write through. Partition 0 is at its share of 16 (the pass writes through, and a dirty
// victim would need a second entry) or one below it (the pass installs dirty over a dirty
// victim).
class hyd_test_dr_model_12 extends hyd_test_model_base;
  function new(hyd_env e);
    super.new(e);
  endfunction

  task body();
    int latency;
    int unsigned set_share;
    int index;
    int unsigned installed;
    int unsigned bypassed;
    latency = 120;
    index = 0;
    installed = 0;
    bypassed = 0;
    env.set_latency(latency);
    wait_ready();
    start_monitors();
    start_mem_log();
    set_part(1, 16'hffff, 0, 0);
    for (int share = 16; share <= 17; share++) begin
      wr(OffPartDirtyCap, share << SliceShift);
      pm.cap[0] = share << SliceShift;
      for (int prefill = 13; prefill <= 15; prefill++) begin
        for (int d = -6; d <= 6; d += 2) begin
          int s;
          int m;
          addr_t set_lines[$];
          addr_t clean_lines[$];
          addr_t c;
          addr_t p;
          hyd_axi_txn list[$];
          hyd_axi_txn pw;
          hyd_axi_txn hw;
          longint from;
          longint ar;
          longint fill;
          int unsigned victims;
          bit [31:0] valid;
          bit [31:0] dirty;
          s = index % NumSlices;
          m = mem_port_of(addr_of(s, 0, 1));

          // A set of dirty lines of partition 0, and clean lines of partition 1
          for (int k = 0; k < int'(Cfg.NumWays); k++) begin
            set_lines.push_back(addr_of(s, 20 + index, 1 + k));
            list.push_back(wr_line(k % NumReq, set_lines[k]));
          end
          for (int k = 0; k < prefill; k++) begin
            clean_lines.push_back(addr_of(s, 100 + k, 3 + index));
            list.push_back(rd_line(k % NumReq, clean_lines[k], part_user(1)));
          end
          c = addr_of(s, 300 + index, 3);
          p = addr_of(s, 20 + index, 40);
          list.push_back(rd_line(0, c, part_user(1)));
          wait_all(list);
          list.delete();
          quiesce();

          // Write-throughs wait in the buffer
          env.mem[m].w_hold = 1;
          foreach (clean_lines[k])
          list.push_back(wr_bytes(k % NumReq, clean_lines[k] + 8, 8, part_user(1)));
          env.wait_cycles(40);
          from = tb_cycle;
          pw   = wr_bytes(0, p + 8, 16, 0, 0);
          list.push_back(pw);
          wait_mem_event(MemEventAr, line_of(p), from, ar);
          wait_until(ar + latency + d - 4);
          hw = wr_bytes(1 % NumReq, c + 24, 8, part_user(1));
          list.push_back(hw);
          env.wait_cycles(150);
          env.mem[m].w_hold = 0;
          wait_all(list);
          quiesce();
          fill = mem_event_after(MemEventFill, line_of(p), from);

          // Partition 1 wrote everything through
          expect_counts("partition 1 after the hit", 1, prefill + 1, 0);
          foreach (clean_lines[k])
          if (!memory_matches(line_of(clean_lines[k])))
            tb_error($sformatf("write-through of %010h not in memory", clean_lines[k]));
          if (!memory_matches(line_of(c)))
            tb_error($sformatf("write-through hit on %010h not in memory", c));

          // Partition 0: the pass installed its line over one dirty victim, or wrote it
          // through without installing it
          victims = 0;
          foreach (set_lines[k]) if (memory_matches(line_of(set_lines[k]))) victims++;
          rd(OffCntValid, valid);
          rd(OffCntDirty, dirty);
          tb_info($sformatf(
                  "share %0d, %0d write-throughs waiting, hit %0d cycles from the fill (%0d): %0d victims, CNT_VALID %0d, CNT_DIRTY %0d",
                  share,
                  prefill,
                  d,
                  fill,
                  victims,
                  valid,
                  dirty
                  ));
          if (valid != Cfg.NumWays)
            tb_error($sformatf("CNT_VALID %0d for one full set of partition 0", valid));
          if (share == 16) begin
            if (!memory_matches(line_of(p)))
              tb_error($sformatf("write-through of the filled line %010h not in memory", p));
            if (victims == 1 && dirty == share - 1) installed++;
            else if (victims == 0 && dirty == share) bypassed++;
            else
              tb_error($sformatf(
                       "%0d victims written back with CNT_DIRTY %0d at the cap", victims, dirty));
          end else begin
            if (victims != 1 || dirty != share - 1) begin
              tb_error($sformatf(
                       "fill pass below the cap: %0d victims written back, CNT_DIRTY %0d, expected 1 and %0d",
                       victims,
                       dirty,
                       share - 1
                       ));
            end
          end

          // Nothing lost
          maint(OpCleanInv);
          quiesce();
          check_caps("after CLEAN_INV", 1, 2);
          foreach (set_lines[k])
          if (!memory_matches(line_of(set_lines[k])))
            tb_error($sformatf("line %010h lost", set_lines[k]));
          if (!memory_matches(line_of(p))) tb_error($sformatf("line %010h lost", p));
          index++;
        end
      end
    end
    tb_info($sformatf(
            "at the cap the filled line was installed %0d times and written through without installing %0d times",
            installed,
            bypassed
            ));
    finish_checks();
  endtask
endclass

// A dirty line evicted by misses to its set with memory's B held, then a read miss on it
// placed 0 to 40 cycles after the write-back's AW
class hyd_test_dr_model_13 extends hyd_test_model_base;
  function new(hyd_env e);
    super.new(e);
  endfunction

  task body();
    int unsigned offsets[$];
    offsets = '{0, 2, 8, 40};
    env.set_latency(60);
    wait_ready();
    start_monitors();
    start_mem_log();
    for (int s = 0; s < NumSlices; s++) begin
      foreach (offsets[j]) begin
        addr_t x;
        line_t l;
        int m;
        int unsigned set;
        hyd_axi_txn w;
        hyd_axi_txn r;
        hyd_axi_txn list[$];
        longint from;
        longint aw;
        longint read_from;
        longint b;
        longint ar;
        set = 500 + 4 * j + s % 2;
        x   = addr_of(s, set, 100 + s);
        l   = line_of(x);
        m   = mem_port_of(x);
        w   = wr_line(0, x, 0, 0, 0);
        env.wait_txn(w);
        quiesce();
        hold_b(m, 1);
        from = tb_cycle;
        for (int k = 0; k < 4 * int'(Cfg.NumWays); k++)
        list.push_back(rd_line(1 % NumReq, addr_of(s, set, 200 + 64 * j + k), 0, 1, 0));
        wait_mem_event(MemEventAw, l, from, aw);
        wait_until(aw + offsets[j]);
        r = rd_line(2 % NumReq, x, 0, 1, 0);
        read_from = tb_cycle;
        env.wait_cycles(150);
        if (mem_event_after(MemEventAr, l, read_from) >= 0)
          tb_error($sformatf("fill read of %010h sent while its eviction waits for B", x));
        hold_b(m, 0);
        env.wait_txn(r);
        wait_all(list);
        wait_mem_event(MemEventB, l, from, b);
        ar = mem_event_after(MemEventAr, l, read_from);
        if (ar >= 0 && ar <= b)
          tb_error($sformatf("fill read of %010h in cycle %0d, its eviction's B in %0d", x, ar, b));
        expect_line(r, write_data(w), "read after an eviction");
        tb_info($sformatf(
                "slice %0d: eviction AW %0d, read pushed %0d, B %0d, fill read %0d",
                s,
                aw,
                read_from,
                b,
                ar
                ));
      end
    end
    finish_checks();
  endtask
endclass

// A read hit, and a two-beat partial write to the line from another port pushed 2 cycles
// before to 6 cycles after it. The interface leaves their order free, so the read must
// return the line exactly before or exactly after the write.
class hyd_test_dr_model_14 extends hyd_test_model_base;
  function new(hyd_env e);
    super.new(e);
  endfunction

  function hyd_axi_txn split_write(int port, addr_t line_addr);
    hyd_axi_txn t;
    t = new();
    t.write = 1;
    t.addr = line_addr + 16;
    t.size = 5;
    t.burst = BurstIncr;
    t.len = 1;
    t.id = 5;
    for (int beat = 0; beat < 2; beat++) begin
      beat_t d;
      strb_t s;
      for (int w = 0; w < DataWidth / 32; w++) d[w*32+:32] = $urandom;
      s = beat == 0 ? strb_t'(32'hffff_0000) : strb_t'(32'h0000_ffff);
      t.wdata.push_back(d);
      t.wstrb.push_back(s);
    end
    env.req[port].push(t);
    return t;
  endfunction

  task body();
    int unsigned seen_before;
    int unsigned seen_after;
    seen_before = 0;
    seen_after  = 0;
    env.set_latency(60);
    wait_ready();
    start_monitors();
    start_mem_log();
    foreach (env.req[p]) env.req[p].w_lead_percent = 100;
    for (int s = 0; s < NumSlices; s++) begin
      for (int d = -2; d <= 6; d++) begin
        addr_t x;
        hyd_axi_txn w0;
        hyd_axi_txn r;
        hyd_axi_txn w;
        line_data_t old_line;
        line_data_t new_line;
        int seen;
        x  = addr_of(s, 900 + (d + 2) * 2 + s % 2, 120 + s);
        w0 = wr_line(0, x, 0, 0, 0);
        env.wait_txn(w0);
        r = rd_line(0, x, 0, 1, 0);
        env.wait_txn(r);
        quiesce();
        env.wait_cycles(20);
        old_line = line_image(x);
        if (d < 0) begin
          w = split_write(1 % NumReq, x);
          env.wait_cycles(-d);
          r = rd_line(0, x, 0, 1, 0);
        end else begin
          r = rd_line(0, x, 0, 1, 0);
          env.wait_cycles(d);
          w = split_write(1 % NumReq, x);
        end
        env.wait_txn(r);
        env.wait_txn(w);
        new_line = merge_write(old_line, w);
        seen = which_image(r, old_line, new_line);
        if (!was_hit(r)) tb_error($sformatf("read of %010h missed a resident line", x));
        if (seen < 0) begin
          tb_error($sformatf(
                   "read of %010h with AR in %0d returned a mix of the line before and after the write (AW in %0d)",
                   x,
                   r.t_ax,
                   w.t_ax
                   ));
        end else if (seen == 0) begin
          seen_before++;
        end else begin
          seen_after++;
        end
        tb_info($sformatf(
                "slice %0d: read AR %0d, write AW %0d, read returned the line %s the write",
                s,
                r.t_ax,
                w.t_ax,
                seen == 0 ? "before" : (seen == 1 ? "after" : "mixed with")
                ));
        if (r.t_ax < w.t_ax && seen == 1) begin
          tb_info("the read was placed after a write whose AW followed its AR; the order is free");
        end
      end
    end
    tb_info($sformatf(
            "%0d reads returned the line before the write, %0d after", seen_before, seen_after));
    finish_checks();
  endtask
endclass

function automatic hyd_test_base create_model_test(string name, hyd_env env);
  hyd_test_dr_model_1  t1;
  hyd_test_dr_model_2  t2;
  hyd_test_dr_model_3  t3;
  hyd_test_dr_model_4  t4;
  hyd_test_dr_model_5  t5;
  hyd_test_dr_model_6  t6;
  hyd_test_dr_model_7  t7;
  hyd_test_dr_model_8  t8;
  hyd_test_dr_model_9  t9;
  hyd_test_dr_model_10 t10;
  hyd_test_dr_model_11 t11;
  hyd_test_dr_model_12 t12;
  hyd_test_dr_model_13 t13;
  hyd_test_dr_model_14 t14;
  case (name)
    "dr_model_1": begin
      t1 = new(env);
      return t1;
    end
    "dr_model_2": begin
      t2 = new(env);
      return t2;
    end
    "dr_model_3": begin
      t3 = new(env);
      return t3;
    end
    "dr_model_4": begin
      t4 = new(env);
      return t4;
    end
    "dr_model_5": begin
      t5 = new(env);
      return t5;
    end
    "dr_model_6": begin
      t6 = new(env);
      return t6;
    end
    "dr_model_7": begin
      t7 = new(env);
      return t7;
    end
    "dr_model_8": begin
      t8 = new(env);
      return t8;
    end
    "dr_model_9": begin
      t9 = new(env);
      return t9;
    end
    "dr_model_10": begin
      t10 = new(env);
      return t10;
    end
    "dr_model_11": begin
      t11 = new(env);
      return t11;
    end
    "dr_model_12": begin
      t12 = new(env);
      return t12;
    end
    "dr_model_13": begin
      t13 = new(env);
      return t13;
    end
    "dr_model_14": begin
      t14 = new(env);
      return t14;
    end
    default: return create_corner_test(name, env);
  endcase
endfunction
