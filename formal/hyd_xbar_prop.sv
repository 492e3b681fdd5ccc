// Crossbar delivery and credit properties
module hyd_xbar_prop #(
    parameter hyd_pkg::hyd_cfg_t Cfg = hyd_pkg::HydReducedCfg
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [Cfg.NumReqPorts-1:0] port_req_valid_i,
    input hyd_pkg::hyd_line_req_t [Cfg.NumReqPorts-1:0] port_req_i,
    input logic [Cfg.NumSlices-1:0][Cfg.NumReqPorts-1:0][hyd_pkg::BanksPerSlice-1:0][hyd_pkg::NumReqKinds-1:0] slice_credit_i,
    output logic [Cfg.NumReqPorts-1:0][Cfg.NumSlices-1:0][hyd_pkg::BanksPerSlice-1:0][hyd_pkg::NumReqKinds-1:0] port_credit_o,
    output logic [Cfg.NumReqPorts-1:0][Cfg.NumSlices-1:0][hyd_pkg::BanksPerSlice-1:0][hyd_pkg::NumReqKinds-1:0] can_send_o,
    output logic [Cfg.NumSlices-1:0][Cfg.NumReqPorts-1:0][hyd_pkg::BanksPerSlice-1:0][hyd_pkg::NumReqKinds-1:0] can_return_o
);
  import hyd_pkg::*;

  localparam int unsigned NumPorts = Cfg.NumReqPorts;
  localparam int unsigned NumSlices = Cfg.NumSlices;
  localparam int unsigned Depth = Cfg.ReqBufDepth;
  // One spare bit, so a count below zero wraps to a value above the depth
  localparam int unsigned CountWidth = $clog2(Depth + 1) + 1;

  typedef logic [CountWidth-1:0] count_t;

  logic [NumSlices-1:0][NumPorts-1:0] slice_req_valid;
  hyd_line_req_t [NumSlices-1:0][NumPorts-1:0] slice_req;
  logic idle;

  hyd_xbar #(
      .Cfg(Cfg)
  ) u_xbar (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .port_req_valid_i (port_req_valid_i),
      .port_req_i       (port_req_i),
      .port_credit_o    (port_credit_o),
      .slice_req_valid_o(slice_req_valid),
      .slice_req_o      (slice_req),
      .slice_credit_i   (slice_credit_i),
      .idle_o           (idle)
  );

  // Target of a line, from the set and slice fields
  function automatic int unsigned target_slice(logic [LineAddrWidth-1:0] line);
    return line_slice(Cfg, line);
  endfunction

  function automatic int unsigned target_bank(logic [LineAddrWidth-1:0] line);
    return line_set(Cfg, line) % BanksPerSlice;
  endfunction

  // Decoded sends and arrivals
  logic [NumPorts-1:0][NumSlices-1:0][BanksPerSlice-1:0][NumReqKinds-1:0] send;
  logic [NumPorts-1:0][NumSlices-1:0][BanksPerSlice-1:0][NumReqKinds-1:0] arrive;
  logic [NumPorts-1:0][NumSlices-1:0] valid_by_port;

  always_comb begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      for (int unsigned slice = 0; slice < NumSlices; slice++) begin
        valid_by_port[port][slice] = slice_req_valid[slice][port];
        for (int unsigned bank = 0; bank < BanksPerSlice; bank++) begin
          for (int unsigned kind = 0; kind < NumReqKinds; kind++) begin
            send[port][slice][bank][kind] = port_req_valid_i[port] &&
                target_slice(port_req_i[port].line) == slice &&
                target_bank(port_req_i[port].line) == bank && port_req_i[port].write == kind[0];
            arrive[port][slice][bank][kind] = slice_req_valid[slice][port] && target_bank(
                slice_req[slice][port].line) == bank && slice_req[slice][port].write == kind[0];
          end
        end
      end
    end
  end

  // Port credit counters and slice buffer occupancy
  count_t [ NumPorts-1:0][NumSlices-1:0][BanksPerSlice-1:0][NumReqKinds-1:0] credits_q;
  count_t [NumSlices-1:0][ NumPorts-1:0][BanksPerSlice-1:0][NumReqKinds-1:0] held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_q <= '0;
      held_q <= '0;
      for (int unsigned port = 0; port < NumPorts; port++) begin
        for (int unsigned slice = 0; slice < NumSlices; slice++) begin
          for (int unsigned bank = 0; bank < BanksPerSlice; bank++) begin
            for (int unsigned kind = 0; kind < NumReqKinds; kind++) begin
              credits_q[port][slice][bank][kind] <= count_t'(Depth);
            end
          end
        end
      end
    end else begin
      for (int unsigned port = 0; port < NumPorts; port++) begin
        for (int unsigned slice = 0; slice < NumSlices; slice++) begin
          for (int unsigned bank = 0; bank < BanksPerSlice; bank++) begin
            for (int unsigned kind = 0; kind < NumReqKinds; kind++) begin
              credits_q[port][slice][bank][kind] <= credits_q[port][slice][bank][kind]
                  - count_t'(send[port][slice][bank][kind])
                  + count_t'(port_credit_o[port][slice][bank][kind]);
              held_q[slice][port][bank][kind] <= held_q[slice][port][bank][kind]
                  + count_t'(arrive[port][slice][bank][kind])
                  - count_t'(slice_credit_i[slice][port][bank][kind]);
            end
          end
        end
      end
    end
  end

  always_comb begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      for (int unsigned slice = 0; slice < NumSlices; slice++) begin
        for (int unsigned bank = 0; bank < BanksPerSlice; bank++) begin
          for (int unsigned kind = 0; kind < NumReqKinds; kind++) begin
            can_send_o[port][slice][bank][kind]   = credits_q[port][slice][bank][kind] != '0;
            can_return_o[slice][port][bank][kind] = held_q[slice][port][bank][kind] != '0;
          end
        end
      end
    end
  end

  // Expected arrivals, one cycle after the send
  logic [NumSlices-1:0][NumPorts-1:0] expect_valid_q;
  hyd_line_req_t [NumPorts-1:0] expect_req_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_valid_q <= '0;
    end else begin
      for (int unsigned slice = 0; slice < NumSlices; slice++) begin
        for (int unsigned port = 0; port < NumPorts; port++) begin
          expect_valid_q[slice][port] <= port_req_valid_i[port] &&
              target_slice(port_req_i[port].line) == slice;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      if (port_req_valid_i[port]) begin
        expect_req_q[port] <= port_req_i[port];
      end
    end
  end

  // Checked conditions
  logic [NumSlices-1:0][NumPorts-1:0] delivered_ok;
  logic [NumPorts-1:0][NumSlices-1:0][BanksPerSlice-1:0][NumReqKinds-1:0] credits_ok;
  logic [NumPorts-1:0][NumSlices-1:0][BanksPerSlice-1:0][NumReqKinds-1:0] held_ok;
  logic [NumPorts-1:0][NumSlices-1:0][BanksPerSlice-1:0][NumReqKinds-1:0] conserved;

  always_comb begin
    for (int unsigned slice = 0; slice < NumSlices; slice++) begin
      for (int unsigned port = 0; port < NumPorts; port++) begin
        delivered_ok[slice][port] = slice_req_valid[slice][port] == expect_valid_q[slice][port] &&
            (!expect_valid_q[slice][port] || slice_req[slice][port] == expect_req_q[port]);
      end
    end
    for (int unsigned port = 0; port < NumPorts; port++) begin
      for (int unsigned slice = 0; slice < NumSlices; slice++) begin
        for (int unsigned bank = 0; bank < BanksPerSlice; bank++) begin
          for (int unsigned kind = 0; kind < NumReqKinds; kind++) begin
            credits_ok[port][slice][bank][kind] = credits_q[port][slice][bank][kind] <=
                count_t'(Depth);
            held_ok[port][slice][bank][kind] = held_q[slice][port][bank][kind] <= count_t'(Depth);
            conserved[port][slice][bank][kind] = credits_q[port][slice][bank][kind]
                + count_t'(arrive[port][slice][bank][kind]) + held_q[slice][port][bank][kind]
                + count_t'(port_credit_o[port][slice][bank][kind]) == count_t'(Depth);
          end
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
      for (int unsigned port = 0; port < NumPorts; port++) begin
        for (int unsigned slice = 0; slice < NumSlices; slice++) begin
          for (int unsigned bank = 0; bank < BanksPerSlice; bank++) begin
            for (int unsigned kind = 0; kind < NumReqKinds; kind++) begin
              assume (!send[port][slice][bank][kind] || can_send_o[port][slice][bank][kind]);
              assume (!slice_credit_i[slice][port][bank][kind] ||
                      can_return_o[slice][port][bank][kind]);
              assert (credits_ok[port][slice][bank][kind]);
              assert (held_ok[port][slice][bank][kind]);
              assert (conserved[port][slice][bank][kind]);
            end
          end
          assert (delivered_ok[slice][port]);
        end
      end
    end
  end
`else
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  for (genvar port = 0; port < NumPorts; port++) begin : gen_port
    for (genvar slice = 0; slice < NumSlices; slice++) begin : gen_slice
      assert property (port_req_valid_i[port] && target_slice(
          port_req_i[port].line
      ) == slice |=> slice_req_valid[slice][port] && slice_req[slice][port] == $past(
          port_req_i[port]
      ))
      else $error("request of port %0d did not reach slice %0d", port, slice);
      assert property (!(port_req_valid_i[port] && target_slice(
          port_req_i[port].line
      ) == slice) |=> !slice_req_valid[slice][port])
      else $error("slice %0d saw a request port %0d did not send it", slice, port);

      for (genvar bank = 0; bank < BanksPerSlice; bank++) begin : gen_bank
        for (genvar kind = 0; kind < NumReqKinds; kind++) begin : gen_kind
          assume property (send[port][slice][bank][kind] |-> can_send_o[port][slice][bank][kind])
          else $error("port %0d sent to slice %0d bank %0d without a credit", port, slice, bank);
          assume property (slice_credit_i[slice][port][bank][kind] |->
                           can_return_o[slice][port][bank][kind])
          else $error("slice %0d returned a credit it does not hold", slice);
          assert property (credits_ok[port][slice][bank][kind])
          else $error("port %0d credits for slice %0d bank %0d out of range", port, slice, bank);
          assert property (held_ok[port][slice][bank][kind])
          else $error("slice %0d bank %0d buffer of port %0d overflowed", slice, bank, port);
          assert property (conserved[port][slice][bank][kind])
          else $error("port %0d credits for slice %0d bank %0d not conserved", port, slice, bank);
        end
      end
    end
    assert property (port_req_valid_i[port] |=> $onehot(valid_by_port[port]))
    else $error("request of port %0d reached other than one slice", port);
  end
`endif

endmodule
