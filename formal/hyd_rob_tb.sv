// Random pieces, beats and R backpressure through the reorder buffer properties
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
  logic beat_valid;
  logic [IdxWidth-1:0] beat_entry;
  logic beat_half;
  logic beat_err;
  logic [DataWidth-1:0] beat_data;
  logic r_ready;
  logic track;
  logic free_valid;
  logic [IdxWidth-1:0] free_idx;
  logic [Entries-1:0][1:0] owed;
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
      .beat_valid_i  (beat_valid),
      .beat_entry_i  (beat_entry),
      .beat_half_i   (beat_half),
      .beat_err_i    (beat_err),
      .beat_data_i   (beat_data),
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

  // Any owed half of any entry, picked from a random start
  task automatic draw_beat(int unsigned percent);
    int unsigned first;
    beat_valid = 1'b0;
    beat_entry = '0;
    beat_half  = 1'b0;
    if (($urandom % 100) >= percent) begin
      return;
    end
    first = $urandom % (2 * Entries);
    for (int unsigned step = 0; step < 2 * Entries; step++) begin
      int unsigned pick = (first + step) % (2 * Entries);
      if (owed[pick/2][pick%2]) begin
        beat_valid = 1'b1;
        beat_entry = IdxWidth'(pick / 2);
        beat_half  = 1'(pick % 2);
        break;
      end
    end
  endtask

  // Stimulus
  int unsigned pieces;
  int unsigned beats;
  int unsigned pops;
  int unsigned alloc_percent;
  int unsigned beat_percent;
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
    beat_valid = 1'b0;
    beat_entry = '0;
    beat_half = 1'b0;
    beat_err = 1'b0;
    beat_data = '0;
    r_ready = 1'b0;
    track = 1'b0;
    pieces = 0;
    beats = 0;
    pops = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Rates change by phase, so the buffer runs full, runs dry and backs up on R
    for (int unsigned phase = 0; phase < NumPhases; phase++) begin
      alloc_percent = 5 + ($urandom % 96);
      beat_percent  = 5 + ($urandom % 96);
      ready_percent = ($urandom % 4 == 0) ? 100 : 5 + ($urandom % 96);
      for (int unsigned cycle = 0; cycle < PhaseCycles; cycle++) begin
        draw_piece();
        alloc = free_valid && ($urandom % 100) < alloc_percent;
        draw_beat(beat_percent);
        beat_err = ($urandom % 8) == 0;
        for (int word = 0; word < DataWidth / 32; word++) begin
          beat_data[word*32+:32] = $urandom;
        end
        r_ready = ($urandom % 100) < ready_percent;
        track   = ($urandom % 3) == 0;
        pieces += alloc;
        beats += beat_valid;
        pops += r_valid && r_ready;
        @(negedge clk);
      end
    end

    // Drain
    alloc   = 1'b0;
    r_ready = 1'b1;
    for (int unsigned cycle = 0; cycle < 4 * Entries * MaxBeats; cycle++) begin
      draw_beat(100);
      pops += r_valid && r_ready;
      @(negedge clk);
    end
    beat_valid = 1'b0;
    repeat (4) @(negedge clk);
    if (!u_prop.idle) begin
      $error("reorder buffer not idle after the drain");
    end
    $display("%0d pieces, %0d beats in, %0d beats out", pieces, beats, pops);
    $display("PASS rob_properties");
    $finish;
  end

endmodule
