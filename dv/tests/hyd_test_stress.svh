// Stress tests: maintenance, reprogramming, memory errors, power failure and reset under traffic

localparam addr_t ProbeBase = 40'h20_0000_0000;
localparam addr_t ErrorBase = 40'h28_0000_0000;
localparam int unsigned ProbePart = 6;
localparam int unsigned ProbeLines = 64;

// Initialization may keep a waiting request without any handshake for up to 1,024 cycles.
// Every other wait in these tests (memory latency, bank map drain, writes held by FLUSH_ALL)
// has handshakes on a requester or memory port while it lasts, so twice that bound is a hang.
localparam int unsigned StressHangCycles = 2 * MaxInitCycles;

class hyd_test_stress_base extends hyd_test_rel_soak;
  bit [ReqUserWidth-1:0] users[$];
  bit traffic_on;
  int unsigned traffic_percent;
  longint quiet_from;
  longint mem_activity;
  bit own_flush_check;
  bit lost_lines[line_t];
  int unsigned own_flush_mismatches;
  int unsigned busy_refusals;
  int unsigned bankmap_refusals;
  int unsigned cap_refusals;
  bit [31:0] bankmap_value;

  function new(hyd_env e);
    super.new(e);
    knobs.burst_kind_weight = '{30, 40, 30};
    knobs.narrow_percent = 50;
    knobs.unaligned_percent = 40;
    knobs.full_strobe_percent = 50;
  endfunction

  // Hang watchdog
  task start_watchdog();
    fork
      forever begin
        longint m;
        @(negedge env.ctrl.clk_i);
        #1.2;
        m = 0;
        foreach (env.mem[i]) begin
          m += env.mem[i].ar_count + env.mem[i].aw_count + env.mem[i].r_beats;
          m += env.mem[i].w_beats + env.mem[i].b_count;
        end
        if (env.ctrl.rst_n !== 1'b1 || m != mem_activity || env.ports_idle()) quiet_from = tb_cycle;
        if (env.last_progress() > quiet_from) quiet_from = env.last_progress();
        mem_activity = m;
        if (tb_cycle - quiet_from > StressHangCycles) begin
          env.fail_now($sformatf(
                       "hang: no handshake on any requester or memory port for %0d cycles, %0d transfers open",
                       StressHangCycles,
                       env.open_count()
                       ));
        end
      end
    join_none
  endtask

  // Memory against the model at each rise of flush_done, leaving out lines whose write-back
  // was refused by the memory
  task start_flush_check();
    flush_check_on  = 0;
    own_flush_check = 1;
    fork
      forever begin
        @(negedge env.ctrl.clk_i);
        #1.15;
        if (env.ctrl.rst_n === 1'b1 && env.ctrl.flush_done === 1'b1 && flush_rise_cycle == tb_cycle - 1)
          own_flush_mismatches += compare_except(tb_cycle - 1);
      end
    join_none
  endtask

  function int unsigned compare_except(longint c);
    int unsigned mismatches;
    mismatches = 0;
    foreach (env.model.lines[l]) begin
      line_data_t mem;
      bit [WordsPerLine-1:0] poison;
      if (lost_lines.exists(l)) continue;
      mem = env.dram.read_line(l);
      poison = env.dram.read_poison(l);
      for (int b = 0; b < LineBytes; b++) begin
        byte unsigned values[$];
        bit found;
        if (poison[b/8]) continue;
        env.model.byte_candidates(l, b, c, c + 1, values);
        found = 0;
        foreach (values[v]) if (values[v] == mem[b*8+:8]) found = 1;
        if (!found) begin
          mismatches++;
          if (mismatches <= 8)
            tb_error($sformatf(
                     "at the rise of flush_done: memory byte %010h holds %02h, the flat model expects %02h (%s)",
                     {l, 6'b0} + b,
                     mem[b*8+:8],
                     values[0],
                     last_write_of(
                         l, b
                     )
                     ));
        end
      end
    end
    tb_info($sformatf(
            "flush_done rose; memory compared with the flat model, %0d bytes differ", mismatches));
    return mismatches;
  endfunction

  // Traffic
  function int pick_window();
    int found[$];
    for (int n = 0; n < NumWindows; n++) if (pm.win_en[n]) found.push_back(n);
    if (found.size() == 0) return -1;
    return found[$urandom_range(found.size()-1, 0)];
  endfunction

  // Window writes and polls
  function void window_access(int port);
    int n;
    addr_t a;
    n = pick_window();
    if (n < 0) return;
    a = pm.win_base[n] + addr_t'(64 * $urandom_range((1 << (pm.win_size_log2[n] - 6)) - 1, 0));
    if (chance(60)) begin
      if (env.req[port].aw_q.size() >= 4) return;
      if (chance(70)) void'(wr_bytes(port, a + 16 * $urandom_range(3, 0), 16, 0, 0));
      else void'(wr_line(port, a, 0, 0, 0));
    end else if (env.req[port].ar_q.size() < 4) begin
      void'(rd_line(port, a, 0, 1, 0));
    end
  endfunction

  task stress_traffic();
    while (traffic_on) begin
      env.wait_cycles(1);
      if (!traffic_on) break;
      for (int p = 0; p < NumReq; p++) begin
        bit is_write;
        if (!chance(traffic_percent)) continue;
        if (chance(12)) begin
          window_access(p);
          continue;
        end
        is_write = chance(50);
        if ((is_write ? env.req[p].aw_q.size() : env.req[p].ar_q.size()) < 4)
          env.req[p].push(tagged_random(is_write, users));
      end
    end
  endtask

  task start_traffic();
    traffic_on = 1;
    fork
      stress_traffic();
    join_none
  endtask

  task stop_traffic();
    traffic_on = 0;
    quiesce();
  endtask

  // Set-up
  task setup_round();
    if (chance(25)) env.set_latency($urandom_range(300, 150), $urandom_range(60, 0));
    else env.set_latency($urandom_range(80, 20), $urandom_range(40, 0));
    env.set_backpressure($urandom_range(100, 70), $urandom_range(100, 60));
    traffic_percent = $urandom_range(60, 25);
    fp.conflict_percent = chance(30) ? 40 : 15;
    maint(OpClean);
    quiesce();
    configure(users);
    set_part(ProbePart, 16'hffff);
  endtask

  // Probe lines see no traffic, so memory must hold them exactly after an operation that
  // covers them
  task write_probes(output int unsigned count);
    hyd_axi_txn list[$];
    count = $urandom_range(ProbeLines, 8);
    for (int unsigned i = 0; i < count; i++) begin
      addr_t a;
      a = ProbeBase + addr_t'(64 * i);
      if (chance(60)) list.push_back(wr_line(i % NumReq, a, part_user(ProbePart), 0, 0));
      else
        list.push_back(wr_bytes(
                       i % NumReq, a + 16 * $urandom_range(3, 0), 16, part_user(ProbePart), 0));
    end
    wait_all(list);
  endtask

  function bit covers_probes(int unsigned op, int unsigned scope, int unsigned part, addr_t base,
                             addr_t limit);
    if (op == OpFlushAll || scope == ScopeAllLines) return 1;
    if (scope == ScopePartition) return part == ProbePart;
    return base <= ProbeBase && limit >= ProbeBase + 64 * (ProbeLines - 1);
  endfunction

  task check_probes(string what, int unsigned count, bit invalidated);
    hyd_axi_txn reads[$];
    for (int unsigned i = 0; i < count; i++) begin
      addr_t a;
      a = ProbeBase + addr_t'(64 * i);
      if (!memory_matches(line_of(a)))
        tb_error($sformatf("%s: line %010h not in memory at DONE", what, a));
    end
    if (!invalidated) return;
    for (int unsigned i = 0; i < count; i++)
      reads.push_back(rd_line(i % NumReq, ProbeBase + addr_t'(64 * i), part_user(ProbePart), 1, 0));
    wait_all(reads);
    foreach (reads[i])
      if (was_hit(reads[i]))
        tb_error($sformatf("%s: line %010h still valid at DONE", what, reads[i].addr));
  endtask

  // Register accesses under traffic
  task start_refused(int unsigned op, int unsigned scope, string what);
    bit [31:0] unused;
    bit err;
    longint a;
    longint d;
    apb_access(1, OffMaintCmd, MaintStart | (32'(scope) << 4) | 32'(op), unused, err, a, d);
    if (err !== 1'b1) tb_error($sformatf("START while %s is busy: no PSLVERR", what));
    else busy_refusals++;
  endtask

  // A line read to its end is valid until an invalidating operation, so with none running
  // the bank map write must be refused. During CLEAN_INV both outcomes are legal.
  task anchor_line();
    hyd_axi_txn t;
    t = rd_line(0, fp.hot_base + addr_t'(64 * $urandom_range(63, 0)), 0, 1, 0);
    env.wait_txn(t);
  endtask

  function hyd_bankmap_t map_of(bit [31:0] value);
    hyd_bankmap_t map;
    map = '0;
    for (int k = 0; k < 4; k++) begin
      map.enable[k]   = value[8*k+7];
      map.position[k] = value[8*k+:6];
    end
    return map;
  endfunction

  task bankmap_write(string what, bit must_refuse);
    bit [31:0] unused;
    bit [31:0] value;
    bit err;
    longint a;
    longint d;
    value = (bankmap_value == 32'h8c8d_8e8f) ? 32'h9190_8e8d : 32'h8c8d_8e8f;
    apb_access(1, OffBankmap, value, unused, err, a, d);
    if (err === 1'b1) begin
      bankmap_refusals++;
    end else if (must_refuse) begin
      tb_error($sformatf("bank map write %s: no PSLVERR with lines valid", what));
    end else begin
      tb_info($sformatf("bank map write %s found the cache empty and took %08h", what, value));
      bankmap_value = value;
    end
    if (err !== 1'b1) tb_bankmap = map_of(value);
    expect_reg(OffBankmap, bankmap_value, '1, {"BANKMAP after a write ", what, ":"});
  endtask

  task bankmap_refused(string what);
    anchor_line();
    bankmap_write(what, 1);
  endtask

  // New way mask and cap of a partition that traffic uses; a cap below a slice's count is
  // refused and the old one stays
  task reprogram_part(int unsigned p);
    bit [31:0] unused;
    bit [31:0] readback;
    bit err;
    longint a;
    longint d;
    bit [15:0] ways;
    int unsigned cap;
    ways = chance(15) ? 16'h0 : 16'($urandom);
    wr(OffPartWays + PartStride * p, {ways & pm.stash_ways[p], ways});
    pm.ways[p] = ways;
    pm.stash_ways[p] = ways & pm.stash_ways[p];
    cap = random_cap();
    apb_access(1, OffPartDirtyCap + PartStride * p, cap, unused, err, a, d);
    if (err === 1'b1) cap_refusals++;
    else pm.cap[p] = cap;
    rd(OffPartDirtyCap + PartStride * p, readback);
    if (readback != pm.cap[p])
      tb_error($sformatf(
               "PART_DIRTY_CAP %0d reads %0d after writing %0d (PSLVERR %0d), expected %0d",
               p,
               readback,
               cap,
               err,
               pm.cap[p]
               ));
  endtask

  // One operation, and a register write while it is busy
  task run_op(int unsigned op, int unsigned scope, int unsigned part, addr_t base, addr_t limit,
              bit probes_fresh, int unsigned probe_count);
    longint start;
    longint took;
    longint rises;
    string what;
    bit probe_scope;
    bit long_walk;
    int unsigned follow;
    what = $sformatf("op %0d scope %0d part %0d", op, scope, part);
    probe_scope = probes_fresh && covers_probes(op, scope, part, base, limit);
    long_walk = Cfg.SetsPerSlice / 2 > 32;
    follow = $urandom_range(3, 0);
    if (follow == 2) anchor_line();
    rises = flush_rises;
    maint_start(op, scope, part, start, base, limit);
    case (follow)
      0: if (long_walk) start_refused($urandom_range(2, 0), ScopeAllLines, what);
      1: if (long_walk) wr(OffMaintBaseLo, 0, 1);
      2: bankmap_write($sformatf("during %s", what), op != OpCleanInv);
      default: ;
    endcase
    if (op == OpFlushAll) wait_flush_rise(rises, start, 60000, took);
    wait_maint_done(60000);
    tb_info($sformatf("%s: START in cycle %0d, DONE by %0d", what, start, tb_cycle));
    if (probe_scope) check_probes(what, probe_count, op == OpCleanInv && scope != ScopeAllLines);
  endtask

  // Operations back to back
  task maint_chain(int unsigned count);
    int unsigned probe_count;
    bit fresh;
    fresh = 0;
    probe_count = 0;
    for (int unsigned k = 0; k < count; k++) begin
      int unsigned op;
      int unsigned scope;
      int unsigned part;
      addr_t base;
      addr_t limit;
      if (chance(50)) begin
        write_probes(probe_count);
        fresh = 1;
      end
      op = $urandom_range(2, 0);
      scope = $urandom_range(2, 0);
      part = chance(50) ? ProbePart : $urandom_range(5, 0);
      if (chance(50)) begin
        base  = ProbeBase;
        limit = ProbeBase + 64 * (ProbeLines - 1);
      end else begin
        base  = fp.hot_base + addr_t'($urandom_range(15, 0)) * 40'h1000;
        limit = base + 40'h1fc0;
      end
      run_op(op, scope, part, base, limit, fresh, probe_count);
      if (op == OpCleanInv && covers_probes(op, scope, part, base, limit)) fresh = 0;
      if (chance(30)) reprogram_part($urandom_range(5, 1));
    end
  endtask

  // Lines written and then made to fail at the memory: write-back refused, fill refused, or a
  // poisoned word on RUSER
  task arm_memory_errors(int unsigned round, bit with_write_errors, ref addr_t lost[$],
                         ref addr_t fill_lines[$], ref addr_t poison_lines[$]);
    hyd_axi_txn list[$];
    addr_t a;
    for (int i = 0; i < 24; i++) begin
      a = ErrorBase + addr_t'(round) * 40'h10_0000 + addr_t'(64 * i);
      if (with_write_errors && i < 8) begin
        list.push_back(wr_line(i % NumReq, a, 0, 0, 0));
        lost.push_back(a);
      end else if (i < 16) begin
        env.dram.inject_read_error(line_of(a), chance(50) ? RespSlverr : RespDecerr, 1);
        env.dram.partial_strobe_ok[line_of(a)] = 1;
        fill_lines.push_back(a);
      end else begin
        env.dram.poison[line_of(a)] = 8'(1 << $urandom_range(7, 0));
        poison_lines.push_back(a);
      end
    end
    wait_all(list);
    foreach (lost[i]) begin
      env.dram.write_err[line_of(lost[i])] = chance(50) ? RespSlverr : RespDecerr;
      lost_lines[line_of(lost[i])] = 1;
    end
  endtask

  // Accesses to the failing lines
  task error_accesses(ref addr_t fill_lines[$], ref addr_t poison_lines[$],
                      ref hyd_axi_txn list[$]);
    foreach (fill_lines[i]) begin
      hyd_axi_txn t;
      env.wait_cycles($urandom_range(20, 0));
      if (i % 2 == 0) begin
        t = wr_bytes(i % NumReq, fill_lines[i] + 16 * $urandom_range(3, 0), 16, 0, 0);
      end else begin
        t = rd_line(i % NumReq, fill_lines[i], 0, 1, 0);
        t.expect_slverr = 1;
      end
      list.push_back(t);
    end
    foreach (poison_lines[i]) begin
      hyd_axi_txn t;
      env.wait_cycles($urandom_range(20, 0));
      t = rd_line(i % NumReq, poison_lines[i], 0, 1, 0);
      t.expect_slverr = 1;
      list.push_back(t);
    end
  endtask

  // Refused write-backs lose their bytes, so the clean copies are dropped and the model
  // takes memory's value
  task forget_lost(ref addr_t lost[$]);
    hyd_axi_txn reads[$];
    maint(OpCleanInv);
    foreach (lost[i]) begin
      env.dram.write_err.delete(line_of(lost[i]));
      resync_line(line_of(lost[i]));
      lost_lines.delete(line_of(lost[i]));
    end
    foreach (lost[i]) reads.push_back(rd_line(i % NumReq, lost[i], 0, 1, 0));
    wait_all(reads);
  endtask

  task read_error_counts(output bit [31:0] counts[5]);
    for (int n = 0; n < 5; n++) rd(OffErrCount + 4 * n, counts[n]);
  endtask

  // Power failure during an operation
  task power_fail_during_op(output longint took);
    longint start;
    longint rises;
    int unsigned op;
    op = $urandom_range(2, 0);
    rises = flush_rises;
    maint_start(op, $urandom_range(2, 0) == 2 ? ScopePartition : ScopeAllLines, ProbePart, start);
    env.wait_cycles($urandom_range(600, 0));
    @(negedge env.ctrl.clk_i);
    if (chance(50)) #0.3;
    else #0.8;
    env.ctrl.power_fail = 1'b1;
    start = tb_cycle;
    wait_flush_rise(rises, start, 60000, took);
    tb_info($sformatf("power failed during op %0d; flush_done %0d cycles later", op, took));
  endtask

  task expect_power_fail_done();
    bit [31:0] status;
    longint start;
    rd(OffMaintStatus, status);
    if (status[3:0] != 4'b1110)
      tb_error($sformatf(
               "MAINT_STATUS %08h after a power-fail flush, POWER_FAIL, FLUSH_DONE and DONE expected",
               status
               ));
    maint_start(OpClean, ScopeAllLines, 0, start, 0, 0, 1);
  endtask

  // Reset with an access in the first cycle after
  task reset_with_first_access(string what, int unsigned cycles);
    hyd_axi_txn first_rd[NumReq];
    hyd_axi_txn first_wr[NumReq];
    traffic_on = 0;
    tb_info($sformatf("reset %s with %0d transfers open", what, env.open_count()));
    fork
      env.reset(cycles);
    join_none
    env.wait_cycles(2);
    env.ctrl.power_fail = 1'b0;
    env.apb.vif.req = '0;
    env.dram.read_err.delete();
    env.dram.read_err_count.delete();
    env.dram.write_err.delete();
    lost_lines.delete();
    pm.reset();
    tb_bankmap = '0;
    bankmap_value = 0;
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
      if (first_rd[p].t_ax != env.req[p].first_accept || first_wr[p].t_ax != env.req[p].first_accept)
        tb_error($sformatf(
                 "port %0d after reset %s: first read in cycle %0d, first write in %0d, port accepted from %0d",
                 p,
                 what,
                 first_rd[p].t_ax,
                 first_wr[p].t_ax,
                 env.req[p].first_accept
                 ));
      pm.access(p, first_wr[p].addr, 0, 1);
    end
    quiesce();
    if (env.ctrl.flush_done !== 1'b0) tb_error($sformatf("flush_done high after reset %s", what));
    expect_reg(OffMaintStatus, 0, '1, {"MAINT_STATUS after reset ", what, ":"});
    expect_reg(OffBankmap, 0, '1, {"BANKMAP after reset ", what, ":"});
    expect_reg(OffPartWays, 32'h0000_ffff, '1, {"PART_WAYS 0 after reset ", what, ":"});
    for (int p = 1; p <= ProbePart; p++)
      expect_reg(OffPartWays + PartStride * p, 0, '1, {"PART_WAYS after reset ", what, ":"});
    expect_reg(OffErrStatus, 0, '1, {"ERR_STATUS after reset ", what, ":"});
    for (int n = 0; n < 5; n++)
      expect_reg(OffErrCount + 4 * n, 0, '1, {"ERR_COUNT after reset ", what, ":"});
    check_caps($sformatf("after reset %s", what), 1, 16);
  endtask

  function void report_counts();
    tb_measure("stress_busy_start_refusals", real'(busy_refusals), "");
    tb_measure("stress_bankmap_refusals", real'(bankmap_refusals), "");
    tb_measure("stress_cap_refusals", real'(cap_refusals), "");
  endfunction
endclass

// CLEAN, CLEAN_INV and FLUSH_ALL of every scope back to back under traffic, with START, range
// and bank map writes while busy and partitions reprogrammed between them
class hyd_test_stress_maint_chain extends hyd_test_stress_base;
  function new(hyd_env e);
    super.new(e);
  endfunction

  task body();
    wait_ready();
    start_monitors();
    start_watchdog();
    for (int round = 0; round < 3; round++) begin
      setup_round();
      start_traffic();
      env.wait_cycles($urandom_range(400, 50));
      maint_chain(6);
      bankmap_refused($sformatf("in round %0d", round));
      stop_traffic();
      check_caps($sformatf("round %0d", round));
    end

    // An emptied cache takes a bank map, and the chain runs again on the new hash
    maint(OpCleanInv);
    bankmap_value = (bankmap_value == 32'h8c8d_8e8f) ? 32'h9190_8e8d : 32'h8c8d_8e8f;
    wr(OffBankmap, bankmap_value);
    tb_bankmap = map_of(bankmap_value);
    setup_round();
    start_traffic();
    maint_chain(4);
    stop_traffic();
    report_counts();
    finish_checks();
  endtask
endclass

// Way masks, dirty caps and bank map writes under traffic, with FLUSH_ALL in between
class hyd_test_stress_reprogram extends hyd_test_stress_base;
  function new(hyd_env e);
    super.new(e);
  endfunction

  task body();
    wait_ready();
    start_monitors();
    start_watchdog();
    for (int round = 0; round < 3; round++) begin
      longint start;
      longint took;
      setup_round();
      start_traffic();
      for (int k = 0; k < 12; k++) begin
        env.wait_cycles($urandom_range(150, 10));
        case ($urandom_range(
            4, 0
        ))
          0: bankmap_refused($sformatf("in round %0d", round));
          1: begin
            maint_start(OpClean, ScopePartition, $urandom_range(5, 1), start);
            wait_maint_done(60000);
          end
          default: reprogram_part($urandom_range(5, 1));
        endcase
        check_caps($sformatf("round %0d step %0d", round, k));
      end
      flush_and_wait(start, took, 60000);
      wait_maint_done(60000);
      stop_traffic();
      check_caps($sformatf("round %0d", round));
    end
    report_counts();
    finish_checks();
  endtask
endclass

// SLVERR and DECERR on write-backs and fills, and poisoned fills, landing during FLUSH_ALL
// under traffic; the round after the last ends with a power failure during an operation
class hyd_test_stress_flush_errors extends hyd_test_stress_base;
  function new(hyd_env e);
    super.new(e);
  endfunction

  task body();
    longint took;
    wait_ready();
    start_monitors();
    start_watchdog();
    start_flush_check();
    clear_errors();
    for (int round = 0; round < 3; round++) begin
      addr_t lost[$];
      addr_t fill_lines[$];
      addr_t poison_lines[$];
      hyd_axi_txn list[$];
      addr_t dirty[$];
      bit [31:0] counts_before[5];
      bit [31:0] counts_after[5];
      longint start;
      longint rises;
      setup_round();
      dirty_lines(192, 0, 300 + 10 * round, dirty);
      write_lines(dirty);
      read_error_counts(counts_before);
      arm_memory_errors(round, 1, lost, fill_lines, poison_lines);
      start_traffic();
      env.wait_cycles($urandom_range(400, 50));
      rises = flush_rises;
      fork
        begin
          maint_start(OpFlushAll, ScopeAllLines, 0, start);
          wait_flush_rise(rises, start, 60000, took);
          wait_maint_done(60000);
        end
        begin
          env.wait_cycles($urandom_range(100, 0));
          error_accesses(fill_lines, poison_lines, list);
        end
      join
      tb_info($sformatf("round %0d: FLUSH_ALL with memory errors took %0d cycles", round, took));
      wait_all(list);
      stop_traffic();
      read_error_counts(counts_after);
      if (counts_after[4] - counts_before[4] != lost.size())
        tb_error($sformatf(
                 "round %0d: ERR_COUNT 4 rose by %0d for %0d refused write-backs",
                 round,
                 counts_after[4] - counts_before[4],
                 lost.size()
                 ));
      if (counts_after[3] - counts_before[3] != fill_lines.size())
        tb_error($sformatf(
                 "round %0d: ERR_COUNT 3 rose by %0d for %0d failed fills",
                 round,
                 counts_after[3] - counts_before[3],
                 fill_lines.size()
                 ));
      expect_reg(OffErrStatus, 32'h18, 32'h18, $sformatf("ERR_STATUS after round %0d:", round));
      forget_lost(lost);
      clear_errors();
      check_caps($sformatf("round %0d", round));
    end

    // Power fails while an operation runs and the memory still refuses fills
    begin
      addr_t lost[$];
      addr_t fill_lines[$];
      addr_t poison_lines[$];
      hyd_axi_txn list[$];
      setup_round();
      arm_memory_errors(3, 0, lost, fill_lines, poison_lines);
      start_traffic();
      env.wait_cycles($urandom_range(400, 50));
      fork
        power_fail_during_op(took);
        error_accesses(fill_lines, poison_lines, list);
      join
      wait_all(list);
      traffic_on = 0;
      quiesce();
      expect_power_fail_done();
      reset_with_first_access("after the power failure", 8);
    end
    finish_checks();
    if (own_flush_mismatches != 0)
      tb_error($sformatf("%0d bytes of memory differed at flush_done", own_flush_mismatches));
  endtask
endclass

// Power failure at a random point of each kind of operation under traffic, then reset
class hyd_test_stress_power_fail_maint extends hyd_test_stress_base;
  function new(hyd_env e);
    super.new(e);
  endfunction

  task body();
    wait_ready();
    start_monitors();
    start_watchdog();
    for (int round = 0; round < 4; round++) begin
      longint took;
      int unsigned probe_count;
      addr_t dirty[$];
      setup_round();
      dirty_lines(128, 0, 400 + 10 * round, dirty);
      write_lines(dirty);
      write_probes(probe_count);
      start_traffic();
      env.wait_cycles($urandom_range(600, 20));
      power_fail_during_op(took);
      check_probes($sformatf("power failure in round %0d", round), probe_count, 0);
      env.wait_cycles($urandom_range(200, 0));
      traffic_on = 0;
      quiesce();
      expect_power_fail_done();
      reset_with_first_access($sformatf("after power failure %0d", round), $urandom_range(16, 2));
    end
    finish_checks();
  endtask
endclass

// A reset at a random point of each stress scenario, with an access in the first cycle after
class hyd_test_stress_reset_points extends hyd_test_stress_base;
  function new(hyd_env e);
    super.new(e);
  endfunction

  task scenario(int unsigned kind, int unsigned round);
    longint start;
    longint took;
    addr_t lost[$];
    addr_t fill_lines[$];
    addr_t poison_lines[$];
    hyd_axi_txn list[$];
    case (kind)
      0: maint_chain(4);
      1:
      repeat (8) begin
        reprogram_part($urandom_range(5, 1));
        env.wait_cycles($urandom_range(100, 0));
      end
      2: begin
        bankmap_refused("before the reset");
        maint_start(OpClean, ScopeAllLines, 0, start);
        bankmap_write("during CLEAN before the reset", 1);
        wait_maint_done(60000);
        maint_start(OpCleanInv, ScopeAllLines, 0, start);
        bankmap_write("during CLEAN_INV before the reset", 0);
      end
      3: begin
        arm_memory_errors(round, 0, lost, fill_lines, poison_lines);
        fork
          flush_and_wait(start, took, 60000);
          error_accesses(fill_lines, poison_lines, list);
        join
      end
      default: power_fail_during_op(took);
    endcase
    tb_info($sformatf("round %0d: scenario %0d ended before the reset", round, kind));
  endtask

  task body();
    wait_ready();
    start_monitors();
    start_watchdog();
    for (int round = 0; round < 10; round++) begin
      int unsigned kind;
      int unsigned cut;
      kind = round % 5;
      cut  = $urandom_range(2500, 30);
      setup_round();
      start_traffic();
      env.wait_cycles($urandom_range(300, 0));
      fork
        begin
          fork
            scenario(kind, round);
          join_none
          env.wait_cycles(cut);

          // Reset goes low in the same instant the scenario stops, so an APB access that
          // it leaves open is cut by the reset and never seen half finished
          #0.5;
          disable fork;
          env.ctrl.rst_n = 1'b0;
        end
      join
      reset_with_first_access($sformatf("%0d cycles into scenario %0d", cut, kind), $urandom_range(
                              16, 2));
    end
    start_traffic();
    env.wait_cycles(500);
    stop_traffic();
    maint(OpFlushAll);
    finish_checks();
  endtask
endclass

function automatic hyd_test_base create_stress_test(string name, hyd_env env);
  hyd_test_stress_maint_chain maint_chain;
  hyd_test_stress_reprogram reprogram;
  hyd_test_stress_flush_errors flush_errors;
  hyd_test_stress_power_fail_maint power_fail;
  hyd_test_stress_reset_points reset_points;
  case (name)
    "stress_maint_chain": begin
      maint_chain = new(env);
      return maint_chain;
    end
    "stress_reprogram": begin
      reprogram = new(env);
      return reprogram;
    end
    "stress_flush_errors": begin
      flush_errors = new(env);
      return flush_errors;
    end
    "stress_power_fail_maint": begin
      power_fail = new(env);
      return power_fail;
    end
    "stress_reset_points": begin
      reset_points = new(env);
      return reset_points;
    end
    default: return create_gaps_test(name, env);
  endcase
endfunction
