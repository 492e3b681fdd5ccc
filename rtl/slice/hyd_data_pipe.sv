// Data stages of one bank, S2 to S4, with the bank's data array
//
// S2 reads or writes the data array, S3 sees the corrected line, installs a
// fill and hands victims, cleaned lines and written-through lines to the
// write-back buffer, and S4 returns a read or writes the merged words of a
// partial write. Each stage's access goes to the sub-bank of its set, and the
// two sub-banks take one access each per cycle. Window events of hits and
// installs leave at S4; an event that must wait for a write's B leaves at S3
// with that write.
module hyd_data_pipe
  import hyd_pkg::*;
  import hyd_slice_pkg::*;
#(
    parameter hyd_cfg_t Cfg = HydArrayCfg,
    parameter int unsigned SliceId = 0
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  hyd_reg_cfg_t                       reg_cfg_i,
    input  hyd_stage_t                         s2_i,
    input  logic                               s2_data_write_next_i,
    input  logic           [LineMaskWidth-1:0] s2_mask_i,
    input  logic           [LineDataWidth-1:0] s2_data_i,
    input  logic           [ WordsPerLine-1:0] s2_poison_i,
    input  logic           [              1:0] inject_data_i,
    output logic                               data_write_o,
    output logic                               wbb_pass_end_o,
    output logic                               wbb_write_o,
    output hyd_wb_req_t                        wbb_line_o,
    output logic                               rd_push_o,
    output logic           [  PortIdWidth-1:0] rd_port_o,
    output hyd_rsp_line_t                      rd_line_o,
    output hyd_err_event_t                     data_err_o,
    output logic           [    NumEvents-1:0] event_o,
    output logic                               event_after_b_o,
    output logic           [ EventIdWidth-1:0] event_after_b_id_o,
    output logic           [              1:0] stage_valid_o,
    output logic                               write_busy_o
);

  localparam int unsigned NumWays = Cfg.NumWays;
  localparam int unsigned WayBits = $clog2(NumWays);
  localparam int unsigned SliceBits = $clog2(Cfg.NumSlices);
  localparam int unsigned SetBits = $clog2(Cfg.SetsPerSlice);
  localparam int unsigned BankSetBits = SetBits - 1;
  localparam int unsigned SubBankBits = $clog2(SubBanks);
  localparam int unsigned SubIndexBits = BankSetBits - SubBankBits + WayBits;

  function automatic logic [SetIdxWidth-1:0] slice_set(logic [LineAddrWidth-1:0] line);
    return SetIdxWidth'(line[SliceBits+:SetBits]);
  endfunction

  // The low bits of the bank set pick the sub-bank, the rest and the way the line in it
  function automatic logic [SubBankBits-1:0] stage_sub_bank(hyd_stage_t stage);
    return stage.set[SubBankBits-1:0];
  endfunction

  function automatic logic [SubIndexBits-1:0] line_index(hyd_stage_t stage);
    return {(BankSetBits - SubBankBits)'(stage.set >> SubBankBits), WayBits'(stage.way)};
  endfunction

  hyd_stage_t s3_q;
  hyd_stage_t s4_q;
  logic [LineMaskWidth-1:0] s3_mask_q;
  logic [LineDataWidth-1:0] s3_data_q;
  logic [WordsPerLine-1:0] s3_poison_q;
  logic [LineDataWidth-1:0] s4_data_q;
  logic [WordsPerLine-1:0] s4_word_we_q;
  logic [WordsPerLine-1:0] s4_poison_q;
  logic s4_err_q;

  logic s2_data_read;
  logic s2_data_write;
  logic s3_data_write;
  logic s4_data_write;
  logic [WordsPerLine-1:0] s2_word_we;
  logic [SubBanks-1:0] s2_access;
  logic [SubBanks-1:0] s3_access;
  logic [SubBanks-1:0] s4_access;
  logic [SubBanks-1:0] data_req;
  logic [SubBanks-1:0] data_we;
  logic [SubBanks-1:0][SubIndexBits-1:0] data_index;
  logic [SubBanks-1:0][WordsPerLine-1:0] data_word_we;
  logic [SubBanks-1:0][LineDataWidth-1:0] data_wdata;
  logic [SubBanks-1:0][WordsPerLine-1:0] data_wpoison;
  logic [SubBanks-1:0][1:0] data_inject;
  logic inject_taken;
  logic [LineDataWidth-1:0] data_rdata;
  logic [WordsPerLine-1:0] data_rsingle;
  logic [WordsPerLine-1:0] data_rdouble;
  logic [LineDataWidth-1:0] merged_data;
  logic [WordsPerLine-1:0] merged_word_we;
  logic [WordsPerLine-1:0] merged_poison;

  // Data array accesses of the three stages
  assign s2_data_read  = s2_i.valid && s2_i.data_read;
  assign s2_data_write = s2_i.valid && s2_i.data_write;
  assign s3_data_write = s3_q.valid && s3_q.install;
  assign s4_data_write = s4_q.valid && s4_q.merge_write;

  always_comb begin
    for (int unsigned word = 0; word < WordsPerLine; word++) begin
      s2_word_we[word] = |s2_mask_i[word*8+:8];
    end
  end

  // Sub-bank ports, one access each a cycle by the issue reservation
  always_comb begin
    for (int unsigned sub = 0; sub < SubBanks; sub++) begin
      s2_access[sub] = (s2_data_read || s2_data_write) &&
          (stage_sub_bank(s2_i) == SubBankBits'(sub));
      s3_access[sub] = s3_data_write && (stage_sub_bank(s3_q) == SubBankBits'(sub));
      s4_access[sub] = s4_data_write && (stage_sub_bank(s4_q) == SubBankBits'(sub));
      data_req[sub] = s2_access[sub] || s3_access[sub] || s4_access[sub];
      data_we[sub] = (s2_access[sub] && s2_data_write) || s3_access[sub] || s4_access[sub];
      data_index[sub] = line_index(s2_i);
      data_word_we[sub] = '0;
      data_wdata[sub] = s2_data_i;
      data_wpoison[sub] = '0;
      if (s2_access[sub]) begin
        data_word_we[sub] = s2_data_write ? s2_word_we : '0;
      end else if (s3_access[sub]) begin
        data_index[sub]   = line_index(s3_q);
        data_word_we[sub] = '1;
        data_wdata[sub]   = s3_data_q;
        data_wpoison[sub] = s3_poison_q;
      end else if (s4_access[sub]) begin
        data_index[sub]   = line_index(s4_q);
        data_word_we[sub] = s4_word_we_q;
        data_wdata[sub]   = s4_data_q;
        data_wpoison[sub] = s4_poison_q;
      end
    end
  end

  // An armed error goes into one write only, the lowest sub-bank's
  always_comb begin
    inject_taken = 1'b0;
    for (int unsigned sub = 0; sub < SubBanks; sub++) begin
      data_inject[sub] = 2'd0;
      if (data_we[sub] && !inject_taken) begin
        data_inject[sub] = inject_data_i;
        inject_taken = 1'b1;
      end
    end
  end

  // Whether the array is written in this cycle, from a flop, for the error
  // injection of the other bank
  logic data_write_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_write_q <= 1'b0;
    end else begin
      data_write_q <= s2_data_write_next_i || (s2_i.valid && s2_i.install) ||
          (s3_q.valid && s3_q.merge_write);
    end
  end

  assign data_write_o = data_write_q;

  hyd_data_array #(
      .Cfg(Cfg),
      .SubBanks(SubBanks)
  ) u_data_array (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(data_req),
      .we_i(data_we),
      .index_i(data_index),
      .word_we_i(data_word_we),
      .wdata_i(data_wdata),
      .wpoison_i(data_wpoison),
      .inject_i(data_inject),
      .rdata_o(data_rdata),
      .rsingle_o(data_rsingle),
      .rdouble_o(data_rdouble)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_q <= '0;
      s4_q <= '0;
    end else begin
      s3_q <= s2_i;
      s4_q <= s3_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_i.valid) begin
      s3_mask_q   <= s2_mask_i;
      s3_data_q   <= s2_data_i;
      s3_poison_q <= s2_poison_i;
    end
  end

  // S3: merge a partial write into the corrected line
  always_comb begin
    for (int unsigned word = 0; word < WordsPerLine; word++) begin
      automatic logic [7:0] bytes = s3_mask_q[word*8+:8];
      for (int unsigned byte_idx = 0; byte_idx < 8; byte_idx++) begin
        merged_data[(word*8+byte_idx)*8+:8] = bytes[byte_idx] ?
            s3_data_q[(word*8+byte_idx)*8+:8] : data_rdata[(word*8+byte_idx)*8+:8];
      end
      merged_word_we[word] = |bytes;
      merged_poison[word]  = data_rdouble[word] && (bytes != 8'hff);
    end
  end

  always_ff @(posedge clk_i) begin
    if (s3_q.valid) begin
      s4_data_q <= s3_q.merge_write ? merged_data : data_rdata;
      s4_word_we_q <= merged_word_we;
      s4_poison_q <= merged_poison;
      s4_err_q <= s3_q.rsp_err || (s3_q.data_read && (|data_rdouble));
    end
  end

  // Line for the write-back buffer: a victim or cleaned line from the array,
  // the MSHR's merged line, or a written-through hit. Only a failed fill
  // leaves a partial byte mask.
  always_comb begin
    wbb_write_o = s3_q.valid && (s3_q.victim_wb || s3_q.write_through || s3_q.wt_hit);
    wbb_line_o.line = s3_q.line;
    wbb_line_o.mask = '1;
    wbb_line_o.poison = s3_poison_q;
    wbb_line_o.data = s3_data_q;
    if (s3_q.victim_wb) begin
      wbb_line_o.line   = s3_q.victim_line;
      wbb_line_o.poison = data_rdouble;
      wbb_line_o.data   = data_rdata;
    end else if (s3_q.wt_hit) begin
      wbb_line_o.poison = s3_q.merge_write ? merged_poison : '0;
      wbb_line_o.data   = s3_q.merge_write ? merged_data : s3_data_q;
    end else if (s3_q.partial_wb) begin
      wbb_line_o.mask = s3_mask_q;
    end
  end

  assign wbb_pass_end_o = s3_q.valid && s3_q.reserved;
  assign event_after_b_o = s3_q.valid && s3_q.event_after_b;
  assign event_after_b_id_o = s3_q.event_id;

  always_comb begin
    data_err_o = '0;
    data_err_o.valid = s3_q.valid && s3_q.data_read && ((|data_rsingle) || (|data_rdouble));
    data_err_o.kind = (|data_rdouble) ? ErrDataDouble : ErrDataSingle;
    data_err_o.slice = SliceIdWidth'(SliceId);
    data_err_o.set = slice_set(s3_q.victim_wb ? s3_q.victim_line : s3_q.line);
    data_err_o.way = 4'(s3_q.way);
    data_err_o.line = line_unhash(s3_q.victim_wb ? s3_q.victim_line : s3_q.line, reg_cfg_i.bankmap);
  end

  // S4: read response and window event
  assign rd_push_o = s4_q.valid && s4_q.respond;
  assign rd_port_o = s4_q.port;
  assign rd_line_o = '{
          tag: s4_q.tag,
          age: s4_q.age,
          crit_beat: s4_q.crit_beat,
          err: s4_err_q,
          data: s4_data_q
      };

  always_comb begin
    event_o = '0;
    if (s4_q.valid && s4_q.event_pulse) begin
      event_o[s4_q.event_id] = 1'b1;
    end
  end

  assign stage_valid_o = {s4_q.valid, s3_q.valid};
  assign write_busy_o  = s3_q.valid && (s3_q.op == OpWrite);

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  for (genvar sub = 0; sub < SubBanks; sub++) begin : gen_sub_bank_check
    assert property ($onehot0({s2_access[sub], s3_access[sub], s4_access[sub]}))
    else $error("hyd_data_pipe: data sub-bank %0d used twice in one cycle", sub);
  end
  assert property (s2_i.valid |-> stage_sub_bank(s2_i) == sub_bank(Cfg, s2_i.line))
  else $error("hyd_data_pipe: S2 set and line name different sub-banks");
  assert property (s3_q.valid |-> $onehot0({s3_q.victim_wb, s3_q.write_through, s3_q.wt_hit}))
  else $error("hyd_data_pipe: two lines for the write-back buffer in one pass");
  assert property (wbb_write_o |-> wbb_pass_end_o)
  else $error("hyd_data_pipe: write-back line without a reserved entry");
  assert property (data_write_q == (data_we != '0))
  else $error("hyd_data_pipe: registered array write differs from the write");
  assert property (s3_q.valid && s3_q.wt_hit |-> s3_q.merge_write || s3_q.data_write)
  else $error("hyd_data_pipe: written-through hit without data");
`endif

endmodule
