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

  function automatic logic goes_first(logic [AgeWidth-1:0] age, logic [AgeWidth-1:0] other_age,
                                      logic lower);
    return age_older(age, other_age) || ((age == other_age) && lower);
  endfunction

  logic [NumPorts-1:0] port_idle;

  for (genvar port = 0; port < NumPorts; port++) begin : gen_port
    logic [NumSources-1:0] push;
    hyd_rsp_line_t [NumSources-1:0] push_line;
    logic [NumSources-1:0] pop;
    logic [NumSources-1:0] empty;
    hyd_rsp_line_t [NumSources-1:0] head;
    logic [NumSources-1:0] head_valid_q;
    hyd_rsp_line_t [NumSources-1:0] head_q;
    logic [NumSources-1:0][NumSources-1:0] before_q;
    logic [NumSources-1:0] head_load;
    logic [NumSources-1:0] valid_next;
    hyd_rsp_line_t [NumSources-1:0] head_next;
    hyd_rsp_line_t [NumSources-1:0] load_line;
    logic [NumSources-1:0][AgeWidth-1:0] stay_age;
    logic [NumSources-1:0][NumSources-1:0] before_next;
    logic [NumSources-1:0] store_push;
    logic [NumSources-1:0] store_pop;
    logic [NumSources-1:0] store_empty;
    hyd_rsp_line_t [NumSources-1:0] store_head;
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
    // Each queue's oldest line sits in a head register in front of a store one
    // entry shorter, so the beat output and the age order start at flops.
    for (genvar bank = 0; bank < BanksPerSlice; bank++) begin : gen_bank_push
      assign push[bank] = bank_rd_push_i[bank] && (bank_rd_port_i[bank] == PortIdWidth'(port));
      assign push_line[bank] = bank_rd_line_i[bank];
    end

    assign push[MshrSource] = mshr_rd_push_i && (mshr_rd_port_i == PortIdWidth'(port));
    assign push_line[MshrSource] = mshr_rd_line_i;

    for (genvar queue = 0; queue < NumSources; queue++) begin : gen_store
      localparam int unsigned StoreDepth = ((queue == MshrSource) ? MshrRspDepth : RspDepth) - 1;
      localparam int unsigned PtrWidth = (StoreDepth > 1) ? $clog2(StoreDepth) : 1;
      localparam int unsigned CountWidth = $clog2(StoreDepth + 1);
      localparam logic [PtrWidth-1:0] LastPtr = PtrWidth'(StoreDepth - 1);

      hyd_rsp_line_t store_q[StoreDepth];
      logic [PtrWidth-1:0] read_ptr_q;
      logic [PtrWidth-1:0] write_ptr_q;
      logic [CountWidth-1:0] count_q;

      assign store_empty[queue] = count_q == '0;
      assign store_head[queue]  = store_q[read_ptr_q];

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          read_ptr_q <= '0;
          write_ptr_q <= '0;
          count_q <= '0;
        end else begin
          if (store_push[queue]) begin
            write_ptr_q <= (write_ptr_q == LastPtr) ? '0 : write_ptr_q + 1'b1;
          end
          if (store_pop[queue]) begin
            read_ptr_q <= (read_ptr_q == LastPtr) ? '0 : read_ptr_q + 1'b1;
          end
          if (store_push[queue] && !store_pop[queue]) begin
            count_q <= count_q + 1'b1;
          end else if (!store_push[queue] && store_pop[queue]) begin
            count_q <= count_q - 1'b1;
          end
        end
      end

      always_ff @(posedge clk_i) begin
        if (store_push[queue]) begin
          store_q[write_ptr_q] <= push_line[queue];
        end
      end

`ifndef SYNTHESIS
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          store_push[queue] && (count_q == CountWidth'(StoreDepth)) |-> store_pop[queue])
      else $error("hyd_slice_rsp: read queue overflow");
`endif
    end

    // Head registers
    // A push goes straight to the head while the head is free or leaving with
    // nothing stored behind it.
    always_comb begin
      for (int unsigned queue = 0; queue < NumSources; queue++) begin
        load_line[queue] = store_empty[queue] ? push_line[queue] : store_head[queue];
        stay_age[queue] = head_valid_q[queue] ? head_q[queue].age : load_line[queue].age;
        head_load[queue] = !head_valid_q[queue] || pop[queue];
        store_pop[queue] = pop[queue] && !store_empty[queue];
        store_push[queue] = push[queue] && !(head_load[queue] && store_empty[queue]);
        head_next[queue] = head_load[queue] ? load_line[queue] : head_q[queue];
        valid_next[queue] = head_load[queue] ? (!store_empty[queue] || push[queue]) :
            head_valid_q[queue];
      end
    end

    // Age order of the next heads, registered beside them. Equal stamps come
    // from one burst and go by queue index. At most one queue pops, and the
    // pop only picks among orders worked out without it, because it follows
    // RREADY late in the cycle.
    always_comb begin
      for (int unsigned queue = 0; queue < NumSources; queue++) begin
        for (int unsigned other = 0; other < NumSources; other++) begin
          automatic logic stay_order;
          automatic logic queue_pops_order;
          automatic logic other_pops_order;
          stay_order = goes_first(stay_age[queue], stay_age[other], queue < other);
          queue_pops_order = goes_first(load_line[queue].age, stay_age[other], queue < other);
          other_pops_order = goes_first(stay_age[queue], load_line[other].age, queue < other);
          before_next[queue][other] = (queue != other) && (pop[queue] ? queue_pops_order :
              (pop[other] ? other_pops_order : stay_order));
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        head_valid_q <= '0;
        before_q <= '0;
      end else begin
        head_valid_q <= valid_next;
        before_q <= before_next;
      end
    end

    always_ff @(posedge clk_i) begin
      for (int unsigned queue = 0; queue < NumSources; queue++) begin
        if (head_load[queue]) begin
          head_q[queue] <= head_next[queue];
        end
      end
    end

    assign empty = ~head_valid_q;
    assign head  = head_q;

    // Oldest head first
    always_comb begin
      for (int unsigned candidate = 0; candidate < NumSources; candidate++) begin
        oldest[candidate] = !empty[candidate];
        for (int unsigned other = 0; other < NumSources; other++) begin
          if (!empty[other] && before_q[other][candidate]) begin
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
    for (genvar queue = 0; queue < NumSources; queue++) begin : gen_head_check
      assert property (@(posedge clk_i) disable iff (!rst_ni) !store_empty[queue] |-> head_valid_q[queue])
      else $error("hyd_slice_rsp: lines stored behind an empty head");
      for (genvar other = 0; other < NumSources; other++) begin : gen_pair
        if (queue != other) begin : gen_order
          assert property (@(posedge clk_i) disable iff (!rst_ni)
              head_valid_q[queue] && head_valid_q[other] |-> before_q[queue][other] == goes_first(
              head_q[queue].age, head_q[other].age, queue < other
          ))
          else $error("hyd_slice_rsp: registered age order differs from the heads");
        end
      end
    end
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
