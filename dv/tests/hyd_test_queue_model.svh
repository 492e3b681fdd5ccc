// Counterexamples of the wait-queue and parking rules of the protocol models

localparam int unsigned MergedPerMshr = 4;
localparam int unsigned MshrsPerSlice = 32;

class hyd_test_queue_base extends hyd_test_model_base;
  function new(hyd_env e);
    super.new(e);
  endfunction

  // A line of bank 0 or 1 of a slice; the bank is set bit 0
  function addr_t bank_line(int unsigned slice, int unsigned bank, int unsigned k,
                            longint unsigned tag);
    return addr_of(slice, 2 * k + bank, tag);
  endfunction

  // One read miss per MSHR of the slice, on lines of both banks, issued spacing cycles apart
  task fill_mshrs(int unsigned slice, longint unsigned tag, int unsigned spacing,
                  ref hyd_axi_txn reads[$], ref line_t lines[$]);
    for (int unsigned k = 0; k < MshrsPerSlice; k++) begin
      addr_t a;
      a = bank_line(slice, k % 2, 40 + k / 2, tag);
      reads.push_back(rd_line(k % NumReq, a, 0, 1, 0));
      lines.push_back(line_of(a));
      if (spacing > 0) env.wait_cycles(spacing);
    end
  endtask

  // Cycle of the n-th fill (0 first) that returns to the given lines, or -1
  function longint nth_fill(ref line_t lines[$], input int unsigned n, input longint from);
    longint cycles[$];
    foreach (lines[i]) begin
      longint c;
      c = mem_event_after(MemEventFill, lines[i], from);
      if (c >= 0) cycles.push_back(c);
    end
    cycles.sort();
    if (n >= cycles.size()) return -1;
    return cycles[n];
  endfunction

  // A partial write miss followed by four merged reads leaves the MSHR of x full
  task fill_merge_slots(addr_t x, int unsigned first_port, output hyd_axi_txn w,
                        ref hyd_axi_txn merged[$]);
    w = wr_bytes(first_port % NumReq, x + 8, 16, 0, 0);
    env.wait_txn(w);
    for (int unsigned k = 0; k < MergedPerMshr; k++) begin
      hyd_axi_txn r;
      r = rd_line((first_port + 1 + k) % NumReq, x, 0, 1, 0);
      r.id = 8'(16 + k);
      merged.push_back(r);
    end
    foreach (merged[k]) wait_started(merged[k]);
    env.wait_cycles(4);
  endtask

  task set_fills_in_order(bit in_order);
    foreach (env.mem[m]) env.mem[m].r_reorder = !in_order;
  endtask
endclass

// Two reads with one ARID to one line. The older one finds the line's MSHR full and waits in
// the queue. The fill installs the line and a write from another port lands on it. The younger
// read is parked at the port, so it never returns the line from before the write when the older
// read returns the line after it.
class hyd_test_model_park_same_id extends hyd_test_queue_base;
  function new(hyd_env e);
    super.new(e);
  endfunction

  task body();
    int unsigned delays[$];
    int unsigned newer_first;
    int unsigned displaced;
    delays = '{0, 2, 4, 8, 16, 32};
    newer_first = 0;
    displaced = 0;
    env.set_latency(200);
    wait_ready();
    start_monitors();
    start_mem_log();
    for (int s = 0; s < NumSlices; s++) begin
      foreach (delays[j]) begin
        addr_t x;
        line_t l;
        hyd_axi_txn w;
        hyd_axi_txn merged[$];
        hyd_axi_txn older;
        hyd_axi_txn younger;
        hyd_axi_txn late;
        line_data_t line_before;
        line_data_t line_after;
        longint from;
        longint fill;
        int first;
        int second;
        x = bank_line(s, j % 2, 300 + j, 60 + s);
        l = line_of(x);
        from = tb_cycle;
        fill_merge_slots(x, s + j, w, merged);
        line_before = merge_write(env.model.baseline(l), w);

        // Same port, same ID, back to back
        older = rd_line((s + j + 2) % NumReq, x, 0, 1, 0);
        older.id = 8'h2a;
        younger = rd_line((s + j + 2) % NumReq, x, 0, 1, 0);
        younger.id = 8'h2a;

        wait_mem_event(MemEventFill, l, from, fill);
        env.wait_cycles(delays[j]);
        late = wr_line((s + j + 3) % NumReq, x, 0, 0, 0);
        line_after = merge_write(line_before, late);
        env.wait_txn(older);
        env.wait_txn(younger);
        env.wait_txn(late);
        // On the edge build two of the four reads share a port, and a read of
        // another port may take the last merge slot before the second of them.
        // That read then returns after the fill, before or after the late write,
        // which the free order of two ports on one line allows.
        foreach (merged[k]) begin
          env.wait_txn(merged[k]);
          if (which_image(merged[k], line_before, line_after) < 0) begin
            tb_error($sformatf("line %010h: read %0d for the merge slots returned neither image",
                               x, k));
          end else if (which_image(merged[k], line_before, line_after) == 1) begin
            displaced++;
          end
        end

        first  = which_image(older, line_before, line_after);
        second = which_image(younger, line_before, line_after);
        if (first < 0 || second < 0) begin
          tb_error($sformatf("line %010h: a read returned neither image (%0d, %0d)", x, first,
                             second));
        end else if (first == 1 && second == 0) begin
          tb_error($sformatf(
                   "line %010h: the younger read of ID 2a returned the line before the write and the older one the line after it",
                   x));
        end
        if (first == 0 && second == 1) newer_first++;
      end
    end
    tb_info($sformatf("%0d cases had the write between the two reads", newer_first));
    tb_info($sformatf("%0d reads meant for the merge slots returned the line after the write",
                      displaced));
    finish_checks();
  endtask
endclass

// A read waits in the queue behind the full MSHR of its line. Misses to other lines of the
// same bank then enter the queue behind it, and must take free MSHRs long before that line's
// fill returns.
class hyd_test_model_head_rotation extends hyd_test_queue_base;
  function new(hyd_env e);
    super.new(e);
  endfunction

  task body();
    env.set_latency(400);
    wait_ready();
    start_monitors();
    start_mem_log();
    for (int s = 0; s < NumSlices; s++) begin
      addr_t x;
      line_t l;
      hyd_axi_txn w;
      hyd_axi_txn merged[$];
      hyd_axi_txn blocked;
      hyd_axi_txn others[$];
      longint from;
      longint fill;
      x = bank_line(s, 0, 400, 70 + s);
      l = line_of(x);
      from = tb_cycle;
      fill_merge_slots(x, s, w, merged);
      blocked = rd_line((s + 1) % NumReq, x, 0, 1, 0);
      blocked.id = 8'h31;
      wait_started(blocked);
      env.wait_cycles(4);
      for (int unsigned k = 0; k < 4; k++) begin
        others.push_back(rd_line((s + 2 + k) % NumReq, bank_line(s, 0, 410 + k, 70 + s), 0, 1,
                                 0));
      end
      wait_mem_event(MemEventFill, l, from, fill);
      foreach (others[k]) begin
        longint ar;
        ar = mem_event_after(MemEventAr, others[k].first_line(), from);
        if (ar < 0 || ar >= fill) begin
          tb_error($sformatf(
                   "slice %0d: miss %0d waited behind the blocked read (fill AR %0d, blocking fill %0d)",
                   s,
                   k,
                   ar,
                   fill
                   ));
        end
      end
      env.wait_txn(blocked);
      foreach (others[k]) env.wait_txn(others[k]);
      foreach (merged[k]) env.wait_txn(merged[k]);
      expect_line(blocked, merge_write(env.model.baseline(l), w), "read that waited for the full MSHR");
    end
    finish_checks();
  endtask
endclass

// Every MSHR of a slice busy, then two reads of one bank queued, A before B. The first freed
// MSHR is reserved for A, which must take it although the queue still holds B, and A's fill
// read must leave before B's.
class hyd_test_model_head_exempt extends hyd_test_queue_base;
  function new(hyd_env e);
    super.new(e);
  endfunction

  task body();
    env.set_latency(400);
    set_fills_in_order(1);
    wait_ready();
    start_monitors();
    start_mem_log();
    for (int s = 0; s < NumSlices; s++) begin
      hyd_axi_txn fillers[$];
      line_t filler_lines[$];
      hyd_axi_txn a;
      hyd_axi_txn b;
      longint from;
      longint first_fill;
      longint ar_a;
      longint ar_b;
      from = tb_cycle;
      fill_mshrs(s, 80 + s, 0, fillers, filler_lines);
      foreach (fillers[k]) wait_started(fillers[k]);
      env.wait_cycles(40);
      a = rd_line(0, bank_line(s, 0, 500, 80 + s), 0, 1, 0);
      wait_started(a);
      env.wait_cycles(4);
      b = rd_line(1 % NumReq, bank_line(s, 0, 501, 80 + s), 0, 1, 0);
      env.wait_txn(a);
      env.wait_txn(b);
      wait_all(fillers);

      first_fill = nth_fill(filler_lines, 0, from);
      ar_a = mem_event_after(MemEventAr, a.first_line(), from);
      ar_b = mem_event_after(MemEventAr, b.first_line(), from);
      tb_info($sformatf("slice %0d: first free near %0d, fill AR of A %0d, of B %0d", s, first_fill,
                        ar_a, ar_b));
      if (ar_a < 0 || ar_a < first_fill)
        tb_error($sformatf("slice %0d: read A's fill AR in cycle %0d, before any MSHR freed", s, ar_a));
      if (ar_b >= 0 && ar_a >= 0 && ar_b < ar_a)
        tb_error($sformatf("slice %0d: the younger queued read took an MSHR first", s));
    end
    finish_checks();
  endtask
endclass

// Every MSHR busy and a read queued. A new read of another line of the same bank arrives as
// MSHRs free. It enters the queue behind the waiting read and never takes an MSHR first.
class hyd_test_model_queue_order extends hyd_test_queue_base;
  function new(hyd_env e);
    super.new(e);
  endfunction

  task body();
    int unsigned offsets[$];
    offsets = '{0, 3, 6, 10, 20};
    env.set_latency(300);
    set_fills_in_order(1);
    wait_ready();
    start_monitors();
    start_mem_log();
    foreach (offsets[j]) begin
      int s;
      hyd_axi_txn fillers[$];
      line_t filler_lines[$];
      hyd_axi_txn queued;
      hyd_axi_txn late;
      longint from;
      longint first_fill;
      longint ar_queued;
      longint ar_late;
      s = j % NumSlices;
      from = tb_cycle;
      fill_mshrs(s, 90 + j, 0, fillers, filler_lines);
      foreach (fillers[k]) wait_started(fillers[k]);
      env.wait_cycles(40);
      queued = rd_line(0, bank_line(s, 1, 520 + j, 90 + j), 0, 1, 0);
      wait_started(queued);

      // The new read is aimed at the first free
      while (nth_fill(filler_lines, 0, from) < 0) env.wait_cycles(1);
      first_fill = nth_fill(filler_lines, 0, from);
      wait_until(first_fill + offsets[j]);
      late = rd_line((1 + j) % NumReq, bank_line(s, 1, 530 + j, 90 + j), 0, 1, 0);
      env.wait_txn(queued);
      env.wait_txn(late);
      wait_all(fillers);

      ar_queued = mem_event_after(MemEventAr, queued.first_line(), from);
      ar_late = mem_event_after(MemEventAr, late.first_line(), from);
      if (ar_queued < 0 || ar_late < 0)
        tb_error($sformatf("case %0d: a fill read is missing (%0d, %0d)", j, ar_queued, ar_late));
      else if (ar_late < ar_queued)
        tb_error($sformatf(
                 "case %0d: the new read took an MSHR in cycle %0d ahead of the queued read (%0d)",
                 j,
                 ar_late,
                 ar_queued
                 ));
    end
    finish_checks();
  endtask
endclass

// Every MSHR busy, then a partial write that waits for any MSHR and, after it, a queued read.
// A freed MSHR goes to the oldest waiter, so the order of their fill reads follows their
// order of arrival, in both orders. The fills return 40 cycles apart, so the two waiters'
// lookups never race.
class hyd_test_model_oldest_waiter extends hyd_test_queue_base;
  function new(hyd_env e);
    super.new(e);
  endfunction

  task body();
    env.set_latency(1600);
    set_fills_in_order(1);
    wait_ready();
    start_monitors();
    start_mem_log();
    for (int write_first = 0; write_first < 2; write_first++) begin
      for (int s = 0; s < NumSlices; s++) begin
        hyd_axi_txn fillers[$];
        line_t filler_lines[$];
        hyd_axi_txn w;
        hyd_axi_txn r;
        addr_t wa;
        addr_t ra;
        longint from;
        longint ar_w;
        longint ar_r;
        from = tb_cycle;
        wa = bank_line(s, 0, 600 + write_first, 100 + s);
        ra = bank_line(s, 1, 610 + write_first, 100 + s);
        fill_mshrs(s, 100 + 2 * s + write_first, 40, fillers, filler_lines);
        foreach (fillers[k]) wait_started(fillers[k]);
        env.wait_cycles(10);
        if (write_first) begin
          w = wr_bytes(0, wa + 32, 8, 0, 0);
          wait_started(w);
          env.wait_cycles(6);
          r = rd_line(1 % NumReq, ra, 0, 1, 0);
        end else begin
          r = rd_line(1 % NumReq, ra, 0, 1, 0);
          wait_started(r);
          env.wait_cycles(6);
          w = wr_bytes(0, wa + 32, 8, 0, 0);
        end
        env.wait_txn(w);
        env.wait_txn(r);
        wait_all(fillers);

        ar_w = mem_event_after(MemEventAr, line_of(wa), from);
        ar_r = mem_event_after(MemEventAr, line_of(ra), from);
        if (ar_w < 0 || ar_r < 0)
          tb_error($sformatf("slice %0d: a fill read is missing (%0d, %0d)", s, ar_w, ar_r));
        else if (write_first ? (ar_r < ar_w) : (ar_w < ar_r))
          tb_error($sformatf(
                   "slice %0d: the younger waiter's fill read (%0d) left before the older one's (%0d)",
                   s,
                   write_first ? ar_r : ar_w,
                   write_first ? ar_w : ar_r
                   ));
        r = rd_line(2 % NumReq, wa, 0, 1, 0);
        env.wait_txn(r);
        expect_line(r, merge_write(env.model.baseline(line_of(wa)), w), "line of the waiting write");
      end
    end
    finish_checks();
  endtask
endclass

// A reserved waiter that no longer needs a new MSHR. With every MSHR busy, a partial write to
// x waits for any MSHR, then read A of x and read B of y queue behind it. The first free goes to
// the write, which allocates x. The second is reserved for A, which merges into x's MSHR instead,
// so the reservation passes to B, whose fill read must leave before a third MSHR frees.
class hyd_test_model_pass_on extends hyd_test_queue_base;
  function new(hyd_env e);
    super.new(e);
  endfunction

  task body();
    env.set_latency(1600);
    set_fills_in_order(1);
    wait_ready();
    start_monitors();
    start_mem_log();
    for (int s = 0; s < NumSlices; s++) begin
      hyd_axi_txn fillers[$];
      line_t filler_lines[$];
      hyd_axi_txn w;
      hyd_axi_txn a;
      hyd_axi_txn b;
      addr_t x;
      addr_t y;
      longint from;
      longint third_fill;
      longint ar_b;
      from = tb_cycle;
      x = bank_line(s, 0, 700, 110 + s);
      y = bank_line(s, 0, 701, 110 + s);

      // Fillers 40 cycles apart with a long memory, so MSHRs free one at a time after the
      // waiters are in place
      fill_mshrs(s, 110 + s, 40, fillers, filler_lines);
      w = wr_bytes(0, x + 8, 16, 0, 0);
      wait_started(w);
      env.wait_cycles(6);
      a = rd_line(1 % NumReq, x, 0, 1, 0);
      wait_started(a);
      env.wait_cycles(6);
      b = rd_line(2 % NumReq, y, 0, 1, 0);
      env.wait_txn(w);
      env.wait_txn(a);
      env.wait_txn(b);
      wait_all(fillers);

      third_fill = nth_fill(filler_lines, 2, from);
      ar_b = mem_event_after(MemEventAr, line_of(y), from);
      tb_info($sformatf("slice %0d: third free near %0d, B's fill AR %0d", s, third_fill, ar_b));
      if (ar_b < 0 || (third_fill >= 0 && ar_b > third_fill + 8))
        tb_error($sformatf(
                 "slice %0d: read B waited past the third freed MSHR (fill AR %0d, third fill %0d)",
                 s,
                 ar_b,
                 third_fill
                 ));
      expect_line(a, merge_write(env.model.baseline(line_of(x)), w), "read merged behind the write");
    end
    finish_checks();
  endtask
endclass

// A read enters the queue behind a blocked head while MSHRs are free. The head leaves once its
// line's fill returns, and no MSHR frees after that, so the remaining head must see the free
// MSHRs without a reservation. The watchdog fails the test if it hangs.
class hyd_test_model_head_sees_free extends hyd_test_queue_base;
  function new(hyd_env e);
    super.new(e);
  endfunction

  task body();
    int unsigned delays[$];
    delays = '{0, 1, 2, 4, 8};
    env.set_latency(120);
    wait_ready();
    start_monitors();
    start_mem_log();
    foreach (delays[j]) begin
      int s;
      addr_t x;
      addr_t y;
      hyd_axi_txn w;
      hyd_axi_txn merged[$];
      hyd_axi_txn blocked;
      hyd_axi_txn behind;
      s = j % NumSlices;
      x = bank_line(s, 1, 800 + j, 120 + j);
      y = bank_line(s, 1, 810 + j, 120 + j);
      fill_merge_slots(x, j, w, merged);
      blocked = rd_line((j + 1) % NumReq, x, 0, 1, 0);
      wait_started(blocked);
      env.wait_cycles(delays[j]);
      behind = rd_line((j + 2) % NumReq, y, 0, 1, 0);
      env.wait_txn(blocked);
      env.wait_txn(behind);
      foreach (merged[k]) env.wait_txn(merged[k]);
      expect_line(behind, env.model.baseline(line_of(y)), "read queued behind the blocked head");
    end
    finish_checks();
  endtask
endclass

function automatic hyd_test_base create_queue_model_test(string name, hyd_env env);
  hyd_test_model_park_same_id park;
  hyd_test_model_head_rotation rotation;
  hyd_test_model_head_exempt exempt;
  hyd_test_model_queue_order order;
  hyd_test_model_oldest_waiter oldest;
  hyd_test_model_pass_on pass_on;
  hyd_test_model_head_sees_free sees_free;
  case (name)
    "model_park_same_id": begin
      park = new(env);
      return park;
    end
    "model_head_rotation": begin
      rotation = new(env);
      return rotation;
    end
    "model_head_exempt": begin
      exempt = new(env);
      return exempt;
    end
    "model_queue_order": begin
      order = new(env);
      return order;
    end
    "model_oldest_waiter": begin
      oldest = new(env);
      return oldest;
    end
    "model_pass_on": begin
      pass_on = new(env);
      return pass_on;
    end
    "model_head_sees_free": begin
      sees_free = new(env);
      return sees_free;
    end
    default: return create_cover_test(name, env);
  endcase
endfunction
