// Syndrome log: a 32-entry record FIFO whose head is read over APB.

`include "mhn_defs.vh"

module mhn_err_log #(
    parameter integer REC_W = 128
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             wr_valid,
    input  wire [REC_W-1:0] wr_rec,
    output wire             wr_lost,     // record not stored because the log was full
    input  wire             pop,
    output wire             head_valid,
    output wire [REC_W-1:0] head_rec,
    output wire [      5:0] count
);

  localparam integer PTR_W = 5;
  localparam [5:0] LOG_FULL = `MHN_LOG_N;

  reg  [REC_W-1:0] mem_reg                                                 [0:`MHN_LOG_N-1];
  reg  [PTR_W-1:0] wr_reg;
  reg  [PTR_W-1:0] rd_reg;
  reg  [      5:0] count_reg;
  reg  [      5:0] count_next;

  wire             do_pop = pop && count_reg != 6'd0;
  wire             do_push = wr_valid && (count_reg != LOG_FULL || do_pop);

  always @(*) begin
    count_next = count_reg;
    if (do_push) begin
      count_next = count_next + 6'd1;
    end
    if (do_pop) begin
      count_next = count_next - 6'd1;
    end
  end

  assign wr_lost    = wr_valid && !do_push;
  assign head_valid = count_reg != 6'd0;
  assign head_rec   = mem_reg[rd_reg];
  assign count      = count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_reg    <= {PTR_W{1'b0}};
      rd_reg    <= {PTR_W{1'b0}};
      count_reg <= 6'd0;
    end else begin
      count_reg <= count_next;
      if (do_push) begin
        wr_reg <= wr_reg + 1'b1;
      end
      if (do_pop) begin
        rd_reg <= rd_reg + 1'b1;
      end
    end
  end

  // Record storage stays in flops: 32 records of 128 bits is at the flow's memory size limit, and
  // the head must be readable in the APB access cycle.
  always @(posedge clk) begin
    if (do_push) begin
      mem_reg[wr_reg] <= wr_rec;
    end
  end

endmodule
