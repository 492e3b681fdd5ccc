// Per-partition counters summed over slices. Each slice reports 0 to 2 read hits
// and read misses per partition and cycle, which we register once, add over the
// slices and accumulate in saturating counters. The line counts (valid, dirty and
// stash) are the slices' own levels, captured in the read cycle of a transfer and
// summed in its check cycle.
module hyd_regs_counters #(
    parameter hyd_pkg::hyd_cfg_t Cfg = hyd_pkg::HydArrayCfg
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [Cfg.NumSlices-1:0][hyd_pkg::NumPartitions-1:0][hyd_pkg::SliceReadCountWidth-1:0]
        read_hit_i,
    input logic [Cfg.NumSlices-1:0][hyd_pkg::NumPartitions-1:0][hyd_pkg::SliceReadCountWidth-1:0]
        read_miss_i,
    input hyd_pkg::hyd_part_count_t [Cfg.NumSlices-1:0][hyd_pkg::NumPartitions-1:0] line_count_i,
    input logic [hyd_pkg::NumPartitions-1:0] hit_clear_i,
    input logic [hyd_pkg::NumPartitions-1:0] miss_clear_i,
    input logic [hyd_pkg::PartIdWidth-1:0] read_index_i,
    input logic read_valid_lines_i,
    input logic read_dirty_lines_i,
    input logic read_stash_lines_i,
    input logic read_hits_i,
    input logic read_misses_i,
    input logic capture_i,
    output logic [hyd_regs_pkg::RegDataWidth-1:0] read_word_o,
    output logic [hyd_regs_pkg::RegDataWidth-1:0] level_word_o
);

  import hyd_pkg::*;
  import hyd_regs_pkg::*;

  localparam int unsigned NumSlices = Cfg.NumSlices;
  localparam int unsigned IncWidth = $clog2(NumSlices * BanksPerSlice + 1);
  localparam int unsigned LevelWidth = LineCountWidth + $clog2(NumSlices);

  // Counts are registered once because the slices sit far from the registers
  logic [NumSlices-1:0][NumPartitions-1:0][SliceReadCountWidth-1:0] hit_q;
  logic [NumSlices-1:0][NumPartitions-1:0][SliceReadCountWidth-1:0] miss_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_q  <= '0;
      miss_q <= '0;
    end else begin
      hit_q  <= read_hit_i;
      miss_q <= read_miss_i;
    end
  end

  // Reads per partition this cycle
  logic [NumPartitions-1:0][IncWidth-1:0] hit_inc;
  logic [NumPartitions-1:0][IncWidth-1:0] miss_inc;

  always_comb begin
    for (int unsigned p = 0; p < NumPartitions; p++) begin
      hit_inc[p]  = '0;
      miss_inc[p] = '0;
      for (int unsigned s = 0; s < NumSlices; s++) begin
        hit_inc[p]  = hit_inc[p] + IncWidth'(hit_q[s][p]);
        miss_inc[p] = miss_inc[p] + IncWidth'(miss_q[s][p]);
      end
    end
  end

  logic [NumPartitions-1:0][CounterWidth-1:0] hit_count;
  logic [NumPartitions-1:0][CounterWidth-1:0] miss_count;

  for (genvar p = 0; p < NumPartitions; p++) begin : g_part
    hyd_regs_counter #(
        .Width   (CounterWidth),
        .IncWidth(IncWidth)
    ) u_hit (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .clear_i(hit_clear_i[p]),
        .inc_i  (hit_inc[p]),
        .count_o(hit_count[p])
    );

    hyd_regs_counter #(
        .Width   (CounterWidth),
        .IncWidth(IncWidth)
    ) u_miss (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .clear_i(miss_clear_i[p]),
        .inc_i  (miss_inc[p]),
        .count_o(miss_count[p])
    );
  end

  always_comb begin
    read_word_o = '0;
    if (read_hits_i) read_word_o = hit_count[read_index_i];
    if (read_misses_i) read_word_o = miss_count[read_index_i];
  end

  // Line counts of the selected partition
  logic [NumSlices-1:0][LineCountWidth-1:0] level_d;
  logic [NumSlices-1:0][LineCountWidth-1:0] level_q;
  logic [LevelWidth-1:0] level_sum;

  always_comb begin
    for (int unsigned s = 0; s < NumSlices; s++) begin
      level_d[s] = '0;
      if (read_valid_lines_i) level_d[s] = line_count_i[s][read_index_i].valid_lines;
      if (read_dirty_lines_i) level_d[s] = line_count_i[s][read_index_i].dirty_lines;
      if (read_stash_lines_i) level_d[s] = line_count_i[s][read_index_i].stash_lines;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q <= '0;
    end else if (capture_i) begin
      level_q <= level_d;
    end
  end

  always_comb begin
    level_sum = '0;
    for (int unsigned s = 0; s < NumSlices; s++) begin
      level_sum = level_sum + LevelWidth'(level_q[s]);
    end
  end

  assign level_word_o = RegDataWidth'(level_sum);

`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // A slice has one read per bank and cycle
  for (genvar s = 0; s < Cfg.NumSlices; s++) begin : g_slice_assert
    int unsigned reads;

    always_comb begin
      reads = 0;
      for (int unsigned p = 0; p < NumPartitions; p++) begin
        reads += int'(read_hit_i[s][p]) + int'(read_miss_i[s][p]);
      end
    end

    a_reads_per_slice :
    assert property (reads <= BanksPerSlice)
    else $error("hyd_regs_counters: slice %0d reports %0d reads in one cycle", s, reads);
  end
`endif

endmodule
