// Memory port testbench: random fills and write-backs against an AXI slave memory
`ifndef MEM_TB_CLIENTS
`define MEM_TB_CLIENTS 1
`endif
`ifndef MEM_TB_FIRST_SLICE
`define MEM_TB_FIRST_SLICE 2
`endif

module mem_tb;

  import hyd_pkg::*;
  import mem_tb_pkg::*;

  localparam int unsigned NumClients = `MEM_TB_CLIENTS;
  localparam int unsigned FirstSlice = `MEM_TB_FIRST_SLICE;
  localparam int unsigned RandomCycles = 12000;
  localparam int unsigned DrainLimit = 4000;
  localparam int unsigned BubbleLines = 48;
  localparam int unsigned HeldCycles = 1500;
  localparam int unsigned StormCycles = 1000;
  localparam int unsigned BurstMin = 5;
  localparam int unsigned BurstMax = 10;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic [NumClients-1:0] fill_req_valid;
  hyd_fill_req_t [NumClients-1:0] fill_req;
  logic [NumClients-1:0] fill_req_ready;
  logic [NumClients-1:0] fill_beat_valid;
  hyd_fill_beat_t [NumClients-1:0] fill_beat;
  logic [NumClients-1:0] wb_valid;
  hyd_wb_req_t [NumClients-1:0] wb;
  logic [NumClients-1:0] wb_ready;
  logic [NumClients-1:0] wb_done_valid;
  hyd_wb_done_t [NumClients-1:0] wb_done;
  hyd_mem_axi_req_t axi_req;
  hyd_mem_axi_rsp_t axi_rsp;
  hyd_err_event_t err;
  logic idle;

  always #5 clk = ~clk;

  hyd_mem_port #(
      .Cfg(HydArrayCfg),
      .NumClients(NumClients),
      .FirstSlice(FirstSlice)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .fill_req_valid_i(fill_req_valid),
      .fill_req_i(fill_req),
      .fill_req_ready_o(fill_req_ready),
      .fill_beat_valid_o(fill_beat_valid),
      .fill_beat_o(fill_beat),
      .wb_valid_i(wb_valid),
      .wb_i(wb),
      .wb_ready_o(wb_ready),
      .wb_done_valid_o(wb_done_valid),
      .wb_done_o(wb_done),
      .axi_req_o(axi_req),
      .axi_rsp_i(axi_rsp),
      .err_o(err),
      .idle_o(idle)
  );

  scoreboard board;
  axi_slave slave;
  slice_driver drivers[NumClients];
  int cycle;
  int w_first;
  int w_last;
  int w_beats;
  int max_tracker;
  bit tracker_filled;
  int same_cycle_fills;
  int compare_retries;
  int deferred_compares;
  int contests;
  int fill_since[NumClients];
  int passed;
  int failed;

  // Drive both slices and the memory for one cycle, then account for every handshake
  task automatic step();
    hyd_mem_axi_rsp_t rsp;
    @(negedge clk);
    cycle++;
    for (int c = 0; c < NumClients; c++) begin
      drivers[c].drive();
      fill_req_valid[c] = drivers[c].fill_valid;
      fill_req[c] = drivers[c].fill;
      wb_valid[c] = drivers[c].wb_valid;
      wb[c] = drivers[c].wb;
    end
    slave.drive(cycle, rsp);
    axi_rsp = rsp;
    #1;

    // Aim a write-back at the fill that is being compared with the tracker. A
    // slice never offers a write-back of a line whose fill it has handed over,
    // so the aim is withdrawn unless the port takes it in this cycle.
    if (dut.u_fill.compare_valid && cycle % 3 == 0) begin
      int c;
      bit aimed;
      c = int'(dut.u_fill.compare_entry.client);
      aimed = !drivers[c].wb_valid;
      drivers[c].compare_cycle_wb(dut.u_fill.compare_entry.line);
      aimed &= drivers[c].wb_valid;
      wb_valid[c] = drivers[c].wb_valid;
      wb[c] = drivers[c].wb;
      #1;
      if (aimed && !wb_ready[c]) begin
        drivers[c].wb_valid = 0;
        wb_valid[c] = 1'b0;
      end
    end
    #1;

    for (int c = 0; c < NumClients; c++) begin
      if (wb_valid[c] && wb_ready[c]) begin
        drivers[c].same_cycle_fill();
        fill_req_valid[c] = drivers[c].fill_valid;
        fill_req[c] = drivers[c].fill;
      end
    end
    for (int c = 0; c < NumClients; c++) begin
      if (fill_req_valid[c] && fill_since[c] < 0) fill_since[c] = cycle;
    end
    #1;

    // Outputs toward the slices
    for (int c = 0; c < NumClients; c++) begin
      if (fill_beat_valid[c]) begin
        bit done;
        board.check_fill_beat(c, fill_beat[c], done);
        if (done) drivers[c].fill_done(int'(fill_beat[c].mshr));
      end
      if (wb_done_valid[c]) board.check_wb_done(c, wb_done[c]);
    end
    if (err.valid) board.check_err(err);

    // Handshakes: write-backs first, so a fill taken in the same cycle sees them
    for (int c = 0; c < NumClients; c++) begin
      if (wb_valid[c] && wb_ready[c]) begin
        board.on_wb_accept(c, wb[c], cycle);
        drivers[c].wb_valid = 0;
        drivers[c].wbs_sent++;
      end
    end
    for (int c = 0; c < NumClients; c++) begin
      if (fill_req_valid[c] && fill_req_ready[c]) begin
        if (wb_valid[c] && wb_ready[c] && wb[c].line == fill_req[c].line) same_cycle_fills++;
        board.on_fill_accept(c, fill_req[c], cycle, fill_since[c]);
        fill_since[c] = -1;
        drivers[c].fill_valid = 0;
        drivers[c].fills_sent++;
      end
    end
    // A compare counts once the fill leaves its intake register
    if (dut.u_fill.compare_valid && (|dut.u_fill.intake_take)) begin
      board.on_compare(int'(dut.u_fill.compare_entry.client), int'(dut.u_fill.compare_entry.mshr),
                       cycle);
    end
    if (dut.u_fill.compare_valid && dut.u_fill.compare_deferred) begin
      int c;
      c = int'(dut.u_fill.compare_entry.client);
      if (wb_valid[c] && wb_ready[c]) deferred_compares++;
    end
    if (axi_req.w_valid && axi_rsp.w_ready) begin
      if (w_beats == 0) w_first = cycle;
      w_last = cycle;
      w_beats++;
    end
    slave.observe(cycle, axi_req, axi_rsp);
    if (dut.u_fill.compare_valid && !(|dut.u_fill.intake_take)) compare_retries++;
    if (dut.u_fill.contest) contests++;
    if (board.in_flight.size() > max_tracker) max_tracker = board.in_flight.size();
    tracker_filled |= dut.tracker_full_q;
  endtask

  typedef struct {
    line_t line;
    int    since;
    bit    victim;
  } queued_fill_t;

  queued_fill_t fill_queue[NumClients][$];
  int victims_queued;

  function automatic line_t fresh_line(int c);
    return line_t'(($urandom_range(0, 1 << 24) << 1) | c);
  endfunction

  function automatic void queue_fill(int c, line_t line, bit victim);
    fill_queue[c].push_back('{line: line, since: cycle + 1, victim: victim});
    victims_queued += int'(victim);
  endfunction

  // One cycle in which each client offers the oldest fill of its queue. A fill
  // counts from the cycle it was queued, as it would in the slice.
  task automatic queued_step();
    for (int c = 0; c < NumClients; c++) begin
      if (!drivers[c].fill_valid && fill_queue[c].size() > 0) begin
        if (drivers[c].start_fill(fill_queue[c][0].line)) begin
          fill_since[c] = fill_queue[c][0].since;
          victims_queued -= int'(fill_queue[c][0].victim);
          void'(fill_queue[c].pop_front());
        end
      end
    end
    step();
  endtask

  // Held burst: client 0 writes back some lines and refetches them all while
  // their B is slow. Every client then asks for four other lines, and more at
  // random, until the last held fill has gone.
  task automatic held_burst(int unsigned count);
    line_t victims[$];
    int waited;

    set_traffic(0, 0);
    while (victims.size() < count) begin
      line_t line;
      bit seen;
      line = fresh_line(0);
      seen = 0;
      foreach (victims[i]) seen |= victims[i] == line;
      if (!seen) victims.push_back(line);
    end

    foreach (victims[i]) begin
      drivers[0].start_wb(victims[i]);
      do step(); while (drivers[0].wb_valid);
    end
    repeat (60) step();

    foreach (victims[i]) queue_fill(0, victims[i], 1);
    repeat (20) queued_step();

    for (int c = 0; c < NumClients; c++) begin
      repeat (4) queue_fill(c, fresh_line(c), 0);
    end
    waited = 0;
    while ((victims_queued > 0 || board.held_waiting() > 0) && waited < DrainLimit) begin
      for (int c = 0; c < NumClients; c++) begin
        if (chance(10)) queue_fill(c, fresh_line(c), 0);
      end
      queued_step();
      waited++;
    end
    for (int c = 0; c < NumClients; c++) begin
      while (fill_queue[c].size() > 0) queued_step();
    end
    drain($sformatf("held burst of %0d", count));
  endtask

  task automatic set_traffic(bit fills, bit wbs);
    for (int c = 0; c < NumClients; c++) begin
      drivers[c].enable_fill = fills;
      drivers[c].enable_wb   = wbs;
    end
  endtask

  task automatic drain(string phase);
    int waited;
    set_traffic(0, 0);
    waited = 0;
    while (waited < DrainLimit) begin
      bit presented;
      presented = 0;
      for (int c = 0; c < NumClients; c++)
      presented |= drivers[c].fill_valid || drivers[c].wb_valid;
      if (!presented && board.drained() && slave.idle() && idle) break;
      step();
      waited++;
    end
    repeat (4) step();
    if (!idle || !board.drained() || board.err_expect.size() != 0) begin
      board.fail($sformatf(
                 "%s: not drained (idle %0d, scoreboard %0d, errors left %0d)",
                 phase,
                 idle,
                 board.drained(),
                 board.err_expect.size()
                 ));
    end
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    board = new(FirstSlice, NumClients);
    slave = new(board);
    for (int c = 0; c < NumClients; c++) drivers[c] = new(c, board, 24);
    fill_req_valid = '0;
    wb_valid = '0;
    fill_req = '0;
    wb = '0;
    axi_rsp = '0;
    cycle = 0;
    w_beats = 0;
    max_tracker = 0;
    tracker_filled = 0;
    same_cycle_fills = 0;
    compare_retries = 0;
    deferred_compares = 0;
    contests = 0;
    foreach (fill_since[c]) fill_since[c] = -1;
    passed = 0;
    failed = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Write drain: back-to-back lines with a memory that never pushes back
    slave.aw_ready_percent = 100;
    slave.w_ready_percent = 100;
    slave.write_latency_min = 10;
    slave.write_latency_max = 20;
    slave.write_error_percent = 0;
    set_traffic(0, 1);
    for (int c = 0; c < NumClients; c++) drivers[c].wb_percent = 100;
    while (board.writes_done + board.in_flight.size() < BubbleLines) step();
    set_traffic(0, 0);
    drain("write drain");
    if (w_last - w_first + 1 != w_beats) begin
      board.fail($sformatf(
                 "W idled %0d cycles between back-to-back lines", w_last - w_first + 1 - w_beats));
    end
    $display("MEASURE w_drain_idle %0d cycles", w_last - w_first + 1 - w_beats);
    if (board.errors == 0) passed++;
    else failed++;

    // Held fills: slow B keeps refetched lines waiting, and fills of other
    // lines must still reach AR within a few cycles
    begin
      int errors_before;
      errors_before = board.errors;
      slave.ar_ready_percent = 100;
      slave.aw_ready_percent = 100;
      slave.w_ready_percent = 100;
      slave.read_latency_max = 20;
      slave.write_latency_min = 300;
      slave.write_latency_max = 400;
      slave.read_error_percent = 0;
      slave.write_error_percent = 0;
      for (int c = 0; c < NumClients; c++) begin
        drivers[c].fill_percent = 60;
        drivers[c].wb_percent = 30;
        drivers[c].fresh_percent = 50;
        drivers[c].same_cycle_percent = 80;
      end
      board.check_fill_latency = 1;
      set_traffic(1, 1);
      repeat (HeldCycles) step();
      board.check_fill_latency = 0;
      drain("held fills");
      for (int c = 0; c < NumClients; c++) begin
        drivers[c].fresh_percent = 0;
        drivers[c].same_cycle_percent = 50;
      end
      $display("MEASURE held_fills %0d overtaken %0d max_free_latency %0d", board.held_fills,
               board.overtakes, board.max_free_latency);
      if (board.held_fills == 0 || board.overtakes == 0) begin
        board.fail("no fill passed a fill held for its line's B");
      end
      if (board.errors == errors_before) passed++;
      else failed++;
    end

    // Held bursts: more fills wait for B than a slice has write-backs in
    // flight, and neither they nor fresh fills may be kept from AR
    begin
      int errors_before;
      int overtakes_before;
      int held_before;
      int contests_before;
      errors_before = board.errors;
      contests_before = contests;
      overtakes_before = board.overtakes;
      held_before = board.held_fills;
      slave.read_latency_min = 20;
      slave.read_latency_max = 20;
      slave.write_latency_min = 600;
      slave.write_latency_max = 700;
      board.max_free_latency = 0;
      board.check_fill_latency = 1;
      board.check_held_latency = 1;
      for (int unsigned count = BurstMin; count <= BurstMax; count++) held_burst(count);
      board.check_fill_latency = 0;
      board.check_held_latency = 0;
      slave.read_latency_min   = 4;
      $display(
          "MEASURE held_burst held %0d overtaken %0d contests %0d max_free_latency %0d max_held_latency %0d",
          board.held_fills - held_before, board.overtakes - overtakes_before,
          contests - contests_before, board.max_free_latency, board.max_held_latency);
      if (board.held_fills - held_before != (BurstMin + BurstMax) * (BurstMax - BurstMin + 1) / 2) begin
        board.fail("held burst: not every refetch was held");
      end
      if (board.overtakes == overtakes_before) board.fail("held burst: no fill passed a held fill");
      if (contests == contests_before) board.fail("held burst: no released fill met a fresh one");
      if (board.errors == errors_before) passed++;
      else failed++;
    end

    // Error storm: every read and write fails, so R and B error events meet in
    // most cycles and none may be lost
    begin
      int errors_before;
      errors_before = board.errors;
      slave.read_latency_max = 8;
      slave.write_latency_min = 2;
      slave.write_latency_max = 8;
      slave.read_error_percent = 100;
      slave.write_error_percent = 100;
      for (int c = 0; c < NumClients; c++) begin
        drivers[c].fill_percent = 90;
        drivers[c].wb_percent   = 90;
      end
      set_traffic(1, 1);
      repeat (StormCycles) step();
      drain("error storm");
      $display("MEASURE storm_events fill %0d write %0d, stalls R %0d B %0d", board.fill_errors,
               board.write_errors, slave.r_stall_cycles, slave.b_stall_cycles);
      if (board.errors == errors_before) passed++;
      else failed++;
    end

    // Random traffic with backpressure, errors and phases of slow B
    for (int phase = 0; phase < RandomCycles / 1000; phase++) begin
      int errors_before;
      errors_before = board.errors;
      slave.ar_ready_percent = $urandom_range(20, 100);
      slave.aw_ready_percent = $urandom_range(20, 100);
      slave.w_ready_percent = $urandom_range(20, 100);
      slave.read_latency_max = $urandom_range(4, 80);
      slave.write_latency_min = (phase % 4 == 3) ? 300 : 2;
      slave.write_latency_max = (phase % 4 == 3) ? 400 : $urandom_range(4, 80);
      slave.read_error_percent = $urandom_range(0, 4);
      slave.write_error_percent = $urandom_range(0, 4);
      for (int c = 0; c < NumClients; c++) begin
        drivers[c].fill_percent = $urandom_range(10, 90);
        drivers[c].wb_percent   = (phase % 4 == 3) ? 90 : $urandom_range(10, 90);
      end
      set_traffic(1, 1);
      repeat (1000) step();
      if (phase % 4 == 3) drain("slow B");
      if (board.errors == errors_before) passed++;
      else failed++;
    end
    drain("final");

    $display("MEASURE fills %0d", board.fills_done);
    $display("MEASURE writes %0d", board.writes_done);
    $display("MEASURE fill_error_beats %0d", board.fill_errors);
    $display("MEASURE write_errors %0d", board.write_errors);
    $display("MEASURE writes_in_flight_max %0d", max_tracker);
    $display("MEASURE same_cycle_fills %0d", same_cycle_fills);
    $display("MEASURE compare_retries %0d cycles", compare_retries);
    $display("MEASURE deferred_compares %0d", deferred_compares);
    $display("MEASURE unchecked_fills %0d", board.either_data_fills);
    if (board.fills_done < 500 || board.writes_done < 500) begin
      board.fail("too little traffic");
    end
    if (!tracker_filled) board.fail("the tracker never filled");
    if (same_cycle_fills == 0) board.fail("no fill was taken with its line's write-back");
    if (deferred_compares == 0) board.fail("no write-back was taken in its fill's compare cycle");
    if (board.errors != 0) begin
      failed++;
      $error("mem_tb: %0d errors", board.errors);
    end
    $display("mem_tb clients %0d: %0d passed, %0d failed", NumClients, passed, failed);
    $finish;
  end

  initial begin
    #50_000_000;
    $error("mem_tb: watchdog");
    $finish;
  end

endmodule
