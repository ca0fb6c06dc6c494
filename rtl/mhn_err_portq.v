// Four-entry fault record queue behind one unit fault port.

`include "mhn_defs.vh"

module mhn_err_portq (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  in_valid,
    input  wire [`MHN_FLT_W-1:0] in_flt,
    output wire                  in_dropped,  // record lost because the queue was full
    output wire                  out_valid,
    output wire [`MHN_FLT_W-1:0] out_flt,
    input  wire                  out_take
);

  localparam integer DEPTH = 4;
  localparam [2:0] FULL = 3'd4;

  reg  [`MHN_FLT_W-1:0] mem_reg                                       [0:DEPTH-1];
  reg  [           1:0] wr_reg;
  reg  [           1:0] rd_reg;
  reg  [           2:0] count_reg;
  reg  [           2:0] count_next;

  wire                  pop = out_take && count_reg != 3'd0;
  wire                  push = in_valid && (count_reg != FULL || pop);

  always @(*) begin
    count_next = count_reg;
    if (push) begin
      count_next = count_next + 3'd1;
    end
    if (pop) begin
      count_next = count_next - 3'd1;
    end
  end

  assign in_dropped = in_valid && !push;
  assign out_valid  = count_reg != 3'd0;
  assign out_flt    = mem_reg[rd_reg];

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_reg    <= 2'd0;
      rd_reg    <= 2'd0;
      count_reg <= 3'd0;
    end else begin
      count_reg <= count_next;
      if (push) begin
        wr_reg <= wr_reg + 2'd1;
      end
      if (pop) begin
        rd_reg <= rd_reg + 2'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (push) begin
      mem_reg[wr_reg] <= in_flt;
    end
  end

endmodule
