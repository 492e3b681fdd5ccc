// Crossbar and response-return testbench: random requests, credits, read lines and acknowledges
module xbar_tb;

  import hyd_pkg::*;
  import xbar_tb_pkg::*;

`ifdef XBAR_TB_EDGE
  localparam hyd_cfg_t Cfg = HydEdgeCfg;
`else
  localparam hyd_cfg_t Cfg = HydArrayCfg;
`endif
  localparam int unsigned NumPorts = Cfg.NumReqPorts;
  localparam int unsigned NumSlices = Cfg.NumSlices;
  localparam int unsigned PhaseCycles = 2000;
  localparam int unsigned NumPhases = 6;
  // Round robin, and the ports never push back
  localparam int unsigned MaxReturnWait = NumSlices - 1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic [NumPorts-1:0] port_req_valid;
  hyd_line_req_t [NumPorts-1:0] port_req;
  logic [NumPorts-1:0][NumSlices-1:0][BanksPerSlice-1:0][NumReqKinds-1:0] port_credit;
  logic [NumSlices-1:0][NumPorts-1:0] slice_req_valid;
  hyd_line_req_t [NumSlices-1:0][NumPorts-1:0] slice_req;
  logic [NumSlices-1:0][NumPorts-1:0][BanksPerSlice-1:0][NumReqKinds-1:0] slice_credit;
  logic xbar_idle;

  logic [NumSlices-1:0][NumPorts-1:0] slice_rd_valid;
  hyd_rd_line_t [NumSlices-1:0][NumPorts-1:0] slice_rd_line;
  logic [NumSlices-1:0][NumPorts-1:0] slice_rd_ready;
  logic [NumSlices-1:0][NumPorts-1:0] slice_ack_valid;
  hyd_wr_ack_t [NumSlices-1:0][NumPorts-1:0] slice_ack;
  logic [NumPorts-1:0] port_rd_valid;
  hyd_rd_line_t [NumPorts-1:0] port_rd_line;
  logic [NumPorts-1:0][NumSlices-1:0] port_ack_valid;
  hyd_wr_ack_t [NumPorts-1:0][NumSlices-1:0] port_ack;
  logic return_idle;

  always #5 clk = ~clk;

  hyd_xbar #(
      .Cfg(Cfg)
  ) u_xbar (
      .clk_i(clk),
      .rst_ni(rst_n),
      .port_req_valid_i(port_req_valid),
      .port_req_i(port_req),
      .port_credit_o(port_credit),
      .slice_req_valid_o(slice_req_valid),
      .slice_req_o(slice_req),
      .slice_credit_i(slice_credit),
      .idle_o(xbar_idle)
  );

  hyd_rsp_return #(
      .Cfg(Cfg)
  ) u_return (
      .clk_i(clk),
      .rst_ni(rst_n),
      .slice_rd_valid_i(slice_rd_valid),
      .slice_rd_line_i(slice_rd_line),
      .slice_rd_ready_o(slice_rd_ready),
      .slice_ack_valid_i(slice_ack_valid),
      .slice_ack_i(slice_ack),
      .port_rd_valid_o(port_rd_valid),
      .port_rd_line_o(port_rd_line),
      .port_ack_valid_o(port_ack_valid),
      .port_ack_o(port_ack),
      .idle_o(return_idle)
  );

  request_model requests;
  return_model returns;
  int cycle;
  int passed;
  int failed;

  task automatic step(bit enable);
    logic [MaxSlices-1:0][MaxReqPorts-1:0][BanksPerSlice-1:0][NumReqKinds-1:0] credit;
    logic [MaxSlices-1:0][MaxReqPorts-1:0] valid;
    hyd_rd_line_t [MaxSlices-1:0][MaxReqPorts-1:0] line;
    logic [MaxSlices-1:0][MaxReqPorts-1:0] ack_valid;
    hyd_wr_ack_t [MaxSlices-1:0][MaxReqPorts-1:0] ack;
    @(negedge clk);
    cycle++;

    // Ports send requests
    for (int p = 0; p < NumPorts; p++) begin
      hyd_line_req_t request;
      port_req_valid[p] = enable && requests.next_request(p, request);
      port_req[p] = request;
    end

    // Slices free buffer entries, offer read lines and acknowledges
    requests.free_entries(credit);
    returns.generate_traffic(enable);
    returns.drive(valid, line);
    returns.drive_acks(enable, ack_valid, ack);
    for (int s = 0; s < NumSlices; s++) begin
      for (int p = 0; p < NumPorts; p++) begin
        slice_credit[s][p] = credit[s][p];
        slice_rd_valid[s][p] = valid[s][p];
        slice_rd_line[s][p] = line[s][p];
        slice_ack_valid[s][p] = ack_valid[s][p];
        slice_ack[s][p] = ack[s][p];
      end
    end
    #1;

    // Registered outputs of the crossbar and the return path
    for (int s = 0; s < NumSlices; s++) begin
      for (int p = 0; p < NumPorts; p++) begin
        if (slice_req_valid[s][p]) requests.on_arrive(s, p, slice_req[s][p], cycle);
      end
    end
    for (int p = 0; p < NumPorts; p++) begin
      for (int s = 0; s < NumSlices; s++) begin
        for (int b = 0; b < BanksPerSlice; b++) begin
          for (int k = 0; k < NumReqKinds; k++) begin
            if (port_credit[p][s][b][k]) requests.on_credit(p, s, b, k);
          end
        end
        if (port_ack_valid[p][s]) returns.check_ack(p, s, port_ack[p][s]);
      end
      if (port_rd_valid[p]) returns.check_line(p, port_rd_line[p]);
      else returns.check_no_line(p);
    end

    // Handshakes of this cycle
    begin
      logic [MaxSlices-1:0][MaxReqPorts-1:0] ready;
      ready = '0;
      for (int s = 0; s < NumSlices; s++) begin
        for (int p = 0; p < NumPorts; p++) ready[s][p] = slice_rd_ready[s][p];
      end
      returns.check_order(valid, ready);
    end
    for (int p = 0; p < NumPorts; p++) begin
      if (port_req_valid[p]) requests.on_send(p, port_req[p], cycle);
    end
    for (int s = 0; s < NumSlices; s++) begin
      for (int p = 0; p < NumPorts; p++) begin
        returns.on_ready(s, p, slice_rd_ready[s][p], slice_rd_valid[s][p]);
      end
    end
  endtask

  initial begin
    int seed;
    int errors_before;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    requests = new(NumPorts, NumSlices, Cfg.ReqBufDepth);
    returns = new(NumPorts, NumSlices);
    port_req_valid = '0;
    port_req = '0;
    slice_credit = '0;
    slice_rd_valid = '0;
    slice_rd_line = '0;
    slice_ack_valid = '0;
    slice_ack = '0;
    cycle = 0;
    passed = 0;
    failed = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int phase = 0; phase < NumPhases; phase++) begin
      int settle;
      errors_before = requests.errors + returns.errors;
      requests.send_percent = $urandom_range(20, 100);
      requests.accept_percent = $urandom_range(10, 100);
      returns.line_percent = $urandom_range(10, 60);
      returns.ack_percent = $urandom_range(10, 100);
      // Last phase: every slice offers a line to every port in every cycle
      if (phase == NumPhases - 1) returns.line_percent = 100;
      repeat (PhaseCycles) step(1'b1);
      settle = 0;
      while (!(requests.settled() && returns.settled() && xbar_idle && return_idle) && settle < 1000)
      begin
        step(1'b0);
        settle++;
      end
      if (!requests.settled() || !returns.settled() || !xbar_idle || !return_idle) begin
        requests.fail($sformatf("phase %0d did not drain", phase));
      end
      if (requests.errors + returns.errors == errors_before) passed++;
      else failed++;
    end

    $display("MEASURE requests %0d", requests.received);
    $display("MEASURE read_lines %0d", returns.lines);
    $display("MEASURE acknowledges %0d", returns.acks);
    $display("MEASURE max_return_wait %0d cycles", returns.max_wait);
    $display("MEASURE order_checks %0d", returns.order_checks);
    if (returns.order_checks < 1000) begin
      returns.fail("too few lines started against others");
      failed++;
    end
    // The full-load phase reaches the bound, so a shorter worst wait is a fault too
    if (returns.max_wait != MaxReturnWait) begin
      returns.fail($sformatf(
                   "worst wait of a slice for its port %0d cycles, expected %0d",
                   returns.max_wait,
                   MaxReturnWait
                   ));
      failed++;
    end
    if (requests.received != requests.sent || requests.received < 1000 || returns.lines < 1000) begin
      requests.fail("traffic lost or too little traffic");
      failed++;
    end
    if (requests.errors + returns.errors != 0)
      $error("xbar_tb: %0d errors", requests.errors + returns.errors);
    $display("xbar_tb slices %0d ports %0d: %0d passed, %0d failed", NumSlices, NumPorts, passed,
             failed);
    $finish;
  end

  initial begin
    #10_000_000;
    $error("xbar_tb: watchdog");
    $finish;
  end

endmodule
