// Tag RAM and line-state array of one bank
//
// Lookups read both at S0. Fill passes write a tag at S2 and every operation
// writes its line state at S2, except initialization, which clears a whole set
// at S0. The issue stage keeps an S2 tag write away from S0 reads.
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
    input  logic           [                         1:0]                  inject_i,
    input  logic           [             Cfg.NumWays-1:0]                  state_mask_i,
    input  hyd_way_state_t [             Cfg.NumWays-1:0]                  state_i,
    output logic           [             Cfg.NumWays-1:0][tag_bits(Cfg):0] tag_o,
    output hyd_way_state_t [             Cfg.NumWays-1:0]                  state_o
);

  localparam int unsigned NumWays = Cfg.NumWays;
  localparam int unsigned BankSets = Cfg.SetsPerSlice / 2;
  localparam int unsigned BankSetBits = $clog2(BankSets);
  localparam int unsigned TagEntryWidth = tag_bits(Cfg) + 1;
  localparam int unsigned StateWidth = $bits(hyd_way_state_t);

  logic tag_req;
  logic tag_we;
  logic [BankSetBits-1:0] tag_addr;
  logic [NumWays-1:0] tag_wmask;
  logic [NumWays-1:0][TagEntryWidth-1:0] tag_wdata;
  logic state_we;
  logic [BankSetBits-1:0] state_waddr;
  logic [NumWays-1:0] state_wmask;
  hyd_way_state_t [NumWays-1:0] state_wdata;
  hyd_way_state_t cleared;

  // Tag RAM; an injected error flips one or two bits of the written entry
  always_comb begin
    tag_req = lookup_i || init_i || tag_we_i;
    tag_we = init_i || tag_we_i;
    tag_addr = tag_we_i ? write_set_i : set_i;
    tag_wmask = '1;
    tag_wdata = '0;
    if (tag_we_i) begin
      tag_wmask = '0;
      tag_wmask[tag_way_i] = 1'b1;
      for (int unsigned way = 0; way < NumWays; way++) begin
        tag_wdata[way] = tag_entry_i;
        if (inject_i != 2'd0) begin
          tag_wdata[way][0] = ~tag_entry_i[0];
        end
        if (inject_i == 2'd2) begin
          tag_wdata[way][1] = ~tag_entry_i[1];
        end
      end
    end
  end

  hyd_ram_1p #(
      .Depth(BankSets),
      .Width(NumWays * TagEntryWidth),
      .MaskWidth(NumWays)
  ) u_tag_ram (
      .clk_i  (clk_i),
      .req_i  (tag_req),
      .we_i   (tag_we),
      .addr_i (tag_addr),
      .wmask_i(tag_wmask),
      .wdata_i(tag_wdata),
      .rdata_o(tag_o)
  );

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

  assert property (tag_we_i |-> !lookup_i && !init_i)
  else $error("hyd_tag_arrays: tag RAM used twice in one cycle");
  assert property (state_we_i |-> !init_i)
  else $error("hyd_tag_arrays: state write port used twice in one cycle");
`endif

endmodule
