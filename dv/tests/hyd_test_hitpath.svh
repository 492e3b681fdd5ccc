// Hit path under load: request entries, wait queue, MSHR reservation, oldest-first service

class hyd_test_hitpath_base extends hyd_test_regs_base;
  // Path of a miss beyond the idle hit: the memory port's AR, the fill beats and the fill pass
  localparam int unsigned MissMargin = 40;

  int unsigned fresh_count;

  function new(hyd_env e);
    super.new(e);
  endfunction

  // A line of the slice and bank that no earlier step of the test has touched
  function addr_t fresh_line(int unsigned slice, int unsigned bank);
    int unsigned half;
    int unsigned k;
    half = Cfg.SetsPerSlice / 2;
    k = fresh_count++;
    return addr_of(slice, 2 * (k % half) + bank, 4000 + k / half);
  endfunction

  function int unsigned bank_of(addr_t a);
    return set_of(a) % 2;
  endfunction

  function hyd_axi_txn read_id(int port, addr_t a, bit [ReqIdWidth-1:0] id,
                               bit [ReqUserWidth-1:0] user = 0);
    hyd_axi_txn t;
    t = new();
    t.make_line(0, a);
    t.id = id;
    t.user = user;
    env.req[port].push(t);
    return t;
  endfunction

  function hyd_axi_txn write_id(int port, addr_t a, bit [ReqIdWidth-1:0] id);
    hyd_axi_txn t;
    t = new();
    t.make_line(1, a);
    t.id = id;
    env.req[port].push(t);
    return t;
  endfunction

  // One beat of nbytes at a, other lanes unstrobed
  function hyd_axi_txn partial_id(int port, addr_t a, int unsigned nbytes, bit [ReqIdWidth-1:0] id);
    hyd_axi_txn t;
    t = wr_bytes(port, a, nbytes, 0, 0);
    t.id = id;
    return t;
  endfunction

  // Fill reads of the slice outstanding on its memory port, which is the count of busy MSHRs
  // waiting for memory
  function int unsigned fills_outstanding(int unsigned slice);
    int unsigned n;
    n = 0;
    foreach (env.mem[slice / SlicesPerMem].reads[i]) begin
      if (env.mem[slice / SlicesPerMem].reads[i].id[MemIdWidth-1:MshrIdxWidth] == slice) n++;
    end
    return n;
  endfunction

  task wait_fills(int unsigned slice, int unsigned count, int unsigned limit = 2000);
    longint start;
    start = tb_cycle;
    while (fills_outstanding(slice) < count) begin
      env.wait_cycles(1);
      if (tb_cycle - start > limit) begin
        tb_error($sformatf(
                 "slice %0d: %0d fill reads outstanding after %0d cycles, %0d expected",
                 slice,
                 fills_outstanding(
                     slice
                 ),
                 limit,
                 count
                 ));
        return;
      end
    end
  endtask

  task wait_accepted(ref hyd_axi_txn list[$], input int unsigned limit = 4000);
    longint start;
    start = tb_cycle;
    foreach (list[i]) begin
      while (list[i].t_ax < 0) begin
        env.wait_cycles(1);
        if (tb_cycle - start > limit) return;
      end
    end
  endtask

  function int unsigned count_accepted(ref hyd_axi_txn list[$]);
    int unsigned n;
    n = 0;
    foreach (list[i]) if (list[i].t_ax >= 0) n++;
    return n;
  endfunction

  function longint latency(hyd_axi_txn t);
    return t.t_first_r - t.t_ax;
  endfunction

  // Every read of the list returned its first beat within the bound
  function longint check_latency(ref hyd_axi_txn list[$], input longint bound, string what);
    longint worst;
    int unsigned over;
    worst = 0;
    over  = 0;
    foreach (list[i]) begin
      if (latency(list[i]) > worst) worst = latency(list[i]);
      if (latency(list[i]) > bound) begin
        over++;
        if (over <= 3) begin
          tb_error($sformatf(
                   "%s: first beat %0d cycles after AR, bound %0d: %s",
                   what,
                   latency(
                       list[i]
                   ),
                   bound,
                   list[i].describe()
                   ));
        end
      end
    end
    return worst;
  endfunction

  function void set_write_lead(int unsigned percent);
    foreach (env.req[p]) env.req[p].w_lead_percent = percent;
  endfunction
endclass

// Every port writes a full line to one bank of one slice in the same cycle, round after round
class hyd_test_hr1_all_ports_one_bank extends hyd_test_hitpath_base;
  localparam int unsigned Rounds = 400;
  localparam int unsigned PoolLines = 6;

  function new(hyd_env e);
    super.new(e);
  endfunction

  // Cycles in which every port's write reached one bank of one slice
  function int unsigned same_cycle_rounds();
    int unsigned writes[string];
    int unsigned rounds;
    longint cycle;
    rounds = 0;
    cycle  = -1;
    foreach (hyd_perf_probe_pkg::arrivals[i]) begin
      hyd_perf_probe_pkg::hyd_arrival_t a;
      string key;
      a = hyd_perf_probe_pkg::arrivals[i];
      if (a.cycle != cycle) begin
        foreach (writes[k]) if (writes[k] == NumReq) rounds++;
        writes.delete();
        cycle = a.cycle;
      end
      if (!a.write) continue;
      key = $sformatf("%s bank %0d", a.slice, bank_of({line_t'(a.line), 6'b0}));
      if (!writes.exists(key)) writes[key] = 0;
      writes[key]++;
    end
    foreach (writes[k]) if (writes[k] == NumReq) rounds++;
    return rounds;
  endfunction

  task body();
    addr_t pool[NumSlices][BanksPerSlice][PoolLines];
    int unsigned together;
    env.set_latency(40);
    set_write_lead(100);
    wait_ready();
    hyd_probe_clock(env);
    hyd_perf_probe_pkg::trace_start();
    hyd_perf_probe_pkg::logging_arrivals = 1;

    // Six lines per bank, so rounds hit, miss, evict nothing and meet on one line
    for (int s = 0; s < NumSlices; s++) begin
      for (int b = 0; b < BanksPerSlice; b++) begin
        for (int k = 0; k < PoolLines; k++) pool[s][b][k] = addr_of(s, 2 * (20 + k % 3) + b, 50 + k);
      end
    end

    for (int unsigned round = 0; round < Rounds; round++) begin
      int unsigned s;
      int unsigned b;
      bit one_line;
      s = round % NumSlices;
      b = (round / NumSlices) % BanksPerSlice;
      one_line = chance(25);
      for (int p = 0; p < NumReq; p++) begin
        void'(write_id(p, pool[s][b][one_line ? round % PoolLines : (p + round) % PoolLines],
                       8'(round % 8)));
        if (chance(50)) begin
          void'(read_id(p, pool[s][b][$urandom_range(PoolLines - 1, 0)], 8'(8 + round % 8)));
        end
      end

      // Idle ports now and then, and rounds closer than the bank can take them in between
      if (round % 50 == 49) env.wait_ports_idle();
      else env.wait_cycles(urange(1, 6));
    end
    env.wait_ports_idle();

    for (int s = 0; s < NumSlices; s++) begin
      for (int b = 0; b < BanksPerSlice; b++) begin
        for (int k = 0; k < PoolLines; k++) void'(read_id((s + b + k) % NumReq, pool[s][b][k], 3));
      end
    end
    env.wait_ports_idle();

    hyd_perf_probe_pkg::logging_arrivals = 0;
    together = same_cycle_rounds();
    tb_measure("hr1_same_cycle_write_rounds", real'(together), "rounds");
    if (together < Rounds / 4) begin
      tb_error($sformatf(
               "only %0d of %0d rounds delivered every port's write to one bank in one cycle",
               together,
               Rounds
               ));
    end
  endtask
endclass

// Misses from both banks of a slice with every MSHR busy; reads and writes wait for MSHRs
class hyd_test_hr2_mshr_reservation extends hyd_test_hitpath_base;
  localparam int unsigned Latency = 300;
  localparam int unsigned TrafficCycles = 2000;

  function new(hyd_env e);
    super.new(e);
  endfunction

  // A freed MSHR goes to the oldest waiter, so a read waits at most for every request that can
  // be ahead of it in the slice: the reads that fill every reorder buffer and the writes that
  // fill every port's write entries in both banks. Each 32 of them take one fill time, and the
  // read's own fill takes one more.
  function longint read_bound();
    int unsigned ahead;
    ahead = NumReq * Cfg.RobEntries + NumReq * BanksPerSlice * 4;
    return longint'((ahead + Cfg.NumMshrs - 1) / Cfg.NumMshrs + 1) * (Latency + MissMargin);
  endfunction

  task run_slice(int unsigned s);
    hyd_axi_txn reads[$];
    hyd_axi_txn writes[$];
    addr_t written[$];
    hyd_axi_txn check[$];
    longint worst;
    repeat (TrafficCycles) begin
      env.wait_cycles(1);
      for (int p = 0; p < NumReq; p++) begin
        int unsigned r;
        addr_t a;
        if (!chance(40)) continue;
        a = fresh_line(s, $urandom_range(1, 0));
        r = $urandom_range(99, 0);
        if (r < 60) begin
          if (env.req[p].ar_q.size() < 8) reads.push_back(read_id(p, a, 8'($urandom_range(15, 0))));
        end else if (env.req[p].aw_q.size() < 4) begin
          if (r < 85) writes.push_back(partial_id(p, a + 8 * $urandom_range(7, 0), 8, 8'(p)));
          else writes.push_back(write_id(p, a, 8'(p)));
          written.push_back(a);
        end
      end
    end
    wait_all(reads);
    wait_all(writes);
    worst = check_latency(reads, read_bound(), $sformatf("slice %0d read behind busy MSHRs", s));
    tb_measure($sformatf("hr2_read_latency_max_slice%0d", s), real'(worst), "cycles");

    // Written lines read back through the model
    foreach (written[i]) check.push_back(read_id(i % NumReq, written[i], 8'(i % 16)));
    wait_all(check);
  endtask

  task body();
    env.set_latency(Latency);
    wait_ready();
    tb_info($sformatf("a read must return within %0d cycles", read_bound()));
    run_slice(0);
    run_slice(NumSlices - 1);
    foreach (env.mem[m]) begin
      if (m != 0 && m != (NumSlices - 1) / SlicesPerMem) continue;
      if (env.mem[m].max_slice_reads < Cfg.NumMshrs) begin
        tb_error($sformatf(
                 "memory port %0d saw at most %0d fill reads of a slice; every MSHR was never busy",
                 m,
                 env.mem[m].max_slice_reads
                 ));
      end
    end
  endtask
endclass

// Four read misses of a port to one bank, then a hit of the same port to that bank
class hyd_test_hr3_misses_then_hit extends hyd_test_hitpath_base;
  localparam int unsigned Latency = 400;

  // The four misses may each take the bank's issue slot once ahead of the hit
  localparam int unsigned HitMargin = 4;

  longint worst_hit;

  function new(hyd_env e);
    super.new(e);
  endfunction

  task one_case(int port, int unsigned s, int unsigned b, bit back_to_back);
    hyd_axi_txn misses[$];
    hyd_axi_txn hit;
    hyd_axi_txn w;
    addr_t h;
    longint first_miss;
    h = fresh_line(s, b);
    w = write_id(port, h, 0);
    env.wait_txn(w);
    env.wait_cycles(20);

    for (int k = 0; k < 4; k++) misses.push_back(read_id(port, fresh_line(s, b), 8'(1 + k)));
    if (!back_to_back) begin
      wait_accepted(misses);
      env.wait_cycles(12);
    end
    hit = read_id(port, h, 5);
    env.wait_txn(hit);
    if (latency(hit) > worst_hit) worst_hit = latency(hit);
    if (latency(hit) > IdleHitLatency + HitMargin) begin
      tb_error($sformatf(
               "port %0d slice %0d bank %0d%s: hit behind four misses returned after %0d cycles, bound %0d",
               port,
               s,
               b,
               back_to_back ? " back to back" : "",
               latency(
                   hit
               ),
               IdleHitLatency + HitMargin
               ));
    end
    wait_all(misses);
    first_miss = misses[0].t_first_r;
    foreach (misses[i]) if (misses[i].t_first_r < first_miss) first_miss = misses[i].t_first_r;
    if (hit.t_first_r >= first_miss) begin
      tb_error($sformatf("port %0d slice %0d bank %0d: the hit returned after a miss", port, s, b));
    end
  endtask

  task body();
    env.set_latency(Latency);
    wait_ready();
    for (int s = 0; s < NumSlices; s++) begin
      for (int b = 0; b < BanksPerSlice; b++) begin
        for (int p = 0; p < NumReq; p++) one_case(p, s, b, (s + b + p) % 2);
      end
    end
    tb_measure("hit_behind_misses_latency_max", real'(worst_hit), "cycles");
  endtask
endclass

// A read that waited for an MSHR misses on a line whose fill failed and left a partial
// write-back entry
class hyd_test_hr5_queue_fill_error_partial extends hyd_test_hitpath_base;
  localparam int unsigned Latency = 300;

  // The other misses start this long after the failing fill, so their MSHRs are still busy
  // when the read of the failed line arrives
  localparam int unsigned OtherDelay = 80;

  function new(hyd_env e);
    super.new(e);
  endfunction

  task one_slice(int unsigned s);
    addr_t x;
    line_t l;
    int m;
    hyd_axi_txn w;
    hyd_axi_txn r;
    hyd_axi_txn others[$];
    line_data_t merged;
    int unsigned busy;
    x = fresh_line(s, 0);
    l = line_of(x);
    m = s / SlicesPerMem;
    env.dram.inject_read_error(l, RespSlverr, 1);
    env.dram.partial_strobe_ok[l] = 1;
    env.mem[m].w_hold = 1;

    // The partial write's fill fails and its bytes wait in the write-back buffer
    w = partial_id(0, x + 16, 16, 1);
    while (!(env.dram.reads_pending.exists(l) && env.dram.reads_pending[l] > 0)) env.wait_cycles(1);
    env.wait_cycles(OtherDelay);

    // One more miss than MSHRs, so a freed MSHR is taken again at once
    for (int k = 0; k < Cfg.NumMshrs + 1; k++) begin
      others.push_back(read_id(k % NumReq, fresh_line(s, k % 2), 8'(16 + k / NumReq)));
    end
    while (env.dram.reads_pending[l] > 0) env.wait_cycles(1);
    wait_fills(s, Cfg.NumMshrs, OtherDelay);
    env.wait_txn(w);
    merged = merge_write(env.model.baseline(l), w);

    r = read_id(1 % NumReq, x, 9);
    while (r.t_ax < 0) env.wait_cycles(1);
    busy = fills_outstanding(s);
    if (busy < Cfg.NumMshrs) begin
      tb_error($sformatf(
               "slice %0d: only %0d fill reads outstanding when the read of the failed line arrived",
               s,
               busy
               ));
    end
    env.wait_cycles(150);
    env.mem[m].w_hold = 0;
    env.wait_txn(r);
    expect_line(r, merged, "read of a line whose fill failed, after waiting for an MSHR");
    wait_all(others);
    quiesce();
    if (env.dram.read_line(l) != merged) begin
      tb_error($sformatf("memory line %010h lacks the bytes of the write whose fill failed", x));
    end
    wr(OffErrStatus, 32'h1f);
  endtask

  task body();
    env.set_latency(Latency);
    wait_ready();
    for (int s = 0; s < NumSlices; s++) one_slice(s);
  endtask
endclass

// Six reads of one line fill its MSHR's merge slots; misses to other lines of the bank follow
class hyd_test_hr7_head_rotation extends hyd_test_hitpath_base;
  localparam int unsigned Latency = 400;
  localparam int unsigned OtherMisses = 8;

  function new(hyd_env e);
    super.new(e);
  endfunction

  task one_case(int unsigned s, int unsigned b);
    addr_t x;
    hyd_axi_txn same[$];
    hyd_axi_txn misses[$];
    longint worst;
    x = fresh_line(s, b);
    for (int k = 0; k < 6; k++) same.push_back(read_id(k % NumReq, x, 8'(16 + k)));
    wait_accepted(same);
    env.wait_cycles(10);
    for (int k = 0; k < OtherMisses; k++) begin
      misses.push_back(read_id(k % NumReq, fresh_line(s, b), 8'(32 + k)));
    end
    wait_all(misses);
    worst = check_latency(misses, Latency + IdleHitLatency + MissMargin,
                          $sformatf("slice %0d bank %0d miss behind a line with full merge slots", s, b
                          ));
    tb_measure($sformatf("hr7_miss_latency_max_slice%0d_bank%0d", s, b), real'(worst), "cycles");
    wait_all(same);
  endtask

  task body();
    env.set_latency(Latency);
    wait_ready();
    for (int s = 0; s < NumSlices; s++) begin
      for (int b = 0; b < BanksPerSlice; b++) one_case(s, b);
    end
  endtask
endclass

// Every MSHR busy and reads waiting; once MSHRs free, every waiting read completes
class hyd_test_hr8_head_exempt extends hyd_test_hitpath_base;
  localparam int unsigned Latency = 300;
  localparam int unsigned Waiting = 48;

  function new(hyd_env e);
    super.new(e);
  endfunction

  task one_slice(int unsigned s);
    hyd_axi_txn first[$];
    hyd_axi_txn queued[$];
    longint bound;
    longint worst;
    for (int k = 0; k < Cfg.NumMshrs; k++) begin
      first.push_back(read_id(k % NumReq, fresh_line(s, k % 2), 8'(k / NumReq)));
    end
    wait_fills(s, Cfg.NumMshrs);
    for (int k = 0; k < Waiting; k++) begin
      queued.push_back(read_id(k % NumReq, fresh_line(s, (k / 3) % 2), 8'(16 + k / NumReq)));
    end
    wait_all(first);
    wait_all(queued);

    // The queued reads need two more rounds of fills after the one in flight
    bound = longint'(1 + (Waiting + Cfg.NumMshrs - 1) / Cfg.NumMshrs) * (Latency + MissMargin);
    worst = check_latency(queued, bound, $sformatf("slice %0d read queued behind busy MSHRs", s));
    tb_measure($sformatf("hr8_queued_read_latency_max_slice%0d", s), real'(worst), "cycles");
  endtask

  task body();
    env.set_latency(Latency);
    wait_ready();
    for (int s = 0; s < NumSlices; s++) one_slice(s);
  endtask
endclass

// Two same-ID reads of one line from a port, and another port's write to it in between
class hyd_test_same_id_line_write_between extends hyd_test_hitpath_base;
  localparam int unsigned Latency = 200;
  localparam int unsigned Repeats = 6;

  typedef enum int {
    ReadMisses,
    ReadQueued,
    MergeFull,
    ReadHits
  } hyd_case_e;

  int unsigned newer_first;

  function new(hyd_env e);
    super.new(e);
  endfunction

  // 0 for the old line, 1 for the written one, 2 for anything else
  function int unsigned version(hyd_axi_txn r, line_data_t old_line, line_data_t new_line);
    line_data_t seen;
    if (r.rdata_seen.size() != 2) return 2;
    seen = {r.rdata_seen[1], r.rdata_seen[0]};
    if (seen == old_line) return 0;
    if (seen == new_line) return 1;
    return 2;
  endfunction

  task one_case(hyd_case_e kind, int unsigned s);
    int port_a;
    int port_b;
    addr_t x;
    line_data_t old_line;
    line_data_t new_line;
    hyd_axi_txn r1;
    hyd_axi_txn r2;
    hyd_axi_txn w;
    hyd_axi_txn busy[$];
    int unsigned v1;
    int unsigned v2;
    port_a = $urandom_range(NumReq - 1, 0);
    port_b = (port_a + urange(1, NumReq - 1)) % NumReq;
    x = fresh_line(s, $urandom_range(1, 0));

    case (kind)
      ReadQueued: begin
        for (int k = 0; k < Cfg.NumMshrs; k++) begin
          busy.push_back(read_id(k % NumReq, fresh_line(s, k % 2), 8'(40 + k / NumReq)));
        end
        wait_fills(s, Cfg.NumMshrs);
      end
      MergeFull: begin
        for (int k = 0; k < 5; k++) busy.push_back(read_id((port_a + 1 + k) % NumReq, x, 8'(48 + k)));
        wait_accepted(busy);
        env.wait_cycles(8);
      end
      ReadHits: begin
        w = write_id(port_b, x, 2);
        env.wait_txn(w);
      end
      default: ;
    endcase
    old_line = env.model.baseline(line_of(x));
    if (kind == ReadHits) old_line = merge_write(old_line, w);

    r1 = read_id(port_a, x, 7);
    while (r1.t_ax < 0) env.wait_cycles(1);
    env.wait_cycles(urange(0, 12));
    w = write_id(port_b, x, 3);
    new_line = merge_write(old_line, w);
    while (w.t_ax < 0) env.wait_cycles(1);
    env.wait_cycles(urange(0, 8));
    r2 = read_id(port_a, x, 7);
    env.wait_txn(r1);
    env.wait_txn(r2);
    env.wait_txn(w);
    wait_all(busy);

    v1 = version(r1, old_line, new_line);
    v2 = version(r2, old_line, new_line);
    if (v1 == 2 || v2 == 2) begin
      tb_error($sformatf("%s: a read returned neither the old nor the written line", kind.name()));
    end else if (v1 == 1 && v2 == 0) begin
      tb_error($sformatf(
               "%s slice %0d: the second same-ID read of line %010h returned older data than the first",
               kind.name(),
               s,
               x
               ));
    end
    if (v1 == 1) newer_first++;
    if (r2.t_first_r <= r1.t_last_r) begin
      tb_error($sformatf("%s: same-ID reads of port %0d returned out of order", kind.name(), port_a));
    end
  endtask

  task body();
    env.set_latency(Latency);
    wait_ready();
    for (int n = 0; n < Repeats; n++) begin
      for (int k = 0; k < 4; k++) one_case(hyd_case_e'(k), n % NumSlices);
    end
    tb_measure("same_id_first_read_saw_write", real'(newer_first), "cases");
  endtask
endclass

// A bank map write while reads wait for MSHRs, on an empty cache and on one with lines
class hyd_test_bankmap_reads_queued extends hyd_test_hitpath_base;
  localparam int unsigned Latency = 300;
  localparam int unsigned Reads = 48;

  // Partition 5 has no ways after reset, so its misses leave the cache empty
  localparam int unsigned UncachedPart = 5;

  // The R channel may still send the beats queued at the port when PREADY rises
  localparam int unsigned RQueueBeats = 4;

  function new(hyd_env e);
    super.new(e);
  endfunction

  task one_case(bit [31:0] value, bit cached, int unsigned s);
    hyd_axi_txn reads[$];
    longint access_cycle;
    longint done_cycle;
    bit [31:0] old_map;
    rd(OffBankmap, old_map);
    for (int k = 0; k < Reads; k++) begin
      reads.push_back(read_id(k % NumReq, fresh_line(s, k % 2), 8'(k / NumReq),
                              cached ? 6'(0) : part_user(UncachedPart)));
    end
    wait_fills(s, Cfg.NumMshrs);
    wait_accepted(reads);
    if (count_accepted(reads) != Reads) tb_error("not every read was accepted before the bank map write");

    bankmap_write(value, cached, access_cycle, done_cycle);
    foreach (env.mem[m]) begin
      if (env.mem[m].reads.size() != 0) begin
        tb_error($sformatf(
                 "memory port %0d has %0d fill reads outstanding when the bank map write ended",
                 m,
                 env.mem[m].reads.size()
                 ));
      end
    end
    wait_all(reads);
    foreach (reads[i]) begin
      if (reads[i].t_ax < access_cycle && reads[i].t_last_r > done_cycle + RQueueBeats) begin
        tb_error($sformatf(
                 "a read accepted before the bank map write ended its R beats %0d cycles after it",
                 reads[i].t_last_r - done_cycle
                 ));
        break;
      end
    end
    if (cached) begin
      expect_reg(OffBankmap, old_map, '1, "BANKMAP after a refused write:");
    end else begin
      expect_reg(OffBankmap, value, '1, "BANKMAP after an accepted write:");
      tb_bankmap = map_of(value);
    end
    tb_info($sformatf(
            "bank map write %08h %s after %0d cycles",
            value,
            cached ? "refused" : "accepted",
            done_cycle - access_cycle
            ));
  endtask

  task body();
    env.set_latency(Latency);
    wait_ready();
    start_ready_watch();

    // hyd_bankmap(bits = {13, 14, 16, 17})
    one_case(32'h9190_8e8d, 0, 0);
    one_case(32'h0000_008c, 1, NumSlices - 1);
    env.set_latency(60);
    random_traffic(800, 30);
  endtask
endclass

// Reset while reads wait for MSHRs, then an access in the first cycle the ports accept
class hyd_test_reset_reads_queued extends hyd_test_hitpath_base;
  localparam int unsigned Latency = 300;
  localparam int unsigned Reads = 48;

  function new(hyd_env e);
    super.new(e);
  endfunction

  task body();
    env.set_latency(Latency);
    wait_ready();
    for (int round = 0; round < 2; round++) begin
      int unsigned s;
      addr_t queued[$];
      hyd_axi_txn reads[$];
      hyd_axi_txn first_rd[NumReq];
      hyd_axi_txn first_wr[NumReq];
      hyd_axi_txn check[$];
      s = round % NumSlices;
      for (int k = 0; k < Reads; k++) begin
        queued.push_back(fresh_line(s, k % 2));
        reads.push_back(read_id(k % NumReq, queued[k], 8'(k / NumReq)));
      end
      wait_fills(s, Cfg.NumMshrs);
      env.wait_cycles(20 + 80 * round);
      tb_info($sformatf(
              "reset with %0d reads accepted, %0d fill reads outstanding",
              count_accepted(
                  reads
              ),
              fills_outstanding(
                  s
              )
              ));
      fork
        env.reset(6 + 4 * round);
      join_none
      env.wait_cycles(2);

      // Lines that were queued, offered from the first cycle after reset ahead of anything else
      for (int p = 0; p < NumReq; p++) begin
        first_rd[p] = new();
        first_rd[p].make_line(0, queued[p]);
        env.req[p].push_front(first_rd[p]);
        first_wr[p] = new();
        first_wr[p].make_line(1, queued[NumReq+p]);
        env.req[p].push_front(first_wr[p]);
      end
      for (int p = 0; p < NumReq; p++) begin
        env.wait_txn(first_rd[p]);
        env.wait_txn(first_wr[p]);
        if (first_rd[p].t_ax != env.req[p].first_accept ||
            first_wr[p].t_ax != env.req[p].first_accept) begin
          tb_error($sformatf(
                   "port %0d: first read and write after reset accepted in cycles %0d and %0d, port accepted from %0d",
                   p,
                   first_rd[p].t_ax,
                   first_wr[p].t_ax,
                   env.req[p].first_accept
                   ));
        end
      end
      env.wait_ports_idle();

      // Every queued line again, through the model
      foreach (queued[k]) check.push_back(read_id((k + 1) % NumReq, queued[k], 8'(k % 16)));
      wait_all(check);
    end
  endtask
endclass

// Every port's 64 reads to one bank of a slice whose MSHRs are all busy
class hyd_test_queue_largest extends hyd_test_hitpath_base;
  localparam int unsigned Latency = 400;

  function new(hyd_env e);
    super.new(e);
  endfunction

  task body();
    int unsigned s;
    int unsigned b;
    hyd_axi_txn writes[$];
    hyd_axi_txn reads[$];
    hyd_axi_txn check[$];
    addr_t written[$];
    int unsigned accepted;
    longint worst;
    env.set_latency(Latency);
    wait_ready();
    s = NumSlices - 1;
    b = 1;

    // Partial write misses in the other bank hold every MSHR for a fill time
    for (int k = 0; k < Cfg.NumMshrs; k++) begin
      written.push_back(fresh_line(s, 1 - b));
      writes.push_back(partial_id(k % NumReq, written[k] + 16, 8, 8'(k / NumReq)));
    end
    wait_fills(s, Cfg.NumMshrs);

    for (int p = 0; p < NumReq; p++) begin
      for (int k = 0; k < Cfg.RobEntries; k++) begin
        reads.push_back(read_id(p, fresh_line(s, b), 8'($urandom_range(15, 0))));
      end
    end

    // A waiting read frees its request entry, so every port's reads are all accepted before
    // the first fill returns
    env.wait_cycles(Latency - 100);
    accepted = count_accepted(reads);
    tb_measure("reads_accepted_behind_busy_mshrs", real'(accepted), "reads");
    if (accepted != reads.size()) begin
      tb_error($sformatf(
               "%0d of %0d reads accepted while every MSHR of slice %0d was busy",
               accepted,
               reads.size(),
               s
               ));
    end

    wait_all(reads);
    wait_all(writes);
    worst = 0;
    foreach (reads[i]) if (latency(reads[i]) > worst) worst = latency(reads[i]);
    tb_measure("queue_largest_read_latency_max", real'(worst), "cycles");
    foreach (written[k]) check.push_back(read_id(k % NumReq, written[k], 8'(k % 16)));
    wait_all(check);
  endtask
endclass

function automatic hyd_test_base create_hitpath_test(string name, hyd_env env);
  hyd_test_hr1_all_ports_one_bank hr1;
  hyd_test_hr2_mshr_reservation hr2;
  hyd_test_hr3_misses_then_hit hr3;
  hyd_test_hr5_queue_fill_error_partial hr5;
  hyd_test_hr7_head_rotation hr7;
  hyd_test_hr8_head_exempt hr8;
  hyd_test_same_id_line_write_between same_id;
  hyd_test_bankmap_reads_queued bankmap;
  hyd_test_reset_reads_queued reset_queued;
  hyd_test_queue_largest largest;
  case (name)
    "hr1_all_ports_one_bank": begin
      hr1 = new(env);
      return hr1;
    end
    "hr2_mshr_reservation": begin
      hr2 = new(env);
      return hr2;
    end
    "hr3_misses_then_hit": begin
      hr3 = new(env);
      return hr3;
    end
    "hr5_queue_fill_error_partial": begin
      hr5 = new(env);
      return hr5;
    end
    "hr7_head_rotation": begin
      hr7 = new(env);
      return hr7;
    end
    "hr8_head_exempt": begin
      hr8 = new(env);
      return hr8;
    end
    "same_id_line_write_between": begin
      same_id = new(env);
      return same_id;
    end
    "bankmap_reads_queued": begin
      bankmap = new(env);
      return bankmap;
    end
    "reset_reads_queued": begin
      reset_queued = new(env);
      return reset_queued;
    end
    "queue_largest": begin
      largest = new(env);
      return largest;
    end
    default: return create_counter_test(name, env);
  endcase
endfunction
