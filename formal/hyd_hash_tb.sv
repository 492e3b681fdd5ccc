// Random addresses and bank maps through the hash properties
module hyd_hash_tb;
  import hyd_pkg::*;

  localparam int unsigned NumCycles = 20000;
  localparam int unsigned NumLegalPositions = AddrWidth - PageOffsetWidth;

  logic clk;
  logic rst_n;
  logic [AddrWidth-1:0] addr;
  hyd_bankmap_t bankmap;

  hyd_hash_prop #(
      .Cfg(HydReducedCfg)
  ) u_prop (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .addr_i   (addr),
      .bankmap_i(bankmap)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Stimulus
  initial begin
    rst_n = 1'b0;
    addr = '0;
    bankmap = '0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;

    // The bank map of the driver example first
    bankmap.enable = '1;
    bankmap.position[0] = BitPosWidth'(13);
    bankmap.position[1] = BitPosWidth'(14);
    bankmap.position[2] = BitPosWidth'(16);
    bankmap.position[3] = BitPosWidth'(17);
    for (int unsigned line = 0; line < 4096; line++) begin
      addr = AddrWidth'(line) << LineOffsetWidth;
      @(negedge clk);
    end

    // Then random maps and addresses
    for (int unsigned cycle = 0; cycle < NumCycles; cycle++) begin
      bankmap.enable = NumBankBits'($urandom);
      for (int k = 0; k < NumBankBits; k++) begin
        bankmap.position[k] = BitPosWidth'(PageOffsetWidth + ($urandom % NumLegalPositions));
      end
      addr = {$urandom, $urandom};
      @(negedge clk);
    end

    $display("PASS hash_properties");
    $finish;
  end

endmodule
