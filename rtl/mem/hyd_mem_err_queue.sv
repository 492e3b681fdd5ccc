// Error events of the memory port: one queue each for R and B, one event out per cycle
//
// An R error and a B error can arrive in the same cycle, and either can come
// back to back, while the register block takes one event per cycle. Each kind
// waits in its own queue, and the queues take turns on err_o. A queue that is
// down to its last two entries drops its ready, which the port turns into
// RREADY or BREADY low, so an event is never lost even in an error storm.
module hyd_mem_err_queue #(
    parameter int unsigned Depth = 4
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  hyd_pkg::hyd_err_event_t r_event_i,
    output logic                    r_ready_o,
    input  hyd_pkg::hyd_err_event_t b_event_i,
    output logic                    b_ready_o,
    output hyd_pkg::hyd_err_event_t err_o,
    output logic                    idle_o
);

  import hyd_pkg::*;

  localparam int unsigned CountWidth = $clog2(Depth + 1);
  // One event may already be in the R or B register when ready falls
  localparam logic [CountWidth-1:0] ReadyLimit = CountWidth'(Depth - 2);

  typedef enum logic {
    SourceRead  = 1'b0,
    SourceWrite = 1'b1
  } source_e;

  hyd_err_event_t r_head;
  hyd_err_event_t b_head;
  logic r_empty;
  logic b_empty;
  logic [CountWidth-1:0] r_count;
  logic [CountWidth-1:0] b_count;
  logic r_pop;
  logic b_pop;
  source_e last_q;
  hyd_err_event_t err_q;

  hyd_fifo #(
      .Depth(Depth),
      .T(hyd_err_event_t)
  ) u_r_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (r_event_i.valid),
      .data_i (r_event_i),
      .full_o (),
      .pop_i  (r_pop),
      .data_o (r_head),
      .empty_o(r_empty),
      .count_o(r_count)
  );

  hyd_fifo #(
      .Depth(Depth),
      .T(hyd_err_event_t)
  ) u_b_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (b_event_i.valid),
      .data_i (b_event_i),
      .full_o (),
      .pop_i  (b_pop),
      .data_o (b_head),
      .empty_o(b_empty),
      .count_o(b_count)
  );

  // Ready stays low while the port is in reset
  logic running_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  assign r_ready_o = running_q && (r_count <= ReadyLimit);
  assign b_ready_o = running_q && (b_count <= ReadyLimit);

  // Turns between the queues
  assign r_pop = !r_empty && (b_empty || (last_q == SourceWrite));
  assign b_pop = !b_empty && !r_pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= SourceWrite;
      err_q  <= '0;
    end else begin
      if (r_pop) begin
        last_q <= SourceRead;
        err_q  <= r_head;
      end else if (b_pop) begin
        last_q <= SourceWrite;
        err_q  <= b_head;
      end else begin
        err_q <= '0;
      end
    end
  end

  assign err_o  = err_q;
  assign idle_o = r_empty && b_empty && !err_q.valid;

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  assert property (r_event_i.valid |-> (r_count < CountWidth'(Depth)) || r_pop)
  else $error("hyd_mem_err_queue: R event with the queue full");
  assert property (b_event_i.valid |-> (b_count < CountWidth'(Depth)) || b_pop)
  else $error("hyd_mem_err_queue: B event with the queue full");
`endif

endmodule
