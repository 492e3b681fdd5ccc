// Turns of the read chains on the R channel
//
// Each chain of same-ID reads holds a slot from its first entry until its last
// entry drains, and a slot is ready while the chain's head has its line and
// waits to start. Ready slots queue in the order they became ready, in one FIFO
// for new chains (not started yet) and one for started chains. The turn goes to
// the head of the new FIFO, unless a started chain waits and the last two starts
// were both of new chains, in which case the head of the started FIFO goes.
module hyd_port_turn #(
    parameter int unsigned Slots = 64
) (
    input logic clk_i,
    input logic rst_ni,
    output logic [$clog2(Slots)-1:0] free_slot_o,
    input logic open_i,
    input logic close_i,
    input logic [$clog2(Slots)-1:0] close_slot_i,
    input logic arrive_i,
    input logic [$clog2(Slots)-1:0] arrive_slot_i,
    input logic wake_i,
    input logic [$clog2(Slots)-1:0] wake_slot_i,
    output logic turn_valid_o,
    output logic [$clog2(Slots)-1:0] turn_slot_o,
    input logic start_i,
    input logic [$clog2(Slots)-1:0] start_slot_i
);

  localparam int unsigned SlotWidth = $clog2(Slots);
  localparam int unsigned CountWidth = SlotWidth + 1;
  localparam int unsigned StreakLimit = 2;
  localparam int unsigned StreakWidth = $clog2(StreakLimit + 1);

  // Queue classes, and the push lanes in their order within one cycle
  localparam int unsigned NumClasses = 2;
  localparam int unsigned ClassNew = 0;
  localparam int unsigned ClassStarted = 1;
  localparam int unsigned NumLanes = 2;
  localparam int unsigned LaneArrive = 0;
  localparam int unsigned LaneWake = 1;

  logic [Slots-1:0] busy_q;
  logic [Slots-1:0] ready_q;
  logic [Slots-1:0] fresh_q;
  logic [SlotWidth-1:0] free_slot_q;
  logic [StreakWidth-1:0] streak_q;

  // Joining slots
  //
  // A slot that starts in the cycle it becomes ready is not queued. A slot that
  // arrives and wakes in one cycle is queued once, on its arrival.
  logic arrive_joins;
  logic wake_joins;
  logic [NumClasses-1:0][NumLanes-1:0] push;
  logic [NumLanes-1:0][SlotWidth-1:0] push_slot;

  assign arrive_joins = arrive_i && !(start_i && start_slot_i == arrive_slot_i);
  assign wake_joins = wake_i && !(start_i && start_slot_i == wake_slot_i) &&
      !(arrive_i && arrive_slot_i == wake_slot_i);

  assign push[ClassNew][LaneArrive] = arrive_joins && fresh_q[arrive_slot_i];
  assign push[ClassNew][LaneWake] = 1'b0;
  assign push[ClassStarted][LaneArrive] = arrive_joins && !fresh_q[arrive_slot_i];
  assign push[ClassStarted][LaneWake] = wake_joins;
  assign push_slot[LaneArrive] = arrive_slot_i;
  assign push_slot[LaneWake] = wake_slot_i;

  // Turn
  logic [NumClasses-1:0][CountWidth-1:0] queue_count;
  logic [NumClasses-1:0][SlotWidth-1:0] queue_head;
  logic new_turn;
  logic [NumClasses-1:0] pop;

  assign new_turn = queue_count[ClassNew] != '0 &&
      (queue_count[ClassStarted] == '0 || streak_q != StreakWidth'(StreakLimit));
  assign turn_valid_o = |ready_q;
  assign turn_slot_o = new_turn ? queue_head[ClassNew] : queue_head[ClassStarted];

  assign pop[ClassNew] = start_i && turn_valid_o && new_turn;
  assign pop[ClassStarted] = start_i && turn_valid_o && !new_turn;

  // Ready FIFOs
  //
  // The head slot is kept in a register beside the storage, so the turn is a
  // choice between two flops.
  logic [NumClasses-1:0][Slots-1:0][SlotWidth-1:0] queue_entry;
  logic [NumClasses-1:0][SlotWidth-1:0] queue_read;

  for (genvar c = 0; c < NumClasses; c++) begin : gen_queue
    logic [Slots-1:0][SlotWidth-1:0] entry_q;
    logic [SlotWidth-1:0] read_q;
    logic [SlotWidth-1:0] write_q;
    logic [CountWidth-1:0] count_q;
    logic [SlotWidth-1:0] head_q;
    logic [SlotWidth-1:0] read_after;
    logic [SlotWidth-1:0] write_after;
    logic [SlotWidth-1:0] pushes;
    logic emptied;
    logic [SlotWidth-1:0] head_next;

    assign read_after = read_q + 1'b1;
    assign write_after = write_q + SlotWidth'(push[c][LaneArrive]);
    assign pushes = SlotWidth'(push[c][LaneArrive]) + SlotWidth'(push[c][LaneWake]);
    assign emptied = count_q == CountWidth'(pop[c]);

    // Next head
    always_comb begin
      head_next = head_q;
      if (emptied) begin
        if (push[c][LaneArrive]) begin
          head_next = push_slot[LaneArrive];
        end else if (push[c][LaneWake]) begin
          head_next = push_slot[LaneWake];
        end
      end else if (pop[c]) begin
        head_next = entry_q[read_after];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_q  <= '0;
        write_q <= '0;
        count_q <= '0;
        head_q  <= '0;
      end else begin
        if (pop[c]) begin
          read_q <= read_after;
        end
        write_q <= write_q + pushes;
        count_q <= count_q + CountWidth'(pushes) - CountWidth'(pop[c]);
        head_q  <= head_next;
      end
    end

    // Storage
    always_ff @(posedge clk_i) begin
      if (push[c][LaneArrive]) begin
        entry_q[write_q] <= push_slot[LaneArrive];
      end
      if (push[c][LaneWake]) begin
        entry_q[write_after] <= push_slot[LaneWake];
      end
    end

    assign queue_count[c] = count_q;
    assign queue_head[c]  = head_q;
    assign queue_entry[c] = entry_q;
    assign queue_read[c]  = read_q;
  end

  // Free slot, found one cycle ahead. A chain never outlives its last entry, so
  // a free slot is always left for a new chain.
  logic [Slots-1:0] free_after_open;
  logic [SlotWidth-1:0] free_next;

  always_comb begin
    free_after_open = ~busy_q;
    if (open_i) begin
      free_after_open[free_slot_q] = 1'b0;
    end
    free_next = '0;
    for (int s = Slots - 1; s >= 0; s--) begin
      if (free_after_open[s]) begin
        free_next = SlotWidth'(s);
      end
    end
  end

  assign free_slot_o = free_slot_q;

  // Slot state and the count of new starts in a row
  //
  // A start in the slot that wakes in the same cycle is the woken entry, which
  // follows a piece of its own chain, so it restarts the count even when that
  // piece was the chain's first and started from its line in this cycle.
  logic start_new;

  assign start_new = fresh_q[start_slot_i] && !(wake_i && wake_slot_i == start_slot_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      ready_q <= '0;
      fresh_q <= '0;
      free_slot_q <= '0;
      streak_q <= '0;
    end else begin
      free_slot_q <= free_next;

      if (close_i) begin
        busy_q[close_slot_i] <= 1'b0;
      end
      if (open_i) begin
        busy_q[free_slot_q]  <= 1'b1;
        fresh_q[free_slot_q] <= 1'b1;
      end

      if (start_i) begin
        ready_q[start_slot_i] <= 1'b0;
        fresh_q[start_slot_i] <= 1'b0;
        if (!start_new) begin
          streak_q <= '0;
        end else if (streak_q != StreakWidth'(StreakLimit)) begin
          streak_q <= streak_q + 1'b1;
        end
      end
      if (arrive_joins) begin
        ready_q[arrive_slot_i] <= 1'b1;
      end
      if (wake_joins) begin
        ready_q[wake_slot_i] <= 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  initial begin
    assert (Slots == (1 << SlotWidth))
    else $error("hyd_port_turn: the queue pointers wrap only over a power-of-two slot count");
  end

  // Chains open in free slots and close in busy ones
  assert property (open_i |-> !busy_q[free_slot_q])
  else $error("hyd_port_turn: chain opened in a busy slot");
  assert property (close_i |-> busy_q[close_slot_i] && !ready_q[close_slot_i])
  else $error("hyd_port_turn: closed a free or waiting slot");
  assert property (ready_q == (ready_q & busy_q))
  else $error("hyd_port_turn: a free slot waits for a turn");

  // Only chains that do not wait already join the turn. A new chain wakes only in
  // the cycle of its first start, when a one-beat head starts straight from its line.
  assert property (arrive_i |-> busy_q[arrive_slot_i] && !ready_q[arrive_slot_i])
  else $error("hyd_port_turn: arrival for a free or waiting slot");
  assert property (wake_i |-> busy_q[wake_slot_i] && !ready_q[wake_slot_i])
  else $error("hyd_port_turn: woken chain in a free or waiting slot");
  assert property (wake_i && fresh_q[wake_slot_i] |-> start_i && start_slot_i == wake_slot_i)
  else $error("hyd_port_turn: new chain woken without starting");

  // The turn slot starts whenever any slot waits
  assert property (turn_valid_o |-> ready_q[turn_slot_o])
  else $error("hyd_port_turn: turn given to a slot that does not wait");
  assert property (start_i && turn_valid_o |-> start_slot_i == turn_slot_o)
  else $error("hyd_port_turn: a chain started out of turn");
  assert property (start_i && !turn_valid_o |-> (arrive_i && start_slot_i == arrive_slot_i) ||
                   (wake_i && start_slot_i == wake_slot_i))
  else $error("hyd_port_turn: a chain started that neither waits nor joins the turn now");

  // Every ready slot is queued exactly once, in the FIFO of its class
  logic [Slots-1:0] queued_q;
  logic [Slots-1:0][CountWidth-1:0] copies;
  logic [CountWidth-1:0] ready_count;
  logic class_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NumClasses; c++) begin
        if (pop[c]) begin
          queued_q[queue_head[c]] <= 1'b0;
        end
      end
      for (int unsigned c = 0; c < NumClasses; c++) begin
        for (int unsigned lane = 0; lane < NumLanes; lane++) begin
          if (push[c][lane]) begin
            queued_q[push_slot[lane]] <= 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    ready_count = CountWidth'($countones(ready_q));
    copies = '0;
    class_ok = 1'b1;
    for (int unsigned c = 0; c < NumClasses; c++) begin
      for (int unsigned place = 0; place < Slots; place++) begin
        logic [SlotWidth-1:0] slot;
        slot = queue_entry[c][SlotWidth'(queue_read[c]+place)];
        if (place < queue_count[c]) begin
          copies[slot] += 1'b1;
          if (fresh_q[slot] != (c == ClassNew)) begin
            class_ok = 1'b0;
          end
        end
      end
    end
  end

  assert property (queue_count[ClassNew] + queue_count[ClassStarted] == ready_count)
  else $error("hyd_port_turn: queue counts differ from the ready slots");
  assert property (queued_q == ready_q)
  else $error("hyd_port_turn: queued slots differ from the ready slots");
  assert property (class_ok)
  else $error("hyd_port_turn: a slot queued in the FIFO of the other class");
  for (genvar s = 0; s < Slots; s++) begin : gen_copies_check
    assert property (copies[s] == CountWidth'(ready_q[s]))
    else $error("hyd_port_turn: slot %0d queued %0d times, ready %0b", s, copies[s], ready_q[s]);
  end

  // The turn is the head of the FIFO that the streak chooses
  for (genvar c = 0; c < NumClasses; c++) begin : gen_head_check
    assert property (queue_count[c] != '0 |-> queue_head[c] == queue_entry[c][queue_read[c]])
    else $error("hyd_port_turn: head register of queue %0d differs from its storage", c);
  end
  assert property (turn_valid_o |->
                   turn_slot_o == (new_turn ? queue_entry[ClassNew][queue_read[ClassNew]] :
                   queue_entry[ClassStarted][queue_read[ClassStarted]]))
  else $error("hyd_port_turn: turn slot %0d is not the head of its FIFO", turn_slot_o);
  assert property (turn_valid_o |->
                   (new_turn ? queue_count[ClassNew] : queue_count[ClassStarted]) != '0)
  else $error("hyd_port_turn: turn given from an empty FIFO");
`endif

endmodule
