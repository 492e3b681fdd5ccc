// Fill issue of the memory port: intake, write tracker compare, held fills, AR register
//
// Each slice hands its fill to an intake register. One intake per cycle is
// compared with the write tracker, and a fill whose line has no write waiting
// for B goes straight to the AR register. A fill that must wait parks in one of
// its slice's held slots with a vector of the tracker entries it waits for, and
// leaves for AR once they have all seen B, so it never blocks fills of other
// lines or of the other slice.
module hyd_mem_fill_issue #(
    parameter hyd_pkg::hyd_cfg_t Cfg = hyd_pkg::HydArrayCfg,
    parameter int unsigned NumClients = 1,
    parameter int unsigned HeldSlots = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // Slices
    input  logic                   [NumClients-1:0] fill_req_valid_i,
    input  hyd_pkg::hyd_fill_req_t [NumClients-1:0] fill_req_i,
    output logic                   [NumClients-1:0] fill_req_ready_o,

    // Write tracker
    input logic [Cfg.TrackerEntries-1:0] tracker_valid_i,
    input logic [Cfg.TrackerEntries-1:0][hyd_pkg::LineAddrWidth-1:0] tracker_line_i,
    input logic [Cfg.TrackerEntries-1:0] tracker_free_i,
    input logic [NumClients-1:0] wb_valid_i,
    input logic [NumClients-1:0][hyd_pkg::LineAddrWidth-1:0] wb_line_i,

    // AR register
    output logic                                                   ar_valid_o,
    output logic [                     hyd_pkg::LineAddrWidth-1:0] ar_line_o,
    output logic [                      hyd_pkg::MshrIdxWidth-1:0] ar_mshr_o,
    output logic [((NumClients > 1) ? $clog2(NumClients) : 1)-1:0] ar_client_o,
    input  logic                                                   ar_ready_i,

    output logic idle_o
);

  import hyd_pkg::*;

  localparam int unsigned ClientWidth = (NumClients > 1) ? $clog2(NumClients) : 1;
  localparam int unsigned TrackerEntries = Cfg.TrackerEntries;
  localparam int unsigned NumSlots = NumClients * HeldSlots;
  localparam int unsigned SlotIdxWidth = (NumSlots > 1) ? $clog2(NumSlots) : 1;
  localparam int unsigned HeldIdxWidth = (HeldSlots > 1) ? $clog2(HeldSlots) : 1;

  typedef logic [ClientWidth-1:0] client_t;
  typedef logic [TrackerEntries-1:0] tracker_vec_t;

  typedef struct packed {
    logic [LineAddrWidth-1:0] line;
    logic [MshrIdxWidth-1:0]  mshr;
    client_t                  client;
  } fill_entry_t;

  // Held slots, HeldSlots per client
  logic [NumSlots-1:0] slot_valid_q;
  fill_entry_t [NumSlots-1:0] slot_entry_q;
  tracker_vec_t [NumSlots-1:0] slot_wait_q;
  logic [NumSlots-1:0] slot_ready;
  logic [NumClients-1:0] client_has_slot;
  logic [NumClients-1:0][HeldIdxWidth-1:0] client_free_slot;

  for (genvar slot = 0; slot < NumSlots; slot++) begin : gen_slot_ready
    assign slot_ready[slot] = slot_valid_q[slot] && !(|slot_wait_q[slot]);
  end

  always_comb begin
    for (int unsigned client = 0; client < NumClients; client++) begin
      client_has_slot[client]  = 1'b0;
      client_free_slot[client] = '0;
      for (int slot = HeldSlots - 1; slot >= 0; slot--) begin
        if (!slot_valid_q[client*HeldSlots+slot]) begin
          client_has_slot[client]  = 1'b1;
          client_free_slot[client] = HeldIdxWidth'(slot);
        end
      end
    end
  end

  // Intake registers
  logic [NumClients-1:0] intake_valid_q;
  fill_entry_t [NumClients-1:0] intake_q;
  logic [NumClients-1:0] intake_take;
  logic [NumClients-1:0] intake_load;
  logic ar_from_compare;
  logic park;

  // The clients take turns on the compare by a free-running pointer, so the
  // compare starts from flops rather than from an arbiter. A compared fill that
  // must wait and finds no free held slot of its client stays in its intake
  // register and is compared again on its next turn.
  logic [NumClients-1:0] compare_grant;
  logic [ClientWidth-1:0] compare_grant_idx;
  logic compare_valid;
  fill_entry_t compare_entry;
  logic compare_has_slot;
  logic [HeldIdxWidth-1:0] compare_free_slot;

  if (NumClients > 1) begin : gen_compare_turn
    logic [ClientWidth-1:0] turn_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        turn_q <= '0;
      end else begin
        turn_q <= (turn_q == ClientWidth'(NumClients - 1)) ? '0 : turn_q + 1'b1;
      end
    end

    assign compare_grant_idx = turn_q;
  end else begin : gen_compare_single
    assign compare_grant_idx = '0;
  end

  // Selects by loop, so no index passes the end when there is one client
  always_comb begin
    compare_grant = '0;
    compare_entry = intake_q[0];
    compare_has_slot = client_has_slot[0];
    compare_free_slot = client_free_slot[0];
    for (int unsigned client = 0; client < NumClients; client++) begin
      if (compare_grant_idx == ClientWidth'(client)) begin
        compare_grant[client] = intake_valid_q[client];
        compare_entry = intake_q[client];
        compare_has_slot = client_has_slot[client];
        compare_free_slot = client_free_slot[client];
      end
    end
  end

  assign compare_valid = |compare_grant;

  assign intake_take = compare_grant & {NumClients{ar_from_compare || park}};
  assign fill_req_ready_o = ~intake_valid_q;
  assign intake_load = fill_req_valid_i & fill_req_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      intake_valid_q <= '0;
    end else begin
      intake_valid_q <= (intake_valid_q & ~intake_take) | intake_load;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned client = 0; client < NumClients; client++) begin
      if (intake_load[client]) begin
        intake_q[client] <= '{
            line: fill_req_i[client].line,
            mshr: fill_req_i[client].mshr,
            client: client_t'(client)
        };
      end
    end
  end

  // Tracker compare
  // Entries that see B in this cycle are left out, or the fill would wait for a
  // B already gone. A write-back of the same line that is offered in this cycle
  // is not in the tracker yet, so the fill sits out its turn and is compared
  // again once that write has been taken. The offer is used rather than the
  // handshake to keep the write-back arbiter off this path.
  tracker_vec_t compare_match;
  logic compare_waits;
  logic [NumClients-1:0] same_line;
  logic compare_deferred;

  for (genvar client = 0; client < NumClients; client++) begin : gen_same_line
    assign same_line[client] = wb_valid_i[client] && (wb_line_i[client] == compare_entry.line);
  end

  assign compare_deferred = |same_line;

  always_comb begin
    for (int unsigned i = 0; i < TrackerEntries; i++) begin
      compare_match[i] = tracker_valid_i[i] && (tracker_line_i[i] == compare_entry.line);
    end
    compare_match = compare_match & ~tracker_free_i;
  end

  assign compare_waits = |compare_match;

  // AR register load: a ready held fill first, else the compared fill if it
  // waits for nothing
  logic [NumSlots-1:0] issue_grant;
  logic [SlotIdxWidth-1:0] issue_idx;
  logic issue_valid;
  logic ar_valid_q;
  fill_entry_t ar_entry_q;
  logic ar_free;
  logic ar_from_slot;
  logic [SlotIdxWidth-1:0] park_idx;

  hyd_rr_arb #(
      .N(NumSlots),
      .AgeLimit(16)
  ) u_issue_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(slot_ready),
      .urgent_i('0),
      .advance_i(ar_free),
      .grant_o(issue_grant),
      .grant_idx_o(issue_idx),
      .grant_valid_o(issue_valid)
  );

  assign ar_free = !ar_valid_q || ar_ready_i;
  assign ar_from_slot = ar_free && issue_valid;
  assign ar_from_compare = ar_free && !issue_valid && compare_valid && !compare_waits &&
      !compare_deferred;
  assign park = compare_valid && !compare_deferred && !ar_from_compare && compare_has_slot;
  assign park_idx = SlotIdxWidth'(compare_grant_idx * HeldSlots) + SlotIdxWidth'(compare_free_slot);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
    end else if (ar_free) begin
      ar_valid_q <= ar_from_slot || ar_from_compare;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_from_slot) begin
      ar_entry_q <= slot_entry_q[issue_idx];
    end else if (ar_from_compare) begin
      ar_entry_q <= compare_entry;
    end
  end

  assign ar_valid_o  = ar_valid_q;
  assign ar_line_o   = ar_entry_q.line;
  assign ar_mshr_o   = ar_entry_q.mshr;
  assign ar_client_o = ar_entry_q.client;

  // Held slots
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
      slot_wait_q  <= '0;
    end else begin
      for (int unsigned slot = 0; slot < NumSlots; slot++) begin
        if (park && (park_idx == SlotIdxWidth'(slot))) begin
          slot_valid_q[slot] <= 1'b1;
          slot_wait_q[slot]  <= compare_match;
        end else begin
          if (ar_from_slot && issue_grant[slot]) begin
            slot_valid_q[slot] <= 1'b0;
          end
          slot_wait_q[slot] <= slot_wait_q[slot] & ~tracker_free_i;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (park) begin
      slot_entry_q[park_idx] <= compare_entry;
    end
  end

  assign idle_o = !(|intake_valid_q) && !(|slot_valid_q) && !ar_valid_q;

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  assert property (park |-> !slot_valid_q[park_idx])
  else $error("hyd_mem_fill_issue: fill parked in a busy slot");
  assert property (ar_valid_o && !ar_ready_i |=> ar_valid_o && $stable(ar_entry_q))
  else $error("hyd_mem_fill_issue: AR dropped or changed before ARREADY");
  assert property (ar_from_slot |-> !(|slot_wait_q[issue_idx]))
  else $error("hyd_mem_fill_issue: held fill left before its B");
  assert property (ar_from_compare |-> !compare_waits)
  else $error("hyd_mem_fill_issue: fill bypassed a write waiting for B");
  for (genvar client = 0; client < NumClients; client++) begin : gen_client_checks
    assert property (fill_req_valid_i[client] && !fill_req_ready_o[client] |=>
                     fill_req_valid_i[client] && $stable(
        fill_req_i[client]
    ))
    else $error("hyd_mem_fill_issue: fill request %0d withdrawn", client);
  end
`endif

endmodule
