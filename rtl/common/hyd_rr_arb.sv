// Round-robin arbiter with an age bound and urgent requests
//
// The rotation starts one past the last consumed grant. Urgent requesters, and
// any requester that has waited AgeLimit cycles, go ahead of the rotation in
// index order, or in rotation order with UrgentInTurn. The grant is
// combinational from the requests, and the rotation and the ages move only
// when advance_i says the grant was used.
module hyd_rr_arb #(
    parameter int unsigned N = 4,
    parameter int unsigned AgeLimit = 16,
    parameter bit UrgentInTurn = 1'b0
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic [        N-1:0] req_i,
    input  logic [        N-1:0] urgent_i,
    input  logic                 advance_i,
    output logic [        N-1:0] grant_o,
    output logic [$clog2(N)-1:0] grant_idx_o,
    output logic                 grant_valid_o
);

  localparam int unsigned IdxWidth = (N > 1) ? $clog2(N) : 1;
  localparam int unsigned AgeWidth = $clog2(AgeLimit + 1);
  localparam logic [AgeWidth-1:0] AgeMax = AgeWidth'(AgeLimit);

  logic [N-1:0] priority_q;  // thermometer: ones from the rotation start upwards
  logic [N-1:0][AgeWidth-1:0] age_q;
  logic [N-1:0] aged;
  logic [N-1:0] urgent_req;
  logic [N-1:0] upper_req;
  logic [N-1:0] grant;
  logic [IdxWidth-1:0] grant_idx;

  // Aged requesters count as urgent
  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      aged[i] = (age_q[i] == AgeMax);
    end
  end

  assign urgent_req = req_i & (urgent_i | aged);
  assign upper_req  = req_i & priority_q;

  // Urgent requesters from the rotation start, when they take turns
  logic [N-1:0] urgent_upper;

  assign urgent_upper = UrgentInTurn ? (urgent_req & priority_q) : '0;

  // Pick one: urgent first, then the rotation, then wrap around
  always_comb begin
    grant = '0;
    grant_idx = '0;
    if (|urgent_upper) begin
      for (int i = N - 1; i >= 0; i--) begin
        if (urgent_upper[i]) begin
          grant = '0;
          grant[i] = 1'b1;
          grant_idx = IdxWidth'(i);
        end
      end
    end else if (|urgent_req) begin
      for (int i = N - 1; i >= 0; i--) begin
        if (urgent_req[i]) begin
          grant = '0;
          grant[i] = 1'b1;
          grant_idx = IdxWidth'(i);
        end
      end
    end else if (|upper_req) begin
      for (int i = N - 1; i >= 0; i--) begin
        if (upper_req[i]) begin
          grant = '0;
          grant[i] = 1'b1;
          grant_idx = IdxWidth'(i);
        end
      end
    end else begin
      for (int i = N - 1; i >= 0; i--) begin
        if (req_i[i]) begin
          grant = '0;
          grant[i] = 1'b1;
          grant_idx = IdxWidth'(i);
        end
      end
    end
  end

  assign grant_o = grant;
  assign grant_valid_o = |req_i;
  if (N > 1) begin : gen_idx
    assign grant_idx_o = grant_idx;
  end else begin : gen_single
    assign grant_idx_o = '0;
  end

  // Rotation start moves past the consumed grant
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      priority_q <= '1;
    end else if (advance_i && grant_valid_o) begin
      for (int unsigned i = 0; i < N; i++) begin
        priority_q[i] <= (i > grant_idx);
      end
    end
  end

  // Waiting time per requester
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q <= '0;
    end else begin
      for (int unsigned i = 0; i < N; i++) begin
        if (!req_i[i] || (advance_i && grant[i])) begin
          age_q[i] <= '0;
        end else if (age_q[i] != AgeMax) begin
          age_q[i] <= age_q[i] + 1'b1;
        end
      end
    end
  end

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  assert property ($onehot0(grant_o))
  else $error("hyd_rr_arb: grant not one-hot");
  assert property (grant_valid_o == (|grant_o))
  else $error("hyd_rr_arb: grant valid mismatch");
  assert property ((grant_o & ~req_i) == '0)
  else $error("hyd_rr_arb: grant without request");

  // Rotation order
  // Between two rotation grants to one requester, every other requester that
  // kept its request up was served. An urgent grant moves the rotation start
  // out of turn, so it restarts the check.
  logic rotation_grant;
  logic urgent_grant;
  logic [N-1:0][N-1:0] passed_q;

  assign rotation_grant = advance_i && grant_valid_o && !(|urgent_req);
  assign urgent_grant   = advance_i && grant_valid_o && (|urgent_req);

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

  for (genvar waiter = 0; waiter < N; waiter++) begin : gen_rotation_check
    for (genvar other = 0; other < N; other++) begin : gen_other
      if (waiter != other) begin : gen_pair
        assert property (!(rotation_grant && grant[other] && req_i[waiter] &&
                           passed_q[waiter][other]))
        else $error("hyd_rr_arb: requester %0d passed twice while %0d waited", other, waiter);
      end
    end
  end
`endif

endmodule
