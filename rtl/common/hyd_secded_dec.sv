// SECDED decoder, Hsiao (72,64)
//
// An odd syndrome that equals a column is a single error and is corrected.
// Any other nonzero syndrome is uncorrectable and raises double_o, which also
// covers an odd syndrome that names no column (three or more flipped bits).
module hyd_secded_dec (
    input  logic [71:0] code_i,
    output logic [63:0] data_o,
    output logic        single_o,
    output logic        double_o
);

  import hyd_secded_pkg::*;

  logic [CheckBits-1:0] syndrome;
  logic [DataBits-1:0] flip;
  logic check_hit;
  logic odd;

  // Syndrome
  always_comb begin
    for (int unsigned j = 0; j < CheckBits; j++) begin
      syndrome[j] = ^(code_i[DataBits-1:0] & RowMasks[j]) ^ code_i[DataBits+j];
    end
  end

  // Locate a single error
  always_comb begin
    for (int unsigned i = 0; i < DataBits; i++) begin
      flip[i] = (syndrome == DataColumns[i]);
    end
    check_hit = 1'b0;
    for (int unsigned j = 0; j < CheckBits; j++) begin
      if (syndrome == CheckBits'(1 << j)) begin
        check_hit = 1'b1;
      end
    end
  end

  assign odd = ^syndrome;
  assign single_o = odd && ((|flip) || check_hit);
  assign double_o = (syndrome != '0) && !single_o;
  assign data_o = code_i[DataBits-1:0] ^ (single_o ? flip : '0);

endmodule
