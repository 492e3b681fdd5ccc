// Read response and write acknowledge queues of a slice
//
// Each port has a read queue per bank, fed at S4, and one fed from the MSHR line
// buffers. The three queues of a port take turns round robin, one whole line per
// cycle, and a head that has waited AgeLimit cycles goes ahead of the rotation.
// A line stays offered until the return takes it. Write acknowledges have a queue
// per bank and leave one per cycle, never stalled.
module hyd_slice_rsp
  import hyd_pkg::*;
  import hyd_slice_pkg::*;
#(
    parameter hyd_cfg_t Cfg = HydArrayCfg
) (
    input  logic                                                     clk_i,
    input  logic                                                     rst_ni,
    input  logic          [  BanksPerSlice-1:0]                      bank_rd_push_i,
    input  logic          [  BanksPerSlice-1:0][    PortIdWidth-1:0] bank_rd_port_i,
    input  hyd_rsp_line_t [  BanksPerSlice-1:0]                      bank_rd_line_i,
    input  logic          [  BanksPerSlice-1:0]                      bank_ack_push_i,
    input  logic          [  BanksPerSlice-1:0][    PortIdWidth-1:0] bank_ack_port_i,
    input  hyd_wr_ack_t   [  BanksPerSlice-1:0]                      bank_ack_i,
    input  logic                                                     mshr_rd_push_i,
    input  logic          [    PortIdWidth-1:0]                      mshr_rd_port_i,
    input  hyd_rsp_line_t                                            mshr_rd_line_i,
    output logic          [Cfg.NumReqPorts-1:0]                      rd_valid_o,
    output hyd_rd_line_t  [Cfg.NumReqPorts-1:0]                      rd_line_o,
    input  logic          [Cfg.NumReqPorts-1:0]                      rd_ready_i,
    output logic          [Cfg.NumReqPorts-1:0]                      ack_valid_o,
    output hyd_wr_ack_t   [Cfg.NumReqPorts-1:0]                      ack_o,
    output logic          [  BanksPerSlice-1:0][Cfg.NumReqPorts-1:0] bank_rd_pop_o,
    output logic          [  BanksPerSlice-1:0][Cfg.NumReqPorts-1:0] bank_ack_pop_o,
    output logic          [Cfg.NumReqPorts-1:0]                      mshr_rd_pop_o,
    output logic                                                     idle_o
);

  localparam int unsigned NumPorts = Cfg.NumReqPorts;
  localparam int unsigned NumSources = BanksPerSlice + 1;
  localparam int unsigned MshrSource = BanksPerSlice;
  localparam int unsigned SourceBits = $clog2(NumSources);

  typedef logic [SourceBits-1:0] source_t;

  logic [NumPorts-1:0] port_idle;

  for (genvar port = 0; port < NumPorts; port++) begin : gen_port
    logic [NumSources-1:0] push;
    hyd_rsp_line_t [NumSources-1:0] push_line;
    logic [NumSources-1:0] head_valid_q;
    hyd_rsp_line_t [NumSources-1:0] head_q;
    logic [NumSources-1:0] head_load;
    logic [NumSources-1:0] store_push;
    logic [NumSources-1:0] store_pop;
    logic [NumSources-1:0] store_empty;
    hyd_rsp_line_t [NumSources-1:0] store_head;
    logic [NumSources-1:0] pop;
    logic [NumSources-1:0] request;
    source_t grant_idx;
    logic choose;
    logic held_q;
    source_t held_source_q;
    source_t source;
    logic [BanksPerSlice-1:0] ack_push;
    logic [BanksPerSlice-1:0] ack_pop;
    logic [BanksPerSlice-1:0] ack_empty;
    hyd_wr_ack_t [BanksPerSlice-1:0] ack_head;
    logic ack_turn_q;

    // Read queues
    for (genvar bank = 0; bank < BanksPerSlice; bank++) begin : gen_bank_push
      assign push[bank] = bank_rd_push_i[bank] && (bank_rd_port_i[bank] == PortIdWidth'(port));
      assign push_line[bank] = bank_rd_line_i[bank];
    end

    assign push[MshrSource] = mshr_rd_push_i && (mshr_rd_port_i == PortIdWidth'(port));
    assign push_line[MshrSource] = mshr_rd_line_i;

    // Each queue's first line sits in a head register so that the line offered to
    // the return leaves from flops. A push into an empty queue goes straight to the
    // head, which keeps the idle hit at one cycle here.
    for (genvar queue = 0; queue < NumSources; queue++) begin : gen_queue
      localparam int unsigned Depth = (queue == MshrSource) ? MshrRspDepth : RspDepth;

      if (Depth > 1) begin : gen_store
        hyd_fifo #(
            .Depth(Depth - 1),
            .T    (hyd_rsp_line_t)
        ) u_store (
            .clk_i  (clk_i),
            .rst_ni (rst_ni),
            .push_i (store_push[queue]),
            .data_i (push_line[queue]),
            .full_o (),
            .pop_i  (store_pop[queue]),
            .data_o (store_head[queue]),
            .empty_o(store_empty[queue]),
            .count_o()
        );
      end else begin : gen_no_store
        assign store_empty[queue] = 1'b1;
        assign store_head[queue]  = '0;
      end

      assign head_load[queue]  = !head_valid_q[queue] || pop[queue];
      assign store_pop[queue]  = head_load[queue] && !store_empty[queue];
      assign store_push[queue] = push[queue] && !(head_load[queue] && store_empty[queue]);

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          head_valid_q[queue] <= 1'b0;
        end else if (head_load[queue]) begin
          head_valid_q[queue] <= push[queue] || !store_empty[queue];
        end
      end

      always_ff @(posedge clk_i) begin
        if (head_load[queue] && (push[queue] || !store_empty[queue])) begin
          head_q[queue] <= store_empty[queue] ? push_line[queue] : store_head[queue];
        end
      end
    end

    // Round robin over the heads
    // The turn is taken when a line is first offered. A line the return does not
    // take is held, and its queue leaves the rotation until it goes.
    assign choose  = !held_q && (|head_valid_q);
    assign request = held_q ? (head_valid_q & ~(NumSources'(1) << held_source_q)) : head_valid_q;

    hyd_rr_arb #(
        .N       (NumSources),
        .AgeLimit(AgeLimit)
    ) u_arb (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .req_i        (request),
        .urgent_i     ('0),
        .advance_i    (choose),
        .grant_o      (),
        .grant_idx_o  (grant_idx),
        .grant_valid_o()
    );

    assign source = held_q ? held_source_q : grant_idx;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        held_q <= 1'b0;
        held_source_q <= '0;
      end else begin
        held_q <= rd_valid_o[port] && !rd_ready_i[port];
        held_source_q <= source;
      end
    end

    // Line offered to the return
    assign rd_valid_o[port] = |head_valid_q;

    // Head of the source, chosen by compare because the source code has more
    // values than there are queues
    hyd_rsp_line_t source_head;

    always_comb begin
      source_head = head_q[0];
      for (int unsigned queue = 1; queue < NumSources; queue++) begin
        if (source == source_t'(queue)) begin
          source_head = head_q[queue];
        end
      end
      rd_line_o[port].tag = source_head.tag;
      rd_line_o[port].err = {BeatsPerLine{source_head.err}};
      rd_line_o[port].data = source_head.data;
      pop = '0;
      pop[source] = rd_valid_o[port] && rd_ready_i[port];
    end

    // Write acknowledges, banks taking turns
    for (genvar bank = 0; bank < BanksPerSlice; bank++) begin : gen_ack_queue
      assign ack_push[bank] = bank_ack_push_i[bank] &&
          (bank_ack_port_i[bank] == PortIdWidth'(port));

      hyd_fifo #(
          .Depth(AckDepth),
          .T(hyd_wr_ack_t)
      ) u_ack_queue (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .push_i (ack_push[bank]),
          .data_i (bank_ack_i[bank]),
          .full_o (),
          .pop_i  (ack_pop[bank]),
          .data_o (ack_head[bank]),
          .empty_o(ack_empty[bank]),
          .count_o()
      );
    end

    always_comb begin
      ack_pop = '0;
      if (!ack_empty[0] && (ack_empty[1] || !ack_turn_q)) begin
        ack_pop[0] = 1'b1;
      end else if (!ack_empty[1]) begin
        ack_pop[1] = 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ack_turn_q <= 1'b0;
      end else if (ack_pop != '0) begin
        ack_turn_q <= ack_pop[0];
      end
    end

    assign ack_valid_o[port] = |ack_pop;
    assign ack_o[port] = ack_pop[1] ? ack_head[1] : ack_head[0];

    for (genvar bank = 0; bank < BanksPerSlice; bank++) begin : gen_pop
      assign bank_rd_pop_o[bank][port]  = pop[bank];
      assign bank_ack_pop_o[bank][port] = ack_pop[bank];
    end
    assign mshr_rd_pop_o[port] = pop[MshrSource];
    assign port_idle[port] = !(|head_valid_q) && (&ack_empty);
  end

  assign idle_o = &port_idle;

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  localparam int unsigned WaitWidth = $clog2(AgeLimit + 1);
  localparam int unsigned MaxPassed = AgeLimit + NumSources - 1;
  localparam int unsigned PassWidth = $clog2(MaxPassed + 2);

  for (genvar port = 0; port < NumPorts; port++) begin : gen_port_check
    logic [NumSources-1:0] request;
    logic [NumSources-1:0] head_valid;
    logic choose;
    source_t source;

    assign request = gen_port[port].request;
    assign head_valid = gen_port[port].head_valid_q;
    assign choose = gen_port[port].choose;
    assign source = gen_port[port].source;

    // Expected service order: the rotation from one past the last line chosen,
    // unless a head has waited AgeLimit cycles, and then the lowest such queue
    source_t last_q;
    logic [NumSources-1:0][WaitWidth-1:0] waited_q;
    logic [NumSources-1:0][PassWidth-1:0] passed_q;
    source_t expected;

    always_comb begin
      expected = '0;
      for (int step = NumSources; step >= 1; step--) begin
        if (request[(int'(last_q)+step)%NumSources]) begin
          expected = source_t'((int'(last_q) + step) % NumSources);
        end
      end
      for (int queue = NumSources - 1; queue >= 0; queue--) begin
        if (request[queue] && (waited_q[queue] == WaitWidth'(AgeLimit))) begin
          expected = source_t'(queue);
        end
      end
    end

    // Cycles each head has waited in the rotation, and lines of other queues
    // chosen meanwhile
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        last_q   <= source_t'(NumSources - 1);
        waited_q <= '0;
        passed_q <= '0;
      end else begin
        if (choose) begin
          last_q <= source;
        end
        for (int unsigned queue = 0; queue < NumSources; queue++) begin
          if (!request[queue] || (choose && (source == source_t'(queue)))) begin
            waited_q[queue] <= '0;
            passed_q[queue] <= '0;
          end else begin
            if (waited_q[queue] != WaitWidth'(AgeLimit)) begin
              waited_q[queue] <= waited_q[queue] + 1'b1;
            end
            if (choose && (passed_q[queue] <= PassWidth'(MaxPassed))) begin
              passed_q[queue] <= passed_q[queue] + 1'b1;
            end
          end
        end
      end
    end

    // Handshake and one line per cycle
    assert property (rd_valid_o[port] && !rd_ready_i[port] |=> rd_valid_o[port] && $stable(
        rd_line_o[port]
    ))
    else $error("hyd_slice_rsp: port %0d line changed before its handshake", port);
    assert property ($onehot0(
        gen_port[port].pop
    ) && ((gen_port[port].pop != '0) == (rd_valid_o[port] && rd_ready_i[port])))
    else $error("hyd_slice_rsp: port %0d popped other than one line per handshake", port);
    assert property (rd_valid_o[port] |-> head_valid[source])
    else $error("hyd_slice_rsp: port %0d offered a line from an empty queue", port);

    // Round robin and the wait limit
    assert property (choose |-> source == expected)
    else $error("hyd_slice_rsp: port %0d chose queue %0d out of turn", port, source);

    for (genvar queue = 0; queue < NumSources; queue++) begin : gen_queue_check
      assert property (passed_q[queue] <= PassWidth'(MaxPassed))
      else $error("hyd_slice_rsp: port %0d queue %0d passed over too often", port, queue);

      // Nothing lost in a queue
      assert property (!gen_port[port].store_empty[queue] |-> head_valid[queue])
      else $error("hyd_slice_rsp: port %0d lines stored behind an empty head", port);
      assert property (head_valid[queue] && !gen_port[port].pop[queue] |=> head_valid[queue] &&
                       $stable(
          gen_port[port].head_q[queue]
      ))
      else $error("hyd_slice_rsp: port %0d queue %0d head changed before it left", port, queue);
      if (((queue == MshrSource) ? MshrRspDepth : RspDepth) == 1) begin : gen_overflow_check
        assert property (!gen_port[port].store_push[queue])
        else $error("hyd_slice_rsp: port %0d queue %0d overflow", port, queue);
      end
    end
  end
`endif

endmodule
