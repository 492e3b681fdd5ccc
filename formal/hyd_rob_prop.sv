// Reorder buffer order, release and turn properties
module hyd_rob_prop #(
    parameter int unsigned Entries = 4,
    parameter int unsigned IdBits = 2,
    parameter int unsigned MaxBeats = 4,
    parameter hyd_pkg::hyd_cfg_t Cfg = '{
        NumSlices: hyd_pkg::HydReducedCfg.NumSlices,
        NumReqPorts: hyd_pkg::HydReducedCfg.NumReqPorts,
        NumMemPorts: hyd_pkg::HydReducedCfg.NumMemPorts,
        SetsPerSlice: hyd_pkg::HydReducedCfg.SetsPerSlice,
        NumWays: hyd_pkg::HydReducedCfg.NumWays,
        NumMshrs: hyd_pkg::HydReducedCfg.NumMshrs,
        NumWbbEntries: hyd_pkg::HydReducedCfg.NumWbbEntries,
        RobEntries: Entries,
        TrackerEntries: hyd_pkg::HydReducedCfg.TrackerEntries,
        ReqBufDepth: hyd_pkg::HydReducedCfg.ReqBufDepth
    }
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                alloc_i,
    input  logic [                  IdBits-1:0] alloc_id_i,
    input  logic [hyd_pkg::LineOffsetWidth-1:0] alloc_offset_i,
    input  logic [                         2:0] alloc_size_i,
    input  logic [hyd_pkg::LineOffsetWidth-1:0] alloc_wrap_i,
    input  logic [  hyd_pkg::LineOffsetWidth:0] alloc_beats_i,
    input  logic                                alloc_last_i,
    input  logic                                line_valid_i,
    input  logic [         $clog2(Entries)-1:0] line_entry_i,
    input  logic [   hyd_pkg::BeatsPerLine-1:0] line_err_i,
    input  logic [  hyd_pkg::LineDataWidth-1:0] line_data_i,
    input  logic                                r_ready_i,
    input  logic                                track_i,
    output logic                                free_valid_o,
    output logic [         $clog2(Entries)-1:0] free_idx_o,
    output logic [                 Entries-1:0] owed_o,
    output logic                                r_valid_o
);
  import hyd_pkg::*;

  localparam int unsigned IdxWidth = $clog2(Entries);
  localparam int unsigned NumIds = 2 ** IdBits;
  localparam int unsigned GenWidth = 2;
  localparam int unsigned TokenWidth = GenWidth + 1 + IdxWidth;
  // Beats owed per ID: every entry, plus the R queue and the RAM read behind it
  localparam int unsigned OwedWidth = $clog2((Entries + 5) * MaxBeats + 1) + 1;
  localparam int unsigned OffsetWidth = LineOffsetWidth;
  localparam int unsigned LiveWidth = $clog2(Entries + 1) + 1;

  typedef logic [TokenWidth-1:0] token_t;
  typedef logic [OwedWidth-1:0] owed_t;

  // Unit under proof
  hyd_rd_line_t rd_line;
  hyd_req_r_t r;
  logic release_entry;
  logic idle;

  hyd_port_rob #(
      .Cfg(Cfg)
  ) u_rob (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .free_valid_o   (free_valid_o),
      .free_idx_o     (free_idx_o),
      .release_o      (release_entry),
      .alloc_i        (alloc_i),
      .alloc_id_i     (ReqIdWidth'(alloc_id_i)),
      .alloc_offset_i (alloc_offset_i),
      .alloc_size_i   (alloc_size_i),
      .alloc_wrap_i   (alloc_wrap_i),
      .alloc_beats_i  (alloc_beats_i),
      .alloc_last_i   (alloc_last_i),
      .rd_line_valid_i(line_valid_i),
      .rd_line_i      (rd_line),
      .r_valid_o      (r_valid_o),
      .r_o            (r),
      .r_ready_i      (r_ready_i),
      .idle_o         (idle)
  );

  // Each half of a line carries a token naming its entry, half and allocation
  logic [Entries-1:0][GenWidth-1:0] gen_q;
  logic [Entries-1:0] owed_q;

  function automatic token_t token(logic [GenWidth-1:0] gen, logic half, logic [IdxWidth-1:0] idx);
    return {gen, half, idx};
  endfunction

  always_comb begin
    rd_line = '0;
    rd_line.tag = RobIdxWidth'(line_entry_i);
    rd_line.err = line_err_i;
    rd_line.data = line_data_i;
    for (int unsigned half = 0; half < BeatsPerLine; half++) begin
      rd_line.data[half*DataWidth+:TokenWidth] = token(gen_q[line_entry_i], half[0], line_entry_i);
    end
  end

  // Lines owed by the slice, per entry
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_q  <= '0;
      owed_q <= '0;
    end else begin
      if (line_valid_i) begin
        owed_q[line_entry_i] <= 1'b0;
      end
      if (alloc_i) begin
        gen_q[free_idx_o]  <= gen_q[free_idx_o] + 1'b1;
        owed_q[free_idx_o] <= 1'b1;
      end
    end
  end

  assign owed_o = owed_q;

  // Beats owed on R per ID
  logic pop;
  logic [IdBits-1:0] pop_id;
  token_t pop_token;
  owed_t [NumIds-1:0] beats_q;

  assign pop = r_valid_o && r_ready_i;
  assign pop_id = r.id[IdBits-1:0];
  assign pop_token = r.data[TokenWidth-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beats_q <= '0;
    end else begin
      for (int unsigned id = 0; id < NumIds; id++) begin
        beats_q[id] <= beats_q[id] +
            ((alloc_i && alloc_id_i == IdBits'(id)) ? owed_t'(alloc_beats_i) : owed_t'(0)) -
            owed_t'(pop && pop_id == IdBits'(id));
      end
    end
  end

  // Next beat address of a burst; only the half is compared
  function automatic logic [OffsetWidth-1:0] next_offset(
      logic [OffsetWidth-1:0] offset, logic [2:0] size, logic [OffsetWidth-1:0] wrap);
    logic [OffsetWidth-1:0] bytes;
    logic [OffsetWidth-1:0] aligned;
    bytes   = OffsetWidth'(1) << size;
    aligned = offset & ~(bytes - 1'b1);
    return (aligned & ~wrap) | ((aligned + bytes) & wrap);
  endfunction

  // Tracked piece, chosen freely among all allocations. The same-ID beats
  // owed at its allocation must leave first, then exactly its own beats.
  logic tracking_q;
  logic [IdBits-1:0] tracked_id_q;
  logic [IdxWidth-1:0] tracked_idx_q;
  logic [GenWidth-1:0] tracked_gen_q;
  logic [OffsetWidth-1:0] tracked_offset_q;
  logic [2:0] tracked_size_q;
  logic [OffsetWidth-1:0] tracked_wrap_q;
  owed_t tracked_left_q;
  logic tracked_last_q;
  owed_t ahead_q;
  logic tracked_arrived_q;
  logic [BeatsPerLine-1:0] tracked_err_q;
  logic start;
  logic tracked_pop;
  logic tracked_half;

  assign start = track_i && alloc_i && !tracking_q;
  assign tracked_pop = tracking_q && pop && pop_id == tracked_id_q && ahead_q == '0;
  assign tracked_half = tracked_offset_q[OffsetWidth-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracking_q <= 1'b0;
      tracked_id_q <= '0;
      tracked_idx_q <= '0;
      tracked_gen_q <= '0;
      tracked_offset_q <= '0;
      tracked_size_q <= '0;
      tracked_wrap_q <= '0;
      tracked_left_q <= '0;
      tracked_last_q <= 1'b0;
      ahead_q <= '0;
      tracked_arrived_q <= 1'b0;
      tracked_err_q <= '0;
    end else if (start) begin
      tracking_q <= 1'b1;
      tracked_id_q <= alloc_id_i;
      tracked_idx_q <= free_idx_o;
      tracked_gen_q <= gen_q[free_idx_o] + 1'b1;
      tracked_offset_q <= alloc_offset_i;
      tracked_size_q <= alloc_size_i;
      tracked_wrap_q <= alloc_wrap_i;
      tracked_left_q <= owed_t'(alloc_beats_i);
      tracked_last_q <= alloc_last_i;
      ahead_q <= beats_q[alloc_id_i] - owed_t'(pop && pop_id == alloc_id_i);
      tracked_arrived_q <= 1'b0;
      tracked_err_q <= '0;
    end else if (tracking_q) begin
      if (line_valid_i && line_entry_i == tracked_idx_q && !tracked_arrived_q) begin
        tracked_arrived_q <= 1'b1;
        tracked_err_q <= line_err_i;
      end
      if (pop && pop_id == tracked_id_q && ahead_q != '0) begin
        ahead_q <= ahead_q - 1'b1;
      end
      if (tracked_pop) begin
        tracked_offset_q <= next_offset(tracked_offset_q, tracked_size_q, tracked_wrap_q);
        tracked_left_q   <= tracked_left_q - 1'b1;
        if (tracked_left_q == owed_t'(1)) begin
          tracking_q <= 1'b0;
        end
      end
    end
  end

  // Checked conditions
  logic no_beats_owed;
  logic no_lines_owed;
  logic id_ok;
  logic early_ok;
  logic order_ok;
  logic resp_ok;
  logic last_ok;
  logic reuse_ok;
  logic idle_ok;
  logic live_ok;
  logic release_ok;
  logic [LiveWidth-1:0] lines_owed;

  always_comb begin
    no_beats_owed = 1'b1;
    for (int unsigned id = 0; id < NumIds; id++) begin
      no_beats_owed &= beats_q[id] == '0;
    end
    no_lines_owed = owed_q == '0;
  end

  // Entries taken and not yet given back, as the AR stage counts them
  logic [LiveWidth-1:0] live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
    end else begin
      live_q <= live_q + LiveWidth'(alloc_i) - LiveWidth'(release_entry);
    end
  end

  assign id_ok = !pop || (beats_q[pop_id] != '0 && r.id == ReqIdWidth'(pop_id));
  assign early_ok = !(tracking_q && pop &&
      pop_token[TokenWidth-1-:GenWidth] == tracked_gen_q &&
      pop_token[IdxWidth-1:0] == tracked_idx_q) || tracked_pop;
  assign order_ok = !tracked_pop || (pop_token == token(
      tracked_gen_q, tracked_half, tracked_idx_q
  ) && tracked_arrived_q);
  assign resp_ok = !tracked_pop || r.resp == (tracked_err_q[tracked_half] ? RespSlverr : RespOkay);
  assign last_ok = !tracked_pop || r.last == (tracked_last_q && tracked_left_q == owed_t'(1));
  assign reuse_ok = !free_valid_o || !owed_q[free_idx_o];
  assign idle_ok = idle == (no_beats_owed && no_lines_owed);
  assign live_ok = live_q <= LiveWidth'(Entries) && (!idle || live_q == '0);
  assign lines_owed = LiveWidth'($countones(owed_q));
  assign release_ok = !release_entry || live_q + LiveWidth'(line_valid_i) > lines_owed;

  // Turns on R
  //
  // An entry waits for R once its line is in and every older entry of its ID
  // has started. Its rivals are the entries that had not started when it began
  // to wait. An entry that opens a chain (no entry of its ID allocated and not
  // finished) starts a new chain, and any other entry continues a started one.
  // While an entry waits, the rivals of any other ID start at most one piece
  // between them, counting only chain openers for a waiting opener, because
  // started chains take one turn after every two new ones. At most NewBound
  // pieces start ahead of a waiting opener and StartedBound ahead of any other
  // entry, and the engine never sits idle. Later reads of another ID open chains
  // of their own, which the bounds cover. Starts are taken from the engine's
  // grant and its start from an arriving line, and the end of an entry from the
  // release with the engine's current entry.
  localparam int unsigned StreakLimit = 2;
  localparam int unsigned NewBound = (Entries - 1) + (Entries - 1 + StreakLimit - 1) / StreakLimit;
  localparam int unsigned StartedBound = (StreakLimit + 1) * (Entries - 1) + StreakLimit;
  localparam int unsigned WaitWidth = $clog2(StartedBound + 2);

  logic [Entries-1:0] started_now;
  logic [Entries-1:0] unstarted_q;
  logic [Entries-1:0][IdBits-1:0] entry_id_q;
  logic [Entries-1:0][Entries-1:0] older_open_q;
  logic [Entries-1:0] unfinished_q;
  logic [Entries-1:0] opener_q;
  logic opens;
  logic [Entries-1:0] waiting;
  logic [Entries-1:0] waiting_q;
  logic [Entries-1:0][Entries-1:0] rivals_q;
  logic [Entries-1:0][Entries-1:0] rivals;
  logic [Entries-1:0][NumIds-1:0][1:0] passes_q;
  logic [Entries-1:0][NumIds-1:0][1:0] passes;
  logic [Entries-1:0][WaitWidth-1:0] waited_q;
  logic [Entries-1:0][WaitWidth-1:0] waited;
  logic engine_busy;
  logic turn_ok;
  logic bound_ok;
  logic progress_ok;

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      started_now[e] = (u_rob.load_grant && u_rob.grant_idx == IdxWidth'(e)) ||
          (u_rob.direct_start && line_entry_i == IdxWidth'(e));
    end
  end

  assign engine_busy = u_rob.eng_active_q;

  always_comb begin
    opens = 1'b1;
    for (int unsigned k = 0; k < Entries; k++) begin
      if (unfinished_q[k] && entry_id_q[k] == alloc_id_i) begin
        opens = 1'b0;
      end
    end
  end

  always_comb begin
    turn_ok  = 1'b1;
    bound_ok = 1'b1;
    for (int unsigned e = 0; e < Entries; e++) begin
      waiting[e] = unstarted_q[e] && !owed_q[e] && older_open_q[e] == '0;
      rivals[e] = waiting_q[e] ? rivals_q[e] : unstarted_q;
      rivals[e][e] = 1'b0;
      waited[e] = waited_q[e];
      for (int unsigned id = 0; id < NumIds; id++) begin
        passes[e][id] = passes_q[e][id];
      end
      for (int unsigned k = 0; k < Entries; k++) begin
        if (started_now[k] && k != e) begin
          waited[e] += 1'b1;
          if (rivals[e][k] && (!opener_q[e] || opener_q[k])) begin
            passes[e][entry_id_q[k]] += 1'b1;
          end
        end
      end
      if (waiting[e]) begin
        for (int unsigned id = 0; id < NumIds; id++) begin
          if (IdBits'(id) != entry_id_q[e] && passes[e][id] > 2'd1) begin
            turn_ok = 1'b0;
          end
        end
        if (waited[e] > WaitWidth'(opener_q[e] ? NewBound : StartedBound)) begin
          bound_ok = 1'b0;
        end
      end
    end
  end

  assign progress_ok = engine_busy || !(|waiting) || (|started_now);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unstarted_q <= '0;
      entry_id_q <= '0;
      older_open_q <= '0;
      unfinished_q <= '0;
      opener_q <= '0;
      waiting_q <= '0;
      rivals_q <= '0;
      passes_q <= '0;
      waited_q <= '0;
    end else begin
      for (int unsigned e = 0; e < Entries; e++) begin
        if (waiting[e] && !started_now[e]) begin
          waiting_q[e] <= 1'b1;
          rivals_q[e]  <= rivals[e] & ~started_now;
          passes_q[e]  <= passes[e];
          waited_q[e]  <= waited[e];
        end else begin
          waiting_q[e] <= 1'b0;
          passes_q[e]  <= '0;
          waited_q[e]  <= '0;
        end
        for (int unsigned k = 0; k < Entries; k++) begin
          if (started_now[k]) begin
            older_open_q[e][k] <= 1'b0;
          end
        end
      end
      unstarted_q <= unstarted_q & ~started_now;
      if (release_entry) begin
        unfinished_q[u_rob.cur_entry] <= 1'b0;
      end
      if (alloc_i) begin
        unstarted_q[free_idx_o] <= 1'b1;
        unfinished_q[free_idx_o] <= 1'b1;
        opener_q[free_idx_o] <= opens;
        entry_id_q[free_idx_o] <= alloc_id_i;
        for (int unsigned k = 0; k < Entries; k++) begin
          older_open_q[free_idx_o][k] <= unstarted_q[k] && !started_now[k] &&
              entry_id_q[k] == alloc_id_i;
        end
      end
    end
  end

  // Legal stimulus
  logic alloc_legal;
  logic line_legal;

  assign alloc_legal = !alloc_i || (free_valid_o && alloc_beats_i != '0 &&
      alloc_beats_i <= (OffsetWidth + 1)'(MaxBeats) && alloc_size_i <= 3'd5);
  assign line_legal = !line_valid_i || owed_q[line_entry_i];

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  // The proof reads immediate assertions only
  always_comb begin
    assume (rst_ni == !init_q);
    if (rst_ni) begin
      assume (alloc_legal);
      assume (line_legal);
      assert (id_ok);
      assert (early_ok);
      assert (order_ok);
      assert (resp_ok);
      assert (last_ok);
      assert (reuse_ok);
      assert (idle_ok);
      assert (live_ok);
      assert (release_ok);
      assert (turn_ok);
      assert (bound_ok);
      assert (progress_ok);
    end
  end
`else
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  assume property (alloc_legal)
  else $error("allocation without a free entry or with an illegal burst");
  assume property (line_legal)
  else $error("line of entry %0d is not owed", line_entry_i);

  assert property (pop |-> beats_q[pop_id] != '0 && r.id == ReqIdWidth'(pop_id))
  else $error("R beat of ID %0h owes nothing", r.id);
  assert property (tracking_q && pop && pop_token[TokenWidth-1-:GenWidth] == tracked_gen_q &&
                   pop_token[IdxWidth-1:0] == tracked_idx_q |-> tracked_pop)
  else $error("beat of entry %0d left ahead of its turn", tracked_idx_q);
  assert property (tracked_pop |-> pop_token == token(
      tracked_gen_q, tracked_half, tracked_idx_q
  ) && tracked_arrived_q)
  else
    $error(
        "ID %0h returned %h, expected %h",
        r.id,
        pop_token,
        token(
            tracked_gen_q, tracked_half, tracked_idx_q
        )
    );
  assert property (tracked_pop |-> r.resp == (tracked_err_q[tracked_half] ? RespSlverr : RespOkay))
  else $error("entry %0d returned the wrong response", tracked_idx_q);
  assert property (tracked_pop |-> r.last == (tracked_last_q && tracked_left_q == owed_t'(1)))
  else
    $error(
        "entry %0d returned RLAST %0b with %0d beats left", tracked_idx_q, r.last, tracked_left_q
    );
  assert property (free_valid_o |-> !owed_q[free_idx_o])
  else $error("entry %0d offered while its line is owed", free_idx_o);
  assert property (idle == (no_beats_owed && no_lines_owed))
  else
    $error("idle %0b with beats owed %0b and lines owed %0b", idle, !no_beats_owed, !no_lines_owed);
  assert property (live_q <= LiveWidth'(Entries) && (!idle || live_q == '0))
  else $error("%0d entries taken and not given back, idle %0b", live_q, idle);
  assert property (release_entry |-> live_q + LiveWidth'(line_valid_i) > lines_owed)
  else $error("entry given back while every taken entry still owes its line");
  assert property (turn_ok)
  else $error("an ID started two pieces of the waiting entry's class ahead of it");
  assert property (bound_ok)
  else
    $error(
        "more than %0d (opener) or %0d (other) pieces started ahead of a waiting entry",
        NewBound,
        StartedBound
    );
  assert property (progress_ok)
  else $error("engine idle while an entry waits");

  // How far the stimulus pushed the turn bounds
  int unsigned most_waited;
  int unsigned passed_waits;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      most_waited  <= 0;
      passed_waits <= 0;
    end else begin
      for (int unsigned e = 0; e < Entries; e++) begin
        if (waiting[e] && int'(waited[e]) > most_waited) begin
          most_waited <= int'(waited[e]);
        end
        if (waiting[e] && started_now[e] && waited_q[e] != '0) begin
          passed_waits <= passed_waits + 1;
        end
      end
    end
  end
`endif

endmodule
