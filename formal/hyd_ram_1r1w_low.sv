// Proof model of the 1R1W RAM wrapper that keeps only the low bits of a word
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

  localparam int unsigned Kept = (Width < KeepWidth) ? Width : KeepWidth;

  logic [Kept-1:0] memory_q[Depth];
  logic [Kept-1:0] rdata_q;

  // The kept bits lie in the first mask group
  always_ff @(posedge clk_i) begin
    if (re_i) begin
      rdata_q <= memory_q[raddr_i];
    end
    if (we_i && wmask_i[0]) begin
      memory_q[waddr_i] <= wdata_i[Kept-1:0];
    end
  end

  // Upper bits read as zero; the proofs compare only the token in the low bits
  assign rdata_o = Width'(rdata_q);

endmodule
