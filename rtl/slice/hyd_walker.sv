// Walkers of a slice, one per bank
//
// After reset each walker invalidates every set of its bank. Afterwards it runs
// the passes of maintenance operations and the background cleaner. CLEAN and
// FLUSH_ALL passes and the cleaner jump between marked sets through the bank's
// dirty vector, and CLEAN_INV visits every set. Each walker operation handles
// one way, and S1 tells us whether the set needs another visit. We ask for the
// next marked set as soon as we enter a set, so the answer is waiting when the
// set is finished and the walker moves on without a gap.
module hyd_walker
  import hyd_pkg::*;
  import hyd_slice_pkg::*;
#(
    parameter hyd_cfg_t Cfg = HydArrayCfg,
    parameter int unsigned SliceId = 0
) (
    input  logic                                                              clk_i,
    input  logic                                                              rst_ni,
    input  logic                                                              walk_start_i,
    input  logic                                                              walk_abort_i,
    input  hyd_maint_cmd_t                                                    cmd_i,
    output logic            [BanksPerSlice-1:0]                               walk_done_o,
    input  logic                                                              maint_busy_i,
    input  logic            [NumPartitions-1:0]                               clean_parts_i,
    input  logic            [BanksPerSlice-1:0]                               mark_i,
    input  logic            [BanksPerSlice-1:0]                               clear_i,
    input  logic            [BanksPerSlice-1:0][$clog2(Cfg.SetsPerSlice)-2:0] set_i,
    input  logic            [BanksPerSlice-1:0]                               feedback_valid_i,
    input  logic            [BanksPerSlice-1:0]                               feedback_more_i,
    output logic            [BanksPerSlice-1:0]                               walk_valid_o,
    output hyd_op_e         [BanksPerSlice-1:0]                               walk_op_o,
    output logic            [BanksPerSlice-1:0][           LineAddrWidth-1:0] walk_line_o,
    output hyd_walk_scope_t [BanksPerSlice-1:0]                               walk_scope_o,
    input  logic            [BanksPerSlice-1:0]                               walk_issue_i,
    output logic                                                              init_done_o,
    output logic                                                              idle_o
);

  localparam int unsigned SliceBits = $clog2(Cfg.NumSlices);
  localparam int unsigned BankSets = Cfg.SetsPerSlice / 2;
  localparam int unsigned BankSetBits = $clog2(BankSets);
  localparam int unsigned BankSetLsb = SliceBits + 1;
  localparam int unsigned DoneDelay = 3;
  localparam logic [BankSetBits-1:0] LastSet = BankSetBits'(BankSets - 1);

  typedef enum logic [2:0] {
    StInit,
    StIdle,
    StFind,
    StWaitFind,
    StIssue,
    StWaitFeedback
  } state_e;

  logic [BanksPerSlice-1:0] bank_init_q;
  logic [BanksPerSlice-1:0] walk_active;
  logic init_done_q;

  for (genvar bank = 0; bank < BanksPerSlice; bank++) begin : gen_bank
    state_e state_q;
    state_e state_d;
    logic [BankSetBits-1:0] set_q;
    logic [BankSetBits-1:0] set_d;
    logic background_q;
    logic background_d;
    logic sequential_q;
    logic sequential_d;
    logic pending_q;
    logic [DoneDelay-1:0] done_q;
    logic pass_end;
    logic find;
    logic [BankSetBits-1:0] find_start_q;
    logic [BankSetBits-1:0] find_start_d;
    logic prefetch_q;
    logic prefetch_d;
    logic [1:0] live_q;
    logic cancel;
    logic next_valid_q;
    logic next_found_q;
    logic [BankSetBits-1:0] next_set_q;
    logic answer;
    logic take;
    logic answer_found;
    logic [BankSetBits-1:0] answer_set;
    logic result_valid;
    logic result_found;
    logic [BankSetBits-1:0] result_set;
    logic any_marked;
    logic start_background;
    logic stop_background;

    hyd_dirty_vec #(
        .Cfg(Cfg)
    ) u_dirty_vec (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .mark_i        (mark_i[bank]),
        .mark_set_i    (set_i[bank]),
        .clear_i       (clear_i[bank]),
        .clear_set_i   (set_i[bank]),
        .find_i        (find),
        .find_start_i  (find_start_q),
        .result_valid_o(result_valid),
        .result_found_o(result_found),
        .result_set_o  (result_set),
        .any_o         (any_marked)
    );

    assign start_background = !maint_busy_i && !pending_q && (clean_parts_i != '0) && any_marked;
    assign stop_background = background_q && maint_busy_i;

    // Answer of the query in flight, or the one kept from earlier in this set
    assign answer = next_valid_q || (live_q[1] && result_valid);
    assign answer_found = next_valid_q ? next_found_q : result_found;
    assign answer_set = next_valid_q ? next_set_q : result_set;

    // Pass sequence
    always_comb begin
      state_d = state_q;
      set_d = set_q;
      background_d = background_q;
      sequential_d = sequential_q;
      find_start_d = find_start_q;
      prefetch_d = 1'b0;
      take = 1'b0;
      pass_end = 1'b0;
      unique case (state_q)
        StInit: begin
          if (walk_issue_i[bank]) begin
            set_d = set_q + 1'b1;
            if (set_q == LastSet) begin
              state_d = StIdle;
            end
          end
        end
        StIdle: begin
          if (pending_q) begin
            background_d = 1'b0;
            sequential_d = cmd_i.op == MaintCleanInv;
            set_d = '0;
            find_start_d = '0;
            state_d = (cmd_i.op == MaintCleanInv) ? StIssue : StFind;
          end else if (start_background) begin
            background_d = 1'b1;
            sequential_d = 1'b0;
            find_start_d = '0;
            state_d = StFind;
          end
        end
        StFind: begin
          state_d = stop_background ? StIdle : StWaitFind;
        end
        StWaitFind: begin
          if (answer) begin
            take = 1'b1;
            if (stop_background) begin
              state_d = StIdle;
            end else if (answer_found) begin
              set_d = answer_set;
              find_start_d = answer_set + 1'b1;
              prefetch_d = answer_set != LastSet;
              state_d = StIssue;
            end else begin
              pass_end = !background_q;
              state_d  = StIdle;
            end
          end
        end
        StIssue: begin
          if (stop_background) begin
            state_d = StIdle;
          end else if (walk_issue_i[bank]) begin
            state_d = StWaitFeedback;
          end
        end
        StWaitFeedback: begin
          if (feedback_valid_i[bank]) begin
            if (feedback_more_i[bank] && !stop_background) begin
              state_d = StIssue;
            end else if (set_q == LastSet) begin
              pass_end = !background_q;
              state_d  = StIdle;
            end else if (stop_background) begin
              state_d = StIdle;
            end else if (sequential_q) begin
              set_d   = set_q + 1'b1;
              state_d = StIssue;
            end else if (answer && answer_found) begin
              take = 1'b1;
              set_d = answer_set;
              find_start_d = answer_set + 1'b1;
              prefetch_d = answer_set != LastSet;
              state_d = StIssue;
            end else if (answer) begin
              pass_end = !background_q;
              state_d  = StIdle;
            end else begin
              state_d = StWaitFind;
            end
          end
        end
        default: state_d = StIdle;
      endcase
      if (walk_abort_i && (state_q != StInit) && !background_q) begin
        state_d = StIdle;
      end
    end

    assign find   = (state_q == StFind) || prefetch_q;

    // Answers of queries dropped by an abort are ignored
    assign cancel = state_d inside {StIdle, StFind};

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        state_q <= StInit;
        set_q <= '0;
        background_q <= 1'b0;
        sequential_q <= 1'b0;
        pending_q <= 1'b0;
        done_q <= '0;
        find_start_q <= '0;
        prefetch_q <= 1'b0;
        live_q <= '0;
        next_valid_q <= 1'b0;
        next_found_q <= 1'b0;
        next_set_q <= '0;
      end else begin
        state_q <= state_d;
        set_q <= set_d;
        background_q <= background_d;
        sequential_q <= sequential_d;
        find_start_q <= find_start_d;
        prefetch_q <= prefetch_d && (state_d == StIssue);
        live_q <= cancel ? '0 : {live_q[0], find};
        if (cancel || take) begin
          next_valid_q <= 1'b0;
        end else if (live_q[1] && result_valid) begin
          next_valid_q <= 1'b1;
          next_found_q <= result_found;
          next_set_q   <= result_set;
        end
        done_q <= {done_q[DoneDelay-2:0], pass_end};
        if (walk_start_i) begin
          pending_q <= 1'b1;
        end else if ((state_q == StIdle) || walk_abort_i) begin
          pending_q <= 1'b0;
        end
      end
    end

    // The done pulse waits until the last write-back of the pass has reached
    // the write-back buffer at S3.
    assign walk_done_o[bank] = done_q[DoneDelay-1];

    always_comb begin
      walk_scope_o[bank] = '0;
      if (background_q) begin
        walk_scope_o[bank].parts = clean_parts_i;
      end else begin
        walk_scope_o[bank].invalidate = cmd_i.op == MaintCleanInv;
        walk_scope_o[bank].parts = (cmd_i.scope == ScopePart) ?
            (NumPartitions'(1) << cmd_i.part) : '1;
        walk_scope_o[bank].range_en = cmd_i.scope == ScopeRange;
        walk_scope_o[bank].range_base = cmd_i.range_base;
        walk_scope_o[bank].range_limit = cmd_i.range_limit;
      end
    end

    assign walk_valid_o[bank] = ((state_q == StInit) || (state_q == StIssue)) && !stop_background;
    assign walk_op_o[bank] = (state_q == StInit) ? OpInit : OpWalk;
    assign walk_line_o[bank] = (LineAddrWidth'(set_q) << BankSetLsb) |
        (LineAddrWidth'(bank) << SliceBits) | LineAddrWidth'(SliceId);
    assign walk_active[bank] = (state_q inside {StFind, StWaitFind, StIssue, StWaitFeedback}) ||
        (done_q != '0) || pending_q;
    assign bank_init_q[bank] = state_q != StInit;

  end

  // Rises once the last set's writes have left S0
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
    end else if (&bank_init_q) begin
      init_done_q <= 1'b1;
    end
  end

  assign init_done_o = init_done_q;
  assign idle_o = init_done_q && (walk_active == '0);

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  assert property (init_done_o |-> !(walk_valid_o[0] && (walk_op_o[0] == OpInit)))
  else $error("hyd_walker: initialization after it finished");

  for (genvar bank = 0; bank < BanksPerSlice; bank++) begin : gen_bank_assert
    assert property (walk_issue_i[bank] |-> walk_valid_o[bank])
    else $error("hyd_walker: issue without a walker operation");
    assert property (feedback_valid_i[bank] |-> $past(
        walk_issue_i[bank] && (walk_op_o[bank] == OpWalk)
    ))
    else $error("hyd_walker: feedback without a walker operation");
    assert property (walk_start_i |-> gen_bank[bank].state_q != StInit)
    else $error("hyd_walker: pass started during initialization");
  end
`endif

endmodule
