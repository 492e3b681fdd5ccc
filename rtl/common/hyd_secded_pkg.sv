// Hsiao (72,64) code shared by the SECDED encoder and decoder
package hyd_secded_pkg;

  localparam int unsigned DataBits = 64;
  localparam int unsigned CheckBits = 8;

  // Column of each data bit: the 56 weight-3 codes, then the first 8 weight-5 codes
  function automatic logic [DataBits-1:0][CheckBits-1:0] data_columns();
    logic [DataBits-1:0][CheckBits-1:0] columns;
    int unsigned count;
    int unsigned ones;
    columns = '0;
    count   = 0;
    for (int unsigned weight = 3; weight <= 5; weight += 2) begin
      for (int unsigned value = 0; value < (1 << CheckBits); value++) begin
        ones = 0;
        for (int unsigned bit_index = 0; bit_index < CheckBits; bit_index++) begin
          ones += (value >> bit_index) & 1;
        end
        if (ones == weight && count < DataBits) begin
          columns[count] = CheckBits'(value);
          count++;
        end
      end
    end
    return columns;
  endfunction

  localparam logic [DataBits-1:0][CheckBits-1:0] DataColumns = data_columns();

  // Row j selects the data bits that check bit j covers
  function automatic logic [CheckBits-1:0][DataBits-1:0] row_masks();
    logic [CheckBits-1:0][DataBits-1:0] rows;
    for (int unsigned j = 0; j < CheckBits; j++) begin
      for (int unsigned i = 0; i < DataBits; i++) begin
        rows[j][i] = DataColumns[i][j];
      end
    end
    return rows;
  endfunction

  localparam logic [CheckBits-1:0][DataBits-1:0] RowMasks = row_masks();

endpackage
