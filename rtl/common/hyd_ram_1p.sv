// One-port RAM: ASAP7 macros by default, a plain array under HYD_BEHAVIORAL_RAM
//
// Arrays over FlopMaxBits are tiled from one macro shape chosen at elaboration:
// rows of macros cover the depth and every write-mask group gets its own
// columns, because the macros have no write mask. Smaller arrays are flops.
// Read data appears the cycle after a read and holds until the next read.
module hyd_ram_1p #(
    parameter int unsigned Depth = 512,
    parameter int unsigned Width = 64,
    parameter int unsigned MaskWidth = 1
) (
    input  logic                     clk_i,
    input  logic                     req_i,
    input  logic                     we_i,
    input  logic [$clog2(Depth)-1:0] addr_i,
    input  logic [    MaskWidth-1:0] wmask_i,
    input  logic [        Width-1:0] wdata_i,
    output logic [        Width-1:0] rdata_o
);

  localparam int unsigned AddrWidth = $clog2(Depth);
  localparam int unsigned GroupWidth = Width / MaskWidth;
  localparam bit UseMacro = (Depth * Width) > hyd_macro_pkg::FlopMaxBits;

`ifdef HYD_BEHAVIORAL_RAM
  localparam bit UseArray = 1'b1;
`else
  localparam bit UseArray = !UseMacro;
`endif

  if (UseArray) begin : gen_array
    logic [Width-1:0] memory_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (we_i) begin
          for (int unsigned group = 0; group < MaskWidth; group++) begin
            if (wmask_i[group]) begin
              memory_q[addr_i][group*GroupWidth+:GroupWidth] <=
                  wdata_i[group*GroupWidth+:GroupWidth];
            end
          end
        end else begin
          rdata_q <= memory_q[addr_i];
        end
      end
    end

    assign rdata_o = rdata_q;

  end else begin : gen_macro
    localparam hyd_macro_pkg::macro_1p_e Macro = hyd_macro_pkg::choose_1p(
        Depth, GroupWidth, MaskWidth
    );
    localparam int unsigned MacroDepth = hyd_macro_pkg::shape_1p(Macro).depth;
    localparam int unsigned MacroWidth = hyd_macro_pkg::shape_1p(Macro).width;
    localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
    localparam int unsigned Rows = hyd_macro_pkg::ceil_div(Depth, MacroDepth);
    localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned Columns = hyd_macro_pkg::ceil_div(GroupWidth, MacroWidth);
    localparam int unsigned PaddedWidth = Columns * MacroWidth;
    localparam int unsigned WideAddrWidth =
        (AddrWidth > MacroAddrWidth) ? AddrWidth : MacroAddrWidth;

    logic [WideAddrWidth-1:0] wide_addr;
    logic [MacroAddrWidth-1:0] local_addr;
    logic [RowWidth-1:0] row_addr;
    logic [MaskWidth-1:0][PaddedWidth-1:0] group_wdata;
    logic [Rows-1:0][MaskWidth-1:0] tile_enable;
    logic [Rows-1:0][MaskWidth-1:0][Columns-1:0][MacroWidth-1:0] tile_rdata;
    logic [MaskWidth-1:0][PaddedWidth-1:0] row_rdata;

    // Address split
    assign wide_addr  = WideAddrWidth'(addr_i);
    assign local_addr = wide_addr[MacroAddrWidth-1:0];
    if (Rows > 1) begin : gen_rows
      assign row_addr = RowWidth'(wide_addr >> MacroAddrWidth);
    end else begin : gen_one_row
      assign row_addr = '0;
    end

    // Write data per group, padded to whole macros
    always_comb begin
      group_wdata = '0;
      for (int unsigned group = 0; group < MaskWidth; group++) begin
        group_wdata[group][GroupWidth-1:0] = wdata_i[group*GroupWidth+:GroupWidth];
      end
    end

    // Chip enables: a read enables the whole row, a write only its groups
    always_comb begin
      for (int unsigned row = 0; row < Rows; row++) begin
        for (int unsigned group = 0; group < MaskWidth; group++) begin
          tile_enable[row][group] = req_i && (row_addr == RowWidth'(row)) &&
              (!we_i || wmask_i[group]);
        end
      end
    end

    // Macro tiles
    for (genvar row = 0; row < Rows; row++) begin : gen_row
      for (genvar group = 0; group < MaskWidth; group++) begin : gen_group
        for (genvar column = 0; column < Columns; column++) begin : gen_column
          case (Macro)
            hyd_macro_pkg::Fakeram7_64x21: begin : gen_fakeram7_64x21
              fakeram7_64x21 u_macro (
                  .clk(clk_i),
                  .ce_in(tile_enable[row][group]),
                  .we_in(we_i),
                  .addr_in(local_addr),
                  .wd_in(group_wdata[group][column*MacroWidth+:MacroWidth]),
                  .rd_out(tile_rdata[row][group][column])
              );
            end
            hyd_macro_pkg::Fakeram7_64x25: begin : gen_fakeram7_64x25
              fakeram7_64x25 u_macro (
                  .clk(clk_i),
                  .ce_in(tile_enable[row][group]),
                  .we_in(we_i),
                  .addr_in(local_addr),
                  .wd_in(group_wdata[group][column*MacroWidth+:MacroWidth]),
                  .rd_out(tile_rdata[row][group][column])
              );
            end
            hyd_macro_pkg::Fakeram7_64x28: begin : gen_fakeram7_64x28
              fakeram7_64x28 u_macro (
                  .clk(clk_i),
                  .ce_in(tile_enable[row][group]),
                  .we_in(we_i),
                  .addr_in(local_addr),
                  .wd_in(group_wdata[group][column*MacroWidth+:MacroWidth]),
                  .rd_out(tile_rdata[row][group][column])
              );
            end
            hyd_macro_pkg::Fakeram7_128x64: begin : gen_fakeram7_128x64
              fakeram7_128x64 u_macro (
                  .clk(clk_i),
                  .ce_in(tile_enable[row][group]),
                  .we_in(we_i),
                  .addr_in(local_addr),
                  .wd_in(group_wdata[group][column*MacroWidth+:MacroWidth]),
                  .rd_out(tile_rdata[row][group][column])
              );
            end
            hyd_macro_pkg::Fakeram7_256x32: begin : gen_fakeram7_256x32
              fakeram7_256x32 u_macro (
                  .clk(clk_i),
                  .ce_in(tile_enable[row][group]),
                  .we_in(we_i),
                  .addr_in(local_addr),
                  .wd_in(group_wdata[group][column*MacroWidth+:MacroWidth]),
                  .rd_out(tile_rdata[row][group][column])
              );
            end
            hyd_macro_pkg::Fakeram7_256x34: begin : gen_fakeram7_256x34
              fakeram7_256x34 u_macro (
                  .clk(clk_i),
                  .ce_in(tile_enable[row][group]),
                  .we_in(we_i),
                  .addr_in(local_addr),
                  .wd_in(group_wdata[group][column*MacroWidth+:MacroWidth]),
                  .rd_out(tile_rdata[row][group][column])
              );
            end
            hyd_macro_pkg::Fakeram7_64x256: begin : gen_fakeram7_64x256
              fakeram7_64x256 u_macro (
                  .clk(clk_i),
                  .ce_in(tile_enable[row][group]),
                  .we_in(we_i),
                  .addr_in(local_addr),
                  .wd_in(group_wdata[group][column*MacroWidth+:MacroWidth]),
                  .rd_out(tile_rdata[row][group][column])
              );
            end
            hyd_macro_pkg::Fakeram7_256x256: begin : gen_fakeram7_256x256
              fakeram7_256x256 u_macro (
                  .clk(clk_i),
                  .ce_in(tile_enable[row][group]),
                  .we_in(we_i),
                  .addr_in(local_addr),
                  .wd_in(group_wdata[group][column*MacroWidth+:MacroWidth]),
                  .rd_out(tile_rdata[row][group][column])
              );
            end
            hyd_macro_pkg::Fakeram7_2048x39: begin : gen_fakeram7_2048x39
              fakeram7_2048x39 u_macro (
                  .clk(clk_i),
                  .ce_in(tile_enable[row][group]),
                  .we_in(we_i),
                  .addr_in(local_addr),
                  .wd_in(group_wdata[group][column*MacroWidth+:MacroWidth]),
                  .rd_out(tile_rdata[row][group][column])
              );
            end
            default:
            begin : gen_none
            end
          endcase
        end
      end
    end

    // Read row select, none for a single row
    if (Rows > 1) begin : gen_row_select
      logic [RowWidth-1:0] row_q;

      always_ff @(posedge clk_i) begin
        if (req_i && !we_i) begin
          row_q <= row_addr;
        end
      end

      assign row_rdata = tile_rdata[row_q];
    end else begin : gen_one_row_select
      assign row_rdata = tile_rdata[0];
    end

    always_comb begin
      for (int unsigned group = 0; group < MaskWidth; group++) begin
        rdata_o[group*GroupWidth+:GroupWidth] = row_rdata[group][GroupWidth-1:0];
      end
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (Width % MaskWidth == 0)
    else $error("hyd_ram_1p: Width must be a multiple of MaskWidth");
  end
`endif

endmodule
