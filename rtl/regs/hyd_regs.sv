// APB register block of the cache, with the map of hyd_regs_pkg.
// Every transfer passes a read cycle that decodes the address and registers the
// current value, a check cycle that merges the byte strobes and applies the write
// rules, and a response cycle that drives PREADY and PSLVERR and commits the write.
// A bank map write holds the requester ports and waits for the block to drain
// before it commits, and a dirty cap write is applied at once and checked against
// the slices' dirty counts once traffic decided under the old cap has settled.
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
  localparam int unsigned LevelWidth = LineCountWidth + $clog2(NumSlices);
  localparam int unsigned AddrLoWidth = MaintBaseLoAddrWidth;
  localparam int unsigned AddrHiWidth = MaintBaseHiAddrWidth;
  localparam int unsigned NumErrKinds = ErrCountCount;

  // Wait after raising hold_requests before idle_i is trusted, because the
  // accept signal of the ports is registered at the top.
  localparam int unsigned DrainSettleCycles = 3;
  // Cycles for a new cap to reach the slices' S1 check and for every line that
  // turned dirty under the old cap to show in the slices' dirty counts.
  localparam int unsigned CapSettleCycles = 8;
  localparam int unsigned WaitWidth = 4;

  localparam int unsigned BankPosLsb[NumBankBits] = '{
      BankmapPos0Lsb,
      BankmapPos1Lsb,
      BankmapPos2Lsb,
      BankmapPos3Lsb
  };
  localparam int unsigned BankEnLsb[NumBankBits] = '{
      BankmapEn0Lsb,
      BankmapEn1Lsb,
      BankmapEn2Lsb,
      BankmapEn3Lsb
  };
  localparam int unsigned ErrStatusLsb[NumErrKinds] = '{
      ErrStatusCorrectedLsb,
      ErrStatusUncorrectableLsb,
      ErrStatusTagParityLsb,
      ErrStatusFillLsb,
      ErrStatusWriteLsb
  };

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
                                     int unsigned count, int unsigned stride);
    logic [RegAddrWidth-1:0] rel;
    rel = addr - offset;
    return (addr >= offset) && (rel < RegAddrWidth'(count * stride)) &&
        ((rel & RegAddrWidth'(stride - 1)) == '0);
  endfunction

  function automatic logic [IndexWidth-1:0] array_index(
      logic [RegAddrWidth-1:0] addr, logic [RegAddrWidth-1:0] offset, int unsigned shift);
    return IndexWidth'((addr - offset) >> shift);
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
  logic [NumSlices-1:0][LineCountWidth-1:0] level_q;
  logic [WaitWidth-1:0] wait_q;
  logic idle_seen_q;
  logic hold_q;

  // Configuration held here
  hyd_bankmap_t bankmap_q;
  logic [MaxReqPorts-1:0][PartIdWidth-1:0] default_part_q;
  hyd_maint_cmd_t maint_q;
  hyd_inject_cmd_t inject_q;

  // Sub-block state
  hyd_part_cfg_t [NumPartitions-1:0] part_cfg;
  hyd_window_cfg_t [NumWindows-1:0] window_cfg;
  logic maint_busy;
  logic maint_done;
  logic maint_finish;
  logic flush_done;
  logic flush_rise;
  logic power_fail_seen;
  logic power_fail_rise;
  logic [NumErrKinds-1:0] err_status;
  hyd_err_event_t err_log;
  logic [NumErrKinds-1:0][CounterWidth-1:0] err_count;
  logic [RegDataWidth-1:0] irq_enable;
  logic [RegDataWidth-1:0] irq_status;
  logic [NumPartitions-1:0][CounterWidth-1:0] hit_count;
  logic [NumPartitions-1:0][CounterWidth-1:0] miss_count;

  // Address decode
  sel_e decode_sel;
  logic [IndexWidth-1:0] decode_index;

  always_comb begin
    decode_sel   = SelNone;
    decode_index = '0;
    if (addr_q == IdOffset) decode_sel = SelId;
    if (addr_q == VersionOffset) decode_sel = SelVersion;
    if (addr_q == Geometry0Offset) decode_sel = SelGeometry0;
    if (addr_q == Geometry1Offset) decode_sel = SelGeometry1;
    if (addr_q == BankmapOffset) decode_sel = SelBankmap;
    if (addr_q == MaintCmdOffset) decode_sel = SelMaintCmd;
    if (addr_q == MaintStatusOffset) decode_sel = SelMaintStatus;
    if (addr_q == MaintBaseLoOffset) decode_sel = SelMaintBaseLo;
    if (addr_q == MaintBaseHiOffset) decode_sel = SelMaintBaseHi;
    if (addr_q == MaintLimitLoOffset) decode_sel = SelMaintLimitLo;
    if (addr_q == MaintLimitHiOffset) decode_sel = SelMaintLimitHi;
    if (addr_q == ErrStatusOffset) decode_sel = SelErrStatus;
    if (addr_q == ErrLogInfoOffset) decode_sel = SelErrLogInfo;
    if (addr_q == ErrLogAddrLoOffset) decode_sel = SelErrLogAddrLo;
    if (addr_q == ErrLogAddrHiOffset) decode_sel = SelErrLogAddrHi;
    if (addr_q == ErrInjectOffset) decode_sel = SelErrInject;
    if (addr_q == IrqEnableOffset) decode_sel = SelIrqEnable;
    if (addr_q == IrqStatusOffset) decode_sel = SelIrqStatus;

    // Only the build's requester ports have a default partition register
    if (array_hit(addr_q, DefaultPartOffset, Cfg.NumReqPorts, DefaultPartStride)) begin
      decode_sel   = SelDefaultPart;
      decode_index = array_index(addr_q, DefaultPartOffset, $clog2(DefaultPartStride));
    end
    if (array_hit(addr_q, ErrCountOffset, ErrCountCount, ErrCountStride)) begin
      decode_sel   = SelErrCount;
      decode_index = array_index(addr_q, ErrCountOffset, $clog2(ErrCountStride));
    end

    if (array_hit(addr_q, PartWaysOffset, PartWaysCount, PartWaysStride)) begin
      decode_sel   = SelPartWays;
      decode_index = array_index(addr_q, PartWaysOffset, $clog2(PartWaysStride));
    end
    if (array_hit(addr_q, PartDirtyCapOffset, PartDirtyCapCount, PartDirtyCapStride)) begin
      decode_sel   = SelPartDirtyCap;
      decode_index = array_index(addr_q, PartDirtyCapOffset, $clog2(PartDirtyCapStride));
    end
    if (array_hit(addr_q, PartHighWmOffset, PartHighWmCount, PartHighWmStride)) begin
      decode_sel   = SelPartHighWm;
      decode_index = array_index(addr_q, PartHighWmOffset, $clog2(PartHighWmStride));
    end
    if (array_hit(addr_q, PartStashLimitOffset, PartStashLimitCount, PartStashLimitStride)) begin
      decode_sel   = SelPartStashLimit;
      decode_index = array_index(addr_q, PartStashLimitOffset, $clog2(PartStashLimitStride));
    end

    if (array_hit(addr_q, CqwinBaseLoOffset, CqwinBaseLoCount, CqwinBaseLoStride)) begin
      decode_sel   = SelWinBaseLo;
      decode_index = array_index(addr_q, CqwinBaseLoOffset, $clog2(CqwinBaseLoStride));
    end
    if (array_hit(addr_q, CqwinBaseHiOffset, CqwinBaseHiCount, CqwinBaseHiStride)) begin
      decode_sel   = SelWinBaseHi;
      decode_index = array_index(addr_q, CqwinBaseHiOffset, $clog2(CqwinBaseHiStride));
    end
    if (array_hit(addr_q, CqwinCtrlOffset, CqwinCtrlCount, CqwinCtrlStride)) begin
      decode_sel   = SelWinCtrl;
      decode_index = array_index(addr_q, CqwinCtrlOffset, $clog2(CqwinCtrlStride));
    end

    if (array_hit(addr_q, CntValidOffset, CntValidCount, CntValidStride)) begin
      decode_sel   = SelCntValid;
      decode_index = array_index(addr_q, CntValidOffset, $clog2(CntValidStride));
    end
    if (array_hit(addr_q, CntDirtyOffset, CntDirtyCount, CntDirtyStride)) begin
      decode_sel   = SelCntDirty;
      decode_index = array_index(addr_q, CntDirtyOffset, $clog2(CntDirtyStride));
    end
    if (array_hit(addr_q, CntStashOffset, CntStashCount, CntStashStride)) begin
      decode_sel   = SelCntStash;
      decode_index = array_index(addr_q, CntStashOffset, $clog2(CntStashStride));
    end
    if (array_hit(addr_q, CntReadHitOffset, CntReadHitCount, CntReadHitStride)) begin
      decode_sel   = SelCntReadHit;
      decode_index = array_index(addr_q, CntReadHitOffset, $clog2(CntReadHitStride));
    end
    if (array_hit(addr_q, CntReadMissOffset, CntReadMissCount, CntReadMissStride)) begin
      decode_sel   = SelCntReadMiss;
      decode_index = array_index(addr_q, CntReadMissOffset, $clog2(CntReadMissStride));
    end
  end

  // Read mux
  logic [ PartIdWidth-1:0] decode_part;
  logic [RegDataWidth-1:0] part_word;
  logic [RegDataWidth-1:0] window_word;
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
      SelBankmap: begin
        for (int unsigned k = 0; k < NumBankBits; k++) begin
          read_word[BankPosLsb[k]+:BitPosWidth] = bankmap_q.position[k];
          read_word[BankEnLsb[k]] = bankmap_q.enable[k];
        end
      end
      SelDefaultPart: begin
        read_word[DefaultPartPartLsb+:DefaultPartPartWidth] =
            default_part_q[decode_index[PortIdWidth-1:0]];
      end
      SelMaintCmd: begin
        read_word[MaintCmdOpLsb+:MaintCmdOpWidth] = maint_q.op;
        read_word[MaintCmdScopeLsb+:MaintCmdScopeWidth] = maint_q.scope;
        read_word[MaintCmdPartLsb+:MaintCmdPartWidth] = maint_q.part;
      end
      SelMaintStatus: begin
        read_word[MaintStatusBusyLsb] = maint_busy;
        read_word[MaintStatusDoneLsb] = maint_done;
        read_word[MaintStatusFlushDoneLsb] = flush_done;
        read_word[MaintStatusPowerFailLsb] = power_fail_seen;
      end
      SelMaintBaseLo: begin
        read_word[MaintBaseLoAddrLsb+:AddrLoWidth] = maint_q.range_base[AddrLoWidth-1:0];
      end
      SelMaintBaseHi: begin
        read_word[MaintBaseHiAddrLsb+:AddrHiWidth] =
            maint_q.range_base[LineAddrWidth-1:AddrLoWidth];
      end
      SelMaintLimitLo: begin
        read_word[MaintLimitLoAddrLsb+:AddrLoWidth] = maint_q.range_limit[AddrLoWidth-1:0];
      end
      SelMaintLimitHi: begin
        read_word[MaintLimitHiAddrLsb+:AddrHiWidth] =
            maint_q.range_limit[LineAddrWidth-1:AddrLoWidth];
      end
      SelErrStatus: begin
        for (int unsigned k = 0; k < NumErrKinds; k++) begin
          read_word[ErrStatusLsb[k]] = err_status[k];
        end
      end
      SelErrLogInfo: begin
        read_word[ErrLogInfoValidLsb] = err_log.valid;
        read_word[ErrLogInfoKindLsb+:ErrLogInfoKindWidth] = err_log.kind;
        read_word[ErrLogInfoSliceLsb+:ErrLogInfoSliceWidth] = err_log.slice;
        read_word[ErrLogInfoWayLsb+:ErrLogInfoWayWidth] = err_log.way;
        read_word[ErrLogInfoSetLsb+:ErrLogInfoSetWidth] = err_log.set;
      end
      SelErrLogAddrLo: begin
        read_word[ErrLogAddrLoAddrLsb+:AddrLoWidth] = err_log.line[AddrLoWidth-1:0];
      end
      SelErrLogAddrHi: begin
        read_word[ErrLogAddrHiAddrLsb+:AddrHiWidth] = err_log.line[LineAddrWidth-1:AddrLoWidth];
      end
      SelErrInject: begin
        read_word[ErrInjectSliceLsb+:ErrInjectSliceWidth] = inject_q.slice;
        read_word[ErrInjectTagLsb] = inject_q.tag_target;
        read_word[ErrInjectDoubleLsb] = inject_q.double_bit;
      end
      SelErrCount: begin
        for (int unsigned k = 0; k < NumErrKinds; k++) begin
          if (decode_index == IndexWidth'(k)) read_word = err_count[k];
        end
      end
      SelIrqEnable: read_word = irq_enable;
      SelIrqStatus: read_word = irq_status;
      SelPartWays, SelPartDirtyCap, SelPartHighWm, SelPartStashLimit: read_word = part_word;
      SelWinBaseLo, SelWinBaseHi, SelWinCtrl: read_word = window_word;
      SelCntReadHit: read_word = hit_count[decode_part];
      SelCntReadMiss: read_word = miss_count[decode_part];
      default: read_word = '0;
    endcase
  end

  // Per-slice line counts of the selected partition, summed in the check cycle
  logic [NumSlices-1:0][LineCountWidth-1:0] level_d;
  logic [LevelWidth-1:0] level_sum;

  always_comb begin
    for (int unsigned s = 0; s < NumSlices; s++) begin
      unique case (decode_sel)
        SelCntValid: level_d[s] = slice_status_i[s].count[decode_part].valid_lines;
        SelCntDirty: level_d[s] = slice_status_i[s].count[decode_part].dirty_lines;
        SelCntStash: level_d[s] = slice_status_i[s].count[decode_part].stash_lines;
        default: level_d[s] = '0;
      endcase
    end
  end

  always_comb begin
    level_sum = '0;
    for (int unsigned s = 0; s < NumSlices; s++) begin
      level_sum = level_sum + LevelWidth'(level_q[s]);
    end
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
  logic window_err;
  logic [MaintCmdOpWidth-1:0] new_op;
  logic [MaintCmdScopeWidth-1:0] new_scope;

  assign new_op = merged[MaintCmdOpLsb+:MaintCmdOpWidth];
  assign new_scope = merged[MaintCmdScopeLsb+:MaintCmdScopeWidth];

  always_comb begin
    unique case (sel_q)
      SelNone: writable = 1'b0;
      SelId: writable = IdWritable;
      SelVersion: writable = VersionWritable;
      SelGeometry0: writable = Geometry0Writable;
      SelGeometry1: writable = Geometry1Writable;
      SelMaintStatus: writable = MaintStatusWritable;
      SelErrLogAddrLo: writable = ErrLogAddrLoWritable;
      SelErrLogAddrHi: writable = ErrLogAddrHiWritable;
      SelCntValid: writable = CntValidWritable;
      SelCntDirty: writable = CntDirtyWritable;
      SelCntStash: writable = CntStashWritable;
      default: writable = 1'b1;
    endcase
  end

  always_comb begin
    rule_err = 1'b0;
    unique case (sel_q)
      SelBankmap: begin
        for (int unsigned k = 0; k < NumBankBits; k++) begin
          if (merged[BankEnLsb[k]] &&
              ((merged[BankPosLsb[k]+:BitPosWidth] < BankmapPos0Min) ||
               (merged[BankPosLsb[k]+:BitPosWidth] > BankmapPos0Max))) begin
            rule_err = 1'b1;
          end
        end
      end
      SelMaintCmd: begin
        if (maint_busy) rule_err = 1'b1;
        if (new_op > MaintCmdOpFlushAll) rule_err = 1'b1;
        if (new_scope > MaintCmdScopeRange) rule_err = 1'b1;
        if (ones[MaintCmdStartLsb]) begin
          if (power_fail_seen) rule_err = 1'b1;
          if ((new_op != MaintCmdOpFlushAll) && (new_scope == MaintCmdScopeRange) &&
              (maint_q.range_limit < maint_q.range_base)) begin
            rule_err = 1'b1;
          end
        end
      end
      SelMaintBaseLo, SelMaintBaseHi, SelMaintLimitLo, SelMaintLimitHi: rule_err = maint_busy;
      SelErrInject: begin
        rule_err = (int'(merged[ErrInjectSliceLsb+:ErrInjectSliceWidth]) >= NumSlices);
      end
      SelWinBaseLo, SelWinBaseHi, SelWinCtrl: rule_err = window_err;
      default: rule_err = 1'b0;
    endcase
  end

  logic all_empty;

  always_comb begin
    all_empty = 1'b1;
    for (int unsigned s = 0; s < NumSlices; s++) begin
      all_empty = all_empty && slice_status_i[s].empty;
    end
  end

  // Transfer sequence
  logic setup;
  logic check_err;
  logic commit;
  logic cap_apply;
  logic cap_violation;
  logic cap_restore;

  assign setup = apb_req_i.psel && !apb_req_i.penable;
  assign check_err = (sel_q == SelNone) || (write_q && (!writable || rule_err));
  assign commit = (state_q == StRespond) && write_q && !err_q;
  assign cap_apply = (state_q == StCheck) && write_q && !check_err && (sel_q == SelPartDirtyCap);
  assign cap_restore = (state_q == StSettle) && (wait_q == '0) && cap_violation;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      addr_q <= '0;
      write_q <= 1'b0;
      wdata_q <= '0;
      strb_q <= '0;
      sel_q <= SelNone;
      index_q <= '0;
      rdata_q <= '0;
      value_q <= '0;
      ones_q <= '0;
      err_q <= 1'b0;
      level_q <= '0;
      wait_q <= '0;
      idle_seen_q <= 1'b0;
      hold_q <= 1'b0;
      bankmap_q <= '0;
    end else begin
      unique case (state_q)
        StIdle: begin
          if (setup) begin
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
          level_q <= level_d;
          state_q <= StCheck;
        end

        StCheck: begin
          value_q <= merged;
          ones_q  <= ones;
          err_q   <= check_err;
          if ((sel_q == SelCntValid) || (sel_q == SelCntDirty) || (sel_q == SelCntStash)) begin
            rdata_q <= RegDataWidth'(level_sum);
          end
          if (write_q && !check_err && (sel_q == SelBankmap)) begin
            hold_q <= 1'b1;
            wait_q <= WaitWidth'(DrainSettleCycles);
            idle_seen_q <= 1'b0;
            state_q <= StDrain;
          end else if (cap_apply) begin
            wait_q  <= WaitWidth'(CapSettleCycles);
            state_q <= StSettle;
          end else begin
            state_q <= StRespond;
          end
        end

        // Commit once idle_i has been high for two cycles in a row
        StDrain: begin
          if (wait_q != '0) begin
            wait_q <= wait_q - 1'b1;
          end else if (!idle_i) begin
            idle_seen_q <= 1'b0;
          end else if (!idle_seen_q) begin
            idle_seen_q <= 1'b1;
          end else begin
            if (all_empty) begin
              for (int unsigned k = 0; k < NumBankBits; k++) begin
                bankmap_q.enable[k]   <= value_q[BankEnLsb[k]];
                bankmap_q.position[k] <= value_q[BankPosLsb[k]+:BitPosWidth];
              end
            end else begin
              err_q <= 1'b1;
            end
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

        // The ports see the new map before hold_requests falls
        StRespond: begin
          hold_q  <= 1'b0;
          state_q <= StIdle;
        end

        default: state_q <= StIdle;
      endcase
    end
  end

  // Registers held here
  logic start_commit;

  assign start_commit = commit && (sel_q == SelMaintCmd) && ones_q[MaintCmdStartLsb];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      default_part_q <= '0;
      maint_q <= '0;
      inject_q <= '0;
    end else begin
      maint_q.start <= start_commit;
      inject_q.arm  <= commit && (sel_q == SelErrInject);
      if (commit) begin
        unique case (sel_q)
          SelDefaultPart: begin
            default_part_q[index_q[PortIdWidth-1:0]] <=
                value_q[DefaultPartPartLsb+:DefaultPartPartWidth];
          end
          SelMaintCmd: begin
            maint_q.op <= hyd_maint_op_e'(value_q[MaintCmdOpLsb+:MaintCmdOpWidth]);
            maint_q.scope <= hyd_maint_scope_e'(value_q[MaintCmdScopeLsb+:MaintCmdScopeWidth]);
            maint_q.part <= value_q[MaintCmdPartLsb+:MaintCmdPartWidth];
          end
          SelMaintBaseLo: begin
            maint_q.range_base[AddrLoWidth-1:0] <= value_q[MaintBaseLoAddrLsb+:AddrLoWidth];
          end
          SelMaintBaseHi: begin
            maint_q.range_base[LineAddrWidth-1:AddrLoWidth] <=
                value_q[MaintBaseHiAddrLsb+:AddrHiWidth];
          end
          SelMaintLimitLo: begin
            maint_q.range_limit[AddrLoWidth-1:0] <= value_q[MaintLimitLoAddrLsb+:AddrLoWidth];
          end
          SelMaintLimitHi: begin
            maint_q.range_limit[LineAddrWidth-1:AddrLoWidth] <=
                value_q[MaintLimitHiAddrLsb+:AddrHiWidth];
          end
          SelErrInject: begin
            inject_q.slice <= value_q[ErrInjectSliceLsb+:ErrInjectSliceWidth];
            inject_q.tag_target <= value_q[ErrInjectTagLsb];
            inject_q.double_bit <= value_q[ErrInjectDoubleLsb];
          end
          default: ;
        endcase
      end
    end
  end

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

  // Maintenance status
  logic [NumSlices-1:0] slice_maint_done;
  logic [NumSlices-1:0] slice_flush_done;

  always_comb begin
    for (int unsigned s = 0; s < NumSlices; s++) begin
      slice_maint_done[s] = slice_status_i[s].maint_done;
      slice_flush_done[s] = slice_status_i[s].flush_done;
    end
  end

  hyd_regs_maint #(
      .Cfg(Cfg)
  ) u_maint (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .start_i          (start_commit),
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
  logic [NumErrKinds-1:0] status_clear;
  logic [NumErrKinds-1:0] count_clear;

  always_comb begin
    for (int unsigned s = 0; s < NumSlices; s++) begin
      slice_err[s] = slice_status_i[s].err;
    end
    for (int unsigned k = 0; k < NumErrKinds; k++) begin
      status_clear[k] = commit && (sel_q == SelErrStatus) && ones_q[ErrStatusLsb[k]];
      count_clear[k]  = commit && (sel_q == SelErrCount) && (index_q == IndexWidth'(k));
    end
  end

  hyd_regs_errors #(
      .Cfg(Cfg)
  ) u_errors (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .slice_err_i    (slice_err),
      .mem_err_i      (mem_err_i),
      .maint_done_i   (maint_finish),
      .flush_done_i   (flush_rise),
      .power_fail_i   (power_fail_rise),
      .status_clear_i (status_clear),
      .log_clear_i    (commit && (sel_q == SelErrLogInfo) && ones_q[ErrLogInfoValidLsb]),
      .count_clear_i  (count_clear),
      .irq_enable_we_i(commit && (sel_q == SelIrqEnable)),
      .irq_enable_i   (value_q),
      .irq_clear_i    ((commit && (sel_q == SelIrqStatus)) ? ones_q : '0),
      .status_o       (err_status),
      .log_o          (err_log),
      .count_o        (err_count),
      .irq_enable_o   (irq_enable),
      .irq_status_o   (irq_status),
      .irq_o          (irq_o)
  );

  // Partition counters
  logic [NumSlices-1:0][NumPartitions-1:0] read_hit;
  logic [NumSlices-1:0][NumPartitions-1:0] read_miss;
  logic [NumPartitions-1:0] hit_clear;
  logic [NumPartitions-1:0] miss_clear;

  always_comb begin
    for (int unsigned s = 0; s < NumSlices; s++) begin
      read_hit[s]  = slice_status_i[s].read_hit;
      read_miss[s] = slice_status_i[s].read_miss;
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
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .read_hit_i  (read_hit),
      .read_miss_i (read_miss),
      .hit_clear_i (hit_clear),
      .miss_clear_i(miss_clear),
      .hit_count_o (hit_count),
      .miss_count_o(miss_count)
  );

  // Outputs
  always_comb begin
    reg_cfg_o = '0;
    reg_cfg_o.bankmap = bankmap_q;
    reg_cfg_o.part = part_cfg;
    reg_cfg_o.window = window_cfg;
    reg_cfg_o.default_part = default_part_q;
    reg_cfg_o.maint = maint_q;
    reg_cfg_o.inject = inject_q;
    reg_cfg_o.hold_requests = hold_q;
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

  // One-cycle pulses
  a_start_one_cycle :
  assert property (maint_q.start |=> !maint_q.start);
  a_arm_one_cycle :
  assert property (inject_q.arm |=> !inject_q.arm);

  // Maintenance command held while an operation runs
  a_maint_stable :
  assert property (maint_busy |=> $stable(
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

  // Requests are held only by a bank map write, and released with its response
  a_hold_released :
  assert property (state_q == StIdle |-> !hold_q);
  a_hold_only_for_bankmap :
  assert property (hold_q |-> sel_q == SelBankmap);
  a_bankmap_only_under_hold :
  assert property (!hold_q |=> $stable(bankmap_q));
`endif

endmodule
