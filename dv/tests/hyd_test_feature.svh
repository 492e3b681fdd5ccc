// Feature tests: requester burst kinds and the shared memory port of the edge build

// FIXED, narrow, unaligned and sparse-strobe bursts, with and without AxLOCK
class hyd_test_burst_kinds extends hyd_test_flush_base;
  line_data_t expected[line_t];
  int unsigned locked_done;
  int unsigned kind_done[3];

  function new(hyd_env e);
    super.new(e);
  endfunction

  // One burst inside one line, strobes a random subset of the lanes
  function hyd_axi_txn burst(int port, bit is_write, addr_t a, bit [1:0] kind, bit [2:0] size,
                             int unsigned len, bit lock, int unsigned strobe_percent = 100);
    hyd_axi_txn t;
    t = new();
    t.write = is_write;
    t.port = port;
    t.addr = a;
    t.burst = kind;
    t.size = size;
    t.len = len;
    t.lock = lock;
    t.id = ReqIdWidth'(5 + lock);
    if (is_write) begin
      t.fill_write_data(100);
      foreach (t.wstrb[i]) begin
        strb_t keep;
        for (int b = 0; b < StrbWidth; b++) keep[b] = chance(strobe_percent);
        t.wstrb[i] &= keep;
      end
    end
    return t;
  endfunction

  // Write bursts of one case on every slice, then each line compared through a full read
  task directed_case(int unsigned round, int unsigned index, bit [1:0] kind, bit [2:0] size,
                     int unsigned len, int unsigned offset, bit lock, int unsigned strobe_percent);
    hyd_axi_txn writes[$];
    hyd_axi_txn reads [$];
    for (int s = 0; s < NumSlices; s++) begin
      hyd_axi_txn w;
      addr_t a;
      line_t l;
      a = addr_of(s, 400 + index, 60 + s);
      l = line_of(a);
      if (!expected.exists(l)) expected[l] = line_image(a);
      w = burst((s + round) % NumReq, 1, a + offset, kind, size, len, lock, strobe_percent);
      if (w.beat_line(w.len) != l) tb_error($sformatf("case %0d leaves its line", index));
      env.req[w.port].push(w);
      pm.access(w.port, a, 0, 1);
      writes.push_back(w);
    end
    wait_all(writes);

    foreach (writes[i]) begin
      line_t l;
      l = writes[i].first_line();
      expected[l] = merge_write(expected[l], writes[i]);
      if (writes[i].bresp != RespOkay)
        tb_error($sformatf("B resp %0d: %s", writes[i].bresp, writes[i].describe()));
      else if (writes[i].lock) locked_done++;
      reads.push_back(rd_line((i + 1) % NumReq, {l, 6'b0}));
    end
    wait_all(reads);
    foreach (reads[i])
      expect_line(reads[i], expected[reads[i].first_line()], $sformatf(
                  "round %0d case %0d", round, index));
  endtask

  // Reads of every kind over the lines written, bytes compared with the merged images
  task directed_reads();
    hyd_axi_txn reads[$];
    foreach (expected[l]) begin
      addr_t a;
      int port;
      a = {l, 6'b0};
      port = reads.size() % NumReq;
      reads.push_back(burst(port, 0, a + 20, BurstFixed, 3, 5, 1));
      reads.push_back(burst(port, 0, a + 7, BurstIncr, 0, 40, 0));
      reads.push_back(burst(port, 0, a + 33, BurstIncr, 2, 6, 1));
      reads.push_back(burst(port, 0, a + 32, BurstWrap, 3, 7, 1));
      reads.push_back(burst(port, 0, a, BurstIncr, 5, 1, 1));
    end
    foreach (reads[i]) env.req[reads[i].port].push(reads[i]);
    wait_all(reads);
    foreach (reads[i]) begin
      expect_bytes(reads[i], expected[reads[i].first_line()], reads[i].describe());
      check_read_resp(reads[i]);
    end
  endtask

  function void check_read_resp(hyd_axi_txn r);
    bit okay;
    okay = (r.rresp_seen.size() == r.beats());
    foreach (r.rresp_seen[i]) if (r.rresp_seen[i] != RespOkay) okay = 0;
    if (!okay)
      tb_error($sformatf("R beats not all OKAY (%0d seen): %s", r.rresp_seen.size(), r.describe()));
    else if (r.lock) locked_done++;
  endfunction

  task body();
    hyd_axi_txn list[$];
    longint start;
    longint took;
    wait_ready();
    start_monitors();
    env.set_latency(40, 20);

    // Each case twice, first into missing lines, then into cached ones
    for (int unsigned round = 0; round < 2; round++) begin
      directed_case(round, 0, BurstFixed, 5, 3, 32, 0, 40);
      directed_case(round, 1, BurstFixed, 2, 7, 13, 1, 60);
      directed_case(round, 2, BurstIncr, 0, 15, 37, 0, 100);
      directed_case(round, 3, BurstIncr, 3, 5, 3, 1, 50);
      directed_case(round, 4, BurstWrap, 4, 3, 48, 1, 30);
      directed_case(round, 5, BurstIncr, 5, 1, 0, 1, 100);
      directed_case(round, 6, BurstIncr, 1, 1, 61, 0, 100);
      directed_case(round, 7, BurstFixed, 5, 2, 0, 1, 10);
    end
    directed_reads();
    if (locked_done != 10 * NumSlices + 4 * expected.size())
      tb_error($sformatf("only %0d exclusive bursts answered OKAY", locked_done));

    // Random bursts weighted to the unusual kinds, with backpressure everywhere
    knobs.burst_kind_weight = '{40, 30, 30};
    knobs.narrow_percent = 70;
    knobs.unaligned_percent = 60;
    knobs.full_strobe_percent = 20;
    knobs.lock_percent = 30;
    knobs.max_lines = 2;
    env.set_backpressure(75, 80);
    repeat (2500) begin
      env.wait_cycles(1);
      for (int p = 0; p < NumReq; p++) begin
        if (chance(40)) begin
          bit is_write;
          is_write = chance(50);
          if ((is_write ? env.req[p].aw_q.size() : env.req[p].ar_q.size()) < 4) begin
            hyd_axi_txn t;
            t = random_txn(is_write);
            env.req[p].push(t);
            list.push_back(t);
          end
        end
      end
    end
    wait_all(list);
    foreach (list[i]) begin
      if (list[i].write) begin
        if (list[i].bresp != RespOkay)
          tb_error($sformatf("B resp %0d: %s", list[i].bresp, list[i].describe()));
        else if (list[i].lock) locked_done++;
      end else begin
        check_read_resp(list[i]);
      end
      case (list[i].burst)
        BurstFixed: kind_done[0]++;
        BurstIncr: kind_done[1]++;
        default: kind_done[2]++;
      endcase
    end
    tb_measure("burst_kinds_exclusive_okay", real'(locked_done), "");
    tb_measure("burst_kinds_fixed", real'(kind_done[0]), "");
    tb_measure("burst_kinds_wrap", real'(kind_done[2]), "");
    if (kind_done[0] < 200 || kind_done[2] < 200)
      tb_error($sformatf("only %0d FIXED and %0d WRAP random bursts", kind_done[0], kind_done[2]));

    // Memory equals the flat model at flush_done
    env.set_backpressure(100, 100);
    quiesce();
    flush_and_wait(start, took, 200000);
    wait_maint_done();
    finish_checks();
  endtask
endclass

// Both slices of the edge build drain write-backs and fills through memory port 0
class hyd_test_edge_shared_port extends hyd_test_flush_base;
  localparam int unsigned Sets = 64;
  bit watch;
  int unsigned ar_slice[$];
  int unsigned aw_slice[$];
  longint aw_cycle[$];
  bit w_last[$];
  int unsigned reads_on;
  string build_name = "edge";

  function new(hyd_env e);
    super.new(e);
  endfunction

  task start_port_watch();
    fork
      forever begin
        @(negedge env.ctrl.clk_i);
        #1.1;
        if (watch && env.ctrl.rst_n === 1'b1) begin
          hyd_mem_axi_req_t q;
          hyd_mem_axi_rsp_t r;
          foreach (env.mem[m]) begin
            q = env.mem[m].vif.req;
            r = env.mem[m].vif.rsp;
            if (q.ar_valid && r.ar_ready) ar_slice.push_back(q.ar.id[MemIdWidth-1:MshrIdxWidth]);
          end
          q = env.mem[0].vif.req;
          r = env.mem[0].vif.rsp;
          if (q.aw_valid && r.aw_ready) begin
            aw_slice.push_back(q.aw.id[MemIdWidth-1:MshrIdxWidth]);
            aw_cycle.push_back(tb_cycle - 1);
          end
          if (q.w_valid && r.w_ready) w_last.push_back(q.w.last);
        end
      end
    join_none
  endtask

  function void clear_watch();
    ar_slice.delete();
    aw_slice.delete();
    aw_cycle.delete();
    w_last.delete();
  endfunction

  // Two W beats per AW, WLAST on the second only
  function void check_w_beats(string phase);
    if (w_last.size() != 2 * aw_slice.size())
      tb_error($sformatf("%s: %0d W beats for %0d AWs", phase, w_last.size(), aw_slice.size()));
    for (int unsigned k = 0; 2 * k + 1 < w_last.size(); k++) begin
      if (w_last[2*k] || !w_last[2*k+1]) begin
        tb_error($sformatf(
                 "%s: write burst %0d has WLAST %0d %0d", phase, k, w_last[2*k], w_last[2*k+1]));
        break;
      end
    end
  endfunction

  function int unsigned longest_run(ref int unsigned seq[$], input int unsigned from,
                                    input int unsigned to);
    int unsigned run;
    int unsigned best;
    run  = 0;
    best = 0;
    for (int unsigned i = from; i < to; i++) begin
      run = (i > from && seq[i] == seq[i-1]) ? run + 1 : 1;
      if (run > best) best = run;
    end
    return best;
  endfunction

  function int unsigned count_of(ref int unsigned seq[$], input int unsigned slice);
    int unsigned n;
    n = 0;
    foreach (seq[i]) if (seq[i] == slice) n++;
    return n;
  endfunction

  // Cold-line reads on both slices from every port while reads_on is set
  task read_stream(int unsigned percent, int unsigned first_set, int unsigned last_set);
    int unsigned sent;
    sent = 0;
    while (reads_on) begin
      env.wait_cycles(1);
      for (int p = 0; p < NumReq; p++) begin
        if (env.req[p].ar_q.size() < 4 && chance(percent)) begin
          int unsigned set;
          int unsigned tag;
          set = $urandom_range(last_set, first_set);
          tag = 300 + $urandom_range(200, 0);
          void'(rd_line(p, addr_of(sent % NumSlices, set, tag)));
          sent++;
        end
      end
    end
  endtask

  // FLUSH_ALL or CLEAN of the lines given under a stream of fills on every slice. Only memory
  // port 0 is checked for write bursts, which on the array build carries slice 0 alone.
  task flush_round(string phase, ref addr_t lines[$], input int unsigned first_set,
                   input int unsigned last_set, input int unsigned op = OpFlushAll);
    int unsigned n;
    int unsigned expected_bursts;
    int unsigned from;
    int unsigned to;
    int unsigned repeats;
    longint start;
    longint took;
    write_lines(lines);
    quiesce();
    clear_watch();
    watch = 1;
    reads_on = 1;
    fork
      read_stream(10, first_set, last_set);
    join_none
    if (op == OpFlushAll) begin
      flush_and_wait(start, took, 200000);
    end else begin
      maint_start(op, ScopeAllLines, 0, start);
      tb_info($sformatf("operation %0d accepted in cycle %0d", op, start));
      wait_maint_done(200000);
      took = tb_cycle - start;
    end
    reads_on = 0;
    env.wait_ports_idle();
    wait_maint_done();
    if (op != OpFlushAll) pm.maint_done(op, ScopeAllLines, 0, 0, 0);
    quiesce();
    watch = 0;
    check_w_beats(phase);

    // Round robin while both slices hold a backlog, so no slice gets two bursts in a row
    n = aw_slice.size();
    expected_bursts = (NumMem == 1) ? lines.size() : lines.size() / NumSlices;
    if (n < expected_bursts) tb_error($sformatf("%s: only %0d write bursts", phase, n));
    from = n / 10;
    to = n - n / 10;
    repeats = 0;
    for (int unsigned i = from + 1; i < to && NumMem == 1; i++) begin
      if (aw_slice[i] == aw_slice[i-1]) begin
        repeats++;
        if (repeats <= 4)
          tb_error($sformatf(
                   "%s: write burst %0d (cycle %0d) is slice %0d's second in a row",
                   phase,
                   i,
                   aw_cycle[i],
                   aw_slice[i]
                   ));
      end
    end
    if (NumMem == 1)
      tb_measure($sformatf("edge_%s_aw_same_slice_repeats", phase), real'(repeats), "");

    // Fills of every slice went out between the flush write-backs
    for (int s = 0; s < NumSlices; s++) begin
      string name;
      name = $sformatf("%s_%s_fills_slice%0d", build_name, phase, s);
      tb_measure(name, real'(count_of(ar_slice, s)), "");
      if (count_of(ar_slice, s) < 20)
        tb_error($sformatf("%s: slice %0d issued only %0d fills", phase, s, count_of(ar_slice, s)));
    end
    tb_measure($sformatf(
               "%s_%s_%s_cycles", build_name, phase, (op == OpFlushAll) ? "flush" : "clean"),
               real'(took), "cycles");
  endtask

  // Every way of the first sets dirty in both slices, then misses into them that evict dirty
  // lines, so fills and write-backs of both slices contend
  task evict_round(int unsigned first_tag);
    addr_t lines[$];
    hyd_axi_txn list[$];
    for (int unsigned set = 0; set < Sets; set++)
      for (int unsigned tag = first_tag; tag < first_tag + 16; tag++)
        for (int s = 0; s < NumSlices; s++) lines.push_back(addr_of(s, set, tag));
    write_lines(lines);
    quiesce();

    clear_watch();
    watch = 1;
    for (int unsigned i = 0; i < 16 * Sets; i++) begin
      int s;
      int unsigned set;
      addr_t a;
      s   = i % NumSlices;
      set = (i / NumSlices) % Sets;
      a   = addr_of(s, set, first_tag + 16 + i / (NumSlices * Sets));
      if (i % 3 == 2) list.push_back(wr_line(i % NumReq, a));
      else if (i % 3 == 1) list.push_back(wr_bytes(i % NumReq, a + 8, 24));
      else list.push_back(rd_line(i % NumReq, a));
    end
    wait_all(list);
    quiesce();
    watch = 0;
    check_w_beats("evictions");
    for (int s = 0; s < NumSlices; s++) begin
      int unsigned fills;
      int unsigned write_backs;
      fills = count_of(ar_slice, s);
      write_backs = count_of(aw_slice, s);
      if (fills < 4 * Sets || write_backs < 4 * Sets)
        tb_error($sformatf(
                 "evictions: slice %0d issued %0d fills and %0d write-backs", s, fills, write_backs
                 ));
    end
    tb_measure("edge_evict_ar_longest_run", real'(longest_run(ar_slice, 0, ar_slice.size())), "");
    tb_measure("edge_evict_aw_longest_run", real'(longest_run(aw_slice, 0, aw_slice.size())), "");
  endtask

  task body();
    addr_t lines[$];
    if (NumMem != 1 || NumSlices != 2) begin
      tb_error("edge_shared_port needs the edge build");
      return;
    end
    wait_ready();
    start_monitors();
    start_port_watch();
    env.set_latency(30, 30);
    foreach (env.mem[m]) env.mem[m].r_interleave = 1;

    evict_round(1);

    // Reads only into sets without dirty lines, so no fill needs a write-back entry
    for (int unsigned set = Cfg.SetsPerSlice / 2; set < Cfg.SetsPerSlice; set++)
      for (int unsigned tag = 40; tag < 42; tag++)
        for (int s = 0; s < NumSlices; s++) lines.push_back(addr_of(s, set, tag));
    flush_round("clean_sets", lines, Sets, Cfg.SetsPerSlice / 2 - 1);

    // Reads into every set, the first 64 dirty in every way again and the others in one
    evict_round(101);
    lines.delete();
    dirty_lines(Cfg.SetsPerSlice, 0, 60, lines);
    flush_round("dirty_sets", lines, 0, Cfg.SetsPerSlice - 1);
    foreach (env.mem[m]) env.mem[m].r_interleave = 0;
    finish_checks();
  endtask
endclass

// CLEAN of every line on the edge build while reads miss into every set
class hyd_test_edge_shared_port_clean extends hyd_test_edge_shared_port;
  function new(hyd_env e);
    super.new(e);
  endfunction

  task body();
    addr_t lines[$];
    if (NumMem != 1 || NumSlices != 2) begin
      tb_error("edge_shared_port_clean needs the edge build");
      return;
    end
    wait_ready();
    start_monitors();
    start_port_watch();
    env.set_latency(30, 30);
    foreach (env.mem[m]) env.mem[m].r_interleave = 1;
    evict_round(101);
    dirty_lines(Cfg.SetsPerSlice, 0, 60, lines);
    flush_round("clean_all", lines, 0, Cfg.SetsPerSlice - 1, OpClean);
    foreach (env.mem[m]) env.mem[m].r_interleave = 0;
    finish_checks();
  endtask
endclass

// FLUSH_ALL under reads on the array build, with each memory port taking W beats in half the
// cycles at random, so a slice frees a write-back entry about every 4 cycles as on the edge build
class hyd_test_flush_reads_slow_w extends hyd_test_edge_shared_port;
  function new(hyd_env e);
    super.new(e);
  endfunction

  task body();
    addr_t lines[$];
    build_name = "array";
    wait_ready();
    start_monitors();
    start_port_watch();
    env.set_latency(30, 30);
    dirty_lines(2 * Cfg.SetsPerSlice, 0, 60, lines);
    foreach (env.mem[m]) env.mem[m].w_ready_percent = 50;
    flush_round("slow_w", lines, 0, Cfg.SetsPerSlice - 1);
    foreach (env.mem[m]) env.mem[m].w_ready_percent = 100;
    finish_checks();
  endtask
endclass

function automatic hyd_test_base create_feature_test(string name, hyd_env env);
  hyd_test_burst_kinds burst_kinds;
  hyd_test_edge_shared_port edge_shared_port;
  hyd_test_edge_shared_port_clean edge_shared_port_clean;
  hyd_test_flush_reads_slow_w flush_reads_slow_w;
  case (name)
    "burst_kinds": begin
      burst_kinds = new(env);
      return burst_kinds;
    end
    "edge_shared_port": begin
      edge_shared_port = new(env);
      return edge_shared_port;
    end
    "edge_shared_port_clean": begin
      edge_shared_port_clean = new(env);
      return edge_shared_port_clean;
    end
    "flush_reads_slow_w": begin
      flush_reads_slow_w = new(env);
      return flush_reads_slow_w;
    end
    default: return create_release_test(name, env);
  endcase
endfunction
