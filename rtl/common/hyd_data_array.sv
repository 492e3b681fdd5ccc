// Bank data array in sub-banks: eight SECDED words per line, a write enable per word
//
// Each sub-bank holds an equal share of the bank's lines and has its own address,
// enables and write data, so one sub-bank can be written while another is read.
// Every 64-bit word is stored with its 8 check bits, so a word write never needs
// the rest of the line, and a poisoned word is written with two check bits flipped
// so that it reads back as uncorrectable. At most one sub-bank is read in a cycle,
// and its line is decoded straight off the RAM output in the next cycle.
module hyd_data_array #(
    parameter hyd_pkg::hyd_cfg_t Cfg = hyd_pkg::HydArrayCfg,
    parameter int unsigned SubBanks = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [SubBanks-1:0] req_i,
    input logic [SubBanks-1:0] we_i,
    input logic [SubBanks-1:0][$clog2(Cfg.SetsPerSlice/2*Cfg.NumWays/SubBanks)-1:0] index_i,
    input logic [SubBanks-1:0][hyd_pkg::WordsPerLine-1:0] word_we_i,
    input logic [SubBanks-1:0][hyd_pkg::LineDataWidth-1:0] wdata_i,
    input logic [SubBanks-1:0][hyd_pkg::WordsPerLine-1:0] wpoison_i,
    input logic [SubBanks-1:0][1:0] inject_i,
    output logic [hyd_pkg::LineDataWidth-1:0] rdata_o,
    output logic [hyd_pkg::WordsPerLine-1:0] rsingle_o,
    output logic [hyd_pkg::WordsPerLine-1:0] rdouble_o
);

  import hyd_pkg::*;

  localparam int unsigned SubBankDepth = Cfg.SetsPerSlice / 2 * Cfg.NumWays / SubBanks;
  localparam int unsigned SubBankBits = (SubBanks > 1) ? $clog2(SubBanks) : 1;
  localparam int unsigned CodeLineWidth = WordsPerLine * CodeWordWidth;

  typedef enum logic [1:0] {
    InjectNone   = 2'd0,
    InjectSingle = 2'd1,
    InjectDouble = 2'd2
  } inject_e;

  logic [SubBanks-1:0][WordsPerLine-1:0][CodeWordWidth-1:0] sub_rcode;
  logic [SubBankBits-1:0] read_sub_bank;
  logic [SubBankBits-1:0] read_sub_bank_q;
  logic [WordsPerLine-1:0][CodeWordWidth-1:0] read_code;

  for (genvar sub = 0; sub < SubBanks; sub++) begin : gen_sub_bank
    logic [WordsPerLine-1:0][CodeWordWidth-1:0] write_code;
    logic [WordsPerLine-1:0][CodeWordWidth-1:0] stored_code;
    logic [WordsPerLine-1:0] inject_word;

    // Encode
    for (genvar word = 0; word < WordsPerLine; word++) begin : gen_encode
      hyd_secded_enc u_enc (
          .data_i(wdata_i[sub][word*WordWidth+:WordWidth]),
          .code_o(write_code[word])
      );
    end

    // Injection goes into the lowest word written, so that a write of part of a
    // line still carries it (word 0 for a whole line).
    always_comb begin
      inject_word = '0;
      for (int word = WordsPerLine - 1; word >= 0; word--) begin
        if (word_we_i[sub][word]) begin
          inject_word = '0;
          inject_word[word] = 1'b1;
        end
      end
    end

    // Poison and error injection
    always_comb begin
      stored_code = write_code;
      for (int unsigned word = 0; word < WordsPerLine; word++) begin
        if (wpoison_i[sub][word]) begin
          stored_code[word][WordWidth+1:WordWidth] = ~write_code[word][WordWidth+1:WordWidth];
        end
        if (inject_word[word]) begin
          case (inject_e'(inject_i[sub]))
            InjectSingle: stored_code[word][0] = ~stored_code[word][0];
            InjectDouble: stored_code[word][1:0] = ~stored_code[word][1:0];
            default: ;
          endcase
        end
      end
    end

    hyd_ram_1p #(
        .Depth(SubBankDepth),
        .Width(CodeLineWidth),
        .MaskWidth(WordsPerLine)
    ) u_ram (
        .clk_i(clk_i),
        .req_i(req_i[sub]),
        .we_i(we_i[sub]),
        .addr_i(index_i[sub]),
        .wmask_i(word_we_i[sub]),
        .wdata_i(stored_code),
        .rdata_o(sub_rcode[sub])
    );
  end

  // Sub-bank read in this cycle, whose line is decoded in the next
  always_comb begin
    read_sub_bank = '0;
    for (int unsigned sub = 0; sub < SubBanks; sub++) begin
      if (req_i[sub] && !we_i[sub]) begin
        read_sub_bank = SubBankBits'(sub);
      end
    end
  end

  // Like the RAM wrapper's row select, this flop has no reset, because the line
  // is decoded only in the cycle after a read
  always_ff @(posedge clk_i) begin
    if ((req_i & ~we_i) != '0) begin
      read_sub_bank_q <= read_sub_bank;
    end
  end

  assign read_code = sub_rcode[read_sub_bank_q];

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

  for (genvar sub = 0; sub < SubBanks; sub++) begin : gen_sub_bank_check
    assert property (req_i[sub] |-> !$isunknown({we_i[sub], index_i[sub]}))
    else $error("hyd_data_array: unknown request to sub-bank %0d", sub);
    assert property (inject_i[sub] != 2'd3)
    else $error("hyd_data_array: unknown injection code");
  end
  assert property ($onehot0(req_i & ~we_i))
  else $error("hyd_data_array: two sub-banks read in one cycle");
`endif

endmodule
