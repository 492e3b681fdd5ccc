// Address hash properties at the reduced sizes
module hyd_hash_prop #(
    parameter hyd_pkg::hyd_cfg_t Cfg = hyd_pkg::HydReducedCfg
) (
    input logic                                           clk_i,
    input logic                                           rst_ni,
    input logic                  [hyd_pkg::AddrWidth-1:0] addr_i,
    input hyd_pkg::hyd_bankmap_t                          bankmap_i
);
  import hyd_pkg::*;

  localparam int unsigned SliceBits = $clog2(Cfg.NumSlices);
  localparam int unsigned SetBits = set_bits(Cfg);
  localparam int unsigned TagLsb = tag_lsb(Cfg);
  localparam int unsigned TagBits = tag_bits(Cfg);
  localparam int unsigned LineTagLsb = TagLsb - LineOffsetWidth;

  // Legal bank map
  logic legal_map;

  always_comb begin
    legal_map = 1'b1;
    for (int k = 0; k < NumBankBits; k++) begin
      if (bankmap_i.position[k] < BitPosWidth'(PageOffsetWidth) ||
          bankmap_i.position[k] >= BitPosWidth'(AddrWidth)) begin
        legal_map = 1'b0;
      end
    end
  end

  // Forward and inverse hash
  logic [    AddrWidth-1:0] hashed;
  logic [    AddrWidth-1:0] restored;
  logic [LineAddrWidth-1:0] hashed_line;

  assign hashed = addr_hash(addr_i, bankmap_i);
  assign restored = addr_unhash(hashed, bankmap_i);
  assign hashed_line = line_hash(addr_i[AddrWidth-1:LineOffsetWidth], bankmap_i);

  // Slice, set and tag of the hashed line
  logic [SliceBits-1:0] slice;
  logic [  SetBits-1:0] set;
  logic [  TagBits-1:0] tag;
  logic [AddrWidth-1:0] rebuilt;

  assign slice = SliceBits'(line_slice(Cfg, hashed_line));
  assign set = SetBits'(line_set(Cfg, hashed_line));
  assign tag = hashed_line[LineAddrWidth-1:LineTagLsb];
  assign rebuilt = {tag, set, slice, addr_i[LineOffsetWidth-1:0]};

  // Checked conditions
  logic round_trip_ok;
  logic color_ok;
  logic line_ok;
  logic fields_ok;

  assign round_trip_ok = restored == addr_i;
  assign color_ok = hashed[AddrWidth-1:PageOffsetWidth] == addr_i[AddrWidth-1:PageOffsetWidth];
  assign line_ok = hashed_line == hashed[AddrWidth-1:LineOffsetWidth] && line_unhash(
      hashed_line, bankmap_i
  ) == addr_i[AddrWidth-1:LineOffsetWidth];
  assign fields_ok = rebuilt == hashed && addr_unhash(rebuilt, bankmap_i) == addr_i;

`ifdef FORMAL
  // The proof reads immediate assertions only.
  always_comb begin
    assume (legal_map);
    assert (round_trip_ok);
    assert (color_ok);
    assert (line_ok);
    assert (fields_ok);
  end
`else
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  assert property (legal_map |-> round_trip_ok)
  else $error("hash round trip failed for %h", addr_i);
  assert property (legal_map |-> color_ok)
  else $error("hash changed bits above the page offset of %h", addr_i);
  assert property (legal_map |-> line_ok)
  else $error("line hash differs from the address hash for %h", addr_i);
  assert property (legal_map |-> fields_ok)
  else $error("slice, set and tag of %h do not rebuild it", addr_i);
`endif

endmodule
