// Simulation model of the platform macro fakeram7_64x256, not for synthesis.

module fakeram7_64x256 (
    output reg  [255:0] rd_out,
    input  wire [  5:0] addr_in,
    input  wire         we_in,
    input  wire [255:0] wd_in,
    input  wire         clk,
    input  wire         ce_in
);

  reg [255:0] mem_reg[0:63];

  // One-cycle registered read. A write or an idle cycle makes rd_out unknown,
  // so a user that takes read data in any other cycle sees garbage.
  always @(posedge clk) begin
    if (ce_in && we_in) begin
      mem_reg[addr_in] <= wd_in;
      rd_out <= {256{1'bx}};
    end else if (ce_in) begin
      rd_out <= mem_reg[addr_in];
    end else begin
      rd_out <= {256{1'bx}};
    end
  end

endmodule
