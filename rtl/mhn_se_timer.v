// Snoop timeout queue: one entry per sent snoop, in send order.

`include "mhn_defs.vh"

module mhn_se_timer #(
    parameter integer DEPTH   = 256,
    parameter integer INDEX_W = 8,
    parameter integer SEQ_W   = 13
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire [   `MHN_TO_W-1:0] er_to_snp,
    input  wire                    push,
    input  wire [  `MHN_TRK_W-1:0] push_trk,
    input  wire [`MHN_CSLOT_W-1:0] push_slot,
    input  wire                    pop,
    output wire                    head_expired,
    output wire [  `MHN_TRK_W-1:0] head_trk,
    output wire [`MHN_CSLOT_W-1:0] head_slot,
    output wire [       SEQ_W-1:0] head_seq,
    output wire [       SEQ_W-1:0] next_seq,
    output wire [   `MHN_TO_W-1:0] head_time,
    output wire [   `MHN_TO_W-1:0] now,
    output wire                    room
);

  // Every snoop has the same timeout, so entries expire in the order they were
  // pushed and only the head is ever compared. Sends and expiries both run at
  // most one a cycle, so at most er_to_snp + 1 entries are live.
  localparam integer ROOM_LIMIT = DEPTH - 1;
  localparam integer ENTRY_W = `MHN_TRK_W + `MHN_CSLOT_W + `MHN_TO_W;

  reg     [  ENTRY_W-1:0] entry_reg                                 [0:DEPTH-1];
  reg     [    SEQ_W-1:0] wr_seq_reg;
  reg     [    SEQ_W-1:0] rd_seq_reg;
  reg     [`MHN_TO_W-1:0] now_reg;

  wire    [    SEQ_W-1:0] count = wr_seq_reg - rd_seq_reg;
  wire                    empty = (count == {SEQ_W{1'b0}});
  wire    [  ENTRY_W-1:0] head = entry_reg[rd_seq_reg[INDEX_W-1:0]];
  wire    [`MHN_TO_W-1:0] age = now_reg - head_time;
  wire                    do_push = push;
  wire                    do_pop = pop && head_expired;
  integer                 idx1;

  // SEQUENCE COUNTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_seq_reg <= {SEQ_W{1'b0}};
      rd_seq_reg <= {SEQ_W{1'b0}};
      now_reg    <= {`MHN_TO_W{1'b0}};
    end else begin
      wr_seq_reg <= wr_seq_reg + {{(SEQ_W - 1) {1'b0}}, do_push};
      rd_seq_reg <= rd_seq_reg + {{(SEQ_W - 1) {1'b0}}, do_pop};
      now_reg    <= now_reg + {{(`MHN_TO_W - 1) {1'b0}}, 1'b1};
    end
  end

  // STORAGE
  // The flit leaves in the cycle after the push, so the send time is now + 1.
  always @(posedge clk) begin
    for (idx1 = 0; idx1 < DEPTH; idx1 = idx1 + 1) begin
      if (do_push && (wr_seq_reg[INDEX_W-1:0] == idx1[INDEX_W-1:0])) begin
        entry_reg[idx1] <= {push_trk, push_slot, now_reg + {{(`MHN_TO_W - 1) {1'b0}}, 1'b1}};
      end
    end
  end

  // One place is kept for the snoop picked in this cycle's flit build stage. A flit
  // valid at the port in the send cycle plus er_to_snp still meets the wait,
  // so the entry expires one cycle later.
  assign room         = (count < ROOM_LIMIT[SEQ_W-1:0]);
  assign head_time    = head[`MHN_TO_W-1:0];
  assign now          = now_reg;
  assign head_expired = !empty && (age > er_to_snp) && (age < {1'b1, {(`MHN_TO_W - 1) {1'b0}}});
  assign head_trk     = head[ENTRY_W-1-:`MHN_TRK_W];
  assign head_slot    = head[`MHN_TO_W+:`MHN_CSLOT_W];
  assign head_seq     = rd_seq_reg;
  assign next_seq     = wr_seq_reg + {{(SEQ_W - 1) {1'b0}}, do_push};

endmodule
