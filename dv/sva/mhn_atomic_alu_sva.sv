// Bound checker of mhn_atomic_alu.

`include "mhn_defs.vh"

module mhn_atomic_alu_sva (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   at_slot_avail,
    input wire                   trk_at_alloc_valid,
    input wire [ `MHN_TRK_W-1:0] trk_at_alloc_trk,
    input wire                   trk_at_exec_valid,
    input wire                   at_brd_valid,
    input wire                   db_at_brd_ready,
    input wire [ `MHN_TRK_W-1:0] at_brd_line,
    input wire                   at_brd_beat,
    input wire                   db_at_brd_rvalid,
    input wire                   at_bwr_valid,
    input wire                   db_at_bwr_ready,
    input wire [ `MHN_TRK_W-1:0] at_bwr_line,
    input wire                   at_bwr_beat,
    input wire [`MHN_DATA_W-1:0] at_bwr_data,
    input wire [  `MHN_BE_W-1:0] at_bwr_be,
    input wire                   at_done_valid,
    input wire [            7:0] slot_used_reg,
    input wire [        8*7-1:0] slot_trk_reg,
    input wire [            7:0] exec_hit,
    input wire                   trk_at_check_valid,
    input wire [            7:0] check_hit,
    input wire                   at_check_valid,
    input wire [            2:0] state_reg
);

  localparam [2:0] ST_WAIT = 3'd2;

  // SLOTS
  a_alloc_with_slot :
  assert property (@(posedge clk) disable iff (!rst_n) trk_at_alloc_valid |-> at_slot_avail);
  a_exec_known :
  assert property (@(posedge clk) disable iff (!rst_n) trk_at_exec_valid |-> exec_hit != 0);
  a_check_known :
  assert property (@(posedge clk) disable iff (!rst_n) trk_at_check_valid |-> check_hit != 0);

  // CHECK ANSWERS
  a_check_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) at_check_valid |=> !at_check_valid);
  a_check_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n) at_check_valid |-> !at_done_valid);

  reg alloc_dup;
  integer i;
  always @* begin
    alloc_dup = 1'b0;
    for (i = 0; i < 8; i = i + 1) begin
      if (slot_used_reg[i] && slot_trk_reg[i*7+:7] == trk_at_alloc_trk) alloc_dup = 1'b1;
    end
  end
  a_alloc_unique_trk :
  assert property (@(posedge clk) disable iff (!rst_n) trk_at_alloc_valid |-> !alloc_dup);

  // BUFFER READ HANDSHAKE
  a_brd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      at_brd_valid && !db_at_brd_ready |=> at_brd_valid && $stable(
      at_brd_line
  ) && $stable(
      at_brd_beat
  ));
  a_brd_data_expected :
  assert property (@(posedge clk) disable iff (!rst_n) db_at_brd_rvalid |-> state_reg == ST_WAIT);
  a_brd_one_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
      at_brd_valid && db_at_brd_ready |=> !at_brd_valid);

  // BUFFER WRITE HANDSHAKE
  a_bwr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      at_bwr_valid && !db_at_bwr_ready |=> at_bwr_valid && $stable(
      at_bwr_line
  ) && $stable(
      at_bwr_beat
  ) && $stable(
      at_bwr_data
  ) && $stable(
      at_bwr_be
  ));
  a_bwr_enables :
  assert property (@(posedge clk) disable iff (!rst_n)
      at_bwr_valid |-> at_bwr_be != 0 && $countones(
      at_bwr_be
  ) <= 16);

  // DONE
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) at_done_valid |=> !at_done_valid);
  a_done_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n) at_done_valid |-> !at_bwr_valid);

endmodule

bind mhn_atomic_alu mhn_atomic_alu_sva u_sva (.*);
