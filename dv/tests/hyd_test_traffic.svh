// Random traffic, load and reset tests

class hyd_test_random_traffic extends hyd_test_base;
  int unsigned traffic_cycles = 6000;

  function new(hyd_env e);
    super.new(e);
  endfunction

  // WRAP reads and writes at every start offset of every size and length
  task wrap_sweep();
    int unsigned n;
    n = 0;
    for (int size = 0; size <= 5; size++) begin
      for (int lg = 1; lg <= 4; lg++) begin
        int unsigned beats;
        longint unsigned total;
        addr_t window;
        beats  = 1 << lg;
        total  = beats << size;
        window = fp.hot_base + 40'h8000 + addr_t'(n % 16) * 40'h400;
        window = window & ~addr_t'(total - 1);
        for (int unsigned k = 0; k < beats; k++) begin
          for (int dir = 0; dir < 2; dir++) begin
            hyd_axi_txn t;
            t = new();
            t.write = (dir == 0);
            t.addr = window + addr_t'(k << size);
            t.size = 3'(size);
            t.burst = BurstWrap;
            t.len = beats - 1;
            t.id = 8'(n % 4);
            if (t.write) t.fill_write_data(50);
            env.req[(n+dir)%NumReq].push(t);
          end
          n++;
          if (n % 8 == 0) env.wait_ports_idle();
        end
      end
    end
    env.wait_ports_idle();
  endtask

  task body();
    env.set_backpressure(70, 70);
    env.set_latency(30, 60);
    foreach (env.mem[m]) env.mem[m].r_interleave = 1;
    wait_ready();
    wrap_sweep();
    random_traffic(traffic_cycles, 35);
  endtask
endclass

// The WRAP sweep alone
class hyd_test_dr04_wrap_offsets extends hyd_test_random_traffic;
  function new(hyd_env e);
    super.new(e);
    traffic_cycles = 0;
  endfunction
endclass

// Keeps the probes' cycle count in step with the testbench's. It is set after the agents have
// sampled, so an event seen by a probe at the next rising edge carries the agents' number.
// With keep_draws the caller's random state is restored, so a test that adds the count later
// draws the same stimulus as before.
task automatic hyd_probe_clock(hyd_env env, bit keep_draws = 0);
  process caller;
  string state;
  caller = process::self();
  state  = caller.get_randstate();
  fork
    forever begin
      @(negedge env.ctrl.clk_i);
      #1.1;
      hyd_perf_probe_pkg::now = tb_cycle - 1;
    end
  join_none
  if (keep_draws) caller.set_randstate(state);
endtask

// Lines of a request as the load offered it, in half cycles of the pacing rule
typedef struct {
  longint due;
  longint cycle;
  int unsigned lines;
} hyd_offer_t;

class hyd_test_load_80 extends hyd_test_base;
  localparam int unsigned WorstHits = 10;
  localparam int unsigned NumStages = 7;

  int unsigned warm_lines = 8192;
  int unsigned phase_a_cycles = 12000;
  int unsigned phase_b_cycles = 6000;
  int unsigned phase_c_cycles = 8000;
  int unsigned queue_limit = 4096;
  longint rd_due[NumReq];
  longint wr_due[NumReq];
  int unsigned rd_next[NumReq];
  int unsigned wr_next[NumReq];
  longint rd_lines[NumReq];
  longint wr_lines[NumReq];
  hyd_offer_t rd_offers[NumReq][$];
  hyd_offer_t wr_offers[NumReq][$];
  longint dropped;
  int unsigned queued_max;
  int unsigned untraced;

  function new(hyd_env e);
    super.new(e);
  endfunction

  // Burst length of one offer, uniform over one to four lines
  function int unsigned draw_lines();
    return $urandom_range(4, 1);
  endfunction

  // A uniform page of the region, then a uniform first line among those that keep the burst
  // inside the page
  virtual function hyd_axi_txn load_txn(bit is_write, int unsigned lines, int unsigned cold_percent);
    hyd_axi_txn t;
    addr_t a;
    t = new();
    if (chance(cold_percent)) begin
      a = fp.cold_base + ((addr_t'($urandom) << 12) % addr_t'(fp.cold_span));
    end else begin
      a = fp.hot_base + ((addr_t'($urandom) << 12) % addr_t'(fp.hot_span));
    end
    a = a + 64 * addr_t'($urandom_range(64 - lines, 0));
    t.make_line(is_write, a, lines);
    t.id = 8'($urandom_range(15, 0));
    return t;
  endfunction

  // One request of n lines is due 2.5 n cycles after the previous one of its kind
  function void offer_one(int p, bit is_write, int unsigned cold_percent);
    hyd_offer_t o;
    o.lines = is_write ? wr_next[p] : rd_next[p];
    o.due   = is_write ? wr_due[p] : rd_due[p];
    o.cycle = -1;
    if ((is_write ? env.req[p].aw_q.size() : env.req[p].ar_q.size()) < queue_limit) begin
      hyd_axi_txn t;
      t = load_txn(is_write, o.lines, cold_percent);
      env.req[p].push(t);
      o.cycle = t.t_queued;
      o.lines = t.beats() / 2;
      if (is_write) wr_lines[p] += o.lines;
      else rd_lines[p] += o.lines;
    end else begin
      dropped++;
    end
    if (is_write) begin
      wr_offers[p].push_back(o);
      wr_next[p] = draw_lines();
      wr_due[p] += 5 * wr_next[p];
    end else begin
      rd_offers[p].push_back(o);
      rd_next[p] = draw_lines();
      rd_due[p] += 5 * rd_next[p];
    end
  endfunction

  // Each port offers 0.4 lines per cycle of reads and of writes. Offers that wait for
  // ARREADY or AWREADY queue in the agent and do not move the next one.
  task offer(int unsigned cycles, int unsigned cold_read_percent, int unsigned cold_write_percent);
    longint start;
    start = tb_cycle;
    queued_max = 0;
    for (int p = 0; p < NumReq; p++) begin
      rd_due[p] = 2 * start + 5 * rd_next[p];
      wr_due[p] = 2 * start + 5 * wr_next[p];
    end
    repeat (cycles) begin
      env.wait_cycles(1);
      for (int p = 0; p < NumReq; p++) begin
        if (2 * tb_cycle >= rd_due[p]) offer_one(p, 0, cold_read_percent);
        if (2 * tb_cycle >= wr_due[p]) offer_one(p, 1, cold_write_percent);
        if (env.req[p].ar_q.size() > queued_max) queued_max = env.req[p].ar_q.size();
        if (env.req[p].aw_q.size() > queued_max) queued_max = env.req[p].aw_q.size();
      end
    end
    for (int p = 0; p < NumReq; p++) begin
      check_pacing("read", p, rd_offers[p]);
      check_pacing("write", p, wr_offers[p]);
      rd_offers[p].delete();
      wr_offers[p].delete();
    end
  endtask

  // Each request reaches its agent in the first cycle at or after the time the rule gives it.
  // A request that found the agent's queue full is dropped, but keeps its place in the pacing.
  function void check_pacing(string kind, int p, ref hyd_offer_t offers[$]);
    int unsigned late;
    longint gap_half;
    late = 0;
    for (int i = 0; i < offers.size(); i++) begin
      if (offers[i].cycle >= 0 &&
          (2 * offers[i].cycle < offers[i].due || 2 * (offers[i].cycle - 1) >= offers[i].due)) begin
        late++;
      end
      if (i == 0) continue;
      gap_half = offers[i].due - offers[i-1].due;
      if (gap_half != 5 * offers[i].lines) begin
        tb_error($sformatf(
                 "load pacing: port %0d %s offer %0d of %0d lines came %0.1f cycles after the previous one",
                 p,
                 kind,
                 i,
                 offers[i].lines,
                 real'(gap_half) / 2.0
                 ));
        return;
      end
    end
    if (late > 0) begin
      tb_error($sformatf("load pacing: %0d %s offers of port %0d missed their cycle", late, kind, p));
    end
  endfunction

  // Line pieces sent on a port's R channel in a span of cycles: first pieces of reads that
  // start a chain, first pieces of reads behind an older read of their ARID, later pieces
  function string pieces_sent(int port, longint from, longint to);
    int unsigned count[3];
    count = '{0, 0, 0};
    foreach (env.req[port].piece_cycle[i]) begin
      if (env.req[port].piece_cycle[i] >= from && env.req[port].piece_cycle[i] < to) begin
        count[env.req[port].piece_kind[i]]++;
      end
    end
    return $sformatf("%0d first pieces of new chains, %0d behind their ARID, %0d later pieces",
                     count[0], count[1], count[2]);
  endfunction

  // Trace of a hit's first line and the cycles of each stage (port, crossbar, issue,
  // pipeline, response queue, return, R), if the probes saw it at every stage
  function bit hit_stages(hyd_axi_txn t, output hyd_perf_probe_pkg::hyd_read_trace_t r,
                          output longint stage[NumStages]);
    if (!hyd_perf_probe_pkg::find_read(t.port, longint'(t.first_line()), t.t_ax, t.t_first_r, r) ||
        r.slice_in < 0 || r.issue_last < 0 || r.rsp_push < 0 || r.slice_out < 0 || r.port_in < 0) begin
      return 0;
    end
    stage = '{r.port_out - t.t_ax, r.slice_in - r.port_out, r.issue_last - r.slice_in,
              r.rsp_push - r.issue_last, r.slice_out - r.rsp_push, r.port_in - r.slice_out,
              t.t_first_r - r.port_in};
    return 1;
  endfunction

  // Cycles of each stage of one hit's first line
  function void report_hit(int rank, hyd_axi_txn t);
    hyd_perf_probe_pkg::hyd_read_trace_t r;
    longint stage[NumStages];
    if (!hit_stages(t, r, stage)) begin
      untraced++;
      tb_error($sformatf("hit %0d (wait %0d) was not seen at every stage: %s", rank,
                         t.t_first_r - t.t_ax, t.describe()));
      return;
    end
    tb_info($sformatf(
            "hit %0d wait %0d: port %0d, crossbar %0d, issue wait %0d (%0d lookups), pipeline %0d, response queue %0d, return %0d, R channel %0d%s (port %0d id %0h line %010h; ahead on R %s)",
            rank,
            t.t_first_r - t.t_ax,
            stage[0],
            stage[1],
            stage[2],
            r.issues,
            stage[3],
            stage[4],
            stage[5],
            stage[6],
            r.from_mshr ? ", answered by an MSHR" : "",
            t.port,
            t.id,
            {t.first_line(), 6'b0},
            pieces_sent(t.port, r.port_in, t.t_first_r)
            ));
  endfunction

  // Longest stage of every counted hit of the phase, each stage on its own
  function void report_stage_maxima(string phase);
    string names[NumStages] = '{"port", "crossbar", "issue", "pipeline", "response_queue",
                                "return", "r"};
    longint most[NumStages];
    most = '{default: 0};
    for (int p = 0; p < NumReq; p++) begin
      foreach (env.req[p].hits[i]) begin
        hyd_perf_probe_pkg::hyd_read_trace_t r;
        longint stage[NumStages];
        if (!hit_stages(env.req[p].hits[i], r, stage)) continue;
        foreach (stage[k]) if (stage[k] > most[k]) most[k] = stage[k];
      end
    end
    foreach (names[k]) begin
      tb_measure($sformatf("hit_stage_max_%s_%s", names[k], phase), real'(most[k]), "cycles");
    end
  endfunction

  function void report_worst_hits(string phase);
    hyd_axi_txn all[$];
    for (int p = 0; p < NumReq; p++) all = {all, env.req[p].hits};
    all.rsort() with (item.t_first_r - item.t_ax);
    tb_info($sformatf("load %s: stages of the %0d worst hits, in cycles", phase, WorstHits));
    for (int i = 0; i < all.size() && i < WorstHits; i++) report_hit(i + 1, all[i]);
  endfunction

  // Issues per cycle in each bank, with lookups repeated for the same request counted apart
  function void report_banks(string phase, real busiest);
    real worst_repeat;
    longint worst_other_sub;
    worst_repeat = 0.0;
    worst_other_sub = 0;
    foreach (hyd_perf_probe_pkg::window_cycles[bank]) begin
      longint cycles;
      longint issues;
      longint read_first;
      longint read_repeat;
      longint write_first;
      longint write_repeat;
      longint fills;
      longint own_sub;
      longint other_sub;
      cycles = hyd_perf_probe_pkg::window_cycles[bank];
      issues = hyd_perf_probe_pkg::issue_cycles[bank];
      read_first = probe_count(hyd_perf_probe_pkg::read_first, bank);
      read_repeat = probe_count(hyd_perf_probe_pkg::read_repeat, bank);
      write_first = probe_count(hyd_perf_probe_pkg::write_first, bank);
      write_repeat = probe_count(hyd_perf_probe_pkg::write_repeat, bank);
      fills = probe_count(hyd_perf_probe_pkg::fill_issues, bank);
      own_sub = probe_count(hyd_perf_probe_pkg::own_sub_waits, bank);
      other_sub = probe_count(hyd_perf_probe_pkg::other_sub_waits, bank);
      if (cycles == 0) continue;
      if (other_sub > worst_other_sub) worst_other_sub = other_sub;
      if (real'(read_repeat + write_repeat) / real'(cycles) > worst_repeat) begin
        worst_repeat = real'(read_repeat + write_repeat) / real'(cycles);
      end
      tb_info($sformatf(
              "load %s bank %s: %0.3f issues per cycle; reads %0.3f first and %0.3f repeated, writes %0.3f first and %0.3f repeated, fill passes %0.3f, other %0.3f; held by array reservations of its own sub-bank %0d cycles, of the other sub-bank %0d cycles",
              phase,
              bank,
              real'(issues) / real'(cycles),
              real'(read_first) / real'(cycles),
              real'(read_repeat) / real'(cycles),
              real'(write_first) / real'(cycles),
              real'(write_repeat) / real'(cycles),
              real'(fills) / real'(cycles),
              real'(issues - read_first - read_repeat - write_first - write_repeat - fills) /
                  real'(cycles),
              own_sub,
              other_sub
              ));
    end
    tb_measure(phase == "mixed" ? "bank_utilization_max" :
                   $sformatf("bank_utilization_max_%s", phase), busiest, "");
    tb_measure($sformatf("repeated_lookups_per_cycle_max_%s", phase), worst_repeat, "");
    tb_measure($sformatf("other_sub_bank_wait_cycles_max_%s", phase), real'(worst_other_sub),
               "cycles");
  endfunction

  function longint probe_count(ref longint counts[string], input string bank);
    return counts.exists(bank) ? counts[bank] : 0;
  endfunction

  function void report(string phase);
    longint worst;
    longint worst_from_valid;
    longint hits;
    longint misses;
    longint raced;
    worst  = 0;
    worst_from_valid = 0;
    hits   = 0;
    misses = 0;
    raced  = 0;
    report_worst_hits(phase);
    report_stage_maxima(phase);
    for (int p = 0; p < NumReq; p++) begin
      tb_measure($sformatf("max_hit_wait_80pct_%s_port%0d", phase, p),
                 real'(env.req[p].hit_wait_max), "cycles");
      if (env.req[p].hit_wait_max > worst) worst = env.req[p].hit_wait_max;
      if (env.req[p].hit_wait_from_valid_max > worst_from_valid) begin
        worst_from_valid = env.req[p].hit_wait_from_valid_max;
      end
      hits += env.req[p].hit_count;
      misses += env.req[p].miss_count;
      raced += env.req[p].raced_count;
      if (env.req[p].hit_over_limit > 0) begin
        tb_miss($sformatf(
                 "load %s: %0d hits on port %0d waited more than %0d cycles (worst %0d)",
                 phase,
                 env.req[p].hit_over_limit,
                 p,
                 MaxHitWait,
                 env.req[p].hit_wait_max
                 ));
      end
      env.req[p].clear_figures();
    end
    tb_measure($sformatf("max_hit_wait_80pct_%s", phase), real'(worst), "cycles");
    // The same hits counted from ARVALID, so a wait in front of the handshake shows too
    tb_measure($sformatf("max_hit_wait_from_arvalid_80pct_%s", phase), real'(worst_from_valid),
               "cycles");
    tb_measure($sformatf("hit_reads_80pct_%s", phase), real'(hits), "reads");
    tb_measure($sformatf("miss_reads_80pct_%s", phase), real'(misses), "reads");
    tb_measure($sformatf("raced_reads_80pct_%s", phase), real'(raced), "reads");
    if (hits == 0) tb_error($sformatf("load %s: no read counted as a hit", phase));
  endfunction

  // Hot lines written whole, four to a burst
  task warm();
    for (int unsigned i = 0; i < warm_lines / 4; i++) begin
      hyd_axi_txn t;
      t = new();
      t.make_line(1, fp.hot_base + 40'h100 * i, 4);
      t.id = 8'(i % 16);
      env.req[i%NumReq].push(t);
      if (i % 64 == 63) env.wait_ports_idle();
    end
    env.wait_ports_idle();
    foreach (env.req[p]) env.req[p].clear_figures();
  endtask

  // On an empty cache the hot lines stay resident if no set is given more lines than it has ways
  function void check_hot_lines_fit();
    int unsigned per_set[longint];
    int unsigned most;
    most = 0;
    for (int unsigned i = 0; i < warm_lines; i++) begin
      addr_t a;
      longint index;
      a = fp.hot_base + 64 * addr_t'(i);
      index = longint'(slice_of(a)) * Cfg.SetsPerSlice + set_of(a);
      if (!per_set.exists(index)) per_set[index] = 0;
      per_set[index]++;
      if (per_set[index] > most) most = per_set[index];
    end
    tb_measure("load_hot_lines_per_set_max", real'(most), "lines");
    if (most > Cfg.NumWays) begin
      tb_error($sformatf("load all_hit: a set holds %0d hot lines, more than its %0d ways", most,
                         Cfg.NumWays));
    end
  endfunction

  function longint memory_reads();
    longint n;
    n = 0;
    foreach (env.mem[m]) n += env.mem[m].ar_count;
    return n;
  endfunction

  // One phase of the load, its banks reported once the offers end
  task load_phase(string phase, int unsigned cycles, int unsigned fresh_percent);
    real busiest;
    hyd_perf_probe_pkg::trace_start();
    hyd_perf_probe_pkg::window_start();
    offer(cycles, fresh_percent, fresh_percent);
    busiest = hyd_perf_probe_pkg::bank_utilization_max();
    report_banks(phase, busiest);
    tb_measure($sformatf("load_offers_queued_max_%s", phase), real'(queued_max), "requests");
    env.wait_ports_idle();
  endtask

  task body();
    longint start;
    longint fills;
    env.set_latency(40, 60);
    wait_ready();
    hyd_probe_clock(env);
    fp.hot_span = 64 * warm_lines;
    warm();
    foreach (env.req[p]) begin
      env.req[p].keep_hits = 1;
      rd_next[p] = draw_lines();
      wr_next[p] = draw_lines();
    end
    start = tb_cycle;

    // Mixed phase
    load_phase("mixed", phase_a_cycles, 20);
    for (int p = 0; p < NumReq; p++) begin
      tb_measure($sformatf("load_read_lines_per_cycle_port%0d", p),
                 real'(rd_lines[p]) / real'(phase_a_cycles), "");
      tb_measure($sformatf("load_write_lines_per_cycle_port%0d", p),
                 real'(wr_lines[p]) / real'(phase_a_cycles), "");
    end
    report("mixed");

    // Miss-heavy phase: a slower memory keeps the MSHRs full
    env.set_latency(150);
    load_phase("miss_heavy", phase_b_cycles, 60);
    report("miss_heavy");
    tb_measure("load_requests_not_accepted", real'(dropped), "requests");
    foreach (env.mem[m]) begin
      tb_measure($sformatf("max_fill_reads_outstanding_mem%0d", m),
                 real'(env.mem[m].max_slice_reads), "reads");
    end

    // All-hit phase. The earlier phases may have filled some sets past their ways, and the
    // victim choice is free, so we reset the block and write the hot lines again.
    check_hot_lines_fit();
    env.set_latency(40, 60);
    env.reset(16);
    wait_ready();
    warm();
    fills = memory_reads();
    load_phase("all_hit", phase_c_cycles, 0);
    if (memory_reads() != fills) begin
      tb_error($sformatf("load all_hit: %0d fill reads although every line was resident",
                         memory_reads() - fills));
    end
    report("all_hit");
    tb_measure("load_cycles", real'(tb_cycle - start), "cycles");
  endtask
endclass

// The paced load straight after a warm-up of scattered full-line writes. Builds with three
// requester ports run it as an all-hit phase on a 20-cycle memory, the others as a mixed
// phase with 20% fresh lines on a memory that answers in 40 to 100 cycles.
class hyd_test_load_80_scattered extends hyd_test_load_80;
  localparam int unsigned MaxWarmWrites = 24;
  localparam int unsigned QuietCycles = 40;

  int unsigned scattered_count;
  int unsigned load_cycles;
  int unsigned fresh_percent;
  string phase;
  addr_t scattered[$];

  function new(hyd_env e);
    super.new(e);
    if (NumReq == 3) begin
      scattered_count = 800;
      load_cycles = 2000;
      fresh_percent = 0;
      phase = "all_hit_scattered";
    end else begin
      scattered_count = 1200;
      load_cycles = 2500;
      fresh_percent = 20;
      phase = "mixed_scattered";
    end
  endfunction

  // Distinct lines, each drawn by scattered_line (over the hot region unless overridden)
  function void draw_scattered();
    bit taken[addr_t];
    if (scattered_count > warm_lines) begin
      tb_error($sformatf(
               "load scattered: %0d lines asked of a hot region of %0d", scattered_count, warm_lines
               ));
      scattered_count = warm_lines;
    end
    while (scattered.size() < scattered_count) begin
      addr_t a;
      a = scattered_line();
      if (taken.exists(a)) continue;
      taken[a] = 1;
      scattered.push_back(a);
    end
  endfunction

  virtual function addr_t scattered_line();
    return fp.hot_base + 64 * addr_t'($urandom_range(warm_lines - 1, 0));
  endfunction

  // A burst starts at a scattered line, or at a fresh line of the cold region, and moves to
  // the start of its page when it would cross the page
  virtual function hyd_axi_txn load_txn(bit is_write, int unsigned lines,
                                        int unsigned cold_percent);
    hyd_axi_txn t;
    addr_t a;
    t = new();
    if (chance(cold_percent)) begin
      a = fp.cold_base + ((addr_t'($urandom) << 6) % addr_t'(fp.cold_span));
    end else begin
      a = scattered[$urandom_range(scattered.size()-1, 0)];
    end
    if ((a & addr_t'(12'hfff)) + 64 * addr_t'(lines) > 4096) a = a & ~addr_t'(12'hfff);
    t.make_line(is_write, a, lines);
    t.id = 8'($urandom_range(15, 0));
    return t;
  endfunction

  // One full-line write per scattered line, the ports in turn
  task warm_scattered();
    int unsigned quiet;
    int unsigned max_writes[NumReq];
    longint start;
    foreach (env.req[p]) begin
      max_writes[p] = env.req[p].max_writes;
      env.req[p].max_writes = MaxWarmWrites;
    end
    foreach (scattered[i]) begin
      hyd_axi_txn t;
      t = new();
      t.make_line(1, scattered[i], 1);
      t.id = 8'($urandom_range(15, 0));
      env.req[i%NumReq].push(t);
    end
    env.wait_ports_idle();

    // Only memory is waited for, so the slices may still be installing lines
    quiet = 0;
    start = tb_cycle;
    while (quiet < QuietCycles) begin
      env.wait_cycles(1);
      quiet = env.memory_idle() ? quiet + 1 : 0;
      if (tb_cycle - start > 20000) begin
        tb_error("load scattered: memory not idle 20,000 cycles after the warm-up writes");
        break;
      end
    end
    tb_measure("load_scattered_warm_cycles", real'(tb_cycle - start), "cycles");
    foreach (env.req[p]) begin
      env.req[p].max_writes = max_writes[p];
      env.req[p].clear_figures();
    end
  endtask

  task body();
    if (fresh_percent == 0) env.set_latency(20);
    else env.set_latency(40, 60);
    wait_ready();
    hyd_probe_clock(env);
    fp.hot_span = 64 * warm_lines;
    draw_scattered();
    warm_scattered();
    foreach (env.req[p]) begin
      env.req[p].keep_hits = 1;
      rd_next[p] = draw_lines();
      wr_next[p] = draw_lines();
    end
    load_phase(phase, load_cycles, fresh_percent);
    report(phase);
  endtask
endclass

// The same load on every build, from 800 lines drawn over the whole address space, so the
// later lines of most bursts miss and return from a 20-cycle memory
class hyd_test_load_80_spread extends hyd_test_load_80_scattered;
  function new(hyd_env e);
    super.new(e);
    scattered_count = 800;
    load_cycles = 2000;
    fresh_percent = 0;
    phase = "all_hit_spread";
  endfunction

  virtual function addr_t scattered_line();
    addr_t a;
    a = {$urandom, $urandom};
    a[5:0] = '0;
    return a;
  endfunction
endclass

class hyd_test_reset_mid_traffic extends hyd_test_base;
  function new(hyd_env e);
    super.new(e);
  endfunction

  task body();
    env.set_backpressure(80, 75);
    env.set_latency(30, 40);
    wait_ready();
    for (int round = 0; round < 2; round++) begin
      hyd_axi_txn first_rd[NumReq];
      hyd_axi_txn first_wr[NumReq];
      fork
        random_traffic(1500 + 600 * round, 40);
        begin
          env.wait_cycles($urandom_range(1400, 700));
          tb_info($sformatf("reset with %0d transfers open", env.open_count()));
          fork
            env.reset(6 + 4 * round);
          join_none
          env.wait_cycles(2);

          // Offered from the first cycle after reset, ahead of the queued traffic
          for (int p = 0; p < NumReq; p++) begin
            first_rd[p] = new();
            first_rd[p].make_line(0, fp.hot_base + 40'h40 * p);
            env.req[p].push_front(first_rd[p]);
            first_wr[p] = new();
            first_wr[p].make_line(1, fp.hot_base + 40'h400 + 40'h40 * p);
            env.req[p].push_front(first_wr[p]);
          end
        end
      join
      for (int p = 0; p < NumReq; p++) begin
        env.wait_txn(first_rd[p]);
        env.wait_txn(first_wr[p]);
        if (first_rd[p].t_ax != env.req[p].first_accept) begin
          tb_error($sformatf(
                   "port %0d: first read after reset accepted in cycle %0d, port accepted from %0d",
                   p,
                   first_rd[p].t_ax,
                   env.req[p].first_accept
                   ));
        end
        if (first_wr[p].t_ax != env.req[p].first_accept) begin
          tb_error($sformatf(
                   "port %0d: first write after reset accepted in cycle %0d, port accepted from %0d",
                   p,
                   first_wr[p].t_ax,
                   env.req[p].first_accept
                   ));
        end
      end
      tb_measure($sformatf("init_cycles_after_reset%0d", round),
                 real'(env.req[0].first_accept - env.reset_release), "cycles");
      env.wait_ports_idle();
    end
    random_traffic(1500, 40);
  endtask
endclass
