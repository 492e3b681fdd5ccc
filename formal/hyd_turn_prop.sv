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
  localparam int unsigned CountWidth = $clog2(Slots + 1) + 1;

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

  // Open chains and waiting chains, from the inputs alone
  logic [Slots-1:0] busy_q;
  logic [Slots-1:0] waiting_q;
  logic [Slots-1:0] joins;
  logic [Slots-1:0] started;
  logic room_q;
  logic [Slots-1:0] free_after_open;

  always_comb begin
    started = '0;
    if (start_i) begin
      started[start_slot] = 1'b1;
    end
    joins = '0;
    if (arrive_i) begin
      joins[arrive_slot_i] = 1'b1;
    end
    if (wake_i) begin
      joins[wake_slot_i] = 1'b1;
    end
    joins &= ~started;
    free_after_open = ~busy_q;
    if (open_i) begin
      free_after_open[free_slot] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      waiting_q <= '0;
      room_q <= 1'b1;
    end else begin
      room_q <= |free_after_open;
      if (close_i) begin
        busy_q[close_slot_i] <= 1'b0;
      end
      if (open_i) begin
        busy_q[free_slot] <= 1'b1;
      end
      waiting_q <= (waiting_q & ~started) | joins;
    end
  end

  // Slots that started while another one waited
  logic [Slots-1:0][Slots-1:0] passed_q;
  logic [Slots-1:0][CountWidth-1:0] waited_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passed_q <= '0;
      waited_q <= '0;
    end else begin
      for (int unsigned waiter = 0; waiter < Slots; waiter++) begin
        if (!waiting_q[waiter] || (start_i && start_slot == SlotWidth'(waiter))) begin
          passed_q[waiter] <= '0;
          waited_q[waiter] <= '0;
        end else if (start_i) begin
          passed_q[waiter][start_slot] <= 1'b1;
          waited_q[waiter] <= waited_q[waiter] + 1'b1;
        end
      end
    end
  end

  // Checked conditions
  logic free_ok;
  logic valid_ok;
  logic slot_ok;
  logic pass_ok;
  logic bound_ok;

  assign free_ok  = !open_i || !busy_q[free_slot];
  assign valid_ok = turn_valid == (|waiting_q);
  assign slot_ok  = !turn_valid || waiting_q[turn_slot];

  always_comb begin
    pass_ok  = 1'b1;
    bound_ok = 1'b1;
    for (int unsigned waiter = 0; waiter < Slots; waiter++) begin
      if (waiting_q[waiter] && start_i && start_slot != SlotWidth'(waiter) &&
          passed_q[waiter][start_slot]) begin
        pass_ok = 1'b0;
      end
      if (waited_q[waiter] > CountWidth'(Slots - 1)) begin
        bound_ok = 1'b0;
      end
    end
  end

  // Legal use, as the reorder buffer drives the turn
  logic open_legal;
  logic close_legal;
  logic join_legal;
  logic start_legal;

  assign open_legal = !open_i || room_q;
  assign close_legal = !close_i || (busy_q[close_slot_i] && !waiting_q[close_slot_i] &&
      !joins[close_slot_i]);
  assign join_legal = (!arrive_i || (busy_q[arrive_slot_i] && !waiting_q[arrive_slot_i])) &&
      (!wake_i || (busy_q[wake_slot_i] && !waiting_q[wake_slot_i])) &&
      (!(arrive_i && wake_i && arrive_slot_i == wake_slot_i) ||
      (start_i && !turn_valid));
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
      assert (pass_ok);
      assert (bound_ok);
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
  else $error("chain joined the turn twice or from a free slot");
  assume property (start_legal)
  else $error("start with no chain to start");

  assert property (free_ok)
  else $error("free slot %0d is busy", free_slot);
  assert property (valid_ok)
  else $error("turn valid %0b with waiting slots %b", turn_valid, waiting_q);
  assert property (slot_ok)
  else $error("turn slot %0d does not wait", turn_slot);
  assert property (pass_ok)
  else $error("slot %0d started twice ahead of a waiting slot", start_slot);
  assert property (bound_ok)
  else $error("a slot waited for more than %0d starts", Slots - 1);
`endif

endmodule
