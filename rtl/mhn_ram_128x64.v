// Single-port 128x64 RAM on the platform macro fakeram7_128x64.

module mhn_ram_128x64 (
    input  wire        clk,
    input  wire        en,
    input  wire        we,
    input  wire [ 6:0] addr,
    input  wire [63:0] wdata,
    output wire [63:0] rdata
);

  // Read data is defined only in the cycle after a read (en high, we low).
  // The macro has no write mask, and a write or idle cycle leaves rdata unknown.
  fakeram7_128x64 u_macro (
      .clk    (clk),
      .ce_in  (en),
      .we_in  (we),
      .addr_in(addr),
      .wd_in  (wdata),
      .rd_out (rdata)
  );

endmodule
