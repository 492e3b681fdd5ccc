// Bank data array: eight SECDED words per line, a write enable per word
//
// Every 64-bit word is stored with its 8 check bits, so a word write never
// needs the rest of the line. A poisoned word is written with two check bits
// flipped and reads back as uncorrectable. Read data is decoded straight off
// the RAM output in the cycle after the read.
module hyd_data_array #(
    parameter hyd_pkg::hyd_cfg_t Cfg = hyd_pkg::HydArrayCfg
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  logic                                              req_i,
    input  logic                                              we_i,
    input  logic [$clog2(Cfg.SetsPerSlice/2*Cfg.NumWays)-1:0] index_i,
    input  logic [                 hyd_pkg::WordsPerLine-1:0] word_we_i,
    input  logic [                hyd_pkg::LineDataWidth-1:0] wdata_i,
    input  logic [                 hyd_pkg::WordsPerLine-1:0] wpoison_i,
    input  logic [                                       1:0] inject_i,
    output logic [                hyd_pkg::LineDataWidth-1:0] rdata_o,
    output logic [                 hyd_pkg::WordsPerLine-1:0] rsingle_o,
    output logic [                 hyd_pkg::WordsPerLine-1:0] rdouble_o
);

  import hyd_pkg::*;

  localparam int unsigned Depth = Cfg.SetsPerSlice / 2 * Cfg.NumWays;
  localparam int unsigned CodeLineWidth = WordsPerLine * CodeWordWidth;

  typedef enum logic [1:0] {
    InjectNone   = 2'd0,
    InjectSingle = 2'd1,
    InjectDouble = 2'd2
  } inject_e;

  logic [WordsPerLine-1:0][CodeWordWidth-1:0] write_code;
  logic [WordsPerLine-1:0][CodeWordWidth-1:0] stored_code;
  logic [WordsPerLine-1:0][CodeWordWidth-1:0] read_code;

  // Encode
  for (genvar word = 0; word < WordsPerLine; word++) begin : gen_encode
    hyd_secded_enc u_enc (
        .data_i(wdata_i[word*WordWidth+:WordWidth]),
        .code_o(write_code[word])
    );
  end

  // Injection goes into the lowest word written, so that a write of part of a
  // line still carries it (word 0 for a whole line).
  logic [WordsPerLine-1:0] inject_word;

  always_comb begin
    inject_word = '0;
    for (int word = WordsPerLine - 1; word >= 0; word--) begin
      if (word_we_i[word]) begin
        inject_word = '0;
        inject_word[word] = 1'b1;
      end
    end
  end

  // Poison and error injection
  always_comb begin
    stored_code = write_code;
    for (int unsigned word = 0; word < WordsPerLine; word++) begin
      if (wpoison_i[word]) begin
        stored_code[word][WordWidth+1:WordWidth] = ~write_code[word][WordWidth+1:WordWidth];
      end
      if (inject_word[word]) begin
        case (inject_e'(inject_i))
          InjectSingle: stored_code[word][0] = ~stored_code[word][0];
          InjectDouble: stored_code[word][1:0] = ~stored_code[word][1:0];
          default: ;
        endcase
      end
    end
  end

  hyd_ram_1p #(
      .Depth(Depth),
      .Width(CodeLineWidth),
      .MaskWidth(WordsPerLine)
  ) u_ram (
      .clk_i(clk_i),
      .req_i(req_i),
      .we_i(we_i),
      .addr_i(index_i),
      .wmask_i(word_we_i),
      .wdata_i(stored_code),
      .rdata_o(read_code)
  );

  // Decode
  for (genvar word = 0; word < WordsPerLine; word++) begin : gen_decode
    hyd_secded_dec u_dec (
        .code_i  (read_code[word]),
        .data_o  (rdata_o[word*WordWidth+:WordWidth]),
        .single_o(rsingle_o[word]),
        .double_o(rdouble_o[word])
    );
  end

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  assert property (req_i |-> !$isunknown({we_i, index_i}))
  else $error("hyd_data_array: unknown request");
  assert property (inject_i != 2'd3)
  else $error("hyd_data_array: unknown injection code");
`endif

endmodule
