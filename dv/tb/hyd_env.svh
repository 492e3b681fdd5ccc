// Agents, models and the cycle loop of the top-level testbench

class hyd_env;
  virtual hyd_ctrl_if ctrl;
  hyd_req_bfm req[NumReq];
  hyd_mem_slave mem[NumMem];
  hyd_apb_driver apb;
  hyd_dram dram;
  hyd_ref_model model;
  hyd_scoreboard sb;

  longint hang_limit = 6000;
  longint cycle_limit = 2_000_000;
  longint reset_release = 0;
  longint event_count[NumEvents];
  longint flush_done_rises;
  bit init_late[NumReq];
  bit reset_outputs_reported;
  int unsigned reset_check_errors;
  bit flush_done_prev;
  bit running;
  string first_error = "";

  function new();
    dram = new($urandom);
    model = new(dram);
    sb = new(model);
    apb = new();
    for (int p = 0; p < NumReq; p++) begin
      req[p] = new(p);
      req[p].sb = sb;
      req[p].model = model;
      req[p].dram = dram;
    end
    for (int m = 0; m < NumMem; m++) mem[m] = new(m, dram);
  endfunction

  function bit ports_idle();
    foreach (req[p]) if (!req[p].idle()) return 0;
    return 1;
  endfunction

  function bit memory_idle();
    foreach (mem[m]) if (!mem[m].idle()) return 0;
    return 1;
  endfunction

  // AR handshake of the oldest read still open on any port; a read not yet accepted will
  // be accepted later than this cycle
  function longint oldest_read_accept();
    longint t;
    t = tb_cycle;
    foreach (req[p]) begin
      foreach (req[p].rd_out[i]) if (req[p].rd_out[i].t_ax < t) t = req[p].rd_out[i].t_ax;
    end
    return t;
  endfunction

  function longint last_progress();
    longint t;
    t = reset_release;
    foreach (req[p]) if (req[p].last_progress > t) t = req[p].last_progress;
    return t;
  endfunction

  // One iteration per clock: drive after the falling edge, sample just before the rising one
  task run();
    running = 1;
    forever begin
      @(negedge ctrl.clk_i);
      if (ctrl.rst_n) begin
        foreach (req[p]) req[p].drive();
        foreach (mem[m]) mem[m].drive();
      end
      #1.0;
      if (ctrl.rst_n) begin
        foreach (mem[m]) mem[m].sample();
        foreach (req[p]) req[p].sample();
        watch_outputs();
      end
      if (!ctrl.rst_n) check_reset_outputs();
      else arm_after_init();
      watchdog();
      if (tb_cycle % 256 == 0) begin
        model.prune_open();
        hyd_line_writes::prune(oldest_read_accept());
      end
      tb_cycle++;
    end
  endtask

  // Every VALID and READY output, the events, flush_done, irq and PREADY are low in reset
  function void check_reset_outputs();
    if (reset_outputs_reported) return;
    reset_check_errors = tb_errors;
    foreach (req[p]) begin
      hyd_req_axi_rsp_t s;
      s = req[p].vif.rsp;
      if (s.aw_ready !== 1'b0 || s.ar_ready !== 1'b0 || s.w_ready !== 1'b0 ||
          s.b_valid !== 1'b0 || s.r_valid !== 1'b0) begin
        tb_error($sformatf(
                 "port %0d in reset: AWREADY %b ARREADY %b WREADY %b BVALID %b RVALID %b",
                 p,
                 s.aw_ready,
                 s.ar_ready,
                 s.w_ready,
                 s.b_valid,
                 s.r_valid
                 ));
      end
    end
    foreach (mem[m]) begin
      hyd_mem_axi_req_t q;
      q = mem[m].vif.req;
      if (q.aw_valid !== 1'b0 || q.ar_valid !== 1'b0 || q.w_valid !== 1'b0 ||
          q.b_ready !== 1'b0 || q.r_ready !== 1'b0) begin
        tb_error($sformatf(
                 "memory port %0d in reset: AWVALID %b ARVALID %b WVALID %b BREADY %b RREADY %b",
                 m,
                 q.aw_valid,
                 q.ar_valid,
                 q.w_valid,
                 q.b_ready,
                 q.r_ready
                 ));
      end
    end
    if (ctrl.event_pulse !== '0 || ctrl.flush_done !== 1'b0 || ctrl.irq !== 1'b0 ||
        apb.vif.rsp.pready !== 1'b0) begin
      tb_error($sformatf(
               "in reset: event_o %h flush_done_o %b irq_o %b PREADY %b",
               ctrl.event_pulse,
               ctrl.flush_done,
               ctrl.irq,
               apb.vif.rsp.pready
               ));
    end

    // Reported once per reset so the rest of the test still runs
    if (tb_errors != reset_check_errors) reset_outputs_reported = 1;
  endfunction

  // Initialization ends within its bound, and the memory ports then keep RREADY and BREADY high
  function void arm_after_init();
    foreach (req[p]) begin
      if (req[p].first_accept < 0 && tb_cycle - reset_release > MaxInitCycles && !init_late[p]) begin
        init_late[p] = 1;
        tb_error($sformatf("port %0d accepts nothing %0d cycles after reset", p, MaxInitCycles));
      end
    end
    if (req[0].first_accept >= 0) foreach (mem[m]) mem[m].check_ready_high = 1;
  endfunction

  function void watch_outputs();
    for (int e = 0; e < NumEvents; e++) if (ctrl.event_pulse[e] === 1'b1) event_count[e]++;
    if (ctrl.flush_done === 1'b1 && !flush_done_prev) flush_done_rises++;
    flush_done_prev = (ctrl.flush_done === 1'b1);
  endfunction

  function void watchdog();
    if (!ctrl.rst_n) return;
    if (!ports_idle() && tb_cycle - last_progress() > hang_limit) begin
      fail_now($sformatf(
               "hang: no requester handshake for %0d cycles with %0d transfers open",
               hang_limit,
               open_count()
               ));
    end
    if (tb_cycle > cycle_limit) fail_now($sformatf("cycle limit %0d reached", cycle_limit));
    if (tb_errors >= tb_max_errors) fail_now("too many errors");
  endfunction

  function int unsigned open_count();
    int unsigned n;
    n = 0;
    foreach (req[p]) n += req[p].outstanding();
    return n;
  endfunction

  function void fail_now(string reason);
    $display("FAIL %s %s", tb_test_name, reason);
    report_open();
    $fatal(1, "test %s failed", tb_test_name);
  endfunction

  function void report_open();
    foreach (req[p]) begin
      foreach (req[p].rd_out[i]) begin
        if (i < 4)
          tb_info($sformatf(
                  "open %s beats %0d", req[p].rd_out[i].describe(), req[p].rd_out[i].beats_done));
      end
      foreach (req[p].wr_out[i]) begin
        if (i < 4) tb_info($sformatf("open %s", req[p].wr_out[i].describe()));
      end
      if (req[p].aw_q.size() + req[p].ar_q.size() + req[p].w_q.size() > 0) begin
        tb_info($sformatf(
                "port %0d waiting: %0d AW, %0d W, %0d AR",
                p,
                req[p].aw_q.size(),
                req[p].w_q.size(),
                req[p].ar_q.size()
                ));
      end
    end
  endfunction

  // Asynchronous assertion inside a cycle, release after a falling edge
  task reset(int unsigned cycles = 8);
    @(negedge ctrl.clk_i);
    #(0.2 + 0.1 * $urandom_range(7, 0));
    ctrl.rst_n = 1'b0;
    foreach (init_late[p]) init_late[p] = 0;
    reset_outputs_reported = 0;
    foreach (req[p]) req[p].reset();
    foreach (mem[m]) mem[m].reset();
    hyd_line_writes::clear();
    model.reset();
    repeat (cycles) @(negedge ctrl.clk_i);
    #0.2;
    ctrl.rst_n = 1'b1;
    reset_release = tb_cycle;
  endtask

  task wait_cycles(int unsigned n);
    repeat (n) @(negedge ctrl.clk_i);
  endtask

  // First cycle any requester port raises AWREADY or ARREADY
  task wait_accept(output longint cycle, input int port = 0);
    while (req[port].first_accept < 0) @(negedge ctrl.clk_i);
    cycle = req[port].first_accept;
  endtask

  task wait_ports_idle(longint limit = 200000);
    longint start;
    start = tb_cycle;
    while (!ports_idle()) begin
      @(negedge ctrl.clk_i);
      if (tb_cycle - start > limit) fail_now("ports did not drain");
    end
  endtask

  task wait_txn(hyd_axi_txn t);
    while ((t.write && t.t_b < 0) || (!t.write && t.t_last_r < 0)) @(negedge ctrl.clk_i);
  endtask

  function void set_backpressure(int unsigned req_percent, int unsigned mem_percent);
    foreach (req[p]) begin
      req[p].r_ready_percent  = req_percent;
      req[p].b_ready_percent  = req_percent;
      req[p].ax_valid_percent = 100 - (100 - req_percent) / 2;
      req[p].w_valid_percent  = req_percent;
    end
    foreach (mem[m]) begin
      mem[m].ar_ready_percent = mem_percent;
      mem[m].aw_ready_percent = mem_percent;
      mem[m].w_ready_percent  = mem_percent;
      mem[m].r_valid_percent  = mem_percent;
      mem[m].b_valid_percent  = mem_percent;
    end
  endfunction

  function void set_latency(int unsigned latency, int unsigned jitter = 0);
    foreach (mem[m]) begin
      mem[m].latency = latency;
      mem[m].latency_jitter = jitter;
    end
  endfunction

  function void summary();
    longint ar;
    longint aw;
    ar = 0;
    aw = 0;
    foreach (mem[m]) begin
      ar += mem[m].ar_count;
      aw += mem[m].aw_count;
      if (mem[m].unexpected_partial > 1) begin
        tb_info($sformatf(
                "memory port %0d: %0d partial-strobe writes without a fill error",
                m,
                mem[m].unexpected_partial
                ));
      end
    end
    tb_info($sformatf(
            "checked %0d reads, %0d writes, %0d beats, %0d bytes (%0d with several legal values); memory %0d reads, %0d writes; %0d write pieces still open in the model",
            sb.reads_checked,
            sb.writes_checked,
            sb.beats_checked,
            sb.bytes_checked,
            sb.ambiguous_bytes,
            ar,
            aw,
            model.events_live
            ));
  endfunction

  function void finish();
    summary();
    if (tb_errors == 0 && tb_misses == 0) begin
      $display("PASS %s", tb_test_name);
      $finish;
    end else begin
      $display("FAIL %s %0d errors, %0d target misses, first: %s", tb_test_name, tb_errors,
               tb_misses, (tb_errors != 0) ? tb_first_error : tb_first_miss);
      $fatal(1, "test %s failed", tb_test_name);
    end
  endfunction
endclass
