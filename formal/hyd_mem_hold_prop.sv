// Memory port fill hold: no fill of a line goes out while a write of it waits for B
module hyd_mem_hold_prop #(
    parameter int unsigned TrackerEntries = 4,
    parameter hyd_pkg::hyd_cfg_t Cfg = '{
        NumSlices: hyd_pkg::HydReducedCfg.NumSlices,
        NumReqPorts: hyd_pkg::HydReducedCfg.NumReqPorts,
        NumMemPorts: hyd_pkg::HydReducedCfg.NumMemPorts,
        SetsPerSlice: hyd_pkg::HydReducedCfg.SetsPerSlice,
        NumWays: hyd_pkg::HydReducedCfg.NumWays,
        NumMshrs: hyd_pkg::HydReducedCfg.NumMshrs,
        NumWbbEntries: hyd_pkg::HydReducedCfg.NumWbbEntries,
        RobEntries: hyd_pkg::HydReducedCfg.RobEntries,
        TrackerEntries: TrackerEntries,
        ReqBufDepth: hyd_pkg::HydReducedCfg.ReqBufDepth
    }
) (
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    input  logic                                                fill_req_valid_i,
    input  hyd_pkg::hyd_fill_req_t                              fill_req_i,
    input  logic                                                wb_valid_i,
    input  hyd_pkg::hyd_wb_req_t                                wb_i,
    input  logic                                                aw_ready_i,
    input  logic                                                w_ready_i,
    input  logic                                                ar_ready_i,
    input  logic                                                b_valid_i,
    input  logic                   [                       1:0] b_resp_i,
    input  logic                                                r_valid_i,
    input  logic                   [   hyd_pkg::MemIdWidth-1:0] r_id_i,
    input  logic                                                r_last_i,
    input  logic                                                track_i,
    input  logic                   [hyd_pkg::LineAddrWidth-1:0] line_i,
    output logic                                                fill_req_ready_o,
    output logic                                                wb_ready_o,
    output logic                                                b_ready_o,
    output logic                                                r_ready_o,
    output logic                                                ar_taken_o,
    output logic                   [   hyd_pkg::MemIdWidth-1:0] ar_id_o,
    output logic                                                b_allowed_o
);
  import hyd_pkg::*;

  // Open counts reach the tracker size plus the W queue, and a spare bit shows an underflow
  localparam int unsigned CountWidth = $clog2(TrackerEntries + 4) + 1;
  localparam logic [MemIdWidth-1:0] WriteId = '0;

  typedef logic [CountWidth-1:0] count_t;

  hyd_mem_axi_req_t axi_req;
  hyd_mem_axi_rsp_t axi_rsp;
  hyd_fill_beat_t fill_beat;
  hyd_wb_done_t wb_done;
  hyd_err_event_t err;
  logic fill_beat_valid;
  logic wb_done_valid;
  logic idle;

  // Memory responses: the B is this port's only write ID, and read data is never in error
  always_comb begin
    axi_rsp = '0;
    axi_rsp.aw_ready = aw_ready_i;
    axi_rsp.w_ready = w_ready_i;
    axi_rsp.ar_ready = ar_ready_i;
    axi_rsp.b_valid = b_valid_i;
    axi_rsp.b.id = WriteId;
    axi_rsp.b.resp = b_resp_i;
    axi_rsp.r_valid = r_valid_i;
    axi_rsp.r.id = r_id_i;
    axi_rsp.r.resp = RespOkay;
    axi_rsp.r.last = r_last_i;
  end

  hyd_mem_port #(
      .Cfg       (Cfg),
      .NumClients(1),
      .FirstSlice(0)
  ) u_mem_port (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .fill_req_valid_i (fill_req_valid_i),
      .fill_req_i       (fill_req_i),
      .fill_req_ready_o (fill_req_ready_o),
      .fill_beat_valid_o(fill_beat_valid),
      .fill_beat_o      (fill_beat),
      .wb_valid_i       (wb_valid_i),
      .wb_i             (wb_i),
      .wb_ready_o       (wb_ready_o),
      .wb_done_valid_o  (wb_done_valid),
      .wb_done_o        (wb_done),
      .axi_req_o        (axi_req),
      .axi_rsp_i        (axi_rsp),
      .err_o            (err),
      .idle_o           (idle)
  );

  assign b_ready_o = axi_req.b_ready;
  assign r_ready_o = axi_req.r_ready;

  // Handshakes
  logic aw_taken;
  logic w_last_taken;
  logic b_taken;
  logic ar_taken;
  logic fill_taken;
  logic aw_of_line;
  logic ar_of_line;
  logic fill_of_line;

  assign aw_taken = axi_req.aw_valid && aw_ready_i;
  assign w_last_taken = axi_req.w_valid && w_ready_i && axi_req.w.last;
  assign b_taken = b_valid_i && axi_req.b_ready;
  assign ar_taken = axi_req.ar_valid && ar_ready_i;
  assign fill_taken = fill_req_valid_i && fill_req_ready_o;
  assign aw_of_line = axi_req.aw.addr[AddrWidth-1:LineOffsetWidth] == line_i;
  assign ar_of_line = axi_req.ar.addr[AddrWidth-1:LineOffsetWidth] == line_i;
  assign fill_of_line = fill_req_i.line == line_i;
  assign ar_taken_o = ar_taken;
  assign ar_id_o = axi_req.ar.id;

  // Memory side: writes with AW, and with their last W beat, still owed a B
  count_t aw_open_q;
  count_t w_open_q;
  logic b_held_q;
  logic [1:0] b_resp_q;

  assign b_allowed_o = aw_open_q != '0 && w_open_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_open_q <= '0;
      w_open_q  <= '0;
      b_held_q  <= 1'b0;
      b_resp_q  <= '0;
    end else begin
      aw_open_q <= aw_open_q + count_t'(aw_taken) - count_t'(b_taken);
      w_open_q  <= w_open_q + count_t'(w_last_taken) - count_t'(b_taken);
      b_held_q  <= b_valid_i && !axi_req.b_ready;
      b_resp_q  <= b_resp_i;
    end
  end

  // Slice side: requests held until taken, and fills of the line not yet on AR
  logic fill_held_q;
  hyd_fill_req_t fill_req_q;
  logic wb_held_q;
  logic [LineAddrWidth-1:0] wb_line_q;
  logic [LineMaskWidth-1:0] wb_mask_q;
  count_t fills_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_held_q <= 1'b0;
      wb_held_q <= 1'b0;
      fills_open_q <= '0;
    end else begin
      fill_held_q <= fill_req_valid_i && !fill_req_ready_o;
      wb_held_q <= wb_valid_i && !wb_ready_o;
      fills_open_q <= fills_open_q + count_t'(fill_taken && fill_of_line)
          - count_t'(ar_taken && ar_of_line);
    end
  end

  always_ff @(posedge clk_i) begin
    fill_req_q <= fill_req_i;
    wb_line_q  <= wb_i.line;
    wb_mask_q  <= wb_i.mask;
  end

  // Tracked write of the line: any AW of it may be the one, so every write is
  // covered. B returns in AW order, so the count ahead of it names its B.
  logic   tracking_q;
  count_t ahead_q;
  logic   start;

  assign start = track_i && aw_taken && aw_of_line && (!tracking_q || (b_taken && ahead_q == '0));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracking_q <= 1'b0;
      ahead_q <= '0;
    end else if (start) begin
      tracking_q <= 1'b1;
      ahead_q <= aw_open_q - count_t'(b_taken);
    end else if (tracking_q && b_taken) begin
      if (ahead_q == '0) begin
        tracking_q <= 1'b0;
      end else begin
        ahead_q <= ahead_q - 1'b1;
      end
    end
  end

  // Environment rules
  logic fill_legal;
  logic wb_legal;
  logic b_legal;

  // A slice has one fill of a line at a time
  assign fill_legal = fill_held_q ? (fill_req_valid_i && fill_req_i == fill_req_q) :
      !(fill_req_valid_i && fill_of_line && fills_open_q != '0);
  // A slice never starts a write-back of a line while its own fill of that line
  // waits here. Only the line and mask of a held write-back are compared, because
  // its data never reaches AR.
  assign wb_legal = wb_held_q ? (wb_valid_i && wb_i.line == wb_line_q && wb_i.mask == wb_mask_q) :
      (!wb_valid_i || (wb_i.mask != '0 && !(wb_i.line == line_i && fills_open_q != '0)));
  assign b_legal = (!b_valid_i || b_allowed_o) &&
      (!b_held_q || (b_valid_i && b_resp_i == b_resp_q));

  // Checked conditions
  logic hold_ok;
  logic open_ok;
  logic ahead_ok;

  assign hold_ok  = !(tracking_q && axi_req.ar_valid && ar_of_line);
  assign open_ok  = aw_open_q <= count_t'(TrackerEntries);
  assign ahead_ok = !tracking_q || ahead_q < aw_open_q;

  // Invariants of the port that make the proof inductive. Positions in the
  // write order run oldest first: writes whose B was taken last cycle, then
  // writes with AW, then writes still in the AW queue.
  localparam int unsigned TrackerIdxWidth = $clog2(TrackerEntries);
  localparam int unsigned AwDepth = 4;
  localparam int unsigned WDepth = 2;

  typedef logic [TrackerIdxWidth-1:0] tracker_idx_t;

  function automatic int unsigned wrap(int unsigned position, int unsigned depth);
    return (position >= depth) ? position - depth : position;
  endfunction

  tracker_idx_t [TrackerEntries-1:0] order;
  logic [TrackerEntries-1:0][LineAddrWidth-1:0] aw_line;
  int unsigned order_count;
  int unsigned aw_count;
  int unsigned w_count;
  int unsigned valid_count;
  int unsigned retiring;
  int unsigned release_count;
  logic younger;

  always_comb begin
    order_count = int'(u_mem_port.gen_order[0].u_order.count_q);
    aw_count = int'(u_mem_port.u_aw_queue.count_q);
    w_count = int'(u_mem_port.u_w_queue.count_q);
    retiring = int'(u_mem_port.b_valid_q);
    release_count = int'(u_mem_port.u_fill.u_release_queue.count_q);
    valid_count = 0;
    for (int unsigned entry = 0; entry < TrackerEntries; entry++) begin
      valid_count += int'(u_mem_port.tracker_valid_q[entry]);
      order[entry] = u_mem_port.gen_order[0].u_order.storage_q[
          wrap(int'(u_mem_port.gen_order[0].u_order.read_ptr_q)+entry, TrackerEntries)];
    end
    for (int unsigned position = 0; position < AwDepth; position++) begin
      aw_line[position] = u_mem_port.u_aw_queue.storage_q[
          wrap(int'(u_mem_port.u_aw_queue.read_ptr_q)+position, AwDepth)].line;
    end
  end

  logic [TrackerEntries-1:0] busy;
  logic pointers_ok;
  logic order_ok;
  logic youngest_ok;
  logic queues_ok;
  logic tracked_ok;
  logic fills_ok;
  logic waits_ok;
  logic release_ok;

  always_comb begin
    pointers_ok = aw_count <= AwDepth && w_count <= WDepth && order_count <= TrackerEntries;
    pointers_ok &= int'(u_mem_port.u_aw_queue.write_ptr_q) == wrap(
        int'(u_mem_port.u_aw_queue.read_ptr_q) + aw_count, AwDepth
    );
    pointers_ok &= int'(u_mem_port.u_w_queue.write_ptr_q) == wrap(
        int'(u_mem_port.u_w_queue.read_ptr_q) + w_count, WDepth
    );
    pointers_ok &= int'(u_mem_port.gen_order[0].u_order.write_ptr_q) == wrap(
        int'(u_mem_port.gen_order[0].u_order.read_ptr_q) + order_count, TrackerEntries
    );
    pointers_ok &= !u_mem_port.w_beat_q || w_count != 0;
    pointers_ok &= int'(u_mem_port.u_fill.u_release_queue.write_ptr_q) == wrap(
        int'(u_mem_port.u_fill.u_release_queue.read_ptr_q) + release_count, TrackerEntries
    );

    // Write order against the tracker, the AW and W queues and the open counts.
    // An entry that holds a fill is busy too, and the search sees the release of
    // such an entry one cycle late, so a full flag may outlast the last busy entry.
    busy = u_mem_port.tracker_valid_q | u_mem_port.u_fill.held_valid_q;
    order_ok = order_count == valid_count && (!(&busy) || u_mem_port.tracker_full_q) &&
        (u_mem_port.tracker_full_q || !busy[u_mem_port.alloc_idx_q]);
    youngest_ok = 1'b1;
    for (int unsigned position = 0; position < TrackerEntries; position++) begin
      if (position < order_count) begin
        order_ok &= u_mem_port.tracker_valid_q[order[position]];
        for (int unsigned other = 0; other < position; other++) begin
          order_ok &= order[other] != order[position];
        end
        // The youngest write of a line is the last of its line in the order
        younger = 1'b0;
        for (int unsigned later = position + 1; later < TrackerEntries; later++) begin
          if (later < order_count) begin
            younger |= u_mem_port.tracker_line_q[order[later]] ==
                u_mem_port.tracker_line_q[order[position]];
          end
        end
        youngest_ok &= u_mem_port.tracker_youngest_q[order[position]] == !younger;
      end
    end
    queues_ok = order_count == retiring + int'(aw_open_q) + aw_count &&
        order_count == retiring + int'(w_open_q) + w_count;
    for (int unsigned position = 0; position < AwDepth; position++) begin
      if (position < aw_count) begin
        queues_ok &= aw_line[position] == u_mem_port.tracker_line_q[
            order[wrap(retiring+int'(aw_open_q)+position, TrackerEntries)]];
      end
    end
    tracked_ok = !tracking_q ||
        u_mem_port.tracker_line_q[order[wrap(retiring+int'(ahead_q), TrackerEntries)]] == line_i;
  end

  // Fills of the line in the intake, on tracker entries, in the release
  // register and on AR, against the tracker. A held fill has the line of its
  // entry. It waits on the youngest write of its line, and once that write has
  // seen B no write of the line is left.
  int unsigned fills_of_line;
  logic [TrackerEntries-1:0] line_writes;
  logic [TrackerEntries-1:0] released;
  logic [TrackerIdxWidth-1:0] queued;
  int unsigned released_count;

  always_comb begin
    for (int unsigned entry = 0; entry < TrackerEntries; entry++) begin
      line_writes[entry] = u_mem_port.tracker_valid_q[entry] &&
          u_mem_port.tracker_line_q[entry] == line_i;
    end
    fills_of_line = int'(u_mem_port.u_fill.intake_valid_q[0] &&
                         u_mem_port.u_fill.intake_q[0].line == line_i) +
        int'(u_mem_port.u_fill.release_valid_q && u_mem_port.u_fill.release_q.line == line_i) +
        int'(u_mem_port.u_fill.ar_valid_q && u_mem_port.u_fill.ar_entry_q.line == line_i);
    waits_ok = !(u_mem_port.u_fill.ar_valid_q && u_mem_port.u_fill.ar_entry_q.line == line_i &&
                 line_writes != '0) &&
        !(u_mem_port.u_fill.release_valid_q && u_mem_port.u_fill.release_q.line == line_i &&
          line_writes != '0);
    for (int unsigned entry = 0; entry < TrackerEntries; entry++) begin
      if (u_mem_port.u_fill.held_valid_q[entry] && u_mem_port.tracker_line_q[entry] == line_i) begin
        fills_of_line += 1;
        waits_ok &= u_mem_port.tracker_valid_q[entry] ? u_mem_port.tracker_youngest_q[entry] :
            line_writes == '0;
      end
    end
    // A held write-back of the line began before any fill of it, which then
    // waits in the intake, and a held fill of the line is its only one
    fills_ok = fills_of_line == int'(fills_open_q) &&
        !(wb_held_q && wb_line_q == line_i && fills_of_line != int'(
        u_mem_port.u_fill.intake_valid_q[0] && u_mem_port.u_fill.intake_q[0].line == line_i)) &&
        !(fill_held_q && fill_req_q.line == line_i && fills_open_q != '0);

    // The release queue holds each entry whose fill has seen its B, once
    released = u_mem_port.u_fill.held_valid_q & ~u_mem_port.tracker_valid_q;
    released_count = 0;
    for (int unsigned entry = 0; entry < TrackerEntries; entry++) begin
      released_count += int'(released[entry]);
    end
    release_ok = release_count == released_count;
    for (int unsigned position = 0; position < TrackerEntries; position++) begin
      queued = u_mem_port.u_fill.u_release_queue.storage_q[
          wrap(int'(u_mem_port.u_fill.u_release_queue.read_ptr_q)+position, TrackerEntries)];
      if (position < release_count) begin
        release_ok &= released[queued];
        for (int unsigned other = 0; other < position; other++) begin
          release_ok &= u_mem_port.u_fill.u_release_queue.storage_q[
              wrap(int'(u_mem_port.u_fill.u_release_queue.read_ptr_q)+other, TrackerEntries)] !=
              queued;
        end
      end
    end
  end

`ifdef FORMAL
  logic init_q = 1'b1;
  logic [LineAddrWidth-1:0] line_q;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
    line_q <= line_i;
  end

  // The proof reads immediate assertions only
  always_comb begin
    assume (rst_ni == !init_q);
    if (rst_ni) begin
      // Read data only moves the MSHR bookkeeping, which the hold does not read
      assume (!r_valid_i);
      assume (line_i == line_q);
      assume (fill_legal);
      assume (wb_legal);
      assume (b_legal);
      assert (hold_ok);
      assert (open_ok);
      assert (ahead_ok);
      assert (pointers_ok);
      assert (order_ok);
      assert (queues_ok);
      assert (tracked_ok);
      assert (fills_ok);
      assert (waits_ok);
      assert (youngest_ok);
      assert (release_ok);
    end
  end
`else
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  assume property ($stable(line_i))
  else $error("line symbol changed");
  assume property (fill_req_valid_i && !fill_req_ready_o |=> fill_req_valid_i && $stable(
      fill_req_i
  ))
  else $error("fill request withdrawn");
  assume property (wb_valid_i && !wb_ready_o |=> wb_valid_i && $stable(wb_i))
  else $error("write-back withdrawn");
  assume property (fill_legal)
  else $error("second fill of %h", line_i);
  assume property (wb_legal)
  else $error("write-back of %h started while its fill waits", wb_i.line);
  assume property (b_legal)
  else $error("B with no write owed one");

  assert property (tracking_q |-> !(axi_req.ar_valid && ar_of_line))
  else $error("fill of %h on AR while its write waits for B", line_i);
  assert property (open_ok)
  else $error("%0d writes owed a B, more than the tracker holds", aw_open_q);
  assert property (tracking_q |-> ahead_q < aw_open_q)
  else $error("tracked write lost");
  assert property (pointers_ok)
  else $error("queue pointers disagree with their counts");
  assert property (order_ok)
  else $error("write order disagrees with the tracker");
  assert property (queues_ok)
  else $error("AW or W queue disagrees with the write order");
  assert property (tracked_ok)
  else $error("tracked write is not at its place in the write order");
  assert property (fills_ok)
  else $error("%0d fills of %h counted, %0d open", fills_of_line, line_i, fills_open_q);
  assert property (waits_ok)
  else $error("fill of %h does not wait for every write of it", line_i);
  assert property (youngest_ok)
  else $error("youngest flags disagree with the write order");
  assert property (release_ok)
  else $error("release queue disagrees with the held fills that saw B");
`endif

endmodule
