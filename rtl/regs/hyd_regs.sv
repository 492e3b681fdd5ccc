// APB register block of the cache, with the map of hyd_regs_pkg.
// Every transfer passes a read cycle that decodes the address and registers the
// current value, a check cycle that merges the byte strobes and applies the write
// rules, and a response cycle that drives PREADY and PSLVERR and commits the write.
// The register groups live in their own modules, and a bank map or dirty cap
// write holds the transfer until its drain or settling wait has ended.
module hyd_regs #(
    parameter hyd_pkg::hyd_cfg_t Cfg = hyd_pkg::HydArrayCfg,
    parameter type apb_req_t = hyd_pkg::hyd_apb_req_t,
    parameter type apb_rsp_t = hyd_pkg::hyd_apb_rsp_t
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  apb_req_t                                         apb_req_i,
    output apb_rsp_t                                         apb_rsp_o,
    output hyd_pkg::hyd_reg_cfg_t                            reg_cfg_o,
    input  hyd_pkg::hyd_slice_status_t [  Cfg.NumSlices-1:0] slice_status_i,
    input  hyd_pkg::hyd_err_event_t    [Cfg.NumMemPorts-1:0] mem_err_i,
    input  logic                                             idle_i,
    input  logic                                             power_fail_i,
    output logic                                             flush_done_o,
    output logic                                             irq_o
);

  import hyd_pkg::*;
  import hyd_regs_pkg::*;

  localparam int unsigned NumSlices = Cfg.NumSlices;
  localparam int unsigned IndexWidth = WindowIdWidth;
  localparam int unsigned ErrIndexWidth = $clog2(ErrCountCount);

  // Cycles for a new cap to reach the slices' S1 check and for every line that
  // turned dirty under the old cap to show in the slices' dirty counts.
  localparam int unsigned CapSettleCycles = 8;
  localparam int unsigned WaitWidth = $clog2(CapSettleCycles + 1);

  typedef enum logic [2:0] {
    StIdle,
    StRead,
    StCheck,
    StDrain,
    StSettle,
    StRespond
  } state_e;

  typedef enum logic [5:0] {
    SelNone,
    SelId,
    SelVersion,
    SelGeometry0,
    SelGeometry1,
    SelBankmap,
    SelDefaultPart,
    SelMaintCmd,
    SelMaintStatus,
    SelMaintBaseLo,
    SelMaintBaseHi,
    SelMaintLimitLo,
    SelMaintLimitHi,
    SelErrStatus,
    SelErrLogInfo,
    SelErrLogAddrLo,
    SelErrLogAddrHi,
    SelErrInject,
    SelErrCount,
    SelIrqEnable,
    SelIrqStatus,
    SelPartWays,
    SelPartDirtyCap,
    SelPartHighWm,
    SelPartStashLimit,
    SelWinBaseLo,
    SelWinBaseHi,
    SelWinCtrl,
    SelCntValid,
    SelCntDirty,
    SelCntStash,
    SelCntReadHit,
    SelCntReadMiss
  } sel_e;

  function automatic logic array_hit(logic [RegAddrWidth-1:0] addr, logic [RegAddrWidth-1:0] offset,
                                     int unsigned count, int unsigned stride_log2);
    logic [RegAddrWidth-1:0] rel;
    rel = addr - offset;
    return (addr >= offset) && (rel < RegAddrWidth'(count << stride_log2)) &&
        ((rel & RegAddrWidth'((1 << stride_log2) - 1)) == '0);
  endfunction

  // Transfer state
  state_e state_q;
  logic [RegAddrWidth-1:0] addr_q;
  logic write_q;
  logic [RegDataWidth-1:0] wdata_q;
  logic [RegDataWidth/8-1:0] strb_q;
  sel_e sel_q;
  logic [IndexWidth-1:0] index_q;
  logic [RegDataWidth-1:0] rdata_q;
  logic [RegDataWidth-1:0] value_q;
  logic [RegDataWidth-1:0] ones_q;
  logic err_q;
  logic [WaitWidth-1:0] wait_q;

  // Group outputs
  logic [RegDataWidth-1:0] ports_word;
  logic [RegDataWidth-1:0] maint_word;
  logic [RegDataWidth-1:0] err_word;
  logic [RegDataWidth-1:0] part_word;
  logic [RegDataWidth-1:0] window_word;
  logic [RegDataWidth-1:0] counter_word;
  logic [RegDataWidth-1:0] level_word;
  logic ports_err;
  logic maint_err;
  logic inject_err;
  logic window_err;
  logic drain_done;
  logic drain_reject;
  logic hold;
  hyd_bankmap_t bankmap;
  logic [MaxReqPorts-1:0][PartIdWidth-1:0] default_part;
  hyd_maint_cmd_t maint_cmd;
  hyd_inject_cmd_t inject;
  hyd_part_cfg_t [NumPartitions-1:0] part_cfg;
  hyd_window_cfg_t [NumWindows-1:0] window_cfg;
  logic maint_busy;
  logic maint_done;
  logic maint_finish;
  logic flush_done;
  logic flush_rise;
  logic power_fail_seen;
  logic power_fail_rise;

  // Address decode, sel_e lists the registers in map order
  sel_e decode_sel;
  logic [IndexWidth-1:0] decode_index;

  always_comb begin
    decode_sel   = SelNone;
    decode_index = '0;
    for (int unsigned n = 0; n < NumRegs; n++) begin
      if (array_hit(addr_q, RegOffsets[n], RegCounts[n], RegStrideLog2[n])) begin
        decode_sel   = sel_e'(n + 1);
        decode_index = IndexWidth'((addr_q - RegOffsets[n]) >> RegStrideLog2[n]);
      end
    end

    // Only the build's requester ports have a default partition register
    if ((decode_sel == SelDefaultPart) && (int'(decode_index) >= Cfg.NumReqPorts)) begin
      decode_sel = SelNone;
    end
  end

  // Read mux
  logic [ PartIdWidth-1:0] decode_part;
  logic [RegDataWidth-1:0] read_word;

  assign decode_part = decode_index[PartIdWidth-1:0];

  always_comb begin
    read_word = '0;
    unique case (decode_sel)
      SelId: read_word = IdReset;
      SelVersion: read_word = VersionReset;
      SelGeometry0: begin
        read_word[Geometry0SlicesLsb+:Geometry0SlicesWidth] = geometry0_slices_reset(Cfg);
        read_word[Geometry0ReqPortsLsb+:Geometry0ReqPortsWidth] = geometry0_req_ports_reset(Cfg);
        read_word[Geometry0MemPortsLsb+:Geometry0MemPortsWidth] = geometry0_mem_ports_reset(Cfg);
        read_word[Geometry0WaysLsb+:Geometry0WaysWidth] = geometry0_ways_reset(Cfg);
      end
      SelGeometry1: begin
        read_word[Geometry1SetsLsb+:Geometry1SetsWidth] = geometry1_sets_reset(Cfg);
        read_word[Geometry1PartitionsLsb+:Geometry1PartitionsWidth] = Geometry1PartitionsReset;
        read_word[Geometry1WindowsLsb+:Geometry1WindowsWidth] = Geometry1WindowsReset;
      end
      SelBankmap, SelDefaultPart: read_word = ports_word;
      SelMaintCmd, SelMaintStatus, SelMaintBaseLo, SelMaintBaseHi, SelMaintLimitLo, SelMaintLimitHi:
      read_word = maint_word;
      SelErrStatus, SelErrLogInfo, SelErrLogAddrLo, SelErrLogAddrHi, SelErrInject, SelErrCount,
          SelIrqEnable, SelIrqStatus:
      read_word = err_word;
      SelPartWays, SelPartDirtyCap, SelPartHighWm, SelPartStashLimit: read_word = part_word;
      SelWinBaseLo, SelWinBaseHi, SelWinCtrl: read_word = window_word;
      SelCntReadHit, SelCntReadMiss: read_word = counter_word;
      default: read_word = '0;
    endcase
  end

  // Strobe merge
  logic [RegDataWidth-1:0] strobe_mask;
  logic [RegDataWidth-1:0] merged;
  logic [RegDataWidth-1:0] ones;

  always_comb begin
    for (int unsigned b = 0; b < RegDataWidth / 8; b++) begin
      strobe_mask[8*b+:8] = {8{strb_q[b]}};
    end
  end

  assign merged = (rdata_q & ~strobe_mask) | (wdata_q & strobe_mask);
  assign ones   = wdata_q & strobe_mask;

  // Write rules
  logic writable;
  logic rule_err;

  // Spare select codes past the last register are not writable
  always_comb begin
    writable = 1'b0;
    for (int unsigned n = 0; n < NumRegs; n++) begin
      if (sel_q == sel_e'(n + 1)) begin
        writable = RegWritable[n];
      end
    end
  end

  assign rule_err = ports_err || maint_err || inject_err || window_err;

  // Transfer sequence
  logic start;
  logic check_err;
  logic commit;
  logic cap_apply;
  logic cap_violation;
  logic cap_restore;
  logic drain_start;
  logic level_read;

  // A transfer starts on PSEL, with or without PENABLE. The setup phase of an
  // access that began while the reset synchronizer still held this block falls
  // in reset, and waiting for a setup phase would then leave it unanswered.
  // PENABLE is never high in the idle cycle after a response.
  assign start = apb_req_i.psel;
  assign check_err = (sel_q == SelNone) || (write_q && (!writable || rule_err));
  assign commit = (state_q == StRespond) && write_q && !err_q;
  assign cap_apply = (state_q == StCheck) && write_q && !check_err && (sel_q == SelPartDirtyCap);
  assign cap_restore = (state_q == StSettle) && (wait_q == '0) && cap_violation;
  assign drain_start = (state_q == StCheck) && write_q && !check_err && (sel_q == SelBankmap);
  assign level_read = (sel_q == SelCntValid) || (sel_q == SelCntDirty) || (sel_q == SelCntStash);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      addr_q  <= '0;
      write_q <= 1'b0;
      wdata_q <= '0;
      strb_q  <= '0;
      sel_q   <= SelNone;
      index_q <= '0;
      rdata_q <= '0;
      value_q <= '0;
      ones_q  <= '0;
      err_q   <= 1'b0;
      wait_q  <= '0;
    end else begin
      unique case (state_q)
        StIdle: begin
          if (start) begin
            addr_q  <= apb_req_i.paddr;
            write_q <= apb_req_i.pwrite;
            wdata_q <= apb_req_i.pwdata;
            strb_q  <= apb_req_i.pwrite ? apb_req_i.pstrb : '0;
            state_q <= StRead;
          end
        end

        StRead: begin
          sel_q   <= decode_sel;
          index_q <= decode_index;
          rdata_q <= read_word;
          state_q <= StCheck;
        end

        StCheck: begin
          value_q <= merged;
          ones_q  <= ones;
          err_q   <= check_err;
          if (level_read) begin
            rdata_q <= level_word;
          end
          if (drain_start) begin
            state_q <= StDrain;
          end else if (cap_apply) begin
            wait_q  <= WaitWidth'(CapSettleCycles);
            state_q <= StSettle;
          end else begin
            state_q <= StRespond;
          end
        end

        StDrain: begin
          if (drain_done) begin
            err_q   <= drain_reject;
            state_q <= StRespond;
          end
        end

        StSettle: begin
          if (wait_q != '0) begin
            wait_q <= wait_q - 1'b1;
          end else begin
            err_q   <= cap_violation;
            state_q <= StRespond;
          end
        end

        StRespond: begin
          state_q <= StIdle;
        end

        default: state_q <= StIdle;
      endcase
    end
  end

  // Bank map and requester ports
  logic all_empty;

  always_comb begin
    all_empty = 1'b1;
    for (int unsigned s = 0; s < NumSlices; s++) begin
      all_empty = all_empty && slice_status_i[s].empty;
    end
  end

  hyd_regs_ports #(
      .Cfg(Cfg)
  ) u_ports (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .read_index_i       (decode_index[PortIdWidth-1:0]),
      .read_bankmap_i     (decode_sel == SelBankmap),
      .read_default_part_i(decode_sel == SelDefaultPart),
      .read_word_o        (ports_word),
      .index_i            (index_q[PortIdWidth-1:0]),
      .bankmap_i          (sel_q == SelBankmap),
      .default_part_i     (sel_q == SelDefaultPart),
      .check_value_i      (merged),
      .rule_err_o         (ports_err),
      .commit_i           (commit),
      .commit_value_i     (value_q),
      .drain_start_i      (drain_start),
      .release_i          (state_q == StRespond),
      .idle_i             (idle_i),
      .empty_i            (all_empty),
      .drain_done_o       (drain_done),
      .drain_reject_o     (drain_reject),
      .hold_o             (hold),
      .bankmap_o          (bankmap),
      .default_part_o     (default_part)
  );

  // Maintenance
  logic maint_start;
  logic [NumSlices-1:0] slice_maint_done;
  logic [NumSlices-1:0] slice_flush_done;

  always_comb begin
    for (int unsigned s = 0; s < NumSlices; s++) begin
      slice_maint_done[s] = slice_status_i[s].maint_done;
      slice_flush_done[s] = slice_status_i[s].flush_done;
    end
  end

  hyd_regs_maint_cmd u_maint_cmd (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .read_cmd_i     (decode_sel == SelMaintCmd),
      .read_status_i  (decode_sel == SelMaintStatus),
      .read_base_lo_i (decode_sel == SelMaintBaseLo),
      .read_base_hi_i (decode_sel == SelMaintBaseHi),
      .read_limit_lo_i(decode_sel == SelMaintLimitLo),
      .read_limit_hi_i(decode_sel == SelMaintLimitHi),
      .read_word_o    (maint_word),
      .cmd_i          (sel_q == SelMaintCmd),
      .base_lo_i      (sel_q == SelMaintBaseLo),
      .base_hi_i      (sel_q == SelMaintBaseHi),
      .limit_lo_i     (sel_q == SelMaintLimitLo),
      .limit_hi_i     (sel_q == SelMaintLimitHi),
      .check_op_i     (merged[MaintCmdOpLsb+:MaintCmdOpWidth]),
      .check_scope_i  (merged[MaintCmdScopeLsb+:MaintCmdScopeWidth]),
      .check_start_i  (ones[MaintCmdStartLsb]),
      .rule_err_o     (maint_err),
      .commit_i       (commit),
      .commit_value_i (value_q),
      .commit_ones_i  (ones_q),
      .busy_i         (maint_busy),
      .done_i         (maint_done),
      .flush_done_i   (flush_done),
      .power_fail_i   (power_fail_seen),
      .start_o        (maint_start),
      .maint_o        (maint_cmd)
  );

  hyd_regs_maint #(
      .Cfg(Cfg)
  ) u_maint (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .start_i          (maint_start),
      .maint_done_i     (slice_maint_done),
      .flush_done_i     (slice_flush_done),
      .power_fail_i     (power_fail_i),
      .busy_o           (maint_busy),
      .done_o           (maint_done),
      .finish_o         (maint_finish),
      .flush_done_o     (flush_done),
      .flush_rise_o     (flush_rise),
      .power_fail_o     (power_fail_seen),
      .power_fail_rise_o(power_fail_rise)
  );

  assign flush_done_o = flush_done;

  // Errors and interrupt
  hyd_err_event_t [NumSlices-1:0] slice_err;
  logic [NumSlices-1:0][NumErrKinds-1:0][SliceErrCountWidth-1:0] slice_err_count;

  always_comb begin
    for (int unsigned s = 0; s < NumSlices; s++) begin
      slice_err[s] = slice_status_i[s].err;
      slice_err_count[s] = slice_status_i[s].err_count;
    end
  end

  hyd_regs_errors #(
      .Cfg(Cfg)
  ) u_errors (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .slice_err_i       (slice_err),
      .slice_err_count_i (slice_err_count),
      .mem_err_i         (mem_err_i),
      .maint_done_i      (maint_finish),
      .flush_done_i      (flush_rise),
      .power_fail_i      (power_fail_rise),
      .read_index_i      (decode_index[ErrIndexWidth-1:0]),
      .read_status_i     (decode_sel == SelErrStatus),
      .read_log_info_i   (decode_sel == SelErrLogInfo),
      .read_log_addr_lo_i(decode_sel == SelErrLogAddrLo),
      .read_log_addr_hi_i(decode_sel == SelErrLogAddrHi),
      .read_inject_i     (decode_sel == SelErrInject),
      .read_count_i      (decode_sel == SelErrCount),
      .read_irq_enable_i (decode_sel == SelIrqEnable),
      .read_irq_status_i (decode_sel == SelIrqStatus),
      .read_word_o       (err_word),
      .index_i           (index_q[ErrIndexWidth-1:0]),
      .status_i          (sel_q == SelErrStatus),
      .log_info_i        (sel_q == SelErrLogInfo),
      .inject_i          (sel_q == SelErrInject),
      .count_i           (sel_q == SelErrCount),
      .irq_enable_i      (sel_q == SelIrqEnable),
      .irq_status_i      (sel_q == SelIrqStatus),
      .check_slice_i     (merged[ErrInjectSliceLsb+:ErrInjectSliceWidth]),
      .rule_err_o        (inject_err),
      .commit_i          (commit),
      .commit_value_i    (value_q),
      .commit_ones_i     (ones_q),
      .inject_o          (inject),
      .irq_o             (irq_o)
  );

  // Partitions
  logic [NumSlices-1:0][LineCountWidth-1:0] dirty_lines;

  always_comb begin
    for (int unsigned s = 0; s < NumSlices; s++) begin
      dirty_lines[s] = slice_status_i[s].count[index_q[PartIdWidth-1:0]].dirty_lines;
    end
  end

  hyd_regs_parts #(
      .Cfg(Cfg)
  ) u_parts (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .read_index_i      (decode_part),
      .read_ways_i       (decode_sel == SelPartWays),
      .read_cap_i        (decode_sel == SelPartDirtyCap),
      .read_high_wm_i    (decode_sel == SelPartHighWm),
      .read_stash_limit_i(decode_sel == SelPartStashLimit),
      .read_word_o       (part_word),
      .index_i           (index_q[PartIdWidth-1:0]),
      .ways_i            (sel_q == SelPartWays),
      .high_wm_i         (sel_q == SelPartHighWm),
      .stash_limit_i     (sel_q == SelPartStashLimit),
      .commit_i          (commit),
      .commit_value_i    (value_q),
      .cap_apply_i       (cap_apply),
      .cap_i             (merged[PartDirtyCapLinesLsb+:LineCountWidth]),
      .cap_restore_i     (cap_restore),
      .dirty_lines_i     (dirty_lines),
      .cap_violation_o   (cap_violation),
      .part_o            (part_cfg)
  );

  // Stash windows
  hyd_regs_windows u_windows (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .read_index_i  (decode_index),
      .read_base_lo_i(decode_sel == SelWinBaseLo),
      .read_base_hi_i(decode_sel == SelWinBaseHi),
      .read_ctrl_i   (decode_sel == SelWinCtrl),
      .read_word_o   (window_word),
      .index_i       (index_q),
      .base_lo_i     (sel_q == SelWinBaseLo),
      .base_hi_i     (sel_q == SelWinBaseHi),
      .ctrl_i        (sel_q == SelWinCtrl),
      .check_value_i (merged),
      .rule_err_o    (window_err),
      .commit_i      (commit),
      .commit_value_i(value_q),
      .window_o      (window_cfg)
  );

  // Partition counters
  logic [NumSlices-1:0][NumPartitions-1:0][SliceReadCountWidth-1:0] read_hit;
  logic [NumSlices-1:0][NumPartitions-1:0][SliceReadCountWidth-1:0] read_miss;
  hyd_part_count_t [NumSlices-1:0][NumPartitions-1:0] line_count;
  logic [NumPartitions-1:0] hit_clear;
  logic [NumPartitions-1:0] miss_clear;

  always_comb begin
    for (int unsigned s = 0; s < NumSlices; s++) begin
      read_hit[s]   = slice_status_i[s].read_hit;
      read_miss[s]  = slice_status_i[s].read_miss;
      line_count[s] = slice_status_i[s].count;
    end
    for (int unsigned p = 0; p < NumPartitions; p++) begin
      hit_clear[p] = commit && (sel_q == SelCntReadHit) &&
          (index_q[PartIdWidth-1:0] == PartIdWidth'(p));
      miss_clear[p] = commit && (sel_q == SelCntReadMiss) &&
          (index_q[PartIdWidth-1:0] == PartIdWidth'(p));
    end
  end

  hyd_regs_counters #(
      .Cfg(Cfg)
  ) u_counters (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .read_hit_i        (read_hit),
      .read_miss_i       (read_miss),
      .line_count_i      (line_count),
      .hit_clear_i       (hit_clear),
      .miss_clear_i      (miss_clear),
      .read_index_i      (decode_part),
      .read_valid_lines_i(decode_sel == SelCntValid),
      .read_dirty_lines_i(decode_sel == SelCntDirty),
      .read_stash_lines_i(decode_sel == SelCntStash),
      .read_hits_i       (decode_sel == SelCntReadHit),
      .read_misses_i     (decode_sel == SelCntReadMiss),
      .capture_i         (state_q == StRead),
      .read_word_o       (counter_word),
      .level_word_o      (level_word)
  );

  // Outputs
  always_comb begin
    reg_cfg_o = '0;
    reg_cfg_o.bankmap = bankmap;
    reg_cfg_o.part = part_cfg;
    reg_cfg_o.window = window_cfg;
    reg_cfg_o.default_part = default_part;
    reg_cfg_o.maint = maint_cmd;
    reg_cfg_o.inject = inject;
    reg_cfg_o.hold_requests = hold;
    reg_cfg_o.flush_done = flush_done;
  end

  always_comb begin
    apb_rsp_o = '0;
    apb_rsp_o.pready = (state_q == StRespond);
    apb_rsp_o.pslverr = (state_q == StRespond) && err_q;
    apb_rsp_o.prdata = ((state_q == StRespond) && !write_q && !err_q) ? rdata_q : '0;
  end

`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // APB protocol at the slave
  a_apb_enable_needs_select :
  assert property (apb_req_i.penable |-> apb_req_i.psel);
  a_apb_access_follows_setup :
  assert property (apb_req_i.psel && !apb_req_i.penable |=> apb_req_i.psel && apb_req_i.penable);
  a_apb_stable_while_waiting :
  assert property (apb_req_i.psel && apb_req_i.penable && !apb_rsp_o.pready |=>
      apb_req_i.psel && apb_req_i.penable && $stable(
      apb_req_i.paddr
  ) && $stable(
      apb_req_i.pwrite
  ) && $stable(
      apb_req_i.pwdata
  ) && $stable(
      apb_req_i.pstrb
  ));
  a_apb_error_with_ready :
  assert property (apb_rsp_o.pslverr |-> apb_rsp_o.pready);
  a_apb_ready_in_access :
  assert property (apb_rsp_o.pready |-> apb_req_i.psel && apb_req_i.penable);

  // sel_e must follow the order of the register table
  initial begin
    assert (SelCntReadMiss == sel_e'(NumRegs) && RegOffsets[SelCntReadMiss-1] == CntReadMissOffset &&
            RegOffsets[SelBankmap-1] == BankmapOffset &&
            RegOffsets[SelDefaultPart-1] == DefaultPartOffset &&
            RegOffsets[SelMaintCmd-1] == MaintCmdOffset &&
            RegOffsets[SelErrCount-1] == ErrCountOffset &&
            RegOffsets[SelPartDirtyCap-1] == PartDirtyCapOffset &&
            RegOffsets[SelWinCtrl-1] == CqwinCtrlOffset &&
            RegOffsets[SelCntValid-1] == CntValidOffset)
    else $fatal(1, "hyd_regs: select order differs from the register map");
  end

  // Requests are held only by a bank map write, and released with its response
  a_hold_released :
  assert property (state_q == StIdle |-> !hold);
  a_hold_only_for_bankmap :
  assert property (hold |-> sel_q == SelBankmap);
  a_bankmap_only_under_hold :
  assert property (!hold |=> $stable(bankmap));
  a_drain_in_drain_state :
  assert property (drain_done |-> state_q == StDrain);
`endif

endmodule
