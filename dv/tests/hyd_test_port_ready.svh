// ARREADY against reorder-buffer room

// Misses of a slow memory fill one port's reorder buffer. ARREADY then stays low, and
// the next read is accepted only once an entry has left on R, and returns its data.
// A 16-line burst that finds two entries left is accepted, and the read behind it
// waits until the burst's own pieces have freed enough entries.
class hyd_test_port_ready extends hyd_test_directed_base;
  localparam int unsigned SlowLatency = 600;
  localparam int unsigned LongLines = 16;
  localparam int unsigned HoldCycles = 300;
  localparam int unsigned ArResumeCycles = 8;

  int unsigned next_tag = 20;

  function new(hyd_env e);
    super.new(e);
  endfunction

  function hyd_axi_txn read_id(int port, addr_t a, bit [ReqIdWidth-1:0] id, int unsigned lines = 1);
    hyd_axi_txn t;
    t = new();
    t.make_line(0, a, lines);
    t.id = id;
    env.req[port].push(t);
    return t;
  endfunction

  // Lines never written, spread over the slices, so each one misses
  function void issue_misses(int port, int unsigned count, ref hyd_axi_txn fillers[$]);
    for (int unsigned k = 0; k < count; k++) begin
      fillers.push_back(
          read_id(port, addr_of(k % NumSlices, 200 + k / NumSlices, next_tag), 8'h40 + 8'(k % 16)));
    end
    next_tag++;
  endfunction

  function int unsigned count_accepted(ref hyd_axi_txn list[$]);
    int unsigned n;
    n = 0;
    foreach (list[i]) if (list[i].t_ax >= 0) n++;
    return n;
  endfunction

  // First R beats of the list in time order
  function void first_beats(ref hyd_axi_txn list[$], output longint times[$]);
    times.delete();
    foreach (list[i]) times.push_back(list[i].t_first_r);
    times.sort();
  endfunction

  // Until no AR of the list has been accepted for a while
  task wait_ar_stall(ref hyd_axi_txn list[$]);
    longint last_change;
    int unsigned accepted;
    last_change = tb_cycle;
    accepted = count_accepted(list);
    while (tb_cycle - last_change < 24) begin
      env.wait_cycles(1);
      if (count_accepted(list) != accepted) begin
        accepted = count_accepted(list);
        last_change = tb_cycle;
      end
    end
  endtask

  task hold_low(int port, int unsigned cycles, string what);
    repeat (cycles) begin
      env.wait_cycles(1);
      if (env.req[port].vif.rsp.ar_ready !== 1'b0) begin
        tb_error($sformatf("%s: port %0d ARREADY high with every reorder entry taken", what, port));
        return;
      end
    end
  endtask

  // 64 misses, then a hit that must wait for the first entry to free
  task round_full(int port);
    hyd_axi_txn fillers[$];
    hyd_axi_txn all[$];
    hyd_axi_txn warm;
    hyd_axi_txn next_read;
    longint times[$];
    string what;
    what = $sformatf("full port %0d", port);
    warm = line_write(port, addr_of(port % NumSlices, 300, 7));
    env.wait_txn(warm);

    env.set_latency(SlowLatency);
    issue_misses(port, Cfg.RobEntries, fillers);
    next_read = read_id(port, warm.addr, 8'h21);
    all = {fillers, next_read};
    wait_ar_stall(all);
    tb_measure("port_ready_full_ars_accepted", real'(count_accepted(all)), "");
    if (count_accepted(all) != Cfg.RobEntries) begin
      tb_error(
          $sformatf(
          "%s: %0d ARs accepted with %0d reorder entries", what, count_accepted(all), Cfg.RobEntries
          ));
    end
    hold_low(port, HoldCycles, what);
    wait_all(all);

    first_beats(fillers, times);
    if (next_read.t_ax <= times[0] || next_read.t_ax > times[0] + ArResumeCycles) begin
      tb_error($sformatf(
               "%s: next AR accepted in cycle %0d, first fill left on R in %0d",
               what,
               next_read.t_ax,
               times[0]
               ));
    end
    foreach (fillers[k]) begin
      if (!env.dram.line_was_fetched(fillers[k].first_line(), fillers[k].t_ax)) begin
        tb_error($sformatf("%s: read of %010h did not miss", what, fillers[k].addr));
      end
    end
    env.set_latency(60);
  endtask

  // A long burst with little room left, and a read behind it
  task round_long(int port);
    hyd_axi_txn fillers[$];
    hyd_axi_txn all[$];
    hyd_axi_txn long_read;
    hyd_axi_txn behind;
    hyd_axi_txn warm[$];
    longint times[$];
    addr_t long_base;
    string what;
    what = $sformatf("long burst port %0d", port);
    long_base = fp.hot_base + 40'h4_0000;
    for (int unsigned k = 0; k < LongLines; k += 4)
      warm.push_back(line_write(port, long_base + 64 * k, 4));
    warm.push_back(line_write(port, fp.hot_base + 40'h5_0000));
    wait_all(warm);

    env.set_latency(SlowLatency);
    issue_misses(port, Cfg.RobEntries - 2, fillers);
    long_read = read_id(port, long_base, 8'h22, LongLines);
    behind = read_id(port, fp.hot_base + 40'h5_0000, 8'h23);
    all = {fillers, long_read, behind};
    wait_all(all);

    // The burst's lines hit and free entries for its later pieces, so both reads go
    // long before the fills. The read behind needs 15 of the burst's 16 lines gone.
    first_beats(fillers, times);
    if (long_read.t_ax >= times[0]) begin
      tb_error($sformatf(
               "%s: %0d-line read accepted in cycle %0d, after the first fill in %0d",
               what,
               LongLines,
               long_read.t_ax,
               times[0]
               ));
    end
    if (behind.t_ax >= times[0]) begin
      tb_error($sformatf(
               "%s: read behind the burst accepted in cycle %0d, after the first fill in %0d",
               what,
               behind.t_ax,
               times[0]
               ));
    end
    if (behind.t_ax <= long_read.t_first_r + 2 * (LongLines - 3)) begin
      tb_error($sformatf(
               "%s: read behind the burst accepted in cycle %0d, %0d cycles after the burst's first R beat",
               what,
               behind.t_ax,
               behind.t_ax - long_read.t_first_r
               ));
    end
    env.set_latency(60);
  endtask

  task body();
    hyd_axi_txn list[$];
    env.set_latency(60);
    wait_ready();
    for (int p = 0; p < NumReq; p++) env.req[p].max_reads = Cfg.RobEntries + 8;
    round_full(0);
    round_long(NumReq - 1);

    // Every port takes reads again at once
    for (int p = 0; p < NumReq; p++) list.push_back(line_read(p, fp.hot_base + 40'h5_0000));
    wait_all(list);
    foreach (list[p]) begin
      if (list[p].t_ax - list[p].t_queued > 8) begin
        tb_error(
            $sformatf(
            "port %0d: AR waited %0d cycles after the rounds", p, list[p].t_ax - list[p].t_queued));
      end
    end
    for (int p = 0; p < NumReq; p++) env.req[p].max_reads = 64;
  endtask
endclass
