// Round-robin service: R turns by ARID, array reservations, reads past writes, caps

class hyd_test_rr_base extends hyd_test_hitpath_base;
  bit poll_on;
  bit poll_busy;
  int unsigned poll_reads;
  int unsigned poll_max;

  function new(hyd_env e);
    super.new(e);
  endfunction

  // The bank is set bit 0 and the sub-bank set bit 1 of the hashed set index
  function int unsigned set_in(int unsigned bank, int unsigned sub_bank, int unsigned k);
    return 4 * k + 2 * sub_bank + bank;
  endfunction

  function int unsigned sub_bank_of(addr_t a);
    return (set_of(a) >> 1) % 2;
  endfunction

  // CNT_DIRTY of each partition given, read in turn while polling is on
  task poll_dirty(int unsigned parts[$]);
    bit [31:0] v;
    poll_busy = 1;
    while (poll_on) begin
      foreach (parts[i]) begin
        int unsigned limit;
        limit = pm.share(pm.cap[parts[i]]) << SliceShift;
        rd(OffCntDirty + CntStride * parts[i], v);
        poll_reads++;
        if (v > poll_max) poll_max = v;
        if (v > limit) begin
          tb_error($sformatf(
                   "CNT_DIRTY %0d reads %0d under traffic, the cap %0d allows %0d",
                   parts[i],
                   v,
                   pm.cap[parts[i]],
                   limit
                   ));
        end
      end
    end
    poll_busy = 0;
  endtask

  task start_poll(int unsigned parts[$]);
    poll_on = 1;
    fork
      poll_dirty(parts);
    join_none
    env.wait_cycles(1);
  endtask

  task stop_poll();
    poll_on = 0;
    while (poll_busy) env.wait_cycles(1);
  endtask

  // Reset in the middle of whatever runs, then a read and a write on every port, offered ahead
  // of everything else so that both go in the first cycle the port accepts. Reset empties the
  // cache, so the reads must miss.
  task reset_with_first_access(int unsigned hold);
    hyd_axi_txn first_rd[NumReq];
    hyd_axi_txn first_wr[NumReq];
    hyd_axi_txn check[$];
    tb_info($sformatf("reset with %0d transfers open", env.open_count()));
    fork
      env.reset(hold);
    join_none
    env.wait_cycles(2);
    pm.reset();

    for (int p = 0; p < NumReq; p++) begin
      first_rd[p] = new();
      first_rd[p].make_line(0, fresh_line(p % NumSlices, p % 2));
      first_rd[p].id = 8'h3c;
      env.req[p].push_front(first_rd[p]);
      first_wr[p] = new();
      first_wr[p].make_line(1, fresh_line((p + 1) % NumSlices, (p + 1) % 2));
      first_wr[p].id = 8'h3c;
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
      if (!env.dram.line_was_fetched(first_rd[p].first_line(), first_rd[p].t_ax)) begin
        tb_error($sformatf("port %0d: the first read after reset did not miss", p));
      end
    end
    tb_measure("init_cycles_after_reset", real'(env.req[0].first_accept - env.reset_release),
               "cycles");

    // The first writes read back through the model
    for (int p = 0; p < NumReq; p++) begin
      check.push_back(read_id((p + 1) % NumReq, {first_wr[p].first_line(), 6'b0}, 8'h3d));
    end
    wait_all(check);
  endtask
endclass

// One miss of ARID 2 with 16 same-ID hits behind it, then a hit of ARID 9 timed around the
// miss's return. ARID 9 must not wait for the chain that the miss releases.
class hyd_test_rr1_arid_fairness extends hyd_test_rr_base;
  localparam int unsigned Latency = 150;
  localparam int unsigned ChainHits = 16;
  localparam bit [ReqIdWidth-1:0] ChainId = 8'h02;
  localparam bit [ReqIdWidth-1:0] OtherId = 8'h09;

  // Idle hit 10 cycles, plus one turn of the return link for the miss's slice (1), plus on R one
  // line of the only other ARID with a line ready (2 beats)
  localparam longint Bound = IdleHitLatency + 1 + 2;

  longint worst;
  int unsigned over;
  int unsigned overtaken_max;

  function new(hyd_env e);
    super.new(e);
  endfunction

  task one_case(int unsigned index, int port, int offset, int unsigned shift);
    int unsigned miss_slice;
    int unsigned other_slice;
    addr_t chain_lines[$];
    addr_t miss_line;
    addr_t other_line;
    hyd_axi_txn warm[$];
    hyd_axi_txn chain[$];
    hyd_axi_txn other;
    line_t l;
    longint start;
    longint due;
    int unsigned ahead;
    int unsigned behind;

    // The hit of ARID 9 comes from another slice than the miss
    miss_slice  = index % NumSlices;
    other_slice = (miss_slice + 1 + (index / NumSlices) % (NumSlices - 1)) % NumSlices;
    for (int k = 0; k < ChainHits; k++) begin
      chain_lines.push_back(fresh_line(k % NumSlices, (k / NumSlices) % 2));
      warm.push_back(write_id(k % NumReq, chain_lines[k], 8'(k)));
    end
    other_line = fresh_line(other_slice, index % 2);
    warm.push_back(write_id(port, other_line, 8'h10));
    miss_line = fresh_line(miss_slice, (index + 1) % 2);
    wait_all(warm);

    // Reads ahead of the chain move it to other reorder entries from case to case
    for (int k = 0; k < shift; k++) begin
      warm.push_back(read_id(port, chain_lines[k % ChainHits], 8'h20));
    end
    wait_all(warm);
    env.wait_cycles(20);

    // The miss, then the hits of the same ID
    start = tb_cycle;
    chain.push_back(read_id(port, miss_line, ChainId));
    foreach (chain_lines[k]) chain.push_back(read_id(port, chain_lines[k], ChainId));

    // ARID 9 is placed against the cycle the miss's data is due from memory
    l = line_of(miss_line);
    while (!(env.dram.last_ar.exists(l) && env.dram.last_ar[l] >= start)) env.wait_cycles(1);
    due = env.dram.last_ar[l] + Latency;
    while (tb_cycle < due + offset - 1) env.wait_cycles(1);
    other = read_id(port, other_line, OtherId);
    wait_all(chain);
    env.wait_txn(other);

    if (!env.dram.line_was_fetched(l, chain[0].t_ax)) begin
      tb_error($sformatf("case %0d: the first read of the chain did not miss", index));
    end
    for (int k = 1; k < chain.size(); k++) begin
      if (!was_hit(chain[k])) tb_error($sformatf("case %0d: chain read %0d missed", index, k));
    end
    if (!was_hit(other)) tb_error($sformatf("case %0d: the read of ARID 9 missed", index));

    // Lines of the chain sent while ARID 9 waited, and after it
    ahead  = 0;
    behind = 0;
    foreach (chain[k]) begin
      if (chain[k].t_first_r > other.t_ax + IdleHitLatency && chain[k].t_first_r < other.t_first_r)
        ahead++;
      if (chain[k].t_first_r > other.t_first_r) behind++;
    end
    if (behind > overtaken_max) overtaken_max = behind;
    if (latency(other) > worst) worst = latency(other);
    tb_info($sformatf(
            "case %0d port %0d: ARID 9 AR %0d cycles from the fill's due cycle, first beat after %0d cycles, %0d chain lines sent meanwhile, %0d after it",
            index,
            port,
            other.t_ax - due,
            latency(
                other
            ),
            ahead,
            behind
            ));
    if (latency(other) > Bound) begin
      over++;
      tb_error($sformatf(
               "case %0d port %0d: ARID 9 hit waited %0d cycles, bound %0d; %0d lines of ARID 2 went out on R ahead of it after its idle-hit cycle",
               index,
               port,
               latency(
                   other
               ),
               Bound,
               ahead
               ));
    end
  endtask

  task body();
    int unsigned index;
    env.set_latency(Latency);
    wait_ready();
    index = 0;
    for (int shift = 0; shift < Cfg.RobEntries; shift += 21) begin
      for (int offset = -12; offset <= 28; offset += 2) begin
        one_case(index, index % NumReq, offset, shift);
        index++;
      end
    end
    tb_measure("rr1_other_id_hit_wait_max", real'(worst), "cycles");
    tb_measure("rr1_other_id_hit_wait_bound", real'(Bound), "cycles");
    tb_measure("rr1_chain_lines_after_other_id_max", real'(overtaken_max), "lines");
    tb_measure("rr1_cases_over_bound", real'(over), "cases");
  endtask
endclass

// A fill pass whose victim is dirty, with hits to the same bank and sub-bank from the other
// ports in the cycles around it
class hyd_test_rr2_fill_dirty_victim_hit extends hyd_test_rr_base;
  localparam int unsigned Latency = 80;
  localparam int unsigned HitLines = 6;
  localparam int unsigned Rounds = 6;

  int unsigned next_group[NumSlices][4];
  addr_t touched[$];
  longint worst;
  int unsigned hits_timed;
  int unsigned hits_raced;

  function new(hyd_env e);
    super.new(e);
  endfunction

  // Cycle in which the fill's last beat left the memory model
  function void note_fill(line_t l, ref longint fill_back);
    if (fill_back < 0 && env.dram.reads_pending.exists(l) && env.dram.reads_pending[l] == 0)
      fill_back = tb_cycle;
  endfunction

  task one_case(int unsigned index, int unsigned s, int unsigned bank, int unsigned sub_bank,
                bit write_miss, int offset);
    int unsigned g;
    int unsigned victim_set;
    int miss_port;
    addr_t ways[$];
    addr_t hits[$];
    addr_t miss_line;
    hyd_axi_txn list[$];
    hyd_axi_txn around[$];
    hyd_axi_txn miss;
    line_t l;
    longint start;
    longint due;
    longint fill_back;
    longint first_offer;
    int unsigned back;

    g = next_group[s][2*sub_bank+bank]++;
    victim_set = set_in(bank, sub_bank, 3 * g);
    miss_port = index % NumReq;

    // Every way of the set dirty
    for (int w = 0; w < Cfg.NumWays; w++) begin
      ways.push_back(addr_of(s, victim_set, 100 + w));
      list.push_back(write_id(w % NumReq, ways[w], 8'(w)));
    end

    // Lines of the same bank and sub-bank that will hit, clean ones read in and dirty ones written
    for (int h = 0; h < HitLines; h++) begin
      hits.push_back(addr_of(s, set_in(bank, sub_bank, 3 * g + 1 + h % 2), 200 + h));
      if (h % 2 == 0) list.push_back(read_id(h % NumReq, hits[h], 8'(h)));
      else list.push_back(write_id(h % NumReq, hits[h], 8'(h)));
    end
    wait_all(list);
    list.delete();
    env.wait_cycles(20);

    // The miss; its fill pass must evict a dirty way
    miss_line = addr_of(s, victim_set, 100 + Cfg.NumWays);
    l = line_of(miss_line);
    start = tb_cycle;
    if (write_miss) miss = partial_id(miss_port, miss_line + 16, 16, 8'h20);
    else miss = read_id(miss_port, miss_line, 8'h20);
    while (!(env.dram.last_ar.exists(l) && env.dram.last_ar[l] >= start)) env.wait_cycles(1);
    due = env.dram.last_ar[l] + Latency;

    // Four cycles of hits from every other port, the last a 16-byte write to a dirty line
    fill_back = -1;
    while (tb_cycle < due + offset - 1) begin
      env.wait_cycles(1);
      note_fill(l, fill_back);
    end
    first_offer = tb_cycle;
    for (int c = 0; c < 4; c++) begin
      for (int p = 0; p < NumReq; p++) begin
        int unsigned h;
        if (p == miss_port) continue;
        h = (c * NumReq + p) % HitLines;
        if (c == 3) around.push_back(partial_id(p, hits[h|1] + 32, 16, 8'h28));
        else around.push_back(read_id(p, hits[h], 8'(8'h30 + c)));
      end
      env.wait_cycles(1);
      note_fill(l, fill_back);
    end
    while (fill_back < 0) begin
      env.wait_cycles(1);
      note_fill(l, fill_back);
    end
    env.wait_txn(miss);
    wait_all(around);
    quiesce();

    // Reads whose ARID has nothing older outstanding wait at most 40 cycles at up to 80% load,
    // and these few requests are far below that load. A read whose line gets one of the fourth
    // cycle's writes before its first beat is raced, and is not timed.
    foreach (around[i]) begin
      if (around[i].write) continue;
      if (!was_hit(around[i])) begin
        tb_error($sformatf("case %0d: read meant to hit missed: %s", index, around[i].describe()));
        continue;
      end
      if (around[i].counted == CountRaced) hits_raced++;
      if (around[i].counted != CountHit) continue;
      hits_timed++;
      if (latency(around[i]) > worst) worst = latency(around[i]);
      if (latency(around[i]) > MaxHitWait) begin
        tb_error($sformatf(
                 "case %0d: hit beside the fill pass waited %0d cycles, bound %0d: %s",
                 index,
                 latency(
                     around[i]
                 ),
                 MaxHitWait,
                 around[i].describe()
                 ));
      end
    end

    // The fill pass wrote back exactly one of the dirty ways
    back = 0;
    foreach (ways[w]) if (memory_matches(line_of(ways[w]))) back++;
    if (back != 1) begin
      tb_error($sformatf(
               "case %0d: %0d of the set's %0d dirty lines are in memory after the fill pass, 1 expected",
               index,
               back,
               Cfg.NumWays
               ));
    end
    tb_info($sformatf(
            "case %0d slice %0d bank %0d sub-bank %0d %s miss: hits offered from %0d to %0d cycles after the fill's last beat",
            index,
            s,
            bank,
            sub_bank,
            write_miss ? "16-byte write" : "read",
            first_offer - fill_back,
            first_offer + 3 - fill_back
            ));
    touched = {touched, ways, hits};
    touched.push_back(miss_line);
  endtask

  task body();
    hyd_axi_txn check[$];
    int unsigned index;
    env.set_latency(Latency);
    wait_ready();
    start_monitors();
    index = 0;
    for (int s = 0; s < NumSlices; s++) begin
      for (int variant = 0; variant < 2; variant++) begin
        for (int round = 0; round < Rounds; round++) begin
          one_case(index, s, (round + s) % 2, (round / 2 + variant) % 2, variant, -8 + 4 * round);
          index++;
        end
      end
    end

    // Every line read back, then memory against the model at flush_done
    foreach (touched[i]) check.push_back(read_id(i % NumReq, touched[i], 8'(i % 16)));
    wait_all(check);
    maint(OpFlushAll);
    tb_measure("rr2_hit_wait_max", real'(worst), "cycles");
    tb_measure("rr2_hits_timed", real'(hits_timed), "reads");
    tb_measure("rr2_hits_raced", real'(hits_raced), "reads");
    tb_measure("rr2_flush_memory_mismatches", real'(flush_mismatches), "bytes");
    finish_checks();
  endtask
endclass

// 16-byte writes to clean lines of a partition at its cap, with hits of the same sub-bank
// around them. Each must go to memory with the rest of its line.
class hyd_test_rr2_partial_write_at_cap extends hyd_test_rr_base;
  localparam int unsigned Share = 2;

  addr_t touched[$];

  function new(hyd_env e);
    super.new(e);
  endfunction

  task one_slice(int unsigned s);
    int unsigned offsets[6];
    hyd_axi_txn list[$];
    addr_t through[$];
    addr_t clean[$];
    addr_t hits[4][$];
    offsets = '{0, 8, 16, 32, 40, 48};

    // The slice's share of dirty lines
    for (int k = 0; k < Share; k++) begin
      addr_t a;
      a = addr_of(s, set_in(k % 2, 0, 1 + k), 300);
      list.push_back(wr_line(k % NumReq, a, part_user(1)));
      touched.push_back(a);
    end
    wait_all(list);
    list.delete();
    quiesce();
    check_caps($sformatf("slice %0d at its share", s), 1, 2);

    // Clean lines in both banks and sub-banks, and lines beside them that will hit
    for (int bank = 0; bank < BanksPerSlice; bank++) begin
      for (int sub_bank = 0; sub_bank < 2; sub_bank++) begin
        for (int j = 0; j < 2; j++) begin
          clean.push_back(addr_of(s, set_in(bank, sub_bank, 10 + j), 301));
          list.push_back(rd_line(j % NumReq, clean[$], part_user(1)));
        end
        for (int h = 0; h < 3; h++) begin
          hits[2*sub_bank+bank].push_back(addr_of(s, set_in(bank, sub_bank, 20), 310 + h));
          list.push_back(rd_line((h + 1) % NumReq, hits[2*sub_bank+bank][h], part_user(1)));
        end
      end
    end
    wait_all(list);
    list.delete();
    quiesce();
    touched = {touched, clean};

    // Two 16-byte writes per clean line, each with reads of its sub-bank in the next cycles
    start_poll('{1});
    foreach (clean[i]) begin
      int unsigned pair;
      pair = 2 * sub_bank_of(clean[i]) + set_of(clean[i]) % 2;
      for (int rep = 0; rep < 2; rep++) begin
        list.push_back(wr_bytes(0, clean[i] + offsets[(i+rep)%6], 16, part_user(1)));
        for (int c = 0; c < 3; c++) begin
          for (int p = 1; p < NumReq; p++)
          list.push_back(rd_line(p, hits[pair][(c+p)%3], part_user(1)));
          env.wait_cycles(1);
        end
        wait_all(list);
        list.delete();
      end
      through.push_back(clean[i]);
    end

    // 16-byte write misses at the cap: the fill is merged and the whole line written through
    for (int bank = 0; bank < BanksPerSlice; bank++) begin
      addr_t a;
      a = addr_of(s, set_in(bank, 1, 30), 320);
      list.push_back(wr_bytes(1 % NumReq, a + 8, 16, part_user(1)));
      through.push_back(a);
      touched.push_back(a);
    end
    wait_all(list);
    list.delete();
    stop_poll();
    quiesce();

    foreach (through[i]) begin
      if (!memory_matches(line_of(through[i]))) begin
        tb_error($sformatf(
                 "slice %0d: 16-byte write to %010h at the cap is not in memory with the rest of its line",
                 s,
                 through[i]
                 ));
      end
    end
    check_caps($sformatf("slice %0d after the writes at the cap", s), 1, 2);
  endtask

  task body();
    hyd_axi_txn check[$];
    int unsigned missing;
    env.set_latency(60);
    wait_ready();
    start_monitors();
    set_part(0, 16'h0000);
    set_part(1, 16'hffff, 0, Share << SliceShift);
    for (int s = 0; s < NumSlices; s++) one_slice(s);
    tb_measure("rr2_cap_dirty_polls", real'(poll_reads), "reads");
    tb_measure("rr2_cap_dirty_max", real'(poll_max), "lines");

    // After FLUSH_ALL memory equals the model; the lines written through already did
    maint(OpFlushAll);
    missing = 0;
    foreach (touched[i]) if (!memory_matches(line_of(touched[i]))) missing++;
    if (missing != 0) begin
      tb_error($sformatf("%0d lines differ from the model after FLUSH_ALL", missing));
    end
    foreach (touched[i]) check.push_back(rd_line(i % NumReq, touched[i], part_user(1)));
    wait_all(check);
    tb_measure("rr2_flush_memory_mismatches", real'(flush_mismatches), "bytes");
    finish_checks();
  endtask
endclass

// Four full-line writes and then a hit from one port to one bank, while the other ports keep
// the bank busy with reads and writes of other lines
class hyd_test_rr4_read_passes_writes extends hyd_test_rr_base;
  localparam int unsigned PoolLines = 8;
  localparam int unsigned OwnWrites = 4;

  // A write's line reaches its bank three cycles after WLAST (two in the port, one in the
  // crossbar). A read of that line offered a cycle later still comes before the write's B, so
  // the port may send it first, and it may return the line with or without the write.
  localparam int unsigned WriteSettle = 4;

  bit busy_on;
  addr_t busy_pool[$];
  longint worst;
  int unsigned passed_max;
  int unsigned early_reads[2];

  function new(hyd_env e);
    super.new(e);
  endfunction

  // Idle hit 10 cycles, plus one issue turn of every other busy requester of the bank: the reads
  // and the writes of each other port, and this port's own writes
  function longint bound();
    return IdleHitLatency + 2 * (NumReq - 1) + 1;
  endfunction

  // Reads and full-line writes of cached lines, so the bank sees no fill pass
  task keep_busy(int port);
    int unsigned n;
    n = 0;
    while (busy_on) begin
      if (busy_pool.size() > 0) begin
        if (env.req[port].ar_q.size() < 2)
          void'(read_id(port, busy_pool[(n+port)%busy_pool.size()], 8'(n % 8)));
        if (env.req[port].aw_q.size() < 2)
          void'(write_id(port, busy_pool[(n+3*port+1)%busy_pool.size()], 8'(n % 8)));
      end
      n++;
      env.wait_cycles(1);
    end
  endtask

  task spawn_busy(int port);
    fork
      keep_busy(port);
    join_none
  endtask

  task start_busy();
    busy_on = 1;
    for (int p = 1; p < NumReq; p++) spawn_busy(p);
  endtask

  task one_case(int unsigned index, int unsigned s, int unsigned bank, int unsigned read_sub);
    int unsigned busy_sub;
    addr_t own[$];
    addr_t hit_line;
    hyd_axi_txn list[$];
    hyd_axi_txn writes[$];
    hyd_axi_txn hit;
    hyd_axi_txn early;
    hyd_axi_txn late;
    hyd_axi_txn last_write;
    int unsigned passed;

    // The traffic sits in the other sub-bank, so only issue turns can hold the read back
    busy_sub = 1 - read_sub;
    busy_pool.delete();
    for (int k = 0; k < PoolLines; k++) begin
      busy_pool.push_back(addr_of(s, set_in(bank, busy_sub, 10 + k), 500 + index));
    end
    for (int k = 0; k < OwnWrites; k++) begin
      own.push_back(addr_of(s, set_in(bank, busy_sub, 30 + k), 500 + index));
    end
    hit_line = addr_of(s, set_in(bank, read_sub, 40), 500 + index);
    foreach (busy_pool[k]) list.push_back(write_id(k % NumReq, busy_pool[k], 8'(k)));
    foreach (own[k]) list.push_back(write_id((k + 1) % NumReq, own[k], 8'(k)));
    list.push_back(write_id(1 % NumReq, hit_line, 8'h0f));
    wait_all(list);
    list.delete();
    quiesce();

    start_busy();
    env.wait_cycles(60);

    // The port's writes, then the hit once the last write's beats are in
    for (int k = 0; k < OwnWrites; k++) writes.push_back(write_id(0, own[k], 8'(1 + k)));
    while (writes[OwnWrites-1].t_wlast < 0) env.wait_cycles(1);
    env.wait_cycles(1);
    hit = read_id(0, hit_line, 8'h07);

    // The last write's line read before its B, which gets the whole write or none of it, and
    // again after its B, which gets the write
    last_write = writes[OwnWrites-1];
    while (tb_cycle < last_write.t_wlast + WriteSettle) env.wait_cycles(1);
    early = read_id(0, own[OwnWrites-1], 8'h08);
    early.whole_piece_of = last_write;
    env.wait_txn(hit);
    env.wait_txn(early);
    wait_all(writes);
    late = read_id(0, own[OwnWrites-1], 8'h09);
    late.whole_piece_of = last_write;
    env.wait_txn(late);
    busy_on = 0;
    env.wait_ports_idle();

    if (!was_hit(hit)) tb_error($sformatf("case %0d: the read meant to hit missed", index));
    passed = 0;
    foreach (writes[k]) if (writes[k].t_b > hit.t_first_r) passed++;
    if (passed > passed_max) passed_max = passed;
    if (latency(hit) > worst) worst = latency(hit);
    if (latency(hit) > bound()) begin
      tb_error($sformatf(
               "case %0d slice %0d bank %0d: hit behind the port's %0d writes waited %0d cycles, bound %0d (%0d writes still without B at its first beat)",
               index,
               s,
               bank,
               OwnWrites,
               latency(
                   hit
               ),
               bound(),
               passed
               ));
    end

    // Both reads checked whole by the scoreboard
    if (early.piece_seen >= 0) early_reads[early.piece_seen]++;
    if (!(last_write.t_b < late.t_ax) || late.piece_seen != 1) begin
      tb_error($sformatf(
               "case %0d: read of the line after the write's B (B %0d, AR %0d) did not return the written line",
               index,
               last_write.t_b,
               late.t_ax
               ));
    end
    tb_info($sformatf(
            "case %0d slice %0d bank %0d: hit after %0d cycles with %0d writes passed; read of the last write's line %0d cycles after WLAST, with the B %0d cycles after its AR, returned %s",
            index,
            s,
            bank,
            latency(
                hit
            ),
            passed,
            early.t_ax - last_write.t_wlast,
            last_write.t_b - early.t_ax,
            early.piece_seen == 1 ? "the written line" :
            early.piece_seen == 0 ? "the old line" : "neither line"
            ));
  endtask

  task body();
    int unsigned index;
    env.set_latency(60);
    foreach (env.req[p]) env.req[p].w_lead_percent = 100;
    wait_ready();
    index = 0;
    for (int s = 0; s < NumSlices; s++) begin
      for (int bank = 0; bank < BanksPerSlice; bank++) begin
        one_case(index, s, bank, (s + bank) % 2);
        index++;
      end
    end
    tb_measure("rr4_hit_wait_max", real'(worst), "cycles");
    tb_measure("rr4_hit_wait_bound", real'(bound()), "cycles");
    tb_measure("rr4_writes_passed_max", real'(passed_max), "writes");
    tb_measure("rr4_early_reads_old_line", real'(early_reads[0]), "reads");
    tb_measure("rr4_early_reads_written_line", real'(early_reads[1]), "reads");

    // The bank kept busy once more, cut by a reset
    busy_pool.delete();
    for (int k = 0; k < PoolLines; k++) busy_pool.push_back(addr_of(0, set_in(0, 0, 60 + k), 700));
    start_busy();
    env.wait_cycles($urandom_range(400, 150));
    reset_with_first_access(8);
    env.wait_cycles(200);
    busy_on = 0;
    env.wait_ports_idle();
  endtask
endclass

// Both banks of one slice turn lines of one partition dirty in the same cycle, one line below
// the slice's share of the cap
class hyd_test_rr5_cap_both_banks extends hyd_test_rr_base;
  localparam int unsigned Share = 4;

  int unsigned next_set[NumSlices];
  int unsigned rounds;

  function new(hyd_env e);
    super.new(e);
  endfunction

  task one_round(int unsigned s, int unsigned writers, bit misses, int unsigned gap);
    addr_t targets[$];
    hyd_axi_txn list[$];
    hyd_axi_txn writes[$];
    int unsigned through;
    int unsigned base;
    bit [31:0] dirty;

    // One below the share, in both banks
    for (int k = 0; k < Share - 1; k++) begin
      list.push_back(wr_line(k % NumReq, addr_of(s, next_set[s]++, 40), part_user(1)));
    end
    wait_all(list);
    list.delete();

    // Writer k targets bank k mod 2; the lines are read in first when the writes are to hit
    base = (next_set[s] + 1) & ~1;
    for (int k = 0; k < writers; k++) targets.push_back(addr_of(s, base + k, 41));
    next_set[s] = base + writers;
    if (!misses) begin
      foreach (targets[k]) list.push_back(rd_line(k % NumReq, targets[k], part_user(1)));
      wait_all(list);
      list.delete();
    end
    quiesce();
    check_caps($sformatf("slice %0d one below its share", s), 1, 2);

    // The writes leave their ports in one cycle, bank 1's gap cycles after bank 0's
    start_poll('{1});
    for (int bank = 0; bank < 2; bank++) begin
      foreach (targets[k]) begin
        if (k % 2 != bank) continue;
        if (misses) writes.push_back(wr_line(k, targets[k], part_user(1), 0, 0));
        else writes.push_back(wr_bytes(k, targets[k] + 8 * k, 8, part_user(1), 0));
      end
      if (bank == 0 && gap > 0) env.wait_cycles(gap);
    end
    wait_all(writes);
    quiesce();
    stop_poll();
    foreach (writes[k]) begin
      longint delay;
      delay = (set_of(writes[k].addr) % 2 == 1) ? gap : 0;
      if (writes[k].t_ax != writes[0].t_ax + delay ||
          writes[k].t_wlast != writes[0].t_wlast + delay) begin
        tb_error($sformatf(
                 "slice %0d: a write left its port out of step (AW %0d, WLAST %0d, the first write's %0d and %0d, %0d cycles apart intended): %s",
                 s,
                 writes[k].t_ax,
                 writes[k].t_wlast,
                 writes[0].t_ax,
                 writes[0].t_wlast,
                 delay,
                 writes[k].describe()
                 ));
      end
    end

    // Exactly one line took the last place of the share; the others went to memory
    through = 0;
    foreach (targets[k]) begin
      hyd_line_state st;
      st = new();
      st.valid = 1;
      st.owner = 1;
      st.slice = s;
      st.dirty = !memory_matches(line_of(targets[k]));
      if (!st.dirty) through++;
      pm.put(line_of(targets[k]), st);
    end
    rd(OffCntDirty + CntStride, dirty);
    tb_info($sformatf(
            "slice %0d: %0d %s from %0d ports, bank 1 %0d cycles later: CNT_DIRTY %0d, %0d written through",
            s,
            writers,
            misses ? "full-line write misses" : "8-byte write hits",
            writers,
            gap,
            dirty,
            through
            ));
    if (through != writers - 1) begin
      tb_error($sformatf(
               "slice %0d: %0d of %0d writes at one below the share written through, %0d expected",
               s,
               through,
               writers,
               writers - 1
               ));
    end
    if (pm.count_dirty[1][s] > pm.share(pm.cap[1])) begin
      tb_error($sformatf(
               "slice %0d: the model holds %0d dirty lines for a share of %0d",
               s,
               pm.count_dirty[1][s],
               pm.share(
                   pm.cap[1]
               )
               ));
    end
    check_caps($sformatf("slice %0d after the writes", s), 1, 2);
    rounds++;

    maint(OpClean, ScopePartition, 1);
    check_caps($sformatf("slice %0d after CLEAN", s), 1, 2);
  endtask

  task body();
    env.set_latency(40);
    foreach (env.req[p]) env.req[p].w_lead_percent = 100;
    wait_ready();
    start_monitors();
    set_part(0, 16'h0000);
    set_part(1, 16'hffff, 0, Share << SliceShift);
    for (int s = 0; s < NumSlices; s++) begin
      next_set[s] = 16;
      one_round(s, 2, 0, 0);
      one_round(s, 2, 1, 0);
      one_round(s, NumReq, 0, 0);
      one_round(s, 2, 0, 1);
    end
    tb_measure("rr5_rounds", real'(rounds), "rounds");
    tb_measure("rr5_dirty_polls", real'(poll_reads), "reads");
    tb_measure("rr5_dirty_max", real'(poll_max), "lines");
    maint(OpFlushAll);
    tb_measure("rr5_flush_memory_mismatches", real'(flush_mismatches), "bytes");
    finish_checks();
  endtask
endclass

// Caps of 0, 1 and 3 under the paced 80% load of the hit-wait bound
class hyd_test_dr06_small_caps_paced extends hyd_test_load_80;
  hyd_test_rr_base regs;
  int unsigned caps[3];
  int unsigned parts[$];

  function new(hyd_env e);
    super.new(e);
    regs = new(e);
    caps = '{0, 1, 3};
    parts = '{1, 2, 3};
    warm_lines = 4096;
    phase_a_cycles = 6000;
    phase_b_cycles = 3000;
  endfunction

  // Partitions 1 to 3 by 4 KiB page, so a burst stays in one partition and a line keeps its owner
  function bit [ReqUserWidth-1:0] page_user(addr_t a);
    return part_user(1 + (a >> 12) % 3);
  endfunction

  virtual function hyd_axi_txn load_txn(bit is_write, int unsigned lines,
                                        int unsigned cold_percent);
    hyd_axi_txn t;
    t = super.load_txn(is_write, lines, cold_percent);
    t.user = page_user(t.addr);
    return t;
  endfunction

  // At most 40 cycles from AR to the first beat, which the agents count only for reads whose
  // ARID has nothing older outstanding on the port
  function void report_phase(string phase);
    longint worst;
    longint hits;
    longint misses;
    longint raced;
    worst  = 0;
    hits   = 0;
    misses = 0;
    raced  = 0;
    report_worst_hits(phase);
    for (int p = 0; p < NumReq; p++) begin
      tb_measure($sformatf("small_caps_paced_max_hit_wait_%s_port%0d", phase, p),
                 real'(env.req[p].hit_wait_max), "cycles");
      if (env.req[p].hit_wait_max > worst) worst = env.req[p].hit_wait_max;
      hits += env.req[p].hit_count;
      misses += env.req[p].miss_count;
      raced += env.req[p].raced_count;
      if (env.req[p].hit_over_limit > 0) begin
        tb_miss($sformatf(
                "small caps %s: %0d hits on port %0d waited more than %0d cycles (worst %0d)",
                phase,
                env.req[p].hit_over_limit,
                p,
                MaxHitWait,
                env.req[p].hit_wait_max
                ));
      end
      env.req[p].clear_figures();
    end
    tb_measure($sformatf("small_caps_paced_max_hit_wait_%s", phase), real'(worst), "cycles");
    tb_measure($sformatf("small_caps_paced_hit_reads_%s", phase), real'(hits), "reads");
    tb_measure($sformatf("small_caps_paced_miss_reads_%s", phase), real'(misses), "reads");
    tb_measure($sformatf("small_caps_paced_raced_reads_%s", phase), real'(raced), "reads");
    if (hits == 0) tb_error($sformatf("small caps %s: no read counted as a hit", phase));
  endfunction

  task body();
    bit all_zero;
    env.set_latency(60);
    wait_ready();
    regs.start_monitors();
    regs.set_part(0, 16'h0000);
    regs.set_part(1, 16'h000f, 0, caps[0]);
    regs.set_part(2, 16'h00f0, 0, caps[1]);
    regs.set_part(3, 16'h0f00, 0, caps[2]);
    all_zero = 1;
    foreach (caps[i]) if (regs.pm.share(caps[i]) != 0) all_zero = 0;
    fp.hot_span = 64 * warm_lines;

    // Hot lines written once, in their pages' partitions
    for (int unsigned i = 0; i < warm_lines / 4; i++) begin
      hyd_axi_txn t;
      t = new();
      t.make_line(1, fp.hot_base + 40'h100 * i, 4);
      t.id = 8'(i % 16);
      t.user = page_user(t.addr);
      env.req[i%NumReq].push(t);
      if (i % 64 == 63) env.wait_ports_idle();
    end
    env.wait_ports_idle();
    foreach (env.req[p]) begin
      env.req[p].clear_figures();
      env.req[p].keep_hits = 1;
      rd_next[p] = draw_lines();
      wr_next[p] = draw_lines();
    end

    // Mixed phase, then a miss-heavy phase on a slower memory, caps polled throughout
    hyd_probe_clock(env, 1);
    regs.start_poll(parts);
    hyd_perf_probe_pkg::trace_start();
    offer(phase_a_cycles, 10, 10);
    env.wait_ports_idle();
    report_phase("mixed");
    env.set_latency(150);
    hyd_perf_probe_pkg::trace_start();
    offer(phase_b_cycles, 60, 30);
    env.wait_ports_idle();
    report_phase("miss_heavy");
    foreach (env.req[p]) env.req[p].keep_hits = 0;
    regs.stop_poll();
    tb_measure("small_caps_paced_dirty_polls", real'(regs.poll_reads), "reads");
    tb_measure("small_caps_paced_dirty_max", real'(regs.poll_max), "lines");
    tb_measure("small_caps_paced_requests_not_accepted", real'(dropped), "requests");
    regs.quiesce();
    regs.check_caps("after the paced load", 0, 4);

    // With every share zero nothing is dirty, so memory already holds every write
    if (all_zero) begin
      int unsigned n;
      n = regs.compare_memory_at(tb_cycle, "every share zero, before any flush");
      tb_measure("small_caps_paced_memory_mismatches", real'(n), "bytes");
    end
    regs.maint(OpFlushAll);
    tb_measure("small_caps_paced_flush_memory_mismatches", real'(regs.flush_mismatches), "bytes");

    // The load once more, cut by a reset
    env.set_latency(60);
    fork
      offer(1500, 10, 10);
      begin
        env.wait_cycles($urandom_range(700, 300));
        regs.reset_with_first_access(8);
      end
    join
    env.wait_ports_idle();
    foreach (parts[i]) begin
      regs.expect_reg(OffPartWays + PartStride * parts[i], 0, '1, "after reset:");
      regs.expect_reg(OffPartDirtyCap + PartStride * parts[i], CacheLines, '1, "after reset:");
    end
    regs.finish_checks();
  endtask
endclass
