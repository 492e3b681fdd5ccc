// Per-set dirty marks of one bank and the walker's find-next search
//
// One flop per set is set when a line of the set turns dirty and cleared when
// the walker leaves the set with no dirty way. The walker asks for the first
// marked set at or after a start set. The search runs in two registered steps:
// the first picks the lowest group of sets with a mark at or after the start
// and registers that group's bits, the second finds the lowest bit in it. A
// query is accepted every cycle and answered two cycles later, from the marks
// as they stood in the query cycle.
module hyd_dirty_vec
  import hyd_pkg::*;
#(
    parameter hyd_cfg_t Cfg = HydArrayCfg,
    parameter int unsigned GroupSize = 32
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                mark_i,
    input  logic [$clog2(Cfg.SetsPerSlice)-2:0] mark_set_i,
    input  logic                                clear_i,
    input  logic [$clog2(Cfg.SetsPerSlice)-2:0] clear_set_i,
    input  logic                                find_i,
    input  logic [$clog2(Cfg.SetsPerSlice)-2:0] find_start_i,
    output logic                                result_valid_o,
    output logic                                result_found_o,
    output logic [$clog2(Cfg.SetsPerSlice)-2:0] result_set_o,
    output logic                                any_o
);

  localparam int unsigned BankSets = Cfg.SetsPerSlice / 2;
  localparam int unsigned SetBits = $clog2(BankSets);
  localparam int unsigned GroupWidth = (GroupSize < BankSets) ? GroupSize : BankSets;
  localparam int unsigned OffsetBits = $clog2(GroupWidth);
  localparam int unsigned NumGroups = BankSets / GroupWidth;
  localparam int unsigned GroupBits = (NumGroups > 1) ? $clog2(NumGroups) : 1;

  typedef logic [SetBits-1:0] set_t;
  typedef logic [GroupBits-1:0] group_t;
  typedef logic [OffsetBits-1:0] offset_t;

  logic [NumGroups-1:0][GroupWidth-1:0] marks_q;

  function automatic group_t group_of(set_t set);
    return (NumGroups > 1) ? group_t'(set >> OffsetBits) : '0;
  endfunction


  // Marks
  // A mark and a clear of one set in one cycle leave it marked, because the
  // line turning dirty is newer than the walker's view of the set.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      marks_q <= '0;
    end else begin
      if (clear_i) begin
        marks_q[group_of(clear_set_i)][clear_set_i[OffsetBits-1:0]] <= 1'b0;
      end
      if (mark_i) begin
        marks_q[group_of(mark_set_i)][mark_set_i[OffsetBits-1:0]] <= 1'b1;
      end
    end
  end

  assign any_o = marks_q != '0;

  // Step 1: first group with a mark at or after the start
  group_t start_group;
  logic [GroupWidth-1:0] start_mask;
  logic [NumGroups-1:0] group_hit;
  logic [NumGroups-1:0][GroupWidth-1:0] group_masked;
  group_t first_group;
  logic first_found;
  logic [GroupWidth-1:0] first_bits;

  assign start_group = group_of(find_start_i);
  assign start_mask  = {GroupWidth{1'b1}} << find_start_i[OffsetBits-1:0];

  always_comb begin
    for (int unsigned group = 0; group < NumGroups; group++) begin
      if (group_t'(group) == start_group) begin
        group_masked[group] = marks_q[group] & start_mask;
      end else if (group_t'(group) > start_group) begin
        group_masked[group] = marks_q[group];
      end else begin
        group_masked[group] = '0;
      end
      group_hit[group] = group_masked[group] != '0;
    end

    first_found = group_hit != '0;
    first_group = '0;
    for (int group = NumGroups - 1; group >= 0; group--) begin
      if (group_hit[group]) begin
        first_group = group_t'(group);
      end
    end

    first_bits = '0;
    for (int unsigned group = 0; group < NumGroups; group++) begin
      if (group_t'(group) == first_group) begin
        first_bits = group_masked[group];
      end
    end
  end

  logic step_valid_q;
  logic step_found_q;
  group_t step_group_q;
  logic [GroupWidth-1:0] step_bits_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_valid_q <= 1'b0;
      step_found_q <= 1'b0;
      step_group_q <= '0;
      step_bits_q  <= '0;
    end else begin
      step_valid_q <= find_i;
      if (find_i) begin
        step_found_q <= first_found;
        step_group_q <= first_group;
        step_bits_q  <= first_bits;
      end
    end
  end

  // Step 2: first mark in the chosen group
  offset_t first_offset;

  always_comb begin
    first_offset = '0;
    for (int bit_idx = GroupWidth - 1; bit_idx >= 0; bit_idx--) begin
      if (step_bits_q[bit_idx]) begin
        first_offset = offset_t'(bit_idx);
      end
    end
  end

  logic result_valid_q;
  logic result_found_q;
  set_t result_set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_q <= 1'b0;
      result_found_q <= 1'b0;
      result_set_q   <= '0;
    end else begin
      result_valid_q <= step_valid_q;
      if (step_valid_q) begin
        result_found_q <= step_found_q;
        result_set_q <= (NumGroups > 1) ? set_t'({step_group_q, first_offset}) :
            set_t'(first_offset);
      end
    end
  end

  assign result_valid_o = result_valid_q;
  assign result_found_o = result_found_q;
  assign result_set_o   = result_set_q;

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  logic [BankSets-1:0] flat_marks;
  assign flat_marks = marks_q;

  logic [BankSets-1:0] query_marks_q[2];
  set_t query_start_q[2];

  always_ff @(posedge clk_i) begin
    query_marks_q[0] <= flat_marks;
    query_marks_q[1] <= query_marks_q[0];
    query_start_q[0] <= find_start_i;
    query_start_q[1] <= query_start_q[0];
  end

  // Marks at or after a start set
  function automatic logic marked_from(logic [BankSets-1:0] marks, set_t start);
    return (marks >> start) != '0;
  endfunction

  // Marks from the start up to, not including, the answer
  function automatic logic none_between(logic [BankSets-1:0] marks, set_t start, set_t found);
    logic [BankSets-1:0] window;
    window = (marks >> start) << start;
    window = window & ~({BankSets{1'b1}} << found);
    return window == '0;
  endfunction

  initial begin
    assert (BankSets % GroupWidth == 0)
    else $error("hyd_dirty_vec: the sets must fill whole groups");
  end

  assert property (find_i |-> ##2 result_valid_o && (result_found_o == marked_from(
      query_marks_q[1], query_start_q[1]
  )))
  else $error("hyd_dirty_vec: found flag disagrees with the marks");
  assert property (result_valid_o && result_found_o |-> query_marks_q[1][result_set_o] &&
                   (result_set_o >= query_start_q[1]) &&
                   none_between(
      query_marks_q[1], query_start_q[1], result_set_o
  ))
  else $error("hyd_dirty_vec: the answer is not the first marked set");
`endif

endmodule
