// Error status, counters, first-error log, error injection and interrupt. Each
// slice sends its error counts per kind and the first event of each cycle, and
// each memory port one event. We register them once, count per kind, flag the
// W1C status and interrupt bits, and keep the first event in the log until
// software clears it. In one cycle the lowest slice wins, then the memory ports.
module hyd_regs_errors #(
    parameter hyd_pkg::hyd_cfg_t Cfg = hyd_pkg::HydArrayCfg
) (
    input logic clk_i,
    input logic rst_ni,
    input hyd_pkg::hyd_err_event_t [Cfg.NumSlices-1:0] slice_err_i,
    input logic [Cfg.NumSlices-1:0][hyd_pkg::NumErrKinds-1:0][hyd_pkg::SliceErrCountWidth-1:0]
        slice_err_count_i,
    input hyd_pkg::hyd_err_event_t [Cfg.NumMemPorts-1:0] mem_err_i,
    input logic maint_done_i,
    input logic flush_done_i,
    input logic power_fail_i,
    input logic [$clog2(hyd_regs_pkg::ErrCountCount)-1:0] read_index_i,
    input logic read_status_i,
    input logic read_log_info_i,
    input logic read_log_addr_lo_i,
    input logic read_log_addr_hi_i,
    input logic read_inject_i,
    input logic read_count_i,
    input logic read_irq_enable_i,
    input logic read_irq_status_i,
    output logic [hyd_regs_pkg::RegDataWidth-1:0] read_word_o,
    input logic [$clog2(hyd_regs_pkg::ErrCountCount)-1:0] index_i,
    input logic status_i,
    input logic log_info_i,
    input logic inject_i,
    input logic count_i,
    input logic irq_enable_i,
    input logic irq_status_i,
    input logic [hyd_regs_pkg::ErrInjectSliceWidth-1:0] check_slice_i,
    output logic rule_err_o,
    input logic commit_i,
    input logic [hyd_regs_pkg::RegDataWidth-1:0] commit_value_i,
    input logic [hyd_regs_pkg::RegDataWidth-1:0] commit_ones_i,
    output hyd_pkg::hyd_inject_cmd_t inject_o,
    output logic irq_o
);

  import hyd_pkg::*;
  import hyd_regs_pkg::*;

  localparam int unsigned NumSlices = Cfg.NumSlices;
  localparam int unsigned NumSources = Cfg.NumSlices + Cfg.NumMemPorts;
  localparam int unsigned IndexWidth = $clog2(ErrCountCount);
  localparam int unsigned AddrLoWidth = ErrLogAddrLoAddrWidth;
  localparam int unsigned AddrHiWidth = ErrLogAddrHiAddrWidth;

  // Kind index n counts hyd_err_kind_e value n + 1
  localparam int unsigned ErrIndexCorrected = 0;
  localparam int unsigned ErrIndexUncorrectable = 1;
  localparam int unsigned ErrIndexTagParity = 2;
  localparam int unsigned ErrIndexFill = 3;
  localparam int unsigned ErrIndexWrite = 4;
  localparam int unsigned IncWidth = $clog2(
      NumSlices * ((1 << SliceErrCountWidth) - 1) + Cfg.NumMemPorts + 1
  );

  localparam int unsigned ErrStatusLsb[NumErrKinds] = '{
      ErrStatusCorrectedLsb,
      ErrStatusUncorrectableLsb,
      ErrStatusTagParityLsb,
      ErrStatusFillLsb,
      ErrStatusWriteLsb
  };

  // Register every source
  hyd_err_event_t [NumSources-1:0] event_q;
  logic [NumSlices-1:0][NumErrKinds-1:0][SliceErrCountWidth-1:0] slice_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q <= '0;
      slice_count_q <= '0;
    end else begin
      for (int unsigned s = 0; s < Cfg.NumSlices; s++) begin
        event_q[s] <= slice_err_i[s];
      end
      for (int unsigned m = 0; m < Cfg.NumMemPorts; m++) begin
        event_q[Cfg.NumSlices+m] <= mem_err_i[m];
      end
      slice_count_q <= slice_err_count_i;
    end
  end

  // Events per kind
  logic [NumErrKinds-1:0][IncWidth-1:0] kind_inc;
  logic [NumErrKinds-1:0] kind_seen;

  always_comb begin
    for (int unsigned k = 0; k < NumErrKinds; k++) begin
      kind_inc[k] = '0;
      for (int unsigned s = 0; s < NumSlices; s++) begin
        kind_inc[k] = kind_inc[k] + IncWidth'(slice_count_q[s][k]);
      end
      for (int unsigned e = NumSlices; e < NumSources; e++) begin
        if (event_q[e].valid && (event_q[e].kind == hyd_err_kind_e'(k + 1))) begin
          kind_inc[k] = kind_inc[k] + IncWidth'(1);
        end
      end
      kind_seen[k] = (kind_inc[k] != '0);
    end
  end

  // Counters
  // The per-kind sums are registered before the 32-bit add, because the sum of
  // the sources and the saturating add do not fit one cycle together. The
  // counts therefore trail the status bits by one cycle.
  logic [NumErrKinds-1:0][IncWidth-1:0] kind_inc_q;
  logic [NumErrKinds-1:0][CounterWidth-1:0] count;
  logic [NumErrKinds-1:0] status_clear;
  logic [NumErrKinds-1:0] count_clear;

  always_comb begin
    for (int unsigned k = 0; k < NumErrKinds; k++) begin
      status_clear[k] = commit_i && status_i && commit_ones_i[ErrStatusLsb[k]];
      count_clear[k]  = commit_i && count_i && (index_i == IndexWidth'(k));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kind_inc_q <= '0;
    end else begin
      kind_inc_q <= kind_inc;
    end
  end

  for (genvar k = 0; k < NumErrKinds; k++) begin : g_count
    hyd_regs_counter #(
        .Width   (CounterWidth),
        .IncWidth(IncWidth)
    ) u_count (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .clear_i(count_clear[k]),
        .inc_i  (kind_inc_q[k]),
        .count_o(count[k])
    );
  end

  // Sticky status, a new event wins over a clear
  logic [NumErrKinds-1:0] status_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= '0;
    end else begin
      status_q <= (status_q & ~status_clear) | kind_seen;
    end
  end

  // First-error log
  hyd_err_event_t first_event;
  hyd_err_event_t log_q;
  logic log_clear;
  logic log_keep;

  always_comb begin
    first_event = '0;
    for (int e = NumSources - 1; e >= 0; e--) begin
      if (event_q[e].valid) begin
        first_event = event_q[e];
      end
    end
  end

  assign log_clear = commit_i && log_info_i && commit_ones_i[ErrLogInfoValidLsb];
  assign log_keep  = log_q.valid && !log_clear;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_q <= '0;
    end else if (!log_keep) begin
      log_q <= first_event;
    end
  end

  // Error injection, armed for one cycle by each write
  hyd_inject_cmd_t inject_q;

  assign rule_err_o = inject_i && (int'(check_slice_i) >= NumSlices);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inject_q <= '0;
    end else begin
      inject_q.arm <= commit_i && inject_i;
      if (commit_i && inject_i) begin
        inject_q.slice <= commit_value_i[ErrInjectSliceLsb+:ErrInjectSliceWidth];
        inject_q.tag_target <= commit_value_i[ErrInjectTagLsb];
        inject_q.double_bit <= commit_value_i[ErrInjectDoubleLsb];
      end
    end
  end

  assign inject_o = inject_q;

  // Interrupt sources
  logic [RegDataWidth-1:0] irq_set;

  always_comb begin
    irq_set = '0;
    irq_set[IrqStatusMaintDoneLsb] = maint_done_i;
    irq_set[IrqStatusFlushDoneLsb] = flush_done_i;
    irq_set[IrqStatusPowerFailLsb] = power_fail_i;
    irq_set[IrqStatusCorrectedLsb] = kind_seen[ErrIndexCorrected];
    irq_set[IrqStatusUncorrectableLsb] = kind_seen[ErrIndexUncorrectable];
    irq_set[IrqStatusTagParityLsb] = kind_seen[ErrIndexTagParity];
    irq_set[IrqStatusFillLsb] = kind_seen[ErrIndexFill];
    irq_set[IrqStatusWriteLsb] = kind_seen[ErrIndexWrite];
  end

  logic [RegDataWidth-1:0] irq_enable_q;
  logic [RegDataWidth-1:0] irq_enable_d;
  logic [RegDataWidth-1:0] irq_status_q;
  logic [RegDataWidth-1:0] irq_status_d;
  logic [RegDataWidth-1:0] irq_clear;
  logic irq_q;

  // The output follows the registers in the same cycle, so a cleared status
  // drops irq_o as it reads back clear
  assign irq_clear = (commit_i && irq_status_i) ? commit_ones_i : '0;
  assign irq_enable_d = (commit_i && irq_enable_i) ? (commit_value_i & IrqEnableRwMask) :
      irq_enable_q;
  assign irq_status_d = ((irq_status_q & ~irq_clear) | irq_set) & IrqStatusW1cMask;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_enable_q <= IrqEnableReset;
      irq_status_q <= '0;
      irq_q <= 1'b0;
    end else begin
      irq_enable_q <= irq_enable_d;
      irq_status_q <= irq_status_d;
      irq_q <= |(irq_status_d & irq_enable_d);
    end
  end

  assign irq_o = irq_q;

  // Read
  always_comb begin
    read_word_o = '0;
    if (read_status_i) begin
      for (int unsigned k = 0; k < NumErrKinds; k++) begin
        read_word_o[ErrStatusLsb[k]] = status_q[k];
      end
    end
    if (read_log_info_i) begin
      read_word_o[ErrLogInfoValidLsb] = log_q.valid;
      read_word_o[ErrLogInfoKindLsb+:ErrLogInfoKindWidth] = log_q.kind;
      read_word_o[ErrLogInfoSliceLsb+:ErrLogInfoSliceWidth] = log_q.slice;
      read_word_o[ErrLogInfoWayLsb+:ErrLogInfoWayWidth] = log_q.way;
      read_word_o[ErrLogInfoSetLsb+:ErrLogInfoSetWidth] = log_q.set;
    end
    if (read_log_addr_lo_i) begin
      read_word_o[ErrLogAddrLoAddrLsb+:AddrLoWidth] = log_q.line[AddrLoWidth-1:0];
    end
    if (read_log_addr_hi_i) begin
      read_word_o[ErrLogAddrHiAddrLsb+:AddrHiWidth] = log_q.line[LineAddrWidth-1:AddrLoWidth];
    end
    if (read_inject_i) begin
      read_word_o[ErrInjectSliceLsb+:ErrInjectSliceWidth] = inject_q.slice;
      read_word_o[ErrInjectTagLsb] = inject_q.tag_target;
      read_word_o[ErrInjectDoubleLsb] = inject_q.double_bit;
    end
    if (read_count_i) begin
      for (int unsigned k = 0; k < NumErrKinds; k++) begin
        if (read_index_i == IndexWidth'(k)) read_word_o = count[k];
      end
    end
    if (read_irq_enable_i) read_word_o = irq_enable_q;
    if (read_irq_status_i) read_word_o = irq_status_q;
  end

`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  initial begin
    assert (ErrCountCount == NumErrKinds)
    else
      $fatal(
          1, "hyd_regs_errors: %0d ERR_COUNT registers for %0d kinds", ErrCountCount, NumErrKinds
      );
  end

  a_log_held :
  assert property (log_q.valid && !log_clear |=> $stable(log_q));
  a_status_set :
  assert property (|kind_seen |=> |status_q);
  a_arm_one_cycle :
  assert property (inject_q.arm |=> !inject_q.arm);

  // A slice sends its log candidate exactly when it counts an error
  for (genvar s = 0; s < Cfg.NumSlices; s++) begin : g_slice_assert
    a_candidate_with_count :
    assert property (slice_err_i[s].valid == (slice_err_count_i[s] != '0));
  end
`endif

endmodule
