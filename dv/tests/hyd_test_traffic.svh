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

class hyd_test_load_80 extends hyd_test_base;
  int unsigned warm_lines = 8192;
  int unsigned phase_a_cycles = 12000;
  int unsigned phase_b_cycles = 6000;
  int unsigned rd_credit[NumReq];
  int unsigned wr_credit[NumReq];
  int unsigned rd_next[NumReq];
  int unsigned wr_next[NumReq];
  longint rd_lines[NumReq];
  longint wr_lines[NumReq];
  longint dropped;

  function new(hyd_env e);
    super.new(e);
  endfunction

  function int unsigned draw_lines();
    int unsigned r;
    r = $urandom_range(99, 0);
    if (r < 70) return 1;
    if (r < 90) return 2;
    return 4;
  endfunction

  function hyd_axi_txn load_txn(bit is_write, int unsigned lines, int unsigned cold_percent);
    hyd_axi_txn t;
    addr_t a;
    t = new();
    if (chance(cold_percent)) begin
      a = fp.cold_base + ((addr_t'($urandom) << 6) % addr_t'(fp.cold_span));
    end else begin
      a = fp.hot_base + ((addr_t'($urandom) << 6) % addr_t'(fp.hot_span));
    end
    a = a & ~addr_t'(63);
    // Keep the burst inside its page
    if ((a % 4096) + 64 * lines > 4096) a = a - 64 * lines;
    t.make_line(is_write, a, lines);
    t.id = 8'($urandom_range(15, 0));
    return t;
  endfunction

  // Each port offers 0.4 lines per cycle of reads and of writes
  task offer(int unsigned cycles, int unsigned cold_read_percent, int unsigned cold_write_percent);
    repeat (cycles) begin
      env.wait_cycles(1);
      for (int p = 0; p < NumReq; p++) begin
        rd_credit[p] += 4;
        wr_credit[p] += 4;
        if (rd_credit[p] >= 10 * rd_next[p]) begin
          rd_credit[p] -= 10 * rd_next[p];
          if (env.req[p].ar_q.size() < 64) begin
            env.req[p].push(load_txn(0, rd_next[p], cold_read_percent));
            rd_lines[p] += rd_next[p];
          end else begin
            dropped++;
          end
          rd_next[p] = draw_lines();
        end
        if (wr_credit[p] >= 10 * wr_next[p]) begin
          wr_credit[p] -= 10 * wr_next[p];
          if (env.req[p].aw_q.size() < 64) begin
            env.req[p].push(load_txn(1, wr_next[p], cold_write_percent));
            wr_lines[p] += wr_next[p];
          end else begin
            dropped++;
          end
          wr_next[p] = draw_lines();
        end
      end
    end
  endtask

  function void report(string phase);
    longint worst;
    longint hits;
    longint misses;
    worst  = 0;
    hits   = 0;
    misses = 0;
    for (int p = 0; p < NumReq; p++) begin
      tb_measure($sformatf("max_hit_wait_80pct_%s_port%0d", phase, p),
                 real'(env.req[p].hit_wait_max), "cycles");
      if (env.req[p].hit_wait_max > worst) worst = env.req[p].hit_wait_max;
      hits += env.req[p].hit_count;
      misses += env.req[p].miss_count;
      if (env.req[p].hit_over_limit > 0) begin
        tb_error($sformatf(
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
    tb_measure($sformatf("hit_reads_80pct_%s", phase), real'(hits), "reads");
    tb_measure($sformatf("miss_reads_80pct_%s", phase), real'(misses), "reads");
    if (hits == 0) tb_error($sformatf("load %s: no read counted as a hit", phase));
  endfunction

  task body();
    longint start;
    env.set_latency(60);
    wait_ready();
    fp.hot_span = 64 * warm_lines;

    // Warm the hot lines with full-line writes
    for (int unsigned i = 0; i < warm_lines / 4; i++) begin
      hyd_axi_txn t;
      t = new();
      t.make_line(1, fp.hot_base + 40'h100 * i, 4);
      t.id = 8'(i % 16);
      env.req[i%NumReq].push(t);
      if (i % 64 == 63) env.wait_ports_idle();
    end
    env.wait_ports_idle();
    foreach (env.req[p]) begin
      env.req[p].clear_figures();
      rd_next[p] = draw_lines();
      wr_next[p] = draw_lines();
    end

    start = tb_cycle;
    hyd_perf_probe_pkg::window_start();
    offer(phase_a_cycles, 10, 10);
    tb_measure("bank_utilization_max", hyd_perf_probe_pkg::bank_utilization_max(), "");
    env.wait_ports_idle();
    for (int p = 0; p < NumReq; p++) begin
      tb_measure($sformatf("load_read_lines_per_cycle_port%0d", p),
                 real'(rd_lines[p]) / real'(phase_a_cycles), "");
      tb_measure($sformatf("load_write_lines_per_cycle_port%0d", p),
                 real'(wr_lines[p]) / real'(phase_a_cycles), "");
    end
    report("mixed");

    // Miss-heavy phase: most reads go to cold pages and a slower memory keeps the MSHRs full
    env.set_latency(150);
    offer(phase_b_cycles, 60, 30);
    env.wait_ports_idle();
    report("miss_heavy");
    tb_measure("load_requests_not_accepted", real'(dropped), "requests");
    foreach (env.mem[m]) begin
      tb_measure($sformatf("max_fill_reads_outstanding_mem%0d", m),
                 real'(env.mem[m].max_slice_reads), "reads");
    end
    tb_measure("load_cycles", real'(tb_cycle - start), "cycles");
  endtask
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
