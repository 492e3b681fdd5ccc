// Slice-side record of the MSHRs for maintenance marks and window events
//
// We follow each MSHR from its allocation to its fill pass through the bank
// updates: written bytes, owner partition, line and the window event of any
// untagged write merged into it. When an operation starts, the MSHRs in its
// scope get their mark here and in the MSHR file. A written or marked MSHR
// counts as retired once its fill pass has reached S3, where its line enters
// the write-back buffer.
module hyd_flush_marks
  import hyd_pkg::*;
  import hyd_slice_pkg::*;
#(
    parameter hyd_cfg_t Cfg = HydArrayCfg
) (
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    input  hyd_bankmap_t                                         bankmap_i,
    input  hyd_mshr_upd_t  [BanksPerSlice-1:0]                   upd_i,
    input  logic           [BanksPerSlice-1:0]                   pass_done_i,
    input  logic           [BanksPerSlice-1:0][MshrIdxWidth-1:0] pass_idx_i,
    input  logic                                                 mark_i,
    input  logic                                                 mark_reads_i,
    input  hyd_maint_cmd_t                                       cmd_i,
    output logic           [ Cfg.NumMshrs-1:0]                   flush_mark_o,
    output logic                                                 marked_any_o,
    output logic                                                 written_any_o,
    input  logic           [BanksPerSlice-1:0][MshrIdxWidth-1:0] view_idx_i,
    output hyd_pass_info_t [BanksPerSlice-1:0]                   pass_info_o
);

  localparam int unsigned NumMshrs = Cfg.NumMshrs;
  localparam int unsigned IdxBits = $clog2(NumMshrs);
  localparam int unsigned RetireDelay = 2;

  logic [NumMshrs-1:0] open_q;
  logic [NumMshrs-1:0] written_q;
  logic [NumMshrs-1:0] mark_q;
  logic [NumMshrs-1:0] mark_inv_q;
  logic [NumMshrs-1:0] event_en_q;
  logic [NumMshrs-1:0][EventIdWidth-1:0] event_id_q;
  logic [NumMshrs-1:0][PartIdWidth-1:0] part_q;
  logic [NumMshrs-1:0][LineAddrWidth-1:0] line_q;
  logic [RetireDelay-1:0][BanksPerSlice-1:0] retire_valid_q;
  logic [RetireDelay-1:0][BanksPerSlice-1:0][IdxBits-1:0] retire_idx_q;
  logic [NumMshrs-1:0] in_scope;
  logic [NumMshrs-1:0] retire;

  // Scope of the starting operation
  always_comb begin
    for (int unsigned i = 0; i < NumMshrs; i++) begin
      automatic logic [LineAddrWidth-1:0] real_line = line_unhash(line_q[i], bankmap_i);
      automatic logic part_ok = (cmd_i.scope != ScopePart) || (part_q[i] == cmd_i.part);
      automatic
      logic
      range_ok = (cmd_i.scope != ScopeRange) ||
          ((real_line >= cmd_i.range_base) && (real_line <= cmd_i.range_limit));
      in_scope[i] = open_q[i] && (written_q[i] || mark_reads_i) && part_ok && range_ok;
    end
  end

  assign flush_mark_o = mark_i ? in_scope : '0;

  always_comb begin
    retire = '0;
    for (int unsigned bank = 0; bank < BanksPerSlice; bank++) begin
      if (retire_valid_q[RetireDelay-1][bank]) begin
        retire[retire_idx_q[RetireDelay-1][bank]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
      written_q <= '0;
      mark_q <= '0;
      mark_inv_q <= '0;
      event_en_q <= '0;
      retire_valid_q <= '0;
      retire_idx_q <= '0;
    end else begin
      retire_valid_q[0] <= pass_done_i;
      for (int unsigned bank = 0; bank < BanksPerSlice; bank++) begin
        retire_idx_q[0][bank] <= IdxBits'(pass_idx_i[bank]);
      end
      for (int unsigned stage = 1; stage < RetireDelay; stage++) begin
        retire_valid_q[stage] <= retire_valid_q[stage-1];
        retire_idx_q[stage]   <= retire_idx_q[stage-1];
      end

      for (int unsigned i = 0; i < NumMshrs; i++) begin
        if (retire[i]) begin
          written_q[i] <= 1'b0;
          mark_q[i] <= 1'b0;
          mark_inv_q[i] <= 1'b0;
        end
        if (flush_mark_o[i]) begin
          mark_q[i] <= 1'b1;
          mark_inv_q[i] <= mark_reads_i;
        end
      end

      for (int unsigned bank = 0; bank < BanksPerSlice; bank++) begin
        automatic logic [IdxBits-1:0] idx = IdxBits'(upd_i[bank].idx);
        if (pass_done_i[bank]) begin
          open_q[IdxBits'(pass_idx_i[bank])] <= 1'b0;
        end
        if (upd_i[bank].alloc) begin
          open_q[idx] <= 1'b1;
          written_q[idx] <= upd_i[bank].write;
          mark_q[idx] <= 1'b0;
          mark_inv_q[idx] <= 1'b0;
          event_en_q[idx] <= upd_i[bank].write && upd_i[bank].event_en;
        end else if (upd_i[bank].merge && upd_i[bank].write) begin
          written_q[idx] <= 1'b1;
          if (upd_i[bank].event_en) begin
            event_en_q[idx] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned bank = 0; bank < BanksPerSlice; bank++) begin
      automatic logic [IdxBits-1:0] idx = IdxBits'(upd_i[bank].idx);
      if (upd_i[bank].alloc) begin
        part_q[idx] <= upd_i[bank].part;
        line_q[idx] <= upd_i[bank].line;
      end
      if ((upd_i[bank].alloc || upd_i[bank].merge) && upd_i[bank].write &&
          upd_i[bank].event_en) begin
        event_id_q[idx] <= upd_i[bank].event_id;
      end
    end
  end

  assign marked_any_o  = mark_q != '0;
  assign written_any_o = written_q != '0;

  for (genvar bank = 0; bank < BanksPerSlice; bank++) begin : gen_view
    logic [IdxBits-1:0] idx;
    assign idx = IdxBits'(view_idx_i[bank]);
    assign pass_info_o[bank] = '{
            mark: mark_q[idx],
            mark_inv: mark_inv_q[idx],
            event_en: event_en_q[idx],
            event_id: event_id_q[idx]
        };
  end

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  for (genvar bank = 0; bank < BanksPerSlice; bank++) begin : gen_assert
    assert property (upd_i[bank].alloc |-> !open_q[IdxBits'(upd_i[bank].idx)])
    else $error("hyd_flush_marks: MSHR allocated while still open");
    assert property (pass_done_i[bank] |-> open_q[IdxBits'(pass_idx_i[bank])])
    else $error("hyd_flush_marks: fill pass of an MSHR that is not open");
  end
  assert property (mark_q != '0 |-> $past(mark_i) || $past(mark_q != '0))
  else $error("hyd_flush_marks: mark without an operation start");
`endif

endmodule
