// Single-port 64x256 RAM on the platform macro fakeram7_64x256.

module mhn_ram_64x256 (
    input  wire         clk,
    input  wire         en,
    input  wire         we,
    input  wire [  5:0] addr,
    input  wire [255:0] wdata,
    output wire [255:0] rdata
);

  // Read data is defined only in the cycle after a read (en high, we low).
  // The macro has no write mask, and a write or idle cycle leaves rdata unknown.
  fakeram7_64x256 u_macro (
      .clk    (clk),
      .ce_in  (en),
      .we_in  (we),
      .addr_in(addr),
      .wd_in  (wdata),
      .rd_out (rdata)
  );

endmodule
