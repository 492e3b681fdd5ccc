// Per-partition line counts of one slice and the dirty-cap and stash-limit checks
//
// Each bank reports its count changes every cycle (a walker clean is a dirty
// remove and a clean add of one line), and we keep valid, dirty and stash counts
// per owner partition against the slice's share of each limit. A bank asks in
// S1 whether a line may turn dirty. A grant reserves one line of the cap share
// until the bank's add_dirty or dirty_inc shows it, in the same cycle or later,
// or until the bank cancels the grant because nothing turned dirty. Headroom is
// the share less the count less the reservations, taken from flops, so both
// banks' grants come from one value. When both banks ask for the last line of
// one partition, the bank holding the turn gets it and the turn passes to the
// other. Stash installs are asked for the same way and counted in the cycle of
// their grant, so they need no reservation. With UpdateStage the count changes
// are registered before they are applied, and a stash grant then holds its line
// for the one cycle until its add arrives.
module hyd_part_counters
  import hyd_pkg::*;
  import hyd_slice_pkg::*;
#(
    parameter hyd_cfg_t Cfg = HydArrayCfg,
    parameter bit UpdateStage = 1'b0
) (
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    input  hyd_part_cfg_t   [NumPartitions-1:0]                  part_cfg_i,
    input  logic                                                 write_through_i,
    input  hyd_count_upd_t  [BanksPerSlice-1:0]                  count_upd_i,
    input  logic            [BanksPerSlice-1:0]                  dirty_req_i,
    input  logic            [BanksPerSlice-1:0][PartIdWidth-1:0] dirty_part_i,
    output logic            [BanksPerSlice-1:0]                  dirty_grant_o,
    input  logic            [BanksPerSlice-1:0]                  dirty_cancel_i,
    input  logic            [BanksPerSlice-1:0][PartIdWidth-1:0] dirty_cancel_part_i,
    input  logic            [BanksPerSlice-1:0]                  stash_req_i,
    input  logic            [BanksPerSlice-1:0][PartIdWidth-1:0] stash_part_i,
    output logic            [BanksPerSlice-1:0]                  stash_grant_o,
    output logic            [NumPartitions-1:0]                  at_cap_o,
    output logic            [NumPartitions-1:0]                  above_high_wm_o,
    output logic            [NumPartitions-1:0]                  stash_full_o,
    output logic                                                 dirty_nonzero_at_cap_o,
    output hyd_part_count_t [NumPartitions-1:0]                  count_o,
    output logic                                                 empty_o
);

  localparam int unsigned NumBanks = BanksPerSlice;
  localparam int unsigned SliceShift = $clog2(Cfg.NumSlices);
  localparam int unsigned LinesPerSlice = Cfg.SetsPerSlice * Cfg.NumWays;
  localparam int unsigned CountWidth = $clog2(LinesPerSlice + 1);
  localparam int unsigned ReserveWidth = 4;
  localparam int unsigned HeadroomWidth = LineCountWidth + 2;
  localparam int unsigned DeltaWidth = 4;

  typedef logic signed [HeadroomWidth-1:0] headroom_t;
  typedef logic signed [DeltaWidth-1:0] delta_t;

  logic [NumPartitions-1:0][CountWidth-1:0] valid_q;
  logic [NumPartitions-1:0][CountWidth-1:0] dirty_q;
  logic [NumPartitions-1:0][CountWidth-1:0] stash_q;
  logic [NumPartitions-1:0][ReserveWidth-1:0] dirty_reserved_q;
  logic dirty_turn_q;
  logic stash_turn_q;
  logic dirty_nonzero_at_cap_q;
  hyd_count_upd_t [NumBanks-1:0] applied;
  logic [NumPartitions-1:0][1:0] stash_pending;

  logic [NumPartitions-1:0][LineCountWidth-1:0] cap_share;
  logic [NumPartitions-1:0][LineCountWidth-1:0] high_wm_share;
  logic [NumPartitions-1:0][LineCountWidth-1:0] stash_share;
  headroom_t [NumPartitions-1:0] dirty_headroom;
  headroom_t [NumPartitions-1:0] stash_headroom;
  logic [NumPartitions-1:0] dirty_room_one;
  logic [NumPartitions-1:0] dirty_room_two;
  logic [NumPartitions-1:0] stash_room_one;
  logic [NumPartitions-1:0] stash_room_two;
  logic [NumBanks-1:0] dirty_want;
  logic dirty_conflict;
  logic stash_conflict;

  // Shares and headroom
  always_comb begin
    for (int unsigned part = 0; part < NumPartitions; part++) begin
      cap_share[part] = part_cfg_i[part].dirty_cap >> SliceShift;
      high_wm_share[part] = part_cfg_i[part].high_watermark >> SliceShift;
      stash_share[part] = part_cfg_i[part].stash_limit >> SliceShift;
      dirty_headroom[part] = headroom_t'(cap_share[part]) - headroom_t'(dirty_q[part]) -
          headroom_t'(dirty_reserved_q[part]);
      stash_headroom[part] = headroom_t'(stash_share[part]) - headroom_t'(stash_q[part]) -
          headroom_t'(stash_pending[part]);
      dirty_room_one[part] = dirty_headroom[part] >= headroom_t'(1);
      dirty_room_two[part] = dirty_headroom[part] >= headroom_t'(2);
      stash_room_one[part] = stash_headroom[part] >= headroom_t'(1);
      stash_room_two[part] = stash_headroom[part] >= headroom_t'(2);
    end
  end

  // Count changes, applied as they come or a cycle later
  if (UpdateStage) begin : gen_update_stage
    hyd_count_upd_t [NumBanks-1:0] upd_q;
    logic [NumPartitions-1:0][1:0] stash_pending_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        upd_q <= '0;
        stash_pending_q <= '0;
      end else begin
        upd_q <= count_upd_i;
        for (int unsigned part = 0; part < NumPartitions; part++) begin
          stash_pending_q[part] <=
              2'(stash_grant_o[0] && (stash_part_i[0] == PartIdWidth'(part))) +
              2'(stash_grant_o[1] && (stash_part_i[1] == PartIdWidth'(part)));
        end
      end
    end

    assign applied = upd_q;
    assign stash_pending = stash_pending_q;
  end else begin : gen_update_now
    assign applied = count_upd_i;
    assign stash_pending = '0;
  end

  // Grants
  // A conflict is two requests for one partition with room for one line only.
  assign dirty_want = dirty_req_i & {NumBanks{!write_through_i}};
  assign dirty_conflict = (&dirty_want) && (dirty_part_i[0] == dirty_part_i[1]) &&
      dirty_room_one[dirty_part_i[0]] && !dirty_room_two[dirty_part_i[0]];
  assign stash_conflict = (&stash_req_i) && (stash_part_i[0] == stash_part_i[1]) &&
      stash_room_one[stash_part_i[0]] && !stash_room_two[stash_part_i[0]];

  assign dirty_grant_o[0] = dirty_want[0] && dirty_room_one[dirty_part_i[0]] &&
      !(dirty_conflict && dirty_turn_q);
  assign dirty_grant_o[1] = dirty_want[1] && dirty_room_one[dirty_part_i[1]] &&
      !(dirty_conflict && !dirty_turn_q);
  assign stash_grant_o[0] = stash_req_i[0] && stash_room_one[stash_part_i[0]] &&
      !(stash_conflict && stash_turn_q);
  assign stash_grant_o[1] = stash_req_i[1] && stash_room_one[stash_part_i[1]] &&
      !(stash_conflict && !stash_turn_q);

  // Count and reservation updates
  logic [NumPartitions-1:0][CountWidth-1:0] valid_next;
  logic [NumPartitions-1:0][CountWidth-1:0] dirty_next;
  logic [NumPartitions-1:0][CountWidth-1:0] stash_next;
  logic [NumPartitions-1:0][ReserveWidth-1:0] dirty_reserved_next;
  delta_t [NumPartitions-1:0] valid_delta;
  delta_t [NumPartitions-1:0] dirty_delta;
  delta_t [NumPartitions-1:0] stash_delta;
  delta_t [NumPartitions-1:0] dirty_reserved_delta;
  logic [NumPartitions-1:0][DeltaWidth-1:0] dirty_commits;
  logic [NumPartitions-1:0][DeltaWidth-1:0] stash_commits;
  logic [NumPartitions-1:0][DeltaWidth-1:0] dirty_removes;
  logic [NumPartitions-1:0][DeltaWidth-1:0] stash_removes;
  logic [NumPartitions-1:0][DeltaWidth-1:0] valid_removes;

  always_comb begin
    for (int unsigned part = 0; part < NumPartitions; part++) begin
      valid_delta[part] = '0;
      dirty_delta[part] = '0;
      stash_delta[part] = '0;
      dirty_reserved_delta[part] = '0;
      dirty_commits[part] = '0;
      stash_commits[part] = '0;
      dirty_removes[part] = '0;
      stash_removes[part] = '0;
      valid_removes[part] = '0;

      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        automatic hyd_count_upd_t upd = applied[bank];
        automatic logic add_here = upd.add && (upd.add_part == PartIdWidth'(part));
        automatic logic remove_here = upd.remove && (upd.remove_part == PartIdWidth'(part));

        // installs and evictions
        if (add_here) begin
          valid_delta[part] += delta_t'(1);
        end
        if (remove_here) begin
          valid_delta[part] -= delta_t'(1);
          valid_removes[part] += DeltaWidth'(1);
        end

        // dirty lines
        if (add_here && upd.add_dirty) begin
          dirty_commits[part] += DeltaWidth'(1);
        end
        if (upd.dirty_inc && (upd.dirty_part == PartIdWidth'(part))) begin
          dirty_commits[part] += DeltaWidth'(1);
        end
        if (remove_here && upd.remove_dirty) begin
          dirty_removes[part] += DeltaWidth'(1);
        end

        // stash lines
        if (add_here && upd.add_stash) begin
          stash_commits[part] += DeltaWidth'(1);
        end
        if (remove_here && upd.remove_stash) begin
          stash_removes[part] += DeltaWidth'(1);
        end

        // reservations
        if (dirty_grant_o[bank] && (dirty_part_i[bank] == PartIdWidth'(part))) begin
          dirty_reserved_delta[part] += delta_t'(1);
        end
        if (dirty_cancel_i[bank] && (dirty_cancel_part_i[bank] == PartIdWidth'(part))) begin
          dirty_reserved_delta[part] -= delta_t'(1);
        end
      end

      dirty_delta[part] = delta_t'(dirty_commits[part]) - delta_t'(dirty_removes[part]);
      stash_delta[part] = delta_t'(stash_commits[part]) - delta_t'(stash_removes[part]);
      dirty_reserved_delta[part] -= delta_t'(dirty_commits[part]);

      valid_next[part] = valid_q[part] + CountWidth'(valid_delta[part]);
      dirty_next[part] = dirty_q[part] + CountWidth'(dirty_delta[part]);
      stash_next[part] = stash_q[part] + CountWidth'(stash_delta[part]);
      dirty_reserved_next[part] = dirty_reserved_q[part] +
          ReserveWidth'(dirty_reserved_delta[part]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      dirty_q <= '0;
      stash_q <= '0;
      dirty_reserved_q <= '0;
      dirty_turn_q <= 1'b0;
      stash_turn_q <= 1'b0;
    end else begin
      valid_q <= valid_next;
      dirty_q <= dirty_next;
      stash_q <= stash_next;
      dirty_reserved_q <= dirty_reserved_next;
      if (dirty_conflict) begin
        dirty_turn_q <= !dirty_turn_q;
      end
      if (stash_conflict) begin
        stash_turn_q <= !stash_turn_q;
      end
    end
  end

  // Per-partition flags
  logic [NumPartitions-1:0] dirty_nonzero;

  always_comb begin
    for (int unsigned part = 0; part < NumPartitions; part++) begin
      dirty_nonzero[part] = dirty_q[part] != '0;
      at_cap_o[part] = !dirty_room_one[part];
      above_high_wm_o[part] = dirty_nonzero[part] &&
          (LineCountWidth'(dirty_q[part]) >= high_wm_share[part]);
      stash_full_o[part] = !stash_room_one[part];
    end
  end

  // The walker's guaranteed slot is decided a cycle late, which costs nothing.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dirty_nonzero_at_cap_q <= 1'b0;
    end else begin
      dirty_nonzero_at_cap_q <= |(dirty_nonzero & at_cap_o);
    end
  end

  assign dirty_nonzero_at_cap_o = dirty_nonzero_at_cap_q;

  // Status
  always_comb begin
    empty_o = 1'b1;
    for (int unsigned part = 0; part < NumPartitions; part++) begin
      count_o[part].valid_lines = LineCountWidth'(valid_q[part]);
      count_o[part].dirty_lines = LineCountWidth'(dirty_q[part]);
      count_o[part].stash_lines = LineCountWidth'(stash_q[part]);
      if (valid_q[part] != '0) begin
        empty_o = 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  initial begin
    assert (NumBanks == 2)
    else $error("hyd_part_counters: the grant logic serves two banks");
  end

  for (genvar part = 0; part < NumPartitions; part++) begin : g_part_checks
    int dirty_total;
    int dirty_total_next;

    assign dirty_total = int'(dirty_q[part]) + int'(dirty_reserved_q[part]);
    assign dirty_total_next = int'(dirty_q[part]) + int'(dirty_delta[part]) +
        int'(dirty_reserved_q[part]) + int'(dirty_reserved_delta[part]);

    // Count and reservations grow only within the share in force
    assert property ((dirty_total_next > dirty_total) |->
                     (dirty_total_next <= int'(cap_share[part])))
    else $error("hyd_part_counters: dirty count of partition %0d passes its cap share", part);
    assert property ((stash_delta[part] > 0) |->
                     (int'(stash_q[part]) + int'(stash_delta[part]) <= int'(stash_share[part])))
    else $error("hyd_part_counters: stash count of partition %0d passes its limit share", part);

    // No underflow
    assert property (int'(valid_q[part]) + int'(valid_delta[part]) >= 0)
    else $error("hyd_part_counters: valid count of partition %0d underflows", part);
    assert property (int'(dirty_q[part]) + int'(dirty_delta[part]) >= 0)
    else $error("hyd_part_counters: dirty count of partition %0d underflows", part);
    assert property (int'(stash_q[part]) + int'(stash_delta[part]) >= 0)
    else $error("hyd_part_counters: stash count of partition %0d underflows", part);
    assert property (int'(dirty_reserved_q[part]) + int'(dirty_reserved_delta[part]) >= 0)
    else $error("hyd_part_counters: dirty line of partition %0d without a grant", part);
    assert property (int'(dirty_reserved_q[part]) + int'(dirty_reserved_delta[part]) <
                     (1 << ReserveWidth))
    else $error("hyd_part_counters: too many dirty grants of partition %0d in flight", part);
    assert property (int'(valid_q[part]) + int'(valid_delta[part]) <= int'(LinesPerSlice))
    else $error("hyd_part_counters: more lines of partition %0d than the slice holds", part);
  end

  assert property (write_through_i |-> dirty_grant_o == '0)
  else $error("hyd_part_counters: dirty grant in write-through");
`endif

endmodule
