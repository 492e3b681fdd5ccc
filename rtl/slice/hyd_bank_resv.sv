// Array reservations of one bank, per sub-bank
//
// Every operation uses the tag RAM, the line-state array and the data array in
// fixed stages, so its whole pattern is known at issue from its kind. We keep
// the cycles that issued operations have claimed in short shift registers, per
// sub-bank for the tag RAM and data array and per bank for the line-state
// write port, and answer for the next cycle from flops whether a candidate of
// each kind and sub-bank would find its own cycles free.
module hyd_bank_resv
  import hyd_pkg::*;
  import hyd_slice_pkg::*;
(
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       issue_i,
    input  hyd_resv_e                                  kind_i,
    input  logic                                       sub_i,
    output logic      [SubBanks-1:0][NumResvKinds-1:0] ok_o
);

  // Cycles after issue that the tables look ahead
  localparam int unsigned TagSpan = 2;
  localparam int unsigned DataSpan = 4;
  localparam int unsigned StateSpan = 2;

  // Stage of each access, counted from issue (S0)
  localparam int unsigned TagWriteFill = 2;
  localparam int unsigned DataFirst = 2;
  localparam int unsigned DataInstall = 3;
  localparam int unsigned DataMerge = 4;
  localparam int unsigned StateWrite = 2;

  // Cycles claimed after the issue cycle, by kind; bit n is n cycles later
  function automatic logic [TagSpan:0] tag_claims(hyd_resv_e kind);
    logic [TagSpan:0] claims;
    claims = '0;
    if (kind == ResvFill) begin
      claims[TagWriteFill] = 1'b1;
    end
    return claims;
  endfunction

  function automatic logic [DataSpan:0] data_claims(hyd_resv_e kind);
    logic [DataSpan:0] claims;
    claims = '0;
    unique case (kind)
      ResvLookup, ResvWalk: claims[DataFirst] = 1'b1;
      ResvPartial: begin
        claims[DataFirst] = 1'b1;
        claims[DataMerge] = 1'b1;
      end
      ResvFill: begin
        claims[DataFirst]   = 1'b1;
        claims[DataInstall] = 1'b1;
      end
      default: ;
    endcase
    return claims;
  endfunction

  function automatic logic [StateSpan:0] state_claims(hyd_resv_e kind);
    logic [StateSpan:0] claims;
    claims = '0;
    if (kind == ResvInit) begin
      claims[0] = 1'b1;
    end else begin
      claims[StateWrite] = 1'b1;
    end
    return claims;
  endfunction

  // Claims by earlier operations; bit n is n cycles from now
  logic [SubBanks-1:0][TagSpan-1:0] tag_q;
  logic [SubBanks-1:0][DataSpan-1:0] data_q;
  logic [StateSpan-1:0] state_q;
  logic [SubBanks-1:0][NumResvKinds-1:0] ok_q;

  logic [SubBanks-1:0][TagSpan-1:0] tag_next;
  logic [SubBanks-1:0][DataSpan-1:0] data_next;
  logic [StateSpan-1:0] state_next;
  logic [SubBanks-1:0][NumResvKinds-1:0] ok_next;

  // Tables one cycle on, with the operation issued now
  always_comb begin
    for (int unsigned sub = 0; sub < SubBanks; sub++) begin
      automatic logic mine = issue_i && (sub_i == 1'(sub));
      tag_next[sub]  = (tag_q[sub] >> 1) | (mine ? TagSpan'(tag_claims(kind_i) >> 1) : '0);
      data_next[sub] = (data_q[sub] >> 1) | (mine ? DataSpan'(data_claims(kind_i) >> 1) : '0);
    end
    state_next = (state_q >> 1) | (issue_i ? StateSpan'(state_claims(kind_i) >> 1) : '0);
  end

  // What each kind needs of the claimed cycles: the tag RAM in its issue
  // cycle, the data array from S2 on and, for initialization, the state write
  // port in its issue cycle. Later cycles of the pattern were claimed by no
  // earlier operation, so they need no check.
  always_comb begin
    for (int unsigned sub = 0; sub < SubBanks; sub++) begin
      automatic logic tag_free = !tag_next[sub][0];
      automatic logic data_free = !data_next[sub][DataFirst];
      automatic logic install_free = !data_next[sub][DataInstall];
      ok_next[sub][ResvLookup] = tag_free && data_free;
      ok_next[sub][ResvPartial] = tag_free && data_free;
      ok_next[sub][ResvFill] = tag_free && data_free && install_free;
      ok_next[sub][ResvWalk] = tag_free && data_free;
      ok_next[sub][ResvInit] = tag_free && !state_next[0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q   <= '0;
      data_q  <= '0;
      state_q <= '0;
      ok_q    <= '1;
    end else begin
      tag_q   <= tag_next;
      data_q  <= data_next;
      state_q <= state_next;
      ok_q    <= ok_next;
    end
  end

  assign ok_o = ok_q;

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // An operation never claims a cycle that another already holds
  for (genvar sub = 0; sub < SubBanks; sub++) begin : gen_sub_assert
    assert property (issue_i && (sub_i == 1'(sub)) |-> ok_q[sub][kind_i])
    else $error("hyd_bank_resv: operation issued into a reserved cycle of sub-bank %0d", sub);
    assert property (issue_i && (sub_i == 1'(sub)) |-> !tag_q[sub][0])
    else $error("hyd_bank_resv: tag RAM of sub-bank %0d used twice", sub);
    assert property (issue_i && (sub_i == 1'(sub)) |-> (data_claims(
        kind_i
    ) & (DataSpan + 1)'(data_q[sub])) == '0)
    else $error("hyd_bank_resv: data array of sub-bank %0d claimed twice", sub);
  end

  assert property (issue_i |-> (state_claims(kind_i) & (StateSpan + 1)'(state_q)) == '0)
  else $error("hyd_bank_resv: state write port claimed twice");
  assert property (!$isunknown(issue_i))
  else $error("hyd_bank_resv: unknown issue");
  assert property (issue_i |-> !$isunknown({kind_i, sub_i}))
  else $error("hyd_bank_resv: unknown issue");
  assert property (SubBanks == 2)
  else $error("hyd_bank_resv: the sub-bank select is one set bit");
`endif

endmodule
