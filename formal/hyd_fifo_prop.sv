// FIFO order and count properties with one tracked entry
module hyd_fifo_prop #(
    parameter int unsigned Depth = 2,
    parameter int unsigned Width = 8
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             push_i,
    input  logic [Width-1:0] data_i,
    input  logic             pop_i,
    input  logic             track_i,
    output logic             full_o,
    output logic             empty_o
);

  localparam int unsigned CountWidth = $clog2(Depth + 1);

  typedef logic [Width-1:0] data_t;
  typedef logic [CountWidth-1:0] count_t;

  data_t  data;
  count_t count;

  hyd_fifo #(
      .Depth(Depth),
      .T    (data_t)
  ) u_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (push_i),
      .data_i (data_i),
      .full_o (full_o),
      .pop_i  (pop_i),
      .data_o (data),
      .empty_o(empty_o),
      .count_o(count)
  );

  // Entries held, from the handshakes alone
  count_t held_q;
  logic   pushed;
  logic   popped;

  assign popped = pop_i && held_q != '0;
  assign pushed = push_i && (held_q != count_t'(Depth) || popped);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + count_t'(pushed) - count_t'(popped);
    end
  end

  // Tracked entry: its data and the number of entries ahead of it. Any push
  // may be the tracked one, so the proof covers every entry.
  logic   tracking_q;
  count_t ahead_q;
  data_t  tracked_q;
  logic   start;

  assign start = track_i && pushed && (!tracking_q || (popped && ahead_q == '0));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracking_q <= 1'b0;
      ahead_q <= '0;
      tracked_q <= '0;
    end else if (start) begin
      tracking_q <= 1'b1;
      ahead_q <= held_q - count_t'(popped);
      tracked_q <= data_i;
    end else if (tracking_q && popped) begin
      if (ahead_q == '0) begin
        tracking_q <= 1'b0;
      end else begin
        ahead_q <= ahead_q - 1'b1;
      end
    end
  end

  // Checked conditions
  logic order_ok;
  logic count_ok;
  logic flags_ok;
  logic ahead_ok;

  assign order_ok = !(tracking_q && ahead_q == '0) || data == tracked_q;
  assign count_ok = count == held_q;
  assign flags_ok = empty_o == (held_q == '0) && full_o == (held_q == count_t'(Depth));
  assign ahead_ok = !tracking_q || ahead_q < held_q;

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  // The proof reads immediate assertions only
  always_comb begin
    assume (rst_ni == !init_q);
    if (rst_ni) begin
      assume (!(push_i && full_o) || pop_i);
      assume (!pop_i || !empty_o);
      assert (order_ok);
      assert (count_ok);
      assert (flags_ok);
      assert (ahead_ok);
    end
  end
`else
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  assume property (push_i && full_o |-> pop_i)
  else $error("push into a full FIFO");
  assume property (pop_i |-> !empty_o)
  else $error("pop from an empty FIFO");

  assert property (tracking_q && ahead_q == '0 |-> data == tracked_q)
  else $error("head %h is not the tracked entry %h", data, tracked_q);
  assert property (count == held_q)
  else $error("count %0d, expected %0d", count, held_q);
  assert property (empty_o == (held_q == '0) && full_o == (held_q == count_t'(Depth)))
  else $error("flags disagree with %0d entries held", held_q);
  assert property (tracking_q |-> ahead_q < held_q)
  else $error("tracked entry lost");
`endif

endmodule
