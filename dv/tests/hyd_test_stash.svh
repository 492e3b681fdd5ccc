// Stash windows and events: acknowledge latency, pulses, merging, completion queues and the
// fill error of a window write

localparam addr_t CqBase = 40'h8_4000_0000;

class hyd_test_stash_base extends hyd_test_ext;
  function new(hyd_env e);
    super.new(e);
  endfunction

  // A line of the window at base (4 KiB) that lives in the slice given; nth such line
  function addr_t window_line(addr_t base, int unsigned slice, int unsigned nth = 0);
    int unsigned found;
    found = 0;
    for (int i = 0; i < 64; i++) begin
      addr_t a;
      a = base + addr_t'(64 * i);
      if (slice_of(a) == slice) begin
        if (found == nth) return a;
        found++;
      end
    end
    tb_error($sformatf("no line %0d of slice %0d in the window at %010h", nth, slice, base));
    return base;
  endfunction

  // Waits for a pulse of event e beyond the first n seen; returns its cycle or -1
  task wait_pulse(int unsigned e, int unsigned n, longint limit, output longint cycle);
    longint start;
    start = tb_cycle;
    while (event_cycles[e].size() <= n) begin
      env.wait_cycles(1);
      if (tb_cycle - start > limit) begin
        cycle = -1;
        return;
      end
    end
    cycle = event_cycles[e][n];
  endtask

  function int unsigned pulses_except(int unsigned e);
    int unsigned n;
    n = 0;
    for (int i = 0; i < NumEvents; i++) if (i != int'(e)) n += event_cycles[i].size();
    return n;
  endfunction
endclass

// A one-line write to a window gets B within 12 cycles of WLAST on an idle cache
class hyd_test_window_ack_latency extends hyd_test_stash_base;
  function new(hyd_env e);
    super.new(e);
  endfunction

  task body();
    longint worst;
    int unsigned n0;
    worst = 0;
    wait_ready();
    start_monitors();
    set_part(3, 16'h00f0, 16'h0030);
    set_window(5, CqBase, 12, 3, 5);
    n0 = event_cycles[5].size();
    for (int p = 0; p < NumReq; p++) begin
      for (int s = 0; s < NumSlices; s++) begin
        for (int kind = 0; kind < 3; kind++) begin
          hyd_axi_txn t;
          addr_t a;
          longint b;
          a = window_line(CqBase, s, (kind == 2) ? 1 + 2 * p : 2 * p);
          quiesce();
          env.wait_cycles(20);
          case (kind)
            0: t = wr_line(p, a);
            1: t = wr_bytes(p, a + 16, 16);
            default: t = wr_bytes(p, a + 32, 16);
          endcase
          env.wait_txn(t);
          b = t.t_b_valid - t.t_wlast;
          if (b > worst) worst = b;
          if (b > MaxWindowB) begin
            tb_error($sformatf(
                     "window write (%s) on port %0d to slice %0d: B %0d cycles after WLAST",
                     kind == 0 ? "full-line miss" : kind == 1 ? "hit" : "partial miss",
                     p,
                     s,
                     b
                     ));
          end
        end
      end
    end
    quiesce();
    env.wait_cycles(50);
    tb_measure("window_write_b", real'(worst), "cycles");
    tb_measure("window_ack_latency", real'(worst), "cycles");
    if (event_cycles[5].size() - n0 != 3 * NumReq * NumSlices) begin
      tb_error($sformatf(
               "%0d pulses of event 5 for %0d untagged window writes",
               event_cycles[5].size() - n0,
               3 * NumReq * NumSlices
               ));
    end
    finish_checks();
  endtask
endclass

// An untagged window write pulses its event once its line is readable; tagged writes do not
class hyd_test_event_pulse extends hyd_test_stash_base;
  function new(hyd_env e);
    super.new(e);
  endfunction

  task body();
    string kinds[3];
    kinds = '{"hit", "full-line miss", "partial miss"};
    env.set_latency(60);
    wait_ready();
    start_monitors();
    set_part(3, 16'h00f0, 16'h0030);
    set_window(5, CqBase, 12, 3, 5);
    for (int s = 0; s < NumSlices; s++) begin
      for (int kind = 0; kind < 3; kind++) begin
        hyd_axi_txn w;
        hyd_axi_txn r;
        addr_t a;
        int unsigned n0;
        longint pulse;
        line_data_t expected;
        a  = window_line(CqBase, s, kind);
        n0 = event_cycles[5].size();
        if (kind == 0) begin
          w = wr_line(1 % NumReq, a, part_user(3));
          env.wait_txn(w);
        end
        quiesce();
        env.wait_cycles(20);
        if (event_cycles[5].size() != n0) tb_error("a tagged window write pulsed its event");
        case (kind)
          1: w = wr_line(0, a);
          default: w = wr_bytes(0, a + 16 * kind, 16);
        endcase
        wait_pulse(5, n0, 2000, pulse);
        if (pulse < 0) begin
          tb_error(
              $sformatf(
              "no pulse of event 5 after an untagged window write (%s) to slice %0d", kinds[kind], s
              ));
          env.wait_txn(w);
          continue;
        end
        r = rd_line(2 % NumReq, a);
        env.wait_txn(r);
        env.wait_txn(w);
        expected = line_image(a);
        if (r.t_ax <= pulse) tb_error("the polling read was accepted before the pulse");
        expect_bytes(r, expected, $sformatf("read after the pulse (%s, slice %0d)", kinds[kind], s
                     ));
        env.wait_cycles(100);
        if (event_cycles[5].size() != n0 + 1) begin
          tb_error($sformatf(
                   "%0d pulses for one window write (%s, slice %0d)",
                   event_cycles[5].size() - n0,
                   kinds[kind],
                   s
                   ));
        end
      end
    end

    // Tagged writes, whatever their tag, and writes outside the window give no pulse
    begin
      hyd_axi_txn  list[$];
      int unsigned n0;
      n0 = event_cycles[5].size();
      for (int s = 0; s < NumSlices; s++) begin
        list.push_back(wr_bytes(0, window_line(CqBase, s, 4) + 8, 8, part_user(3)));
        list.push_back(wr_bytes(1 % NumReq, window_line(CqBase, s, 5), 8, part_user(1)));
        list.push_back(wr_bytes(2 % NumReq, CqBase + 40'h1000 + 64 * s, 8));
      end
      wait_all(list);
      quiesce();
      env.wait_cycles(200);
      if (event_cycles[5].size() != n0)
        tb_error($sformatf("%0d pulses from tagged or outside writes", event_cycles[5].size() - n0
                 ));
    end
    if (pulses_except(5) != 0)
      tb_error($sformatf("%0d pulses on events other than 5", pulses_except(5)));
    finish_checks();
  endtask
endclass

// Pulses of one event in one cycle merge, and every pulse follows a readable line
class hyd_test_event_merge extends hyd_test_stash_base;
  function new(hyd_env e);
    super.new(e);
  endfunction

  task body();
    int unsigned merged;
    int unsigned trials;
    addr_t base;
    base = CqBase + 40'h1_0000;
    wait_ready();
    start_monitors();
    set_part(3, 16'h00f0, 16'h0030);
    set_window(6, base, 12, 3, 9);
    merged = 0;
    trials = 0;
    if (NumSlices < 2) begin
      tb_error("event merging needs two slices");
      return;
    end
    for (int t = 0; t < 16; t++) begin
      hyd_axi_txn list[$];
      addr_t a;
      addr_t b;
      int unsigned n0;
      int unsigned got;
      a = window_line(base, t % NumSlices, t / NumSlices);
      b = window_line(base, (t + 1) % NumSlices, t / NumSlices + 8);
      list.push_back(wr_line(0, a, part_user(3)));
      list.push_back(wr_line(1, b, part_user(3)));
      wait_all(list);
      list.delete();
      quiesce();
      n0 = event_cycles[9].size();
      list.push_back(wr_bytes(0, a + 8, 8));
      list.push_back(wr_bytes(1, b + 8, 8));
      wait_all(list);
      env.wait_cycles(100);
      got = event_cycles[9].size() - n0;
      trials++;
      if (got == 1) merged++;
      if (got < 1 || got > 2) tb_error($sformatf("%0d pulses for two window writes", got));
      if (got == 2 && event_cycles[9][n0] == event_cycles[9][n0+1])
        tb_error("two pulses recorded in one cycle");
      list.delete();
      list.push_back(rd_line(2 % NumReq, a));
      list.push_back(rd_line(2 % NumReq, b));
      wait_all(list);
    end

    // A two-line burst over two slices gives one or two pulses
    for (int t = 0; t < 4; t++) begin
      hyd_axi_txn  w;
      int unsigned n0;
      int unsigned got;
      n0 = event_cycles[9].size();
      w  = new();
      w.make_line(1, base + 40'h800 + addr_t'(128 * t), 2);
      env.req[0].push(w);
      pm.access(0, w.addr, 0, 1);
      pm.access(0, w.addr + 64, 0, 1);
      env.wait_txn(w);
      env.wait_cycles(100);
      got = event_cycles[9].size() - n0;
      if (got < 1 || got > 2) tb_error($sformatf("%0d pulses for a two-line window burst", got));
    end
    tb_measure("event_merged_trials", real'(merged), "trials");
    tb_info($sformatf("%0d of %0d same-time write pairs gave one merged pulse", merged, trials));
    finish_checks();
  endtask
endclass

// Completion-queue lines installed by zeroing: every completion and every poll hits
class hyd_test_dr15_cq_zeroing extends hyd_test_stash_base;
  function new(hyd_env e);
    super.new(e);
  endfunction

  task body();
    hyd_axi_txn list[$];
    bit [31:0] hits;
    bit [31:0] misses;
    int unsigned polled_hits;
    wait_ready();
    start_monitors();
    set_part(0, 16'hfffc);
    set_part(3, 16'h0003, 16'h0003);
    set_window(0, CqBase, 12, 3, 0);

    // Zeroing with full lines installs the queue in the stash ways without a fill
    for (int i = 0; i < 64; i++)
      list.push_back(wr_line(i % NumReq, CqBase + addr_t'(64 * i), part_user(3), 1));
    wait_all(list);
    list.delete();
    quiesce();
    check_caps("queue zeroed", 1, 4);
    if (event_cycles[0].size() != 0) tb_error("tagged zeroing writes pulsed the event");
    wr(OffCntReadHit + CntStride * 3, 0);
    wr(OffCntReadMiss + CntStride * 3, 0);
    polled_hits = 0;
    for (int k = 0; k < 256; k++) begin
      hyd_axi_txn w;
      hyd_axi_txn r;
      longint pulse;
      int unsigned n0;
      addr_t a;
      a  = CqBase + addr_t'(16 * k);
      n0 = event_cycles[0].size();
      w  = wr_bytes(0, a, 16, 0, 0);
      wait_pulse(0, n0, 2000, pulse);
      if (pulse < 0) begin
        tb_error($sformatf("no event for completion %0d", k));
        env.wait_txn(w);
        continue;
      end
      r = rd_bytes(1 % NumReq, a, 4, 0, 0);
      env.wait_txn(r);
      env.wait_txn(w);
      expect_bytes(r, line_image(a), $sformatf("completion %0d", k));
      if (was_hit(r)) polled_hits++;
    end
    quiesce();
    for (int i = 0; i < 64; i++) begin
      if (env.dram.last_ar.exists(line_of(CqBase + addr_t'(64 * i)))) begin
        tb_error($sformatf("queue line %0d was fetched from memory", i));
      end
    end
    rd(OffCntReadHit + CntStride * 3, hits);
    rd(OffCntReadMiss + CntStride * 3, misses);
    tb_measure("cq_zeroed_read_hits", real'(hits), "reads");
    if (hits != 256 || misses != 0)
      tb_error($sformatf("polls counted %0d hits and %0d misses, 256 hits expected", hits, misses));
    if (polled_hits != 256)
      tb_error($sformatf("%0d of 256 polls hit by their memory traffic", polled_hits));
    check_caps("after the completions", 1, 4);
    finish_checks();
  endtask
endclass

// The fill of an untagged partial window write fails
class hyd_test_dr10_fill_error_window extends hyd_test_stash_base;
  function new(hyd_env e);
    super.new(e);
  endfunction

  task body();
    addr_t base;
    base = CqBase + 40'h2_0000;
    env.set_latency(60);
    wait_ready();
    start_monitors();
    set_part(3, 16'h00f0, 16'h0030);
    set_window(7, base, 12, 3, 7);
    clear_errors();
    for (int s = 0; s < NumSlices; s++) begin
      hyd_axi_txn w;
      hyd_axi_txn r;
      addr_t a;
      line_t l;
      int unsigned n0;
      longint pulse;
      line_data_t merged;
      bit [31:0] v;
      a = window_line(base, s, 0);
      l = line_of(a);
      env.dram.inject_read_error(l, (s % 2) ? RespDecerr : RespSlverr, 1);
      env.dram.partial_strobe_ok[l] = 1;
      watch_line_b(l);
      n0 = event_cycles[7].size();
      w  = wr_bytes(0, a + 16, 16, 0, 0);
      env.wait_txn(w);
      merged = merge_write(env.model.baseline(l), w);
      wait_pulse(7, n0, 3000, pulse);
      quiesce();
      if (pulse < 0)
        tb_error($sformatf("no event after the fill error of a window write in slice %0d", s));
      else if (watch_b_cycle[l] < 0)
        tb_error($sformatf("no memory write of the bytes of a failed fill in slice %0d", s));
      else if (pulse <= watch_b_cycle[l]) begin
        tb_error($sformatf(
                 "event in cycle %0d, before the B of the partial-strobe write in cycle %0d",
                 pulse,
                 watch_b_cycle[l]
                 ));
      end
      if (env.dram.read_line(l) != merged)
        tb_error($sformatf("memory lacks the written bytes of %010h after a failed fill", a));
      rd(OffErrStatus, v);
      if (!v[3]) tb_error("ERR_STATUS.FILL not set after a failed fill");
      expect_reg(OffErrCount + 4 * 3, s + 1, '1, "ERR_COUNT of fills:");
      if (s == 0) begin
        expect_reg(OffErrLogInfo, (ErrKindFill << 4) | 1, 32'h371, "ERR_LOG_INFO:");
        expect_reg(OffErrLogAddrLo, {a[31:6], 6'b0}, '1, "ERR_LOG_ADDR_LO:");
        expect_reg(OffErrLogAddrHi, a[39:32], '1, "ERR_LOG_ADDR_HI:");
      end
      if (env.ctrl.irq !== 1'b1) tb_error("no interrupt after a failed fill");
      r = rd_line(1 % NumReq, a, 0, 1, 0);
      env.wait_txn(r);
      expect_bytes(r, merged, "read after a failed window fill");
    end
    clear_errors();
    if (env.ctrl.irq !== 1'b0) tb_error("interrupt still high after IRQ_STATUS was cleared");
    finish_checks();
  endtask
endclass

// Overlapping windows, default partitions, tags inside windows, and the window PSLVERR rules
class hyd_test_window_rules extends hyd_test_stash_base;
  function new(hyd_env e);
    super.new(e);
  endfunction

  task body();
    hyd_axi_txn list[$];
    addr_t base;
    longint pulse;
    bit [31:0] ctrl;
    base = CqBase + 40'h10_0000;
    wait_ready();
    start_monitors();
    set_part(0, 16'h000f);
    set_part(5, 16'h0f00, 16'h0300);
    set_part(6, 16'h00f0, 16'h0030);
    set_part(7, 16'hf000);
    set_window(2, base, 13, 5, 2);
    set_window(1, base + 40'h1000, 12, 6, 1);

    // The upper half of window 2 lies in window 1, which wins
    list.push_back(wr_bytes(0, base + 40'h1040, 8));
    wait_all(list);
    wait_pulse(1, 0, 1000, pulse);
    if (pulse < 0) tb_error("no pulse of event 1 for the overlap of windows 1 and 2");
    list.push_back(wr_bytes(1 % NumReq, base + 40'h0040, 8));
    wait_all(list);
    wait_pulse(2, 0, 1000, pulse);
    if (pulse < 0) tb_error("no pulse of event 2 for window 2 alone");

    // A tag does not move a line out of its window's partition
    list.push_back(wr_bytes(2 % NumReq, base + 40'h0080, 8, part_user(7)));

    // Untagged lines outside windows use the port's default partition
    set_default_part(NumReq - 1, 7);
    list.push_back(wr_line(NumReq - 1, 40'h0_5000_0000));
    list.push_back(wr_line(0, 40'h0_5000_0040));
    wait_all(list);
    quiesce();
    env.wait_cycles(100);
    check_caps("windows and default partitions", 1, 8);
    if (event_cycles[1].size() != 1 || event_cycles[2].size() != 1) begin
      tb_error($sformatf(
               "events 1 and 2 pulsed %0d and %0d times, once each expected",
               event_cycles[1].size(),
               event_cycles[2].size()
               ));
    end

    // Sizes outside 6 to 20 and unaligned bases are refused
    rd(OffCqwinCtrl + WinStride * 2, ctrl);
    wr(OffCqwinCtrl + WinStride * 2, (ctrl & ~32'h1f00) | (5 << 8), 1);
    wr(OffCqwinCtrl + WinStride * 2, (ctrl & ~32'h1f00) | (21 << 8), 1);
    expect_reg(OffCqwinCtrl + WinStride * 2, ctrl, '1, "CQWIN_CTRL after refused sizes:");
    wr(OffCqwinBaseLo + WinStride * 2, {base[31:12] + 20'h1, 12'h0}, 1);
    expect_reg(OffCqwinBaseLo + WinStride * 2, {base[31:6], 6'b0}, '1,
               "CQWIN_BASE_LO after a refused base:");
    wr(OffCqwinBaseLo + WinStride * 3, 32'h0000_0040);
    wr(OffCqwinCtrl + WinStride * 3, (12 << 8) | 1, 1);
    wr(OffCqwinCtrl + WinStride * 3, (6 << 8) | 1);
    pm.win_en[3] = 1;
    pm.win_base[3] = 40'h40;
    pm.win_size_log2[3] = 6;

    // A disabled window no longer pulses
    wr(OffCqwinCtrl + WinStride * 1, {3'b0, 5'd1, 4'b0, 4'd6, 3'b0, 5'd12, 8'h0});
    pm.win_en[1] = 0;
    begin
      hyd_axi_txn  w;
      int unsigned n1;
      int unsigned n2;
      n1 = event_cycles[1].size();
      n2 = event_cycles[2].size();
      w  = wr_bytes(0, base + 40'h1100, 8);
      env.wait_txn(w);
      env.wait_cycles(100);
      if (event_cycles[1].size() != n1) tb_error("a disabled window pulsed its event");
      if (event_cycles[2].size() != n2 + 1)
        tb_error("window 2 did not take the line of the disabled window 1");
    end
    quiesce();
    check_caps("after disabling window 1", 1, 8);
    finish_checks();
  endtask
endclass

// Completion queues under background load: the queues' partition hits in 99.5% of polls
class hyd_test_cq_hit_rate extends hyd_test_stash_base;
  int unsigned completions = 50000;
  int unsigned queues = 24;
  int unsigned entries = 256;
  bit background_on;

  function new(hyd_env e);
    super.new(e);
  endfunction

  // Load from the other ports: half reads, half writes, of one or two lines
  task background();
    while (background_on) begin
      env.wait_cycles(1);
      for (int p = 2; p < NumReq; p++) begin
        for (int dir = 0; dir < 2; dir++) begin
          if (chance(30) && (dir ? env.req[p].aw_q.size() : env.req[p].ar_q.size()) < 6) begin
            hyd_axi_txn t;
            addr_t a;
            bit [ReqUserWidth-1:0] users[3];
            users = '{part_user(1), part_user(2), 6'h0};
            if (chance(60)) a = 40'h00_2000_0000 + addr_t'($urandom_range(4095, 0) * 64);
            else a = 40'h10_0000_0000 + ((addr_t'($urandom) << 6) & 40'h3fff_ffc0);
            t = new();
            t.make_line(dir, a, 1);
            if ((a & 40'hfc0) != 40'hfc0 && chance(30)) t.len = 3;
            t.user = users[$urandom_range(2, 0)];
            t.id   = 8'($urandom_range(7, 0));
            if (dir) t.fill_write_data(100);
            env.req[p].push(t);
          end
        end
      end
    end
  endtask

  task body();
    hyd_axi_txn list[$];
    hyd_axi_txn wr_q[];
    hyd_axi_txn rd_q[];
    int unsigned state[];
    int unsigned pulses_before[];
    longint issued_at[];
    int unsigned issued;
    int unsigned done;
    int unsigned fill_hits;
    int unsigned lost;
    bit [31:0] hits;
    bit [31:0] misses;
    real rate;
    longint t0;
    int unsigned plus;
    if ($value$plusargs("CQ_COMPLETIONS=%d", plus)) completions = plus;
    wr_q = new[queues];
    rd_q = new[queues];
    state = new[queues];
    pulses_before = new[queues];
    issued_at = new[queues];
    env.set_latency(60);
    wait_ready();
    start_monitors();
    set_part(0, 16'hfffc);
    set_part(1, 16'hfffc);
    set_part(2, 16'hfffc);
    set_part(3, 16'h0003, 16'h0003);
    for (int q = 0; q < int'(queues); q++) set_window(q, CqBase + addr_t'(q * 4096), 12, 3, q);

    // Firmware zeroes every queue with full-line writes
    for (int q = 0; q < int'(queues); q++) begin
      for (int i = 0; i < 64; i++) begin
        while (env.req[i%2].aw_q.size() > 8) env.wait_cycles(1);
        void'(wr_line(i % 2, CqBase + addr_t'(q * 4096 + 64 * i), part_user(3), 1));
      end
    end
    env.wait_ports_idle();
    quiesce();
    check_caps("queues zeroed", 1, 4);
    wr(OffCntReadHit + CntStride * 3, 0);
    wr(OffCntReadMiss + CntStride * 3, 0);

    // Completions round robin over the queues, each polled after its event
    background_on = 1;
    fork
      background();
    join_none
    issued = 0;
    done = 0;
    fill_hits = 0;
    lost = 0;
    t0 = tb_cycle;
    while (done < completions) begin
      env.wait_cycles(1);
      if (issued < completions && env.req[0].aw_q.size() < 4) begin
        int unsigned q;
        q = issued % queues;
        if (state[q] == 0) begin
          addr_t a;
          a = CqBase + addr_t'(q * 4096 + 16 * ((issued / queues) % entries));
          pulses_before[q] = event_cycles[q].size();
          wr_q[q] = wr_bytes(0, a, 16, 0, 0);
          issued_at[q] = tb_cycle;
          state[q] = 1;
          issued++;
        end
      end
      for (int q = 0; q < int'(queues); q++) begin
        if (state[q] == 1) begin
          if (event_cycles[q].size() > pulses_before[q]) begin
            rd_q[q]  = rd_bytes(1, wr_q[q].addr, 4, 0, 0);
            state[q] = 2;
          end else if (tb_cycle - issued_at[q] > 3000) begin
            tb_error($sformatf("no event %0d for the completion at %010h", q, wr_q[q].addr));
            lost++;
            state[q] = 3;
          end
        end else if (state[q] == 2 && rd_q[q].t_last_r >= 0 && wr_q[q].t_b >= 0) begin
          int unsigned lo;
          int unsigned hi;
          rd_q[q].beat_lanes(0, lo, hi);
          for (int unsigned b = lo; b <= hi; b++) begin
            if (rd_q[q].rdata_seen[0][b*8+:8] != wr_q[q].wdata[0][b*8+:8]) begin
              tb_error($sformatf(
                       "poll of %010h after its event returned %02h for byte %0d, written %02h",
                       wr_q[q].addr,
                       rd_q[q].rdata_seen[0][b*8+:8],
                       b,
                       wr_q[q].wdata[0][b*8+:8]
                       ));
              break;
            end
          end
          if (was_hit(rd_q[q])) fill_hits++;
          state[q] = 0;
          done++;
        end else if (state[q] == 3 && wr_q[q].t_b >= 0) begin
          state[q] = 0;
          done++;
        end
      end
    end
    background_on = 0;
    quiesce();
    rd(OffCntReadHit + CntStride * 3, hits);
    rd(OffCntReadMiss + CntStride * 3, misses);
    rate = (hits + misses) ? 100.0 * hits / (hits + misses) : 0.0;
    tb_measure("cq_hit_rate", rate, "percent");
    tb_measure("cq_read_hit_rate", rate, "percent");
    tb_measure("cq_hit_rate_by_fill", 100.0 * fill_hits / completions, "percent");
    tb_measure("cq_completion_cycles", real'(tb_cycle - t0), "cycles");
    tb_info($sformatf(
            "%0d completions, %0d read hits and %0d misses counted, %0d lost",
            completions,
            hits,
            misses,
            lost
            ));
    if (hits + misses < completions - lost)
      tb_error($sformatf("only %0d polls counted for %0d completions", hits + misses, completions));
    if (rate < 99.5)
      tb_miss($sformatf("completion-queue hit rate %0.2f%%, the target is 99.5%%", rate));
    check_caps("after the completions", 0, 4);
    finish_checks();
  endtask
endclass

// The same run with fewer completions, for the regular test list
class hyd_test_cq_hit_rate_short extends hyd_test_cq_hit_rate;
  function new(hyd_env e);
    super.new(e);
    completions = 5000;
  endfunction
endclass
