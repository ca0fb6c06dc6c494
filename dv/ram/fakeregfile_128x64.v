// Simulation model of the platform macro fakeregfile_128x64, not for synthesis.

module fakeregfile_128x64 (
    output reg  [63:0] rdata_out,
    input  wire [ 6:0] raddr_in,
    input  wire        ren_in,
    input  wire        rclk,
    input  wire [ 6:0] waddr_in,
    input  wire        wen_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in,
    input  wire        wclk
);

  reg [63:0] mem_reg[0:127];

  // WRITE PORT
  always @(posedge wclk) begin
    if (wen_in) begin
      mem_reg[waddr_in] <= (mem_reg[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // READ PORT
  // Registered read. An idle cycle, or a read of the row written in the same
  // cycle, makes rdata_out unknown, so a user that relies on either sees garbage.
  always @(posedge rclk) begin
    if (ren_in && !(wen_in && (waddr_in == raddr_in))) begin
      rdata_out <= mem_reg[raddr_in];
    end else begin
      rdata_out <= {64{1'bx}};
    end
  end

endmodule
