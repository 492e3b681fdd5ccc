// Reads and writes meeting at one bank's issue stage

virtual class hyd_test_rw_base extends hyd_test_hitpath_base;
  bit reading;
  bit reader_busy;
  int unsigned reads_sent;

  function new(hyd_env e);
    super.new(e);
  endfunction

  pure virtual function addr_t reader_line(int port);

  // Ports 1 and up keep depth reads in flight each, one per ARID, and send a slot's next
  // read in the cycle after its last beat
  task read_loop(int unsigned depth, bit [ReqIdWidth-1:0] first_id);
    hyd_axi_txn slot[NumReq][$];
    reader_busy = 1;
    for (int p = 1; p < NumReq; p++) begin
      for (int unsigned k = 0; k < depth; k++) slot[p].push_back(null);
    end
    while (reading) begin
      for (int p = 1; p < NumReq; p++) begin
        for (int unsigned k = 0; k < depth; k++) begin
          if (slot[p][k] == null || slot[p][k].t_last_r >= 0) begin
            slot[p][k] = read_id(p, reader_line(p), first_id + 8'(k));
            reads_sent++;
          end
        end
      end
      env.wait_cycles(1);
    end
    reader_busy = 0;
  endtask

  task start_readers(int unsigned depth, bit [ReqIdWidth-1:0] first_id);
    reading = 1;
    fork
      read_loop(depth, first_id);
    join_none
    env.wait_cycles(1);
  endtask

  task stop_readers();
    reading = 0;
    while (reader_busy) env.wait_cycles(1);
  endtask

  // Lines of one slice and set, checked against the testbench's hash
  function void set_lines(int unsigned slice, int unsigned set, int unsigned count,
                          longint unsigned first_tag, ref addr_t lines[$]);
    for (int unsigned i = 0; i < count; i++) begin
      addr_t a;
      int unsigned got_slice;
      int unsigned got_set;
      a = addr_of(slice, set, first_tag + i);
      got_slice = slice_of(a);
      got_set = set_of(a);
      if (got_slice != slice || got_set != set) begin
        tb_error($sformatf(
                 "line %010h maps to slice %0d set %0d, not slice %0d set %0d",
                 a,
                 got_slice,
                 got_set,
                 slice,
                 set
                 ));
      end
      lines.push_back(a);
    end
  endfunction
endclass

// A full-line write to a set that the other ports read back to back, followed by writes of its
// own port to another set of the bank on other AWIDs. Its B must come while the reads go on.
class hyd_test_rw1_write_behind_set_reads extends hyd_test_rw_base;
  localparam int unsigned ReadCycles = 3000;
  localparam int unsigned LeadCycles = 200;
  localparam int unsigned WriteGap = 20;
  localparam int unsigned ReadDepth = 8;
  localparam int unsigned OtherLines = 8;
  localparam longint WriteBound = 2000;
  localparam bit [ReqIdWidth-1:0] FirstReadId = 8'h40;
  localparam bit [ReqIdWidth-1:0] TargetId = 8'h01;

  addr_t read_set [$];
  addr_t write_set[$];

  function new(hyd_env e);
    super.new(e);
  endfunction

  function addr_t reader_line(int port);
    return read_set[$urandom_range(read_set.size()-1, 0)];
  endfunction

  // Issue rates of the banks that saw traffic during the reads
  function void report_banks();
    real busiest;
    busiest = hyd_perf_probe_pkg::bank_utilization_max();
    foreach (hyd_perf_probe_pkg::window_cycles[bank]) begin
      longint cycles;
      longint reads;
      longint writes;
      cycles = hyd_perf_probe_pkg::window_cycles[bank];
      if (cycles == 0 || hyd_perf_probe_pkg::issue_cycles[bank] == 0) continue;
      reads = count_of(hyd_perf_probe_pkg::read_first, bank);
      writes = count_of(hyd_perf_probe_pkg::write_first, bank) +
          count_of(hyd_perf_probe_pkg::write_repeat, bank);
      tb_info($sformatf(
              "bank %s: %0.3f issues per cycle, %0d first read lookups, %0d write lookups",
              bank,
              real'(hyd_perf_probe_pkg::issue_cycles[bank]) / real'(cycles),
              reads,
              writes
              ));
    end
    tb_measure("rw1_bank_utilization_max", busiest, "");
  endfunction

  function longint count_of(ref longint counts[string], input string bank);
    return counts.exists(bank) ? counts[bank] : 0;
  endfunction

  // Ends the test with what was seen, because a write never answered would hold it until the
  // watchdog
  task abandon(hyd_axi_txn target);
    tb_measure("rw1_target_b_wait", real'(tb_cycle - target.t_ax), "cycles");
    env.wait_cycles(200);
    env.finish();
  endtask

  task body();
    int unsigned slice;
    int unsigned bank;
    int unsigned read_index;
    int unsigned write_index;
    hyd_axi_txn warm[$];
    hyd_axi_txn others[$];
    hyd_axi_txn target;
    longint start;
    longint stopped;
    longint target_wait;
    longint other_worst;
    longint read_worst;
    int unsigned missed;
    bit [ReqIdWidth-1:0] id;

    hyd_probe_clock(env);
    wait_ready();

    // Set S of one bank, and set T of the same bank and sub-bank
    slice = urange(0, NumSlices - 1);
    bank = urange(0, BanksPerSlice - 1);
    read_index = 4 * urange(0, Cfg.SetsPerSlice / 4 - 2) + 2 * urange(0, 1) + bank;
    write_index = read_index + 4;
    set_lines(slice, read_index, Cfg.NumWays, 100, read_set);
    set_lines(slice, write_index, OtherLines, 200, write_set);
    tb_info($sformatf(
            "slice %0d bank %0d: reads of set %0d, writes to set %0d",
            slice,
            bank,
            read_index,
            write_index
            ));

    // Both sets resident
    foreach (read_set[i]) warm.push_back(write_id(i % NumReq, read_set[i], 8'(i)));
    foreach (write_set[i]) warm.push_back(write_id(i % NumReq, write_set[i], 8'(16 + i)));
    wait_all(warm);
    env.wait_ports_idle();
    env.wait_cycles(50);

    start = tb_cycle;
    foreach (env.req[p]) env.req[p].clear_figures();
    hyd_perf_probe_pkg::window_start();
    start_readers(ReadDepth, FirstReadId);
    env.wait_cycles(LeadCycles);

    // The write to S first, then one to T every 20 cycles
    target = write_id(0, read_set[urange(0, read_set.size()-1)], TargetId);
    id = TargetId;
    while (tb_cycle - start < ReadCycles) begin
      env.wait_cycles(WriteGap);
      id++;
      others.push_back(write_id(0, write_set[others.size()%OtherLines], id));
    end
    stop_readers();
    stopped = tb_cycle;
    report_banks();
    tb_info($sformatf(
            "%0d reads of set %0d sent in %0d cycles", reads_sent, read_index, stopped - start));

    // The B of the write to S
    while (target.t_b < 0 && tb_cycle - stopped < 2 * WriteBound) env.wait_cycles(1);
    if (target.t_ax < 0) begin
      tb_error($sformatf("the write to S was not accepted in %0d cycles", tb_cycle - start));
      env.wait_cycles(200);
      env.finish();
    end
    if (target.t_b < 0) begin
      tb_error($sformatf(
               "the write to S (line %010h) has no B %0d cycles after its AW handshake, %0d after the reads stopped",
               target.addr,
               tb_cycle - target.t_ax,
               tb_cycle - stopped
               ));
      abandon(target);
    end
    target_wait = target.t_b - target.t_ax;
    tb_measure("rw1_target_b_wait", real'(target_wait), "cycles");
    if (target_wait > WriteBound) begin
      tb_error($sformatf(
               "the write to S (line %010h) got its B %0d cycles after its AW handshake%s, bound %0d",
               target.addr,
               target_wait,
               (target.t_b > stopped) ? ", after the reads had stopped" : "",
               WriteBound
               ));
    end

    // Writes to T, and the reads of S, which must all have hit
    wait_all(others);
    other_worst = 0;
    foreach (others[i]) begin
      if (others[i].t_b - others[i].t_ax > other_worst)
        other_worst = others[i].t_b - others[i].t_ax;
    end
    tb_measure("rw1_other_b_wait_max", real'(other_worst), "cycles");
    env.wait_ports_idle();
    read_worst = 0;
    for (int p = 1; p < NumReq; p++) begin
      if (env.req[p].hit_wait_max > read_worst) read_worst = env.req[p].hit_wait_max;
    end
    tb_measure("rw1_read_wait_max", real'(read_worst), "cycles");
    missed = 0;
    foreach (read_set[i]) if (env.dram.line_was_fetched(line_of(read_set[i]), start)) missed++;
    if (missed > 0)
      tb_error($sformatf("%0d lines of set S were read from memory during the reads", missed));

    // Every line once more after the last B
    warm.delete();
    foreach (read_set[i]) warm.push_back(read_id(1, read_set[i], 8'h30));
    foreach (write_set[i]) warm.push_back(read_id(1, write_set[i], 8'h31));
    wait_all(warm);
  endtask
endclass

// A full-line write to X, which needs no fill, and six reads of X right behind it, while
// the other ports keep every MSHR of the slice busy and the bank's wait queue holding misses.
// No fill read of X is made. A read accepted before the write's B is raced by it and not
// counted, so the hit bound applies to the rounds that send the reads only once the write has
// its B, where they find X's MSHR already allocated.
class hyd_test_rw3_hit_behind_full_merge extends hyd_test_rw_base;
  localparam int unsigned Latency = 150;
  localparam int unsigned Rounds = 16;
  localparam int unsigned ProbeReads = 6;

  // Misses in flight from the other ports, half as many again as the slice has MSHRs
  localparam int unsigned ReadDepth = (3 * Cfg.NumMshrs / 2) / (NumReq - 1);
  localparam bit [ReqIdWidth-1:0] FirstProbeId = 8'h20;
  localparam int unsigned FillWaitLimit = 2000;
  localparam bit [ReqIdWidth-1:0] FirstReadId = 8'h40;

  // Reads sent with the write, and after its B
  longint worst[2];
  int unsigned counted[2];
  int unsigned raced[2];
  longint raced_worst;
  int unsigned fetched;
  int unsigned thin_rounds;

  function new(hyd_env e);
    super.new(e);
  endfunction

  function addr_t reader_line(int port);
    return fresh_line(0, 0);
  endfunction

  // Probe traces of one port's reads of a line that left it from a cycle on, oldest first
  function void traces_of(int port, line_t l, longint from,
                          output hyd_perf_probe_pkg::hyd_read_trace_t found[$]);
    hyd_perf_probe_pkg::hyd_read_trace_t candidates[$];
    hyd_perf_probe_pkg::hyd_read_trace_t by_tag[int];
    found.delete();
    if (hyd_perf_probe_pkg::closed_reads.exists(port))
      candidates = hyd_perf_probe_pkg::closed_reads[port];
    if (hyd_perf_probe_pkg::open_reads.exists(port)) by_tag = hyd_perf_probe_pkg::open_reads[port];
    foreach (by_tag[tag]) candidates.push_back(by_tag[tag]);
    foreach (candidates[i]) begin
      if (candidates[i].line == longint'(l) && candidates[i].port_out >= from)
        found.push_back(candidates[i]);
    end
    found.sort() with (item.port_out);
  endfunction

  // The probes follow lines, not IDs, so the reads of X are paired with the traces in the
  // order they left the port
  function void report_stages(hyd_axi_txn t, hyd_perf_probe_pkg::hyd_read_trace_t r, string what);
    if (r.slice_in < 0 || r.issue_last < 0 || r.rsp_push < 0 || r.slice_out < 0 || r.port_in < 0) begin
      tb_info($sformatf("%s: not seen at every stage", what));
      return;
    end
    tb_info($sformatf(
            "%s: port %0d, crossbar %0d, issue wait %0d (%0d lookups), pipeline %0d, response queue %0d, return %0d%s",
            what,
            r.port_out - t.t_ax,
            r.slice_in - r.port_out,
            r.issue_last - r.slice_in,
            r.issues,
            r.rsp_push - r.issue_last,
            r.slice_out - r.rsp_push,
            r.port_in - r.slice_out,
            r.from_mshr ? ", answered by an MSHR" : ""
            ));
  endfunction

  function bit all_read(ref hyd_axi_txn reads[$]);
    foreach (reads[k]) if (reads[k].t_last_r < 0) return 0;
    return 1;
  endfunction

  task one_round(int unsigned round, bit after_b);
    hyd_perf_probe_pkg::hyd_read_trace_t traces[$];
    string form;
    addr_t x;
    line_t l;
    hyd_axi_txn w;
    hyd_axi_txn reads[$];
    longint fills[$];
    longint round_worst;
    int unsigned round_over;
    int unsigned round_counted;
    int unsigned round_raced;
    int unsigned busy;
    int waiting;
    bit open;
    longint last_fill;

    x = fresh_line(0, 0);
    l = line_of(x);

    // The round starts once the other ports' misses fill the slice again, so that
    // every round begins with the MSHRs busy and misses queued
    for (int unsigned cycle = 0; cycle <= FillWaitLimit; cycle++) begin
      busy = fills_outstanding(0);
      waiting = 0;
      for (int p = 1; p < NumReq; p++) waiting += env.req[p].rd_out.size();
      waiting -= busy;
      if (busy >= 3 * Cfg.NumMshrs / 4 && waiting >= Cfg.NumMshrs / 4) break;
      if (cycle == FillWaitLimit) thin_rounds++;
      else env.wait_cycles(1);
    end
    w = write_id(0, x, 8'h01);
    if (after_b) env.wait_txn(w);
    for (int k = 0; k < ProbeReads; k++) reads.push_back(read_id(0, x, FirstProbeId + 8'(k)));

    // Fill reads of X while the reads are out
    open = 1;
    while (open) begin
      last_fill = env.dram.last_ar.exists(l) ? env.dram.last_ar[l] : -1;
      if (last_fill >= 0 && (fills.size() == 0 || fills[$] != last_fill))
        fills.push_back(last_fill);
      env.wait_cycles(1);
      open = w.t_b < 0 || !all_read(reads);
    end

    traces_of(0, l, reads[0].t_ax, traces);
    form = after_b ? "after the write's B" : "with the write";

    // Hits as the port's agent counted them
    round_worst = 0;
    round_over = 0;
    round_counted = 0;
    round_raced = 0;
    foreach (reads[k]) begin
      if (reads[k].counted == CountRaced) begin
        round_raced++;
        if (latency(reads[k]) > raced_worst) raced_worst = latency(reads[k]);
      end
      if (reads[k].counted == CountMiss) fetched++;
      if (reads[k].counted != CountHit) continue;
      round_counted++;
      if (latency(reads[k]) > round_worst) round_worst = latency(reads[k]);
      if (latency(reads[k]) > MaxHitWait) begin
        round_over++;
        if (traces.size() == ProbeReads) begin
          report_stages(reads[k], traces[k], $sformatf(
                        "round %0d read %0d of X, wait %0d", round, k, latency(reads[k])));
        end
      end
    end
    counted[after_b] += round_counted;
    raced[after_b] += round_raced;
    if (round_worst > worst[after_b]) worst[after_b] = round_worst;
    tb_info($sformatf(
            "round %0d, reads %s, line %010h, %0d fill reads out and %0d more reads open on the other ports: write AW %0d B %0d, reads AR %0d to %0d, %0d fill reads of X, %0d hits counted, %0d raced, worst wait %0d",
            round,
            form,
            x,
            busy,
            waiting,
            w.t_ax,
            w.t_b,
            reads[0].t_ax,
            reads[ProbeReads-1].t_ax,
            fills.size(),
            round_counted,
            round_raced,
            round_worst
            ));
    if (round_over > 0) begin
      tb_miss($sformatf(
              "round %0d, reads %s: %0d of %0d hits of X waited more than %0d cycles (worst %0d)",
              round,
              form,
              round_over,
              round_counted,
              MaxHitWait,
              round_worst
              ));
    end
  endtask

  task body();
    hyd_probe_clock(env);
    hyd_perf_probe_pkg::trace_start();
    env.set_latency(Latency);
    wait_ready();

    start_readers(ReadDepth, FirstReadId);
    wait_fills(0, Cfg.NumMshrs);
    env.wait_cycles(100);
    for (int unsigned r = 0; r < Rounds; r++) begin
      one_round(r, r % 2);
      env.wait_cycles(urange(200, 400));
    end
    stop_readers();
    env.wait_ports_idle();
    tb_info($sformatf("%0d misses sent by the other ports", reads_sent));

    tb_measure("rw3_hit_wait_max", real'(worst[0]), "cycles");
    tb_measure("rw3_hit_wait_max_after_b", real'(worst[1]), "cycles");
    tb_measure("rw3_hits_counted", real'(counted[0]), "reads");
    tb_measure("rw3_hits_counted_after_b", real'(counted[1]), "reads");
    tb_measure("rw3_raced_reads", real'(raced[0]), "reads");
    tb_measure("rw3_raced_reads_after_b", real'(raced[1]), "reads");
    tb_measure("rw3_raced_wait_max", real'(raced_worst), "cycles");
    tb_measure("rw3_reads_with_fill", real'(fetched), "reads");
    if (thin_rounds > 0) begin
      tb_error(
          $sformatf(
          "%0d rounds began with a quarter of the MSHRs free or few misses waiting", thin_rounds));
    end
    if (counted[1] == 0) begin
      tb_error(
          "no read of X sent after the write's B counted as a hit, so the bound was not checked");
    end
  endtask
endclass
