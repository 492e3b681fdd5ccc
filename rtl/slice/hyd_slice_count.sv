// Status of a slice toward the registers. Each bank can report a read and two
// error checks every cycle, so we send counts instead of pulses: reads per
// partition (0 to 2) and errors per kind, with the lowest-numbered source's event
// of the cycle for the first-error log. All of it leaves from flops and nothing
// waits, so there is no backlog that could drop an event.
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

  // Reads per partition
  logic [NumPartitions-1:0][SliceReadCountWidth-1:0] hit_count;
  logic [NumPartitions-1:0][SliceReadCountWidth-1:0] miss_count;
  logic [NumPartitions-1:0][SliceReadCountWidth-1:0] hit_count_q;
  logic [NumPartitions-1:0][SliceReadCountWidth-1:0] miss_count_q;

  always_comb begin
    for (int unsigned part = 0; part < NumPartitions; part++) begin
      hit_count[part]  = '0;
      miss_count[part] = '0;
      for (int unsigned bank = 0; bank < BanksPerSlice; bank++) begin
        if (read_part_i[bank] == PartIdWidth'(part)) begin
          hit_count[part]  = hit_count[part] + SliceReadCountWidth'(read_hit_i[bank]);
          miss_count[part] = miss_count[part] + SliceReadCountWidth'(read_miss_i[bank]);
        end
      end
    end
  end

  // Errors per kind
  logic [NumErrKinds-1:0][SliceErrCountWidth-1:0] err_count;
  logic [NumErrKinds-1:0][SliceErrCountWidth-1:0] err_count_q;

  always_comb begin
    for (int unsigned kind = 0; kind < NumErrKinds; kind++) begin
      err_count[kind] = '0;
      for (int unsigned source = 0; source < NumErrSources; source++) begin
        if (err_i[source].valid && (err_i[source].kind == hyd_err_kind_e'(kind + 1))) begin
          err_count[kind] = err_count[kind] + SliceErrCountWidth'(1);
        end
      end
    end
  end

  // Log candidate
  hyd_err_event_t err_first;
  hyd_err_event_t err_first_q;

  always_comb begin
    err_first = '0;
    for (int source = NumErrSources - 1; source >= 0; source--) begin
      if (err_i[source].valid) begin
        err_first = err_i[source];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_count_q  <= '0;
      miss_count_q <= '0;
      err_count_q  <= '0;
      err_first_q  <= '0;
    end else begin
      hit_count_q  <= hit_count;
      miss_count_q <= miss_count;
      err_count_q  <= err_count;
      err_first_q  <= err_first;
    end
  end

  always_comb begin
    status_o = '0;
    status_o.count = count_i;
    status_o.read_hit = hit_count_q;
    status_o.read_miss = miss_count_q;
    status_o.err_count = err_count_q;
    status_o.err = err_first_q;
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

  initial begin
    assert (NumErrSources < (1 << SliceErrCountWidth))
    else $fatal(1, "hyd_slice_count: %0d error sources overflow the count width", NumErrSources);
  end

  for (genvar part = 0; part < NumPartitions; part++) begin : gen_part_assert
    assert property (count_i[part].dirty_lines <= count_i[part].valid_lines)
    else $error("hyd_slice_count: partition %0d has more dirty than valid lines", part);
    assert property (count_i[part].stash_lines <= count_i[part].valid_lines)
    else $error("hyd_slice_count: partition %0d has more stash than valid lines", part);
  end

  for (genvar bank = 0; bank < BanksPerSlice; bank++) begin : gen_bank_assert
    assert property (!(read_hit_i[bank] && read_miss_i[bank]))
    else $error("hyd_slice_count: bank %0d reports a read as hit and miss", bank);
  end

  for (genvar source = 0; source < NumErrSources; source++) begin : gen_source_assert
    assert property (err_i[source].valid |->
        (err_i[source].kind != ErrNone) && (int'(err_i[source].kind) <= NumErrKinds))
    else $error("hyd_slice_count: error source %0d reports kind %0d", source, err_i[source].kind);
  end

  // Every report is counted, and the log candidate comes with a nonzero count
  assert property (status_o.err.valid == (err_count_q != '0))
  else $error("hyd_slice_count: log candidate and error counts disagree");

  int unsigned reads_reported;
  int unsigned reads_counted;

  always_comb begin
    reads_reported = $countones(read_hit_i) + $countones(read_miss_i);
    reads_counted  = 0;
    for (int unsigned part = 0; part < NumPartitions; part++) begin
      reads_counted += int'(hit_count[part]) + int'(miss_count[part]);
    end
  end

  assert property (reads_counted == reads_reported)
  else $error("hyd_slice_count: %0d reads counted of %0d reported", reads_counted, reads_reported);
`endif

endmodule
