// Fault record queue of the snoop engine, three writes and one read a cycle.

`include "mhn_defs.vh"

module mhn_se_fault_queue #(
    parameter integer REC_W = `MHN_FLT_W
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire [        2:0] wr_valid,
    input  wire [3*REC_W-1:0] wr_rec,
    input  wire               pop,
    output wire               head_valid,
    output wire [  REC_W-1:0] head_rec,
    output wire               room
);

  localparam integer DEPTH = 8;
  localparam integer PTR_W = 3;
  localparam integer CNT_W = 4;
  localparam integer ROOM_LIMIT = DEPTH - 3;

  reg [REC_W-1:0] rec_reg[0:DEPTH-1];
  reg [PTR_W-1:0] wr_ptr_reg;
  reg [PTR_W-1:0] rd_ptr_reg;
  reg [CNT_W-1:0] count_reg;

  wire [PTR_W-1:0] slot0 = wr_ptr_reg;
  wire [PTR_W-1:0] slot1 = wr_ptr_reg + {{(PTR_W - 1) {1'b0}}, wr_valid[0]};
  wire [PTR_W-1:0] slot2 = slot1 + {{(PTR_W - 1) {1'b0}}, wr_valid[1]};
  wire    [CNT_W-1:0] writes = {{(CNT_W - 1) {1'b0}}, wr_valid[0]} +
      {{(CNT_W - 1) {1'b0}}, wr_valid[1]} + {{(CNT_W - 1) {1'b0}}, wr_valid[2]};
  wire do_pop = pop && head_valid;
  integer idx1;

  // POINTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg <= {PTR_W{1'b0}};
      rd_ptr_reg <= {PTR_W{1'b0}};
      count_reg  <= {CNT_W{1'b0}};
    end else begin
      wr_ptr_reg <= wr_ptr_reg + writes[PTR_W-1:0];
      rd_ptr_reg <= rd_ptr_reg + {{(PTR_W - 1) {1'b0}}, do_pop};
      count_reg  <= count_reg + writes - {{(CNT_W - 1) {1'b0}}, do_pop};
    end
  end

  // STORAGE
  always @(posedge clk) begin
    for (idx1 = 0; idx1 < DEPTH; idx1 = idx1 + 1) begin
      if (wr_valid[0] && (slot0 == idx1[PTR_W-1:0])) begin
        rec_reg[idx1] <= wr_rec[0+:REC_W];
      end else if (wr_valid[1] && (slot1 == idx1[PTR_W-1:0])) begin
        rec_reg[idx1] <= wr_rec[REC_W+:REC_W];
      end else if (wr_valid[2] && (slot2 == idx1[PTR_W-1:0])) begin
        rec_reg[idx1] <= wr_rec[2*REC_W+:REC_W];
      end
    end
  end

  // Only the source that cannot wait may write when fewer than three places
  // are free.
  assign room       = (count_reg <= ROOM_LIMIT[CNT_W-1:0]);
  assign head_valid = (count_reg != {CNT_W{1'b0}});
  assign head_rec   = rec_reg[rd_ptr_reg];

endmodule
