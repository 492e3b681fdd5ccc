// One-read one-write RAM: ASAP7 macros by default, a plain array under HYD_BEHAVIORAL_RAM
//
// Arrays over FlopMaxBits are tiled from one register-file shape chosen at
// elaboration, rows over the depth and columns over the width, with the group
// write mask expanded to the macros' bit mask. Smaller arrays are flops. A read
// and a write of one address in one cycle return the old data.
module hyd_ram_1r1w #(
    parameter int unsigned Depth = 32,
    parameter int unsigned Width = 64,
    parameter int unsigned MaskWidth = 1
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

  localparam int unsigned AddrWidth = $clog2(Depth);
  localparam int unsigned GroupWidth = Width / MaskWidth;
  localparam bit UseMacro = (Depth * Width) > hyd_macro_pkg::FlopMaxBits;

`ifdef HYD_BEHAVIORAL_RAM
  localparam bit UseArray = 1'b1;
`else
  localparam bit UseArray = !UseMacro;
`endif

  logic [Width-1:0] bit_mask;

  always_comb begin
    for (int unsigned group = 0; group < MaskWidth; group++) begin
      bit_mask[group*GroupWidth+:GroupWidth] = {GroupWidth{wmask_i[group]}};
    end
  end

  if (UseArray) begin : gen_array
    logic [Width-1:0] memory_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_q <= memory_q[raddr_i];
      end
      if (we_i) begin
        memory_q[waddr_i] <= (memory_q[waddr_i] & ~bit_mask) | (wdata_i & bit_mask);
      end
    end

    assign rdata_o = rdata_q;

  end else begin : gen_macro
    localparam hyd_macro_pkg::macro_1r1w_e Macro = hyd_macro_pkg::choose_1r1w(Depth, Width);
    localparam int unsigned MacroDepth = hyd_macro_pkg::shape_1r1w(Macro).depth;
    localparam int unsigned MacroWidth = hyd_macro_pkg::shape_1r1w(Macro).width;
    localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
    localparam int unsigned Rows = hyd_macro_pkg::ceil_div(Depth, MacroDepth);
    localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned Columns = hyd_macro_pkg::ceil_div(Width, MacroWidth);
    localparam int unsigned PaddedWidth = Columns * MacroWidth;
    localparam int unsigned WideAddrWidth =
        (AddrWidth > MacroAddrWidth) ? AddrWidth : MacroAddrWidth;

    logic [WideAddrWidth-1:0] wide_raddr;
    logic [WideAddrWidth-1:0] wide_waddr;
    logic [MacroAddrWidth-1:0] local_raddr;
    logic [MacroAddrWidth-1:0] local_waddr;
    logic [RowWidth-1:0] read_row;
    logic [RowWidth-1:0] write_row;
    logic [PaddedWidth-1:0] padded_wdata;
    logic [PaddedWidth-1:0] padded_wmask;
    logic [Rows-1:0] tile_read;
    logic [Rows-1:0] tile_write;
    logic [Rows-1:0][Columns-1:0][MacroWidth-1:0] tile_rdata;
    // The padding bits of the last column are read back and dropped
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PaddedWidth-1:0] row_rdata;
    /* verilator lint_on UNUSEDSIGNAL */

    // Address split
    assign wide_raddr  = WideAddrWidth'(raddr_i);
    assign wide_waddr  = WideAddrWidth'(waddr_i);
    assign local_raddr = wide_raddr[MacroAddrWidth-1:0];
    assign local_waddr = wide_waddr[MacroAddrWidth-1:0];
    if (Rows > 1) begin : gen_rows
      assign read_row  = RowWidth'(wide_raddr >> MacroAddrWidth);
      assign write_row = RowWidth'(wide_waddr >> MacroAddrWidth);
    end else begin : gen_one_row
      assign read_row  = '0;
      assign write_row = '0;
    end

    assign padded_wdata = PaddedWidth'(wdata_i);
    assign padded_wmask = PaddedWidth'(bit_mask);

    always_comb begin
      for (int unsigned row = 0; row < Rows; row++) begin
        tile_read[row]  = re_i && (read_row == RowWidth'(row));
        tile_write[row] = we_i && (write_row == RowWidth'(row));
      end
    end

    // Macro tiles
    for (genvar row = 0; row < Rows; row++) begin : gen_row
      for (genvar column = 0; column < Columns; column++) begin : gen_column
        case (Macro)
          hyd_macro_pkg::Fakeregfile_32x46: begin : gen_fakeregfile_32x46
            fakeregfile_32x46 u_macro (
                .rclk(clk_i),
                .ren_in(tile_read[row]),
                .raddr_in(local_raddr),
                .rdata_out(tile_rdata[row][column]),
                .wclk(clk_i),
                .wen_in(tile_write[row]),
                .waddr_in(local_waddr),
                .wdata_in(padded_wdata[column*MacroWidth+:MacroWidth]),
                .wmask_in(padded_wmask[column*MacroWidth+:MacroWidth])
            );
          end
          hyd_macro_pkg::Fakeregfile_64x64: begin : gen_fakeregfile_64x64
            fakeregfile_64x64 u_macro (
                .rclk(clk_i),
                .ren_in(tile_read[row]),
                .raddr_in(local_raddr),
                .rdata_out(tile_rdata[row][column]),
                .wclk(clk_i),
                .wen_in(tile_write[row]),
                .waddr_in(local_waddr),
                .wdata_in(padded_wdata[column*MacroWidth+:MacroWidth]),
                .wmask_in(padded_wmask[column*MacroWidth+:MacroWidth])
            );
          end
          hyd_macro_pkg::Fakeregfile_128x64: begin : gen_fakeregfile_128x64
            fakeregfile_128x64 u_macro (
                .rclk(clk_i),
                .ren_in(tile_read[row]),
                .raddr_in(local_raddr),
                .rdata_out(tile_rdata[row][column]),
                .wclk(clk_i),
                .wen_in(tile_write[row]),
                .waddr_in(local_waddr),
                .wdata_in(padded_wdata[column*MacroWidth+:MacroWidth]),
                .wmask_in(padded_wmask[column*MacroWidth+:MacroWidth])
            );
          end
          default:
          begin : gen_none
          end
        endcase
      end
    end

    // Read row select, none for a single row
    if (Rows > 1) begin : gen_row_select
      logic [RowWidth-1:0] row_q;

      always_ff @(posedge clk_i) begin
        if (re_i) begin
          row_q <= read_row;
        end
      end

      assign row_rdata = tile_rdata[row_q];
    end else begin : gen_one_row_select
      assign row_rdata = tile_rdata[0];
    end
    assign rdata_o = row_rdata[Width-1:0];
  end

`ifndef SYNTHESIS
  initial begin
    assert (Width % MaskWidth == 0)
    else $error("hyd_ram_1r1w: Width must be a multiple of MaskWidth");
  end
`endif

endmodule
