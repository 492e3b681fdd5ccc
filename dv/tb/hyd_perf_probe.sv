// Bank utilization and hit-path stage probes for the load tests

// Counts and read traces shared between the probes and the tests
package hyd_perf_probe_pkg;
  // Cycle number of the coming rising edge, in the testbench's count; the tests keep it
  longint now;

  // Bank utilization window
  bit counting;
  longint window_cycles[string];
  longint issue_cycles[string];
  longint read_first[string];
  longint read_repeat[string];
  longint write_first[string];
  longint write_repeat[string];
  longint fill_issues[string];
  longint own_sub_waits[string];
  longint other_sub_waits[string];

  // One read line request on its way through the block, by (port, tag)
  typedef struct {
    longint line;
    longint port_out;
    longint slice_in;
    longint issue_first;
    longint issue_last;
    int unsigned issues;
    longint rsp_push;
    bit from_mshr;
    longint slice_out;
    longint port_in;
  } hyd_read_trace_t;

  // Line requests as they reach a slice
  typedef struct {
    longint cycle;
    string slice;
    int port;
    bit write;
    longint line;
  } hyd_arrival_t;

  bit tracing;
  bit logging_arrivals;
  hyd_read_trace_t open_reads[int][int];
  hyd_read_trace_t closed_reads[int][$];
  hyd_arrival_t arrivals[$];

  function automatic void window_start();
    window_cycles.delete();
    issue_cycles.delete();
    read_first.delete();
    read_repeat.delete();
    write_first.delete();
    write_repeat.delete();
    fill_issues.delete();
    own_sub_waits.delete();
    other_sub_waits.delete();
    counting = 1'b1;
  endfunction

  function automatic void window_stop();
    counting = 1'b0;
  endfunction

  // Busiest bank's fraction of window cycles with an issue; ends the window
  function automatic real bank_utilization_max();
    real most;
    real share;
    most = 0.0;
    counting = 1'b0;
    foreach (window_cycles[bank]) begin
      if (window_cycles[bank] > 0) begin
        share = real'(issue_cycles[bank]) / real'(window_cycles[bank]);
        if (share > most) begin
          most = share;
        end
      end
    end
    return most;
  endfunction

  function automatic void trace_start();
    open_reads.delete();
    closed_reads.delete();
    arrivals.delete();
    tracing = 1'b1;
  endfunction

  function automatic hyd_read_trace_t empty_trace(longint line);
    hyd_read_trace_t t;
    t.line = line;
    t.port_out = now;
    t.slice_in = -1;
    t.issue_first = -1;
    t.issue_last = -1;
    t.issues = 0;
    t.rsp_push = -1;
    t.from_mshr = 1'b0;
    t.slice_out = -1;
    t.port_in = -1;
    return t;
  endfunction

  // A reorder tag is reused only after its read has drained, so a new request closes the old one
  function automatic void read_leaves_port(int port, int tag, longint line);
    if (!tracing) return;
    if (open_reads.exists(port) && open_reads[port].exists(tag)) begin
      closed_reads[port].push_back(open_reads[port][tag]);
    end
    open_reads[port][tag] = empty_trace(line);
  endfunction

  function automatic bit open_trace(int port, int tag);
    return tracing && open_reads.exists(port) && open_reads[port].exists(tag);
  endfunction

  function automatic void read_reaches_slice(int port, int tag);
    if (open_trace(port, tag) && open_reads[port][tag].slice_in < 0) begin
      open_reads[port][tag].slice_in = now;
    end
  endfunction

  function automatic void read_issues(int port, int tag);
    if (!open_trace(port, tag)) return;
    if (open_reads[port][tag].issue_first < 0) open_reads[port][tag].issue_first = now;
    open_reads[port][tag].issue_last = now;
    open_reads[port][tag].issues++;
  endfunction

  function automatic void read_response(int port, int tag, bit from_mshr);
    if (open_trace(port, tag) && open_reads[port][tag].rsp_push < 0) begin
      open_reads[port][tag].rsp_push  = now;
      open_reads[port][tag].from_mshr = from_mshr;
    end
  endfunction

  function automatic void read_leaves_slice(int port, int tag);
    if (open_trace(port, tag) && open_reads[port][tag].slice_out < 0) begin
      open_reads[port][tag].slice_out = now;
    end
  endfunction

  function automatic void read_reaches_port(int port, int tag);
    if (open_trace(port, tag) && open_reads[port][tag].port_in < 0) begin
      open_reads[port][tag].port_in = now;
    end
  endfunction

  // Earliest request of the line that left the port in the cycles given
  function automatic bit find_read(int port, longint line, longint from_cycle, longint to_cycle,
                                   output hyd_read_trace_t found);
    hyd_read_trace_t candidates[$];
    hyd_read_trace_t by_tag[int];
    bit hit;
    hit = 1'b0;
    if (closed_reads.exists(port)) candidates = closed_reads[port];
    if (open_reads.exists(port)) by_tag = open_reads[port];
    foreach (by_tag[tag]) candidates.push_back(by_tag[tag]);
    foreach (candidates[i]) begin
      if (candidates[i].line == line && candidates[i].port_out >= from_cycle &&
          candidates[i].port_out <= to_cycle && (!hit || candidates[i].port_out < found.port_out)) begin
        found = candidates[i];
        hit   = 1'b1;
      end
    end
    return hit;
  endfunction

  function automatic void count(ref longint counts[string], input string bank);
    if (!counts.exists(bank)) counts[bank] = 0;
    counts[bank] += 1;
  endfunction
endpackage

// Issue stage of one bank: utilization, repeated lookups, waits on the array
// reservations of each sub-bank, and the issue of each traced read
module hyd_perf_probe #(
    parameter int unsigned Ports = 4,
    parameter int unsigned PortWidth = 2,
    parameter int unsigned TagWidth = 6,
    parameter int unsigned LineWidth = 34,
    parameter int unsigned Slots = 33,
    parameter int unsigned TagSpan = 2,
    parameter int unsigned DataSpan = 4
) (
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input logic                   [    Ports-1:0] arrive_i,
    input hyd_pkg::hyd_line_req_t [    Ports-1:0] arrive_req_i,
    input logic                                   issue_i,
    input logic                                   issue_read_i,
    input logic                                   issue_write_i,
    input logic                                   issue_fill_i,
    input logic                   [PortWidth-1:0] issue_port_i,
    input logic                   [ TagWidth-1:0] issue_tag_i,
    input logic                   [LineWidth-1:0] issue_line_i,
    input logic                   [    Slots-1:0] ready_i,
    input logic                   [    Slots-1:0] resv_ok_i,
    input logic                   [    Slots-1:0] slot_sub_i,
    input logic                                   fill_ready_i,
    input logic                                   fill_ok_i,
    input logic                                   fill_sub_i,
    input logic                   [1:0][TagSpan-1:0] tag_claim_i,
    input logic                   [1:0][DataSpan-1:0] data_claim_i
);
  string bank_name;

  // A candidate held by the array reservations waited on its own sub-bank when
  // that sub-bank has a claim on a cycle the candidate needs (the tag RAM now,
  // the data array two cycles on, and three for a fill pass), and otherwise on
  // the other sub-bank.
  function automatic bit own_claim(bit sub, bit fill);
    return tag_claim_i[sub][0] || data_claim_i[sub][2] || (fill && data_claim_i[sub][3]);
  endfunction

  // Looked up since the request arrived: reads by (port, tag), writes by (port, line)
  bit read_seen[int][int];
  bit write_seen[int][longint];

  initial bank_name = $sformatf("%m");

  function automatic bit seen_before(bit is_read, int port, longint key);
    if (is_read) return read_seen.exists(port) && read_seen[port].exists(int'(key)) &&
          read_seen[port][int'(key)];
    return write_seen.exists(port) && write_seen[port].exists(key) && write_seen[port][key];
  endfunction

  always @(posedge clk_i) begin
    if (rst_ni) begin
      for (int p = 0; p < int'(Ports); p++) begin
        if (arrive_i[p] && arrive_req_i[p].write) write_seen[p][longint'(arrive_req_i[p].line)] = 1'b0;
        if (arrive_i[p] && !arrive_req_i[p].write) read_seen[p][int'(arrive_req_i[p].tag)] = 1'b0;
      end

      if (issue_i && issue_read_i) hyd_perf_probe_pkg::read_issues(issue_port_i, issue_tag_i);

      if (hyd_perf_probe_pkg::counting) begin
        if (!hyd_perf_probe_pkg::window_cycles.exists(bank_name)) begin
          hyd_perf_probe_pkg::window_cycles[bank_name] = 0;
          hyd_perf_probe_pkg::issue_cycles[bank_name]  = 0;
        end
        hyd_perf_probe_pkg::window_cycles[bank_name] += 1;
        if (issue_i) hyd_perf_probe_pkg::issue_cycles[bank_name] += 1;
        if (issue_i && issue_fill_i) begin
          hyd_perf_probe_pkg::count(hyd_perf_probe_pkg::fill_issues, bank_name);
        end
        begin
          bit own;
          bit other;
          own   = fill_ready_i && !fill_ok_i && own_claim(fill_sub_i, 1'b1);
          other = fill_ready_i && !fill_ok_i && !own_claim(fill_sub_i, 1'b1);
          for (int s = 0; s < int'(Slots); s++) begin
            if (ready_i[s] && !resv_ok_i[s]) begin
              if (own_claim(slot_sub_i[s], 1'b0)) own = 1'b1;
              else other = 1'b1;
            end
          end
          if (own) hyd_perf_probe_pkg::count(hyd_perf_probe_pkg::own_sub_waits, bank_name);
          if (other) hyd_perf_probe_pkg::count(hyd_perf_probe_pkg::other_sub_waits, bank_name);
        end
        if (issue_i && issue_read_i) begin
          if (seen_before(1'b1, issue_port_i, issue_tag_i)) begin
            hyd_perf_probe_pkg::count(hyd_perf_probe_pkg::read_repeat, bank_name);
          end else begin
            hyd_perf_probe_pkg::count(hyd_perf_probe_pkg::read_first, bank_name);
          end
        end
        if (issue_i && issue_write_i) begin
          if (seen_before(1'b0, issue_port_i, issue_line_i)) begin
            hyd_perf_probe_pkg::count(hyd_perf_probe_pkg::write_repeat, bank_name);
          end else begin
            hyd_perf_probe_pkg::count(hyd_perf_probe_pkg::write_first, bank_name);
          end
        end
      end

      if (issue_i && issue_read_i) read_seen[issue_port_i][issue_tag_i] = 1'b1;
      if (issue_i && issue_write_i) write_seen[issue_port_i][issue_line_i] = 1'b1;
    end
  end
endmodule

// Requester port: read line requests leaving, read lines arriving
module hyd_perf_port_probe (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   request_i,
    input hyd_pkg::hyd_line_req_t request_req_i,
    input logic                   line_i,
    input hyd_pkg::hyd_rd_line_t  line_data_i
);
  // The port learns its own number from its first line request
  int port = -1;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (request_i) port = int'(request_req_i.port);
      if (request_i && !request_req_i.write) begin
        hyd_perf_probe_pkg::read_leaves_port(port, request_req_i.tag, request_req_i.line);
      end
      if (line_i && port >= 0) hyd_perf_probe_pkg::read_reaches_port(port, line_data_i.tag);
    end
  end
endmodule

// Slice: requests arriving, read lines leaving
module hyd_perf_slice_probe #(
    parameter int unsigned Ports = 4
) (
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input logic                   [Ports-1:0]   request_i,
    input hyd_pkg::hyd_line_req_t [Ports-1:0]   request_req_i,
    input logic                   [Ports-1:0]   line_i,
    input hyd_pkg::hyd_rd_line_t  [Ports-1:0]   line_data_i,
    input logic                   [Ports-1:0]   line_ready_i
);
  string slice_name;

  initial slice_name = $sformatf("%m");

  always @(posedge clk_i) begin
    if (rst_ni) begin
      for (int p = 0; p < int'(Ports); p++) begin
        if (request_i[p] && !request_req_i[p].write) begin
          hyd_perf_probe_pkg::read_reaches_slice(p, request_req_i[p].tag);
        end
        if (request_i[p] && hyd_perf_probe_pkg::logging_arrivals) begin
          hyd_perf_probe_pkg::hyd_arrival_t a;
          a.cycle = hyd_perf_probe_pkg::now;
          a.slice = slice_name;
          a.port  = p;
          a.write = request_req_i[p].write;
          a.line  = longint'(request_req_i[p].line);
          hyd_perf_probe_pkg::arrivals.push_back(a);
        end
        if (line_i[p] && line_ready_i[p]) begin
          hyd_perf_probe_pkg::read_leaves_slice(p, line_data_i[p].tag);
        end
      end
    end
  end
endmodule

// Slice response queues: hits from the banks and reads answered by MSHRs
module hyd_perf_rsp_probe #(
    parameter int unsigned PortWidth = 2,
    parameter int unsigned TagWidth = 6
) (
    input logic                                              clk_i,
    input logic                                              rst_ni,
    input logic [hyd_pkg::BanksPerSlice-1:0]                 bank_push_i,
    input logic [hyd_pkg::BanksPerSlice-1:0][PortWidth-1:0]  bank_port_i,
    input logic [hyd_pkg::BanksPerSlice-1:0][ TagWidth-1:0]  bank_tag_i,
    input logic                                              mshr_push_i,
    input logic                             [PortWidth-1:0]  mshr_port_i,
    input logic                             [ TagWidth-1:0]  mshr_tag_i
);
  always @(posedge clk_i) begin
    if (rst_ni) begin
      for (int b = 0; b < hyd_pkg::BanksPerSlice; b++) begin
        if (bank_push_i[b]) hyd_perf_probe_pkg::read_response(bank_port_i[b], bank_tag_i[b], 1'b0);
      end
      if (mshr_push_i) hyd_perf_probe_pkg::read_response(mshr_port_i, mshr_tag_i, 1'b1);
    end
  end
endmodule

// Every name of the issue stage is kept to this one bind, so a renamed port changes only here
bind hyd_bank_issue hyd_perf_probe #(
    .Ports($bits(req_valid_i)),
    .PortWidth($bits(s0_o.port)),
    .TagWidth($bits(s0_o.tag)),
    .LineWidth($bits(s0_o.line)),
    .Slots($bits(ready)),
    .TagSpan($bits(u_resv.tag_q[0])),
    .DataSpan($bits(u_resv.data_q[0]))
) u_perf_probe (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .arrive_i     (req_valid_i),
    .arrive_req_i (req_i),
    .issue_i      (s0_o.valid),
    .issue_read_i (s0_o.op == hyd_slice_pkg::OpRead),
    .issue_write_i(s0_o.op == hyd_slice_pkg::OpWrite),
    .issue_fill_i (s0_o.op == hyd_slice_pkg::OpFill),
    .issue_port_i (s0_o.port),
    .issue_tag_i  (s0_o.tag),
    .issue_line_i (s0_o.line),
    .ready_i      (ready),
    .resv_ok_i    (resv_ok),
    .slot_sub_i   (slot_sub),
    .fill_ready_i (fill_ready),
    .fill_ok_i    (u_resv.ok_o[hyd_slice_pkg::sub_bank(Cfg, fill_line_i)][hyd_slice_pkg::ResvFill]),
    .fill_sub_i   (hyd_slice_pkg::sub_bank(Cfg, fill_line_i)),
    .tag_claim_i  (u_resv.tag_q),
    .data_claim_i (u_resv.data_q)
);

bind hyd_port hyd_perf_port_probe u_perf_port_probe (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .request_i    (line_req_valid_o),
    .request_req_i(line_req_o),
    .line_i       (rd_line_valid_i),
    .line_data_i  (rd_line_i)
);

bind hyd_slice hyd_perf_slice_probe #(
    .Ports($bits(req_valid_i))
) u_perf_slice_probe (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .request_i    (req_valid_i),
    .request_req_i(req_i),
    .line_i       (rd_valid_o),
    .line_data_i  (rd_line_o),
    .line_ready_i (rd_ready_i)
);

bind hyd_slice_rsp hyd_perf_rsp_probe #(
    .PortWidth($bits(mshr_rd_port_i)),
    .TagWidth($bits(mshr_rd_line_i.tag))
) u_perf_rsp_probe (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .bank_push_i(bank_rd_push_i),
    .bank_port_i(bank_rd_port_i),
    .bank_tag_i ({bank_rd_line_i[1].tag, bank_rd_line_i[0].tag}),
    .mshr_push_i(mshr_rd_push_i),
    .mshr_port_i(mshr_rd_port_i),
    .mshr_tag_i (mshr_rd_line_i.tag)
);
