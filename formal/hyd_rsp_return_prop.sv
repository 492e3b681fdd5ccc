// Response return properties: whole lines, every beat once, oldest first, bounded wait
module hyd_rsp_return_prop #(
    parameter int unsigned NumReqPorts = hyd_pkg::HydReducedCfg.NumReqPorts,
    parameter hyd_pkg::hyd_cfg_t Cfg = '{
        NumSlices: hyd_pkg::HydReducedCfg.NumSlices,
        NumReqPorts: NumReqPorts,
        NumMemPorts: hyd_pkg::HydReducedCfg.NumMemPorts,
        SetsPerSlice: hyd_pkg::HydReducedCfg.SetsPerSlice,
        NumWays: hyd_pkg::HydReducedCfg.NumWays,
        NumMshrs: hyd_pkg::HydReducedCfg.NumMshrs,
        NumWbbEntries: hyd_pkg::HydReducedCfg.NumWbbEntries,
        RobEntries: hyd_pkg::HydReducedCfg.RobEntries,
        TrackerEntries: hyd_pkg::HydReducedCfg.TrackerEntries,
        ReqBufDepth: hyd_pkg::HydReducedCfg.ReqBufDepth
    }
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [Cfg.NumSlices-1:0][Cfg.NumReqPorts-1:0] slice_rd_valid_i,
    input hyd_pkg::hyd_rd_beat_t [Cfg.NumSlices-1:0][Cfg.NumReqPorts-1:0] slice_rd_beat_i,
    input logic [Cfg.NumSlices-1:0][Cfg.NumReqPorts-1:0] slice_ack_valid_i,
    input hyd_pkg::hyd_wr_ack_t [Cfg.NumSlices-1:0][Cfg.NumReqPorts-1:0] slice_ack_i,
    output logic [Cfg.NumSlices-1:0][Cfg.NumReqPorts-1:0] slice_rd_ready_o,
    output logic [Cfg.NumSlices-1:0][Cfg.NumReqPorts-1:0] second_due_o
);
  import hyd_pkg::*;

  localparam int unsigned Ports = Cfg.NumReqPorts;
  localparam int unsigned Slices = Cfg.NumSlices;
  localparam int unsigned SliceIdxWidth = (Slices > 1) ? $clog2(Slices) : 1;

  // Stamps are free here, so a line can lose to older ones until it reaches the
  // wait limit, and then waits for at most the end of a started line and one
  // line from every lower-numbered slice
  localparam int unsigned WaitLimit = 2 * Cfg.RobEntries;
  localparam int unsigned MaxWait = WaitLimit + 2 * Slices;
  localparam int unsigned WaitWidth = $clog2(MaxWait + 2);

  typedef logic [SliceIdxWidth-1:0] slice_idx_t;

  logic [Ports-1:0] port_rd_valid;
  hyd_rd_beat_t [Ports-1:0] port_rd_beat;
  logic [Ports-1:0][Slices-1:0] port_ack_valid;
  hyd_wr_ack_t [Ports-1:0][Slices-1:0] port_ack;
  logic idle;

  hyd_rsp_return #(
      .Cfg(Cfg)
  ) u_rsp_return (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .slice_rd_valid_i (slice_rd_valid_i),
      .slice_rd_beat_i  (slice_rd_beat_i),
      .slice_rd_ready_o (slice_rd_ready_o),
      .slice_ack_valid_i(slice_ack_valid_i),
      .slice_ack_i      (slice_ack_i),
      .port_rd_valid_o  (port_rd_valid),
      .port_rd_beat_o   (port_rd_beat),
      .port_ack_valid_o (port_ack_valid),
      .port_ack_o       (port_ack),
      .idle_o           (idle)
  );

  // Slice side: a beat is held until taken, and the second beat of a line
  // follows its first in the next cycle
  logic [Slices-1:0][Ports-1:0] taken;
  logic [Slices-1:0][Ports-1:0] held_q;
  logic [Slices-1:0][Ports-1:0] second_q;
  hyd_rd_beat_t [Slices-1:0][Ports-1:0] offered_q;

  assign taken = slice_rd_valid_i & slice_rd_ready_o;
  assign second_due_o = second_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q   <= '0;
      second_q <= '0;
    end else begin
      held_q <= slice_rd_valid_i & ~slice_rd_ready_o;
      for (int unsigned slice = 0; slice < Slices; slice++) begin
        for (int unsigned port = 0; port < Ports; port++) begin
          second_q[slice][port] <= taken[slice][port] ? !slice_rd_beat_i[slice][port].last :
              second_q[slice][port];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned slice = 0; slice < Slices; slice++) begin
      for (int unsigned port = 0; port < Ports; port++) begin
        if (slice_rd_valid_i[slice][port]) begin
          offered_q[slice][port] <= slice_rd_beat_i[slice][port];
        end
      end
    end
  end

  logic [Slices-1:0][Ports-1:0] offer_legal;

  always_comb begin
    for (int unsigned slice = 0; slice < Slices; slice++) begin
      for (int unsigned port = 0; port < Ports; port++) begin
        if (second_q[slice][port]) begin
          offer_legal[slice][port] = slice_rd_valid_i[slice][port] &&
              slice_rd_beat_i[slice][port].last &&
              slice_rd_beat_i[slice][port].tag == offered_q[slice][port].tag &&
              slice_rd_beat_i[slice][port].beat != offered_q[slice][port].beat;
        end else if (held_q[slice][port]) begin
          offer_legal[slice][port] = slice_rd_valid_i[slice][port] &&
              slice_rd_beat_i[slice][port] == offered_q[slice][port];
        end else begin
          offer_legal[slice][port] = !slice_rd_valid_i[slice][port] ||
              !slice_rd_beat_i[slice][port].last;
        end
      end
    end
  end

  // Beats taken in this cycle, by port
  logic [Ports-1:0] port_taken;
  logic [Ports-1:0][Slices-1:0] taken_by_port;
  slice_idx_t [Ports-1:0] taken_slice;
  hyd_rd_beat_t [Ports-1:0] taken_beat;

  always_comb begin
    for (int unsigned port = 0; port < Ports; port++) begin
      port_taken[port]  = 1'b0;
      taken_slice[port] = '0;
      taken_beat[port]  = '0;
      for (int unsigned slice = 0; slice < Slices; slice++) begin
        taken_by_port[port][slice] = taken[slice][port];
        if (taken[slice][port]) begin
          port_taken[port]  = 1'b1;
          taken_slice[port] = slice_idx_t'(slice);
          taken_beat[port]  = slice_rd_beat_i[slice][port];
        end
      end
    end
  end

  // Expected port outputs, one cycle after the beat is taken
  logic [Ports-1:0] out_valid_q;
  slice_idx_t [Ports-1:0] out_slice_q;
  hyd_rd_beat_t [Ports-1:0] out_beat_q;
  logic [Ports-1:0] close_due_q;
  slice_idx_t [Ports-1:0] close_slice_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= '0;
      close_due_q <= '0;
    end else begin
      out_valid_q <= port_taken;
      for (int unsigned port = 0; port < Ports; port++) begin
        close_due_q[port] <= port_rd_valid[port] && !port_rd_beat[port].last;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    out_slice_q   <= taken_slice;
    out_beat_q    <= taken_beat;
    close_slice_q <= out_slice_q;
  end

  // Waiting time of every offered beat
  logic [Slices-1:0][Ports-1:0][WaitWidth-1:0] wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      for (int unsigned slice = 0; slice < Slices; slice++) begin
        for (int unsigned port = 0; port < Ports; port++) begin
          if (!slice_rd_valid_i[slice][port] || slice_rd_ready_o[slice][port]) begin
            wait_q[slice][port] <= '0;
          end else if (wait_q[slice][port] != '1) begin
            wait_q[slice][port] <= wait_q[slice][port] + 1'b1;
          end
        end
      end
    end
  end

  // Expected acknowledges
  logic [Slices-1:0][Ports-1:0] ack_valid_q;
  hyd_wr_ack_t [Slices-1:0][Ports-1:0] ack_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_valid_q <= '0;
    end else begin
      ack_valid_q <= slice_ack_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    ack_q <= slice_ack_i;
  end

  // Stamps of offered lines were taken in the last 32,768 cycles, as in the block,
  // where no line waits that long. Only then do they have an order.
  logic [AgeWidth-1:0] now_q;
  logic [Slices-1:0][Ports-1:0] stamp_legal;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
    end
  end

  always_comb begin
    for (int unsigned slice = 0; slice < Slices; slice++) begin
      for (int unsigned port = 0; port < Ports; port++) begin
        stamp_legal[slice][port] = !slice_rd_valid_i[slice][port] ||
            !age_older(now_q, slice_rd_beat_i[slice][port].age);
      end
    end
  end

  // Checked conditions
  logic [Ports-1:0] single_ok;
  logic [Ports-1:0] beat_ok;
  logic [Ports-1:0] close_ok;
  logic [Slices-1:0][Ports-1:0] second_ok;
  logic [Slices-1:0][Ports-1:0] line_ok;
  logic [Slices-1:0][Ports-1:0] ready_ok;
  logic [Slices-1:0][Ports-1:0] wait_ok;
  logic [Slices-1:0][Ports-1:0] order_ok;
  logic [Slices-1:0][Ports-1:0] ack_ok;

  always_comb begin
    for (int unsigned port = 0; port < Ports; port++) begin
      single_ok[port] = (taken_by_port[port] & (taken_by_port[port] - 1'b1)) == '0;
      beat_ok[port] = port_rd_valid[port] == out_valid_q[port] &&
          (!out_valid_q[port] || port_rd_beat[port] == out_beat_q[port]);
      close_ok[port] = !close_due_q[port] ||
          (port_rd_valid[port] && port_rd_beat[port].last && out_slice_q[port] == close_slice_q[port]);
    end
    for (int unsigned slice = 0; slice < Slices; slice++) begin
      for (int unsigned port = 0; port < Ports; port++) begin
        second_ok[slice][port] = !second_q[slice][port] || slice_rd_ready_o[slice][port];
        line_ok[slice][port] = second_q[slice][port] == (port_rd_valid[port] &&
            !port_rd_beat[port].last && out_slice_q[port] == slice_idx_t'(slice));
        ready_ok[slice][port] = !slice_rd_ready_o[slice][port] || slice_rd_valid_i[slice][port];
        wait_ok[slice][port] = wait_q[slice][port] <= WaitWidth'(MaxWait);
        // A new line is not younger than any other offered line below the limit
        order_ok[slice][port] = 1'b1;
        if (slice_rd_ready_o[slice][port] && !second_q[slice][port] &&
            wait_q[slice][port] < WaitWidth'(WaitLimit)) begin
          for (int unsigned other = 0; other < Slices; other++) begin
            if (other != slice && slice_rd_valid_i[other][port] && !second_q[other][port] &&
                age_older(
                    slice_rd_beat_i[other][port].age, slice_rd_beat_i[slice][port].age
                )) begin
              order_ok[slice][port] = 1'b0;
            end
          end
        end
        ack_ok[slice][port] = port_ack_valid[port][slice] == ack_valid_q[slice][port] &&
            (!ack_valid_q[slice][port] || port_ack[port][slice] == ack_q[slice][port]);
      end
    end
  end

  // Line lock and waiting times of the return path against the port outputs and
  // the waiting times seen here, which makes the proof inductive
  logic [Ports-1:0] lock_ok;
  logic [Slices-1:0][Ports-1:0] age_ok;

  for (genvar port = 0; port < Ports; port++) begin : gen_age
    for (genvar slice = 0; slice < Slices; slice++) begin : gen_slice
      assign age_ok[slice][port] = int'(u_rsp_return.wait_q[port][slice]) ==
          ((int'(wait_q[slice][port]) < WaitLimit) ? int'(wait_q[slice][port]) : WaitLimit);
    end
  end

  always_comb begin
    for (int unsigned port = 0; port < Ports; port++) begin
      lock_ok[port] = u_rsp_return.locked_q[port] ==
          (port_rd_valid[port] && !port_rd_beat[port].last) &&
          (!u_rsp_return.locked_q[port] ||
           u_rsp_return.locked_slice_q[port] == Slices'(1) << out_slice_q[port]);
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
      for (int unsigned port = 0; port < Ports; port++) begin
        assert (single_ok[port]);
        assert (beat_ok[port]);
        assert (close_ok[port]);
        assert (lock_ok[port]);
        for (int unsigned slice = 0; slice < Slices; slice++) begin
          assume (offer_legal[slice][port]);
          assume (stamp_legal[slice][port]);
          assert (second_ok[slice][port]);
          assert (line_ok[slice][port]);
          assert (ready_ok[slice][port]);
          assert (wait_ok[slice][port]);
          assert (order_ok[slice][port]);
          assert (age_ok[slice][port]);
          assert (ack_ok[slice][port]);
        end
      end
    end
  end
`else
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  for (genvar port = 0; port < Ports; port++) begin : gen_port
    assert property ($onehot0(taken_by_port[port]))
    else $error("port %0d took beats from two slices at once", port);
    assert property (port_taken[port] |=> port_rd_valid[port] && port_rd_beat[port] == $past(
        taken_beat[port]
    ))
    else $error("beat taken for port %0d did not arrive", port);
    assert property (!port_taken[port] |=> !port_rd_valid[port])
    else $error("port %0d saw a beat no slice sent", port);
    assert property (port_rd_valid[port] && !port_rd_beat[port].last |=> port_rd_valid[port] &&
                     port_rd_beat[port].last && out_slice_q[port] == $past(
        out_slice_q[port]
    ))
    else $error("line on port %0d split by another slice", port);

    assert property (lock_ok[port])
    else $error("port %0d line lock disagrees with the beat it sent", port);

    for (genvar slice = 0; slice < Slices; slice++) begin : gen_slice
      assert property (age_ok[slice][port])
      else $error("slice %0d on port %0d: wait count disagrees with its wait", slice, port);
      assert property (order_ok[slice][port])
      else $error("port %0d started a younger line from slice %0d", port, slice);
      assume property (second_q[slice][port] |-> slice_rd_valid_i[slice][port] &&
                       slice_rd_beat_i[slice][port].last)
      else $error("slice %0d second beat for port %0d not back to back", slice, port);
      assume property (slice_rd_valid_i[slice][port] && !slice_rd_ready_o[slice][port] |=>
                       slice_rd_valid_i[slice][port] && $stable(
          slice_rd_beat_i[slice][port]
      ))
      else $error("slice %0d beat for port %0d withdrawn", slice, port);
      assume property (stamp_legal[slice][port])
      else $error("slice %0d offered port %0d a stamp from the future", slice, port);
      assume property (offer_legal[slice][port])
      else $error("slice %0d offered an illegal beat to port %0d", slice, port);

      assert property (slice_rd_valid_i[slice][port] && !slice_rd_beat_i[slice][port].last &&
                       slice_rd_ready_o[slice][port] |=> slice_rd_ready_o[slice][port])
      else $error("port %0d did not take the second beat of slice %0d", port, slice);
      assert property (line_ok[slice][port])
      else $error("slice %0d owes port %0d a second beat the port does not expect", slice, port);
      assert property (slice_rd_ready_o[slice][port] |-> slice_rd_valid_i[slice][port])
      else $error("port %0d granted slice %0d with nothing offered", port, slice);
      assert property (slice_rd_valid_i[slice][port] |-> ##[0:MaxWait] slice_rd_ready_o[slice][port])
      else $error("slice %0d waited more than %0d cycles on port %0d", slice, MaxWait, port);
      assert property (slice_ack_valid_i[slice][port] |=> port_ack_valid[port][slice] &&
                       port_ack[port][slice] == $past(
          slice_ack_i[slice][port]
      ))
      else $error("acknowledge of slice %0d for port %0d lost", slice, port);
      assert property (!slice_ack_valid_i[slice][port] |=> !port_ack_valid[port][slice])
      else $error("port %0d saw an acknowledge slice %0d did not send", port, slice);
    end
  end
`endif

endmodule
