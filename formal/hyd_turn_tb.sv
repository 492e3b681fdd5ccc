// Random chains through the turn properties at four and eight slots
module hyd_turn_tb;

  localparam int unsigned NumPhases = 40;
  localparam int unsigned PhaseCycles = 500;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  hyd_turn_drive #(
      .Slots(4)
  ) u_four (
      .clk_i (clk),
      .rst_ni(rst_n)
  );

  hyd_turn_drive #(
      .Slots(8)
  ) u_eight (
      .clk_i (clk),
      .rst_ni(rst_n)
  );

  initial begin
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (NumPhases * PhaseCycles) @(negedge clk);
    $display("four slots: %0d starts, eight slots: %0d starts", u_four.starts, u_eight.starts);
    $display("most starts ahead of a new slot: %0d of %0d (four), %0d of %0d (eight)",
             u_four.u_prop.most_waited[1], u_four.u_prop.NewBound, u_eight.u_prop.most_waited[1],
             u_eight.u_prop.NewBound);
    $display("most starts ahead of a started slot: %0d of %0d (four), %0d of %0d (eight)",
             u_four.u_prop.most_waited[0], u_four.u_prop.StartedBound,
             u_eight.u_prop.most_waited[0], u_eight.u_prop.StartedBound);
    $display("started chains given the turn ahead of a new one: %0d (four), %0d (eight)",
             u_four.u_prop.forced_started, u_eight.u_prop.forced_started);
    $display("PASS turn_properties");
    $finish;
  end

endmodule

// Legal random use of one turn, as the reorder buffer drives it
module hyd_turn_drive #(
    parameter int unsigned Slots = 4
) (
    input logic clk_i,
    input logic rst_ni
);

  localparam int unsigned SlotWidth = $clog2(Slots);

  logic open;
  logic close;
  logic [SlotWidth-1:0] close_slot;
  logic arrive;
  logic [SlotWidth-1:0] arrive_slot;
  logic wake;
  logic [SlotWidth-1:0] wake_slot;
  logic start;
  logic start_wake;
  int unsigned starts;

  hyd_turn_prop #(
      .Slots(Slots)
  ) u_prop (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .open_i       (open),
      .close_i      (close),
      .close_slot_i (close_slot),
      .arrive_i     (arrive),
      .arrive_slot_i(arrive_slot),
      .wake_i       (wake),
      .wake_slot_i  (wake_slot),
      .start_i      (start),
      .start_wake_i (start_wake)
  );

  // A random slot among those that a mask allows, or none
  function automatic bit pick(logic [Slots-1:0] allowed, output logic [SlotWidth-1:0] slot);
    int unsigned first;
    first = $urandom % Slots;
    for (int unsigned step = 0; step < Slots; step++) begin
      int unsigned candidate = (first + step) % Slots;
      if (allowed[candidate]) begin
        slot = SlotWidth'(candidate);
        return 1'b1;
      end
    end
    slot = '0;
    return 1'b0;
  endfunction

  int unsigned rate;
  int unsigned start_rate;

  always @(negedge clk_i) begin
    logic [Slots-1:0] idle_busy;
    if ($urandom % 500 == 0) begin
      rate = 10 + $urandom % 90;
      start_rate = 10 + $urandom % 80;
    end
    idle_busy = u_prop.busy_q & ~u_prop.waiting_q;
    open = rst_ni && u_prop.room_q && ($urandom % 100) < rate;
    arrive = rst_ni && ($urandom % 100) < rate && pick(idle_busy, arrive_slot);
    if (arrive) begin
      idle_busy[arrive_slot] = 1'b0;
    end
    wake = rst_ni && ($urandom % 100) < rate && pick(idle_busy, wake_slot);
    if (wake) begin
      idle_busy[wake_slot] = 1'b0;
    end

    // Now and then the woken slot's head arrives in the same cycle
    if (arrive && !u_prop.fresh_q[arrive_slot] && ($urandom % 20) == 0) begin
      wake = 1'b1;
      wake_slot = arrive_slot;
    end
    close = rst_ni && ($urandom % 100) < rate / 2 && pick(idle_busy & ~u_prop.fresh_q, close_slot);
    start_wake = 1'($urandom);
    start = rst_ni && ($urandom % 100) < start_rate;

    // A new chain is woken only when it starts in that cycle
    if (wake && u_prop.fresh_q[wake_slot] &&
        !(start && !u_prop.turn_valid && (start_wake || !arrive))) begin
      wake = 1'b0;
    end
    start = start && (u_prop.turn_valid || arrive || wake);
  end

  always @(posedge clk_i) begin
    if (rst_ni && start) begin
      starts <= starts + 1;
    end
  end

  initial begin
    rate = 50;
    start_rate = 60;
    starts = 0;
  end

endmodule
