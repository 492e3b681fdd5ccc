// Status of a slice: statistics pulses, error log events and maintenance levels
module hyd_slice_count
  import hyd_pkg::*;
  import hyd_slice_pkg::*;
#(
    parameter int unsigned NumErrSources = 5
) (
    input  logic                                                   clk_i,
    input  logic                                                   rst_ni,
    input  hyd_part_count_t   [NumPartitions-1:0]                  count_i,
    input  logic                                                   empty_i,
    input  logic              [BanksPerSlice-1:0]                  read_hit_i,
    input  logic              [BanksPerSlice-1:0]                  read_miss_i,
    input  logic              [BanksPerSlice-1:0][PartIdWidth-1:0] read_part_i,
    input  hyd_err_event_t    [NumErrSources-1:0]                  err_i,
    input  logic                                                   init_done_i,
    input  logic                                                   idle_i,
    input  logic                                                   maint_done_i,
    input  logic                                                   flush_done_i,
    output hyd_slice_status_t                                      status_o
);

  localparam int unsigned BacklogWidth = 2;
  localparam logic [BacklogWidth-1:0] BacklogMax = '1;
  localparam int unsigned ErrSourceBits = $clog2(NumErrSources);

  logic [NumPartitions-1:0][BacklogWidth-1:0] hit_backlog_q;
  logic [NumPartitions-1:0][BacklogWidth-1:0] miss_backlog_q;
  logic [NumPartitions-1:0] hit_pulse_q;
  logic [NumPartitions-1:0] miss_pulse_q;
  hyd_err_event_t [NumErrSources-1:0] err_hold_q;
  logic [NumErrSources-1:0] err_pop;
  logic [ErrSourceBits-1:0] err_sel;
  logic err_any;

  // Hit and miss pulses, registered so that no S1 decision leaves the slice in
  // the cycle it is made. Both banks may report one partition in the same cycle,
  // and the second report waits in the backlog.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_backlog_q  <= '0;
      miss_backlog_q <= '0;
      hit_pulse_q    <= '0;
      miss_pulse_q   <= '0;
    end else begin
      for (int unsigned part = 0; part < NumPartitions; part++) begin
        automatic logic [BacklogWidth+1:0] hits = (BacklogWidth + 2)'(hit_backlog_q[part]);
        automatic logic [BacklogWidth+1:0] misses = (BacklogWidth + 2)'(miss_backlog_q[part]);
        for (int unsigned bank = 0; bank < BanksPerSlice; bank++) begin
          if (read_part_i[bank] == PartIdWidth'(part)) begin
            hits   = hits + (BacklogWidth + 2)'(read_hit_i[bank]);
            misses = misses + (BacklogWidth + 2)'(read_miss_i[bank]);
          end
        end
        hit_pulse_q[part]  <= hits != '0;
        miss_pulse_q[part] <= misses != '0;
        hits   = hits - (BacklogWidth + 2)'(hits != '0);
        misses = misses - (BacklogWidth + 2)'(misses != '0);
        hit_backlog_q[part] <= (hits > (BacklogWidth + 2)'(BacklogMax)) ? BacklogMax :
            BacklogWidth'(hits);
        miss_backlog_q[part] <= (misses > (BacklogWidth + 2)'(BacklogMax)) ? BacklogMax :
            BacklogWidth'(misses);
      end
    end
  end

  // Error events wait in one register per source and leave one per cycle
  always_comb begin
    err_sel = '0;
    err_any = 1'b0;
    for (int source = NumErrSources - 1; source >= 0; source--) begin
      if (err_hold_q[source].valid) begin
        err_sel = ErrSourceBits'(source);
        err_any = 1'b1;
      end
    end
    err_pop = '0;
    if (err_any) begin
      err_pop[err_sel] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_hold_q <= '0;
    end else begin
      for (int unsigned source = 0; source < NumErrSources; source++) begin
        if (err_i[source].valid && (!err_hold_q[source].valid || err_pop[source])) begin
          err_hold_q[source] <= err_i[source];
        end else if (err_pop[source]) begin
          err_hold_q[source].valid <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    status_o = '0;
    status_o.count = count_i;
    status_o.read_hit = hit_pulse_q;
    status_o.read_miss = miss_pulse_q;
    status_o.err = err_any ? err_hold_q[err_sel] : '0;
    status_o.init_done = init_done_i;
    status_o.idle = idle_i;
    status_o.empty = empty_i;
    status_o.maint_done = maint_done_i;
    status_o.flush_done = flush_done_i;
  end

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  for (genvar part = 0; part < NumPartitions; part++) begin : gen_part_assert
    assert property (count_i[part].dirty_lines <= count_i[part].valid_lines)
    else $error("hyd_slice_count: partition %0d has more dirty than valid lines", part);
    assert property (count_i[part].stash_lines <= count_i[part].valid_lines)
    else $error("hyd_slice_count: partition %0d has more stash than valid lines", part);
  end
`endif

endmodule
