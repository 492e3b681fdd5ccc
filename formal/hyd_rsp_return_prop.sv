// Response return properties: whole lines, each once, round robin, bounded wait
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
    input hyd_pkg::hyd_rd_line_t [Cfg.NumSlices-1:0][Cfg.NumReqPorts-1:0] slice_rd_line_i,
    input logic [Cfg.NumSlices-1:0][Cfg.NumReqPorts-1:0] slice_ack_valid_i,
    input hyd_pkg::hyd_wr_ack_t [Cfg.NumSlices-1:0][Cfg.NumReqPorts-1:0] slice_ack_i,
    output logic [Cfg.NumSlices-1:0][Cfg.NumReqPorts-1:0] slice_rd_ready_o
);
  import hyd_pkg::*;

  localparam int unsigned Ports = Cfg.NumReqPorts;
  localparam int unsigned Slices = Cfg.NumSlices;
  localparam int unsigned SliceIdxWidth = (Slices > 1) ? $clog2(Slices) : 1;

  // Round robin with ports that never push back: an offered line waits for at
  // most one line of every other slice
  localparam int unsigned MaxWait = Slices - 1;
  localparam int unsigned WaitWidth = $clog2(MaxWait + 2);

  typedef logic [SliceIdxWidth-1:0] slice_idx_t;

  logic [Ports-1:0] port_rd_valid;
  hyd_rd_line_t [Ports-1:0] port_rd_line;
  logic [Ports-1:0][Slices-1:0] port_ack_valid;
  hyd_wr_ack_t [Ports-1:0][Slices-1:0] port_ack;
  logic idle;

  hyd_rsp_return #(
      .Cfg(Cfg)
  ) u_rsp_return (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .slice_rd_valid_i (slice_rd_valid_i),
      .slice_rd_line_i  (slice_rd_line_i),
      .slice_rd_ready_o (slice_rd_ready_o),
      .slice_ack_valid_i(slice_ack_valid_i),
      .slice_ack_i      (slice_ack_i),
      .port_rd_valid_o  (port_rd_valid),
      .port_rd_line_o   (port_rd_line),
      .port_ack_valid_o (port_ack_valid),
      .port_ack_o       (port_ack),
      .idle_o           (idle)
  );

  // Slice side: a line stays offered, unchanged, until it is taken
  logic [Slices-1:0][Ports-1:0] taken;
  logic [Slices-1:0][Ports-1:0] held_q;
  hyd_rd_line_t [Slices-1:0][Ports-1:0] offered_q;
  logic [Slices-1:0][Ports-1:0] offer_legal;

  assign taken = slice_rd_valid_i & slice_rd_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      held_q <= slice_rd_valid_i & ~slice_rd_ready_o;
    end
  end

  always_ff @(posedge clk_i) begin
    offered_q <= slice_rd_line_i;
  end

  always_comb begin
    for (int unsigned slice = 0; slice < Slices; slice++) begin
      for (int unsigned port = 0; port < Ports; port++) begin
        offer_legal[slice][port] = !held_q[slice][port] ||
            (slice_rd_valid_i[slice][port] && slice_rd_line_i[slice][port] == offered_q[slice][port]);
      end
    end
  end

  // Lines taken in this cycle, by port
  logic [Ports-1:0] port_taken;
  logic [Ports-1:0][Slices-1:0] taken_by_port;
  logic [Ports-1:0][Slices-1:0] offers_by_port;
  slice_idx_t [Ports-1:0] taken_slice;
  hyd_rd_line_t [Ports-1:0] taken_line;

  always_comb begin
    for (int unsigned port = 0; port < Ports; port++) begin
      port_taken[port]  = 1'b0;
      taken_slice[port] = '0;
      taken_line[port]  = '0;
      for (int unsigned slice = 0; slice < Slices; slice++) begin
        taken_by_port[port][slice]  = taken[slice][port];
        offers_by_port[port][slice] = slice_rd_valid_i[slice][port];
        if (taken[slice][port]) begin
          port_taken[port]  = 1'b1;
          taken_slice[port] = slice_idx_t'(slice);
          taken_line[port]  = slice_rd_line_i[slice][port];
        end
      end
    end
  end

  // Expected port outputs, one cycle after the line is taken
  logic [Ports-1:0] out_valid_q;
  hyd_rd_line_t [Ports-1:0] out_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= '0;
    end else begin
      out_valid_q <= port_taken;
    end
  end

  always_ff @(posedge clk_i) begin
    out_line_q <= taken_line;
  end

  // Rotation: the slice served last, and the first offering slice after it
  slice_idx_t [Ports-1:0] last_q;
  slice_idx_t [Ports-1:0] turn;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= {Ports{slice_idx_t'(Slices - 1)}};
    end else begin
      for (int unsigned port = 0; port < Ports; port++) begin
        if (port_taken[port]) begin
          last_q[port] <= taken_slice[port];
        end
      end
    end
  end

  always_comb begin
    for (int unsigned port = 0; port < Ports; port++) begin
      turn[port] = '0;
      for (int step = Slices; step >= 1; step--) begin
        if (slice_rd_valid_i[(int'(last_q[port])+step)%Slices][port]) begin
          turn[port] = slice_idx_t'((int'(last_q[port]) + step) % Slices);
        end
      end
    end
  end

  // Waiting time of every offered line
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

  // Checked conditions
  logic [Ports-1:0] single_ok;
  logic [Ports-1:0] take_ok;
  logic [Ports-1:0] turn_ok;
  logic [Ports-1:0] line_ok;
  logic [Slices-1:0][Ports-1:0] ready_ok;
  logic [Slices-1:0][Ports-1:0] wait_ok;
  logic [Slices-1:0][Ports-1:0] ack_ok;

  always_comb begin
    for (int unsigned port = 0; port < Ports; port++) begin
      single_ok[port] = (taken_by_port[port] & (taken_by_port[port] - 1'b1)) == '0;
      take_ok[port] = port_taken[port] == (offers_by_port[port] != '0);
      turn_ok[port] = !port_taken[port] || taken_slice[port] == turn[port];
      line_ok[port] = port_rd_valid[port] == out_valid_q[port] &&
          (!out_valid_q[port] || port_rd_line[port] == out_line_q[port]);
    end
    for (int unsigned slice = 0; slice < Slices; slice++) begin
      for (int unsigned port = 0; port < Ports; port++) begin
        ready_ok[slice][port] = !slice_rd_ready_o[slice][port] || slice_rd_valid_i[slice][port];
        wait_ok[slice][port] = wait_q[slice][port] <= WaitWidth'(MaxWait);
        ack_ok[slice][port] = port_ack_valid[port][slice] == ack_valid_q[slice][port] &&
            (!ack_valid_q[slice][port] || port_ack[port][slice] == ack_q[slice][port]);
      end
    end
  end

  // The arbiter's rotation and waiting times against the ones seen here, which
  // makes the proof inductive
  logic [Ports-1:0] rotation_ok;
  logic [Slices-1:0][Ports-1:0] age_ok;

  for (genvar port = 0; port < Ports; port++) begin : gen_state
    for (genvar slice = 0; slice < Slices; slice++) begin : gen_slice
      assign age_ok[slice][port] = int'(u_rsp_return.gen_port[port].u_arb.age_q[slice]) ==
          int'(wait_q[slice][port]);
    end

    // After reset, and after serving the last slice, the rotation starts at slice 0,
    // which the arbiter keeps as all ones and all zeros
    logic [Slices-1:0] start_mask;

    always_comb begin
      for (int unsigned slice = 0; slice < Slices; slice++) begin
        start_mask[slice] = slice > int'(last_q[port]);
      end
    end

    assign rotation_ok[port] = u_rsp_return.gen_port[port].u_arb.priority_q == start_mask ||
        (int'(last_q[port]) == Slices - 1 && u_rsp_return.gen_port[port].u_arb.priority_q == '1);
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
        assert (take_ok[port]);
        assert (turn_ok[port]);
        assert (line_ok[port]);
        assert (rotation_ok[port]);
        for (int unsigned slice = 0; slice < Slices; slice++) begin
          assume (offer_legal[slice][port]);
          assert (ready_ok[slice][port]);
          assert (wait_ok[slice][port]);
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
    else $error("port %0d took lines from two slices at once", port);
    assert property ((offers_by_port[port] != '0) |-> port_taken[port])
    else $error("port %0d left every offer untaken", port);
    assert property (port_taken[port] |-> taken_slice[port] == turn[port])
    else $error("port %0d took slice %0d out of turn", port, taken_slice[port]);
    assert property (port_taken[port] |=> port_rd_valid[port] && port_rd_line[port] == $past(
        taken_line[port]
    ))
    else $error("line taken for port %0d did not arrive whole", port);
    assert property (!port_taken[port] |=> !port_rd_valid[port])
    else $error("port %0d saw a line no slice sent", port);
    assert property (rotation_ok[port])
    else $error("port %0d rotation disagrees with the slice it served last", port);

    for (genvar slice = 0; slice < Slices; slice++) begin : gen_slice
      assume property (slice_rd_valid_i[slice][port] && !slice_rd_ready_o[slice][port] |=>
                       slice_rd_valid_i[slice][port] && $stable(
          slice_rd_line_i[slice][port]
      ))
      else $error("slice %0d line for port %0d withdrawn or changed", slice, port);

      assert property (slice_rd_ready_o[slice][port] |-> slice_rd_valid_i[slice][port])
      else $error("port %0d granted slice %0d with nothing offered", port, slice);
      assert property (slice_rd_valid_i[slice][port] |-> ##[0:MaxWait] slice_rd_ready_o[slice][port])
      else $error("slice %0d waited more than %0d cycles on port %0d", slice, MaxWait, port);
      assert property (age_ok[slice][port])
      else $error("slice %0d on port %0d: wait count disagrees with its wait", slice, port);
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
