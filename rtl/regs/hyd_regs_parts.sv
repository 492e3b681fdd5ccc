// Partition registers with the dirty cap check
module hyd_regs_parts #(
    parameter hyd_pkg::hyd_cfg_t Cfg = hyd_pkg::HydArrayCfg
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [hyd_pkg::PartIdWidth-1:0] read_index_i,
    input logic read_ways_i,
    input logic read_cap_i,
    input logic read_high_wm_i,
    input logic read_stash_limit_i,
    output logic [hyd_regs_pkg::RegDataWidth-1:0] read_word_o,
    input logic [hyd_pkg::PartIdWidth-1:0] index_i,
    input logic ways_i,
    input logic high_wm_i,
    input logic stash_limit_i,
    input logic commit_i,
    input logic [hyd_regs_pkg::RegDataWidth-1:0] commit_value_i,
    input logic cap_apply_i,
    input logic [hyd_pkg::LineCountWidth-1:0] cap_i,
    input logic cap_restore_i,
    input logic [Cfg.NumSlices-1:0][hyd_pkg::LineCountWidth-1:0] dirty_lines_i,
    output logic cap_violation_o,
    output hyd_pkg::hyd_part_cfg_t [hyd_pkg::NumPartitions-1:0] part_o
);

  import hyd_pkg::*;
  import hyd_regs_pkg::*;

  localparam int unsigned SliceShift = $clog2(Cfg.NumSlices);

  hyd_part_cfg_t [NumPartitions-1:0] part_q;
  logic [LineCountWidth-1:0] cap_backup_q;

  // Read
  hyd_part_cfg_t read_part;

  assign read_part = part_q[read_index_i];

  always_comb begin
    read_word_o = '0;
    if (read_ways_i) begin
      read_word_o[PartWaysWaysLsb+:PartWaysWaysWidth] = read_part.way_mask;
      read_word_o[PartWaysStashWaysLsb+:PartWaysStashWaysWidth] = read_part.stash_mask;
    end
    if (read_cap_i) begin
      read_word_o[PartDirtyCapLinesLsb+:LineCountWidth] = read_part.dirty_cap;
    end
    if (read_high_wm_i) begin
      read_word_o[PartHighWmLinesLsb+:LineCountWidth] = read_part.high_watermark;
    end
    if (read_stash_limit_i) begin
      read_word_o[PartStashLimitLinesLsb+:LineCountWidth] = read_part.stash_limit;
    end
  end

  // Each slice's share of the cap against its dirty count of the partition
  always_comb begin
    cap_violation_o = 1'b0;
    for (int unsigned s = 0; s < Cfg.NumSlices; s++) begin
      if ((part_q[index_i].dirty_cap >> SliceShift) < dirty_lines_i[s]) begin
        cap_violation_o = 1'b1;
      end
    end
  end

  // Write
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned p = 0; p < NumPartitions; p++) begin
        part_q[p].way_mask <= (p == 0) ? PartWaysWaysResetFirst : PartWaysWaysReset;
        part_q[p].stash_mask <= PartWaysStashWaysReset;
        part_q[p].dirty_cap <= part_dirty_cap_lines_reset(Cfg);
        part_q[p].high_watermark <= part_high_wm_lines_reset(Cfg);
        part_q[p].stash_limit <= part_stash_limit_lines_reset(Cfg);
      end
      cap_backup_q <= '0;
    end else begin
      if (cap_apply_i) begin
        cap_backup_q <= part_q[index_i].dirty_cap;
        part_q[index_i].dirty_cap <= cap_i;
      end
      if (cap_restore_i) begin
        part_q[index_i].dirty_cap <= cap_backup_q;
      end
      if (commit_i && ways_i) begin
        part_q[index_i].way_mask   <= commit_value_i[PartWaysWaysLsb+:PartWaysWaysWidth];
        part_q[index_i].stash_mask <= commit_value_i[PartWaysStashWaysLsb+:PartWaysStashWaysWidth];
      end
      if (commit_i && high_wm_i) begin
        part_q[index_i].high_watermark <= commit_value_i[PartHighWmLinesLsb+:LineCountWidth];
      end
      if (commit_i && stash_limit_i) begin
        part_q[index_i].stash_limit <= commit_value_i[PartStashLimitLinesLsb+:LineCountWidth];
      end
    end
  end

  assign part_o = part_q;

`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_cap_apply_alone :
  assert property (cap_apply_i |-> !cap_restore_i && !commit_i);
`endif

endmodule
