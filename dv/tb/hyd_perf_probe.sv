// Bank utilization probe for the load tests

// Counts shared between the probes and the tests
package hyd_perf_probe_pkg;
  bit counting;
  longint window_cycles[string];
  longint issue_cycles[string];

  function automatic void window_start();
    window_cycles.delete();
    issue_cycles.delete();
    counting = 1'b1;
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
endpackage

// One per bank, bound into the issue stage
module hyd_perf_probe (
    input logic clk_i,
    input logic rst_ni,
    input logic issue_i
);
  string bank_name;

  initial bank_name = $sformatf("%m");

  always @(posedge clk_i) begin
    if (rst_ni && hyd_perf_probe_pkg::counting) begin
      if (!hyd_perf_probe_pkg::window_cycles.exists(bank_name)) begin
        hyd_perf_probe_pkg::window_cycles[bank_name] = 0;
        hyd_perf_probe_pkg::issue_cycles[bank_name]  = 0;
      end
      hyd_perf_probe_pkg::window_cycles[bank_name] += 1;
      if (issue_i) begin
        hyd_perf_probe_pkg::issue_cycles[bank_name] += 1;
      end
    end
  end
endmodule

bind hyd_bank_issue hyd_perf_probe u_perf_probe (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .issue_i(s0_o.valid)
);
