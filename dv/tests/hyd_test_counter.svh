// Statistics counters and error events

class hyd_test_counter_base extends hyd_test_ext;
  longint unsigned want_hits  [NumPartitions];
  longint unsigned want_misses[NumPartitions];

  function new(hyd_env e);
    super.new(e);
  endfunction

  // One 32-byte read of a line, counted as the model sees it before the read
  function hyd_axi_txn counted_read(int port, addr_t a, int unsigned part);
    int counted_part;
    bit stash;
    int win;
    pm.classify(port, a, part_user(part), counted_part, stash, win);
    if (pm.lines.exists(line_of(a))) want_hits[counted_part]++;
    else want_misses[counted_part]++;
    return rd_bytes(port, a, 5, part_user(part));
  endfunction

  task expect_read_counters(string phase);
    for (int p = 0; p < NumPartitions; p++) begin
      expect_reg(OffCntReadHit + CntStride * p, 32'(want_hits[p]), '1, $sformatf(
                 "%s: CNT_READ_HIT %0d", phase, p));
      expect_reg(OffCntReadMiss + CntStride * p, 32'(want_misses[p]), '1, $sformatf(
                 "%s: CNT_READ_MISS %0d", phase, p));
    end
  endtask

  // Spread of the AR handshakes of a list, for the log
  function void report_rate(string name, ref hyd_axi_txn list[$]);
    longint first;
    longint last;
    first = -1;
    last  = -1;
    foreach (list[i]) begin
      if (first < 0 || list[i].t_ax < first) first = list[i].t_ax;
      if (list[i].t_ax > last) last = list[i].t_ax;
    end
    if (last > first)
      tb_measure(name, real'(list.size()) / real'(last - first + 1), "reads per cycle");
  endfunction
endclass

// Both banks of a slice read one partition in every cycle, hits and then misses.
// A port takes about one of these reads every two cycles, so every port reads the
// slice of the phase and alternates between its banks. That keeps both banks of
// the array build's slice busy in every cycle, and the three ports of the edge
// build keep them busy in three cycles of four.
class hyd_test_counter_both_banks extends hyd_test_counter_base;
  localparam int unsigned Part = 5;
  localparam int unsigned SetsPerBank = 16;
  localparam int unsigned HitReads = 1000;
  localparam int unsigned MissTags = 3;
  localparam int unsigned TagsPerPort = 1 + MissTags;

  function new(hyd_env e);
    super.new(e);
  endfunction

  // Ports p and p + 2 share the sets of the slice and use tags of their own
  function addr_t line_addr(int port, int phase, int unsigned n, int unsigned tag);
    int unsigned set;
    set = 2 * (n % SetsPerBank) + (n + port) % 2;
    return addr_of(phase % NumSlices, set, 1 + TagsPerPort * (port / 2) + tag);
  endfunction

  task read_phase(string name, int phase, int unsigned tag_first, int unsigned tags,
                  int unsigned reads_per_port);
    hyd_axi_txn list[$];
    for (int unsigned n = 0; n < reads_per_port; n++) begin
      for (int port = 0; port < NumReq; port++) begin
        addr_t a;
        a = line_addr(port, phase, n, tag_first + (n / SetsPerBank) % tags);
        list.push_back(counted_read(port, a + addr_t'(32 * (n % 2)), Part));
      end
    end
    wait_all(list);
    report_rate(name, list);
    quiesce();
  endtask

  task body();
    wait_ready();
    start_monitors();
    set_part(Part, 16'hff00);

    // Every line of the hit phase is installed by a first read that misses
    for (int phase = 0; phase < NumSlices; phase++) begin
      read_phase($sformatf("counter_install_rate_%0d", phase), phase, 0, 1, SetsPerBank);
    end
    expect_read_counters("after installing");
    check_caps("after installing", 1);

    for (int phase = 0; phase < NumSlices; phase++) begin
      read_phase($sformatf("counter_hit_rate_%0d", phase), phase, 0, 1, HitReads);
    end
    expect_read_counters("after the hits");

    // Each line read once, filling eight ways of every set used
    for (int phase = 0; phase < NumSlices; phase++) begin
      read_phase($sformatf("counter_miss_rate_%0d", phase), phase, 1, MissTags,
                 SetsPerBank * MissTags);
    end
    expect_read_counters("after the misses");
    check_caps("after the misses", 1);
    finish_checks();
  endtask
endclass

// Single-bit data errors in both banks of a slice in consecutive cycles. Each read
// of a line from the data array that corrects a word counts one, and the log
// keeps the error of the read that went first.
class hyd_test_counter_error_burst extends hyd_test_counter_base;
  localparam int unsigned Part = 7;
  localparam int unsigned Way = 8;
  localparam int unsigned LinesPerBank = 4;
  localparam int unsigned Rounds = 6;

  function new(hyd_env e);
    super.new(e);
  endfunction

  task expect_first(int unsigned slice, addr_t a);
    bit [31:0] want;
    want = 32'h1 | (32'(ErrKindCorrected) << 4) | (32'(slice) << 8) | (32'(Way) << 12) |
        (32'(set_of(a)) << 16);
    expect_reg(OffErrLogInfo, want, 32'h03ff_f371, "ERR_LOG_INFO:");
    expect_reg(OffErrLogAddrLo, {a[31:6], 6'b0}, '1, "ERR_LOG_ADDR_LO:");
    expect_reg(OffErrLogAddrHi, 32'(a[39:32]), '1, "ERR_LOG_ADDR_HI:");
  endtask

  task body();
    wait_ready();
    start_monitors();
    set_part(Part, 16'h1 << Way);
    for (int unsigned s = 0; s < NumSlices; s++) begin
      addr_t lines[BanksPerSlice][$];
      hyd_axi_txn first;
      hyd_axi_txn list[$];
      int unsigned reads;

      // Arm the injection before each full-line write, one line at a time
      for (int unsigned bank = 0; bank < BanksPerSlice; bank++) begin
        for (int unsigned k = 0; k < LinesPerBank; k++) begin
          hyd_axi_txn w;
          addr_t a;
          a = addr_of(s, 300 + 2 * (k + 8 * s) + bank, 9);
          lines[bank].push_back(a);
          wr(OffErrInject, s);
          w = wr_line(0, a, part_user(Part));
          env.wait_txn(w);
          quiesce();
        end
      end
      clear_errors();

      // The first read goes alone, the rest follow in both banks back to back
      first = rd_bytes(0, lines[0][0], 5, part_user(Part));
      while (first.t_ax < 0) env.wait_cycles(1);
      list.push_back(first);
      reads = 1;
      for (int unsigned n = 0; n < Rounds * LinesPerBank; n++) begin
        for (int port = 0; port < NumReq; port++) begin
          addr_t a;
          a = lines[(n+port)%2][(n+port/2)%LinesPerBank];
          list.push_back(rd_bytes(port, a + addr_t'(32 * (n % 2)), 5, part_user(Part)));
          reads++;
        end
      end
      wait_all(list);
      report_rate($sformatf("error_burst_rate_%0d", s), list);
      quiesce();

      expect_reg(OffErrCount, reads, '1, $sformatf("slice %0d: ERR_COUNT of corrected errors:", s));
      for (int k = 1; k < 5; k++) begin
        expect_reg(OffErrCount + 4 * k, 0, '1, $sformatf("slice %0d: ERR_COUNT %0d:", s, k));
      end
      expect_reg(OffErrStatus, 32'h1, 32'h1f, "ERR_STATUS:");
      expect_first(s, lines[0][0]);
    end
    clear_errors();
    finish_checks();
  endtask
endclass

function automatic hyd_test_base create_counter_test(string name, hyd_env env);
  hyd_test_counter_both_banks  both_banks;
  hyd_test_counter_error_burst error_burst;
  case (name)
    "counter_both_banks": begin
      both_banks = new(env);
      return both_banks;
    end
    "counter_error_burst": begin
      error_burst = new(env);
      return error_burst;
    end
    default: return create_mutant_test(name, env);
  endcase
endfunction
