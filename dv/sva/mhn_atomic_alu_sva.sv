// Bound checker of mhn_atomic_alu.

`include "mhn_defs.vh"

module mhn_atomic_alu_sva (
    input wire                     clk,
    input wire                     rst_n,
    input wire                     at_slot_avail,
    input wire                     trk_at_alloc_valid,
    input wire [   `MHN_TRK_W-1:0] trk_at_alloc_trk,
    input wire                     trk_at_exec_valid,
    input wire                     at_brd_valid,
    input wire                     db_at_brd_ready,
    input wire                     db_at_brd_pending,
    input wire [   `MHN_TRK_W-1:0] at_brd_line,
    input wire                     at_brd_beat,
    input wire                     db_at_brd_rvalid,
    input wire                     at_bwr_valid,
    input wire                     db_at_bwr_ready,
    input wire [   `MHN_TRK_W-1:0] at_bwr_line,
    input wire                     at_bwr_beat,
    input wire [  `MHN_DATA_W-1:0] at_bwr_data,
    input wire [    `MHN_BE_W-1:0] at_bwr_be,
    input wire                     at_done_valid,
    input wire [              7:0] slot_used_reg,
    input wire [          8*7-1:0] slot_trk_reg,
    input wire [              7:0] exec_hit,
    input wire                     trk_at_check_valid,
    input wire [              7:0] check_hit,
    input wire                     at_check_valid,
    input wire [              2:0] state_reg,
    input wire [              7:0] slot_check_reg,
    input wire [              7:0] slot_exec_reg,
    input wire                     start_take,
    input wire                     start_any,
    input wire [              7:0] start_grant,
    input wire [              2:0] current_slot_reg,
    input wire                     checking_reg,
    input wire [`MHN_REQ_OP_W-1:0] current_opcode
);

  localparam [2:0] ST_WAIT = 3'd2;
  localparam [2:0] ST_DONE = 3'd7;

  // BOUNDS
  // An operation takes eight cycles from its start to its done pulse, plus
  // the cycles its buffer read and write are refused. The bank order
  // refuses the write at most two cycles and a read of a settled row at
  // most six. Eight slots served in turn give the bound from an execution
  // request to its done pulse.
  localparam integer SLOTS = 8;
  localparam integer READ_WAIT_MAX = 6;
  localparam integer WRITE_WAIT_MAX = 2;
  localparam integer OP_MAX = 8 + READ_WAIT_MAX + WRITE_WAIT_MAX;
  localparam integer EXEC_BOUND = SLOTS * OP_MAX + 1;
  localparam integer WRITE_SPACING = 8;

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

  // A slot waits for one operation at a time, so round-robin order bounds
  // the operations ahead of it.
  a_one_op_per_slot :
  assert property (@(posedge clk) disable iff (!rst_n) (slot_check_reg & slot_exec_reg) == 8'd0);
  a_hit_idle_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((exec_hit | check_hit) & (slot_check_reg | slot_exec_reg)) == 8'd0);
  a_hit_one_kind :
  assert property (@(posedge clk) disable iff (!rst_n) (exec_hit & check_hit) == 8'd0);

  // START ORDER
  a_start_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) start_take && start_any |-> $onehot(
      start_grant
  ) && (start_grant & (slot_check_reg | slot_exec_reg)) != 0);

  // Starts of other slots while a slot waits: at most one for every other slot.
  reg [3:0] starts_ahead_reg[0:SLOTS-1];
  integer s;
  always @(posedge clk) begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      if (!rst_n || !(slot_check_reg[s] || slot_exec_reg[s])) begin
        starts_ahead_reg[s] <= 4'd0;
      end else if (start_take && start_any && !start_grant[s]) begin
        starts_ahead_reg[s] <= starts_ahead_reg[s] + 4'd1;
      end
    end
  end
  genvar g;
  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : g_slot
      a_start_fair :
      assert property (@(posedge clk) disable iff (!rst_n) starts_ahead_reg[g] <= SLOTS - 1);
    end
  endgenerate

  // EXECUTION BOUND
  // Cycles from each slot's execution request to its done pulse.
  reg [7:0] exec_age_reg[0:SLOTS-1];
  reg [SLOTS-1:0] exec_open_reg;
  reg [2:0] done_slot_reg;
  always @(posedge clk) begin
    if (state_reg == ST_DONE) done_slot_reg <= current_slot_reg;
    for (s = 0; s < SLOTS; s = s + 1) begin
      if (!rst_n) begin
        exec_open_reg[s] <= 1'b0;
        exec_age_reg[s]  <= 8'd0;
      end else if (exec_hit[s]) begin
        exec_open_reg[s] <= 1'b1;
        exec_age_reg[s]  <= 8'd1;
      end else if (at_done_valid && done_slot_reg == s) begin
        exec_open_reg[s] <= 1'b0;
      end else if (exec_open_reg[s] && exec_age_reg[s] != 8'hFF) begin
        exec_age_reg[s] <= exec_age_reg[s] + 8'd1;
      end
    end
  end
  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : g_bound
      a_exec_bound :
      assert property (@(posedge clk) disable iff (!rst_n)
          exec_open_reg[g] |-> exec_age_reg[g] <= EXEC_BOUND);
    end
  endgenerate
  a_done_after_exec :
  assert property (@(posedge clk) disable iff (!rst_n) at_done_valid |-> exec_open_reg[done_slot_reg]);

  // BUFFER WAITS
  // The data buffer's bank bounds rest on ALU writes being at least eight
  // cycles apart.
  reg [3:0] read_wait_reg;
  reg [3:0] write_gap_reg;
  always @(posedge clk) begin
    if (!rst_n || !at_brd_valid || db_at_brd_ready || db_at_brd_pending) begin
      read_wait_reg <= 4'd0;
    end else if (read_wait_reg != 4'hF) begin
      read_wait_reg <= read_wait_reg + 4'd1;
    end
    if (!rst_n) begin
      write_gap_reg <= 4'hF;
    end else if (at_bwr_valid && db_at_bwr_ready) begin
      write_gap_reg <= 4'd1;
    end else if (write_gap_reg != 4'hF) begin
      write_gap_reg <= write_gap_reg + 4'd1;
    end
  end
  a_brd_wait :
  assert property (@(posedge clk) disable iff (!rst_n) read_wait_reg <= READ_WAIT_MAX);

  // A read of a row still being filled gives up its turn. The execution of
  // an AtomicLoad, AtomicSwap or AtomicCompare follows its CompData, which
  // left only after the row landed, so only a check or an AtomicStore can
  // meet such a row.
  a_brd_pending_requeue :
  assert property (@(posedge clk) disable iff (!rst_n)
      at_brd_valid && !db_at_brd_ready && db_at_brd_pending |=> !at_brd_valid &&
      (slot_check_reg | slot_exec_reg) != 0);
  a_exec_row_landed :
  assert property (@(posedge clk) disable iff (!rst_n)
      at_brd_valid && !checking_reg && current_opcode[6:3] != (`MHN_OP_ATOMIC_STORE >> 3) |->
      !db_at_brd_pending);
  a_bwr_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      at_bwr_valid && db_at_bwr_ready |-> write_gap_reg >= WRITE_SPACING);

  // BUFFER READ HANDSHAKE
  a_brd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      at_brd_valid && !db_at_brd_ready && !db_at_brd_pending |=> at_brd_valid && $stable(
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
