// Random requests through the arbiter properties at four and five requesters, and at
// five with urgent requesters in rotation order
module hyd_rr_arb_tb;

  localparam int unsigned NumPhases = 40;
  localparam int unsigned PhaseCycles = 500;

  logic clk;
  logic rst_n;
  logic [3:0] req_four;
  logic [3:0] urgent_four;
  logic advance_four;
  logic [4:0] req_five;
  logic [4:0] urgent_five;
  logic advance_five;

  hyd_rr_arb_prop #(
      .N       (4),
      .AgeLimit(3)
  ) u_four (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .req_i    (req_four),
      .urgent_i (urgent_four),
      .advance_i(advance_four)
  );

  hyd_rr_arb_prop #(
      .N       (5),
      .AgeLimit(16)
  ) u_five (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .req_i    (req_five),
      .urgent_i (urgent_five),
      .advance_i(advance_five)
  );

  // Urgent requesters in rotation order, on the five-requester stimulus
  hyd_rr_arb_prop #(
      .N           (5),
      .AgeLimit    (4),
      .UrgentInTurn(1'b1)
  ) u_turn (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .req_i    (req_five),
      .urgent_i (urgent_five),
      .advance_i(advance_five)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Stimulus
  int unsigned req_percent;
  int unsigned urgent_percent;
  int unsigned advance_percent;

  initial begin
    rst_n = 1'b0;
    req_four = '0;
    urgent_four = '0;
    advance_four = 1'b0;
    req_five = '0;
    urgent_five = '0;
    advance_five = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Request, urgency and advance rates change by phase
    for (int unsigned phase = 0; phase < NumPhases; phase++) begin
      req_percent = 20 + ($urandom % 81);
      urgent_percent = (phase % 4 == 0) ? 10 : 0;
      advance_percent = 30 + ($urandom % 71);
      for (int unsigned cycle = 0; cycle < PhaseCycles; cycle++) begin
        for (int unsigned i = 0; i < 5; i++) begin
          if (i < 4) begin
            req_four[i] = ($urandom % 100) < req_percent;
            urgent_four[i] = ($urandom % 100) < urgent_percent;
          end
          req_five[i] = ($urandom % 100) < req_percent;
          urgent_five[i] = ($urandom % 100) < urgent_percent;
        end
        advance_four = ($urandom % 100) < advance_percent;
        advance_five = ($urandom % 100) < advance_percent;
        @(negedge clk);
      end
    end

    $display("PASS rr_arb_properties");
    $finish;
  end

endmodule
