// Snoop filter bank RAM: 512 set rows of 600 bits on 256x256 macros, two deep and three wide.

`include "mhn_defs.vh"
`include "mhn_sf_row.vh"

module mhn_sf_bank_ram (
    input  wire                     clk,
    input  wire                     en,
    input  wire                     we,
    input  wire [`MHN_SF_ROW_W-1:0] addr,
    input  wire [`MHN_SF_RAM_W-1:0] wdata,
    output wire [`MHN_SF_RAM_W-1:0] rdata
);

  localparam integer RowW = `MHN_SF_ROW_W;
  localparam integer RamW = `MHN_SF_RAM_W;
  localparam integer MacroW = 256;
  localparam integer MacroAddrW = 8;
  localparam integer Halves = 2;
  localparam integer Columns = 3;
  localparam integer PadW = Columns * MacroW - RamW;

  // HALF SELECT
  // The top address bit picks the macro row. It is registered every cycle,
  // because read data is only used in the cycle after its read.
  reg half_reg;

  always @(posedge clk) begin
    half_reg <= addr[RowW-1];
  end

  // MACROS
  wire [Columns*MacroW-1:0] wdata_wide = {{PadW{1'b0}}, wdata};
  wire [Columns*MacroW-1:0] rdata_wide[0:Halves-1];

  genvar half;
  genvar column;
  generate
    for (half = 0; half < Halves; half = half + 1) begin : g_half
      for (column = 0; column < Columns; column = column + 1) begin : g_column
        mhn_ram_256x256 u_ram (
            .clk  (clk),
            .en   (en && (addr[RowW-1] == half[0])),
            .we   (we),
            .addr (addr[MacroAddrW-1:0]),
            .wdata(wdata_wide[column*MacroW+:MacroW]),
            .rdata(rdata_wide[half][column*MacroW+:MacroW])
        );
      end
    end
  endgenerate

  // READ SELECT
  /* verilator lint_off UNUSEDSIGNAL */  // the top PadW bits of the third column are padding
  wire [Columns*MacroW-1:0] rdata_sel = half_reg ? rdata_wide[1] : rdata_wide[0];
  /* verilator lint_on UNUSEDSIGNAL */

  assign rdata = rdata_sel[RamW-1:0];

endmodule
