// Random count traffic from both banks against the line-count model
module part_counters_bench
  import hyd_pkg::*;
  import hyd_slice_pkg::*;
  import throttle_tb_pkg::*;
#(
    parameter hyd_cfg_t Cfg = HydArrayCfg,
    parameter string Name = "part_counters",
    parameter int Cycles = 20000
) (
    input  logic clk_i,
    input  logic start_i,
    output logic done_o
);

  localparam int NumBanks = BanksPerSlice;
  localparam int Shift = $clog2(Cfg.NumSlices);
  localparam int MaxLatency = 3;
  localparam int MaxLines = 3000;

  typedef enum {
    KindHit,
    KindFill
  } kind_e;

  typedef struct {
    kind_e kind;
    int bank;
    int part;
    bit stash;
    int due;
    bit cancel;
  } pending_t;

  logic rst_n;
  hyd_part_cfg_t [NumPartitions-1:0] part_cfg;
  logic write_through;
  hyd_count_upd_t [NumBanks-1:0] count_upd;
  logic [NumBanks-1:0] dirty_req;
  logic [NumBanks-1:0][PartIdWidth-1:0] dirty_part;
  logic [NumBanks-1:0] dirty_grant;
  logic [NumBanks-1:0] dirty_cancel;
  logic [NumBanks-1:0][PartIdWidth-1:0] dirty_cancel_part;
  logic [NumBanks-1:0] stash_req;
  logic [NumBanks-1:0][PartIdWidth-1:0] stash_part;
  logic [NumBanks-1:0] stash_grant;
  logic [NumPartitions-1:0] at_cap;
  logic [NumPartitions-1:0] above_high_wm;
  logic [NumPartitions-1:0] stash_full;
  logic dirty_nonzero_at_cap;
  hyd_part_count_t [NumPartitions-1:0] counts;
  logic empty;

  hyd_part_counters #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i                 (clk_i),
      .rst_ni                (rst_n),
      .part_cfg_i            (part_cfg),
      .write_through_i       (write_through),
      .count_upd_i           (count_upd),
      .dirty_req_i           (dirty_req),
      .dirty_part_i          (dirty_part),
      .dirty_grant_o         (dirty_grant),
      .dirty_cancel_i        (dirty_cancel),
      .dirty_cancel_part_i   (dirty_cancel_part),
      .stash_req_i           (stash_req),
      .stash_part_i          (stash_part),
      .stash_grant_o         (stash_grant),
      .at_cap_o              (at_cap),
      .above_high_wm_o       (above_high_wm),
      .stash_full_o          (stash_full),
      .dirty_nonzero_at_cap_o(dirty_nonzero_at_cap),
      .count_o               (counts),
      .empty_o               (empty)
  );

  part_model model;
  pending_t pending[$];
  int errors;
  int cycle;
  int last_winner;
  int conflicts;
  int dirty_grants;
  int cap_denials;
  int zero_share_denials;
  int same_cycle_commits;
  int cancels;
  int stash_grants;
  int cap_changes;
  bit expect_nonzero_at_cap;

  function automatic int pick_part();
    if ($urandom_range(0, 9) < 8) return $urandom_range(0, 3);
    return $urandom_range(0, NumPartitions - 1);
  endfunction

  function automatic void error(string text);
    errors++;
    if (errors <= 10) $display("%s: cycle %0d: %s", Name, cycle, text);
  endfunction

  // Limits as the registers would take them: a cap never below a slice's count
  function automatic void program_part(int part, int cap_share, int high_wm_share, int stash_share);
    model.cap[part] = (cap_share << Shift) + $urandom_range(0, (1 << Shift) - 1);
    model.high_wm[part] = (high_wm_share << Shift) + $urandom_range(0, (1 << Shift) - 1);
    model.stash_limit[part] = (stash_share << Shift) + $urandom_range(0, (1 << Shift) - 1);
    part_cfg[part].dirty_cap = LineCountWidth'(model.cap[part]);
    part_cfg[part].high_watermark = LineCountWidth'(model.high_wm[part]);
    part_cfg[part].stash_limit = LineCountWidth'(model.stash_limit[part]);
  endfunction

  function automatic void set_limits_raw(int part, int cap, int high_wm, int stash_limit);
    model.cap[part] = cap;
    model.high_wm[part] = high_wm;
    model.stash_limit[part] = stash_limit;
    part_cfg[part].dirty_cap = LineCountWidth'(cap);
    part_cfg[part].high_watermark = LineCountWidth'(high_wm);
    part_cfg[part].stash_limit = LineCountWidth'(stash_limit);
  endfunction

  task automatic check_outputs();
    for (int part = 0; part < NumPartitions; part++) begin
      if (int'(counts[part].valid_lines) != model.valid(
              part
          ) || int'(counts[part].dirty_lines) != model.dirty(
              part
          ) || int'(counts[part].stash_lines) != model.stash(
              part
          )) begin
        error($sformatf(
              "partition %0d counts %0d/%0d/%0d, model %0d/%0d/%0d",
              part,
              counts[part].valid_lines,
              counts[part].dirty_lines,
              counts[part].stash_lines,
              model.valid(
                  part
              ),
              model.dirty(
                  part
              ),
              model.stash(
                  part
              )
              ));
      end
      if (at_cap[part] != model.at_cap(part)) begin
        error($sformatf(
              "partition %0d at_cap %0b, model %0b", part, at_cap[part], model.at_cap(part)));
      end
      if (stash_full[part] != (model.stash_room(part) <= 0)) begin
        error($sformatf("partition %0d stash_full %0b", part, stash_full[part]));
      end
      if (above_high_wm[part] != model.above_high_wm(part)) begin
        error($sformatf("partition %0d above_high_wm %0b", part, above_high_wm[part]));
      end
      if (model.dirty(part) > model.share(model.cap[part])) begin
        error($sformatf(
              "partition %0d dirty count %0d passes its share %0d",
              part,
              model.dirty(
                  part
              ),
              model.share(
                  model.cap[part]
              )
              ));
      end
    end
    if (dirty_nonzero_at_cap != expect_nonzero_at_cap) begin
      error($sformatf(
            "dirty_nonzero_at_cap %0b, model %0b", dirty_nonzero_at_cap, expect_nonzero_at_cap));
    end
    if (empty != model.empty()) error($sformatf("empty %0b", empty));
  endtask

  // Expected grants of both banks for one kind of request
  function automatic void expect_grants(bit is_dirty, logic [NumBanks-1:0] want, int part0,
                                        int part1, output bit exp0, output bit exp1,
                                        output bit conflict);
    int room0;
    int room1;
    room0 = is_dirty ? model.dirty_room(part0) : model.stash_room(part0);
    room1 = is_dirty ? model.dirty_room(part1) : model.stash_room(part1);
    exp0 = want[0] && room0 >= 1;
    exp1 = want[1] && room1 >= 1;
    conflict = want[0] && want[1] && part0 == part1 && room0 == 1;
  endfunction

  // One cycle of traffic
  task automatic drive_cycle();
    hyd_count_upd_t [NumBanks-1:0] upd;
    logic [NumBanks-1:0] want_dirty;
    logic [NumBanks-1:0] want_stash;
    bit exp0;
    bit exp1;
    bit conflict;
    bit add_used[NumBanks];
    bit remove_used[NumBanks];
    bit inc_used[NumBanks];
    bit dirty_cancel_used[NumBanks];
    pending_t keep[$];

    // Requests
    for (int bank = 0; bank < NumBanks; bank++) begin
      want_dirty[bank] = $urandom_range(0, 99) < 40;
      want_stash[bank] = $urandom_range(0, 99) < 20;
      dirty_part[bank] = PartIdWidth'(pick_part());
      stash_part[bank] = PartIdWidth'(pick_part());
      add_used[bank] = 0;
      remove_used[bank] = 0;
      inc_used[bank] = 0;
      dirty_cancel_used[bank] = 0;
    end
    dirty_req = want_dirty;
    stash_req = want_stash;
    #1;

    // Dirty grants
    expect_grants(1'b1, write_through ? '0 : want_dirty, int'(dirty_part[0]), int'(dirty_part[1]),
                  exp0, exp1, conflict);
    if (conflict) begin
      conflicts++;
      if (dirty_grant[0] == dirty_grant[1]) begin
        error("conflict on the last dirty line not resolved to one bank");
      end else begin
        if (int'(dirty_grant[1]) == last_winner) error("conflict winner did not alternate");
        last_winner = int'(dirty_grant[1]);
      end
    end else if (dirty_grant[0] != exp0 || dirty_grant[1] != exp1) begin
      error($sformatf(
            "dirty grants %b, expected %b%b (wt %0b)", dirty_grant, exp1, exp0, write_through));
    end
    for (int bank = 0; bank < NumBanks; bank++) begin
      int part = int'(dirty_part[bank]);
      if (!want_dirty[bank]) continue;
      if (dirty_grant[bank]) begin
        pending_t item;
        dirty_grants++;
        item.bank = bank;
        item.part = part;
        item.due = cycle + $urandom_range(0, MaxLatency);
        item.cancel = $urandom_range(0, 9) == 0;
        if (model.lines[part][0][0] > 0 && ($urandom_range(0, 1) != 0)) begin
          item.kind  = KindHit;
          item.stash = 0;
          model.lines[part][0][0]--;
          model.held[part][0]++;
        end else if (model.lines[part][0][1] > 0 && $urandom_range(0, 3) == 0) begin
          item.kind  = KindHit;
          item.stash = 1;
          model.lines[part][0][1]--;
          model.held[part][1]++;
        end else begin
          item.kind  = KindFill;
          item.stash = 0;
        end
        model.dirty_reserved[part]++;
        pending.push_back(item);
      end else if (!write_through) begin
        cap_denials++;
        if (model.share(model.cap[part]) == 0) zero_share_denials++;
      end
    end

    // Stash grants
    expect_grants(1'b0, want_stash, int'(stash_part[0]), int'(stash_part[1]), exp0, exp1, conflict);
    if (conflict) begin
      if (stash_grant[0] == stash_grant[1]) error("conflict on the last stash line");
    end else if (stash_grant[0] != exp0 || stash_grant[1] != exp1) begin
      error($sformatf("stash grants %b, expected %b%b", stash_grant, exp1, exp0));
    end
    // A granted stash install is counted at once, unless the fill installs nothing
    upd = '0;
    dirty_cancel = '0;
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (want_stash[bank] && stash_grant[bank] && $urandom_range(0, 9) != 0) begin
        int part = int'(stash_part[bank]);
        stash_grants++;
        upd[bank].add = 1'b1;
        upd[bank].add_part = PartIdWidth'(part);
        upd[bank].add_stash = 1'b1;
        add_used[bank] = 1;
        model.lines[part][0][1]++;
      end
    end

    // Commits and cancels that are due
    foreach (pending[index]) begin
      pending_t item = pending[index];
      int bank = item.bank;
      bit done = 0;
      if (item.due <= cycle) begin
        if (item.cancel) begin
          if (!dirty_cancel_used[bank]) begin
            dirty_cancel[bank] = 1'b1;
            dirty_cancel_part[bank] = PartIdWidth'(item.part);
            dirty_cancel_used[bank] = 1;
            model.dirty_reserved[item.part]--;
            if (item.kind == KindHit) begin
              model.held[item.part][item.stash]--;
              model.lines[item.part][0][item.stash]++;
            end
            done = 1;
          end
          if (done) cancels++;
        end else if (item.kind == KindHit && !inc_used[bank]) begin
          upd[bank].dirty_inc = 1'b1;
          upd[bank].dirty_part = PartIdWidth'(item.part);
          inc_used[bank] = 1;
          model.dirty_reserved[item.part]--;
          model.held[item.part][item.stash]--;
          model.lines[item.part][1][item.stash]++;
          done = 1;
        end else if (item.kind != KindHit && !add_used[bank]) begin
          upd[bank].add = 1'b1;
          upd[bank].add_part = PartIdWidth'(item.part);
          upd[bank].add_dirty = 1'b1;
          add_used[bank] = 1;
          model.dirty_reserved[item.part]--;
          model.lines[item.part][1][0]++;
          done = 1;
        end
        if (done && !item.cancel && item.due == cycle) same_cycle_commits++;
      end
      if (!done) keep.push_back(item);
    end
    pending = keep;

    // Background installs, evictions and walker cleans
    for (int bank = 0; bank < NumBanks; bank++) begin
      int roll = $urandom_range(0, 99);
      if (roll < 25 && !add_used[bank]) begin
        int part = pick_part();
        if (model.valid(part) < MaxLines) begin
          upd[bank].add = 1'b1;
          upd[bank].add_part = PartIdWidth'(part);
          add_used[bank] = 1;
          model.lines[part][0][0]++;
        end
      end
      roll = $urandom_range(0, 99);
      if (roll < 30 && !remove_used[bank]) begin
        int part = pick_part();
        int dirty = $urandom_range(0, 1);
        int stash = $urandom_range(0, 1);
        if (model.lines[part][dirty][stash] > 0) begin
          bit clean_walk = dirty == 1 && !add_used[bank] && ($urandom_range(0, 1) != 0);
          upd[bank].remove = 1'b1;
          upd[bank].remove_part = PartIdWidth'(part);
          upd[bank].remove_dirty = dirty[0];
          upd[bank].remove_stash = stash[0];
          remove_used[bank] = 1;
          model.lines[part][dirty][stash]--;
          // the walker's clean is a dirty remove and a clean add of the same line
          if (clean_walk) begin
            upd[bank].add = 1'b1;
            upd[bank].add_part = PartIdWidth'(part);
            upd[bank].add_dirty = 1'b0;
            upd[bank].add_stash = stash[0];
            add_used[bank] = 1;
            model.lines[part][0][stash]++;
          end
        end
      end
    end
    count_upd = upd;
  endtask

  initial begin
    string note;
    model = new(Shift);
    errors = 0;
    done_o = 1'b0;
    rst_n = 1'b0;
    write_through = 1'b0;
    count_upd = '0;
    dirty_req = '0;
    dirty_part = '0;
    dirty_cancel = '0;
    dirty_cancel_part = '0;
    stash_req = '0;
    stash_part = '0;
    last_winner = -1;
    conflicts = 0;
    dirty_grants = 0;
    cap_denials = 0;
    zero_share_denials = 0;
    same_cycle_commits = 0;
    cancels = 0;
    stash_grants = 0;
    cap_changes = 0;
    expect_nonzero_at_cap = 0;
    cycle = 0;
    part_cfg = '0;

    // Caps 0, 1 and 3 on partitions 1 to 3 give a zero share in the array build
    // and a share of one for cap 3 in the edge build.
    set_limits_raw(0, 12 << Shift, 6 << Shift, 8 << Shift);
    set_limits_raw(1, 0, 0, 0);
    set_limits_raw(2, 1, 1, 1);
    set_limits_raw(3, 3, 2, 3);
    for (int part = 4; part < NumPartitions; part++) begin
      program_part(part, $urandom_range(0, 40), $urandom_range(0, 40), $urandom_range(0, 20));
    end

    wait (start_i);
    repeat (3) @(posedge clk_i);
    #1 rst_n = 1'b1;

    for (cycle = 0; cycle < Cycles; cycle++) begin
      @(posedge clk_i);
      #1;
      check_outputs();

      // Reset in mid-traffic
      if (cycle == Cycles / 2) begin
        rst_n = 1'b0;
        count_upd = '0;
        dirty_req = '0;
        stash_req = '0;
        dirty_cancel = '0;
        model.clear();
        pending.delete();
        last_winner = -1;
        expect_nonzero_at_cap = 0;
        @(posedge clk_i);
        #1 rst_n = 1'b1;
        check_outputs();
      end

      // Limits change as the registers allow
      if (cycle > 2000 && $urandom_range(0, 199) == 0) begin
        automatic int part = $urandom_range(0, 3);
        automatic int floor_dirty = model.dirty(part) + model.dirty_reserved[part];
        automatic int floor_stash = model.stash(part);
        program_part(part, floor_dirty + $urandom_range(0, 4), $urandom_range(0, 8),
                     floor_stash + $urandom_range(0, 4));
        cap_changes++;
      end
      if ($urandom_range(0, 499) == 0) write_through = !write_through;
      if (write_through && $urandom_range(0, 49) == 0) write_through = 1'b0;

      expect_nonzero_at_cap = model.dirty_nonzero_at_cap();
      drive_cycle();
    end

    if (conflicts == 0) error("no conflict on the last dirty line was seen");
    if (same_cycle_commits == 0 || cancels == 0) error("commit or cancel paths not exercised");
    if (zero_share_denials == 0) error("no write was refused at a zero share");
    note = $sformatf(
        "(%0d dirty grants, %0d refused, %0d at zero share, %0d conflicts,",
        dirty_grants,
        cap_denials,
        zero_share_denials,
        conflicts
    );
    note = {
      note,
      $sformatf(
          " %0d cancels, %0d stash grants, %0d cap changes)", cancels, stash_grants, cap_changes
      )
    };
    tb_results::report(Name, errors, note);
    // Park the unit so that held inputs do not run on while other benches finish
    rst_n  = 1'b0;
    done_o = 1'b1;
  end

endmodule
