// Error status, counters, first-error log and interrupt of the register block.
// Error events from the slices and memory ports are registered once, then
// counted per kind, flagged in the W1C status and interrupt registers, and the
// lowest-numbered event of the first cycle with any error is kept in the log
// until software clears its valid bit.
module hyd_regs_errors #(
    parameter hyd_pkg::hyd_cfg_t Cfg = hyd_pkg::HydArrayCfg
) (
    input logic clk_i,
    input logic rst_ni,
    input hyd_pkg::hyd_err_event_t [Cfg.NumSlices-1:0] slice_err_i,
    input hyd_pkg::hyd_err_event_t [Cfg.NumMemPorts-1:0] mem_err_i,
    input logic maint_done_i,
    input logic flush_done_i,
    input logic power_fail_i,
    input logic [hyd_regs_pkg::ErrCountCount-1:0] status_clear_i,
    input logic log_clear_i,
    input logic [hyd_regs_pkg::ErrCountCount-1:0] count_clear_i,
    input logic irq_enable_we_i,
    input logic [hyd_regs_pkg::RegDataWidth-1:0] irq_enable_i,
    input logic [hyd_regs_pkg::RegDataWidth-1:0] irq_clear_i,
    output logic [hyd_regs_pkg::ErrCountCount-1:0] status_o,
    output hyd_pkg::hyd_err_event_t log_o,
    output logic [hyd_regs_pkg::ErrCountCount-1:0][hyd_pkg::CounterWidth-1:0] count_o,
    output logic [hyd_regs_pkg::RegDataWidth-1:0] irq_enable_o,
    output logic [hyd_regs_pkg::RegDataWidth-1:0] irq_status_o,
    output logic irq_o
);

  import hyd_pkg::*;
  import hyd_regs_pkg::*;

  localparam int unsigned NumErrKinds = ErrCountCount;
  localparam int unsigned NumSources = Cfg.NumSlices + Cfg.NumMemPorts;

  // Kind index n counts hyd_err_kind_e value n + 1
  localparam int unsigned ErrIndexCorrected = 0;
  localparam int unsigned ErrIndexUncorrectable = 1;
  localparam int unsigned ErrIndexTagParity = 2;
  localparam int unsigned ErrIndexFill = 3;
  localparam int unsigned ErrIndexWrite = 4;
  localparam int unsigned IncWidth = $clog2(NumSources + 1);

  // Register every source
  hyd_err_event_t [NumSources-1:0] event_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q <= '0;
    end else begin
      for (int unsigned s = 0; s < Cfg.NumSlices; s++) begin
        event_q[s] <= slice_err_i[s];
      end
      for (int unsigned m = 0; m < Cfg.NumMemPorts; m++) begin
        event_q[Cfg.NumSlices+m] <= mem_err_i[m];
      end
    end
  end

  // Events per kind
  logic [NumErrKinds-1:0][IncWidth-1:0] kind_inc;
  logic [NumErrKinds-1:0] kind_seen;

  always_comb begin
    for (int unsigned k = 0; k < NumErrKinds; k++) begin
      kind_inc[k] = '0;
      for (int unsigned e = 0; e < NumSources; e++) begin
        if (event_q[e].valid && (event_q[e].kind == hyd_err_kind_e'(k + 1))) begin
          kind_inc[k] = kind_inc[k] + IncWidth'(1);
        end
      end
      kind_seen[k] = (kind_inc[k] != '0);
    end
  end

  // Counters
  // The per-kind sums are registered before the 32-bit add, because the sum of
  // up to eight sources and the saturating add do not fit one cycle together.
  // The counts therefore trail the status bits by one cycle.
  logic [NumErrKinds-1:0][IncWidth-1:0] kind_inc_q;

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
        .clear_i(count_clear_i[k]),
        .inc_i  (kind_inc_q[k]),
        .count_o(count_o[k])
    );
  end

  // Sticky status, a new event wins over a clear
  logic [NumErrKinds-1:0] status_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= '0;
    end else begin
      status_q <= (status_q & ~status_clear_i) | kind_seen;
    end
  end

  assign status_o = status_q;

  // First-error log
  hyd_err_event_t first_event;
  hyd_err_event_t log_q;
  logic log_keep;

  always_comb begin
    first_event = '0;
    for (int e = NumSources - 1; e >= 0; e--) begin
      if (event_q[e].valid) begin
        first_event = event_q[e];
      end
    end
  end

  assign log_keep = log_q.valid && !log_clear_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_q <= '0;
    end else if (!log_keep) begin
      log_q <= first_event;
    end
  end

  assign log_o = log_q;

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
  logic irq_q;

  // The output follows the registers in the same cycle, so a cleared status
  // drops irq_o as it reads back clear
  assign irq_enable_d = irq_enable_we_i ? (irq_enable_i & IrqEnableRwMask) : irq_enable_q;
  assign irq_status_d = ((irq_status_q & ~irq_clear_i) | irq_set) & IrqStatusW1cMask;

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

  assign irq_enable_o = irq_enable_q;
  assign irq_status_o = irq_status_q;
  assign irq_o = irq_q;

`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_log_held :
  assert property (log_q.valid && !log_clear_i |=> $stable(log_q));
  a_status_set :
  assert property (|kind_seen |=> |status_q);
`endif

endmodule
