// Response return from the slices to the requester ports
//
// Each port takes one read beat per cycle. An age-bounded round robin picks
// the slice, and the grant stays with that slice until the beat marked last,
// so both beats of a line leave back to back. Beats and write acknowledges
// reach the ports through one register, and the ports never push back.
module hyd_rsp_return #(
    parameter hyd_pkg::hyd_cfg_t Cfg = hyd_pkg::HydArrayCfg
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [Cfg.NumSlices-1:0][Cfg.NumReqPorts-1:0] slice_rd_valid_i,
    input hyd_pkg::hyd_rd_beat_t [Cfg.NumSlices-1:0][Cfg.NumReqPorts-1:0] slice_rd_beat_i,
    output logic [Cfg.NumSlices-1:0][Cfg.NumReqPorts-1:0] slice_rd_ready_o,
    input logic [Cfg.NumSlices-1:0][Cfg.NumReqPorts-1:0] slice_ack_valid_i,
    input hyd_pkg::hyd_wr_ack_t [Cfg.NumSlices-1:0][Cfg.NumReqPorts-1:0] slice_ack_i,
    output logic [Cfg.NumReqPorts-1:0] port_rd_valid_o,
    output hyd_pkg::hyd_rd_beat_t [Cfg.NumReqPorts-1:0] port_rd_beat_o,
    output logic [Cfg.NumReqPorts-1:0][Cfg.NumSlices-1:0] port_ack_valid_o,
    output hyd_pkg::hyd_wr_ack_t [Cfg.NumReqPorts-1:0][Cfg.NumSlices-1:0] port_ack_o,
    output logic idle_o
);

  import hyd_pkg::*;

  localparam int unsigned NumPorts = Cfg.NumReqPorts;
  localparam int unsigned NumSlices = Cfg.NumSlices;
  localparam int unsigned AgeLimit = 16;

  logic [NumPorts-1:0][NumSlices-1:0] request;
  logic [NumPorts-1:0][NumSlices-1:0] arb_grant;
  logic [NumPorts-1:0] arb_valid;
  logic [NumPorts-1:0][NumSlices-1:0] grant;
  logic [NumPorts-1:0] accepted;
  hyd_rd_beat_t [NumPorts-1:0] selected_beat;

  logic [NumPorts-1:0] locked_q;
  logic [NumPorts-1:0][NumSlices-1:0] locked_slice_q;
  logic [NumPorts-1:0] rd_valid_q;
  hyd_rd_beat_t [NumPorts-1:0] rd_beat_q;
  logic [NumPorts-1:0][NumSlices-1:0] ack_valid_q;
  hyd_wr_ack_t [NumPorts-1:0][NumSlices-1:0] ack_q;

  for (genvar port = 0; port < NumPorts; port++) begin : gen_port
    for (genvar slice = 0; slice < NumSlices; slice++) begin : gen_request
      assign request[port][slice] = slice_rd_valid_i[slice][port];
    end

    // Slice arbiter; it advances only when a new line starts
    hyd_rr_arb #(
        .N(NumSlices),
        .AgeLimit(AgeLimit)
    ) u_arb (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .req_i(request[port]),
        .urgent_i('0),
        .advance_i(!locked_q[port]),
        .grant_o(arb_grant[port]),
        .grant_idx_o(),
        .grant_valid_o(arb_valid[port])
    );

    // A started line keeps its slice for the second beat
    assign grant[port] = locked_q[port] ? locked_slice_q[port] : arb_grant[port];
    assign accepted[port] = |(grant[port] & request[port]);

    always_comb begin
      selected_beat[port] = '0;
      for (int unsigned slice = 0; slice < NumSlices; slice++) begin
        if (grant[port][slice]) begin
          selected_beat[port] = slice_rd_beat_i[slice][port];
        end
      end
    end
  end

  always_comb begin
    for (int unsigned slice = 0; slice < NumSlices; slice++) begin
      for (int unsigned port = 0; port < NumPorts; port++) begin
        slice_rd_ready_o[slice][port] = grant[port][slice];
      end
    end
  end

  // Line lock
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      locked_q <= '0;
      locked_slice_q <= '0;
    end else begin
      for (int unsigned port = 0; port < NumPorts; port++) begin
        if (accepted[port]) begin
          locked_q[port] <= !selected_beat[port].last;
          locked_slice_q[port] <= grant[port];
        end
      end
    end
  end

  // Beat register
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
        rd_beat_q[port] <= selected_beat[port];
      end
    end
  end

  assign port_rd_valid_o = rd_valid_q;
  assign port_rd_beat_o  = rd_beat_q;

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
  assign idle_o = !(|rd_valid_q) && !(|locked_q) && !(|ack_valid_q);

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Round robin with two-beat grants keeps a slice's wait within 2 * (NumSlices - 1)
  // cycles, well inside the age bound, and the hit latency budget relies on it
  localparam int unsigned MaxWait = 2 * (NumSlices - 1);
  localparam int unsigned WaitWidth = $clog2(MaxWait + 2);

  logic [NumPorts-1:0][NumSlices-1:0][WaitWidth-1:0] wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      for (int unsigned port = 0; port < NumPorts; port++) begin
        for (int unsigned slice = 0; slice < NumSlices; slice++) begin
          if (!request[port][slice] || grant[port][slice]) begin
            wait_q[port][slice] <= '0;
          end else if (wait_q[port][slice] <= WaitWidth'(MaxWait)) begin
            wait_q[port][slice] <= wait_q[port][slice] + 1'b1;
          end
        end
      end
    end
  end

  for (genvar port = 0; port < NumPorts; port++) begin : gen_port_checks
    for (genvar slice = 0; slice < NumSlices; slice++) begin : gen_wait_checks
      assert property (wait_q[port][slice] <= WaitWidth'(MaxWait))
      else
        $error(
            "hyd_rsp_return: slice %0d waited past the round-robin bound on port %0d", slice, port
        );
    end
    assert property ($onehot0(grant[port]))
    else $error("hyd_rsp_return: port %0d grant not one-hot", port);
    assert property (locked_q[port] |-> accepted[port])
    else $error("hyd_rsp_return: port %0d second beat not back to back", port);
    assert property (locked_q[port] |-> selected_beat[port].last && selected_beat[port].beat !=
                     rd_beat_q[port].beat && selected_beat[port].tag == rd_beat_q[port].tag)
    else $error("hyd_rsp_return: port %0d second beat does not close the line", port);
    assert property (arb_valid[port] |-> |grant[port])
    else $error("hyd_rsp_return: port %0d request without grant", port);
  end
`endif

endmodule
