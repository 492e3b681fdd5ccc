// Grant rules and rotation order of the round-robin arbiter
module hyd_rr_arb_prop #(
    parameter int unsigned N = 4,
    parameter int unsigned AgeLimit = 3,
    parameter bit UrgentInTurn = 1'b0
) (
    input logic         clk_i,
    input logic         rst_ni,
    input logic [N-1:0] req_i,
    input logic [N-1:0] urgent_i,
    input logic         advance_i
);

  localparam int unsigned IdxWidth = (N > 1) ? $clog2(N) : 1;
  localparam int unsigned AgeWidth = $clog2(AgeLimit + 1);

  logic [N-1:0] grant;
  logic [IdxWidth-1:0] grant_idx;
  logic grant_valid;

  hyd_rr_arb #(
      .N           (N),
      .AgeLimit    (AgeLimit),
      .UrgentInTurn(UrgentInTurn)
  ) u_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (req_i),
      .urgent_i     (urgent_i),
      .advance_i    (advance_i),
      .grant_o      (grant),
      .grant_idx_o  (grant_idx),
      .grant_valid_o(grant_valid)
  );

  // Waiting time, from the handshakes alone
  logic [N-1:0][AgeWidth-1:0] waited_q;
  logic [N-1:0] urgent;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waited_q <= '0;
    end else begin
      for (int unsigned i = 0; i < N; i++) begin
        if (!req_i[i] || (advance_i && grant[i])) begin
          waited_q[i] <= '0;
        end else if (waited_q[i] != AgeWidth'(AgeLimit)) begin
          waited_q[i] <= waited_q[i] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      urgent[i] = req_i[i] && (urgent_i[i] || waited_q[i] == AgeWidth'(AgeLimit));
    end
  end

  // Rotation start, one past the last consumed grant
  logic [N-1:0] start_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q <= '1;
    end else if (advance_i && grant_valid) begin
      for (int unsigned i = 0; i < N; i++) begin
        start_q[i] <= (i > grant_idx);
      end
    end
  end

  // Urgent requester due: the lowest, or the first from the rotation start
  // when urgent requesters take turns
  logic [N-1:0] first_urgent;
  logic [N-1:0] urgent_upper;

  assign urgent_upper = UrgentInTurn ? (urgent & start_q) : '0;

  always_comb begin
    first_urgent = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (urgent_upper != '0 ? urgent_upper[i] : urgent[i]) begin
        first_urgent = '0;
        first_urgent[i] = 1'b1;
      end
    end
  end

  // Requesters passed by a rotation grant while they waited
  logic rotation_grant;
  logic urgent_grant;
  logic [N-1:0][N-1:0] passed_q;

  assign rotation_grant = advance_i && grant_valid && !(|urgent);
  assign urgent_grant   = advance_i && grant_valid && (|urgent);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passed_q <= '0;
    end else begin
      for (int unsigned waiter = 0; waiter < N; waiter++) begin
        for (int unsigned other = 0; other < N; other++) begin
          if (!req_i[waiter] || (advance_i && grant[waiter]) || urgent_grant) begin
            passed_q[waiter][other] <= 1'b0;
          end else if (rotation_grant && grant[other]) begin
            passed_q[waiter][other] <= 1'b1;
          end
        end
      end
    end
  end

  // Checked conditions
  logic one_grant_ok;
  logic valid_ok;
  logic index_ok;
  logic urgent_ok;
  logic rotation_ok;

  assign one_grant_ok = ((grant & (grant - 1'b1)) == '0) && ((grant & ~req_i) == '0);
  assign valid_ok = grant_valid == (|req_i) && (|grant) == grant_valid;
  assign index_ok = !grant_valid || grant[grant_idx];
  assign urgent_ok = !(|urgent) || grant == first_urgent;

  always_comb begin
    rotation_ok = 1'b1;
    for (int unsigned waiter = 0; waiter < N; waiter++) begin
      for (int unsigned other = 0; other < N; other++) begin
        if (waiter != other && rotation_grant && grant[other] && req_i[waiter] &&
            passed_q[waiter][other]) begin
          rotation_ok = 1'b0;
        end
      end
    end
  end

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  // The proof reads immediate assertions only
  always_comb begin
    assume (rst_ni == !init_q);
    if (rst_ni) begin
      assert (one_grant_ok);
      assert (valid_ok);
      assert (index_ok);
      assert (urgent_ok);
      assert (rotation_ok);
    end
  end
`else
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  assert property (one_grant_ok)
  else $error("grant %b for requests %b", grant, req_i);
  assert property (valid_ok)
  else $error("grant valid %b for requests %b", grant_valid, req_i);
  assert property (index_ok)
  else $error("grant index %0d does not match grant %b", grant_idx, grant);
  assert property (urgent_ok)
  else $error("grant %b, urgent requester due %b", grant, first_urgent);
  assert property (rotation_ok)
  else $error("grant %b passes a requester twice", grant);
`endif

endmodule
