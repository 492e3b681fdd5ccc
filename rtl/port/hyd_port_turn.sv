// Turns of the read chains on the R channel
//
// Each chain of same-ID reads holds a slot from its first entry until its last
// entry drains, and a slot is marked ready while the chain's head has its line
// and waits to start. The turn goes to the first ready slot at or after a
// pointer, which then moves past the slot that started, so a ready chain waits
// for at most one piece of every other slot.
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

  logic [Slots-1:0] busy_q;
  logic [Slots-1:0] ready_q;
  logic [SlotWidth-1:0] pointer_q;
  logic [SlotWidth-1:0] free_slot_q;

  // First ready slot from the pointer, found as the first one in the upper part
  // or else the first one overall
  logic [Slots-1:0] upper;
  logic [Slots-1:0] ready_upper;
  logic [SlotWidth-1:0] first_upper;
  logic [SlotWidth-1:0] first_any;

  always_comb begin
    for (int unsigned s = 0; s < Slots; s++) begin
      upper[s] = SlotWidth'(s) >= pointer_q;
    end
    ready_upper = ready_q & upper;
    first_upper = '0;
    first_any   = '0;
    for (int s = Slots - 1; s >= 0; s--) begin
      if (ready_upper[s]) begin
        first_upper = SlotWidth'(s);
      end
      if (ready_q[s]) begin
        first_any = SlotWidth'(s);
      end
    end
  end

  assign turn_valid_o = |ready_q;
  assign turn_slot_o  = (|ready_upper) ? first_upper : first_any;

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

  // A chain head that waits is marked ready unless it starts in this cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      ready_q <= '0;
      pointer_q <= '0;
      free_slot_q <= '0;
    end else begin
      free_slot_q <= free_next;

      if (close_i) begin
        busy_q[close_slot_i] <= 1'b0;
      end
      if (open_i) begin
        busy_q[free_slot_q] <= 1'b1;
      end

      if (start_i) begin
        ready_q[start_slot_i] <= 1'b0;
        pointer_q <= start_slot_i + 1'b1;
      end
      if (arrive_i && !(start_i && start_slot_i == arrive_slot_i)) begin
        ready_q[arrive_slot_i] <= 1'b1;
      end
      if (wake_i && !(start_i && start_slot_i == wake_slot_i)) begin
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
    else $error("hyd_port_turn: the pointer wraps only over a power-of-two slot count");
  end

  // Chains open in free slots and close in busy ones
  assert property (open_i |-> !busy_q[free_slot_q])
  else $error("hyd_port_turn: chain opened in a busy slot");
  assert property (close_i |-> busy_q[close_slot_i] && !ready_q[close_slot_i])
  else $error("hyd_port_turn: closed a free or waiting slot");
  assert property (ready_q == (ready_q & busy_q))
  else $error("hyd_port_turn: a free slot waits for a turn");

  // Only chains that do not wait already join the turn
  assert property (arrive_i |-> busy_q[arrive_slot_i] && !ready_q[arrive_slot_i])
  else $error("hyd_port_turn: arrival for a free or waiting slot");
  assert property (wake_i |-> busy_q[wake_slot_i] && !ready_q[wake_slot_i])
  else $error("hyd_port_turn: woken chain in a free or waiting slot");
  assert property (arrive_i && wake_i && arrive_slot_i == wake_slot_i |->
                   start_i && start_slot_i == arrive_slot_i)
  else $error("hyd_port_turn: arrival and wake in one slot that does not start");

  // The turn slot starts whenever any slot waits
  assert property (turn_valid_o |-> ready_q[turn_slot_o])
  else $error("hyd_port_turn: turn given to a slot that does not wait");
  assert property (start_i && turn_valid_o |-> start_slot_i == turn_slot_o)
  else $error("hyd_port_turn: a chain started out of turn");
  assert property (start_i && !turn_valid_o |-> (arrive_i && start_slot_i == arrive_slot_i) ||
                   (wake_i && start_slot_i == wake_slot_i))
  else $error("hyd_port_turn: a chain started that neither waits nor joins the turn now");
`endif

endmodule
