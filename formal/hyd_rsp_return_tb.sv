// Random whole lines and acknowledges through the response return properties
module hyd_rsp_return_tb;
  import hyd_pkg::*;

  localparam hyd_cfg_t Cfg = HydReducedCfg;
  localparam int unsigned NumPorts = Cfg.NumReqPorts;
  localparam int unsigned NumSlices = Cfg.NumSlices;
  localparam int unsigned NumPhases = 24;
  localparam int unsigned PhaseCycles = 1000;

  logic clk;
  logic rst_n;
  logic [NumSlices-1:0][NumPorts-1:0] rd_valid;
  hyd_rd_line_t [NumSlices-1:0][NumPorts-1:0] rd_line;
  logic [NumSlices-1:0][NumPorts-1:0] rd_ready;
  logic [NumSlices-1:0][NumPorts-1:0] ack_valid;
  hyd_wr_ack_t [NumSlices-1:0][NumPorts-1:0] ack;

  hyd_rsp_return_prop #(
      .NumReqPorts(NumPorts)
  ) u_prop (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .slice_rd_valid_i (rd_valid),
      .slice_rd_line_i  (rd_line),
      .slice_ack_valid_i(ack_valid),
      .slice_ack_i      (ack),
      .slice_rd_ready_o (rd_ready)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  logic [NumSlices-1:0][NumPorts-1:0] taken_q;

  always @(posedge clk) begin
    taken_q <= rd_valid & rd_ready;
  end

  function automatic hyd_rd_line_t random_line();
    hyd_rd_line_t line;
    line.tag = RobIdxWidth'($urandom);
    line.err = BeatsPerLine'($urandom);
    for (int word = 0; word < LineDataWidth / 32; word++) begin
      line.data[word*32+:32] = $urandom;
    end
    return line;
  endfunction

  // One cycle of slice behaviour: a line not taken stays, otherwise maybe a new one
  int unsigned lines;

  task automatic drive_cycle(int unsigned offer_percent);
    for (int unsigned slice = 0; slice < NumSlices; slice++) begin
      for (int unsigned port = 0; port < NumPorts; port++) begin
        if (!rd_valid[slice][port] || taken_q[slice][port]) begin
          rd_valid[slice][port] = ($urandom % 100) < offer_percent;
          rd_line[slice][port]  = random_line();
          lines += rd_valid[slice][port];
        end
        ack_valid[slice][port] = ($urandom % 100) < offer_percent;
        ack[slice][port] = '{tag: RobIdxWidth'($urandom), err: 1'($urandom)};
      end
    end
    @(negedge clk);
  endtask

  // Stimulus
  initial begin
    rst_n = 1'b0;
    rd_valid = '0;
    rd_line = '0;
    ack_valid = '0;
    ack = '0;
    lines = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Offer rates change by phase, from sparse lines to every slice always busy
    for (int unsigned phase = 0; phase < NumPhases; phase++) begin
      automatic int unsigned offer_percent = (phase % 3 == 0) ? 100 : 5 + ($urandom % 96);
      for (int unsigned cycle = 0; cycle < PhaseCycles; cycle++) begin
        drive_cycle(offer_percent);
      end
    end

    // Drain the lines already offered
    repeat (2 * NumSlices) drive_cycle(0);
    if (rd_valid != '0) begin
      $error("lines still offered after the drain");
    end
    $display("%0d lines offered", lines);
    $display("PASS rsp_return_properties");
    $finish;
  end

endmodule
