// 2-bit SRRIP victim choice among the allowed ways of a set
//
// An invalid allowed way is taken first. Otherwise every allowed way ages by
// the distance of the oldest one from the maximum, and the lowest way at the
// maximum is the victim; the aged values go back into the line state.
module hyd_victim_sel
  import hyd_slice_pkg::*;
#(
    parameter int unsigned NumWays = 16
) (
    input  logic [        NumWays-1:0]                valid_i,
    input  logic [        NumWays-1:0][RrpvWidth-1:0] rrpv_i,
    input  logic [        NumWays-1:0]                allowed_i,
    output logic                                      found_o,
    output logic [$clog2(NumWays)-1:0]                way_o,
    output logic [        NumWays-1:0][RrpvWidth-1:0] rrpv_o
);

  localparam int unsigned WayBits = $clog2(NumWays);
  localparam logic [RrpvWidth-1:0] RrpvMax = '1;

  logic [NumWays-1:0] invalid;
  logic [NumWays-1:0][RrpvWidth-1:0] aged;
  logic [NumWays-1:0] at_max;
  logic [RrpvWidth-1:0] oldest;
  logic [RrpvWidth-1:0] distance;

  assign invalid = allowed_i & ~valid_i;
  assign found_o = |allowed_i;

  // Oldest allowed way
  always_comb begin
    oldest = '0;
    for (int unsigned way = 0; way < NumWays; way++) begin
      if (allowed_i[way] && (rrpv_i[way] > oldest)) begin
        oldest = rrpv_i[way];
      end
    end
    distance = RrpvMax - oldest;
  end

  // Aging, skipped when an invalid way is free
  always_comb begin
    for (int unsigned way = 0; way < NumWays; way++) begin
      if (allowed_i[way] && (invalid == '0)) begin
        aged[way] = rrpv_i[way] + distance;
      end else begin
        aged[way] = rrpv_i[way];
      end
      at_max[way] = allowed_i[way] && (aged[way] == RrpvMax);
    end
  end

  always_comb begin
    way_o = '0;
    for (int way = NumWays - 1; way >= 0; way--) begin
      if ((invalid != '0) ? invalid[way] : at_max[way]) begin
        way_o = WayBits'(way);
      end
    end
  end

  assign rrpv_o = aged;

`ifndef SYNTHESIS
  // Checked where the victim is used, at a clock edge, because the inputs of this
  // block settle over several delta cycles
`endif

endmodule
