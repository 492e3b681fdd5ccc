// SECDED encoder, Hsiao (72,64): check bits sit above the data
module hyd_secded_enc (
    input  logic [63:0] data_i,
    output logic [71:0] code_o
);

  import hyd_secded_pkg::*;

  logic [CheckBits-1:0] check;

  always_comb begin
    for (int unsigned j = 0; j < CheckBits; j++) begin
      check[j] = ^(data_i & RowMasks[j]);
    end
  end

  assign code_o = {check, data_i};

endmodule
