// Two-port 128x64 RAM, one read and one write port, on the platform macro fakeregfile_128x64.

module mhn_ram_128x64_1r1w (
    input  wire        clk,
    input  wire        rd_en,
    input  wire [ 6:0] rd_addr,
    output wire [63:0] rd_data,
    input  wire        wr_en,
    input  wire [ 6:0] wr_addr,
    input  wire [63:0] wr_data
);

  // Read data is defined only in the cycle after a read. A read of the row
  // written in the same cycle returns unknown data, so users keep the two
  // apart or forward the written word themselves.
  fakeregfile_128x64 u_macro (
      .rdata_out(rd_data),
      .raddr_in (rd_addr),
      .ren_in   (rd_en),
      .rclk     (clk),
      .waddr_in (wr_addr),
      .wen_in   (wr_en),
      .wdata_in (wr_data),
      .wmask_in ({64{1'b1}}),
      .wclk     (clk)
  );

endmodule
