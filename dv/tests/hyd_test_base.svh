// Common steps of the top-level tests

typedef struct {
  int unsigned hot_percent;
  int unsigned conflict_percent;
  addr_t hot_base;
  longint unsigned hot_span;
  addr_t cold_base;
  longint unsigned cold_span;
  int unsigned conflict_slice;
  int unsigned conflict_set;
  int unsigned conflict_tags;
} hyd_footprint_t;

virtual class hyd_test_base;
  hyd_env env;
  hyd_burst_knobs_t knobs;
  hyd_footprint_t fp;

  function new(hyd_env e);
    env = e;
    knobs = default_knobs();
    fp.hot_percent = 60;
    fp.conflict_percent = 15;
    fp.hot_base = 40'h00_1000_0000;
    fp.hot_span = 64 * 1024;
    fp.cold_base = 40'h10_0000_0000;
    fp.cold_span = 64'd1 << 30;
    fp.conflict_slice = 0;
    fp.conflict_set = 5;
    fp.conflict_tags = 24;
  endfunction

  pure virtual task body();

  task run();
    fork
      env.run();
    join_none
    env.reset(16);
    body();
    env.wait_ports_idle();
    env.wait_cycles(20);
    env.finish();
  endtask

  // Ports accept only after initialization
  task wait_ready();
    longint cycle;
    for (int p = 0; p < NumReq; p++) env.wait_accept(cycle, p);
  endtask

  task wait_all(ref hyd_axi_txn list[$]);
    foreach (list[i]) env.wait_txn(list[i]);
  endtask

  function hyd_axi_txn line_write(int port, addr_t a, int unsigned lines = 1);
    hyd_axi_txn t;
    t = new();
    t.make_line(1, a, lines);
    env.req[port].push(t);
    return t;
  endfunction

  function hyd_axi_txn line_read(int port, addr_t a, int unsigned lines = 1);
    hyd_axi_txn t;
    t = new();
    t.make_line(0, a, lines);
    env.req[port].push(t);
    return t;
  endfunction

  // One INCR beat of the given bytes inside a line, other lanes unstrobed
  function hyd_axi_txn partial_write(int port, addr_t a, int unsigned nbytes);
    hyd_axi_txn t;
    strb_t s;
    beat_t d;
    t = new();
    t.write = 1;
    t.addr = a;
    t.size = 5;
    t.burst = BurstIncr;
    t.len = 0;
    t.id = 1;
    for (int w = 0; w < DataWidth / 32; w++) d[w*32+:32] = $urandom;
    s = '0;
    for (int unsigned b = 0; b < nbytes; b++) s[(a%BeatBytes)+b] = 1'b1;
    t.wdata.push_back(d);
    t.wstrb.push_back(s);
    env.req[port].push(t);
    return t;
  endfunction

  // Hot lines hit, conflict lines share one set and evict, cold pages miss
  function void pick_region(output addr_t base, output longint unsigned span);
    int unsigned r;
    r = $urandom_range(99, 0);
    if (r < fp.hot_percent) begin
      base = fp.hot_base;
      span = fp.hot_span;
    end else if (r < fp.hot_percent + fp.conflict_percent) begin
      base =
          addr_of(fp.conflict_slice, fp.conflict_set, $urandom_range(fp.conflict_tags - 1, 0) + 1);
      span = 64;
    end else begin
      base = fp.cold_base + ((addr_t'($urandom) << 12) % addr_t'(fp.cold_span));
      span = 4096;
    end
  endfunction

  function hyd_axi_txn random_txn(bit is_write);
    hyd_axi_txn t;
    addr_t base;
    longint unsigned span;
    t = new();
    pick_region(base, span);
    t.make_random(is_write, base, span, knobs);
    return t;
  endfunction

  // Random mixed traffic on every port for a number of cycles, queues kept short
  task random_traffic(int unsigned cycles, int unsigned percent_per_cycle,
                      int unsigned write_percent = 50, int unsigned max_queued = 4);
    repeat (cycles) begin
      env.wait_cycles(1);
      for (int p = 0; p < NumReq; p++) begin
        if (chance(percent_per_cycle)) begin
          bit is_write;
          is_write = chance(write_percent);
          if ((is_write ? env.req[p].aw_q.size() : env.req[p].ar_q.size()) < max_queued) begin
            env.req[p].push(random_txn(is_write));
          end
        end
      end
    end
  endtask

  // A read with exact expected line contents, for directed cases the model leaves open
  function void expect_line(hyd_axi_txn t, line_data_t expected, string what);
    for (int unsigned i = 0; i < t.beats() && i < t.rdata_seen.size(); i++) begin
      addr_t a;
      a = t.beat_addr(i);
      if (t.rdata_seen[i] != expected[(a[5]*DataWidth)+:DataWidth]) begin
        tb_error($sformatf(
                 "%s: beat %0d of line %010h is %064h, expected %064h",
                 what,
                 i,
                 a & ~addr_t'(63),
                 t.rdata_seen[i],
                 expected[(a[5]*DataWidth)+:DataWidth]
                 ));
      end
    end
  endfunction

  function line_data_t merge_write(line_data_t old, hyd_axi_txn w);
    line_data_t d;
    d = old;
    for (int unsigned i = 0; i < w.beats(); i++) begin
      addr_t a;
      a = w.beat_addr(i);
      for (int b = 0; b < StrbWidth; b++) begin
        if (w.wstrb[i][b]) d[(a[5]*StrbWidth+b)*8+:8] = w.wdata[i][b*8+:8];
      end
    end
    return d;
  endfunction
endclass
