// Memory port: AXI4 master for the fills and write-backs of one or two slices
//
// Write-backs are taken a whole line at a time into a two-line buffer, so W
// runs without a bubble between lines, and their line addresses stay in the
// write tracker until B. Fills are compared with the tracker, and a fill whose
// line is still being written is held on the entry of the youngest write of the
// line until its B while later fills go ahead. With two slices, round robin
// picks the slice for each whole write, and the IDs carry the slice.
module hyd_mem_port #(
    parameter hyd_pkg::hyd_cfg_t Cfg = hyd_pkg::HydArrayCfg,
    parameter type axi_req_t = hyd_pkg::hyd_mem_axi_req_t,
    parameter type axi_rsp_t = hyd_pkg::hyd_mem_axi_rsp_t,
    parameter int unsigned NumClients = 1,
    parameter int unsigned FirstSlice = 0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [NumClients-1:0] fill_req_valid_i,
    input hyd_pkg::hyd_fill_req_t [NumClients-1:0] fill_req_i,
    output logic [NumClients-1:0] fill_req_ready_o,
    output logic [NumClients-1:0] fill_beat_valid_o,
    output hyd_pkg::hyd_fill_beat_t [NumClients-1:0] fill_beat_o,
    input logic [NumClients-1:0] wb_valid_i,
    input hyd_pkg::hyd_wb_req_t [NumClients-1:0] wb_i,
    output logic [NumClients-1:0] wb_ready_o,
    output logic [NumClients-1:0] wb_done_valid_o,
    output hyd_pkg::hyd_wb_done_t [NumClients-1:0] wb_done_o,
    output axi_req_t axi_req_o,
    input axi_rsp_t axi_rsp_i,
    output hyd_pkg::hyd_err_event_t err_o,
    output logic idle_o
);

  import hyd_pkg::*;

  localparam int unsigned ClientWidth = (NumClients > 1) ? $clog2(NumClients) : 1;
  localparam int unsigned IdSliceWidth = MemIdWidth - MshrIdxWidth;
  localparam int unsigned NumMshrs = 1 << MshrIdxWidth;
  localparam int unsigned NumReadIds = NumClients * NumMshrs;
  localparam int unsigned ReadIdWidth = $clog2(NumReadIds);
  localparam int unsigned TrackerEntries = Cfg.TrackerEntries;
  localparam int unsigned TrackerIdxWidth = $clog2(TrackerEntries);
  localparam int unsigned ErrQueueDepth = 4;
  localparam int unsigned AwQueueDepth = 4;
  localparam int unsigned WQueueDepth = 2;
  localparam int unsigned StrbPerBeat = DataWidth / 8;
  localparam logic [7:0] BurstLen = 8'(BeatsPerLine - 1);
  localparam logic [2:0] BurstSize = 3'($clog2(DataWidth / 8));
  localparam logic [3:0] MemCache = 4'b0011;

  typedef logic [ClientWidth-1:0] client_t;
  typedef logic [TrackerIdxWidth-1:0] tracker_idx_t;

  typedef struct packed {
    logic [LineAddrWidth-1:0] line;
    client_t                  client;
  } aw_entry_t;

  typedef struct packed {
    logic [LineDataWidth-1:0] data;
    logic [LineMaskWidth-1:0] mask;
    logic [WordsPerLine-1:0]  poison;
  } w_entry_t;

  function automatic logic [IdSliceWidth-1:0] id_slice(client_t client);
    return IdSliceWidth'(FirstSlice) + IdSliceWidth'(client);
  endfunction

  // Outstanding-read index: the MSHR, with the client above it when there are two
  function automatic logic [ReadIdWidth-1:0] read_index(client_t client,
                                                        logic [MshrIdxWidth-1:0] mshr);
    return ReadIdWidth'({client, mshr});
  endfunction

  function automatic client_t id_client(logic [IdSliceWidth-1:0] slice);
    return client_t'(slice - IdSliceWidth'(FirstSlice));
  endfunction

  // ---------------------------------------------------------------------------
  // Write tracker state
  // ---------------------------------------------------------------------------
  logic [TrackerEntries-1:0] tracker_valid_q;
  logic [TrackerEntries-1:0][LineAddrWidth-1:0] tracker_line_q;
  logic [TrackerEntries-1:0] tracker_youngest_q;
  logic [TrackerEntries-1:0] tracker_held;
  logic [TrackerEntries-1:0] same_line_vec;
  tracker_idx_t alloc_idx_q;
  logic tracker_full_q;
  logic [TrackerEntries-1:0] free_vec;
  logic [TrackerEntries-1:0] alloc_vec;
  logic [TrackerEntries-1:0] tracker_valid_next;
  logic [TrackerEntries-1:0] kept_busy;
  logic [TrackerEntries-1:0] kept_and_alloc;
  tracker_idx_t lowest_if_idle;
  tracker_idx_t lowest_if_taken;

  // ---------------------------------------------------------------------------
  // Write-back intake
  // ---------------------------------------------------------------------------
  logic [NumClients-1:0] wb_grant;
  client_t wb_grant_idx;
  logic wb_can_accept;
  logic wb_accept;
  hyd_wb_req_t wb_selected;
  logic w_queue_full;
  logic w_queue_empty;
  logic aw_queue_full;
  logic aw_queue_empty;
  w_entry_t w_push_entry;
  w_entry_t w_head;
  aw_entry_t aw_push_entry;
  aw_entry_t aw_head;
  logic w_handshake;
  logic aw_handshake;
  logic w_beat_q;
  logic r_ready;
  logic b_ready;

  assign wb_can_accept = !w_queue_full && !aw_queue_full && !tracker_full_q;

  if (NumClients > 1) begin : gen_wb_arb
    logic [$clog2(NumClients)-1:0] grant_idx;

    hyd_rr_arb #(
        .N(NumClients),
        .AgeLimit(16)
    ) u_wb_arb (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .req_i(wb_valid_i),
        .urgent_i('0),
        .advance_i(wb_can_accept),
        .grant_o(wb_grant),
        .grant_idx_o(grant_idx),
        .grant_valid_o()
    );

    assign wb_grant_idx = client_t'(grant_idx);
  end else begin : gen_wb_single
    assign wb_grant = wb_valid_i;
    assign wb_grant_idx = '0;
  end

  assign wb_ready_o = wb_grant & {NumClients{wb_can_accept}};
  assign wb_accept  = |(wb_valid_i & wb_ready_o);

  always_comb begin
    wb_selected = wb_i[0];
    for (int unsigned client = 0; client < NumClients; client++) begin
      if (wb_grant[client]) begin
        wb_selected = wb_i[client];
      end
    end
  end

  assign w_push_entry = '{
          data: wb_selected.data,
          mask: wb_selected.mask,
          poison: wb_selected.poison
      };
  assign aw_push_entry = '{line: wb_selected.line, client: wb_grant_idx};

  hyd_fifo #(
      .Depth(WQueueDepth),
      .T(w_entry_t)
  ) u_w_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (wb_accept),
      .data_i (w_push_entry),
      .full_o (w_queue_full),
      .pop_i  (w_handshake && w_beat_q),
      .data_o (w_head),
      .empty_o(w_queue_empty),
      .count_o()
  );

  hyd_fifo #(
      .Depth(AwQueueDepth),
      .T(aw_entry_t)
  ) u_aw_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (wb_accept),
      .data_i (aw_push_entry),
      .full_o (aw_queue_full),
      .pop_i  (aw_handshake),
      .data_o (aw_head),
      .empty_o(aw_queue_empty),
      .count_o()
  );

  // ---------------------------------------------------------------------------
  // AW and W channels
  // ---------------------------------------------------------------------------
  assign aw_handshake = axi_req_o.aw_valid && axi_rsp_i.aw_ready;
  assign w_handshake  = axi_req_o.w_valid && axi_rsp_i.w_ready;

  always_comb begin
    axi_req_o.aw = '0;
    axi_req_o.aw.id = {id_slice(aw_head.client), MshrIdxWidth'(0)};
    axi_req_o.aw.addr = {aw_head.line, LineOffsetWidth'(0)};
    axi_req_o.aw.len = BurstLen;
    axi_req_o.aw.size = BurstSize;
    axi_req_o.aw.burst = BurstIncr;
    axi_req_o.aw.cache = MemCache;
    axi_req_o.aw_valid = !aw_queue_empty;

    axi_req_o.w.data = w_head.data[w_beat_q*DataWidth+:DataWidth];
    axi_req_o.w.strb = w_head.mask[w_beat_q*StrbPerBeat+:StrbPerBeat];
    axi_req_o.w.user = w_head.poison[w_beat_q*WordsPerBeat+:WordsPerBeat];
    axi_req_o.w.last = w_beat_q;
    axi_req_o.w_valid = !w_queue_empty;
    axi_req_o.b_ready = b_ready;
    axi_req_o.r_ready = r_ready;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_beat_q <= 1'b0;
    end else if (w_handshake) begin
      w_beat_q <= !w_beat_q;
    end
  end

  // ---------------------------------------------------------------------------
  // B channel: one AWID per slice, so each slice's B come back in AW order
  // ---------------------------------------------------------------------------
  logic b_handshake;
  logic b_valid_q;
  hyd_mem_b_t b_q;
  client_t b_client;
  logic [NumClients-1:0] order_empty;
  logic [NumClients-1:0] order_pop;
  tracker_idx_t [NumClients-1:0] order_head;
  tracker_idx_t free_idx;
  logic b_error;

  assign b_handshake = axi_rsp_i.b_valid && b_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
    end else begin
      b_valid_q <= b_handshake;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_handshake) begin
      b_q <= axi_rsp_i.b;
    end
  end

  assign b_client = id_client(b_q.id[MemIdWidth-1:MshrIdxWidth]);

  for (genvar client = 0; client < NumClients; client++) begin : gen_order
    assign order_pop[client] = b_valid_q && (b_client == client_t'(client));

    hyd_fifo #(
        .Depth(TrackerEntries),
        .T(tracker_idx_t)
    ) u_order (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .push_i (wb_accept && (wb_grant_idx == client_t'(client))),
        .data_i (alloc_idx_q),
        .full_o (),
        .pop_i  (order_pop[client]),
        .data_o (order_head[client]),
        .empty_o(order_empty[client]),
        .count_o()
    );

    assign wb_done_valid_o[client] = order_pop[client];
    assign wb_done_o[client] = '{err: b_q.resp[1], decerr: (b_q.resp == RespDecerr)};
  end

  always_comb begin
    free_idx = order_head[0];
    for (int unsigned client = 0; client < NumClients; client++) begin
      if (b_client == client_t'(client)) begin
        free_idx = order_head[client];
      end
    end
  end
  assign b_error = b_valid_q && b_q.resp[1];

  always_comb begin
    free_vec  = '0;
    alloc_vec = '0;
    if (b_valid_q) begin
      free_vec[free_idx] = 1'b1;
    end
    if (wb_accept) begin
      alloc_vec[alloc_idx_q] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Write tracker
  // ---------------------------------------------------------------------------
  // The next free entry is searched for both outcomes of this cycle's
  // write-back, so the slow intake handshake only picks one of the two. An
  // entry that holds a fill stays out of the search until the fill leaves for
  // AR, and the search sees it leave one cycle late to keep the fill issue's
  // release off this path.
  assign tracker_valid_next = (tracker_valid_q & ~free_vec) | alloc_vec;
  assign kept_busy = (tracker_valid_q & ~free_vec) | tracker_held;
  assign kept_and_alloc = kept_busy | (TrackerEntries'(1) << alloc_idx_q);

  always_comb begin
    lowest_if_idle  = '0;
    lowest_if_taken = '0;
    for (int i = TrackerEntries - 1; i >= 0; i--) begin
      if (!kept_busy[i]) begin
        lowest_if_idle = tracker_idx_t'(i);
      end
      if (!kept_and_alloc[i]) begin
        lowest_if_taken = tracker_idx_t'(i);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracker_valid_q <= '0;
      alloc_idx_q <= '0;
      tracker_full_q <= 1'b0;
    end else begin
      tracker_valid_q <= tracker_valid_next;
      alloc_idx_q <= wb_accept ? lowest_if_taken : lowest_if_idle;
      tracker_full_q <= wb_accept ? &kept_and_alloc : &kept_busy;
    end
  end

  // Youngest write of each line
  always_comb begin
    for (int unsigned i = 0; i < TrackerEntries; i++) begin
      same_line_vec[i] = tracker_valid_q[i] && (tracker_line_q[i] == wb_selected.line);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracker_youngest_q <= '0;
    end else if (wb_accept) begin
      tracker_youngest_q <= (tracker_youngest_q & ~same_line_vec) | alloc_vec;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wb_accept) begin
      tracker_line_q[alloc_idx_q] <= wb_selected.line;
    end
  end

  // ---------------------------------------------------------------------------
  // Fills
  // ---------------------------------------------------------------------------
  logic [NumClients-1:0][LineAddrWidth-1:0] wb_lines;
  logic ar_valid;
  logic [LineAddrWidth-1:0] ar_line;
  logic [MshrIdxWidth-1:0] ar_mshr;
  client_t ar_client;
  logic ar_handshake;
  logic fill_idle;

  hyd_mem_fill_issue #(
      .Cfg(Cfg),
      .NumClients(NumClients)
  ) u_fill (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .fill_req_valid_i(fill_req_valid_i),
      .fill_req_i(fill_req_i),
      .fill_req_ready_o(fill_req_ready_o),
      .tracker_valid_i(tracker_valid_q),
      .tracker_line_i(tracker_line_q),
      .tracker_youngest_i(tracker_youngest_q),
      .tracker_free_i(free_vec),
      .free_valid_i(b_valid_q),
      .free_idx_i(free_idx),
      .tracker_held_o(tracker_held),
      .wb_valid_i(wb_valid_i),
      .wb_line_i(wb_lines),
      .ar_valid_o(ar_valid),
      .ar_line_o(ar_line),
      .ar_mshr_o(ar_mshr),
      .ar_client_o(ar_client),
      .ar_ready_i(axi_rsp_i.ar_ready),
      .idle_o(fill_idle)
  );

  always_comb begin
    for (int unsigned client = 0; client < NumClients; client++) begin
      wb_lines[client] = wb_i[client].line;
    end
  end

  assign ar_handshake = ar_valid && axi_rsp_i.ar_ready;

  always_comb begin
    axi_req_o.ar = '0;
    axi_req_o.ar.id = {id_slice(ar_client), ar_mshr};
    axi_req_o.ar.addr = {ar_line, LineOffsetWidth'(0)};
    axi_req_o.ar.len = BurstLen;
    axi_req_o.ar.size = BurstSize;
    axi_req_o.ar.burst = BurstIncr;
    axi_req_o.ar.cache = MemCache;
    axi_req_o.ar_valid = ar_valid;
  end

  // ---------------------------------------------------------------------------
  // Outstanding reads: line per ID for error logs, first-beat error flag
  // ---------------------------------------------------------------------------
  logic [NumReadIds-1:0] read_pending_q;
  logic [NumReadIds-1:0] read_error_q;
  logic [NumReadIds-1:0][LineAddrWidth-1:0] read_line_q;
  logic [ReadIdWidth-1:0] ar_read_id;
  logic [ReadIdWidth-1:0] r_read_id;

  logic r_handshake;
  logic r_valid_q;
  hyd_mem_r_t r_q;
  client_t r_client;
  logic r_error;
  logic r_burst_error;

  assign ar_read_id  = read_index(ar_client, ar_mshr);

  assign r_handshake = axi_rsp_i.r_valid && r_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
    end else begin
      r_valid_q <= r_handshake;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_handshake) begin
      r_q <= axi_rsp_i.r;
    end
  end

  assign r_client = id_client(r_q.id[MemIdWidth-1:MshrIdxWidth]);
  assign r_read_id = read_index(r_client, r_q.id[MshrIdxWidth-1:0]);
  assign r_error = r_q.resp[1];
  assign r_burst_error = r_valid_q && r_q.last && (r_error || read_error_q[r_read_id]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_pending_q <= '0;
      read_error_q   <= '0;
    end else begin
      if (r_valid_q) begin
        if (r_q.last) begin
          read_pending_q[r_read_id] <= 1'b0;
          read_error_q[r_read_id]   <= 1'b0;
        end else if (r_error) begin
          read_error_q[r_read_id] <= 1'b1;
        end
      end
      if (ar_handshake) begin
        read_pending_q[ar_read_id] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_handshake) begin
      read_line_q[ar_read_id] <= ar_line;
    end
  end

  // Fill beats, one cycle after R
  for (genvar client = 0; client < NumClients; client++) begin : gen_fill_beat
    assign fill_beat_valid_o[client] = r_valid_q && (r_client == client_t'(client));
    assign fill_beat_o[client] = '{
            mshr: r_q.id[MshrIdxWidth-1:0],
            beat: r_q.last,
            err: r_error,
            poison: r_q.user,
            data: r_q.data
        };
  end

  // ---------------------------------------------------------------------------
  // Error events
  // ---------------------------------------------------------------------------
  hyd_err_event_t r_event;
  hyd_err_event_t b_event;
  logic err_idle;

  always_comb begin
    r_event = '0;
    r_event.valid = r_burst_error;
    r_event.kind = ErrFillResp;
    r_event.slice = SliceIdWidth'(id_slice(r_client));
    r_event.line = read_line_q[r_read_id];

    b_event = '0;
    b_event.valid = b_error;
    b_event.kind = ErrWriteResp;
    b_event.slice = SliceIdWidth'(id_slice(b_client));
    b_event.line = tracker_line_q[free_idx];
  end

  hyd_mem_err_queue #(
      .Depth(ErrQueueDepth)
  ) u_err_queue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .r_event_i(r_event),
      .r_ready_o(r_ready),
      .b_event_i(b_event),
      .b_ready_o(b_ready),
      .err_o(err_o),
      .idle_o(err_idle)
  );

  assign idle_o = fill_idle && !(|read_pending_q) && !r_valid_q && aw_queue_empty &&
      w_queue_empty && !(|tracker_valid_q) && !b_valid_q && err_idle;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // AXI: valid held until ready, payload stable
  assert property (axi_req_o.ar_valid && !axi_rsp_i.ar_ready |=> axi_req_o.ar_valid && $stable(
      axi_req_o.ar
  ))
  else $error("hyd_mem_port: AR dropped or changed before ARREADY");
  assert property (axi_req_o.aw_valid && !axi_rsp_i.aw_ready |=> axi_req_o.aw_valid && $stable(
      axi_req_o.aw
  ))
  else $error("hyd_mem_port: AW dropped or changed before AWREADY");
  assert property (axi_req_o.w_valid && !axi_rsp_i.w_ready |=> axi_req_o.w_valid && $stable(
      axi_req_o.w
  ))
  else $error("hyd_mem_port: W dropped or changed before WREADY");

  // Slice handshakes
  for (genvar client = 0; client < NumClients; client++) begin : gen_client_checks
    assert property (wb_valid_i[client] && !wb_ready_o[client] |=> wb_valid_i[client] && $stable(
        wb_i[client]
    ))
    else $error("hyd_mem_port: write-back %0d withdrawn", client);
    assert property (wb_valid_i[client] |-> wb_i[client].mask != '0)
    else $error("hyd_mem_port: write-back %0d with an empty byte mask", client);
  end

  // Tracker
  assert property (wb_accept |-> !tracker_valid_q[alloc_idx_q] && !tracker_held[alloc_idx_q])
  else $error("hyd_mem_port: write tracker overflow");
  assert property (b_valid_q |-> (int'(b_client) < NumClients) && !order_empty[b_client])
  else $error("hyd_mem_port: B without an outstanding write");
  assert property (b_valid_q |-> tracker_valid_q[free_idx])
  else $error("hyd_mem_port: B retires a free tracker entry");

  // A line belongs to one slice, so the B of its youngest write is the last of
  // its writes to return
  client_t [TrackerEntries-1:0] tracker_client_q;

  always_ff @(posedge clk_i) begin
    if (wb_accept) begin
      tracker_client_q[alloc_idx_q] <= wb_grant_idx;
    end
  end

  for (genvar i = 0; i < TrackerEntries; i++) begin : gen_tracker_checks
    assert property (wb_accept && same_line_vec[i] |-> tracker_client_q[i] == wb_grant_idx)
    else $error("hyd_mem_port: line %h written back by two slices", wb_selected.line);
  end

  // Reads
  for (genvar client = 0; client < NumClients; client++) begin : gen_fill_checks
    logic [ReadIdWidth-1:0] fill_read_id;

    assign fill_read_id = read_index(client_t'(client), fill_req_i[client].mshr);

    assert property (fill_req_valid_i[client] && fill_req_ready_o[client] |->
                     !read_pending_q[fill_read_id])
    else
      $error("hyd_mem_port: fill of MSHR %0d with its read outstanding", fill_req_i[client].mshr);
  end
  assert property (ar_handshake |-> !read_pending_q[ar_read_id])
  else $error("hyd_mem_port: fill issued for an ID with a fill outstanding");
  assert property (r_valid_q |-> (int'(r_client) < NumClients) && read_pending_q[r_read_id])
  else $error("hyd_mem_port: R beat for an ID with no fill outstanding");
`endif

endmodule
