// Rules added for release: errors under traffic, exact counts, error queues, caps, FIXED bursts

class hyd_test_gaps_base extends hyd_test_err_base;
  function new(hyd_env e);
    super.new(e);
  endfunction

  // Bank is set bit 0
  function addr_t bank_line(int unsigned slice, int unsigned bank, int unsigned k,
                            longint unsigned tag);
    return addr_of(slice, 2 * k + bank, tag);
  endfunction

  function bit any_slverr(hyd_axi_txn t);
    foreach (t.rresp_seen[i]) if (t.rresp_seen[i] != RespOkay) return 1;
    return 0;
  endfunction

  function bit all_slverr(hyd_axi_txn t);
    if (t.rresp_seen.size() != t.beats()) return 0;
    foreach (t.rresp_seen[i]) if (t.rresp_seen[i] != RespSlverr) return 0;
    return 1;
  endfunction

  function longint memory_writes();
    longint n;
    n = 0;
    foreach (env.mem[m]) n += env.mem[m].aw_count;
    return n;
  endfunction

  // Pushed between clock edges, so requests pushed in one step leave in one cycle
  task step_to_push(int unsigned cycles = 1);
    env.wait_cycles(cycles);
    #0.5;
  endtask

  function hyd_axi_txn burst(bit is_write, int port, addr_t a, bit [1:0] kind, bit [2:0] size,
                             int unsigned len, bit [ReqIdWidth-1:0] id);
    hyd_axi_txn t;
    t = new();
    t.write = is_write;
    t.addr = a;
    t.burst = kind;
    t.size = size;
    t.len = len;
    t.id = id;
    if (is_write) t.fill_write_data(50);
    env.req[port].push(t);
    for (int unsigned i = 0; i <= len; i++) begin
      if (i == 0 || t.beat_line(i) != t.beat_line(i - 1))
        pm.access(port, t.beat_addr(i), 0, is_write);
    end
    return t;
  endfunction

  task expect_count_exact(int unsigned n, longint value, string what);
    expect_reg(OffErrCount + 4 * n, 32'(value), '1, what);
  endtask
endclass

// ERR_INJECT armed while reads and partial writes run: the next data or tag write of the
// slice is corrupted, whichever request it belongs to
class hyd_test_gaps_inject_traffic extends hyd_test_gaps_base;
  localparam int unsigned PoolLines = 24;

  addr_t pool[$];
  addr_t others[$];
  hyd_axi_txn reads[$];
  bit traffic_on;

  function new(hyd_env e);
    super.new(e);
  endfunction

  // Writes never touch word 0, so a corrupted word 0 stays until the sweep
  task traffic(int unsigned slice, bit slice_reads_only, bit allow_errors);
    while (traffic_on) begin
      env.wait_cycles(1);
      for (int p = 0; p < NumReq; p++) begin
        addr_t a;
        bit in_slice;
        if (!chance(30) || env.req[p].ar_q.size() + env.req[p].aw_q.size() > 4) continue;
        in_slice = chance(50);
        a = in_slice ? pool[$urandom_range(PoolLines-1, 0)] :
            others[$urandom_range(others.size()-1, 0)];
        if (chance(50) || (in_slice && slice_reads_only)) begin
          hyd_axi_txn r;
          r = rd_line(p, a);
          r.allow_slverr = in_slice && allow_errors;
          if (in_slice) reads.push_back(r);
        end else begin
          void'(wr_bytes(p, a + 8 * $urandom_range(7, 1), 8));
        end
      end
    end
  endtask

  task run_phase(int unsigned slice, bit [31:0] inject, int unsigned kind, bit reads_only);
    hyd_axi_txn sweep[$];
    addr_t bad[$];
    bit [31:0] info;
    bit [31:0] lo;
    bit allow_errors;
    allow_errors = (kind != ErrKindCorrected);
    pool.delete();
    others.delete();
    reads.delete();
    for (int unsigned k = 0; k < PoolLines; k++) begin
      pool.push_back(addr_of(slice, 500 + 3 * k + kind, 7 + kind));
      others.push_back(addr_of((slice + 1 + k % (NumSlices - 1)) % NumSlices, 650 + k, 7 + kind));
    end
    clear_errors();

    traffic_on = 1;
    fork
      traffic(slice, reads_only, allow_errors);
    join_none
    // Armed before the first fill of the slice arrives, so the injection lands on traffic
    env.wait_cycles(10);
    wr(OffErrInject, inject);
    env.wait_cycles(600);
    traffic_on = 0;
    quiesce();

    // Sweep every line of the slice once
    foreach (pool[i]) begin
      hyd_axi_txn r;
      r = rd_line(i % NumReq, pool[i]);
      r.allow_slverr = allow_errors;
      sweep.push_back(r);
    end
    wait_all(sweep);
    quiesce();

    foreach (sweep[i]) if (any_slverr(sweep[i])) bad.push_back(pool[i]);
    if (kind == ErrKindUncorrectable) begin
      if (bad.size() != 1) begin
        tb_error($sformatf(
                 "double-bit injection into slice %0d: %0d lines answer SLVERR, expected one",
                 slice,
                 bad.size()
                 ));
      end
      foreach (sweep[i]) begin
        if (any_slverr(sweep[i]) && !all_slverr(sweep[i]))
          tb_error($sformatf("line %010h answers SLVERR on only some beats", pool[i]));
      end
    end
    foreach (reads[i]) begin
      if (any_slverr(
              reads[i]
          ) && kind == ErrKindUncorrectable && bad.size() == 1 && line_of(
              reads[i].addr
          ) != line_of(
              bad[0]
          )) begin
        tb_error(
            $sformatf(
            "read of %010h answered SLVERR, but the corrupted line is %010h", reads[i].addr, bad[0]
            ));
      end
    end

    // Status, counters and log
    expect_reg(OffErrStatus, 1 << (kind - 1), 32'h1f, "ERR_STATUS:");
    for (int n = 0; n < 5; n++) begin
      bit [31:0] v;
      rd(OffErrCount + 4 * n, v);
      if (n == kind - 1 && v == 0) tb_error($sformatf("ERR_COUNT %0d stayed 0", n));
      if (n != kind - 1 && v != 0) tb_error($sformatf("ERR_COUNT %0d is %0d, expected 0", n, v));
    end
    rd(OffErrLogInfo, info);
    rd(OffErrLogAddrLo, lo);
    if (info[0] != 1 || info[6:4] != kind || info[9:8] != slice) begin
      tb_error($sformatf("ERR_LOG_INFO %08h, expected kind %0d of slice %0d", info, kind, slice));
    end else begin
      bit found;
      found = 0;
      foreach (pool[i]) begin
        if (info[25:16] == set_of(
                pool[i]
            ) && (kind == ErrKindTagParity || lo[31:6] == pool[i][31:6]))
          found = 1;
      end
      if (!found) begin
        tb_error($sformatf(
                 "log names set %0d, address %08h, which is no line of the traffic", info[25:16], lo
                 ));
      end
      if (bad.size() == 1 && kind == ErrKindUncorrectable && lo[31:6] != bad[0][31:6]) begin
        tb_error($sformatf("log names %08h, but %010h answers SLVERR", lo, bad[0]));
      end
    end

    // Overwriting the bad word makes the line good again
    if (kind == ErrKindUncorrectable && bad.size() == 1) begin
      hyd_axi_txn w;
      hyd_axi_txn r;
      w = wr_bytes(0, bad[0], 8);
      env.wait_txn(w);
      r = rd_line(1 % NumReq, bad[0]);
      env.wait_txn(r);
    end
    quiesce();
  endtask

  task body();
    env.set_latency(40);
    wait_ready();
    start_monitors();
    run_phase(0, 0, ErrKindCorrected, 0);
    run_phase(NumSlices - 1, 32'h100 | (NumSlices - 1), ErrKindUncorrectable, 0);
    run_phase(NumSlices / 2, 32'h10 | (NumSlices / 2), ErrKindTagParity, 1);
    clear_errors();
    finish_checks();
  endtask
endclass

// An injection that lands on a partial write hit still corrupts word 0 of the line written
class hyd_test_gaps_inject_partial extends hyd_test_gaps_base;
  function new(hyd_env e);
    super.new(e);
  endfunction

  task body();
    env.set_latency(40);
    wait_ready();
    start_monitors();
    for (int s = 0; s < NumSlices; s++) begin
      hyd_axi_txn r;
      hyd_axi_txn w;
      addr_t a;
      a = addr_of(s, 640 + s, 23);
      r = rd_line(0, a);
      env.wait_txn(r);
      quiesce();
      clear_errors();
      wr(OffErrInject, 32'h100 | s);
      w = wr_bytes(1 % NumReq, a + 24, 8);
      env.wait_txn(w);
      quiesce();
      r = rd_line(2 % NumReq, a);
      r.allow_slverr = 1;
      env.wait_txn(r);
      if (!all_slverr(r))
        tb_error(
            $sformatf(
            "slice %0d: %010h reads OKAY after a double-bit injection on a write of word 3", s, a));
      expect_reg(OffErrStatus, 32'h2, 32'h1f, "ERR_STATUS:");
      expect_log(ErrKindUncorrectable, s, a, 1);

      // The armed injection is used up: rewriting the corrupted word reads OKAY
      w = wr_bytes(1 % NumReq, a + 24, 8);
      env.wait_txn(w);
      quiesce();
      r = rd_line(3 % NumReq, a);
      env.wait_txn(r);
    end
    clear_errors();
    finish_checks();
  endtask
endclass

// CNT_READ_HIT, CNT_READ_MISS and ERR_COUNT count exactly. They are 32 bits and any write
// clears them, so saturation is out of reach of a simulation.
class hyd_test_gaps_counter_exact extends hyd_test_gaps_base;
  localparam int unsigned Part = 2;
  localparam int unsigned Bursts = 64;

  function new(hyd_env e);
    super.new(e);
  endfunction

  task read_pass(addr_t base, bit narrow);
    hyd_axi_txn list[$];
    for (int unsigned k = 0; k < Bursts; k++) begin
      int port;
      port = k % NumReq;
      if (narrow) begin
        list.push_back(rd_bytes(port, base + 128 * k + 8, 3, part_user(Part)));
        list.push_back(rd_bytes(port, base + 128 * k + 64 + 40, 2, part_user(Part)));
      end else begin
        list.push_back(rd_line(port, base + 128 * k, part_user(Part), 2));
      end
    end
    wait_all(list);
    quiesce();
  endtask

  task expect_hits(int unsigned hits, int unsigned misses, string what);
    expect_reg(OffCntReadHit + CntStride * Part, hits, '1, {what, " CNT_READ_HIT:"});
    expect_reg(OffCntReadMiss + CntStride * Part, misses, '1, {what, " CNT_READ_MISS:"});
  endtask

  task body();
    addr_t base;
    addr_t fails[$];
    addr_t dirty[$];
    hyd_axi_txn list[$];
    base = 40'h20_0000_0000;
    env.set_latency(40);
    wait_ready();
    start_monitors();
    set_part(Part, 16'hffff);
    wr(OffCntReadHit + CntStride * Part, 0);
    wr(OffCntReadMiss + CntStride * Part, 0);

    // Two line pieces per burst, first cold, then hot
    read_pass(base, 0);
    expect_hits(0, 2 * Bursts, "cold pass");
    read_pass(base, 0);
    expect_hits(2 * Bursts, 2 * Bursts, "hot pass");

    // Each register clears on its own write, whatever the value written
    wr(OffCntReadHit + CntStride * Part, 32'h1234_5678);
    expect_hits(0, 2 * Bursts, "after clearing the hits");
    read_pass(base, 1);
    expect_hits(2 * Bursts, 2 * Bursts, "narrow pass");
    wr(OffCntReadMiss + CntStride * Part, 32'hffff_ffff);
    expect_hits(2 * Bursts, 0, "after clearing the misses");

    // Fill errors, one count each
    clear_errors();
    for (int unsigned k = 0; k < 6; k++) begin
      addr_t a;
      hyd_axi_txn r;
      a = addr_of(k % NumSlices, 720 + k, 13);
      env.dram.inject_read_error(line_of(a), (k % 2) ? RespDecerr : RespSlverr, 1);
      r = rd_line(k % NumReq, a, 0, 1, 0);
      r.expect_slverr = 1;
      list.push_back(r);
    end
    wait_all(list);
    quiesce();
    expect_count_exact(3, 6, "ERR_COUNT of fills:");

    // Write errors from one CLEAN, one count each
    for (int unsigned k = 0; k < 5; k++) dirty.push_back(addr_of(k % NumSlices, 740 + k, 13));
    write_lines(dirty);
    quiesce();
    foreach (dirty[i]) env.dram.write_err[line_of(dirty[i])] = RespSlverr;
    maint(OpClean, ScopeAllLines);
    quiesce();
    foreach (dirty[i]) env.dram.write_err.delete(line_of(dirty[i]));
    expect_count_exact(4, 5, "ERR_COUNT of writes:");
    expect_count_exact(3, 6, "ERR_COUNT of fills after the writes:");
    wr(OffErrCount + 12, 32'h0000_0005);
    expect_count_exact(3, 0, "ERR_COUNT of fills after a write:");
    expect_count_exact(4, 5, "ERR_COUNT of writes after the fill count was cleared:");
    clear_errors();
    finish_checks();
  endtask
endclass

// Error responses faster than the registers take them: RREADY or BREADY drops, no error is
// lost, and every other read returns the model's data
class hyd_test_gaps_mem_error_queue extends hyd_test_gaps_base;
  localparam int unsigned FillsPerSlice = 24;
  localparam int unsigned WritesPerSlice = 16;

  int unsigned failing;
  addr_t fills[$];
  addr_t writes[$];

  function new(hyd_env e);
    super.new(e);
  endfunction

  function longint ready_low();
    longint n;
    n = 0;
    foreach (env.mem[m]) n += env.mem[m].r_ready_low + env.mem[m].b_ready_low;
    return n;
  endfunction

  task hold_until(int unsigned reads, int unsigned bs, int unsigned limit);
    longint start;
    start = tb_cycle;
    forever begin
      bit all_in;
      all_in = 1;
      foreach (env.mem[m]) begin
        if (env.mem[m].reads.size() < reads || env.mem[m].bs.size() < bs) all_in = 0;
      end
      if (all_in || tb_cycle - start > limit) break;
      env.wait_cycles(1);
    end
  endtask

  // Reads of every slice; every third fill succeeds unless all fail
  task push_fills(int unsigned set_base, int unsigned tag, bit all_fail, ref hyd_axi_txn list[$]);
    for (int unsigned k = 0; k < FillsPerSlice; k++) begin
      for (int unsigned s = 0; s < NumSlices; s++) begin
        addr_t a;
        hyd_axi_txn r;
        a = addr_of(s, set_base + k, tag);
        if (all_fail || k % 3 != 2) begin
          env.dram.inject_read_error(line_of(a), (k % 2) ? RespDecerr : RespSlverr, 1);
          r = rd_line((k + s) % NumReq, a, 0, 1, 0);
          r.expect_slverr = 1;
          failing++;
        end else begin
          r = rd_line((k + s) % NumReq, a);
        end
        fills.push_back(a);
        list.push_back(r);
      end
    end
  endtask

  task release_all();
    foreach (env.mem[m]) begin
      env.mem[m].r_valid_percent = 100;
      env.mem[m].b_valid_percent = 100;
    end
  endtask

  task body();
    hyd_axi_txn list[$];
    addr_t batch[$];
    longint start;
    env.set_latency(20);
    wait_ready();
    start_monitors();
    clear_errors();

    // Fill errors alone: R is held until the reads are queued, then streams
    push_fills(760, 15, 0, list);
    foreach (env.mem[m]) env.mem[m].r_valid_percent = 0;
    hold_until(FillsPerSlice * SlicesPerMem, 0, 1500);
    release_all();
    wait_all(list);
    quiesce();
    tb_info($sformatf("%0d cycles with RREADY or BREADY low after the fill errors", ready_low()));
    expect_count_exact(3, failing, "ERR_COUNT of fills:");
    foreach (fills[i]) env.dram.read_err.delete(line_of(fills[i]));

    // Then fill and write-back errors together: a CLEAN whose write-backs all fail and
    // reads whose fills all fail, both held at the memory and released in one cycle
    for (int unsigned k = 0; k < WritesPerSlice; k++)
      for (int unsigned s = 0; s < NumSlices; s++) batch.push_back(addr_of(s, 800 + k, 15));
    write_lines(batch);
    quiesce();
    foreach (batch[i]) begin
      env.dram.write_err[line_of(batch[i])] = RespSlverr;
      writes.push_back(batch[i]);
    end
    list.delete();
    foreach (env.mem[m]) begin
      env.mem[m].r_valid_percent = 0;
      env.mem[m].b_valid_percent = 0;
    end
    maint_start(OpClean, ScopeAllLines, 0, start);
    push_fills(860, 16, 1, list);
    hold_until(FillsPerSlice * SlicesPerMem, WritesPerSlice * SlicesPerMem, 3000);
    release_all();
    wait_all(list);
    wait_maint_done();
    pm.maint_done(OpClean, ScopeAllLines, 0, 0, 0);
    quiesce();
    foreach (writes[i]) env.dram.write_err.delete(line_of(writes[i]));
    foreach (fills[i]) env.dram.read_err.delete(line_of(fills[i]));
    expect_count_exact(4, writes.size(), "ERR_COUNT of writes:");
    expect_count_exact(3, failing, "ERR_COUNT of fills:");
    expect_reg(OffErrStatus, 32'h18, 32'h1f, "ERR_STATUS:");
    tb_measure("gaps_ready_low_cycles", ready_low(), "cycles");
    if (ready_low() == 0) tb_error("RREADY and BREADY never dropped, so no error queue filled");

    // The cleaned lines keep the requesters' bytes, and the failed fills now succeed
    list.delete();
    foreach (writes[i]) list.push_back(rd_line(i % NumReq, writes[i]));
    foreach (fills[i]) list.push_back(rd_line(i % NumReq, fills[i]));
    wait_all(list);
    clear_errors();
    finish_checks();
  endtask
endclass

// Errors that reach the log in one cycle: slices in index order, and within a slice the tag
// check of bank 0, the data check of bank 0, the tag check of bank 1, the data check of bank 1
class hyd_test_gaps_log_order extends hyd_test_gaps_base;
  localparam int Earliest = -4;
  localparam int Latest = 8;

  addr_t data_line[MaxSlices][2];
  int unsigned fresh;

  function new(hyd_env e);
    super.new(e);
  endfunction

  // A clean line whose stored tag has one bit flipped
  task tag_line(int unsigned slice, int unsigned bank, output addr_t a);
    hyd_axi_txn r;
    a = bank_line(slice, bank, 300 + fresh % 100, 40 + fresh / 100);
    fresh++;
    wr(OffErrInject, 32'h10 | slice);
    r = rd_line(0, a, 0, 1, 0);
    env.wait_txn(r);
    quiesce();
  endtask

  // Reads first, then second offset cycles later (earlier when negative), and returns the
  // log; reached is low when the AR handshakes were not offset cycles apart
  task race(addr_t first, int first_port, addr_t second, int second_port, int offset,
            output bit [31:0] info, output bit reached);
    hyd_axi_txn a;
    hyd_axi_txn b;
    clear_errors();
    quiesce();
    step_to_push();
    if (offset >= 0) begin
      a = rd_line(first_port, first, 0, 1, 0);
      if (offset > 0) step_to_push(offset);
      b = rd_line(second_port, second, 0, 1, 0);
    end else begin
      b = rd_line(second_port, second, 0, 1, 0);
      step_to_push(-offset);
      a = rd_line(first_port, first, 0, 1, 0);
    end
    a.allow_slverr = 1;
    b.allow_slverr = 1;
    env.wait_txn(a);
    env.wait_txn(b);
    quiesce();
    reached = (b.t_ax - a.t_ax == offset);
    if (!reached)
      tb_info($sformatf("AR handshakes %0d cycles apart, %0d wanted", b.t_ax - a.t_ax, offset));
    rd(OffErrLogInfo, info);
  endtask

  function bit names(bit [31:0] info, int unsigned kind, addr_t a);
    return info[0] && info[6:4] == kind && info[9:8] == slice_of(a) && info[25:16] == set_of(a);
  endfunction

  // Two data errors read in one cycle: the first in the order is logged
  task same_cycle_data(addr_t winner, addr_t loser, string what);
    for (int swap = 0; swap < 2; swap++) begin
      bit [31:0] info;
      bit reached;
      if (swap == 0) race(winner, 0, loser, 1, 0, info, reached);
      else race(loser, 0, winner, 1, 0, info, reached);
      if (!reached) tb_error($sformatf("%s: the two reads did not start in one cycle", what));
      else if (!names(info, ErrKindCorrected, winner))
        tb_error($sformatf(
                 "%s: ERR_LOG_INFO %08h, expected slice %0d set %0d",
                 what,
                 info,
                 slice_of(
                     winner
                 ),
                 set_of(
                     winner
                 )
                 ));
      expect_count_exact(0, 2, {what, ": ERR_COUNT of corrected errors:"});
    end
  endtask

  // Largest offset of the tag error's read behind the data error's read at which the tag
  // error is still logged
  task tag_switch(int unsigned slice, int unsigned tag_bank, output int last_tag_win);
    last_tag_win = Earliest - 1;
    for (int offset = Earliest; offset <= Latest; offset++) begin
      addr_t t;
      bit [31:0] info;
      bit reached;
      tag_line(slice, tag_bank, t);
      race(data_line[slice][1-tag_bank], 0, t, 1 % NumReq, offset, info, reached);
      if (!reached) tb_error($sformatf("tag bank %0d offset %0d not reached", tag_bank, offset));
      expect_count_exact(0, 1, $sformatf("tag bank %0d offset %0d: ERR_COUNT 0:", tag_bank, offset
                         ));
      expect_count_exact(2, 1, $sformatf("tag bank %0d offset %0d: ERR_COUNT 2:", tag_bank, offset
                         ));
      if (info[6:4] == ErrKindTagParity) begin
        if (last_tag_win != offset - 1 && offset != Earliest)
          tb_error($sformatf(
                   "tag bank %0d: the tag error wins again at offset %0d", tag_bank, offset));
        last_tag_win = offset;
      end else if (!names(info, ErrKindCorrected, data_line[slice][1-tag_bank])) begin
        tb_error($sformatf("tag bank %0d offset %0d: ERR_LOG_INFO %08h", tag_bank, offset, info));
      end
    end
    tb_info($sformatf("tag error in bank %0d logged up to offset %0d", tag_bank, last_tag_win));
  endtask

  task body();
    int switch_bank0;
    int switch_bank1;
    env.set_latency(40);
    wait_ready();
    start_monitors();

    // One corrected word in a line of each bank of each slice
    for (int unsigned s = 0; s < NumSlices; s++) begin
      for (int unsigned b = 0; b < 2; b++) begin
        hyd_axi_txn w;
        data_line[s][b] = bank_line(s, b, 100 + s, 30);
        wr(OffErrInject, s);
        w = wr_line(0, data_line[s][b]);
        env.wait_txn(w);
        quiesce();
      end
    end

    // Slices in index order, banks in index order
    for (int unsigned s = 1; s < NumSlices; s++)
      same_cycle_data(data_line[0][1], data_line[s][0], $sformatf("slice 0 and slice %0d", s));
    if (NumSlices > 2) same_cycle_data(data_line[1][0], data_line[3][0], "slice 1 and slice 3");
    for (int unsigned s = 0; s < NumSlices; s++)
      same_cycle_data(data_line[s][0], data_line[s][1], $sformatf("banks of slice %0d", s));

    // A tag error of bank 0 goes before a data error of bank 1 in the same cycle, and one of
    // bank 1 after a data error of bank 0, so the tag error holds the log one offset longer
    tag_switch(NumSlices - 1, 0, switch_bank0);
    tag_switch(NumSlices - 1, 1, switch_bank1);
    if (switch_bank0 < Earliest || switch_bank0 >= Latest)
      tb_error($sformatf(
               "tag error of bank 0: switch at %0d is outside the offsets tried", switch_bank0));
    else if (switch_bank0 != switch_bank1 + 1)
      tb_error($sformatf(
               "tag error logged up to offset %0d in bank 0 and %0d in bank 1, expected one apart",
               switch_bank0,
               switch_bank1
               ));
    clear_errors();
    finish_checks();
  endtask
endclass

// A partition at its dirty cap whose watermark share is above its cap share is not cleaned,
// and its writes that would dirty a line are written through
class hyd_test_gaps_cap_below_wm extends hyd_test_gaps_base;
  localparam int unsigned Part = 3;
  localparam int unsigned CapShare = 4;
  localparam int unsigned WmShare = 8;

  function new(hyd_env e);
    super.new(e);
  endfunction

  task body();
    addr_t dirty[$];
    addr_t more[$];
    hyd_axi_txn list[$];
    longint writes_before;
    env.set_latency(40);
    wait_ready();
    start_monitors();
    set_part(Part, 16'hffff, 0, CapShare << SliceShift, WmShare << SliceShift);

    for (int unsigned k = 0; k < CapShare; k++)
      for (int unsigned s = 0; s < NumSlices; s++) dirty.push_back(addr_of(s, 820 + k, 17));
    write_lines(dirty, part_user(Part));
    quiesce();
    expect_counts("at the cap", Part, dirty.size(), dirty.size());

    // Left alone at the cap, nothing is cleaned
    writes_before = memory_writes();
    env.wait_cycles(3000);
    if (memory_writes() != writes_before)
      tb_error(
          $sformatf(
          "%0d memory writes while the partition sat at its cap", memory_writes() - writes_before));
    expect_counts("after waiting at the cap", Part, dirty.size(), dirty.size());
    foreach (dirty[i])
      if (memory_matches(line_of(dirty[i])))
        tb_error($sformatf("dirty line %010h was written to memory", dirty[i]));

    // Write misses and write hits on clean lines are written through
    for (int unsigned k = 0; k < 3; k++)
      for (int unsigned s = 0; s < NumSlices; s++) more.push_back(addr_of(s, 840 + k, 17));
    writes_before = memory_writes();
    write_lines(more, part_user(Part));
    quiesce();
    if (memory_writes() - writes_before != more.size())
      tb_error($sformatf(
               "%0d memory writes for %0d written-through lines",
               memory_writes() - writes_before,
               more.size()
               ));
    foreach (more[i]) list.push_back(wr_bytes(i % NumReq, more[i] + 40, 8, part_user(Part)));
    wait_all(list);
    quiesce();
    if (memory_writes() - writes_before != 2 * more.size())
      tb_error($sformatf(
               "%0d memory writes after %0d write hits on clean lines",
               memory_writes() - writes_before,
               more.size()
               ));
    foreach (more[i])
      if (!memory_matches(line_of(more[i])))
        tb_error($sformatf("written-through line %010h is not in memory", more[i]));
    expect_counts("after writing through", Part, dirty.size() + more.size(), dirty.size());
    foreach (dirty[i])
      if (memory_matches(line_of(dirty[i])))
        tb_error($sformatf("dirty line %010h was cleaned", dirty[i]));

    // A maintenance clean lets writes dirty lines again
    maint(OpClean, ScopePartition, Part);
    quiesce();
    expect_counts("after CLEAN", Part, dirty.size() + more.size(), 0);
    write_lines(more, part_user(Part));
    quiesce();
    check_caps("after CLEAN and new writes", 1, Part + 1);
    list.delete();
    foreach (dirty[i]) list.push_back(rd_line(i % NumReq, dirty[i], part_user(Part)));
    foreach (more[i]) list.push_back(rd_line(i % NumReq, more[i], part_user(Part)));
    wait_all(list);
    finish_checks();
  endtask
endclass

// A fill held behind the B of a write of its line lets later fills of other lines go first
class hyd_test_gaps_fill_after_b extends hyd_test_gaps_base;
  function new(hyd_env e);
    super.new(e);
  endfunction

  function bit write_held(int m, addr_t a);
    foreach (env.mem[m].bs[i]) if (env.mem[m].bs[i].line == line_of(a)) return 1;
    return 0;
  endfunction

  task body();
    addr_t x;
    addr_t others[$];
    hyd_axi_txn w;
    hyd_axi_txn held;
    hyd_axi_txn list[$];
    longint start;
    longint release_cycle;
    int m;
    env.set_latency(30);
    wait_ready();
    start_monitors();

    for (int round = 0; round < NumSlices; round++) begin
      x = addr_of(round, 900, 19);
      others.delete();
      list.delete();
      for (int unsigned k = 0; k < 4; k++) others.push_back(addr_of(round, 901 + k, 19));
      m = round / SlicesPerMem;
      w = wr_line(0, x);
      env.wait_txn(w);
      quiesce();

      // Reads of its set evict x, and the B of its write-back is held at the memory
      env.mem[m].b_valid_percent = 0;
      evict_set_lines(round, 900, 200 + 100 * round);
      pm.forget(line_of(x));
      if (!write_held(m, x)) tb_error($sformatf("round %0d: %010h was not written back", round, x));
      env.wait_cycles(4);

      held = rd_line(1 % NumReq, x);
      env.wait_cycles(2);
      foreach (others[i])
      list.push_back(burst(0, i % NumReq, others[i], BurstIncr, 5, 1, 8'h60 + i));
      start = tb_cycle;
      while (tb_cycle - start < 600) begin
        bit done;
        done = 1;
        foreach (list[i]) if (list[i].t_last_r < 0) done = 0;
        if (done) break;
        env.wait_cycles(1);
      end
      foreach (list[i]) begin
        if (list[i].t_last_r < 0)
          tb_error($sformatf(
                   "round %0d: fill of %010h did not pass the fill held behind the B of %010h",
                   round,
                   others[i],
                   x
                   ));
      end
      if (held.t_first_r >= 0 || env.dram.line_was_fetched(line_of(x), held.t_ax))
        tb_error($sformatf("round %0d: %010h was fetched while its write awaited B", round, x));

      release_cycle = tb_cycle;
      env.mem[m].b_valid_percent = 100;
      env.wait_txn(held);
      if (!env.dram.line_was_fetched(line_of(x), release_cycle))
        tb_error($sformatf("round %0d: %010h was not fetched after its B", round, x));
      wait_all(list);
      quiesce();
    end
    finish_checks();
  endtask
endclass

// FIXED bursts of the longest legal length, 16 beats: one line piece each, performed beat by
// beat, and other IDs pass only at piece boundaries
class hyd_test_gaps_fixed_max extends hyd_test_gaps_base;
  localparam int unsigned FixedLen = 15;

  function new(hyd_env e);
    super.new(e);
  endfunction

  // The other burst's beats lie wholly before or after the FIXED burst's beats
  function void expect_apart(hyd_axi_txn fixed, hyd_axi_txn other, string what);
    if (other.t_first_r > fixed.t_first_r && other.t_first_r < fixed.t_last_r)
      tb_error($sformatf("%s: beats of id %0h inside the FIXED burst", what, other.id));
  endfunction

  task body();
    addr_t a;
    addr_t split;
    addr_t hot[4];
    addr_t cold[3];
    hyd_axi_txn f;
    hyd_axi_txn g;
    hyd_axi_txn list[$];
    env.set_latency(300);
    wait_ready();
    start_monitors();
    a = addr_of(0, 950, 21);
    for (int k = 0; k < 4; k++) hot[k] = addr_of((k + 1) % NumSlices, 951 + k, 21);
    for (int k = 0; k < 3; k++) cold[k] = addr_of(k % NumSlices, 960 + k, 21);
    split = 40'h30_0000_0100;
    foreach (hot[k]) list.push_back(rd_line(k % NumReq, hot[k]));
    list.push_back(rd_line(1 % NumReq, split));
    list.push_back(rd_line(0, a));
    wait_all(list);
    quiesce();

    // Writes in beat order, full and narrow, aligned and not
    f = burst(1, 0, a, BurstFixed, 5, FixedLen, 8'h10);
    env.wait_txn(f);
    f = burst(1, 1 % NumReq, a + 12, BurstFixed, 2, FixedLen, 8'h11);
    env.wait_txn(f);
    f = burst(1, 2 % NumReq, a + 35, BurstFixed, 3, FixedLen, 8'h12);
    env.wait_txn(f);
    quiesce();
    list.delete();
    list.push_back(burst(0, 0, a, BurstFixed, 5, FixedLen, 8'h13));
    list.push_back(burst(0, 1 % NumReq, a + 12, BurstFixed, 2, FixedLen, 8'h14));
    list.push_back(burst(0, 2 % NumReq, a + 37, BurstFixed, 0, FixedLen, 8'h15));
    wait_all(list);
    quiesce();

    // A FIXED hit passes a burst of another ID between that burst's pieces: the burst's
    // first line hits and its second misses
    step_to_push();
    g = burst(0, 0, split, BurstIncr, 5, 3, 8'h20);
    f = burst(0, 0, hot[1], BurstFixed, 5, FixedLen, 8'h21);
    env.wait_txn(f);
    env.wait_txn(g);
    expect_apart(f, g, "hit behind a two-line burst");
    if (g.rbeat_cycle.size() == 4 && f.t_last_r > g.rbeat_cycle[2])
      tb_error($sformatf(
               "FIXED hit of id 21 ended in cycle %0d, after the missing line of id 20 (%0d)",
               f.t_last_r,
               g.rbeat_cycle[2]
               ));
    quiesce();

    // Another ID's hit does not wait for a FIXED miss
    step_to_push();
    f = burst(0, 0, cold[0], BurstFixed, 5, FixedLen, 8'h30);
    g = burst(0, 0, hot[2], BurstIncr, 5, 1, 8'h31);
    env.wait_txn(f);
    env.wait_txn(g);
    if (g.t_last_r > f.t_first_r)
      tb_error($sformatf(
               "hit of id 31 ended in cycle %0d, after the FIXED miss began in %0d",
               g.t_last_r,
               f.t_first_r
               ));
    quiesce();

    // The same ID keeps AR order behind a FIXED miss
    step_to_push();
    f = burst(0, 0, cold[1], BurstFixed, 4, FixedLen, 8'h40);
    g = burst(0, 0, hot[3], BurstIncr, 5, 1, 8'h40);
    env.wait_txn(f);
    env.wait_txn(g);
    if (g.t_first_r <= f.t_last_r)
      tb_error("a read of id 40 returned before the older FIXED read of id 40 ended");
    quiesce();

    // FIXED and INCR hits started together never split each other
    step_to_push();
    f = burst(0, 0, hot[1], BurstFixed, 5, FixedLen, 8'h50);
    g = burst(0, 0, hot[2], BurstIncr, 5, 1, 8'h51);
    env.wait_txn(f);
    env.wait_txn(g);
    expect_apart(f, g, "two hits started together");
    finish_checks();
  endtask
endclass

function automatic hyd_test_base create_gaps_test(string name, hyd_env env);
  hyd_test_gaps_inject_traffic inject_traffic;
  hyd_test_gaps_inject_partial inject_partial;
  hyd_test_gaps_counter_exact counter_exact;
  hyd_test_gaps_mem_error_queue mem_error_queue;
  hyd_test_gaps_log_order log_order;
  hyd_test_gaps_cap_below_wm cap_below_wm;
  hyd_test_gaps_fill_after_b fill_after_b;
  hyd_test_gaps_fixed_max fixed_max;
  case (name)
    "gaps_inject_traffic": begin
      inject_traffic = new(env);
      return inject_traffic;
    end
    "gaps_inject_partial": begin
      inject_partial = new(env);
      return inject_partial;
    end
    "gaps_counter_exact": begin
      counter_exact = new(env);
      return counter_exact;
    end
    "gaps_mem_error_queue": begin
      mem_error_queue = new(env);
      return mem_error_queue;
    end
    "gaps_log_order": begin
      log_order = new(env);
      return log_order;
    end
    "gaps_cap_below_wm": begin
      cap_below_wm = new(env);
      return cap_below_wm;
    end
    "gaps_fill_after_b": begin
      fill_after_b = new(env);
      return fill_after_b;
    end
    "gaps_fixed_max": begin
      fixed_max = new(env);
      return fixed_max;
    end
    default: return create_feature_test(name, env);
  endcase
endfunction
