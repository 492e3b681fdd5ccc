// Random requests and credit returns through the crossbar properties
module hyd_xbar_tb;
  import hyd_pkg::*;

  localparam hyd_cfg_t Cfg = HydReducedCfg;
  localparam int unsigned NumPorts = Cfg.NumReqPorts;
  localparam int unsigned NumSlices = Cfg.NumSlices;
  localparam int unsigned NumPhases = 24;
  localparam int unsigned PhaseCycles = 1000;

  logic clk;
  logic rst_n;
  logic [NumPorts-1:0] port_req_valid;
  hyd_line_req_t [NumPorts-1:0] port_req;
  logic [NumSlices-1:0][NumPorts-1:0][BanksPerSlice-1:0][NumReqKinds-1:0] slice_credit;
  logic [NumPorts-1:0][NumSlices-1:0][BanksPerSlice-1:0][NumReqKinds-1:0] port_credit;
  logic [NumPorts-1:0][NumSlices-1:0][BanksPerSlice-1:0][NumReqKinds-1:0] can_send;
  logic [NumSlices-1:0][NumPorts-1:0][BanksPerSlice-1:0][NumReqKinds-1:0] can_return;

  hyd_xbar_prop #(
      .Cfg(Cfg)
  ) u_prop (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .port_req_valid_i(port_req_valid),
      .port_req_i      (port_req),
      .slice_credit_i  (slice_credit),
      .port_credit_o   (port_credit),
      .can_send_o      (can_send),
      .can_return_o    (can_return)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  function automatic hyd_line_req_t random_request();
    hyd_line_req_t request;
    request = '0;
    request.write = 1'($urandom);
    request.line = LineAddrWidth'({$urandom, $urandom});
    request.port = PortIdWidth'($urandom);
    request.tag = RobIdxWidth'($urandom);
    request.part = PartIdWidth'($urandom);
    request.mask = {$urandom, $urandom};
    for (int word = 0; word < LineDataWidth / 32; word++) begin
      request.data[word*32+:32] = $urandom;
    end
    return request;
  endfunction

  // Stimulus
  int unsigned   send_percent;
  int unsigned   return_percent;
  int unsigned   sent;
  int unsigned   returned;
  hyd_line_req_t request;

  initial begin
    rst_n = 1'b0;
    port_req_valid = '0;
    port_req = '0;
    slice_credit = '0;
    sent = 0;
    returned = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Each phase pairs a send rate with a return rate, so credits run out in some
    for (int unsigned phase = 0; phase < NumPhases; phase++) begin
      send_percent = 20 + ($urandom % 81);
      case (phase % 4)
        0: return_percent = 0;
        1: return_percent = 10;
        2: return_percent = 50;
        default: return_percent = 95;
      endcase
      for (int unsigned cycle = 0; cycle < PhaseCycles; cycle++) begin
        for (int unsigned port = 0; port < NumPorts; port++) begin
          request = random_request();
          port_req[port] = request;
          port_req_valid[port] = ($urandom % 100) < send_percent &&
              can_send[port][line_slice(Cfg, request.line)][
              line_set(Cfg, request.line)%BanksPerSlice][request.write];
          sent += port_req_valid[port];
        end
        for (int unsigned slice = 0; slice < NumSlices; slice++) begin
          for (int unsigned port = 0; port < NumPorts; port++) begin
            for (int unsigned bank = 0; bank < BanksPerSlice; bank++) begin
              for (int unsigned kind = 0; kind < NumReqKinds; kind++) begin
                slice_credit[slice][port][bank][kind] = can_return[slice][port][bank][kind] &&
                    ($urandom % 100) < return_percent;
                returned += slice_credit[slice][port][bank][kind];
              end
            end
          end
        end
        @(negedge clk);
      end
    end

    port_req_valid = '0;
    slice_credit   = '0;
    repeat (4) @(negedge clk);
    $display("sent %0d requests, returned %0d credits", sent, returned);
    $display("PASS xbar_properties");
    $finish;
  end

endmodule
