// Fill issue of the memory port: intake, write tracker compare, held fills, AR register
//
// Each slice hands its fill to an intake register, and one intake per cycle is
// compared with the write tracker. A fill whose line has no write waiting for B
// goes to AR, and one that must wait is parked on the tracker entry of the
// youngest write of its line, the last of them to see B, so the intake never
// waits for a B. When that B returns, the entry stays out of allocation and
// queues in B order, and the oldest queued fill moves through a release
// register to AR. A released fill and a fresh fill that both want AR take
// turns, by a flag per slice.
module hyd_mem_fill_issue #(
    parameter hyd_pkg::hyd_cfg_t Cfg = hyd_pkg::HydArrayCfg,
    parameter int unsigned NumClients = 1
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
    input logic [Cfg.TrackerEntries-1:0] tracker_youngest_i,
    input logic [Cfg.TrackerEntries-1:0] tracker_free_i,
    input logic free_valid_i,
    input logic [$clog2(Cfg.TrackerEntries)-1:0] free_idx_i,
    output logic [Cfg.TrackerEntries-1:0] tracker_held_o,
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
  localparam int unsigned TrackerIdxWidth = $clog2(TrackerEntries);

  typedef logic [ClientWidth-1:0] client_t;
  typedef logic [TrackerEntries-1:0] tracker_vec_t;
  typedef logic [TrackerIdxWidth-1:0] tracker_idx_t;

  typedef struct packed {
    logic [LineAddrWidth-1:0] line;
    logic [MshrIdxWidth-1:0]  mshr;
    client_t                  client;
  } fill_entry_t;

  // Intake registers
  logic [NumClients-1:0] intake_valid_q;
  fill_entry_t [NumClients-1:0] intake_q;
  logic [NumClients-1:0] intake_take;
  logic [NumClients-1:0] intake_load;
  logic ar_from_compare;
  logic park;

  // The clients take turns on the compare by a free-running pointer, so the
  // compare starts from flops rather than from an arbiter
  logic [NumClients-1:0] compare_grant;
  logic [ClientWidth-1:0] compare_grant_idx;
  logic compare_valid;
  fill_entry_t compare_entry;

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
    for (int unsigned client = 0; client < NumClients; client++) begin
      if (compare_grant_idx == ClientWidth'(client)) begin
        compare_grant[client] = intake_valid_q[client];
        compare_entry = intake_q[client];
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
  tracker_vec_t compare_last;
  logic compare_waits;
  logic [NumClients-1:0] same_line;
  logic compare_deferred;
  logic compare_ready;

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

  assign compare_last = compare_match & tracker_youngest_i;
  assign compare_waits = |compare_match;
  assign compare_ready = compare_valid && !compare_deferred && !compare_waits;
  assign park = compare_valid && !compare_deferred && compare_waits;

  // Held fills, one per tracker entry at most because a line has one fill
  logic release_load;
  tracker_idx_t release_head;
  logic release_empty;
  logic release_push;
  logic [TrackerEntries-1:0] held_valid_q;
  logic [TrackerEntries-1:0][MshrIdxWidth-1:0] held_mshr_q;
  client_t [TrackerEntries-1:0] held_client_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q <= '0;
    end else begin
      for (int unsigned i = 0; i < TrackerEntries; i++) begin
        if (park && compare_last[i]) begin
          held_valid_q[i] <= 1'b1;
        end else if (release_load && (release_head == tracker_idx_t'(i))) begin
          held_valid_q[i] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < TrackerEntries; i++) begin
      if (park && compare_last[i]) begin
        held_mshr_q[i]   <= compare_entry.mshr;
        held_client_q[i] <= compare_entry.client;
      end
    end
  end

  assign tracker_held_o = held_valid_q;

  // Release queue
  // The queue holds tracker indices only, and each held entry enters it once,
  // so a queue as deep as the tracker never overflows.
  assign release_push   = free_valid_i && held_valid_q[free_idx_i];

  hyd_fifo #(
      .Depth(TrackerEntries),
      .T(tracker_idx_t)
  ) u_release_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (release_push),
      .data_i (free_idx_i),
      .full_o (),
      .pop_i  (release_load),
      .data_o (release_head),
      .empty_o(release_empty),
      .count_o()
  );

  // Release register
  logic release_valid_q;
  fill_entry_t release_q;
  logic ar_from_release;

  assign release_load = !release_empty && (!release_valid_q || ar_from_release);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_valid_q <= 1'b0;
    end else if (!release_valid_q || ar_from_release) begin
      release_valid_q <= !release_empty;
    end
  end

  always_ff @(posedge clk_i) begin
    if (release_load) begin
      release_q <= '{
          line: tracker_line_i[release_head],
          mshr: held_mshr_q[release_head],
          client: held_client_q[release_head]
      };
    end
  end

  // AR register load
  // A released fill and a compared fill take turns, with a flag per client, so
  // neither kind can keep the other off AR. The turn goes by the intake alone,
  // not by the compare's outcome, to keep the compare and the write-back offer
  // off the release queue's path. A turn given to a fill that then waits or
  // sits out is lost for one cycle.
  logic ar_valid_q;
  fill_entry_t ar_entry_q;
  logic ar_free;
  logic [NumClients-1:0] release_first_q;
  logic release_first;
  logic contest;

  always_comb begin
    release_first = release_first_q[0];
    for (int unsigned client = 0; client < NumClients; client++) begin
      if (compare_grant_idx == ClientWidth'(client)) begin
        release_first = release_first_q[client];
      end
    end
  end

  assign ar_free = !ar_valid_q || ar_ready_i;
  assign contest = ar_free && release_valid_q && compare_valid;
  assign ar_from_release = ar_free && release_valid_q && (!compare_valid || release_first);
  assign ar_from_compare = ar_free && compare_ready && (!release_valid_q || !release_first);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_first_q <= '0;
    end else begin
      for (int unsigned client = 0; client < NumClients; client++) begin
        if (contest && compare_grant[client]) begin
          release_first_q[client] <= !release_first_q[client];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
    end else if (ar_free) begin
      ar_valid_q <= ar_from_release || ar_from_compare;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_from_release) begin
      ar_entry_q <= release_q;
    end else if (ar_from_compare) begin
      ar_entry_q <= compare_entry;
    end
  end

  assign ar_valid_o = ar_valid_q;
  assign ar_line_o = ar_entry_q.line;
  assign ar_mshr_o = ar_entry_q.mshr;
  assign ar_client_o = ar_entry_q.client;

  assign idle_o = !(|intake_valid_q) && !(|held_valid_q) && !release_valid_q && !ar_valid_q;

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Parking
  assert property (park |-> $onehot(compare_last))
  else $error("hyd_mem_fill_issue: waiting fill with no single youngest write of its line");
  assert property (park |-> !(|(compare_last & held_valid_q)))
  else $error("hyd_mem_fill_issue: two fills held for one write");

  // Held fills
  // A held fill goes once its entry sees B, so no older write of the line may
  // still wait then. The slice starts no write-back of a line whose fill waits.
  tracker_vec_t other_writes;

  always_comb begin
    for (int unsigned i = 0; i < TrackerEntries; i++) begin
      other_writes[i] = tracker_valid_i[i] && !tracker_free_i[i] &&
          (tracker_line_i[i] == tracker_line_i[free_idx_i]);
    end
  end

  assert property (release_push |-> other_writes == '0)
  else $error("hyd_mem_fill_issue: held fill released before every write of its line saw B");
  for (genvar i = 0; i < TrackerEntries; i++) begin : gen_held_checks
    assert property (held_valid_q[i] && tracker_valid_i[i] |-> tracker_youngest_i[i])
    else $error("hyd_mem_fill_issue: fill held for a write that is not the youngest of its line");
    for (genvar client = 0; client < NumClients; client++) begin : gen_client
      assert property (held_valid_q[i] && wb_valid_i[client] |->
                       wb_line_i[client] != tracker_line_i[i])
      else $error("hyd_mem_fill_issue: write-back of %h while its fill is held", wb_line_i[client]);
    end
  end
  assert property (release_load |-> held_valid_q[release_head] && !tracker_valid_i[release_head])
  else $error("hyd_mem_fill_issue: held fill released before its B");

  // One fill per MSHR
  // A slice sends the fill of an MSHR once and frees the MSHR only after its
  // data, so a new fill never finds its MSHR here.
  for (genvar client = 0; client < NumClients; client++) begin : gen_client_checks
    logic [TrackerEntries-1:0] same_mshr_held;

    always_comb begin
      for (int unsigned i = 0; i < TrackerEntries; i++) begin
        same_mshr_held[i] = held_valid_q[i] && held_client_q[i] == client_t'(client) &&
            held_mshr_q[i] == fill_req_i[client].mshr;
      end
    end

    assert property (fill_req_valid_i[client] && !fill_req_ready_o[client] |=>
                     fill_req_valid_i[client] && $stable(
        fill_req_i[client]
    ))
    else $error("hyd_mem_fill_issue: fill request %0d withdrawn", client);
    assert property (intake_load[client] |-> same_mshr_held == '0 &&
                     !(release_valid_q && release_q.client == client_t'(client) &&
                       release_q.mshr == fill_req_i[client].mshr) &&
                     !(ar_valid_q && ar_entry_q.client == client_t'(client) &&
                       ar_entry_q.mshr == fill_req_i[client].mshr))
    else $error("hyd_mem_fill_issue: second fill of MSHR %0d", fill_req_i[client].mshr);
  end

  // AR
  assert property (ar_valid_o && !ar_ready_i |=> ar_valid_o && $stable(ar_entry_q))
  else $error("hyd_mem_fill_issue: AR dropped or changed before ARREADY");
  assert property (ar_from_compare |-> !compare_waits)
  else $error("hyd_mem_fill_issue: fill bypassed a write waiting for B");
`endif

endmodule
