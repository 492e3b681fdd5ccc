// Ways a fill may install into, from the owner's way and stash masks
//
// Ordinary lines go into the way mask less the stash ways, or the whole way
// mask if that leaves none. A stash line goes into the stash ways while the
// partition has stash ways and room under its stash share, and is installed as
// an ordinary line otherwise. A partition without ways gets no way at all.
module hyd_way_alloc
  import hyd_pkg::*;
#(
    parameter hyd_cfg_t Cfg = HydArrayCfg
) (
    input  hyd_part_cfg_t                   part_cfg_i,
    input  logic                            stash_i,
    output logic                            stash_ask_o,
    input  logic                            stash_room_i,
    output logic          [Cfg.NumWays-1:0] ways_o,
    output logic                            as_stash_o,
    output logic                            none_o
);

  localparam int unsigned NumWays = Cfg.NumWays;

  logic [NumWays-1:0] way_mask;
  logic [NumWays-1:0] stash_ways;
  logic [NumWays-1:0] plain_ways;
  logic [NumWays-1:0] ordinary_ways;

  assign way_mask = part_cfg_i.way_mask[NumWays-1:0];
  assign stash_ways = part_cfg_i.stash_mask[NumWays-1:0] & way_mask;
  assign plain_ways = way_mask & ~stash_ways;
  assign ordinary_ways = (plain_ways != '0) ? plain_ways : way_mask;

  // The stash share is asked only when a stash way exists
  assign stash_ask_o = stash_i && (stash_ways != '0);
  assign as_stash_o = stash_ask_o && stash_room_i;
  assign ways_o = as_stash_o ? stash_ways : ordinary_ways;
  assign none_o = way_mask == '0;

`ifndef SYNTHESIS
  always_comb begin
    if (!$isunknown(part_cfg_i)) begin
      assert ((ways_o & ~way_mask) == '0)
      else $error("hyd_way_alloc: way outside the way mask");
      assert (none_o == (ways_o == '0))
      else $error("hyd_way_alloc: no way for a partition with ways");
      assert (!as_stash_o || ((ways_o & ~stash_ways) == '0))
      else $error("hyd_way_alloc: stash line outside the stash ways");
    end
  end
`endif

endmodule
