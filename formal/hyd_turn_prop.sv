// Turn order of the read chains on R
module hyd_turn_prop #(
    parameter int unsigned Slots = 4
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     open_i,
    input logic                     close_i,
    input logic [$clog2(Slots)-1:0] close_slot_i,
    input logic                     arrive_i,
    input logic [$clog2(Slots)-1:0] arrive_slot_i,
    input logic                     wake_i,
    input logic [$clog2(Slots)-1:0] wake_slot_i,
    input logic                     start_i,
    input logic                     start_wake_i
);

  localparam int unsigned SlotWidth = $clog2(Slots);

  // New starts in a row allowed while a started chain waits, and the starts that
  // may go ahead of a waiting slot of each class
  localparam int unsigned StreakLimit = 2;
  localparam int unsigned NewBound = (Slots - 1) + (Slots - 1 + StreakLimit - 1) / StreakLimit;
  localparam int unsigned StartedBound = (StreakLimit + 1) * (Slots - 1) + StreakLimit;
  localparam int unsigned WaitWidth = $clog2(StartedBound + 2);
  localparam int unsigned RunWidth = $clog2(StreakLimit + 1);

  // Unit under proof. With no chain waiting, the reorder buffer starts an
  // arriving head or the woken successor of the finishing piece, and it always
  // follows the turn otherwise.
  logic [SlotWidth-1:0] free_slot;
  logic turn_valid;
  logic [SlotWidth-1:0] turn_slot;
  logic [SlotWidth-1:0] start_slot;

  always_comb begin
    if (turn_valid) begin
      start_slot = turn_slot;
    end else if (wake_i && (start_wake_i || !arrive_i)) begin
      start_slot = wake_slot_i;
    end else begin
      start_slot = arrive_slot_i;
    end
  end

  hyd_port_turn #(
      .Slots(Slots)
  ) u_turn (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .free_slot_o  (free_slot),
      .open_i       (open_i),
      .close_i      (close_i),
      .close_slot_i (close_slot_i),
      .arrive_i     (arrive_i),
      .arrive_slot_i(arrive_slot_i),
      .wake_i       (wake_i),
      .wake_slot_i  (wake_slot_i),
      .turn_valid_o (turn_valid),
      .turn_slot_o  (turn_slot),
      .start_i      (start_i),
      .start_slot_i (start_slot)
  );

  // Open chains, new chains and waiting chains, from the inputs alone. A chain is
  // new from its open until its first start, and a waiting chain keeps its class.
  logic [Slots-1:0] busy_q;
  logic [Slots-1:0] fresh_q;
  logic [Slots-1:0] waiting_q;
  logic [Slots-1:0] started;
  logic [Slots-1:0] join_arrive;
  logic [Slots-1:0] join_wake;
  logic [Slots-1:0] joins;
  logic [Slots-1:0] stays;
  logic room_q;
  logic [Slots-1:0] free_after_open;

  always_comb begin
    started = '0;
    if (start_i) begin
      started[start_slot] = 1'b1;
    end
    join_arrive = '0;
    if (arrive_i) begin
      join_arrive[arrive_slot_i] = 1'b1;
    end
    join_wake = '0;
    if (wake_i) begin
      join_wake[wake_slot_i] = 1'b1;
    end
    join_arrive &= ~started;
    join_wake &= ~started & ~join_arrive;
    joins = join_arrive | join_wake;
    stays = waiting_q & ~started;
    free_after_open = ~busy_q;
    if (open_i) begin
      free_after_open[free_slot] = 1'b0;
    end
  end

  // A start in the slot that wakes is the woken entry, which starts a started
  // chain even when its predecessor was the chain's first piece in this cycle
  logic start_new;

  assign start_new = start_i && fresh_q[start_slot] && !(wake_i && wake_slot_i == start_slot);

  // Order of becoming ready: earlier_q[a][b] while slot a waits since before slot
  // b. Of two slots that join in one cycle, the arriving one is earlier.
  logic [Slots-1:0][Slots-1:0] earlier_q;
  logic [RunWidth-1:0] run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      fresh_q <= '0;
      waiting_q <= '0;
      earlier_q <= '0;
      run_q <= '0;
      room_q <= 1'b1;
    end else begin
      room_q <= |free_after_open;
      if (close_i) begin
        busy_q[close_slot_i] <= 1'b0;
      end
      if (open_i) begin
        busy_q[free_slot]  <= 1'b1;
        fresh_q[free_slot] <= 1'b1;
      end
      if (start_i) begin
        fresh_q[start_slot] <= 1'b0;
        if (!start_new) begin
          run_q <= '0;
        end else if (run_q != RunWidth'(StreakLimit)) begin
          run_q <= run_q + 1'b1;
        end
      end
      waiting_q <= stays | joins;
      for (int unsigned later = 0; later < Slots; later++) begin
        for (int unsigned first = 0; first < Slots; first++) begin
          if (stays[later]) begin
            earlier_q[first][later] <= stays[first] && earlier_q[first][later];
          end else if (joins[later]) begin
            earlier_q[first][later] <= stays[first] || (join_arrive[first] && join_wake[later]);
          end else begin
            earlier_q[first][later] <= 1'b0;
          end
        end
      end
    end
  end

  // Starts while a slot waits, its own start excluded
  logic [Slots-1:0][WaitWidth-1:0] waited_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waited_q <= '0;
    end else begin
      for (int unsigned waiter = 0; waiter < Slots; waiter++) begin
        if (!stays[waiter]) begin
          waited_q[waiter] <= '0;
        end else if (start_i) begin
          waited_q[waiter] <= waited_q[waiter] + 1'b1;
        end
      end
    end
  end

  // Checked conditions
  logic start_waits;
  logic new_waits;
  logic started_waits;
  logic free_ok;
  logic valid_ok;
  logic slot_ok;
  logic order_ok;
  logic streak_ok;
  logic first_ok;
  logic bound_ok;

  assign start_waits = start_i && waiting_q[start_slot];
  assign new_waits = |(waiting_q & fresh_q);
  assign started_waits = |(waiting_q & ~fresh_q);

  assign free_ok = !open_i || !busy_q[free_slot];
  assign valid_ok = turn_valid == (|waiting_q);
  assign slot_ok = !turn_valid || waiting_q[turn_slot];
  assign streak_ok = !(start_new && started_waits) || run_q != RunWidth'(StreakLimit);
  assign first_ok = !(start_i && !start_new && new_waits) || run_q == RunWidth'(StreakLimit);

  always_comb begin
    order_ok = 1'b1;
    bound_ok = 1'b1;
    for (int unsigned waiter = 0; waiter < Slots; waiter++) begin
      if (start_waits && waiting_q[waiter] && earlier_q[waiter][start_slot] &&
          fresh_q[waiter] == fresh_q[start_slot]) begin
        order_ok = 1'b0;
      end
      if (waited_q[waiter] > WaitWidth'(fresh_q[waiter] ? NewBound : StartedBound)) begin
        bound_ok = 1'b0;
      end
    end
  end

  // Induction aids
  //
  // The checked conditions are not inductive on their own. We tie the unit's slot
  // flags, streak count and FIFOs to the model through hierarchical references,
  // and bound the starts that may still go ahead of each waiting slot: p slots of
  // its class ahead and a streak of r allow p + (p + r) / 2 more starts ahead of a
  // new slot and 3p + 2 - r ahead of a started one.
  localparam int unsigned NumClasses = 2;
  localparam int unsigned ClassNew = 0;
  localparam int unsigned ClassStarted = 1;
  localparam int unsigned CountWidth = SlotWidth + 1;
  localparam int unsigned SumWidth = WaitWidth + 3;

  logic flags_ok;
  logic queue_ok;
  logic earlier_ok;
  logic ahead_ok;

  assign flags_ok = u_turn.busy_q == busy_q && u_turn.fresh_q == fresh_q &&
      u_turn.ready_q == waiting_q && u_turn.streak_q == run_q &&
      run_q <= RunWidth'(StreakLimit) && (waiting_q & ~busy_q) == '0 &&
      (!room_q || !busy_q[free_slot]);

  always_comb begin
    queue_ok = u_turn.gen_queue[ClassNew].write_q ==
        SlotWidth'(u_turn.queue_read[ClassNew] + u_turn.queue_count[ClassNew]) &&
        u_turn.gen_queue[ClassStarted].write_q ==
        SlotWidth'(u_turn.queue_read[ClassStarted] + u_turn.queue_count[ClassStarted]);
    for (int unsigned c = 0; c < NumClasses; c++) begin
      logic [CountWidth-1:0] count;
      logic [SlotWidth-1:0] read;
      logic [Slots-1:0] held;
      count = u_turn.queue_count[c];
      read  = u_turn.queue_read[c];
      held  = '0;
      if (count != '0 && u_turn.queue_head[c] != u_turn.queue_entry[c][read]) begin
        queue_ok = 1'b0;
      end
      for (int unsigned place = 0; place < Slots; place++) begin
        logic [SlotWidth-1:0] slot;
        slot = u_turn.queue_entry[c][read+SlotWidth'(place)];
        if (CountWidth'(place) < count) begin
          if (held[slot]) begin
            queue_ok = 1'b0;
          end
          held[slot] = 1'b1;
          for (int unsigned behind = place + 1; behind < Slots; behind++) begin
            if (CountWidth'(behind) < count &&
                !earlier_q[slot][u_turn.queue_entry[c][read+SlotWidth'(behind)]]) begin
              queue_ok = 1'b0;
            end
          end
        end
      end
      if (count > CountWidth'(Slots) ||
          held != (waiting_q & (c == ClassNew ? fresh_q : ~fresh_q))) begin
        queue_ok = 1'b0;
      end
    end
  end

  always_comb begin
    earlier_ok = 1'b1;
    ahead_ok   = 1'b1;
    for (int unsigned waiter = 0; waiter < Slots; waiter++) begin
      logic [SumWidth-1:0] ahead;
      logic [SumWidth-1:0] most;
      ahead = '0;
      for (int unsigned other = 0; other < Slots; other++) begin
        if (earlier_q[other][waiter]) begin
          if (!waiting_q[other] || !waiting_q[waiter] || earlier_q[waiter][other]) begin
            earlier_ok = 1'b0;
          end
          if (fresh_q[other] == fresh_q[waiter]) begin
            ahead += 1'b1;
          end
        end
      end
      if (fresh_q[waiter]) begin
        most = SumWidth'(waited_q[waiter]) + ahead +
            (ahead + SumWidth'(run_q)) / SumWidth'(StreakLimit);
      end else begin
        most = SumWidth'(waited_q[waiter]) + SumWidth'(StreakLimit + 1) * ahead +
            SumWidth'(StreakLimit) - SumWidth'(run_q);
      end
      if (!waiting_q[waiter]) begin
        if (waited_q[waiter] != '0) begin
          ahead_ok = 1'b0;
        end
      end else if (most > SumWidth'(fresh_q[waiter] ? NewBound : StartedBound)) begin
        ahead_ok = 1'b0;
      end
    end
  end

  // Legal use, as the reorder buffer drives the turn. A new chain is woken only
  // in the cycle it starts, and the head of a woken chain may arrive in that cycle.
  logic open_legal;
  logic close_legal;
  logic join_legal;
  logic start_legal;

  assign open_legal = !open_i || room_q;
  assign close_legal = !close_i || (busy_q[close_slot_i] && !waiting_q[close_slot_i] &&
      !joins[close_slot_i]);
  assign join_legal = (!arrive_i || (busy_q[arrive_slot_i] && !waiting_q[arrive_slot_i])) &&
      (!wake_i || (busy_q[wake_slot_i] && !waiting_q[wake_slot_i] &&
      (!fresh_q[wake_slot_i] || started[wake_slot_i])));
  assign start_legal = !start_i || turn_valid || arrive_i || wake_i;

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  // The proof reads immediate assertions only
  always_comb begin
    assume (rst_ni == !init_q);
    if (rst_ni) begin
      assume (open_legal);
      assume (close_legal);
      assume (join_legal);
      assume (start_legal);
      assert (free_ok);
      assert (valid_ok);
      assert (slot_ok);
      assert (order_ok);
      assert (streak_ok);
      assert (first_ok);
      assert (bound_ok);
      assert (flags_ok);
      assert (queue_ok);
      assert (earlier_ok);
      assert (ahead_ok);
    end
  end
`else
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  assume property (open_legal)
  else $error("chain opened with no free slot");
  assume property (close_legal)
  else $error("slot %0d closed while free or waiting", close_slot_i);
  assume property (join_legal)
  else $error("chain joined the turn twice, from a free slot or woken while new");
  assume property (start_legal)
  else $error("start with no chain to start");

  assert property (free_ok)
  else $error("free slot %0d is busy", free_slot);
  assert property (valid_ok)
  else $error("turn valid %0b with waiting slots %b", turn_valid, waiting_q);
  assert property (slot_ok)
  else $error("turn slot %0d does not wait", turn_slot);
  assert property (order_ok)
  else
    $error("slot %0d started ahead of a slot of its class that became ready earlier", start_slot);
  assert property (streak_ok)
  else
    $error(
        "new slot %0d started after %0d new starts while a started slot waits",
        start_slot,
        StreakLimit
    );
  assert property (first_ok)
  else $error("started slot %0d went ahead of a new slot after %0d new starts", start_slot, run_q);
  assert property (bound_ok)
  else
    $error("a slot waited for more than %0d (new) or %0d (started) starts", NewBound, StartedBound);

  assert property (flags_ok)
  else $error("slot flags or streak of the unit differ from the model");
  assert property (queue_ok)
  else $error("a FIFO differs from the waiting slots of its class in ready order");
  assert property (earlier_ok)
  else $error("ready order kept for a slot that does not wait, or both ways");
  assert property (ahead_ok)
  else $error("more starts may still go ahead of a waiting slot than its bound allows");

  // How close the stimulus came to the bounds
  int unsigned most_waited[2];
  int unsigned forced_started;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      most_waited <= '{0, 0};
      forced_started <= 0;
    end else begin
      for (int unsigned waiter = 0; waiter < Slots; waiter++) begin
        if (stays[waiter] && start_i && int'(waited_q[waiter]) + 1 > most_waited[fresh_q[waiter]]) begin
          most_waited[fresh_q[waiter]] <= int'(waited_q[waiter]) + 1;
        end
      end
      if (start_i && !start_new && new_waits) begin
        forced_started <= forced_started + 1;
      end
    end
  end
`endif

endmodule
