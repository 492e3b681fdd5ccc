// Writes to a line of an uncached partition while reads of it keep missing

// Every read of an uncached line misses, so a write that waits for the line's MSHR to answer
// its reads may find a new MSHR of the line with reads in it each time it looks up again.
class hyd_test_uncached_write_under_polling extends hyd_test_stash_base;
  localparam int unsigned UncachedPart = 5;
  localparam int unsigned PollWindow = 9;
  localparam int unsigned PollEvent = 9;
  localparam addr_t WindowBase = 40'h8_6000_0000;
  localparam addr_t TaggedBase = 40'h8_6004_0000;
  localparam int unsigned Drive = 0;
  localparam int unsigned Poller = 1;
  localparam bit [ReqIdWidth-1:0] FirstPollId = 8'h20;
  localparam int unsigned MaxPollDepth = 8;
  localparam int unsigned WritesPerCase = 4;

  // Against a 60-cycle memory a write normally waits for one fill of its line
  localparam int unsigned WriteBound = 2000;

  // Who writes, and how the line gets partition 5
  localparam int unsigned TwoPortWindow = 0;
  localparam int unsigned TwoPortTagged = 1;
  localparam int unsigned OnePortWindow = 2;
  localparam int unsigned NumForms = 3;

  bit polling;
  int unsigned poll_depth;
  addr_t poll_addr;
  bit [ReqUserWidth-1:0] poll_user;
  hyd_axi_txn polls[$];
  hyd_axi_txn poll_slot[MaxPollDepth];

  longint worst_b[NumForms];
  int unsigned writes_done[NumForms];
  int unsigned writes_met_fill[NumForms];

  function new(hyd_env e);
    super.new(e);
  endfunction

  function string form_name(int unsigned form);
    case (form)
      TwoPortWindow: return "two_port_window";
      TwoPortTagged: return "two_port_tagged";
      default: return "one_port_window";
    endcase
  endfunction

  function bit fill_in_flight(line_t l);
    return env.dram.reads_pending.exists(l) && env.dram.reads_pending[l] > 0;
  endfunction

  task poll_loop();
    foreach (poll_slot[k]) poll_slot[k] = null;
    while (polling) begin
      for (int unsigned k = 0; k < poll_depth; k++) begin
        if (poll_slot[k] == null || poll_slot[k].t_last_r >= 0) begin
          poll_slot[k] = rd_line(Poller, poll_addr, poll_user, 1, 0);
          poll_slot[k].id = FirstPollId + k;
          polls.push_back(poll_slot[k]);
        end
      end
      env.wait_cycles(1);
    end
  endtask

  task stop_polling();
    longint start;
    polling = 0;
    start = tb_cycle;
    foreach (polls[i]) begin
      while (polls[i].t_last_r < 0 && tb_cycle - start < WriteBound) env.wait_cycles(1);
      if (polls[i].t_last_r < 0) begin
        tb_error($sformatf("a polling read of %010h has not returned %0d cycles after the polling stopped",
                           poll_addr, WriteBound));
        return;
      end
    end
    polls.delete();
  endtask

  function void report_figures();
    for (int f = 0; f < NumForms; f++) begin
      tb_measure({"uncached_write_b_worst_", form_name(f)}, real'(worst_b[f]), "cycles");
      tb_info($sformatf("%s: %0d writes, %0d of them met a fill of their line in flight",
                        form_name(f), writes_done[f], writes_met_fill[f]));
    end
  endfunction

  // Ends the test at once, because a write that never answers would otherwise hold it
  // until the watchdog
  task abandon();
    polling = 0;
    env.wait_cycles(200);
    report_figures();
    env.finish();
  endtask

  // First polling read accepted after cycle c, once its data is in
  task next_poll_after(longint c, output hyd_axi_txn r);
    longint start;
    start = tb_cycle;
    r = null;
    while (tb_cycle - start < WriteBound) begin
      foreach (polls[i]) begin
        if (polls[i].t_ax > c) begin
          r = polls[i];
          break;
        end
      end
      if (r != null) break;
      env.wait_cycles(1);
    end
    while (r != null && r.t_last_r < 0 && tb_cycle - start < WriteBound) env.wait_cycles(1);
  endtask

  // One 16-byte write with its checks. A write answered late ends the case, and one never
  // answered ends the test.
  task one_write(int unsigned form, int unsigned port, addr_t line, bit [ReqUserWidth-1:0] user,
                 bit windowed, output bit go_on);
    hyd_axi_txn w;
    hyd_axi_txn r;
    line_t l;
    int unsigned n0;
    longint pulse;
    longint latency;
    longint after;
    bit sampled;
    bit met_fill;
    string what;
    go_on = 1;
    l = line_of(line);
    watch_line_b(l);
    n0 = event_cycles[PollEvent].size();
    w = wr_bytes(port, line + addr_t'(16 * $urandom_range(3, 0)), 16, user);
    what = $sformatf("%s write %0d to %010h with %0d reads polling", form_name(form),
                     writes_done[form], w.addr, poll_depth);

    // B within the bound, and whether a fill of the line was out when the data was in
    sampled = 0;
    met_fill = 0;
    while (w.t_b < 0 && tb_cycle - w.t_queued <= WriteBound) begin
      if (!sampled && w.t_wlast >= 0) begin
        sampled = 1;
        met_fill = fill_in_flight(l);
      end
      env.wait_cycles(1);
    end
    if (w.t_b < 0) begin
      tb_error($sformatf("%s: no B within %0d cycles", what, WriteBound));
      stop_polling();
      while (w.t_b < 0 && tb_cycle - w.t_queued <= 2 * WriteBound) env.wait_cycles(1);
      if (w.t_b < 0) begin
        tb_error($sformatf("%s: still no B %0d cycles after it was offered, with the polling stopped",
                           what, 2 * WriteBound));
        worst_b[form] = tb_cycle - w.t_queued;
        abandon();
      end
      tb_info($sformatf("%s: B %0d cycles after it was offered, once the polling had stopped",
                        what, w.t_b - w.t_queued));
      go_on = 0;
    end
    latency = w.t_b - w.t_queued;
    if (latency > worst_b[form]) worst_b[form] = latency;
    writes_done[form]++;
    if (met_fill) writes_met_fill[form]++;
    if (!go_on) return;

    // The pulse of an untagged window write follows the B of its bytes to memory
    after = w.t_b;
    if (windowed) begin
      wait_pulse(PollEvent, n0, WriteBound, pulse);
      if (pulse < 0) begin
        tb_error($sformatf("%s: no pulse of event %0d within %0d cycles of its B", what, PollEvent,
                           WriteBound));
      end else if (watch_b_cycle[l] < 0) begin
        tb_error($sformatf("%s: pulse in cycle %0d with no memory write of the line", what, pulse));
      end else if (pulse <= watch_b_cycle[l] || pulse <= w.t_ax) begin
        tb_error($sformatf("%s: pulse in cycle %0d, AW in cycle %0d, memory B in cycle %0d", what,
                           pulse, w.t_ax, watch_b_cycle[l]));
      end
      if (pulse > after) after = pulse;
    end

    // A poll accepted after the B and the pulse returns the written bytes
    next_poll_after(after, r);
    if (r == null || r.t_last_r < 0) begin
      tb_error($sformatf("%s: no polling read returned after cycle %0d", what, after));
    end else begin
      expect_bytes(r, line_image(line), {what, ", poll after its B"});
    end
  endtask

  task run_case(int unsigned form, int unsigned depth, int unsigned slice, int unsigned nth);
    addr_t line;
    bit windowed;
    bit [ReqUserWidth-1:0] user;
    int unsigned port;
    int unsigned n0;
    int unsigned writes;
    bit go_on;
    windowed = (form != TwoPortTagged);
    line = window_line(windowed ? WindowBase : TaggedBase, slice, nth);
    user = windowed ? 0 : part_user(UncachedPart);
    port = (form == OnePortWindow) ? Poller : Drive;
    n0 = event_cycles[PollEvent].size();
    writes = writes_done[form];

    poll_addr = line;
    poll_user = user;
    poll_depth = depth;
    polling = 1;
    fork
      poll_loop();
    join_none
    env.wait_cycles(300);

    for (int i = 0; i < WritesPerCase; i++) begin
      one_write(form, port, line, user, windowed, go_on);
      if (!go_on) break;
      env.wait_cycles(urange(40, 240));
    end
    if (polling) stop_polling();
    wait_memory_idle();

    // One pulse for each untagged window write, none for tagged writes
    if (event_cycles[PollEvent].size() - n0 != (windowed ? writes_done[form] - writes : 0)) begin
      tb_error($sformatf("%s with %0d reads polling: %0d pulses for %0d writes", form_name(form),
                         depth, event_cycles[PollEvent].size() - n0, writes_done[form] - writes));
    end
    if (!memory_matches(line_of(line)))
      tb_error($sformatf("%s: memory does not hold the written line %010h", form_name(form), line));
  endtask

  task body();
    int unsigned depths[2];
    int unsigned n;
    depths = '{4, MaxPollDepth};
    env.set_latency(60);
    wait_ready();
    start_monitors();

    // Partition 5 has no ways after reset, and is written again so the test stands alone
    expect_reg(OffPartWays + PartStride * UncachedPart, 0, '1, "PART_WAYS 5 after reset:");
    set_part(UncachedPart, 16'h0);
    set_window(PollWindow, WindowBase, 12, UncachedPart, PollEvent);

    n = 0;
    for (int f = 0; f < NumForms; f++) begin
      foreach (depths[d]) begin
        run_case(f, depths[d], n % NumSlices, n / NumSlices);
        n++;
      end
    end
    report_figures();
    for (int f = 0; f < NumForms; f++) begin
      if (writes_met_fill[f] == 0)
        tb_error($sformatf("%s: no write met a fill of its line in flight", form_name(f)));
    end
    expect_counts("end of test", UncachedPart, 0, 0, 0);
    if (pulses_except(PollEvent) != 0)
      tb_error($sformatf("%0d pulses on events other than %0d", pulses_except(PollEvent), PollEvent));
    finish_checks();
  endtask
endclass

// Writes to two polled lines of one slice and bank. Partition 3 has no ways after reset, so
// every poll misses and each line always has a miss in flight holding reads.
class hyd_test_polled_line_writes extends hyd_test_hitpath_base;
  localparam int unsigned Part = 3;
  localparam int unsigned Rounds = 16;
  localparam int unsigned Poller = 2;
  localparam int unsigned Writer = 1;
  localparam int unsigned IdsPerLine = 8;
  localparam int unsigned WriteBound = 2000;

  // Only the miss in flight when the write reaches the slice may issue its fill after the
  // write's AW handshake
  localparam int unsigned MaxFills = 1;

  addr_t lines[2];
  int unsigned depth[2];
  hyd_axi_txn open_polls[2][$];
  longint fills[2][$];
  longint last_fill[2];
  bit polling;
  bit poll_busy;
  int unsigned polls_sent;

  addr_t written[$];
  longint worst_b;
  int unsigned worst_fills;
  int unsigned writes_late;
  int unsigned writes_crowded;

  function new(hyd_env e);
    super.new(e);
  endfunction

  function addr_t random_line();
    return addr_t'({$urandom, $urandom}) & ~addr_t'(63);
  endfunction

  function bit same_bank(addr_t a, addr_t b);
    return a != b && slice_of(a) == slice_of(b) && bank_of(a) == bank_of(b);
  endfunction

  // Two lines of one slice and bank, by the testbench's hash
  function void draw_lines();
    lines[0] = random_line();
    for (int tries = 0; tries < 1000; tries++) begin
      lines[1] = random_line();
      if (same_bank(lines[0], lines[1])) return;
    end
    tb_error("no second line of the first line's slice and bank in 1000 draws");
  endfunction

  // Fill reads of the round's lines, seen once the memory ports have sampled
  task watch_fills();
    fork
      forever begin
        @(negedge env.ctrl.clk_i);
        #1.1;
        foreach (lines[i]) begin
          line_t l;
          l = line_of(lines[i]);
          if (env.dram.last_ar.exists(l) && env.dram.last_ar[l] != last_fill[i]) begin
            last_fill[i] = env.dram.last_ar[l];
            fills[i].push_back(last_fill[i]);
          end
        end
      end
    join_none
  endtask

  function int unsigned fills_between(int i, longint from, longint to, output string cycles);
    int unsigned n;
    n = 0;
    cycles = "";
    foreach (fills[i][k]) begin
      if (fills[i][k] <= from || fills[i][k] >= to) continue;
      cycles = {cycles, (n == 0) ? "" : " ", $sformatf("%0d", fills[i][k])};
      n++;
    end
    return n;
  endfunction

  // One 64-byte read of line i on a free ARID of its range
  function void send_poll(int i);
    bit used[IdsPerLine];
    hyd_axi_txn t;
    foreach (open_polls[i][k]) used[open_polls[i][k].id-IdsPerLine*i] = 1;
    for (int id = 0; id < IdsPerLine; id++) begin
      if (used[id]) continue;
      t = new();
      t.make_line(0, lines[i]);
      t.id   = 8'(IdsPerLine * i + id);
      t.user = part_user(Part);
      env.req[Poller].push(t);
      open_polls[i].push_back(t);
      polls_sent++;
      return;
    end
  endfunction

  // The lines take turns, so each is offered a read every other cycle
  task poll_loop();
    longint n;
    poll_busy = 1;
    n = 0;
    while (polling) begin
      int i;
      i = n % 2;
      for (int k = open_polls[i].size() - 1; k >= 0; k--) begin
        if (open_polls[i][k].t_last_r >= 0) open_polls[i].delete(k);
      end
      if (open_polls[i].size() < depth[i]) send_poll(i);
      n++;
      env.wait_cycles(1);
    end
    poll_busy = 0;
  endtask

  task stop_polling();
    longint start;
    polling = 0;
    while (poll_busy) env.wait_cycles(1);
    start = tb_cycle;
    foreach (open_polls[i]) begin
      foreach (open_polls[i][k]) begin
        while (open_polls[i][k].t_last_r < 0 && tb_cycle - start < WriteBound) env.wait_cycles(1);
        if (open_polls[i][k].t_last_r < 0) begin
          tb_error($sformatf(
                   "a read of %010h has not returned %0d cycles after the polling stopped",
                   lines[i],
                   WriteBound
                   ));
          return;
        end
      end
      open_polls[i].delete();
    end
  endtask

  // 16 bytes at a random offset of line i, on AWID 1 or 2
  function hyd_axi_txn write_line(int i);
    hyd_axi_txn t;
    t = new();
    t.write = 1;
    t.addr = lines[i] + addr_t'(16 * urange(0, 3));
    t.size = 4;
    t.burst = BurstIncr;
    t.len = 0;
    t.id = 8'(1 + i);
    t.user = part_user(Part);
    t.fill_write_data(100);
    env.req[Writer].push(t);
    return t;
  endfunction

  function bit all_answered(hyd_axi_txn w[2]);
    foreach (w[i]) if (w[i].t_b < 0) return 0;
    return 1;
  endfunction

  function void report_figures();
    tb_measure("polled_line_write_b_max", real'(worst_b), "cycles");
    tb_measure("polled_line_write_fills_max", real'(worst_fills), "reads");
    tb_measure("polled_line_writes_late", real'(writes_late), "writes");
    tb_measure("polled_line_writes_crowded", real'(writes_crowded), "writes");
    tb_measure("polled_line_reads", real'(polls_sent), "reads");
  endfunction

  task one_round(int unsigned round);
    hyd_axi_txn w[2];
    longint lead;
    longint sent;
    bit stopped;

    draw_lines();
    foreach (lines[i]) begin
      depth[i] = urange(4, 7);
      fills[i].delete();
      last_fill[i] = -1;
    end
    polling = 1;
    fork
      poll_loop();
    join_none
    lead = urange(300, 460);
    env.wait_cycles(lead);

    // Both writes back to back, the polling going on until their B
    foreach (w[i]) w[i] = write_line(i);
    sent = tb_cycle;
    while (!all_answered(w) && tb_cycle - sent <= WriteBound) env.wait_cycles(1);
    stopped = 0;
    if (!all_answered(w)) begin
      stopped = 1;
      stop_polling();
      while (!all_answered(w) && tb_cycle - sent <= 2 * WriteBound) env.wait_cycles(1);
    end

    foreach (w[i]) begin
      longint b_wait;
      int unsigned n;
      string what;
      string cycles;
      int unsigned slice;
      int unsigned bank;
      what  = $sformatf("round %0d write %0d to %010h", round, i, w[i].addr);
      slice = slice_of(lines[i]);
      bank  = bank_of(lines[i]);
      if (w[i].t_ax < 0) begin
        tb_error($sformatf(
                 "%s: no AW handshake %0d cycles after it was offered", what, tb_cycle - sent));
        report_figures();
        env.finish();
      end
      b_wait = (w[i].t_b < 0 ? tb_cycle : w[i].t_b) - w[i].t_ax;
      n = fills_between(i, w[i].t_ax, w[i].t_b < 0 ? tb_cycle : w[i].t_b, cycles);
      if (b_wait > worst_b) worst_b = b_wait;
      if (n > worst_fills) worst_fills = n;
      tb_info($sformatf(
              "%s, slice %0d bank %0d, %0d and %0d reads polling after %0d cycles: B %0d cycles after AW%s, %0d fill reads of the line in between",
              what,
              slice,
              bank,
              depth[0],
              depth[1],
              lead,
              b_wait,
              w[i].t_b < 0 ? " (none yet)" : (w[i].t_b > sent + WriteBound) ? " (polling stopped)" : "",
              n
              ));
      if (n > MaxFills) begin
        writes_crowded++;
        tb_miss($sformatf(
                 "%s: %0d fill reads of its line issued between its AW handshake (cycle %0d) and its B (cycle %0d), in cycles %s, at most %0d expected",
                 what,
                 n,
                 w[i].t_ax,
                 w[i].t_b,
                 cycles,
                 MaxFills
                 ));
      end
      if (w[i].t_b < 0 || b_wait > WriteBound) begin
        writes_late++;
        tb_error($sformatf(
                 "%s: B %0d cycles after its AW handshake, bound %0d", what, b_wait, WriteBound));
      end
      if (w[i].t_b < 0) begin
        tb_error($sformatf(
                 "%s: no B %0d cycles after it was offered, with the polling stopped",
                 what,
                 tb_cycle - sent
                 ));
        report_figures();
        env.finish();
      end
      written.push_back(lines[i]);
    end
    if (!stopped) stop_polling();
    wait_memory_idle();
  endtask

  task body();
    env.set_latency(40, 40);
    foreach (env.mem[m]) begin
      env.mem[m].write_latency = 20;
      env.mem[m].write_latency_jitter = 0;
    end
    wait_ready();
    start_monitors();
    expect_reg(OffPartWays + PartStride * Part, 0, '1, "PART_WAYS 3 after reset:");
    watch_fills();

    for (int unsigned r = 0; r < Rounds; r++) one_round(r);
    report_figures();

    // Partition 3 writes through, so memory holds every written line
    foreach (written[i]) begin
      if (!memory_matches(line_of(written[i])))
        tb_error($sformatf("memory does not hold the written line %010h", written[i]));
    end
    expect_counts("end of test", Part, 0, 0, 0);
    finish_checks();
  endtask
endclass
