// Line buffers of the MSHR file, held in one-read one-write RAMs
//
// Written bytes and fill data go to separate RAMs, and the written-byte mask
// that the MSHR file keeps in flops picks between them when a line is read, so
// a fill beat never has to be merged around bytes that a request wrote. Each
// bank has a RAM of its own for written bytes, because both banks can merge in
// one cycle, while fill beats and copies from the write-back buffer share the
// fill RAM. One line is read per cycle and appears the cycle after.
module hyd_mshr_line_buf
  import hyd_pkg::*;
  import hyd_slice_pkg::*;
#(
    parameter hyd_cfg_t Cfg = HydArrayCfg
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic [BanksPerSlice-1:0]                    write_valid_i,
    input  logic [BanksPerSlice-1:0][ MshrIdxWidth-1:0] write_idx_i,
    input  logic [BanksPerSlice-1:0][LineMaskWidth-1:0] write_mask_i,
    input  logic [BanksPerSlice-1:0][LineDataWidth-1:0] write_data_i,
    input  logic                                        fill_valid_i,
    input  logic [ MshrIdxWidth-1:0]                    fill_idx_i,
    input  logic                                        fill_beat_i,
    input  logic [    DataWidth-1:0]                    fill_data_i,
    output logic                                        copy_ok_o,
    input  logic                                        copy_start_i,
    input  logic [ MshrIdxWidth-1:0]                    copy_idx_i,
    input  logic [LineDataWidth-1:0]                    copy_data_i,
    output logic                                        copy_land_o,
    output logic [ MshrIdxWidth-1:0]                    copy_land_idx_o,
    input  logic                                        read_i,
    input  logic [ MshrIdxWidth-1:0]                    read_idx_i,
    input  logic                                        read_bank_i,
    output logic [ MshrIdxWidth-1:0]                    read_idx_o,
    input  logic [LineMaskWidth-1:0]                    read_written_i,
    output logic [LineDataWidth-1:0]                    read_data_o
);

  localparam int unsigned NumMshrs = Cfg.NumMshrs;
  localparam int unsigned IdxBits = $clog2(NumMshrs);

  // Copy landing and the held fill beat
  logic                                        copy_pend_q;
  logic [      IdxBits-1:0]                    copy_idx_q;
  logic                                        hold_valid_q;
  logic [      IdxBits-1:0]                    hold_idx_q;
  logic                                        hold_beat_q;
  logic [    DataWidth-1:0]                    hold_data_q;
  logic                                        hold_next;

  // Fill RAM write port
  logic                                        fill_we;
  logic [      IdxBits-1:0]                    fill_waddr;
  logic [ BeatsPerLine-1:0]                    fill_wmask;
  logic [LineDataWidth-1:0]                    fill_wdata;

  // Read side
  logic [      IdxBits-1:0]                    read_addr;
  logic [      IdxBits-1:0]                    read_idx_q;
  logic                                        read_bank_q;
  logic [BanksPerSlice-1:0][LineDataWidth-1:0] written_rdata;
  logic [LineDataWidth-1:0]                    fill_rdata;
  logic [LineDataWidth-1:0]                    written_line;

  // A beat that meets a copy write, or a beat still waiting, is held for one
  // cycle. The held beat always goes in next, so it never waits longer, and a
  // copy starts only when its data will find the port free.
  assign hold_next = fill_valid_i && (copy_pend_q || hold_valid_q);
  assign copy_ok_o = !hold_next;

  always_comb begin
    fill_we = copy_pend_q || hold_valid_q || fill_valid_i;
    fill_waddr = IdxBits'(fill_idx_i);
    fill_wmask = '0;
    fill_wmask[fill_beat_i] = 1'b1;
    fill_wdata = {BeatsPerLine{fill_data_i}};
    if (copy_pend_q) begin
      fill_waddr = copy_idx_q;
      fill_wmask = '1;
      fill_wdata = copy_data_i;
    end else if (hold_valid_q) begin
      fill_waddr = hold_idx_q;
      fill_wmask = '0;
      fill_wmask[hold_beat_q] = 1'b1;
      fill_wdata = {BeatsPerLine{hold_data_q}};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_pend_q  <= 1'b0;
      copy_idx_q   <= '0;
      hold_valid_q <= 1'b0;
      hold_idx_q   <= '0;
      hold_beat_q  <= 1'b0;
    end else begin
      copy_pend_q  <= copy_start_i;
      hold_valid_q <= hold_next;
      if (copy_start_i) begin
        copy_idx_q <= IdxBits'(copy_idx_i);
      end
      if (hold_next) begin
        hold_idx_q  <= IdxBits'(fill_idx_i);
        hold_beat_q <= fill_beat_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (hold_next) begin
      hold_data_q <= fill_data_i;
    end
  end

  assign copy_land_o = copy_pend_q;
  assign copy_land_idx_o = MshrIdxWidth'(copy_idx_q);

  // RAMs
  assign read_addr = IdxBits'(read_idx_i);

  for (genvar bank = 0; bank < BanksPerSlice; bank++) begin : gen_written
    hyd_ram_1r1w #(
        .Depth(NumMshrs),
        .Width(LineDataWidth),
        .MaskWidth(LineMaskWidth)
    ) u_written_ram (
        .clk_i  (clk_i),
        .re_i   (read_i),
        .raddr_i(read_addr),
        .rdata_o(written_rdata[bank]),
        .we_i   (write_valid_i[bank]),
        .waddr_i(IdxBits'(write_idx_i[bank])),
        .wmask_i(write_mask_i[bank]),
        .wdata_i(write_data_i[bank])
    );
  end

  hyd_ram_1r1w #(
      .Depth(NumMshrs),
      .Width(LineDataWidth),
      .MaskWidth(BeatsPerLine)
  ) u_fill_ram (
      .clk_i  (clk_i),
      .re_i   (read_i),
      .raddr_i(read_addr),
      .rdata_o(fill_rdata),
      .we_i   (fill_we),
      .waddr_i(fill_waddr),
      .wmask_i(fill_wmask),
      .wdata_i(fill_wdata)
  );

  // Read result: written bytes over fill data
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_idx_q  <= '0;
      read_bank_q <= 1'b0;
    end else if (read_i) begin
      read_idx_q  <= read_addr;
      read_bank_q <= read_bank_i;
    end
  end

  assign read_idx_o   = MshrIdxWidth'(read_idx_q);
  assign written_line = written_rdata[read_bank_q];

  always_comb begin
    for (int unsigned byte_idx = 0; byte_idx < LineMaskWidth; byte_idx++) begin
      read_data_o[byte_idx*8+:8] = read_written_i[byte_idx] ? written_line[byte_idx*8+:8] :
          fill_rdata[byte_idx*8+:8];
    end
  end

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  assert property (hold_valid_q |-> !copy_pend_q)
  else $error("hyd_mshr_line_buf: copy data met a held fill beat");
  assert property (copy_start_i |-> copy_ok_o)
  else $error("hyd_mshr_line_buf: copy started without a free write slot");
  assert property (read_i && hold_valid_q |-> read_addr != hold_idx_q)
  else $error("hyd_mshr_line_buf: line read with a fill beat still held");
  assert property (read_i && copy_pend_q |-> read_addr != copy_idx_q)
  else $error("hyd_mshr_line_buf: line read while its copy lands");
  assert property (read_i && fill_valid_i |-> read_addr != IdxBits'(fill_idx_i))
  else $error("hyd_mshr_line_buf: line read while a fill beat for it arrives");
  assert property (write_valid_i[0] && write_valid_i[1] |-> write_idx_i[0] != write_idx_i[1])
  else $error("hyd_mshr_line_buf: both banks wrote one MSHR");
`endif

endmodule
