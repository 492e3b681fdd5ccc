// Window events of a slice and the count of lines queued for memory
//
// Hits and installs pulse their event straight from S4. A window write whose
// line was not installed (failed fill, uncached partition, CLEAN_INV mark) has
// its bytes written to memory, and its event waits in a per-bank queue for the
// B of that write. We number the write-back buffer's lines in the order it
// takes them, bank 0 first, which is the order of their B responses.
module hyd_slice_event
  import hyd_pkg::*;
  import hyd_slice_pkg::*;
#(
    parameter int unsigned Depth = 8,
    parameter int unsigned Headroom = 4
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic [BanksPerSlice-1:0][   NumEvents-1:0] bank_event_i,
    input  logic [BanksPerSlice-1:0]                   wbb_write_i,
    input  logic [BanksPerSlice-1:0]                   after_b_i,
    input  logic [BanksPerSlice-1:0][EventIdWidth-1:0] after_b_id_i,
    input  logic [   WbSeqWidth-1:0]                   wb_done_count_i,
    output logic [   WbSeqWidth-1:0]                   wb_queued_o,
    output logic [BanksPerSlice-1:0]                   room_o,
    output logic [    NumEvents-1:0]                   event_o,
    output logic                                       idle_o
);

  typedef struct packed {
    logic [WbSeqWidth-1:0]   seq;
    logic [EventIdWidth-1:0] event_id;
  } pending_t;

  localparam int unsigned CountWidth = $clog2(Depth + 1);

  logic [WbSeqWidth-1:0] queued_q;
  logic [BanksPerSlice-1:0][WbSeqWidth-1:0] write_seq;
  logic [NumEvents-1:0] event_q;
  logic [NumEvents-1:0] event_d;
  logic [BanksPerSlice-1:0] empty;
  logic [BanksPerSlice-1:0][NumEvents-1:0] fire;

  assign write_seq[0] = queued_q;
  assign write_seq[1] = queued_q + WbSeqWidth'(wbb_write_i[0]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_q <= '0;
    end else begin
      queued_q <= queued_q + WbSeqWidth'(wbb_write_i[0]) + WbSeqWidth'(wbb_write_i[1]);
    end
  end

  assign wb_queued_o = queued_q;

  always_comb begin
    event_d = '0;
    for (int unsigned bank = 0; bank < BanksPerSlice; bank++) begin
      event_d = event_d | bank_event_i[bank] | fire[bank];
    end
  end

  for (genvar bank = 0; bank < BanksPerSlice; bank++) begin : gen_bank
    pending_t head;
    logic pop;
    logic [CountWidth-1:0] count;
    logic [WbSeqWidth-1:0] since;

    hyd_fifo #(
        .Depth(Depth),
        .T    (pending_t)
    ) u_pending (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .push_i (after_b_i[bank]),
        .data_i ('{seq: write_seq[bank], event_id: after_b_id_i[bank]}),
        .full_o (),
        .pop_i  (pop),
        .data_o (head),
        .empty_o(empty[bank]),
        .count_o(count)
    );

    // The B of write n has come once n + 1 responses have
    assign since = wb_done_count_i - head.seq;
    assign pop = !empty[bank] && (since != '0) && !since[WbSeqWidth-1];
    assign room_o[bank] = count <= CountWidth'(Depth - Headroom);

    assign fire[bank] = pop ? (NumEvents'(1) << head.event_id) : '0;

  end

  // Merged per event, one register before the output
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q <= '0;
    end else begin
      event_q <= event_d;
    end
  end

  assign event_o = event_q;
  assign idle_o  = &empty;

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  for (genvar bank = 0; bank < BanksPerSlice; bank++) begin : gen_bank_assert
    assert property (after_b_i[bank] |-> wbb_write_i[bank])
    else $error("hyd_slice_event: event waits for a B without a write");
    assert property (after_b_i[bank] |-> gen_bank[bank].count < CountWidth'(Depth))
    else $error("hyd_slice_event: pending event queue overflow");
  end
`endif

endmodule
