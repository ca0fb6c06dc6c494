// Atomics ALU: operand slots, the poison check of the target and the read-modify-write of one beat.

`include "mhn_defs.vh"

module mhn_atomic_alu (
    input  wire                     clk,
    input  wire                     rst_n,
    output wire                     at_slot_avail,
    input  wire                     trk_at_alloc_valid,
    input  wire [   `MHN_TRK_W-1:0] trk_at_alloc_trk,
    input  wire [`MHN_REQ_OP_W-1:0] trk_at_opcode,
    input  wire [              5:0] trk_at_offset,
    input  wire [              2:0] trk_at_size,
    input  wire                     db_din_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // only TxnID, DataID, data and poison of an operand beat
    input  wire [   `MHN_DAT_W-1:0] db_din_flit,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                     trk_din_take,
    input  wire                     trk_din_to_alu,
    input  wire                     trk_at_exec_valid,
    input  wire [   `MHN_TRK_W-1:0] trk_at_exec_trk,
    input  wire                     trk_at_exec_skip,
    input  wire                     trk_at_check_valid,
    input  wire [   `MHN_TRK_W-1:0] trk_at_check_trk,
    output wire                     at_check_valid,
    output wire [   `MHN_TRK_W-1:0] at_check_trk,
    output wire                     at_check_poison,
    output wire                     at_brd_valid,
    input  wire                     db_at_brd_ready,
    input  wire                     db_at_brd_pending,
    output wire [   `MHN_TRK_W-1:0] at_brd_line,
    output wire                     at_brd_beat,
    input  wire                     db_at_brd_rvalid,
    input  wire [  `MHN_DATA_W-1:0] db_at_brd_data,
    input  wire [`MHN_POISON_W-1:0] db_at_brd_poison,
    output wire                     at_bwr_valid,
    input  wire                     db_at_bwr_ready,
    output wire [   `MHN_TRK_W-1:0] at_bwr_line,
    output wire                     at_bwr_beat,
    output wire [  `MHN_DATA_W-1:0] at_bwr_data,
    output wire [    `MHN_BE_W-1:0] at_bwr_be,
    output wire                     at_done_valid,
    output wire [   `MHN_TRK_W-1:0] at_done_trk,
    output wire                     at_done_poison,
    output wire                     at_done_unchanged
);

  localparam integer SLOT_N = 8;
  localparam integer SLOT_W = 3;
  localparam integer TRK_W = `MHN_TRK_W;
  localparam integer DATA_W = `MHN_DATA_W;
  localparam integer BE_W = `MHN_BE_W;
  localparam integer POISON_W = `MHN_POISON_W;
  localparam integer VALUE_W = 128;  // widest value: half of a 32-byte compare

  // STATES
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_READ = 3'd1;
  localparam [2:0] ST_WAIT = 3'd2;
  localparam [2:0] ST_EXTRACT = 3'd3;
  localparam [2:0] ST_COMPUTE = 3'd4;
  localparam [2:0] ST_MERGE = 3'd5;
  localparam [2:0] ST_WRITE = 3'd6;
  localparam [2:0] ST_DONE = 3'd7;
  integer                            i1;
  integer                            i2;
  integer                            i4;
  integer                            i5;
  integer                            i6;

  // OPERAND SLOTS
  reg     [              SLOT_N-1:0] slot_used_reg;
  reg     [              SLOT_N-1:0] slot_operand_valid_reg;
  reg     [              SLOT_N-1:0] slot_exec_reg;
  reg     [              SLOT_N-1:0] slot_skip_reg;  // old line not loaded, operation not performed
  reg     [              SLOT_N-1:0] slot_check_reg;
  reg     [        SLOT_N*TRK_W-1:0] slot_trk_reg;
  reg     [SLOT_N*`MHN_REQ_OP_W-1:0] slot_opcode_reg;
  reg     [            SLOT_N*6-1:0] slot_offset_reg;
  reg     [            SLOT_N*3-1:0] slot_size_reg;
  reg     [       SLOT_N*DATA_W-1:0] slot_operand_reg;
  reg     [     SLOT_N*POISON_W-1:0] slot_operand_poison_reg;

  reg     [              SLOT_N-1:0] slot_used_next;
  reg     [              SLOT_N-1:0] slot_operand_valid_next;
  reg     [              SLOT_N-1:0] slot_exec_next;
  reg     [              SLOT_N-1:0] slot_check_next;

  // lowest free slot
  reg     [              SLOT_W-1:0] free_slot;
  always @* begin
    free_slot = {SLOT_W{1'b0}};
    for (i1 = SLOT_N - 1; i1 >= 0; i1 = i1 - 1) begin
      if (!slot_used_reg[i1]) begin
        free_slot = i1[SLOT_W-1:0];
      end
    end
  end

  assign at_slot_avail = !(&slot_used_reg);

  // operand beat
  wire [`MHN_TXN_W-1:0] operand_txn = db_din_flit[`MHN_DAT_TXN];
  wire [TRK_W-1:0] operand_trk = operand_txn[TRK_W-1:0];
  wire operand_txn_ok = (operand_txn[`MHN_TXN_W-1:TRK_W] == {(`MHN_TXN_W - TRK_W) {1'b0}});
  wire operand_beat = db_din_flit[`MHN_DAT_DATAID];
  wire operand_arrives = db_din_valid && trk_din_take && trk_din_to_alu;

  reg [SLOT_N-1:0] operand_hit;
  reg [SLOT_N-1:0] exec_hit;
  reg [SLOT_N-1:0] check_hit;
  always @* begin
    for (i2 = 0; i2 < SLOT_N; i2 = i2 + 1) begin
      operand_hit[i2] = operand_arrives && operand_txn_ok && slot_used_reg[i2] &&
          (slot_trk_reg[i2*TRK_W+:TRK_W] == operand_trk) &&
          (slot_offset_reg[i2*6+5] == operand_beat);
      exec_hit[i2] = trk_at_exec_valid && slot_used_reg[i2] &&
          (slot_trk_reg[i2*TRK_W+:TRK_W] == trk_at_exec_trk);
      check_hit[i2] = trk_at_check_valid && slot_used_reg[i2] &&
          (slot_trk_reg[i2*TRK_W+:TRK_W] == trk_at_check_trk);
    end
  end

  // EXECUTION STATE
  // A poison check reads the target beat of the old line, as an execution
  // does, and answers whether a chunk the operation touches is poisoned.
  // Slots with a check or an execution waiting are served in round-robin
  // order, so an operation waits for at most one operation of every other
  // slot. Priority for checks would let new checks starve an execution.
  reg  [       2:0] state_reg;
  reg  [       2:0] state_next;
  reg  [SLOT_W-1:0] current_slot_reg;
  reg               checking_reg;

  wire [SLOT_N-1:0] start_request = slot_check_reg | slot_exec_reg;
  wire              start_any;
  wire [SLOT_N-1:0] start_grant;
  wire [SLOT_W-1:0] start_pick;
  wire              start_take = (state_reg == ST_IDLE);
  wire              start_check = |(start_grant & slot_check_reg);

  mhn_rr_arbiter #(
      .N(SLOT_N),
      .W(SLOT_W)
  ) u_pick_start (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (start_request),
      .take       (start_take),
      .grant_valid(start_any),
      .grant      (start_grant),
      .grant_index(start_pick)
  );

  wire [TRK_W-1:0] current_trk = slot_trk_reg[current_slot_reg*TRK_W+:TRK_W];
  wire [`MHN_REQ_OP_W-1:0] current_opcode = slot_opcode_reg[current_slot_reg*`MHN_REQ_OP_W+:`MHN_REQ_OP_W];
  wire [5:0] current_offset = slot_offset_reg[current_slot_reg*6+:6];
  wire [2:0] current_size = slot_size_reg[current_slot_reg*3+:3];
  wire current_compare = (current_opcode == `MHN_OP_ATOMIC_COMPARE);

  // A read whose row still waits for a fill or a release gives up its turn
  // and goes back into the round-robin order. Holding the ALU until the row
  // lands would stall every other slot behind a parked-row merge, which the
  // bank order does not bound.
  wire read_requeue = (state_reg == ST_READ) && !db_at_brd_ready && db_at_brd_pending;
  wire current_swap = (current_opcode == `MHN_OP_ATOMIC_SWAP);
  wire [2:0] current_atomic_op = current_opcode[2:0];

  // slot bookkeeping
  always @* begin
    slot_used_next          = slot_used_reg;
    slot_operand_valid_next = slot_operand_valid_reg | operand_hit;
    slot_exec_next          = slot_exec_reg | exec_hit;
    slot_check_next         = slot_check_reg | check_hit;
    if (start_take && start_any) begin
      slot_check_next = slot_check_next & ~start_grant;
      slot_exec_next  = slot_exec_next & ~start_grant;
    end
    if (read_requeue) begin
      slot_check_next[current_slot_reg] = slot_check_next[current_slot_reg] | checking_reg;
      slot_exec_next[current_slot_reg]  = slot_exec_next[current_slot_reg] | !checking_reg;
    end
    if (state_reg == ST_DONE) begin
      slot_used_next[current_slot_reg]          = 1'b0;
      slot_operand_valid_next[current_slot_reg] = 1'b0;
    end
    if (trk_at_alloc_valid && at_slot_avail) begin
      slot_used_next[free_slot]          = 1'b1;
      slot_operand_valid_next[free_slot] = 1'b0;
      slot_exec_next[free_slot]          = 1'b0;
      slot_check_next[free_slot]         = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_skip_reg <= {SLOT_N{1'b0}};
    end else begin
      slot_skip_reg <= (slot_skip_reg & ~exec_hit) | (exec_hit & {SLOT_N{trk_at_exec_skip}});
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_used_reg          <= {SLOT_N{1'b0}};
      slot_operand_valid_reg <= {SLOT_N{1'b0}};
      slot_exec_reg          <= {SLOT_N{1'b0}};
      slot_check_reg         <= {SLOT_N{1'b0}};
    end else begin
      slot_used_reg          <= slot_used_next;
      slot_operand_valid_reg <= slot_operand_valid_next;
      slot_exec_reg          <= slot_exec_next;
      slot_check_reg         <= slot_check_next;
    end
  end

  // slot payload, qualified by slot_used_reg
  always @(posedge clk) begin
    if (trk_at_alloc_valid && at_slot_avail) begin
      slot_trk_reg[free_slot*TRK_W+:TRK_W]                    <= trk_at_alloc_trk;
      slot_opcode_reg[free_slot*`MHN_REQ_OP_W+:`MHN_REQ_OP_W] <= trk_at_opcode;
      slot_offset_reg[free_slot*6+:6]                         <= trk_at_offset;
      slot_size_reg[free_slot*3+:3]                           <= trk_at_size;
    end
    for (i4 = 0; i4 < SLOT_N; i4 = i4 + 1) begin
      if (operand_hit[i4]) begin
        slot_operand_reg[i4*DATA_W+:DATA_W]            <= db_din_flit[`MHN_DAT_DATA];
        slot_operand_poison_reg[i4*POISON_W+:POISON_W] <= db_din_flit[`MHN_DAT_POISON];
      end
    end
  end

  // SEQUENCER
  wire skip_write;
  always @* begin
    state_next = state_reg;
    case (state_reg)
      ST_IDLE:    if (start_any) state_next = ST_READ;
      ST_READ: begin
        if (db_at_brd_ready) begin
          state_next = ST_WAIT;
        end else if (db_at_brd_pending) begin
          state_next = ST_IDLE;
        end
      end
      ST_WAIT:    if (db_at_brd_rvalid) state_next = ST_EXTRACT;
      ST_EXTRACT: state_next = checking_reg ? ST_IDLE : ST_COMPUTE;
      ST_COMPUTE: state_next = ST_MERGE;
      ST_MERGE:   state_next = skip_write ? ST_DONE : ST_WRITE;
      ST_WRITE:   if (db_at_bwr_ready) state_next = ST_DONE;
      default:    state_next = ST_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      current_slot_reg <= {SLOT_W{1'b0}};
      checking_reg <= 1'b0;
    end else begin
      state_reg <= state_next;
      if (start_take && start_any) begin
        current_slot_reg <= start_pick;
        checking_reg     <= start_check;
      end
    end
  end

  // OLD BEAT REGISTER
  reg [  DATA_W-1:0] old_beat_reg;
  reg [POISON_W-1:0] old_poison_reg;
  always @(posedge clk) begin
    if (state_reg == ST_WAIT && db_at_brd_rvalid) begin
      old_beat_reg   <= db_at_brd_data;
      old_poison_reg <= db_at_brd_poison;
    end
  end

  // EXTRACT
  // The compare value is the half of the window at the address and the swap
  // value the other half, so the swap lane is the address lane XOR half size.
  wire [4:0] lane = current_offset[4:0];
  wire [5:0] window_bytes = 6'd1 << current_size;
  wire [       4:0] value_bytes_minus_one = current_compare ? ((window_bytes[5:1]) - 5'd1) :
      (window_bytes[4:0] - 5'd1);
  wire [4:0] half_bytes = window_bytes[5:1];
  wire [4:0] swap_lane = lane ^ half_bytes;
  wire [4:0] window_lane = lane & ~(window_bytes[4:0] - 5'd1);
  /* verilator lint_off UNUSEDSIGNAL */  // only the 64-bit chunk index of the last byte is used
  wire [4:0] window_last = window_lane + (window_bytes[4:0] - 5'd1);
  wire [4:0] line_last = lane + value_bytes_minus_one;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [DATA_W-1:0] current_operand = slot_operand_reg[current_slot_reg*DATA_W+:DATA_W];
  wire [POISON_W-1:0] current_operand_poison = slot_operand_poison_reg[current_slot_reg*POISON_W+:POISON_W];

  /* verilator lint_off UNUSEDSIGNAL */  // a value is at most 16 bytes, so only the low half is used
  wire [DATA_W-1:0] old_shift = old_beat_reg >> {lane, 3'b000};
  wire [DATA_W-1:0] operand_shift = current_operand >> {lane, 3'b000};
  wire [DATA_W-1:0] swap_shift = current_operand >> {swap_lane, 3'b000};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [7:0] value_bits = {value_bytes_minus_one + 5'd1, 3'b000};
  wire [VALUE_W-1:0] value_mask = ~({VALUE_W{1'b1}} << value_bits);

  // 64-bit chunks the operation touches in the line and in the operand
  wire [1:0] operand_first = current_compare ? window_lane[4:3] : lane[4:3];
  wire [1:0] operand_last = current_compare ? window_last[4:3] : line_last[4:3];
  reg [POISON_W-1:0] line_chunks;
  reg [POISON_W-1:0] operand_chunks;
  always @* begin
    for (i5 = 0; i5 < POISON_W; i5 = i5 + 1) begin
      line_chunks[i5]    = (i5[1:0] >= lane[4:3]) && (i5[1:0] <= line_last[4:3]);
      operand_chunks[i5] = (i5[1:0] >= operand_first) && (i5[1:0] <= operand_last);
    end
  end

  // sign bit of a 1 to 8 byte value
  reg [63:0] sign_fill;
  always @* begin
    case (current_size[1:0])
      2'd0:    sign_fill = {{56{old_shift[7]}}, 8'd0};
      2'd1:    sign_fill = {{48{old_shift[15]}}, 16'd0};
      2'd2:    sign_fill = {{32{old_shift[31]}}, 32'd0};
      default: sign_fill = 64'd0;
    endcase
  end
  reg [63:0] operand_sign_fill;
  always @* begin
    case (current_size[1:0])
      2'd0:    operand_sign_fill = {{56{operand_shift[7]}}, 8'd0};
      2'd1:    operand_sign_fill = {{48{operand_shift[15]}}, 16'd0};
      2'd2:    operand_sign_fill = {{32{operand_shift[31]}}, 32'd0};
      default: operand_sign_fill = 64'd0;
    endcase
  end

  reg [VALUE_W-1:0] old_value_reg;
  reg [VALUE_W-1:0] operand_value_reg;
  reg [VALUE_W-1:0] swap_value_reg;
  reg [       63:0] old_signed_reg;
  reg [       63:0] operand_signed_reg;
  reg               poisoned_reg;
  reg [VALUE_W-1:0] value_mask_reg;

  always @(posedge clk) begin
    if (state_reg == ST_EXTRACT) begin
      old_value_reg <= old_shift[VALUE_W-1:0] & value_mask;
      operand_value_reg <= operand_shift[VALUE_W-1:0] & value_mask;
      swap_value_reg <= swap_shift[VALUE_W-1:0] & value_mask;
      old_signed_reg <= (old_shift[63:0] & value_mask[63:0]) | sign_fill;
      operand_signed_reg <= (operand_shift[63:0] & value_mask[63:0]) | operand_sign_fill;
      value_mask_reg <= value_mask;
      poisoned_reg       <= !slot_operand_valid_reg[current_slot_reg] || slot_skip_reg[current_slot_reg] ||
          |(old_poison_reg & line_chunks) ||
          |(current_operand_poison & operand_chunks);
    end
  end

  // COMPUTE
  reg [63:0] sum_reg;
  reg        less_signed_reg;
  reg        less_unsigned_reg;
  reg        equal_reg;

  always @(posedge clk) begin
    if (state_reg == ST_COMPUTE) begin
      sum_reg           <= old_value_reg[63:0] + operand_value_reg[63:0];
      less_signed_reg   <= ($signed(old_signed_reg) < $signed(operand_signed_reg));
      less_unsigned_reg <= (old_value_reg[63:0] < operand_value_reg[63:0]);
      equal_reg         <= (old_value_reg == operand_value_reg);
    end
  end

  // MERGE
  reg [VALUE_W-1:0] new_value;
  always @* begin
    new_value = operand_value_reg;
    if (current_compare) begin
      new_value = swap_value_reg;
    end else if (!current_swap) begin
      case (current_atomic_op)
        `MHN_AOP_ADD:  new_value = {64'd0, sum_reg};
        `MHN_AOP_CLR:  new_value = old_value_reg & ~operand_value_reg;
        `MHN_AOP_EOR:  new_value = old_value_reg ^ operand_value_reg;
        `MHN_AOP_SET:  new_value = old_value_reg | operand_value_reg;
        `MHN_AOP_SMAX: new_value = less_signed_reg ? operand_value_reg : old_value_reg;
        `MHN_AOP_SMIN: new_value = less_signed_reg ? old_value_reg : operand_value_reg;
        `MHN_AOP_UMAX: new_value = less_unsigned_reg ? operand_value_reg : old_value_reg;
        default:       new_value = less_unsigned_reg ? old_value_reg : operand_value_reg;
      endcase
    end
  end

  assign skip_write = poisoned_reg || (current_compare && !equal_reg);

  reg [DATA_W-1:0] write_data_reg;
  reg [  BE_W-1:0] write_be_reg;
  reg [  BE_W-1:0] value_be;
  always @* begin
    value_be = {BE_W{1'b0}};
    for (i6 = 0; i6 < VALUE_W / 8; i6 = i6 + 1) begin
      value_be[i6] = value_mask_reg[i6*8];
    end
  end

  always @(posedge clk) begin
    if (state_reg == ST_MERGE) begin
      write_data_reg <= {{(DATA_W - VALUE_W) {1'b0}}, new_value & value_mask_reg} << {lane, 3'b000};
      write_be_reg <= value_be << lane;
    end
  end

  // CHECK ANSWER
  // Only the chunks of the old line the operation touches count here; a
  // poisoned operand is seen by the tracker when it takes the beat.
  reg check_valid_reg;
  reg [TRK_W-1:0] check_trk_reg;
  reg check_poison_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      check_valid_reg  <= 1'b0;
      check_trk_reg    <= {TRK_W{1'b0}};
      check_poison_reg <= 1'b0;
    end else begin
      check_valid_reg <= (state_reg == ST_EXTRACT) && checking_reg;
      if ((state_reg == ST_EXTRACT) && checking_reg) begin
        check_trk_reg    <= current_trk;
        check_poison_reg <= |(old_poison_reg & line_chunks);
      end
    end
  end

  // DONE
  reg done_valid_reg;
  reg [TRK_W-1:0] done_trk_reg;
  reg done_poison_reg;
  reg done_unchanged_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      done_valid_reg     <= 1'b0;
      done_trk_reg       <= {TRK_W{1'b0}};
      done_poison_reg    <= 1'b0;
      done_unchanged_reg <= 1'b0;
    end else begin
      done_valid_reg <= (state_reg == ST_DONE);
      if (state_reg == ST_DONE) begin
        done_trk_reg       <= current_trk;
        done_poison_reg    <= poisoned_reg;
        done_unchanged_reg <= !poisoned_reg && current_compare && !equal_reg;
      end
    end
  end

  // BUFFER PORTS
  assign at_brd_valid      = (state_reg == ST_READ);
  assign at_brd_line       = current_trk;
  assign at_brd_beat       = current_offset[5];
  assign at_bwr_valid      = (state_reg == ST_WRITE);
  assign at_bwr_line       = current_trk;
  assign at_bwr_beat       = current_offset[5];
  assign at_bwr_data       = write_data_reg;
  assign at_bwr_be         = write_be_reg;
  assign at_done_valid     = done_valid_reg;
  assign at_done_trk       = done_trk_reg;
  assign at_done_poison    = done_poison_reg;
  assign at_done_unchanged = done_unchanged_reg;
  assign at_check_valid    = check_valid_reg;
  assign at_check_trk      = check_trk_reg;
  assign at_check_poison   = check_poison_reg;

endmodule
