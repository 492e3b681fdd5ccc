// Write tracking entries and the B channel
//
// Each accepted AW owns an entry that counts its line requests in flight. Slice
// acknowledges arrive on one lane per slice, several in a cycle, and take the
// count down. An entry whose last line is out and whose count has reached zero
// answers B once its predecessor with the same AWID has answered, so B keeps AW
// order per AWID while different IDs pass each other. Answers wait in a
// two-entry queue, so BREADY only pops it.
module hyd_port_bresp #(
    parameter hyd_pkg::hyd_cfg_t Cfg = hyd_pkg::HydArrayCfg,
    parameter int unsigned TrackEntries = 32
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    output logic                                            free_valid_o,
    output logic                 [$clog2(TrackEntries)-1:0] free_idx_o,
    input  logic                                            alloc_i,
    input  logic                 [ hyd_pkg::ReqIdWidth-1:0] alloc_id_i,
    input  logic                                            issue_i,
    input  logic                 [$clog2(TrackEntries)-1:0] issue_tag_i,
    input  logic                                            issue_last_i,
    input  logic                 [       Cfg.NumSlices-1:0] ack_valid_i,
    input  hyd_pkg::hyd_wr_ack_t [       Cfg.NumSlices-1:0] ack_i,
    output logic                                            b_valid_o,
    output hyd_pkg::hyd_req_b_t                             b_o,
    input  logic                                            b_ready_i,
    output logic                                            idle_o
);

  import hyd_pkg::*;

  localparam int unsigned Entries = TrackEntries;
  localparam int unsigned IdxWidth = $clog2(Entries);
  localparam int unsigned Lanes = Cfg.NumSlices;
  localparam int unsigned LaneCountWidth = $clog2(Lanes + 1);
  // A burst of 256 beats of 32 bytes touches at most 129 lines
  localparam int unsigned PendingWidth = 8;
  localparam int unsigned BQueueDepth = 2;

  logic [Entries-1:0] valid_q;
  logic [Entries-1:0][ReqIdWidth-1:0] id_q;
  logic [Entries-1:0][PendingWidth-1:0] pending_q;
  logic [Entries-1:0] all_issued_q;
  logic [Entries-1:0] err_q;
  logic [Entries-1:0] head_ok_q;
  logic [Entries-1:0] tail_q;
  logic [Entries-1:0] has_next_q;
  logic [Entries-1:0][IdxWidth-1:0] next_q;

  // Free entry, found one cycle ahead
  //
  // Both answers are searched, with and without the offered entry, and
  // alloc_i only picks one. It follows WVALID through the end of a burst, so
  // it must not run through the search.
  logic free_valid_q;
  logic [IdxWidth-1:0] free_idx_q;
  logic [Entries-1:0] free_now;
  logic [Entries-1:0] free_others;
  logic [IdxWidth-1:0] first_free;
  logic [IdxWidth-1:0] first_other;

  always_comb begin
    free_now = ~valid_q;
    free_others = free_now;
    free_others[free_idx_q] = 1'b0;
    first_free = '0;
    first_other = '0;
    for (int e = Entries - 1; e >= 0; e--) begin
      if (free_now[e]) begin
        first_free = IdxWidth'(e);
      end
      if (free_others[e]) begin
        first_other = IdxWidth'(e);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_valid_q <= 1'b0;
      free_idx_q   <= '0;
    end else if (alloc_i) begin
      free_valid_q <= |free_others;
      free_idx_q   <= first_other;
    end else begin
      free_valid_q <= |free_now;
      free_idx_q   <= first_free;
    end
  end

  assign free_valid_o = free_valid_q;
  assign free_idx_o   = free_idx_q;

  // Acknowledges per entry this cycle
  logic [Entries-1:0][LaneCountWidth-1:0] ack_count;
  logic [Entries-1:0] ack_err;
  logic [Entries-1:0] issue_hit;

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      ack_count[e] = '0;
      ack_err[e]   = 1'b0;
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        if (ack_valid_i[lane] && (ack_i[lane].tag[IdxWidth-1:0] == IdxWidth'(e))) begin
          ack_count[e] = ack_count[e] + 1'b1;
          ack_err[e]   = ack_err[e] | ack_i[lane].err;
        end
      end
      issue_hit[e] = issue_i && (issue_tag_i == IdxWidth'(e));
    end
  end

  // Finished entries whose same-ID predecessor has answered
  logic [Entries-1:0] done;
  logic [Entries-1:0] ready;
  logic pick_valid;
  logic [IdxWidth-1:0] pick_idx;
  logic b_load;

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      done[e] = valid_q[e] && all_issued_q[e] && !issue_hit[e] &&
          (pending_q[e] == PendingWidth'(ack_count[e]));
      ready[e] = done[e] && head_ok_q[e];
    end
    pick_idx = '0;
    for (int e = Entries - 1; e >= 0; e--) begin
      if (ready[e]) begin
        pick_idx = IdxWidth'(e);
      end
    end
    pick_valid = |ready;
  end

  // B queue
  hyd_req_b_t b_answer;
  logic b_queue_full;
  logic b_queue_empty;

  assign b_load = pick_valid && !b_queue_full;

  always_comb begin
    b_answer.id   = id_q[pick_idx];
    b_answer.resp = (err_q[pick_idx] || ack_err[pick_idx]) ? RespSlverr : RespOkay;
  end

  hyd_fifo #(
      .Depth(BQueueDepth),
      .T(hyd_req_b_t)
  ) u_b_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (b_load),
      .data_i (b_answer),
      .full_o (b_queue_full),
      .pop_i  (b_valid_o && b_ready_i),
      .data_o (b_o),
      .empty_o(b_queue_empty),
      .count_o()
  );

  assign b_valid_o = !b_queue_empty;

  // Same-ID tail lookup
  logic [Entries-1:0] tail_match;
  logic pred_found;
  logic [IdxWidth-1:0] pred_idx;
  logic pred_answers;

  always_comb begin
    pred_idx = '0;
    for (int unsigned e = 0; e < Entries; e++) begin
      tail_match[e] = valid_q[e] && tail_q[e] && (id_q[e] == alloc_id_i);
      if (tail_match[e]) begin
        pred_idx = IdxWidth'(e);
      end
    end
    pred_found = |tail_match;
  end

  assign pred_answers = b_load && (pick_idx == pred_idx);

  // Entry updates
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      id_q <= '0;
      pending_q <= '0;
      all_issued_q <= '0;
      err_q <= '0;
      head_ok_q <= '0;
      tail_q <= '0;
      has_next_q <= '0;
      next_q <= '0;
    end else begin
      // Line counts
      for (int unsigned e = 0; e < Entries; e++) begin
        pending_q[e] <= pending_q[e] + PendingWidth'(issue_hit[e]) - PendingWidth'(ack_count[e]);
        if (ack_err[e]) begin
          err_q[e] <= 1'b1;
        end
      end
      if (issue_i && issue_last_i) begin
        all_issued_q[issue_tag_i] <= 1'b1;
      end

      // Answer and wake the same-ID successor
      if (b_load) begin
        valid_q[pick_idx] <= 1'b0;
        tail_q[pick_idx]  <= 1'b0;
        if (has_next_q[pick_idx]) begin
          head_ok_q[next_q[pick_idx]] <= 1'b1;
        end
      end

      // Allocation links behind the same-ID tail
      if (alloc_i) begin
        valid_q[free_idx_q] <= 1'b1;
        id_q[free_idx_q] <= alloc_id_i;
        pending_q[free_idx_q] <= '0;
        all_issued_q[free_idx_q] <= 1'b0;
        err_q[free_idx_q] <= 1'b0;
        tail_q[free_idx_q] <= 1'b1;
        has_next_q[free_idx_q] <= 1'b0;
        head_ok_q[free_idx_q] <= !pred_found || pred_answers;
        if (pred_found && !pred_answers) begin
          tail_q[pred_idx] <= 1'b0;
          has_next_q[pred_idx] <= 1'b1;
          next_q[pred_idx] <= free_idx_q;
        end
      end
    end
  end

  assign idle_o = !(|valid_q) && b_queue_empty;

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // B handshake stability
  assert property (b_valid_o && !b_ready_i |=> b_valid_o && $stable(b_o))
  else $error("hyd_port_bresp: B changed before BREADY");

  // Entry bookkeeping
  assert property (alloc_i |-> free_valid_q && !valid_q[free_idx_q])
  else $error("hyd_port_bresp: allocation into a busy entry");
  assert property (issue_i |-> valid_q[issue_tag_i] && !all_issued_q[issue_tag_i])
  else $error("hyd_port_bresp: line issued for a closed entry");
  for (genvar lane = 0; lane < Lanes; lane++) begin : gen_ack_check
    assert property (ack_valid_i[lane] |-> ack_i[lane].tag < RobIdxWidth'(Entries) &&
        valid_q[ack_i[lane].tag[IdxWidth-1:0]])
    else $error("hyd_port_bresp: acknowledge for a free entry");
  end
  for (genvar e = 0; e < Entries; e++) begin : gen_count_check
    assert property (valid_q[e] |-> PendingWidth'(ack_count[e]) <= pending_q[e])
    else $error("hyd_port_bresp: more acknowledges than lines");
  end
  assert property ($onehot0(tail_match))
  else $error("hyd_port_bresp: two tails for one AWID");
`endif

endmodule
