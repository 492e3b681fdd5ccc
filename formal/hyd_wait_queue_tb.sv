// Random pushes, issues, turn-aways and MSHR states through the wait queue properties
module hyd_wait_queue_tb;
  import hyd_pkg::*;

  localparam int unsigned Ports = HydReducedCfg.NumReqPorts;
  localparam int unsigned RobEntries = HydReducedCfg.RobEntries;
  localparam int unsigned NumMshrs = HydReducedCfg.NumMshrs;
  localparam int unsigned IssueBound = 3;
  localparam int unsigned NumPhases = 40;
  localparam int unsigned PhaseCycles = 1000;

  logic clk;
  logic rst_n;
  logic push;
  logic [PortIdWidth-1:0] push_port;
  logic [RobIdxWidth-1:0] push_tag;
  logic push_wait_any;
  logic [MshrIdxWidth-1:0] push_wait_idx;
  logic turn_away;
  logic [NumMshrs-1:0] mshr_full;
  logic reserved;
  logic issue;
  logic head_ready;
  logic settle;
  logic fresh;

  hyd_wait_queue_prop #(
      .Ports     (Ports),
      .RobEntries(RobEntries),
      .IssueBound(IssueBound)
  ) u_prop (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .push_i         (push),
      .push_port_i    (push_port),
      .push_tag_i     (push_tag),
      .push_wait_any_i(push_wait_any),
      .push_wait_idx_i(push_wait_idx),
      .turn_away_i    (turn_away),
      .mshr_full_i    (mshr_full),
      .reserved_i     (reserved),
      .issue_i        (issue),
      .head_ready_o   (head_ready),
      .settle_o       (settle),
      .fresh_o        (fresh)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Stimulus. S1 pushes a new read or requeues the head it settles, never
  // both. The issue stage takes an eligible head before the bound runs out.
  int unsigned reads;
  int unsigned issues;
  int unsigned push_percent;
  int unsigned issue_percent;
  int unsigned full_percent;

  initial begin
    rst_n = 1'b0;
    push = 1'b0;
    push_port = '0;
    push_tag = '0;
    push_wait_any = 1'b0;
    push_wait_idx = '0;
    turn_away = 1'b0;
    mshr_full = '0;
    reserved = 1'b0;
    issue = 1'b0;
    reads = 0;
    issues = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned phase = 0; phase < NumPhases; phase++) begin
      push_percent  = 5 + ($urandom % 96);
      issue_percent = 5 + ($urandom % 96);
      full_percent  = $urandom % 100;
      for (int unsigned cycle = 0; cycle < PhaseCycles; cycle++) begin
        for (int unsigned mshr = 0; mshr < NumMshrs; mshr++) begin
          if (($urandom % 8) == 0) begin
            mshr_full[mshr] = ($urandom % 100) < full_percent;
          end
        end
        reserved = ($urandom % 4) != 0;
        turn_away = settle && ($urandom % 3) == 0;
        push_port = PortIdWidth'($urandom % Ports);
        push_tag = RobIdxWidth'($urandom % RobEntries);
        push_wait_any = 1'($urandom);
        push_wait_idx = MshrIdxWidth'($urandom % NumMshrs);
        #0;
        push = !turn_away && ($urandom % 100) < push_percent;
        #0;
        push = push && fresh;
        #0;
        issue = u_prop.eligible && !u_prop.inflight_q &&
            (($urandom % 100) < issue_percent || u_prop.ready_wait_q == IssueBound - 1);
        reads += push;
        issues += issue;
        @(negedge clk);
      end
    end

    // Drain
    push = 1'b0;
    turn_away = 1'b0;
    mshr_full = '0;
    reserved = 1'b1;
    for (int unsigned cycle = 0; cycle < 8 * Ports * RobEntries; cycle++) begin
      #0;
      issue = u_prop.eligible && !u_prop.inflight_q;
      issues += issue;
      @(negedge clk);
    end
    if (u_prop.count_q != 0) begin
      $error("%0d reads left in the wait queue after the drain", u_prop.count_q);
    end
    $display("%0d reads, %0d issues", reads, issues);
    $display("PASS wait_queue_properties");
    $finish;
  end

endmodule
