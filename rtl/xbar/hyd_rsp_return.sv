// Response return from the slices to the requester ports
//
// Each port takes one whole read line per cycle. The slices that offer a line to
// the port take turns round robin, and a line that has waited WaitLimit cycles
// goes first. Lines and write acknowledges reach the ports through one register,
// and the ports never push back.
module hyd_rsp_return #(
    parameter hyd_pkg::hyd_cfg_t Cfg = hyd_pkg::HydArrayCfg
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [Cfg.NumSlices-1:0][Cfg.NumReqPorts-1:0] slice_rd_valid_i,
    input hyd_pkg::hyd_rd_line_t [Cfg.NumSlices-1:0][Cfg.NumReqPorts-1:0] slice_rd_line_i,
    output logic [Cfg.NumSlices-1:0][Cfg.NumReqPorts-1:0] slice_rd_ready_o,
    input logic [Cfg.NumSlices-1:0][Cfg.NumReqPorts-1:0] slice_ack_valid_i,
    input hyd_pkg::hyd_wr_ack_t [Cfg.NumSlices-1:0][Cfg.NumReqPorts-1:0] slice_ack_i,
    output logic [Cfg.NumReqPorts-1:0] port_rd_valid_o,
    output hyd_pkg::hyd_rd_line_t [Cfg.NumReqPorts-1:0] port_rd_line_o,
    output logic [Cfg.NumReqPorts-1:0][Cfg.NumSlices-1:0] port_ack_valid_o,
    output hyd_pkg::hyd_wr_ack_t [Cfg.NumReqPorts-1:0][Cfg.NumSlices-1:0] port_ack_o,
    output logic idle_o
);

  import hyd_pkg::*;

  localparam int unsigned NumPorts = Cfg.NumReqPorts;
  localparam int unsigned NumSlices = Cfg.NumSlices;
  localparam int unsigned SliceBits = (NumSlices > 1) ? $clog2(NumSlices) : 1;

  // Because the ports never push back, the rotation alone takes every offered line
  // within NumSlices - 1 cycles and the limit is never reached here. It stays as
  // the backstop that every stage of the response path has.
  localparam int unsigned WaitLimit = NumSlices;

  logic [NumPorts-1:0][NumSlices-1:0] request;
  logic [NumPorts-1:0][NumSlices-1:0] grant;
  logic [NumPorts-1:0][SliceBits-1:0] grant_idx;
  logic [NumPorts-1:0] accepted;
  hyd_rd_line_t [NumPorts-1:0] selected_line;

  logic [NumPorts-1:0] rd_valid_q;
  hyd_rd_line_t [NumPorts-1:0] rd_line_q;
  logic [NumPorts-1:0][NumSlices-1:0] ack_valid_q;
  hyd_wr_ack_t [NumPorts-1:0][NumSlices-1:0] ack_q;

  // Round robin per port
  for (genvar port = 0; port < NumPorts; port++) begin : gen_port
    for (genvar slice = 0; slice < NumSlices; slice++) begin : gen_request
      assign request[port][slice] = slice_rd_valid_i[slice][port];
    end

    hyd_rr_arb #(
        .N       (NumSlices),
        .AgeLimit(WaitLimit)
    ) u_arb (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .req_i        (request[port]),
        .urgent_i     ('0),
        .advance_i    (1'b1),
        .grant_o      (grant[port]),
        .grant_idx_o  (grant_idx[port]),
        .grant_valid_o(accepted[port])
    );

    assign selected_line[port] = slice_rd_line_i[grant_idx[port]][port];
  end

  always_comb begin
    for (int unsigned slice = 0; slice < NumSlices; slice++) begin
      for (int unsigned port = 0; port < NumPorts; port++) begin
        slice_rd_ready_o[slice][port] = grant[port][slice];
      end
    end
  end

  // Line register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= '0;
    end else begin
      rd_valid_q <= accepted;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      if (accepted[port]) begin
        rd_line_q[port] <= selected_line[port];
      end
    end
  end

  assign port_rd_valid_o = rd_valid_q;
  assign port_rd_line_o  = rd_line_q;

  // Acknowledge lanes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_valid_q <= '0;
    end else begin
      for (int unsigned port = 0; port < NumPorts; port++) begin
        for (int unsigned slice = 0; slice < NumSlices; slice++) begin
          ack_valid_q[port][slice] <= slice_ack_valid_i[slice][port];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      for (int unsigned slice = 0; slice < NumSlices; slice++) begin
        if (slice_ack_valid_i[slice][port]) begin
          ack_q[port][slice] <= slice_ack_i[slice][port];
        end
      end
    end
  end

  assign port_ack_valid_o = ack_valid_q;
  assign port_ack_o = ack_q;
  assign idle_o = !(|rd_valid_q) && !(|ack_valid_q);

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  localparam int unsigned MaxWait = NumSlices - 1;
  localparam int unsigned WaitCountWidth = $clog2(MaxWait + 2);

  for (genvar port = 0; port < NumPorts; port++) begin : gen_port_check
    // Expected grant: the first offer in rotation order after the last slice served
    logic [SliceBits-1:0] last_q;
    logic [SliceBits-1:0] expected;
    logic [NumSlices-1:0][WaitCountWidth-1:0] waited_q;

    always_comb begin
      expected = '0;
      for (int step = NumSlices; step >= 1; step--) begin
        if (request[port][(int'(last_q)+step)%NumSlices]) begin
          expected = SliceBits'((int'(last_q) + step) % NumSlices);
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        last_q   <= SliceBits'(NumSlices - 1);
        waited_q <= '0;
      end else begin
        if (accepted[port]) begin
          last_q <= grant_idx[port];
        end
        for (int unsigned slice = 0; slice < NumSlices; slice++) begin
          if (!request[port][slice] || grant[port][slice]) begin
            waited_q[slice] <= '0;
          end else if (waited_q[slice] <= WaitCountWidth'(MaxWait)) begin
            waited_q[slice] <= waited_q[slice] + 1'b1;
          end
        end
      end
    end

    // One line per port and cycle, from a slice that offered one
    assert property ($onehot0(grant[port]) && ((grant[port] & ~request[port]) == '0))
    else $error("hyd_rsp_return: port %0d grant not one of the offers", port);
    assert property (accepted[port] == (|request[port]))
    else $error("hyd_rsp_return: port %0d left an offer untaken", port);

    // Round robin and the wait bound
    assert property (accepted[port] |-> grant_idx[port] == expected)
    else $error("hyd_rsp_return: port %0d served slice %0d out of turn", port, grant_idx[port]);
    for (genvar slice = 0; slice < NumSlices; slice++) begin : gen_slice_check
      assert property (waited_q[slice] <= WaitCountWidth'(MaxWait))
      else $error("hyd_rsp_return: slice %0d waited past the bound on port %0d", slice, port);
    end

    // The whole line reaches the port in the next cycle
    assert property (accepted[port] |=> port_rd_valid_o[port] && port_rd_line_o[port] == $past(
        selected_line[port]
    ))
    else $error("hyd_rsp_return: port %0d line lost or changed in the register", port);
    assert property (!accepted[port] |=> !port_rd_valid_o[port])
    else $error("hyd_rsp_return: port %0d sent a line no slice offered", port);
  end
`endif

endmodule
