// Way choice of installs for random and corner-case partition settings
module way_alloc_bench
  import hyd_pkg::*;
  import throttle_tb_pkg::*;
#(
    parameter hyd_cfg_t Cfg = HydArrayCfg,
    parameter string Name = "way_alloc",
    parameter int Trials = 20000
) (
    input  logic clk_i,
    input  logic start_i,
    output logic done_o
);

  localparam int NumWays = Cfg.NumWays;

  hyd_part_cfg_t part_cfg;
  logic stash;
  logic stash_ask;
  logic stash_room;
  logic [NumWays-1:0] ways;
  logic as_stash;
  logic none;

  hyd_way_alloc #(
      .Cfg(Cfg)
  ) u_dut (
      .part_cfg_i  (part_cfg),
      .stash_i     (stash),
      .stash_ask_o (stash_ask),
      .stash_room_i(stash_room),
      .ways_o      (ways),
      .as_stash_o  (as_stash),
      .none_o      (none)
  );

  int errors;
  int stash_installs;
  int no_way;
  int stash_fallbacks;

  function automatic logic [MaxWays-1:0] pick_mask();
    case ($urandom_range(
        0, 5
    ))
      0: return '0;
      1: return '1;
      2: return MaxWays'(1) << $urandom_range(0, NumWays - 1);
      default: return MaxWays'($urandom());
    endcase
  endfunction

  initial begin
    errors = 0;
    stash_installs = 0;
    no_way = 0;
    stash_fallbacks = 0;
    done_o = 1'b0;
    part_cfg = '0;
    stash = 1'b0;
    stash_room = 1'b0;
    wait (start_i);

    for (int trial = 0; trial < Trials; trial++) begin
      logic [MaxWays-1:0] expect_ways;
      bit expect_stash;
      bit expect_none;
      bit expect_ask;
      @(posedge clk_i);
      part_cfg = '0;
      part_cfg.way_mask = pick_mask();
      // stash ways inside, overlapping or outside the way mask
      case ($urandom_range(
          0, 3
      ))
        0: part_cfg.stash_mask = part_cfg.way_mask & pick_mask();
        1: part_cfg.stash_mask = part_cfg.way_mask;
        default: part_cfg.stash_mask = pick_mask();
      endcase
      part_cfg.stash_limit = LineCountWidth'($urandom());
      stash = 1'($urandom_range(0, 1));
      stash_room = 1'($urandom_range(0, 1));
      #1;
      way_rule::expect_ways(part_cfg, NumWays, stash, stash_room, expect_ways, expect_stash,
                            expect_none, expect_ask);
      if (ways != expect_ways[NumWays-1:0] || as_stash != expect_stash || none != expect_none ||
          stash_ask != expect_ask) begin
        errors++;
        if (errors <= 10) begin
          $display(
              "%s: ways %h stash %h req %0b room %0b: got %h/%0b/%0b/%0b, expected %h/%0b/%0b/%0b",
              Name, part_cfg.way_mask, part_cfg.stash_mask, stash, stash_room, ways, as_stash,
              none, stash_ask, expect_ways, expect_stash, expect_none, expect_ask);
        end
      end
      if (expect_stash) stash_installs++;
      if (expect_none) no_way++;
      if (stash && !expect_stash && !expect_none) stash_fallbacks++;
    end

    tb_results::report(Name, errors, $sformatf(
                       "(%0d stash installs, %0d ordinary fallbacks, %0d without ways)",
                       stash_installs,
                       stash_fallbacks,
                       no_way
                       ));
    done_o = 1'b1;
  end

endmodule
