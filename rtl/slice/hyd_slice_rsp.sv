// Read response and write acknowledge queues of a slice
//
// Each port has a read queue per bank, fed at S4, and one fed from the MSHR line
// buffers. A line leaves as two beats in consecutive cycles, the requested beat
// first, and the next line is the oldest of the three queue heads by the age
// stamped at the port. Write acknowledges have a queue per bank and leave one
// per cycle, never stalled.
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
    output hyd_rd_beat_t  [Cfg.NumReqPorts-1:0]                      rd_beat_o,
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
  localparam int unsigned SourceBits = 2;

  logic [NumPorts-1:0] port_idle;

  for (genvar port = 0; port < NumPorts; port++) begin : gen_port
    logic [NumSources-1:0] push;
    hyd_rsp_line_t [NumSources-1:0] push_line;
    logic [NumSources-1:0] pop;
    logic [NumSources-1:0] empty;
    hyd_rsp_line_t [NumSources-1:0] head;
    logic busy_q;
    logic hold_q;
    logic [SourceBits-1:0] source_q;
    logic [NumSources-1:0] oldest;
    logic [SourceBits-1:0] pick;
    logic [SourceBits-1:0] source;
    logic any_ready;
    logic [BanksPerSlice-1:0] ack_push;
    logic [BanksPerSlice-1:0] ack_pop;
    logic [BanksPerSlice-1:0] ack_empty;
    hyd_wr_ack_t [BanksPerSlice-1:0] ack_head;
    logic ack_turn_q;

    // Read queues
    for (genvar bank = 0; bank < BanksPerSlice; bank++) begin : gen_bank_queue
      assign push[bank] = bank_rd_push_i[bank] && (bank_rd_port_i[bank] == PortIdWidth'(port));
      assign push_line[bank] = bank_rd_line_i[bank];

      hyd_fifo #(
          .Depth(RspDepth),
          .T(hyd_rsp_line_t)
      ) u_rd_queue (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .push_i (push[bank]),
          .data_i (push_line[bank]),
          .full_o (),
          .pop_i  (pop[bank]),
          .data_o (head[bank]),
          .empty_o(empty[bank]),
          .count_o()
      );
    end

    assign push[MshrSource] = mshr_rd_push_i && (mshr_rd_port_i == PortIdWidth'(port));
    assign push_line[MshrSource] = mshr_rd_line_i;

    hyd_fifo #(
        .Depth(MshrRspDepth),
        .T(hyd_rsp_line_t)
    ) u_mshr_queue (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .push_i (push[MshrSource]),
        .data_i (push_line[MshrSource]),
        .full_o (),
        .pop_i  (pop[MshrSource]),
        .data_o (head[MshrSource]),
        .empty_o(empty[MshrSource]),
        .count_o()
    );

    // Oldest head first; equal stamps come from one burst and go by queue index
    always_comb begin
      for (int unsigned candidate = 0; candidate < NumSources; candidate++) begin
        oldest[candidate] = !empty[candidate];
        for (int unsigned other = 0; other < NumSources; other++) begin
          if (other != candidate && !empty[other] && (age_older(
                  head[other].age, head[candidate].age
              ) || ((head[other].age == head[candidate].age) && (other < candidate)))) begin
            oldest[candidate] = 1'b0;
          end
        end
      end
      // Stamps more than half the count range apart have no order, so without
      // an oldest head the lowest-numbered queue goes
      pick = '0;
      for (int candidate = NumSources - 1; candidate >= 0; candidate--) begin
        if ((|oldest) ? oldest[candidate] : !empty[candidate]) begin
          pick = SourceBits'(candidate);
        end
      end
    end

    assign any_ready = !(&empty);
    assign source = (busy_q || hold_q) ? source_q : pick;

    always_comb begin
      rd_valid_o[port] = busy_q || any_ready;
      rd_beat_o[port].tag = head[source].tag;
      rd_beat_o[port].age = head[source].age;
      rd_beat_o[port].err = head[source].err;
      rd_beat_o[port].beat = busy_q ? !head[source].crit_beat : head[source].crit_beat;
      rd_beat_o[port].last = busy_q;
      rd_beat_o[port].data = rd_beat_o[port].beat ? head[source].data[DataWidth+:DataWidth] :
          head[source].data[0+:DataWidth];
      pop = '0;
      if (busy_q && rd_ready_i[port]) begin
        pop[source] = 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        busy_q   <= 1'b0;
        hold_q   <= 1'b0;
        source_q <= '0;
      end else if (busy_q) begin
        if (rd_ready_i[port]) begin
          busy_q <= 1'b0;
        end
      end else if (rd_valid_o[port]) begin
        source_q <= source;
        if (rd_ready_i[port]) begin
          busy_q <= 1'b1;
          hold_q <= 1'b0;
        end else begin
          hold_q <= 1'b1;
        end
      end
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
    assign port_idle[port] = (&empty) && (&ack_empty) && !busy_q;

`ifndef SYNTHESIS
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rd_valid_o[port] && !rd_ready_i[port] |=> rd_valid_o[port] && $stable(
        rd_beat_o[port]
    ))
    else $error("hyd_slice_rsp: read beat changed before its handshake");
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rd_valid_o[port] && rd_ready_i[port] && !rd_beat_o[port].last |=> rd_valid_o[port] &&
        rd_beat_o[port].last)
    else $error("hyd_slice_rsp: second beat of a line not back to back");
    for (genvar other = 0; other < NumSources; other++) begin : gen_order_check
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !busy_q && !hold_q && any_ready && !empty[other] |-> !age_older(
          head[other].age, head[pick].age
      ))
      else $error("hyd_slice_rsp: a younger line left before an older one");
    end
    assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid_o[port] |-> !empty[source])
    else $error("hyd_slice_rsp: read beat offered from an empty queue");
`endif
  end

  assign idle_o = &port_idle;

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  assert property (NumSources <= (1 << SourceBits))
  else $error("hyd_slice_rsp: source index too narrow");
`endif

endmodule
