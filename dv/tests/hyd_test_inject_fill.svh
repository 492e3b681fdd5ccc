// A tag injection flips one bit whatever DOUBLE holds, and fills held behind many write-back
// B's let the fills of other lines go first

// "Parity cannot see two flipped tag bits, so a tag injection uses one bit." ERR_INJECT is
// armed with TAG and DOUBLE for each slice in turn (and once with DOUBLE low as a control),
// and a full-line write miss to a line X of that slice then writes the tag. The read of X
// must see the parity error: SLVERR, ERR_COUNT 2 of one, TAG_PARITY in ERR_STATUS and
// IRQ_STATUS, the log entry and irq_o. The way is invalidated, so the line whose tag differs
// from X's in the two lowest bits, in the same slice and set, which nothing wrote, must miss
// and return memory's bytes. Two flipped bits would instead leave X missing with OKAY and
// give X's bytes to that other line.
class hyd_test_tag_inject_single_bit extends hyd_test_gaps_base;
  // Lowest tag bit of the hashed address: above the line offset, the slice and the set
  localparam int unsigned TagLsb = LineOffsetWidth + $clog2(NumSlices) + $clog2(Cfg.SetsPerSlice);
  localparam longint unsigned Tag = 64'h2c4;

  int unsigned failed_rounds;

  function new(hyd_env e);
    super.new(e);
  endfunction

  task one_round(int unsigned s, bit dbl, int unsigned set);
    hyd_axi_txn w;
    hyd_axi_txn r;
    addr_t x;
    addr_t y;
    bit [31:0] inject;
    bit [31:0] tag_count;
    int unsigned slverr_beats;
    int unsigned errors_before;
    bit other_hit;
    line_data_t written;
    line_data_t want;
    line_data_t seen;
    string what;
    what = $sformatf("slice %0d DOUBLE %0d", s, dbl);
    errors_before = tb_errors;
    x = addr_of(s, set, Tag);
    y = x ^ (addr_t'(3) << TagLsb);
    if (y != addr_of(s, set, Tag ^ 3) || slice_of(y) != s || set_of(y) != set) begin
      tb_error($sformatf("%s: %010h is not in slice %0d set %0d with X's tag xor 3", what, y, s,
                         set));
    end

    // Errors, counters and the interrupt cleared as the register map allows
    clear_errors();
    expect_count_exact(2, 0, {what, ": ERR_COUNT 2 after clearing:"});
    expect_reg(OffErrStatus, 0, 32'h1f, {what, ": ERR_STATUS after clearing:"});
    expect_irq(0, {what, " after the errors were cleared"});

    // Armed, then a full-line write miss to X allocates and writes the tag
    inject = (32'(dbl) << 8) | 32'h10 | 32'(s);
    wr(OffErrInject, inject);
    w = wr_line(0, x);
    env.wait_txn(w);
    written = merge_write('0, w);
    quiesce();

    // The read of X sees the parity error: the scoreboard expects SLVERR on every beat
    r = rd_line(1 % NumReq, x);
    r.expect_slverr = 1;
    env.wait_txn(r);
    quiesce();
    slverr_beats = 0;
    foreach (r.rresp_seen[i]) if (r.rresp_seen[i] == RespSlverr) slverr_beats++;
    if (slverr_beats != r.beats())
      tb_info($sformatf(
              "%s: read of %010h answered SLVERR on %0d of %0d beats after ERR_INJECT %03h",
              what,
              x,
              slverr_beats,
              r.beats(),
              inject
              ));

    // The way is invalidated and its dirty bytes are lost, so X is memory's line from now on
    resync_line(line_of(x));

    // One tag parity event, nothing else counted, status, log and interrupt
    rd(OffErrCount + 8, tag_count);
    if (tag_count != 1)
      tb_error($sformatf("%s: ERR_COUNT 2 (tag parity) reads %0d, expected 1", what, tag_count));
    for (int n = 0; n < 5; n++) begin
      if (n == 2) continue;
      expect_count_exact(n, 0, $sformatf("%s: ERR_COUNT %0d:", what, n));
    end
    expect_reg(OffErrStatus, 32'h4, 32'h1f, {what, ": ERR_STATUS:"});
    expect_reg(OffIrqStatus, 32'h400, 32'h1f07, {what, ": IRQ_STATUS:"});
    expect_log(ErrKindTagParity, s, x, 1);
    expect_irq(1, {what, " after a tag parity error, whose interrupt is enabled at reset"});

    // The line one tag apart in its two lowest bits was never written: it misses and returns
    // the model's (memory's) line, checked here in one piece so that a hit on X's way reads as
    // one error
    r = rd_line(2 % NumReq, y);
    r.skip_data_check = 1;
    env.wait_txn(r);
    other_hit = was_hit(r);
    if (other_hit)
      tb_error($sformatf("%s: %010h, never written, hit instead of missing", what, y));
    want = line_image(y);
    seen = {r.rdata_seen[1], r.rdata_seen[0]};
    // The scoreboard checks the response; the data only means something with OKAY
    if (r.rresp_seen[0] == RespOkay && r.rresp_seen[1] == RespOkay && seen != want) begin
      if (seen == written)
        tb_error($sformatf("%s: read of %010h returned the line written to %010h", what, y, x));
      else tb_error($sformatf("%s: read of %010h is not the model's line", what, y));
    end

    // X itself is read from memory again, with memory's bytes
    r = rd_line(3 % NumReq, x);
    env.wait_txn(r);
    if (was_hit(r))
      tb_error($sformatf(
               "%s: %010h hit on its next read, but a tag parity error invalidates the way", what, x
               ));
    quiesce();

    tb_measure($sformatf("tag_inject_slice%0d_double%0d_x_slverr_beats", s, dbl),
               real'(slverr_beats), "beats");
    tb_measure($sformatf("tag_inject_slice%0d_double%0d_tag_parity_count", s, dbl),
               real'(tag_count), "events");
    tb_measure($sformatf("tag_inject_slice%0d_double%0d_other_line_hits", s, dbl),
               real'(other_hit), "reads");
    if (tb_errors != errors_before) failed_rounds++;
  endtask

  task body();
    // A faulty design fails several checks in every round, and every round is still reported
    tb_max_errors = 200;
    env.set_latency(40);
    wait_ready();
    start_monitors();
    for (int unsigned s = 0; s < NumSlices; s++) one_round(s, 1, 600 + 8 * s);
    one_round(0, 0, 700);
    tb_measure("tag_inject_rounds_failed", real'(failed_rounds), "rounds");
    clear_errors();
    finish_checks();
  endtask
endclass

// "Otherwise the fill read follows the B of the youngest write of the line, and a fill that
// waits for a B lets later fills of other lines go first", and on the edge build "A fill held
// for a B is issued as soon as that B returns". Partition 1 may use way 0 only and partition 0
// every other way. k lines V1..Vk of one slice, each in a set of its own, are made dirty in
// way 0 by 8-byte writes of partition 1, and full-line writes of partition 1 to a second line
// of each set then evict them. Memory answers writes 600 to 700 cycles after the last W beat
// and reads after 20 cycles. 60 cycles after the last B, a read of every Vi misses and its
// fill has to wait for the write-back's B, and 20 cycles after those reads untagged reads of
// four other lines of the slice come from another port. Each of the four fills must reach the
// memory's AR within OtherBound cycles of its AR handshake at the requester port, as on an idle
// cache (measured first, 11 to 12 cycles), and each held fill must reach the memory's AR
// within HeldBound cycles of the B of its line's write-back.
class hyd_test_fills_behind_many_writebacks extends hyd_test_gaps_base;
  localparam int unsigned ReadLatency = 20;
  localparam int unsigned WriteLatency = 600;
  localparam int unsigned WriteJitter = 100;
  localparam int unsigned Others = 4;
  localparam int unsigned OtherBound = 40;
  localparam int unsigned HeldBound = 40;
  localparam longint unsigned VTag = 64'h51;
  localparam longint unsigned WTag = 64'h52;
  localparam longint unsigned OTag = 64'h53;

  longint other_max;
  longint held_max;
  int unsigned other_over;
  int unsigned held_over;

  function new(hyd_env e);
    super.new(e);
  endfunction

  function longint fill_ar(addr_t a);
    return env.dram.last_ar.exists(line_of(a)) ? env.dram.last_ar[line_of(a)] : -1;
  endfunction

  task one_round(int unsigned round, int unsigned k, int unsigned slice);
    addr_t v[$];
    addr_t w[$];
    addr_t o[$];
    addr_t idle_line;
    hyd_axi_txn list[$];
    hyd_axi_txn v_rd[$];
    hyd_axi_txn o_rd[$];
    hyd_axi_txn idle;
    int unsigned set_base;
    longint idle_issue;
    longint round_other_max;
    longint round_held_max;
    string what;
    what = $sformatf("k %0d slice %0d", k, slice);
    set_base = 64 + 32 * round;
    for (int unsigned i = 0; i < k; i++) begin
      v.push_back(addr_of(slice, set_base + i, VTag));
      w.push_back(addr_of(slice, set_base + i, WTag));
    end
    for (int unsigned j = 0; j < Others; j++) o.push_back(addr_of(slice, set_base + 12 + j, OTag));
    idle_line = addr_of(slice, set_base + 20, OTag);

    // The idle case: one read miss with nothing waiting
    idle = burst(0, 1 % NumReq, idle_line, BurstIncr, 5, 1, 8'h5f);
    env.wait_txn(idle);
    quiesce();
    idle_issue = fill_ar(idle_line) - idle.t_ax;
    tb_measure($sformatf("fills_k%0d_idle_fill_issue", k), real'(idle_issue), "cycles");

    // 1. Vi dirty in way 0, tagged partition 1, and every fill of theirs done
    foreach (v[i]) list.push_back(wr_bytes(i % NumReq, v[i], 8, part_user(1)));
    wait_all(list);
    quiesce();

    // 2. A full-line write of partition 1 to a second line of each set evicts Vi
    foreach (v[i]) watch_line_b(line_of(v[i]));
    list.delete();
    foreach (w[i]) list.push_back(wr_line(i % NumReq, w[i], part_user(1)));
    wait_all(list);
    foreach (v[i]) pm.forget(line_of(v[i]));

    // 3. 60 cycles later a read of every Vi; each write-back must be out on the memory port
    // awaiting its B, so the fill can only follow that B
    env.wait_cycles(60);
    foreach (v[i]) begin
      line_t l;
      l = line_of(v[i]);
      if (!(env.dram.writes_pending.exists(l) && env.dram.writes_pending[l] > 0))
        tb_error($sformatf("%s: write-back of %010h is not awaiting its B at the memory", what,
                           v[i]));
    end
    foreach (v[i]) v_rd.push_back(burst(0, 0, v[i], BurstIncr, 5, 1, 8'h70 + i));
    foreach (v_rd[i]) while (v_rd[i].t_ax < 0) env.wait_cycles(1);

    // 4. 20 cycles later, untagged reads of four other lines from another port
    env.wait_cycles(20);
    foreach (o[j]) o_rd.push_back(burst(0, 1 % NumReq, o[j], BurstIncr, 5, 1, 8'h60 + j));
    wait_all(o_rd);
    wait_all(v_rd);
    quiesce();

    // Fills of the other lines: from the requester AR handshake to the memory AR
    round_other_max = 0;
    foreach (o_rd[j]) begin
      longint ar;
      longint d;
      ar = fill_ar(o[j]);
      if (ar < o_rd[j].t_ax) begin
        tb_error($sformatf("%s: %010h was not fetched after its read", what, o[j]));
        continue;
      end
      d = ar - o_rd[j].t_ax;
      if (d > round_other_max) round_other_max = d;
      if (d > OtherBound) begin
        other_over++;
        tb_error($sformatf(
                 "%s: fill of %010h reached memory %0d cycles after its AR, bound %0d (idle %0d), behind %0d fills held for B's",
                 what,
                 o[j],
                 d,
                 OtherBound,
                 idle_issue,
                 k
                 ));
      end
    end

    // Held fills: from the B of the line's write-back to the memory AR
    round_held_max = 0;
    foreach (v_rd[i]) begin
      line_t l;
      longint b;
      longint ar;
      longint d;
      l = line_of(v[i]);
      b = watch_b_cycle[l];
      ar = fill_ar(v[i]);
      if (b < 0) begin
        tb_error($sformatf("%s: no B seen for the write-back of %010h", what, v[i]));
        continue;
      end
      if (b <= v_rd[i].t_ax)
        tb_error($sformatf("%s: the B of %010h came before its read, so its fill was not held",
                           what, v[i]));
      if (ar < v_rd[i].t_ax) begin
        tb_error($sformatf("%s: %010h was not fetched after its read", what, v[i]));
        continue;
      end
      d = ar - b;
      if (d > round_held_max) round_held_max = d;
      if (d > HeldBound) begin
        string msg;
        held_over++;
        msg = $sformatf(
            "%s: fill of %010h reached memory %0d cycles after the B of its write-back, bound %0d",
            what,
            v[i],
            d,
            HeldBound
        );
        // The edge build's text sets the bound ("issued as soon as that B returns"); the array
        // build's only orders the fill after the B, so there the bound is a target
        if (NumMem == 1) tb_error(msg);
        else tb_miss(msg);
      end
    end
    tb_measure($sformatf("fills_k%0d_other_fill_issue_max", k), real'(round_other_max), "cycles");
    tb_measure($sformatf("fills_k%0d_held_fill_after_b_max", k), real'(round_held_max), "cycles");
    if (round_other_max > other_max) other_max = round_other_max;
    if (round_held_max > held_max) held_max = round_held_max;
  endtask

  task body();
    int unsigned ks[$];
    ks = {5, 6, 7, 8, 10};
    tb_max_errors = 200;
    env.set_latency(ReadLatency);
    foreach (env.mem[m]) begin
      env.mem[m].write_latency = WriteLatency;
      env.mem[m].write_latency_jitter = WriteJitter;
    end
    wait_ready();
    start_monitors();
    set_part(1, 16'h0001);
    set_part(0, 16'hfffe);
    foreach (ks[r]) one_round(r, ks[r], r % NumSlices);
    tb_measure("fills_other_fill_issue_max", real'(other_max), "cycles");
    tb_measure("fills_other_fill_issue_bound", real'(OtherBound), "cycles");
    tb_measure("fills_other_fills_over_bound", real'(other_over), "fills");
    tb_measure("fills_held_fill_after_b_max", real'(held_max), "cycles");
    tb_measure("fills_held_fill_after_b_bound", real'(HeldBound), "cycles");
    tb_measure("fills_held_fills_over_bound", real'(held_over), "fills");
    finish_checks();
  endtask
endclass
