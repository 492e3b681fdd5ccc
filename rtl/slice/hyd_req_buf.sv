// Request buffers of one bank: read and write entries of every port
//
// Each port owns ReqBufDepth read entries and ReqBufDepth write entries in the
// bank, with a credit per entry, so a write that waits never holds back a read
// of its port. Each port keeps its write lines and byte masks in a store of its
// own, because every port can deliver a write to the bank in the same cycle.
// An entry waits for older entries of its port to the same line (a read for
// writes, a write for reads and writes), and leaves when S1 accepts it or, for
// a read, moves it to the wait queue. We also keep the arrival order of the
// entries of each port and kind for the issue stage.
module hyd_req_buf
  import hyd_pkg::*;
  import hyd_slice_pkg::*;
#(
    parameter hyd_cfg_t Cfg = HydArrayCfg,
    parameter int unsigned BankId = 0,
    localparam int unsigned NumEntries = 2 * Cfg.NumReqPorts * Cfg.ReqBufDepth,
    localparam int unsigned EntryIdxWidth = $clog2(NumEntries),
    localparam int unsigned PerKind = Cfg.NumReqPorts * Cfg.ReqBufDepth
) (
    input  logic                                                     clk_i,
    input  logic                                                     rst_ni,
    input  logic          [Cfg.NumReqPorts-1:0]                      req_valid_i,
    input  hyd_line_req_t [Cfg.NumReqPorts-1:0]                      req_i,
    output logic          [Cfg.NumReqPorts-1:0][    NumReqKinds-1:0] credit_o,
    output logic          [     NumEntries-1:0]                      valid_o,
    output logic          [     NumEntries-1:0]                      arrive_o,
    output logic          [     NumEntries-1:0]                      inflight_o,
    output logic          [     NumEntries-1:0]                      blocked_o,
    output logic          [     NumEntries-1:0][Cfg.ReqBufDepth-1:0] ahead_o,
    output logic          [     NumEntries-1:0]                      wait_any_o,
    output logic          [     NumEntries-1:0]                      wait_mshr_o,
    output logic          [     NumEntries-1:0]                      wb_need_o,
    output logic          [     NumEntries-1:0]                      full_o,
    output hyd_line_req_t [     NumEntries-1:0]                      view_o,
    input  logic                                                     issue_i,
    input  logic          [  EntryIdxWidth-1:0]                      issue_slot_i,
    input  logic          [        PerKind-1:0]                      data_pick_i,
    output logic          [  LineMaskWidth-1:0]                      issue_mask_o,
    output logic          [  LineDataWidth-1:0]                      issue_data_o,
    input  logic                                                     outcome_valid_i,
    input  logic          [  EntryIdxWidth-1:0]                      outcome_slot_i,
    input  logic                                                     outcome_free_i,
    input  logic                                                     outcome_wait_any_i,
    input  logic                                                     outcome_wait_mshr_i,
    input  logic                                                     outcome_retry_i,
    input  logic          [   MshrIdxWidth-1:0]                      outcome_wait_idx_i,
    input  logic          [   Cfg.NumMshrs-1:0]                      mshr_release_i,
    output logic                                                     idle_o
);

  localparam int unsigned NumPorts = Cfg.NumReqPorts;
  localparam int unsigned Depth = Cfg.ReqBufDepth;
  localparam int unsigned DepthBits = $clog2(Depth);
  localparam int unsigned PortEntries = NumReqKinds * Depth;
  localparam int unsigned SliceBits = $clog2(Cfg.NumSlices);

  // One write entry's line and byte mask
  typedef struct packed {
    logic [LineMaskWidth-1:0] mask;
    logic [LineDataWidth-1:0] data;
  } write_line_t;

  function automatic int unsigned entry_index(int unsigned kind, int unsigned port, int unsigned k);
    return kind * PerKind + port * Depth + k;
  endfunction

  function automatic int unsigned entry_port(int unsigned i);
    return (i % PerKind) / Depth;
  endfunction

  function automatic logic line_bank(logic [LineAddrWidth-1:0] line);
    return line[SliceBits];
  endfunction

  hyd_line_info_t info_q[NumEntries];
  logic [NumEntries-1:0] valid_q;
  logic [NumEntries-1:0] inflight_q;
  logic [NumEntries-1:0] full_q;
  logic [NumEntries-1:0] wait_any_q;
  logic [NumEntries-1:0] wait_mshr_q;
  logic [NumEntries-1:0] wb_need_q;
  logic [NumEntries-1:0][MshrIdxWidth-1:0] wait_idx_q;
  logic [NumEntries-1:0][PortEntries-1:0] dep_q;
  logic [NumEntries-1:0][Depth-1:0] order_q;
  logic [Cfg.NumMshrs-1:0] release_q;
  logic [Cfg.NumMshrs-1:0] release_q2;

  // Releases padded to every MSHR index code
  logic [(1<<MshrIdxWidth)-1:0] release_now;
  logic [(1<<MshrIdxWidth)-1:0] release_seen;

  assign release_now  = (1 << MshrIdxWidth)'(mshr_release_i);
  assign release_seen = (1 << MshrIdxWidth)'(release_q | release_q2);

  logic [NumPorts-1:0] arrive_port;
  logic [NumPorts-1:0] arrive_kind;
  logic [NumPorts-1:0][DepthBits-1:0] arrive_slot;
  logic [NumPorts-1:0] arrive_has_slot;
  logic [NumEntries-1:0] arrive;
  logic [NumEntries-1:0] freeing;
  logic [NumPorts-1:0][PortEntries-1:0] dep_new;
  logic [NumPorts-1:0][LineMaskWidth-1:0] port_mask;
  logic [NumPorts-1:0][LineDataWidth-1:0] port_data;

  // Arrivals take the first free entry of their port and kind
  always_comb begin
    arrive = '0;
    for (int unsigned port = 0; port < NumPorts; port++) begin
      arrive_port[port] = req_valid_i[port] && (line_bank(req_i[port].line) == BankId[0]);
      arrive_kind[port] = req_i[port].write;
      arrive_slot[port] = '0;
      arrive_has_slot[port] = 1'b0;
      for (int k = Depth - 1; k >= 0; k--) begin
        if (!valid_q[entry_index(int'(arrive_kind[port]), port, k)]) begin
          arrive_slot[port] = DepthBits'(k);
          arrive_has_slot[port] = 1'b1;
        end
      end
      if (arrive_port[port] && arrive_has_slot[port]) begin
        arrive[entry_index(int'(arrive_kind[port]), port, int'(arrive_slot[port]))] = 1'b1;
      end
    end
  end

  always_comb begin
    freeing = '0;
    if (outcome_valid_i && outcome_free_i) begin
      freeing[outcome_slot_i] = 1'b1;
    end
  end

  // Older entries of the same port to the same line: writes for every arrival,
  // reads for a write
  always_comb begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      dep_new[port] = '0;
      for (int unsigned kind = 0; kind < NumReqKinds; kind++) begin
        for (int unsigned k = 0; k < Depth; k++) begin
          if (valid_q[entry_index(
                  kind, port, k
              )] && !freeing[entry_index(
                  kind, port, k
              )] && (info_q[entry_index(
                  kind, port, k
              )].line == req_i[port].line) && ((kind == KindWrite) || arrive_kind[port])) begin
            dep_new[port][kind*Depth+k] = 1'b1;
          end
        end
      end
    end
  end

  // Entry views: the stored request, or the one arriving now. An arrival may
  // issue at once only while no stored entry of its port could hold it (a
  // write of the port for a read, any entry of the port for a write), which
  // keeps the same-line compare off the issue path.
  always_comb begin
    for (int unsigned i = 0; i < NumEntries; i++) begin
      automatic int unsigned port = entry_port(i);
      automatic logic [Depth-1:0] port_writes;
      automatic logic [Depth-1:0] port_reads;
      automatic logic [Depth-1:0] same_kind;
      port_writes = valid_q[entry_index(KindWrite, port, 0)+:Depth];
      port_reads  = valid_q[entry_index(KindRead, port, 0)+:Depth];
      same_kind   = valid_q[(i/Depth)*Depth+:Depth];
      view_o[i]   = '0;
      if (valid_q[i]) begin
        view_o[i].write = info_q[i].write;
        view_o[i].line = info_q[i].line;
        view_o[i].port = info_q[i].port;
        view_o[i].tag = info_q[i].tag;
        view_o[i].age = info_q[i].age;
        view_o[i].crit_beat = info_q[i].crit_beat;
        view_o[i].part = info_q[i].part;
        view_o[i].stash = info_q[i].stash;
        view_o[i].window_hit = info_q[i].window_hit;
        view_o[i].event_id = info_q[i].event_id;
        view_o[i].event_en = info_q[i].event_en;
        full_o[i] = full_q[i];
        blocked_o[i] = |dep_q[i];
        ahead_o[i] = same_kind & order_q[i];
      end else begin
        view_o[i] = req_i[port];
        view_o[i].mask = '0;
        view_o[i].data = '0;
        full_o[i] = &req_i[port].mask;
        blocked_o[i] = (port_writes != '0) || ((i >= PerKind) && (port_reads != '0));
        ahead_o[i] = same_kind;
      end
    end
  end

  assign valid_o = valid_q;
  assign arrive_o = arrive;
  assign inflight_o = inflight_q;
  assign wait_any_o = wait_any_q;
  assign wait_mshr_o = wait_mshr_q;
  assign wb_need_o = wb_need_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_q  <= '0;
      release_q2 <= '0;
    end else begin
      release_q  <= mshr_release_i;
      release_q2 <= release_q;
    end
  end

  // Entry state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      inflight_q <= '0;
      full_q <= '0;
      wait_any_q <= '0;
      wait_mshr_q <= '0;
      wait_idx_q <= '0;
      wb_need_q <= '0;
      dep_q <= '0;
      order_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NumEntries; i++) begin
        automatic int unsigned port = entry_port(i);
        automatic int unsigned group = (i / Depth) * Depth;
        if (wait_mshr_q[i] && release_now[wait_idx_q[i]]) begin
          wait_mshr_q[i] <= 1'b0;
        end
        for (int unsigned kind = 0; kind < NumReqKinds; kind++) begin
          for (int unsigned k = 0; k < Depth; k++) begin
            if (freeing[entry_index(kind, port, k)]) begin
              dep_q[i][kind*Depth+k] <= 1'b0;
            end
          end
        end

        // A new entry is the youngest of its port and kind
        for (int unsigned k = 0; k < Depth; k++) begin
          if (arrive[group+k]) begin
            order_q[i][k] <= 1'b0;
          end
        end
        if (arrive[i]) begin
          valid_q[i] <= 1'b1;
          full_q[i] <= &req_i[port].mask;
          dep_q[i] <= dep_new[port];
          order_q[i] <= valid_q[group+:Depth];
          wait_any_q[i] <= 1'b0;
          wait_mshr_q[i] <= 1'b0;
          wb_need_q[i] <= 1'b0;
        end
      end
      if (issue_i) begin
        inflight_q[issue_slot_i] <= 1'b1;
      end
      if (outcome_valid_i) begin
        inflight_q[outcome_slot_i] <= 1'b0;
        if (outcome_free_i) begin
          valid_q[outcome_slot_i] <= 1'b0;
          wait_any_q[outcome_slot_i] <= 1'b0;
          wait_mshr_q[outcome_slot_i] <= 1'b0;
        end else begin
          // A release seen since the lookup means the MSHR already moved on
          wait_any_q[outcome_slot_i] <= outcome_wait_any_i;
          wait_mshr_q[outcome_slot_i] <= outcome_wait_mshr_i &&
              !release_now[outcome_wait_idx_i] && !release_seen[outcome_wait_idx_i];
          wait_idx_q[outcome_slot_i] <= outcome_wait_idx_i;
          if (outcome_retry_i) begin
            wb_need_q[outcome_slot_i] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < NumEntries; i++) begin
      if (arrive[i]) begin
        info_q[i] <= line_info(req_i[entry_port(i)]);
      end
    end
  end

  // Write store of each port: four lines of data and byte mask, 2,304 bits. The
  // issued write comes out as an AND-OR of the one-hot pick taken before the
  // issue decision, so the wide select starts early. Whatever it holds when no
  // write issues is ignored downstream.
  for (genvar port = 0; port < NumPorts; port++) begin : gen_store
    localparam int unsigned First = entry_index(KindWrite, port, 0);

    write_line_t [Depth-1:0] store_q;

    always_ff @(posedge clk_i) begin
      for (int unsigned k = 0; k < Depth; k++) begin
        if (arrive[First+k]) begin
          store_q[k] <= '{mask: req_i[port].mask, data: req_i[port].data};
        end
      end
    end

    always_comb begin
      port_mask[port] = '0;
      port_data[port] = '0;
      for (int unsigned k = 0; k < Depth; k++) begin
        automatic logic pick = data_pick_i[port*Depth+k];
        automatic logic stored = valid_q[First+k];
        port_mask[port] = port_mask[port] | ({LineMaskWidth{pick && stored}} & store_q[k].mask) |
            ({LineMaskWidth{pick && !stored}} & req_i[port].mask);
        port_data[port] = port_data[port] | ({LineDataWidth{pick && stored}} & store_q[k].data) |
            ({LineDataWidth{pick && !stored}} & req_i[port].data);
      end
    end
  end

  always_comb begin
    issue_mask_o = '0;
    issue_data_o = '0;
    for (int unsigned port = 0; port < NumPorts; port++) begin
      issue_mask_o = issue_mask_o | port_mask[port];
      issue_data_o = issue_data_o | port_data[port];
    end
  end

  // A credit returns as its entry frees
  always_comb begin
    credit_o = '0;
    if (outcome_valid_i && outcome_free_i) begin
      credit_o[(int'(outcome_slot_i)%PerKind)/Depth][int'(outcome_slot_i)/PerKind] = 1'b1;
    end
  end

  assign idle_o = valid_q == '0;

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  for (genvar port = 0; port < NumPorts; port++) begin : gen_port_assert
    assert property (arrive_port[port] |-> arrive_has_slot[port])
    else $error("hyd_req_buf: request without a free entry of its kind on port %0d", port);
    assert property (arrive_port[port] |-> req_i[port].port == PortIdWidth'(port))
    else $error("hyd_req_buf: request port field differs from its port");
  end

  for (genvar i = 0; i < NumEntries; i++) begin : gen_entry_assert
    assert property (valid_q[i] |-> info_q[i].write == (i >= PerKind))
    else $error("hyd_req_buf: entry %0d holds a request of the other kind", i);
    assert property (issue_i && (int'(issue_slot_i) == i) |-> !inflight_q[i] && !blocked_o[i])
    else $error("hyd_req_buf: entry %0d issued while in flight or blocked", i);
    assert property (outcome_valid_i && (int'(outcome_slot_i) == i) |-> valid_q[i] && inflight_q[i])
    else $error("hyd_req_buf: S1 outcome for entry %0d not in flight", i);
    // Stored entries of one port and kind are in a strict order
    for (genvar k = 0; k < Depth; k++) begin : gen_order
      localparam int unsigned Other = (i / Depth) * Depth + k;
      if (Other != i) begin : gen_pair
        assert property (valid_q[i] && valid_q[Other] |-> order_q[i][k] != order_q[Other][i%Depth])
        else $error("hyd_req_buf: entries %0d and %0d have no arrival order", i, Other);
      end
    end
  end

  assert property ($onehot0(data_pick_i))
  else $error("hyd_req_buf: two write entries picked for the data select");

  // The one-hot select gives what the issued slot's own mux would
  for (genvar port = 0; port < NumPorts; port++) begin : gen_data_assert
    for (genvar k = 0; k < Depth; k++) begin : gen_entry
      localparam int unsigned Store = port * Depth + k;
      assert property (issue_i && (int'(issue_slot_i) == PerKind + Store) |->
          data_pick_i[Store] && (issue_mask_o == (valid_q[PerKind+Store] ?
          gen_store[port].store_q[k].mask : req_i[port].mask)) && (issue_data_o ==
          (valid_q[PerKind+Store] ? gen_store[port].store_q[k].data : req_i[port].data)))
      else $error("hyd_req_buf: issued write %0d carries another entry's mask or data", Store);
    end
  end

  assert property (outcome_valid_i && outcome_free_i |-> !(arrive[outcome_slot_i]))
  else $error("hyd_req_buf: entry refilled in the cycle it frees");
  assert property ((Depth & (Depth - 1)) == 0)
  else $error("hyd_req_buf: ReqBufDepth must be a power of two");
`endif

endmodule
