// Unit testbench of one slice; the test is chosen with +TEST=name
`timescale 1ns / 1ps

module hyd_slice_tb;

  import hyd_pkg::*;
  import hyd_slice_tb_pkg::*;

`ifdef SLICE_TB_ARRAY
  localparam hyd_cfg_t Cfg = HydArrayCfg;
`elsif SLICE_TB_EDGE
  localparam hyd_cfg_t Cfg = HydEdgeCfg;
`else
  localparam hyd_cfg_t Cfg = HydReducedCfg;
`endif
  localparam int unsigned NumPorts = Cfg.NumReqPorts;
  localparam int unsigned SliceBits = $clog2(Cfg.NumSlices);
  localparam int unsigned SetBits = $clog2(Cfg.SetsPerSlice);
  localparam int unsigned TagLsb = SliceBits + SetBits;
  localparam longint CycleLimit = 400000;

  logic clk;
  initial clk = 1'b0;
  always #1.25 clk = ~clk;

  hyd_slice_tb_if tb_if (.clk(clk));

  hyd_slice #(
      .Cfg(Cfg),
      .SliceId(0)
  ) dut (
      .clk_i(clk),
      .rst_ni(tb_if.rst_n),
      .reg_cfg_i(tb_if.reg_cfg),
      .power_fail_i(tb_if.power_fail),
      .req_valid_i(tb_if.req_valid[NumPorts-1:0]),
      .req_i(tb_if.req[NumPorts-1:0]),
      .credit_o(tb_if.credit[NumPorts-1:0]),
      .rd_valid_o(tb_if.rd_valid[NumPorts-1:0]),
      .rd_line_o(tb_if.rd_line[NumPorts-1:0]),
      .rd_ready_i(tb_if.rd_ready[NumPorts-1:0]),
      .ack_valid_o(tb_if.ack_valid[NumPorts-1:0]),
      .ack_o(tb_if.ack[NumPorts-1:0]),
      .fill_req_valid_o(tb_if.fill_req_valid),
      .fill_req_o(tb_if.fill_req),
      .fill_req_ready_i(tb_if.fill_req_ready),
      .fill_beat_valid_i(tb_if.fill_beat_valid),
      .fill_beat_i(tb_if.fill_beat),
      .wb_valid_o(tb_if.wb_valid),
      .wb_o(tb_if.wb),
      .wb_ready_i(tb_if.wb_ready),
      .wb_done_valid_i(tb_if.wb_done_valid),
      .wb_done_i(tb_if.wb_done),
      .event_o(tb_if.events),
      .status_o(tb_if.status)
  );

  flat_model model;
  mem_agent memory;
  port_agent ports[NumPorts];
  bit withhold_release;

  // The registers raise the block's flush_done a cycle after every slice has
  // reported its own, here the only one
  always @(posedge clk) begin
    tb_if.reg_cfg.flush_done <= tb_if.status.flush_done && !withhold_release;
  end
  longint cycle;
  bit running;
  int failures;
  int err_seen[8];
  int copies;
  int merges;
  int waits_mshr;
  int waits_any;
  int write_backs_waited;
  string test_name;

  // Everything steps at the falling edge: outputs are sampled, then inputs driven
  always @(negedge clk) begin
    if (running) begin
      cycle++;
      memory.step(cycle);
      for (int p = 0; p < NumPorts; p++) ports[p].step(cycle);
      if (tb_if.status.err.valid) err_seen[int'(tb_if.status.err.kind)]++;
      monitor_throttle();
      monitor_queue();
      if (dut.copy_valid) copies++;
      for (int b = 0; b < 2; b++) begin
        hyd_slice_pkg::hyd_mshr_upd_t upd;
        upd = dut.mshr_upd[b];
        if (upd.merge) merges++;
        if (upd.alloc && upd.wbb_wait) write_backs_waited++;
      end
      if (dut.gen_bank[0].s1_req && dut.gen_bank[0].s1_wait_mshr) waits_mshr++;
      if (dut.gen_bank[1].s1_req && dut.gen_bank[1].s1_wait_mshr) waits_mshr++;
      if (dut.gen_bank[0].s1_req && dut.gen_bank[0].s1_wait_any) waits_any++;
      if (dut.gen_bank[1].s1_req && dut.gen_bank[1].s1_wait_any) waits_any++;
      if (cycle > CycleLimit) begin
        $error("cycle limit reached");
        failures++;
        finish_test();
      end
    end
  end

  function automatic line_t make_line(int tag, int set);
    return (line_t'(tag) << TagLsb) | (line_t'(set) << SliceBits);
  endfunction

  function automatic data_t random_data();
    data_t data;
    for (int k = 0; k < LineDataWidth / 32; k++) data[k*32+:32] = $urandom();
    return data;
  endfunction

  function automatic line_op queue_read(int port, line_t line, int expect_err = 0);
    line_op op = new();
    op.write = 0;
    op.line = line;
    op.crit_beat = $urandom_range(1);
    op.expect_err = expect_err;
    ports[port%NumPorts].pending.push_back(op);
    return op;
  endfunction

  function automatic line_op queue_write(int port, line_t line, mask_t mask, data_t data);
    line_op op = new();
    op.write = 1;
    op.line  = line;
    op.mask  = mask;
    op.data  = data;
    ports[port%NumPorts].pending.push_back(op);
    return op;
  endfunction

  task automatic wait_op(line_op op, int limit = 5000);
    int waited = 0;
    while (!op.done) begin
      @(negedge clk);
      waited++;
      if (waited > limit) begin
        $error("operation on line %h did not complete", op.line);
        failures++;
        finish_test();
      end
    end
  endtask

  task automatic wait_idle(int limit = 50000);
    int waited = 0;
    int quiet = 0;
    while (quiet < 4) begin
      bit busy;
      @(negedge clk);
      busy = memory.busy() || !tb_if.status.idle;
      for (int p = 0; p < NumPorts; p++) busy |= ports[p].busy();
      quiet = busy ? 0 : quiet + 1;
      waited++;
      if (waited > limit) begin
        $error("slice did not go idle");
        failures++;
        finish_test();
      end
    end
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic arm_inject(bit tag_target, bit double_bit);
    @(negedge clk);
    tb_if.reg_cfg.inject.arm = 1'b1;
    tb_if.reg_cfg.inject.slice = '0;
    tb_if.reg_cfg.inject.tag_target = tag_target;
    tb_if.reg_cfg.inject.double_bit = double_bit;
    @(negedge clk);
    tb_if.reg_cfg.inject.arm = 1'b0;
  endtask

  // Push every dirty line of the given sets to memory with reads of other lines
  task automatic evict_sets(int sets[$]);
    int round = 0;
    while (tb_if.status.count[0].dirty_lines != 0) begin
      foreach (sets[k]) begin
        for (int t = 0; t < 3 * Cfg.NumWays; t++) begin
          void'(queue_read((k + t) % NumPorts, make_line(4000 + round * 64 + t, sets[k])));
        end
      end
      wait_idle();
      round++;
      if (round > 8) begin
        $error("dirty lines remain after eviction");
        failures++;
        break;
      end
    end
  endtask

  function automatic void compare_memory(line_t lines[$]);
    foreach (lines[k]) begin
      line_t real_line = line_unhash(lines[k], model.bankmap);
      data_t expected = model.final_data(lines[k]);
      data_t got = memory.read_data(real_line);
      if (got !== expected) begin
        $error("memory of line %h differs from the flat model", lines[k]);
        failures++;
      end
    end
  endfunction

  task automatic finish_test();
    int errors;
    errors = failures + memory.errors;
    for (int p = 0; p < NumPorts; p++) errors += ports[p].errors;
    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s errors=%0d", test_name, errors);
    running = 0;
    if (errors != 0) $fatal(1, "test %s failed", test_name);
    $finish;
  endtask

  `include "slice_tb_maint.svh"
  `include "slice_tb_queue.svh"

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  task automatic test_hit_latency();
    line_t  line;
    line_op op;
    for (int p = 0; p < NumPorts; p++) ports[p].ready_pct = 100;
    for (int k = 0; k < 4; k++) begin
      line = make_line(10 + k, 3 + k);
      op   = queue_write(k % NumPorts, line, '1, random_data());
      wait_op(op);
      wait_idle();
      for (int beat = 0; beat < 2; beat++) begin
        op = queue_read((k + 1) % NumPorts, line);
        op.crit_beat = beat[0];
        ports[(k+1)%NumPorts].send_pct = 100;
        wait_op(op);
        $display("MEASURE slice_hit_latency %0d cycles", op.done_cycle - op.send_cycle);
        if (op.done_cycle - op.send_cycle != 5) begin
          $error("read hit took %0d cycles, expected 5", op.done_cycle - op.send_cycle);
          failures++;
        end
        wait_idle();
      end
    end
  endtask

  task automatic test_random(int requests);
    int sets[$];
    line_t pool[$];
    int owner[$];
    for (int k = 0; k < 6; k++) sets.push_back((k * 7 + 1) % Cfg.SetsPerSlice);
    foreach (sets[k]) begin
      for (int t = 0; t < Cfg.NumWays + 3; t++) begin
        pool.push_back(make_line(100 + t, sets[k]));
        owner.push_back($urandom_range(NumPorts));
      end
    end
    memory.min_latency = 2;
    memory.max_latency = 60;
    for (int p = 0; p < NumPorts; p++) begin
      ports[p].send_pct  = 40 + 15 * p;
      ports[p].ready_pct = 70;
    end
    for (int n = 0; n < requests; n++) begin
      for (int p = 0; p < NumPorts; p++) begin
        int pick = $urandom_range(pool.size() - 1);
        // Lines owned by one port take full and partial writes from it; shared lines
        // take writes of the bytes each port owns
        if ($urandom_range(1) == 0) begin
          void'(queue_read(p, pool[pick], -1));
        end else if (owner[pick] == p) begin
          mask_t mask;
          mask = ($urandom_range(2) == 0) ? '1 : {$urandom(), $urandom()};
          void'(queue_write(p, pool[pick], mask, random_data()));
        end else if (owner[pick] == NumPorts) begin
          mask_t mask = '0;
          for (int b = p; b < LineBytes; b += NumPorts) mask[b] = $urandom_range(1);
          void'(queue_write(p, pool[pick], mask, random_data()));
        end else begin
          void'(queue_read(p, pool[pick], -1));
        end
      end
    end
    // Traffic with varying memory backpressure
    for (int phase = 0; phase < 4; phase++) begin
      memory.ar_ready_pct = (phase == 2) ? 20 : 85;
      memory.wb_ready_pct = (phase == 1) ? 10 : 85;
      wait_cycles(requests * 2);
    end
    memory.ar_ready_pct = 85;
    memory.wb_ready_pct = 85;
    wait_idle(requests * 40);
    evict_sets(sets);
    wait_idle();
    compare_memory(pool);
    $display("MEASURE slice_random_fills %0d", memory.fills);
    $display("MEASURE slice_random_write_backs %0d", memory.write_backs);
    $display("MEASURE slice_random_merges %0d", merges);
    $display("MEASURE slice_random_copies %0d", copies);
    $display("MEASURE slice_random_waits_for_mshr %0d", waits_mshr);
    $display("MEASURE slice_random_waits_for_any_mshr %0d", waits_any);
  endtask

  // Read miss, then a partial write from another port before the fill
  task automatic test_dr1();
    line_t  line;
    line_op read_op;
    line_op write_op;
    line_op again;
    data_t  data;
    data_t  expected;
    memory.min_latency = 80;
    memory.max_latency = 80;
    line = make_line(200, 5);
    read_op = queue_read(0, line);
    wait_cycles(12);
    data = random_data();
    write_op = queue_write(1, line, 64'h0000_0000_00ff_ff00, data);
    wait_op(read_op);
    wait_op(write_op);
    if (read_op.got !== initial_data(line)) begin
      $error("DR-1: the first read did not return the old line");
      failures++;
    end
    again = queue_read(2, line);
    wait_op(again);
    expected = initial_data(line);
    for (int b = 8; b < 24; b++) expected[b*8+:8] = data[b*8+:8];
    if (again.got !== expected) begin
      $error("DR-1: the later read did not return the merged line");
      failures++;
    end
    wait_idle();
  endtask

  // Partial write to a line whose write-back entry drains during the copy
  task automatic test_dr2();
    int set = 9;
    line_t lines[$];
    for (int offset = 0; offset < 8; offset++) begin
      line_t line;
      line_op op;
      int fresh = 0;
      line = make_line(300 + offset, set);
      lines.push_back(line);
      begin
        int sets[$];
        sets.push_back(set);
        evict_sets(sets);
      end
      op = queue_write(0, line, '1, random_data());
      wait_op(op);
      wait_idle();
      memory.wb_hold = 1;
      while (!(tb_if.wb_valid && (tb_if.wb.line == line_unhash(
          line, model.bankmap
      )))) begin
        op = queue_read(1, make_line(5000 + offset * 64 + fresh, set));
        fresh++;
        wait_op(op);
        wait_cycles(6);
        if (fresh > 8 * Cfg.NumWays) begin
          $error("DR-2: line never reached the write-back buffer");
          failures++;
          break;
        end
      end
      op = queue_write(2, line, 64'h0000_0000_00ff_ff00, random_data());
      ports[2%NumPorts].send_pct = 100;
      wait_cycles(offset);
      memory.wb_hold = 0;
      memory.wb_ready_pct = 100;
      wait_op(op);
      wait_idle();
      memory.wb_ready_pct = 80;
      op = queue_read(3, line);
      wait_op(op);
    end
    begin
      int sets[$];
      sets.push_back(set);
      evict_sets(sets);
    end
    wait_idle();
    compare_memory(lines);
    if (copies == 0) begin
      $error("DR-2: no miss copied its line from the write-back buffer");
      failures++;
    end
  endtask

  // Partial write miss, full-line write before the fill, then MSHR reuse
  task automatic test_dr3();
    line_t line;
    line_t others[$];
    line_op first;
    line_op second;
    line_op check;
    data_t full_data;
    memory.min_latency = 120;
    memory.max_latency = 120;
    line = make_line(400, 11);
    first = queue_write(0, line, 64'h0000_0000_0000_ffff, random_data());
    wait_op(first);
    full_data = random_data();
    second = queue_write(1, line, '1, full_data);
    wait_op(second);
    memory.min_latency = 2;
    memory.max_latency = 30;
    for (int k = 0; k < 2 * Cfg.NumMshrs; k++) begin
      line_t other = make_line(410 + k, 12 + (k % 5));
      others.push_back(other);
      void'(queue_write(k % NumPorts, other, 64'h00ff_0000_0000_0000, random_data()));
    end
    wait_idle();
    check = queue_read(2, line);
    wait_op(check);
    if (check.got !== full_data) begin
      $error("DR-3: line does not hold the full-line write");
      failures++;
    end
    foreach (others[k]) void'(queue_read(3, others[k]));
    wait_idle();
  endtask

  // Fill error on a partial write, then a read while its write-back is queued
  task automatic test_sr3();
    line_t  line;
    line_op write_op;
    line_op read_op;
    data_t  data;
    data_t  expected;
    line = make_line(500, 13);
    memory.err_fills[line_unhash(line, model.bankmap)] = 1;
    memory.wb_hold = 1;
    data = random_data();
    write_op = queue_write(0, line, 64'h0000_0000_0000_ffff, data);
    wait_op(write_op);
    wait_cycles(120);
    read_op = queue_read(1, line);
    wait_cycles(40);
    if (read_op.done) begin
      $error("SR-3: read finished while the partial entry was still queued");
      failures++;
    end
    memory.wb_hold = 0;
    wait_op(read_op);
    expected = initial_data(line);
    for (int b = 0; b < 16; b++) expected[b*8+:8] = data[b*8+:8];
    if (read_op.got !== expected || read_op.got_err) begin
      $error("SR-3: read did not return memory merged with the written bytes");
      failures++;
    end
    // The memory port logs a failed fill, so the slice must not count it again
    if (err_seen[int'(ErrFillResp)] != 0) begin
      $error("SR-3: the slice reported the failed fill as well as the memory port");
      failures++;
    end
    if (memory.partial_write_backs == 0) begin
      $error("SR-3: written bytes did not reach memory as a partial write");
      failures++;
    end
    wait_idle();
  endtask

  // Injected data and tag errors
  task automatic test_errors();
    line_t  single_line;
    line_t  double_line;
    line_t  tag_line;
    line_op op;
    data_t  data;
    single_line = make_line(600, 15);
    double_line = make_line(601, 16);
    tag_line = make_line(602, 17);

    arm_inject(0, 0);
    data = random_data();
    op   = queue_write(0, single_line, '1, data);
    wait_op(op);
    wait_idle();
    op = queue_read(1, single_line);
    wait_op(op);
    wait_cycles(4);
    if (op.got !== data || err_seen[int'(ErrDataSingle)] == 0) begin
      $error("single-bit error not corrected and logged");
      failures++;
    end

    arm_inject(0, 1);
    op = queue_write(0, double_line, '1, random_data());
    wait_op(op);
    wait_idle();
    op = queue_read(1, double_line, 1);
    wait_op(op);
    wait_cycles(4);
    if (err_seen[int'(ErrDataDouble)] == 0) begin
      $error("double-bit error not logged");
      failures++;
    end
    begin
      int sets[$];
      sets.push_back(15);
      sets.push_back(16);
      evict_sets(sets);
    end
    if (memory.read_poison(line_unhash(double_line, model.bankmap)) != 8'h01) begin
      $error("poison of the evicted line did not reach memory");
      failures++;
    end
    op = queue_read(2, double_line, 1);
    wait_op(op);

    arm_inject(1, 0);
    op = queue_read(0, tag_line);
    wait_op(op);
    wait_idle();
    op = queue_read(1, tag_line, 1);
    wait_op(op);
    op = queue_read(2, tag_line);
    wait_op(op);
    wait_cycles(4);
    if (err_seen[int'(ErrTagParity)] == 0) begin
      $error("tag parity error not logged");
      failures++;
    end
    wait_idle();
  endtask

  // A partition without ways: reads answered from the MSHR, the merged line goes
  // to memory with full strobes
  task automatic test_noway();
    line_t  line;
    line_op op;
    data_t  data;
    data_t  expected;
    int     write_backs_before;
    tb_if.reg_cfg.part[1].way_mask = '0;
    write_backs_before = memory.write_backs;
    line = make_line(700, 19);
    op = queue_read(0, line);
    op.part = 1;
    wait_op(op);
    data = random_data();
    op = queue_write(1, line, 64'hff00_0000_0000_00f0, data);
    op.part = 1;
    wait_op(op);
    wait_idle();
    if (tb_if.status.count[1].valid_lines != 0 || !tb_if.status.empty) begin
      $error("a partition without ways installed a line");
      failures++;
    end
    if (memory.write_backs == write_backs_before) begin
      $error("written bytes of a partition without ways did not reach memory");
      failures++;
    end
    if (memory.partial_write_backs != 0) begin
      $error("partial-strobe write without a fill error");
      failures++;
    end
    op = queue_read(2, line);
    op.part = 1;
    wait_op(op);
    expected = initial_data(line);
    for (int b = 0; b < LineBytes; b++) begin
      if ((b >= 4 && b < 8) || b >= 56) expected[b*8+:8] = data[b*8+:8];
    end
    if (op.got !== expected) begin
      $error("read after a write-through of a partition without ways is wrong");
      failures++;
    end
    wait_idle();
    begin
      line_t lines[$];
      lines.push_back(line);
      compare_memory(lines);
    end
  endtask

  // Two write-back entries of one line: a miss must copy the younger
  task automatic test_youngest();
    int set = 21;
    int fresh = 0;
    line_t line;
    line_op op;
    data_t expected;
    line = make_line(800, set);
    op   = queue_write(0, line, '1, random_data());
    wait_op(op);
    wait_idle();
    memory.wb_hold = 1;
    for (int round = 0; round < 2; round++) begin
      while (tb_if.status.count[0].dirty_lines != 0) begin
        op = queue_read(1, make_line(6000 + fresh, set));
        fresh++;
        wait_op(op);
        if (fresh > 16 * Cfg.NumWays) begin
          $error("line never left the cache");
          failures++;
          break;
        end
      end
      if (round == 0) begin
        op = queue_write(2, line, 64'h0000_ff00_0000_0000, random_data());
        wait_op(op);
        while (!dut.mshr_idle) @(negedge clk);
      end
    end
    op = queue_read(3, line);
    wait_op(op);
    expected = model.final_data(line);
    if (op.got !== expected) begin
      $error("a miss copied an older write-back entry of its line");
      failures++;
    end
    if (copies < 2) begin
      $error("the line was not copied from the write-back buffer twice (%0d)", copies);
      failures++;
    end
    memory.wb_hold = 0;
    wait_idle();
    begin
      int sets[$];
      line_t lines[$];
      sets.push_back(set);
      lines.push_back(line);
      evict_sets(sets);
      wait_idle();
      compare_memory(lines);
    end
  endtask

  initial begin
    int requests;
    failures = 0;
    withhold_release = 0;
    copies = 0;
    merges = 0;
    waits_mshr = 0;
    waits_any = 0;
    queue_entries = 0;
    queue_tokens = 0;
    write_backs_waited = 0;
    running = 0;
    cycle = 0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    if (!$value$plusargs("REQUESTS=%d", requests)) requests = 400;
    model  = new();
    memory = new(tb_if);
    for (int p = 0; p < NumPorts; p++) begin
      ports[p] = new(p, tb_if, model, Cfg.ReqBufDepth, SliceBits);
      ports[p].max_reads = Cfg.RobEntries;
    end
    tb_if.rst_n   = 1'b0;
    tb_if.reg_cfg = '0;
    for (int part = 0; part < NumPartitions; part++) begin
      tb_if.reg_cfg.part[part].way_mask = '1;
      tb_if.reg_cfg.part[part].dirty_cap = '1;
      tb_if.reg_cfg.part[part].high_watermark = '1;
      tb_if.reg_cfg.part[part].stash_limit = '1;
    end
    tb_if.req_valid = '0;
    tb_if.req = '0;
    tb_if.power_fail = 1'b0;
    tb_if.rd_ready = '0;
    tb_if.fill_req_ready = 1'b0;
    tb_if.fill_beat_valid = 1'b0;
    tb_if.fill_beat = '0;
    tb_if.wb_ready = 1'b0;
    tb_if.wb_done_valid = 1'b0;
    tb_if.wb_done = '0;
    repeat (4) @(negedge clk);
    tb_if.rst_n = 1'b1;
    while (!tb_if.status.init_done) @(negedge clk);
    repeat (6) @(negedge clk);
    if (!tb_if.status.empty || !tb_if.status.idle) begin
      $error("slice not empty and idle after initialization");
      failures++;
    end
    running = 1;
    case (test_name)
      "hit_latency": test_hit_latency();
      "random": test_random(requests);
      "dr1": test_dr1();
      "dr2": test_dr2();
      "dr3": test_dr3();
      "sr3": test_sr3();
      "errors": test_errors();
      "noway": test_noway();
      "youngest": test_youngest();
      "caps": test_caps();
      "flush_pending": test_flush_pending();
      "flush_writes": test_flush_writes();
      "clean_inv": test_clean_inv();
      "clean_scope": test_clean_scope();
      "power_fail": test_power_fail();
      "events": test_events();
      "stash": test_stash();
      "watermark": test_watermark();
      "youngest_cap": test_youngest_cap();
      "flush_hold": test_flush_hold();
      "walk_rate": test_walk_rate();
      "cap_keep": test_cap_keep();
      "count_lag": test_count_lag();
      "wait_queue": test_wait_queue();
      "full_mshr": test_full_mshr();
      "miss_then_hit": test_miss_then_hit();
      "write_burst": test_write_burst();
      default: begin
        $error("unknown test %s", test_name);
        failures++;
      end
    endcase
    finish_test();
  end

endmodule
