// Install decision of a fill pass at S1
//
// The owner's way and stash masks give the ways the line may use. A written
// line turns dirty only with a grant from the partition counters; otherwise,
// or when marked by an operation, it is written through. A written-through
// line may not evict a dirty one, because the pass puts only one line into the
// write-back buffer, so it takes a clean or invalid way or is not installed.
module hyd_fill_victim
  import hyd_pkg::*;
  import hyd_slice_pkg::*;
#(
    parameter hyd_cfg_t Cfg = HydArrayCfg
) (
    input  hyd_part_cfg_t                                           part_cfg_i,
    input  hyd_mshr_view_t                                          view_i,
    input  hyd_pass_info_t                                          pass_info_i,
    input  logic           [        Cfg.NumWays-1:0]                way_valid_i,
    input  logic           [        Cfg.NumWays-1:0]                way_dirty_i,
    input  logic           [        Cfg.NumWays-1:0][RrpvWidth-1:0] way_rrpv_i,
    input  logic                                                    dirty_grant_i,
    input  logic                                                    stash_grant_i,
    output logic                                                    stash_ask_o,
    output logic                                                    no_install_o,
    output logic                                                    wants_dirty_o,
    output logic                                                    write_through_o,
    output logic                                                    as_stash_o,
    output logic                                                    install_o,
    output logic                                                    install_dirty_o,
    output logic           [$clog2(Cfg.NumWays)-1:0]                victim_way_o,
    output logic           [        Cfg.NumWays-1:0]                allowed_o,
    output logic           [        Cfg.NumWays-1:0][RrpvWidth-1:0] rrpv_o
);

  localparam int unsigned NumWays = Cfg.NumWays;
  localparam int unsigned WayBits = $clog2(NumWays);

  logic [NumWays-1:0] ways;
  logic no_way;
  logic [NumWays-1:0] clean_ways;
  logic any_found;
  logic [WayBits-1:0] any_way;
  logic [NumWays-1:0][RrpvWidth-1:0] any_rrpv;
  logic clean_found;
  logic [WayBits-1:0] clean_way;
  logic [NumWays-1:0][RrpvWidth-1:0] clean_rrpv;

  hyd_way_alloc #(
      .Cfg(Cfg)
  ) u_way_alloc (
      .part_cfg_i  (part_cfg_i),
      .stash_i     (view_i.stash),
      .stash_ask_o (stash_ask_o),
      .stash_room_i(stash_grant_i),
      .ways_o      (ways),
      .as_stash_o  (as_stash_o),
      .none_o      (no_way)
  );

  // A CLEAN_INV mark installs nothing, and a CLEAN or FLUSH_ALL mark installs clean
  assign no_install_o = no_way || view_i.fill_err || pass_info_i.mark_inv;
  assign wants_dirty_o = view_i.written_any && !pass_info_i.mark;
  assign write_through_o = view_i.written_any && (no_install_o || !dirty_grant_i);
  assign clean_ways = ways & ~way_dirty_i;

  hyd_victim_sel #(
      .NumWays(NumWays)
  ) u_victim_any (
      .valid_i  (way_valid_i),
      .rrpv_i   (way_rrpv_i),
      .allowed_i(ways),
      .found_o  (any_found),
      .way_o    (any_way),
      .rrpv_o   (any_rrpv)
  );

  hyd_victim_sel #(
      .NumWays(NumWays)
  ) u_victim_clean (
      .valid_i  (way_valid_i),
      .rrpv_i   (way_rrpv_i),
      .allowed_i(clean_ways),
      .found_o  (clean_found),
      .way_o    (clean_way),
      .rrpv_o   (clean_rrpv)
  );

  assign victim_way_o = write_through_o ? clean_way : any_way;
  assign allowed_o = write_through_o ? clean_ways : ways;
  assign rrpv_o = write_through_o ? clean_rrpv : any_rrpv;
  assign install_o = !no_install_o && (write_through_o ? clean_found : any_found);
  assign install_dirty_o = wants_dirty_o && !write_through_o;

`ifndef SYNTHESIS
  // Checked in hyd_tag_pipe at the clock edge of a fill pass, because these
  // inputs carry no meaning in other cycles
`endif

endmodule
