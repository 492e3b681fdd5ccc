// Stash window match and request attributes for one line
//
// All 32 windows are compared against the real line address in parallel and
// the lowest-numbered enabled hit wins. The winner decides the partition and
// the event, otherwise AxUSER or the port's default partition does.
module hyd_port_window (
    input  logic                     [hyd_pkg::LineAddrWidth-1:0] line_i,
    input  logic                                                  write_i,
    input  logic                     [ hyd_pkg::ReqUserWidth-1:0] user_i,
    input  hyd_pkg::hyd_window_cfg_t [   hyd_pkg::NumWindows-1:0] windows_i,
    input  logic                     [  hyd_pkg::PartIdWidth-1:0] default_part_i,
    output logic                     [  hyd_pkg::PartIdWidth-1:0] part_o,
    output logic                                                  stash_o,
    output logic                                                  window_hit_o,
    output logic                     [ hyd_pkg::EventIdWidth-1:0] event_id_o,
    output logic                                                  event_en_o
);

  import hyd_pkg::*;

  // Window sizes run from one line (64 B) to 2^14 lines (1 MiB)
  localparam int unsigned MaxLinesLog2 = 14;
  localparam int unsigned SizeLog2Min = LineOffsetWidth;
  localparam int unsigned SizeLog2Max = SizeLog2Min + MaxLinesLog2;

  logic [NumWindows-1:0] hit;
  logic [WindowIdWidth-1:0] winner;
  logic any_hit;
  logic user_part_valid;

  // Window compare
  always_comb begin
    for (int unsigned w = 0; w < NumWindows; w++) begin
      logic [LineAddrWidth-1:0] low_lines;
      int unsigned lines_log2;
      if (windows_i[w].size_log2 <= WindowSizeWidth'(SizeLog2Min)) begin
        lines_log2 = 0;
      end else if (windows_i[w].size_log2 >= WindowSizeWidth'(SizeLog2Max)) begin
        lines_log2 = MaxLinesLog2;
      end else begin
        lines_log2 = int'(windows_i[w].size_log2) - SizeLog2Min;
      end
      for (int unsigned b = 0; b < LineAddrWidth; b++) begin
        low_lines[b] = (b < lines_log2);
      end
      hit[w] = windows_i[w].enable && (((line_i ^ windows_i[w].base) & ~low_lines) == '0);
    end
  end

  // Lowest index wins
  always_comb begin
    winner = '0;
    for (int w = NumWindows - 1; w >= 0; w--) begin
      if (hit[w]) begin
        winner = WindowIdWidth'(w);
      end
    end
  end

  assign any_hit = |hit;
  assign user_part_valid = user_i[UserPartValidBit];

  // Attributes
  always_comb begin
    if (any_hit) begin
      part_o = windows_i[winner].part;
    end else if (user_part_valid) begin
      part_o = user_i[UserPartLsb+:PartIdWidth];
    end else begin
      part_o = default_part_i;
    end
  end

  assign stash_o = any_hit || user_i[UserStashBit];
  assign window_hit_o = any_hit;
  assign event_id_o = any_hit ? windows_i[winner].event_id : '0;
  assign event_en_o = write_i && any_hit && !user_part_valid;

endmodule
