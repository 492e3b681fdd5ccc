// Wait queue, MSHR reservation and hit-under-load tests of the slice bench

  // The specification bounds a hit at 40 cycles from AR to the first R beat, of
  // which the idle path spends 5 outside the slice
  localparam int unsigned SliceHitBound = 35;

  int queue_entries;
  int queue_tokens;

  function automatic void monitor_queue();
    if (dut.gen_bank[0].u_issue.queue_push && !dut.gen_bank[0].u_issue.queue_requeue) begin
      queue_entries++;
    end
    if (dut.gen_bank[1].u_issue.queue_push && !dut.gen_bank[1].u_issue.queue_requeue) begin
      queue_entries++;
    end
    if (dut.gen_bank[0].u_issue.issue_token) queue_tokens++;
    if (dut.gen_bank[1].u_issue.issue_token) queue_tokens++;
  endfunction

  function automatic void check_hit_bound(line_op hits[$], string name);
    longint worst = 0;
    foreach (hits[k]) begin
      if (hits[k].done_cycle - hits[k].send_cycle > worst) begin
        worst = hits[k].done_cycle - hits[k].send_cycle;
      end
    end
    $display("MEASURE slice_%s_worst_hit %0d cycles", name, worst);
    if (worst > SliceHitBound) begin
      $error("%s: a hit waited %0d cycles, bound %0d", name, worst, SliceHitBound);
      failures++;
    end
  endfunction

  // Install lines of bank 0 with full-line writes, which need no fill
  task automatic install_lines(line_t lines[$]);
    foreach (lines[k]) begin
      void'(queue_write(k % NumPorts, lines[k], '1, random_data()));
    end
    wait_idle();
  endtask

  // More read misses than MSHRs to one bank, with hits to that bank from every
  // port behind them. The misses wait in the queue and the hits pass.
  task automatic test_wait_queue();
    line_t hot[$];
    line_op hits[$];
    line_op misses[$];
    for (int k = 0; k < 4; k++) hot.push_back(make_line(300 + k, 2 * k + 2));
    install_lines(hot);
    memory.min_latency = 150;
    memory.max_latency = 150;
    for (int p = 0; p < NumPorts; p++) begin
      ports[p].send_pct  = 100;
      ports[p].ready_pct = 100;
    end
    for (int n = 0; n < 3 * Cfg.NumMshrs / NumPorts; n++) begin
      for (int p = 0; p < NumPorts; p++) begin
        misses.push_back(queue_read(p, make_line(400 + n * NumPorts + p, 2 * (n % 8))));
      end
    end
    for (int n = 0; n < 6; n++) begin
      for (int p = 0; p < NumPorts; p++) begin
        hits.push_back(queue_read(p, hot[(n+p)%hot.size()]));
      end
    end
    foreach (misses[k]) wait_op(misses[k], 20000);
    wait_idle();
    check_hit_bound(hits, "wait_queue");
    $display("MEASURE slice_wait_queue_entries %0d", queue_entries);
    $display("MEASURE slice_wait_queue_reserved_lookups %0d", queue_tokens);
    if (queue_entries == 0) begin
      $error("wait_queue: no read entered the wait queue");
      failures++;
    end
  endtask

  // Six reads to one line fill its MSHR, and the sixth waits in the queue.
  // Misses to other lines of the bank must not wait for that line's fill.
  task automatic test_full_mshr();
    line_t  line;
    line_op reads [$];
    line_op others[$];
    longint start;
    memory.min_latency = 200;
    memory.max_latency = 200;
    for (int p = 0; p < NumPorts; p++) begin
      ports[p].send_pct  = 100;
      ports[p].ready_pct = 100;
    end
    line = make_line(500, 6);
    for (int k = 0; k < 6; k++) reads.push_back(queue_read(k % NumPorts, line));
    wait_cycles(12);
    start = cycle;
    for (int k = 0; k < 3; k++) others.push_back(queue_read(k % NumPorts, make_line(510 + k, 8)));
    while ((memory.fills < 4) && (cycle < start + 100)) @(negedge clk);
    $display("MEASURE slice_full_mshr_other_fills_after %0d cycles", cycle - start);
    if (memory.fills < 4) begin
      $error("full_mshr: misses to other lines waited behind a full MSHR");
      failures++;
    end
    foreach (reads[k]) wait_op(reads[k]);
    foreach (others[k]) wait_op(others[k]);
    wait_idle();
  endtask

  // Four misses of one port to one bank, then a hit from the same port
  task automatic test_miss_then_hit();
    line_t hot[$];
    line_op hits[$];
    line_op misses[$];
    hot.push_back(make_line(600, 10));
    install_lines(hot);
    memory.min_latency = 150;
    memory.max_latency = 150;
    ports[0].send_pct  = 100;
    ports[0].ready_pct = 100;
    for (int k = 0; k < 4; k++) misses.push_back(queue_read(0, make_line(610 + k, 12 + 2 * k)));
    hits.push_back(queue_read(0, hot[0]));
    foreach (misses[k]) wait_op(misses[k]);
    wait_op(hits[0]);
    wait_idle();
    check_hit_bound(hits, "miss_then_hit");
  endtask

  // Every port writes whole lines to one bank in the same cycles, then reads them back
  task automatic test_write_burst();
    line_op writes[$];
    line_op reads[$];
    int together;
    for (int p = 0; p < NumPorts; p++) ports[p].send_pct = 100;
    for (int n = 0; n < 8; n++) begin
      for (int p = 0; p < NumPorts; p++) begin
        writes.push_back(queue_write(p, make_line(700 + n * NumPorts + p, 2 * n), '1, random_data()));
      end
    end
    together = 0;
    while (ports_busy()) begin
      @(negedge clk);
      if (tb_if.req_valid[NumPorts-1:0] == '1) together++;
    end
    wait_idle();
    foreach (writes[k]) reads.push_back(queue_read((k + 1) % NumPorts, writes[k].line));
    foreach (reads[k]) wait_op(reads[k]);
    wait_idle();
    $display("MEASURE slice_write_burst_cycles_all_ports %0d", together);
    if (together == 0) begin
      $error("write_burst: the ports never wrote to the bank in the same cycle");
      failures++;
    end
  endtask

  function automatic bit ports_busy();
    for (int p = 0; p < NumPorts; p++) begin
      if (ports[p].busy()) return 1;
    end
    return 0;
  endfunction
