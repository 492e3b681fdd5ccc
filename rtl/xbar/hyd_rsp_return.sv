// Response return from the slices to the requester ports
//
// Each port takes one read beat per cycle. Among the slices that offer a line
// to the port, the one whose line is oldest (stamped at the port's AR
// handshake) goes first, and it keeps the grant for the beat marked last, so
// both beats of a line leave back to back. Beats and write acknowledges reach
// the ports through one register, and the ports never push back.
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

  // At most RobEntries - 1 lines of a port can be older than a waiting line, so
  // with real stamps no line waits this long. A line that does goes first, which
  // keeps the return starvation-free for any stamps it is given.
  localparam int unsigned WaitLimit = 2 * Cfg.RobEntries;
  localparam int unsigned WaitWidth = $clog2(WaitLimit + 1);

  logic [NumPorts-1:0][NumSlices-1:0] request;
  logic [NumPorts-1:0][NumSlices-1:0] urgent;
  logic [NumPorts-1:0][NumSlices-1:0] oldest;
  logic [NumPorts-1:0][NumSlices-1:0] first_urgent;
  logic [NumPorts-1:0][NumSlices-1:0] first_oldest;
  logic [NumPorts-1:0][NumSlices-1:0] pick;
  logic [NumPorts-1:0][NumSlices-1:0] grant;
  logic [NumPorts-1:0] accepted;
  hyd_rd_beat_t [NumPorts-1:0] selected_beat;

  logic [NumPorts-1:0] locked_q;
  logic [NumPorts-1:0][NumSlices-1:0] locked_slice_q;
  logic [NumPorts-1:0][NumSlices-1:0][WaitWidth-1:0] wait_q;
  logic [NumPorts-1:0] rd_valid_q;
  hyd_rd_beat_t [NumPorts-1:0] rd_beat_q;
  logic [NumPorts-1:0][NumSlices-1:0] ack_valid_q;
  hyd_wr_ack_t [NumPorts-1:0][NumSlices-1:0] ack_q;

  for (genvar port = 0; port < NumPorts; port++) begin : gen_port
    for (genvar slice = 0; slice < NumSlices; slice++) begin : gen_request
      assign request[port][slice] = slice_rd_valid_i[slice][port];
      assign urgent[port][slice]  = request[port][slice] && (wait_q[port][slice] == WaitWidth'(WaitLimit));
    end

    // Oldest offered line; equal stamps come from one burst and go by slice index
    always_comb begin
      for (int unsigned slice = 0; slice < NumSlices; slice++) begin
        oldest[port][slice] = request[port][slice];
        for (int unsigned other = 0; other < NumSlices; other++) begin
          if (other != slice && request[port][other]) begin
            if (age_older(
                    slice_rd_beat_i[other][port].age, slice_rd_beat_i[slice][port].age
                ) || ((slice_rd_beat_i[other][port].age == slice_rd_beat_i[slice][port].age) &&
                      (other < slice))) begin
              oldest[port][slice] = 1'b0;
            end
          end
        end
      end
    end

    // Lowest-numbered line past the wait limit, and lowest-numbered oldest line.
    // Stamps more than half the count range apart have no order, so without an
    // oldest line the lowest-numbered offer goes.
    always_comb begin
      first_urgent[port] = '0;
      first_oldest[port] = '0;
      for (int slice = NumSlices - 1; slice >= 0; slice--) begin
        if (urgent[port][slice]) begin
          first_urgent[port] = '0;
          first_urgent[port][slice] = 1'b1;
        end
        if ((|oldest[port]) ? oldest[port][slice] : request[port][slice]) begin
          first_oldest[port] = '0;
          first_oldest[port][slice] = 1'b1;
        end
      end
    end

    assign pick[port] = (|urgent[port]) ? first_urgent[port] : first_oldest[port];

    // A started line keeps its slice for the second beat
    assign grant[port] = locked_q[port] ? locked_slice_q[port] : pick[port];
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

  // Line lock and waiting times
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      locked_q <= '0;
      locked_slice_q <= '0;
      wait_q <= '0;
    end else begin
      for (int unsigned port = 0; port < NumPorts; port++) begin
        if (accepted[port]) begin
          locked_q[port] <= !selected_beat[port].last;
          locked_slice_q[port] <= grant[port];
        end
        for (int unsigned slice = 0; slice < NumSlices; slice++) begin
          if (!request[port][slice] || grant[port][slice]) begin
            wait_q[port][slice] <= '0;
          end else if (!urgent[port][slice]) begin
            wait_q[port][slice] <= wait_q[port][slice] + 1'b1;
          end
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

  // Past the limit a line waits for at most the second beat of a started line
  // and one line from every lower-numbered slice
  localparam int unsigned MaxWait = WaitLimit + 2 * NumSlices;
  localparam int unsigned WaitCountWidth = $clog2(MaxWait + 2);

  logic [NumPorts-1:0][NumSlices-1:0][WaitCountWidth-1:0] waited_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waited_q <= '0;
    end else begin
      for (int unsigned port = 0; port < NumPorts; port++) begin
        for (int unsigned slice = 0; slice < NumSlices; slice++) begin
          if (!request[port][slice] || grant[port][slice]) begin
            waited_q[port][slice] <= '0;
          end else if (waited_q[port][slice] <= WaitCountWidth'(MaxWait)) begin
            waited_q[port][slice] <= waited_q[port][slice] + 1'b1;
          end
        end
      end
    end
  end

  for (genvar port = 0; port < NumPorts; port++) begin : gen_port_checks
    for (genvar slice = 0; slice < NumSlices; slice++) begin : gen_slice_checks
      assert property (waited_q[port][slice] <= WaitCountWidth'(MaxWait))
      else $error("hyd_rsp_return: slice %0d waited past the bound on port %0d", slice, port);

      // A new line never passes an older offered one unless it is past the limit
      for (genvar other = 0; other < NumSlices; other++) begin : gen_order_checks
        if (other != slice) begin : gen_pair
          assert property (!locked_q[port] && grant[port][slice] && !urgent[port][slice] &&
                           request[port][other] |-> !age_older(
              slice_rd_beat_i[other][port].age, slice_rd_beat_i[slice][port].age
          ))
          else $error("hyd_rsp_return: port %0d took a younger line from slice %0d", port, slice);
        end
      end
    end
    assert property ($onehot0(grant[port]))
    else $error("hyd_rsp_return: port %0d grant not one-hot", port);
    assert property (locked_q[port] |-> accepted[port])
    else $error("hyd_rsp_return: port %0d second beat not back to back", port);
    assert property (locked_q[port] |-> selected_beat[port].last && selected_beat[port].beat !=
                     rd_beat_q[port].beat && selected_beat[port].tag == rd_beat_q[port].tag)
    else $error("hyd_rsp_return: port %0d second beat does not close the line", port);
    assert property ((|request[port]) |-> accepted[port])
    else $error("hyd_rsp_return: port %0d request without grant", port);
  end
`endif

endmodule
