// Tag RAM and line-state array of one bank
//
// The tag RAM is split into two sub-banks by bit 0 of the bank set, which is the
// line bit that hyd_slice_pkg::sub_bank picks. Each sub-bank has its own address,
// enable and write data, so an S0 lookup or initialization in one sub-bank can
// share a cycle with a fill pass's S2 tag write in the other. The line state stays
// one 1R1W array per bank: lookups read it at S0, operations write it at S2, and
// initialization clears a whole set at S0.
module hyd_tag_arrays
  import hyd_pkg::*;
  import hyd_slice_pkg::*;
#(
    parameter hyd_cfg_t Cfg = HydArrayCfg
) (
    input  logic                                                           clk_i,
    input  logic                                                           rst_ni,
    input  logic                                                           lookup_i,
    input  logic                                                           init_i,
    input  logic           [$clog2(Cfg.SetsPerSlice)-2:0]                  set_i,
    input  logic                                                           tag_we_i,
    input  logic                                                           state_we_i,
    input  logic           [$clog2(Cfg.SetsPerSlice)-2:0]                  write_set_i,
    input  logic           [     $clog2(Cfg.NumWays)-1:0]                  tag_way_i,
    input  logic           [             tag_bits(Cfg):0]                  tag_entry_i,
    input  logic                                                           inject_i,
    input  logic           [             Cfg.NumWays-1:0]                  state_mask_i,
    input  hyd_way_state_t [             Cfg.NumWays-1:0]                  state_i,
    output logic           [             Cfg.NumWays-1:0][tag_bits(Cfg):0] tag_o,
    output hyd_way_state_t [             Cfg.NumWays-1:0]                  state_o
);

  localparam int unsigned NumWays = Cfg.NumWays;
  localparam int unsigned BankSets = Cfg.SetsPerSlice / 2;
  localparam int unsigned BankSetBits = $clog2(BankSets);
  localparam int unsigned SubBankBits = $clog2(SubBanks);
  localparam int unsigned SubBankSets = BankSets / SubBanks;
  localparam int unsigned SubBankSetBits = $clog2(SubBankSets);
  localparam int unsigned TagEntryWidth = tag_bits(Cfg) + 1;
  localparam int unsigned StateWidth = $bits(hyd_way_state_t);

  logic s0_access;
  logic [SubBankBits-1:0] s0_sub_bank;
  logic [SubBankBits-1:0] s2_sub_bank;
  logic [NumWays-1:0] fill_wmask;
  logic [NumWays-1:0][TagEntryWidth-1:0] fill_wdata;
  logic [SubBanks-1:0] s0_select;
  logic [SubBanks-1:0] s2_select;
  logic [SubBanks-1:0] tag_req;
  logic [SubBanks-1:0] tag_we;
  logic [SubBanks-1:0][SubBankSetBits-1:0] tag_addr;
  logic [SubBanks-1:0][NumWays-1:0] tag_wmask;
  logic [SubBanks-1:0][NumWays-1:0][TagEntryWidth-1:0] tag_wdata;
  logic [SubBanks-1:0][NumWays-1:0][TagEntryWidth-1:0] tag_rdata;
  logic [SubBankBits-1:0] read_sub_bank_q;
  logic state_we;
  logic [BankSetBits-1:0] state_waddr;
  logic [NumWays-1:0] state_wmask;
  hyd_way_state_t [NumWays-1:0] state_wdata;
  hyd_way_state_t cleared;

  // Sub-bank of each access
  assign s0_access   = lookup_i || init_i;
  assign s0_sub_bank = set_i[SubBankBits-1:0];
  assign s2_sub_bank = write_set_i[SubBankBits-1:0];

  // Fill entry; an injected error flips its lowest bit
  always_comb begin
    fill_wmask = '0;
    fill_wmask[tag_way_i] = 1'b1;
    for (int unsigned way = 0; way < NumWays; way++) begin
      fill_wdata[way] = tag_entry_i;
      if (inject_i) begin
        fill_wdata[way][0] = ~tag_entry_i[0];
      end
    end
  end

  // Sub-bank ports: the S2 tag write or the S0 read or set clear
  always_comb begin
    for (int unsigned sub = 0; sub < SubBanks; sub++) begin
      s0_select[sub] = s0_access && (s0_sub_bank == SubBankBits'(sub));
      s2_select[sub] = tag_we_i && (s2_sub_bank == SubBankBits'(sub));
      tag_req[sub] = s0_select[sub] || s2_select[sub];
      tag_we[sub] = s2_select[sub] || (s0_select[sub] && init_i);
      tag_addr[sub] = s2_select[sub] ? SubBankSetBits'(write_set_i >> SubBankBits) :
          SubBankSetBits'(set_i >> SubBankBits);
      tag_wmask[sub] = s2_select[sub] ? fill_wmask : '1;
      tag_wdata[sub] = s2_select[sub] ? fill_wdata : '0;
    end
  end

  for (genvar sub = 0; sub < SubBanks; sub++) begin : gen_sub_bank
    hyd_ram_1p #(
        .Depth(SubBankSets),
        .Width(NumWays * TagEntryWidth),
        .MaskWidth(NumWays)
    ) u_tag_ram (
        .clk_i  (clk_i),
        .req_i  (tag_req[sub]),
        .we_i   (tag_we[sub]),
        .addr_i (tag_addr[sub]),
        .wmask_i(tag_wmask[sub]),
        .wdata_i(tag_wdata[sub]),
        .rdata_o(tag_rdata[sub])
    );
  end

  // S1 takes the tags of the sub-bank that S0 read. Like the RAM wrapper's row
  // select, this flop has no reset, because S1 reads it only after a lookup.
  always_ff @(posedge clk_i) begin
    if (lookup_i) begin
      read_sub_bank_q <= s0_sub_bank;
    end
  end

  assign tag_o = tag_rdata[read_sub_bank_q];

  // Line state
  always_comb begin
    cleared = '{valid: 1'b0, dirty: 1'b0, stash: 1'b0, owner: '0, rrpv: '1, parity: 1'b0};
    cleared.parity = way_state_parity(cleared);
    state_we = init_i || state_we_i;
    state_waddr = state_we_i ? write_set_i : set_i;
    state_wmask = state_we_i ? state_mask_i : '1;
    state_wdata = state_i;
    if (!state_we_i) begin
      for (int unsigned way = 0; way < NumWays; way++) begin
        state_wdata[way] = cleared;
      end
    end
  end

  hyd_ram_1r1w #(
      .Depth(BankSets),
      .Width(NumWays * StateWidth),
      .MaskWidth(NumWays)
  ) u_state_ram (
      .clk_i  (clk_i),
      .re_i   (lookup_i),
      .raddr_i(set_i),
      .rdata_o(state_o),
      .we_i   (state_we),
      .waddr_i(state_waddr),
      .wmask_i(state_wmask),
      .wdata_i(state_wdata)
  );

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  for (genvar sub = 0; sub < SubBanks; sub++) begin : gen_sub_bank_check
    assert property (!(s0_select[sub] && s2_select[sub]))
    else $error("hyd_tag_arrays: tag sub-bank %0d used twice in one cycle", sub);
  end
  assert property (lookup_i |-> !init_i)
  else $error("hyd_tag_arrays: lookup and initialization in one cycle");
  assert property (state_we_i |-> !init_i)
  else $error("hyd_tag_arrays: state write port used twice in one cycle");
`endif

endmodule
