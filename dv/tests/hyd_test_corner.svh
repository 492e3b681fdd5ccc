// Corner cases of the requirements

// ARREADY falls once every free reorder entry is claimed by an accepted AR
localparam int unsigned ArBeyondRob = 0;

// The four-beat R queue takes two line pieces, which may leave the buffer while RREADY is low
localparam int unsigned RQueuePieces = 2;

// Four same-ID reads to four slices behind a full reorder buffer, the first one missing
class hyd_test_same_id_four_slices extends hyd_test_directed_base;
  localparam bit [ReqIdWidth-1:0] SameId = 8'h21;
  localparam int unsigned GroupSize = 4;
  localparam int unsigned OtherCount = 4;
  localparam int unsigned MissLatency = 300;
  localparam int unsigned HeldMissLatency = 600;
  localparam int unsigned FillerLatency = 400;
  localparam int unsigned HoldCycles = 200;
  localparam int unsigned ArResumeBound = 40;

  int unsigned set_base = 100;
  int unsigned round_base;

  // Lines of the current round
  addr_t filler_addr[$];
  addr_t group_addr[GroupSize];
  addr_t other_addr[OtherCount];
  line_data_t group_expected[GroupSize];

  function new(hyd_env e);
    super.new(e);
  endfunction

  function hyd_axi_txn read_id(int port, addr_t a, bit [ReqIdWidth-1:0] id);
    hyd_axi_txn t;
    t = new();
    t.make_line(0, a);
    t.id = id;
    env.req[port].push(t);
    return t;
  endfunction

  function bit [ReqIdWidth-1:0] filler_id(int unsigned k);
    return 8'h40 + 8'(k % 16);
  endfunction

  function bit [ReqIdWidth-1:0] other_id(int unsigned j);
    return 8'h30 + 8'(j);
  endfunction

  // Slot j of the group sits in slice (first + j) mod NumSlices. Every round takes fresh sets.
  function void place_lines(int unsigned first, bit filler_misses);
    filler_addr.delete();
    for (int unsigned k = 0; k < Cfg.RobEntries; k++) begin
      filler_addr.push_back(addr_of(k % NumSlices, set_base + k / NumSlices, filler_misses ? 10 : 7
                            ));
    end
    for (int unsigned j = 0; j < GroupSize; j++) begin
      group_addr[j] = addr_of((first + j) % NumSlices, set_base + 32 + j, (j == 0) ? 9 : 8);
    end
    for (int unsigned j = 0; j < OtherCount; j++) begin
      other_addr[j] = addr_of((first + 1 + j) % NumSlices, set_base + 36 + j, 8);
    end
    round_base = set_base;
    set_base += 48;
  endfunction

  // Full-line writes make the hit lines resident and give their expected data
  task write_hit_lines(int port, bit filler_misses);
    hyd_axi_txn list[$];
    hyd_axi_txn group_write[GroupSize];
    if (!filler_misses) foreach (filler_addr[k]) list.push_back(line_write(port, filler_addr[k]));
    for (int unsigned j = 1; j < GroupSize; j++) begin
      group_write[j] = line_write(port, group_addr[j]);
      list.push_back(group_write[j]);
    end
    for (int unsigned j = 0; j < OtherCount; j++) list.push_back(line_write(port, other_addr[j]));
    wait_all(list);
    group_expected[0] = env.model.baseline(line_of(group_addr[0]));
    for (int unsigned j = 1; j < GroupSize; j++) begin
      group_expected[j] = merge_write(env.model.baseline(line_of(group_addr[j])), group_write[j]);
    end
  endtask

  // Fillers of other IDs, then the same-ID group, then reads of other IDs
  function void issue_reads(int port, ref hyd_axi_txn all[$], ref hyd_axi_txn fillers[$],
                            ref hyd_axi_txn group[$], ref hyd_axi_txn others[$]);
    foreach (filler_addr[k]) fillers.push_back(read_id(port, filler_addr[k], filler_id(k)));
    for (int unsigned j = 0; j < GroupSize; j++)
    group.push_back(read_id(port, group_addr[j], SameId));
    for (int unsigned j = 0; j < OtherCount; j++) begin
      others.push_back(read_id(port, other_addr[j], other_id(j)));
    end
    all = {fillers, group, others};
  endfunction

  function int unsigned count_accepted(ref hyd_axi_txn list[$]);
    int unsigned n;
    n = 0;
    foreach (list[i]) if (list[i].t_ax >= 0) n++;
    return n;
  endfunction

  function hyd_axi_txn first_waiting(ref hyd_axi_txn list[$]);
    foreach (list[i]) if (list[i].t_ax < 0) return list[i];
    return null;
  endfunction

  // Until no AR of the list has been accepted for a while
  task wait_ar_stall(ref hyd_axi_txn list[$], output int unsigned accepted);
    longint start;
    longint last_change;
    int unsigned n;
    start = tb_cycle;
    last_change = tb_cycle;
    accepted = count_accepted(list);
    while (tb_cycle - last_change < 24) begin
      env.wait_cycles(1);
      n = count_accepted(list);
      if (n != accepted) begin
        accepted = n;
        last_change = tb_cycle;
      end
      if (tb_cycle - start > 3000) begin
        tb_error("ARs kept being accepted for 3000 cycles behind a full reorder buffer");
        return;
      end
    end
  endtask

  // ARREADY stays low, and nothing more is accepted, while the buffer stays full
  task hold_full(int port, ref hyd_axi_txn list[$], input int unsigned cycles, string what);
    int unsigned accepted;
    bit reported;
    accepted = count_accepted(list);
    reported = 0;
    repeat (cycles) begin
      env.wait_cycles(1);
      if (env.req[port].vif.rsp.ar_ready !== 1'b0 && !reported) begin
        reported = 1;
        tb_error($sformatf("%s: port %0d ARREADY high with the reorder buffer full", what, port));
      end
    end
    if (count_accepted(list) != accepted) begin
      tb_error($sformatf(
               "%s: port %0d accepted %0d more ARs with the reorder buffer full",
               what,
               port,
               count_accepted(
                   list
               ) - accepted
               ));
    end
  endtask

  function void check_accepted(int unsigned accepted, int unsigned slack, string what);
    int unsigned low;
    low = Cfg.RobEntries + ArBeyondRob;
    tb_measure($sformatf("%s_ars_accepted", what), real'(accepted), "");
    if (accepted < low || accepted > low + slack) begin
      tb_error($sformatf(
               "%s: %0d ARs accepted with the reorder buffer full, expected %0d to %0d",
               what,
               accepted,
               low,
               low + slack
               ));
    end
  endfunction

  // Same-ID order across slices, data, and other IDs passing the missing read
  function void check_group(ref hyd_axi_txn group[$], ref hyd_axi_txn others[$], input string what);
    if (!env.dram.line_was_fetched(group[0].first_line(), group[0].t_ax)) begin
      tb_error($sformatf("%s: first same-ID read of %010h did not miss", what, group[0].addr));
    end
    for (int unsigned j = 1; j < GroupSize; j++) begin
      if (env.dram.line_was_fetched(group[j].first_line(), group[j].t_ax)) begin
        tb_error($sformatf("%s: same-ID read %0d of %010h missed", what, j, group[j].addr));
      end
      if (slice_of(group[j].addr) != (slice_of(group[0].addr) + j) % NumSlices) begin
        tb_error($sformatf("%s: same-ID read %0d is not in the intended slice", what, j));
      end
      if (group[j].t_first_r <= group[j-1].t_last_r) begin
        tb_error($sformatf(
                 "%s: same-ID read %0d (slice %0d) returned in cycle %0d, before read %0d ended in %0d",
                 what,
                 j,
                 slice_of(
                     group[j].addr
                 ),
                 group[j].t_first_r,
                 j - 1,
                 group[j-1].t_last_r
                 ));
      end
    end
    for (int unsigned j = 0; j < GroupSize; j++) begin
      expect_line(group[j], group_expected[j], $sformatf("%s: same-ID read %0d", what, j));
    end
    foreach (others[j]) begin
      if (others[j].t_last_r >= group[0].t_first_r) begin
        tb_error($sformatf(
                 "%s: hit with id %02h ended in cycle %0d, behind the missing read of id %02h in %0d",
                 what,
                 others[j].id,
                 others[j].t_last_r,
                 SameId,
                 group[0].t_first_r
                 ));
      end
    end
  endfunction

  // The buffer fills with read data that RREADY holds back
  task round_rready_low(int port, int unsigned first);
    hyd_axi_txn all[$];
    hyd_axi_txn fillers[$];
    hyd_axi_txn group[$];
    hyd_axi_txn others[$];
    hyd_axi_txn side_hit;
    hyd_axi_txn side_miss;
    hyd_axi_txn next_ar;
    int unsigned accepted;
    longint release_cycle;
    int side_port;
    string what;
    what = $sformatf("rready_low port %0d slice %0d", port, first);
    place_lines(first, 0);
    env.set_latency(60);
    write_hit_lines(port, 0);

    // Pieces that move into the R queue free entries during the hold, so the first same-ID
    // read may reach memory before RREADY rises. Its fill must still be outstanding after
    // the fillers have drained.
    env.set_latency(HeldMissLatency);
    env.req[port].r_ready_percent = 0;
    env.req[port].max_reads = Cfg.RobEntries + 16;
    issue_reads(port, all, fillers, group, others);
    wait_ar_stall(all, accepted);
    check_accepted(accepted, RQueuePieces, "rready_low");

    // Another port keeps working meanwhile
    side_port = (port + 1) % NumReq;
    side_hit  = read_id(side_port, group_addr[1], SameId);
    side_miss = read_id(side_port, addr_of(first, round_base + 40, 11), SameId);
    hold_full(port, all, HoldCycles, what);
    if (side_hit.t_last_r < 0) begin
      tb_error($sformatf("%s: port %0d hit stalled behind the full buffer", what, side_port));
    end

    next_ar = first_waiting(all);
    release_cycle = tb_cycle;
    env.req[port].r_ready_percent = 100;
    wait_all(all);
    env.wait_txn(side_miss);
    if (next_ar != null && next_ar.t_ax - release_cycle > ArResumeBound) begin
      tb_error(
          $sformatf(
          "%s: next AR accepted %0d cycles after RREADY rose", what, next_ar.t_ax - release_cycle));
    end
    check_group(group, others, what);
    env.req[port].max_reads = 64;
    env.set_latency(60);
  endtask

  // The buffer fills with misses of other IDs whose fills are slow
  task round_slow_fills(int port, int unsigned first);
    hyd_axi_txn all[$];
    hyd_axi_txn fillers[$];
    hyd_axi_txn group[$];
    hyd_axi_txn others[$];
    hyd_axi_txn next_ar;
    int unsigned accepted;
    longint start;
    longint first_free;
    string what;
    what = $sformatf("slow_fills port %0d slice %0d", port, first);
    place_lines(first, 1);
    env.set_latency(60);
    write_hit_lines(port, 1);

    env.set_latency(FillerLatency);
    env.req[port].max_reads = Cfg.RobEntries + 16;
    start = tb_cycle;
    issue_reads(port, all, fillers, group, others);

    // Every filler's fill requested, then the group's miss gets the shorter latency
    foreach (fillers[k]) begin
      while (!env.dram.line_was_fetched(
          fillers[k].first_line(), start
      )) begin
        env.wait_cycles(1);
        if (tb_cycle - start > FillerLatency - 100) begin
          tb_error($sformatf("%s: filler fills not all requested in time", what));
          break;
        end
      end
    end
    env.set_latency(MissLatency);
    wait_ar_stall(all, accepted);
    check_accepted(accepted, 0, "slow_fills");
    if (tb_cycle - start + 100 < FillerLatency) hold_full(port, all, 100, what);
    next_ar = first_waiting(all);
    wait_all(all);

    // An entry frees once a filler has left on R
    first_free = -1;
    foreach (fillers[k]) begin
      if (first_free < 0 || fillers[k].t_last_r < first_free) first_free = fillers[k].t_last_r;
    end
    if (next_ar != null && next_ar.t_ax - first_free > ArResumeBound) begin
      tb_error($sformatf(
               "%s: next AR accepted %0d cycles after the first filler ended",
               what,
               next_ar.t_ax - first_free
               ));
    end
    check_group(group, others, what);
    env.req[port].max_reads = 64;
    env.set_latency(60);
  endtask

  task body();
    hyd_axi_txn list[$];
    env.set_latency(60);
    wait_ready();
    for (int unsigned r = 0; r < NumSlices; r++) round_rready_low(r % NumReq, r);
    for (int unsigned r = 0; r < NumSlices; r++) round_slow_fills((r + 1) % NumReq, r);

    // Every port accepts and hits again
    for (int p = 0; p < NumReq; p++) list.push_back(read_id(p, other_addr[p%OtherCount], SameId));
    wait_all(list);
    foreach (list[p]) begin
      if (list[p].t_ax - list[p].t_queued > 8 || list[p].t_first_r - list[p].t_ax > MaxHitWait) begin
        tb_error($sformatf(
                 "port %0d after the rounds: AR waited %0d cycles, hit data %0d cycles",
                 p,
                 list[p].t_ax - list[p].t_queued,
                 list[p].t_first_r - list[p].t_ax
                 ));
      end
    end
  endtask
endclass

function automatic hyd_test_base create_corner_test(string name, hyd_env env);
  hyd_test_same_id_four_slices same_id;
  case (name)
    "same_id_four_slices": begin
      same_id = new(env);
      return same_id;
    end
    default: return create_hitpath_test(name, env);
  endcase
endfunction
