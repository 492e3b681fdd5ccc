// Data stages of one bank, S2 to S4, with the bank's data array
//
// S2 reads or writes the data array, S3 sees the corrected line, installs a
// fill and hands victims, cleaned lines and written-through lines to the
// write-back buffer, and S4 returns a read or writes the merged words of a
// partial write. Window events of hits and installs leave at S4; an event that
// must wait for a write's B leaves at S3 with that write.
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
  localparam int unsigned DataIndexBits = BankSetBits + WayBits;

  function automatic logic [SetIdxWidth-1:0] slice_set(logic [LineAddrWidth-1:0] line);
    return SetIdxWidth'(line[SliceBits+:SetBits]);
  endfunction

  function automatic logic [DataIndexBits-1:0] line_index(hyd_stage_t stage);
    return {BankSetBits'(stage.set), WayBits'(stage.way)};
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

  logic data_req;
  logic data_we;
  logic [DataIndexBits-1:0] data_index;
  logic [WordsPerLine-1:0] data_word_we;
  logic [LineDataWidth-1:0] data_wdata;
  logic [WordsPerLine-1:0] data_wpoison;
  logic [1:0] data_inject;
  logic [LineDataWidth-1:0] data_rdata;
  logic [WordsPerLine-1:0] data_rsingle;
  logic [WordsPerLine-1:0] data_rdouble;
  logic s2_data_read;
  logic s2_data_write;
  logic s3_data_write;
  logic s4_data_write;
  logic [LineDataWidth-1:0] merged_data;
  logic [WordsPerLine-1:0] merged_word_we;
  logic [WordsPerLine-1:0] merged_poison;

  // Data array, one access a cycle by the issue reservation
  assign s2_data_read  = s2_i.valid && s2_i.data_read;
  assign s2_data_write = s2_i.valid && s2_i.data_write;
  assign s3_data_write = s3_q.valid && s3_q.install;
  assign s4_data_write = s4_q.valid && s4_q.merge_write;

  always_comb begin
    data_req = s2_data_read || s2_data_write || s3_data_write || s4_data_write;
    data_we = s2_data_write || s3_data_write || s4_data_write;
    data_index = line_index(s2_i);
    data_word_we = '0;
    data_wdata = s2_data_i;
    data_wpoison = '0;
    if (s2_data_write) begin
      for (int unsigned word = 0; word < WordsPerLine; word++) begin
        data_word_we[word] = |s2_mask_i[word*8+:8];
      end
    end else if (s3_data_write) begin
      data_index   = line_index(s3_q);
      data_word_we = '1;
      data_wdata   = s3_data_q;
      data_wpoison = s3_poison_q;
    end else if (s4_data_write) begin
      data_index   = line_index(s4_q);
      data_word_we = s4_word_we_q;
      data_wdata   = s4_data_q;
      data_wpoison = s4_poison_q;
    end
    data_inject = data_we ? inject_data_i : 2'd0;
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
      .Cfg(Cfg)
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
  assign rd_line_o = '{tag: s4_q.tag, err: s4_err_q, data: s4_data_q};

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

  assert property ($onehot0({s2_data_read || s2_data_write, s3_data_write, s4_data_write}))
  else $error("hyd_data_pipe: data array used twice in one cycle");
  assert property (s3_q.valid |-> $onehot0({s3_q.victim_wb, s3_q.write_through, s3_q.wt_hit}))
  else $error("hyd_data_pipe: two lines for the write-back buffer in one pass");
  assert property (wbb_write_o |-> wbb_pass_end_o)
  else $error("hyd_data_pipe: write-back line without a reserved entry");
  assert property (data_write_q == data_we)
  else $error("hyd_data_pipe: registered array write differs from the write");
  assert property (s3_q.valid && s3_q.wt_hit |-> s3_q.merge_write || s3_q.data_write)
  else $error("hyd_data_pipe: written-through hit without data");
`endif

endmodule
