// Cover points of the slice's cleaner, write-back buffer, partition counters and
// MSHR reservations

module hyd_cover_slice
  import hyd_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [BanksPerSlice-1:0] walk_issue_i,
    input logic maint_busy_i,
    input logic [NumPartitions-1:0] above_high_wm_i,
    input logic clean_at_cap_i
);
  logic background_issue;

  assign background_issue = (walk_issue_i != '0) && !maint_busy_i;

  default clocking @(posedge clk_i);
  endclocking

  // verilog_format: off
  default disable iff (!rst_ni);

  high_watermark_clean: cover property (background_issue && (above_high_wm_i != '0) && !clean_at_cap_i);
  cap_clean: cover property (background_issue && clean_at_cap_i);
  // verilog_format: on
endmodule

module hyd_cover_wbb (
    input logic clk_i,
    input logic rst_ni,
    input logic none_available_i,
    input logic held_entry_taken_i
);
  default clocking @(posedge clk_i);
  endclocking

  // verilog_format: off
  default disable iff (!rst_ni);

  writeback_full: cover property (none_available_i);
  wbb_entry_held: cover property (held_entry_taken_i);
  // verilog_format: on
endmodule

module hyd_cover_part_counters
  import hyd_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [BanksPerSlice-1:0] dirty_req_i,
    input logic [BanksPerSlice-1:0] zero_share_i
);
  default clocking @(posedge clk_i);
  endclocking

  // verilog_format: off
  default disable iff (!rst_ni);

  zero_share: cover property ((dirty_req_i & zero_share_i) != '0);
  // verilog_format: on
endmodule

module hyd_cover_mshr_reserve
  import hyd_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [BanksPerSlice-1:0] waiter_valid_i,
    input logic [BanksPerSlice-1:0] token_valid_i
);
  logic [BanksPerSlice-1:0] token_valid_q;
  logic both_waiting_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      token_valid_q  <= '0;
      both_waiting_q <= 1'b0;
    end else begin
      token_valid_q  <= token_valid_i;
      both_waiting_q <= &waiter_valid_i;
    end
  end

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  reserve_both_banks: cover property (both_waiting_q && ((token_valid_i & ~token_valid_q) != '0));
endmodule

bind hyd_slice hyd_cover_slice u_cover (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .walk_issue_i   (walk_issue),
    .maint_busy_i   (maint_busy),
    .above_high_wm_i(above_high_wm),
    .clean_at_cap_i (clean_at_cap_q)
);

bind hyd_wbb hyd_cover_wbb u_cover (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .none_available_i  (available == '0),
    .held_entry_taken_i(others_turn_q && (available == 1) && other_took)
);

bind hyd_part_counters hyd_cover_part_counters u_cover (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .dirty_req_i (dirty_req_i),
    .zero_share_i({cap_share[dirty_part_i[1]] == '0, cap_share[dirty_part_i[0]] == '0})
);

bind hyd_mshr_reserve hyd_cover_mshr_reserve u_cover (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .waiter_valid_i(waiter_valid_i),
    .token_valid_i (token_valid_o)
);
