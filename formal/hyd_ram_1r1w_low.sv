// Proof model of the 1R1W RAM wrapper that keeps only the low bits of a word
//
// With HYD_RAM_LOW_PER_BEAT defined it keeps the low bits of every bus-wide beat
// of a word instead, for proofs that follow a token in each beat of a line.
module hyd_ram_1r1w #(
    parameter int unsigned Depth = 32,
    parameter int unsigned Width = 64,
    parameter int unsigned MaskWidth = 1,
    parameter int unsigned KeepWidth = 8
) (
    input  logic                     clk_i,
    input  logic                     re_i,
    input  logic [$clog2(Depth)-1:0] raddr_i,
    output logic [        Width-1:0] rdata_o,
    input  logic                     we_i,
    input  logic [$clog2(Depth)-1:0] waddr_i,
    input  logic [    MaskWidth-1:0] wmask_i,
    input  logic [        Width-1:0] wdata_i
);

`ifdef HYD_RAM_LOW_PER_BEAT
  localparam int unsigned Stride = (Width > hyd_pkg::DataWidth) ? hyd_pkg::DataWidth : Width;
`else
  localparam int unsigned Stride = Width;
`endif
  localparam int unsigned Parts = Width / Stride;
  localparam int unsigned Kept = (Stride < KeepWidth) ? Stride : KeepWidth;
  localparam int unsigned GroupWidth = Width / MaskWidth;

  logic [Parts-1:0][Kept-1:0] memory_q[Depth];
  logic [Parts-1:0][Kept-1:0] rdata_q;

  // The kept bits of a part lie in the mask group of its first bit
  always_ff @(posedge clk_i) begin
    if (re_i) begin
      rdata_q <= memory_q[raddr_i];
    end
    for (int unsigned part = 0; part < Parts; part++) begin
      if (we_i && wmask_i[part*Stride/GroupWidth]) begin
        memory_q[waddr_i][part] <= wdata_i[part*Stride+:Kept];
      end
    end
  end

  // Other bits read as zero; the proofs compare only the tokens in the kept bits
  always_comb begin
    rdata_o = '0;
    for (int unsigned part = 0; part < Parts; part++) begin
      rdata_o[part*Stride+:Kept] = rdata_q[part];
    end
  end

endmodule
