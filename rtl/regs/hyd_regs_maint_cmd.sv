// Maintenance command and range registers with their write rules
module hyd_regs_maint_cmd (
    input  logic                                                           clk_i,
    input  logic                                                           rst_ni,
    input  logic                                                           read_cmd_i,
    input  logic                                                           read_status_i,
    input  logic                                                           read_base_lo_i,
    input  logic                                                           read_base_hi_i,
    input  logic                                                           read_limit_lo_i,
    input  logic                                                           read_limit_hi_i,
    output logic                    [      hyd_regs_pkg::RegDataWidth-1:0] read_word_o,
    input  logic                                                           cmd_i,
    input  logic                                                           base_lo_i,
    input  logic                                                           base_hi_i,
    input  logic                                                           limit_lo_i,
    input  logic                                                           limit_hi_i,
    input  logic                    [   hyd_regs_pkg::MaintCmdOpWidth-1:0] check_op_i,
    input  logic                    [hyd_regs_pkg::MaintCmdScopeWidth-1:0] check_scope_i,
    input  logic                                                           check_start_i,
    output logic                                                           rule_err_o,
    input  logic                                                           commit_i,
    input  logic                    [      hyd_regs_pkg::RegDataWidth-1:0] commit_value_i,
    input  logic                    [      hyd_regs_pkg::RegDataWidth-1:0] commit_ones_i,
    input  logic                                                           busy_i,
    input  logic                                                           done_i,
    input  logic                                                           flush_done_i,
    input  logic                                                           power_fail_i,
    output logic                                                           start_o,
    output hyd_pkg::hyd_maint_cmd_t                                        maint_o
);

  import hyd_pkg::*;
  import hyd_regs_pkg::*;

  localparam int unsigned AddrLoWidth = MaintBaseLoAddrWidth;
  localparam int unsigned AddrHiWidth = MaintBaseHiAddrWidth;

  hyd_maint_cmd_t maint_q;

  // Read
  always_comb begin
    read_word_o = '0;
    if (read_cmd_i) begin
      read_word_o[MaintCmdOpLsb+:MaintCmdOpWidth] = maint_q.op;
      read_word_o[MaintCmdScopeLsb+:MaintCmdScopeWidth] = maint_q.scope;
      read_word_o[MaintCmdPartLsb+:MaintCmdPartWidth] = maint_q.part;
    end
    if (read_status_i) begin
      read_word_o[MaintStatusBusyLsb] = busy_i;
      read_word_o[MaintStatusDoneLsb] = done_i;
      read_word_o[MaintStatusFlushDoneLsb] = flush_done_i;
      read_word_o[MaintStatusPowerFailLsb] = power_fail_i;
    end
    if (read_base_lo_i) begin
      read_word_o[MaintBaseLoAddrLsb+:AddrLoWidth] = maint_q.range_base[AddrLoWidth-1:0];
    end
    if (read_base_hi_i) begin
      read_word_o[MaintBaseHiAddrLsb+:AddrHiWidth] =
          maint_q.range_base[LineAddrWidth-1:AddrLoWidth];
    end
    if (read_limit_lo_i) begin
      read_word_o[MaintLimitLoAddrLsb+:AddrLoWidth] = maint_q.range_limit[AddrLoWidth-1:0];
    end
    if (read_limit_hi_i) begin
      read_word_o[MaintLimitHiAddrLsb+:AddrHiWidth] =
          maint_q.range_limit[LineAddrWidth-1:AddrLoWidth];
    end
  end

  // Write rules
  always_comb begin
    rule_err_o = 1'b0;
    if (cmd_i) begin
      if (busy_i) rule_err_o = 1'b1;
      if (check_op_i > MaintCmdOpFlushAll) rule_err_o = 1'b1;
      if (check_scope_i > MaintCmdScopeRange) rule_err_o = 1'b1;
      if (check_start_i) begin
        if (power_fail_i) rule_err_o = 1'b1;
        if ((check_op_i != MaintCmdOpFlushAll) && (check_scope_i == MaintCmdScopeRange) &&
            (maint_q.range_limit < maint_q.range_base)) begin
          rule_err_o = 1'b1;
        end
      end
    end
    if (base_lo_i || base_hi_i || limit_lo_i || limit_hi_i) begin
      rule_err_o = busy_i;
    end
  end

  // Write
  assign start_o = commit_i && cmd_i && commit_ones_i[MaintCmdStartLsb];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      maint_q <= '0;
    end else begin
      maint_q.start <= start_o;
      if (commit_i && cmd_i) begin
        maint_q.op <= hyd_maint_op_e'(commit_value_i[MaintCmdOpLsb+:MaintCmdOpWidth]);
        maint_q.scope <= hyd_maint_scope_e'(commit_value_i[MaintCmdScopeLsb+:MaintCmdScopeWidth]);
        maint_q.part <= commit_value_i[MaintCmdPartLsb+:MaintCmdPartWidth];
      end
      if (commit_i && base_lo_i) begin
        maint_q.range_base[AddrLoWidth-1:0] <= commit_value_i[MaintBaseLoAddrLsb+:AddrLoWidth];
      end
      if (commit_i && base_hi_i) begin
        maint_q.range_base[LineAddrWidth-1:AddrLoWidth] <=
            commit_value_i[MaintBaseHiAddrLsb+:AddrHiWidth];
      end
      if (commit_i && limit_lo_i) begin
        maint_q.range_limit[AddrLoWidth-1:0] <= commit_value_i[MaintLimitLoAddrLsb+:AddrLoWidth];
      end
      if (commit_i && limit_hi_i) begin
        maint_q.range_limit[LineAddrWidth-1:AddrLoWidth] <=
            commit_value_i[MaintLimitHiAddrLsb+:AddrHiWidth];
      end
    end
  end

  assign maint_o = maint_q;

`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_start_one_cycle :
  assert property (maint_q.start |=> !maint_q.start);
  a_maint_stable :
  assert property (busy_i |=> $stable(
      maint_q.op
  ) && $stable(
      maint_q.scope
  ) && $stable(
      maint_q.part
  ) && $stable(
      maint_q.range_base
  ) && $stable(
      maint_q.range_limit
  ));
`endif

endmodule
