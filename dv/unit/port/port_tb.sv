// Unit testbench of the requester port
module port_tb;
  import hyd_pkg::*;
  import port_tb_pkg::*;

  logic clk;

  initial clk = 1'b0;
  always #1ns clk = ~clk;

  port_if #(.NumSlices(NumSlices)) u_if (.clk_i(clk));

  hyd_port #(
      .Cfg(Cfg),
      .PortId(TestPort)
  ) u_dut (
      .clk_i(clk),
      .rst_ni(u_if.rst_ni),
      .axi_req_i(u_if.axi_req),
      .axi_rsp_o(u_if.axi_rsp),
      .reg_cfg_i(u_if.reg_cfg),
      .accept_i(u_if.accept),
      .line_req_valid_o(u_if.line_req_valid),
      .line_req_o(u_if.line_req),
      .credit_i(u_if.credit),
      .rd_line_valid_i(u_if.rd_line_valid),
      .rd_line_i(u_if.rd_line),
      .ack_valid_i(u_if.ack_valid),
      .ack_i(u_if.ack),
      .idle_o(u_if.idle)
  );

  initial begin
    port_env env;
    env = new(u_if);
    env.run();
    $display("port_tb: %0d line requests, %0d R beats, %0d B checked, reorder peak %0d",
             env.checked_line_reqs, env.checked_r_beats, env.checked_b, env.read_pieces_peak);
    $display("port_tb: window write B at most %0d cycles after WLAST", env.worst_window_b);
    if (env.errors == 0 && env.checked_r_beats > 0 && env.checked_b > 0) begin
      $display("1 passed, 0 failed");
    end else begin
      $error("port_tb: %0d errors", env.errors);
      $display("0 passed, 1 failed");
    end
    $finish;
  end

  // Give up well before a run gets long
  initial begin
    #2ms;
    $error("port_tb: time limit");
    $display("0 passed, 1 failed");
    $finish;
  end
endmodule
