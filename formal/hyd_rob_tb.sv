// Random pieces, lines and R backpressure through the reorder buffer properties
module hyd_rob_tb;
  import hyd_pkg::*;

  localparam int unsigned Entries = HydReducedCfg.RobEntries;
  localparam int unsigned IdxWidth = $clog2(Entries);
  localparam int unsigned IdBits = 2;
  localparam int unsigned MaxBeats = 8;
  localparam int unsigned NumPhases = 40;
  localparam int unsigned PhaseCycles = 1000;

  logic clk;
  logic rst_n;
  logic alloc;
  logic [IdBits-1:0] alloc_id;
  logic [LineOffsetWidth-1:0] alloc_offset;
  logic [2:0] alloc_size;
  logic [LineOffsetWidth-1:0] alloc_wrap;
  logic [LineOffsetWidth:0] alloc_beats;
  logic alloc_last;
  logic line_valid;
  logic [IdxWidth-1:0] line_entry;
  logic [BeatsPerLine-1:0] line_err;
  logic [LineDataWidth-1:0] line_data;
  logic r_ready;
  logic track;
  logic free_valid;
  logic [IdxWidth-1:0] free_idx;
  logic [Entries-1:0] owed;
  logic r_valid;

  hyd_rob_prop #(
      .Entries (Entries),
      .IdBits  (IdBits),
      .MaxBeats(MaxBeats)
  ) u_prop (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .alloc_i       (alloc),
      .alloc_id_i    (alloc_id),
      .alloc_offset_i(alloc_offset),
      .alloc_size_i  (alloc_size),
      .alloc_wrap_i  (alloc_wrap),
      .alloc_beats_i (alloc_beats),
      .alloc_last_i  (alloc_last),
      .line_valid_i  (line_valid),
      .line_entry_i  (line_entry),
      .line_err_i    (line_err),
      .line_data_i   (line_data),
      .r_ready_i     (r_ready),
      .track_i       (track),
      .free_valid_o  (free_valid),
      .free_idx_o    (free_idx),
      .owed_o        (owed),
      .r_valid_o     (r_valid)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // A burst piece as the port cuts it: INCR or WRAP steps through the line,
  // FIXED stays on one address
  task automatic draw_piece();
    logic [LineOffsetWidth-1:0] bytes;
    alloc_id = IdBits'($urandom);
    alloc_size = 3'($urandom % 6);
    bytes = LineOffsetWidth'(1) << alloc_size;
    alloc_offset = LineOffsetWidth'($urandom) & ~(bytes - 1'b1);
    case ($urandom % 3)
      0: alloc_wrap = '0;
      1: alloc_wrap = '1;
      default: alloc_wrap = LineOffsetWidth'($urandom) | bytes;
    endcase
    alloc_beats = (LineOffsetWidth + 1)'(1 + $urandom % MaxBeats);
    alloc_last  = 1'($urandom);
  endtask

  // The line of any entry that owes one, picked from a random start
  task automatic draw_line(int unsigned percent);
    int unsigned first;
    line_valid = 1'b0;
    line_entry = '0;
    if (($urandom % 100) >= percent) begin
      return;
    end
    first = $urandom % Entries;
    for (int unsigned step = 0; step < Entries; step++) begin
      int unsigned pick = (first + step) % Entries;
      if (owed[pick]) begin
        line_valid = 1'b1;
        line_entry = IdxWidth'(pick);
        break;
      end
    end
  endtask

  // Stimulus
  int unsigned pieces;
  int unsigned lines;
  int unsigned pops;
  int unsigned alloc_percent;
  int unsigned line_percent;
  int unsigned ready_percent;

  initial begin
    rst_n = 1'b0;
    alloc = 1'b0;
    alloc_id = '0;
    alloc_offset = '0;
    alloc_size = '0;
    alloc_wrap = '0;
    alloc_beats = '0;
    alloc_last = 1'b0;
    line_valid = 1'b0;
    line_entry = '0;
    line_err = '0;
    line_data = '0;
    r_ready = 1'b0;
    track = 1'b0;
    pieces = 0;
    lines = 0;
    pops = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Rates change by phase, so the buffer runs full, runs dry and backs up on R
    for (int unsigned phase = 0; phase < NumPhases; phase++) begin
      alloc_percent = 5 + ($urandom % 96);
      line_percent  = 5 + ($urandom % 96);
      ready_percent = ($urandom % 4 == 0) ? 100 : 5 + ($urandom % 96);
      for (int unsigned cycle = 0; cycle < PhaseCycles; cycle++) begin
        draw_piece();
        alloc = free_valid && ($urandom % 100) < alloc_percent;
        draw_line(line_percent);
        for (int half = 0; half < BeatsPerLine; half++) begin
          line_err[half] = ($urandom % 8) == 0;
        end
        for (int word = 0; word < LineDataWidth / 32; word++) begin
          line_data[word*32+:32] = $urandom;
        end
        r_ready = ($urandom % 100) < ready_percent;
        track   = ($urandom % 3) == 0;
        pieces += alloc;
        lines += line_valid;
        pops += r_valid && r_ready;
        @(negedge clk);
      end
    end

    // Drain
    alloc   = 1'b0;
    r_ready = 1'b1;
    for (int unsigned cycle = 0; cycle < 4 * Entries * MaxBeats; cycle++) begin
      draw_line(100);
      pops += r_valid && r_ready;
      @(negedge clk);
    end
    line_valid = 1'b0;
    repeat (4) @(negedge clk);
    if (!u_prop.idle) begin
      $error("reorder buffer not idle after the drain");
    end
    $display("%0d pieces, %0d lines in, %0d beats out", pieces, lines, pops);
    $display("%0d waits passed by other pieces, at most %0d pieces ahead of one",
             u_prop.passed_waits, u_prop.most_waited);
    $display("PASS rob_properties");
    $finish;
  end

endmodule
