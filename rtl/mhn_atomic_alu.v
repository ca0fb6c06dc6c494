// Atomics ALU: operand slots and the read-modify-write of one beat.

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
    /* verilator lint_off UNUSEDSIGNAL */
    // Only TxnID, DataID, data and poison of an operand beat are used.
    input  wire [   `MHN_DAT_W-1:0] db_din_flit,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                     trk_din_take,
    input  wire                     trk_din_to_alu,
    input  wire                     trk_at_exec_valid,
    input  wire [   `MHN_TRK_W-1:0] trk_at_exec_trk,
    output wire                     at_brd_valid,
    input  wire                     db_at_brd_ready,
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
    output wire                     at_done_poison
);

  localparam integer SLOT_N = 8;
  localparam integer SLOT_W = 3;
  localparam integer TRK_W = `MHN_TRK_W;
  localparam integer DATA_W = `MHN_DATA_W;
  localparam integer BE_W = `MHN_BE_W;
  localparam integer PSN_W = `MHN_POISON_W;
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
  integer                            idx1;
  integer                            idx2;
  integer                            idx3;
  integer                            idx4;
  integer                            idx5;
  integer                            idx6;

  // OPERAND SLOTS
  reg     [              SLOT_N-1:0] used_reg;
  reg     [              SLOT_N-1:0] operand_valid_reg;
  reg     [              SLOT_N-1:0] exec_reg;
  reg     [        SLOT_N*TRK_W-1:0] trk_reg;
  reg     [SLOT_N*`MHN_REQ_OP_W-1:0] opcode_reg;
  reg     [            SLOT_N*6-1:0] offset_reg;
  reg     [            SLOT_N*3-1:0] size_reg;
  reg     [       SLOT_N*DATA_W-1:0] operand_reg;
  reg     [        SLOT_N*PSN_W-1:0] operand_poison_reg;

  reg     [              SLOT_N-1:0] used_next;
  reg     [              SLOT_N-1:0] operand_valid_next;
  reg     [              SLOT_N-1:0] exec_next;

  // lowest free slot
  reg     [              SLOT_W-1:0] free_slot;
  always @* begin
    free_slot = {SLOT_W{1'b0}};
    for (idx1 = SLOT_N - 1; idx1 >= 0; idx1 = idx1 - 1) begin
      if (!used_reg[idx1]) begin
        free_slot = idx1[SLOT_W-1:0];
      end
    end
  end

  assign at_slot_avail = !(&used_reg);

  // operand beat
  wire [`MHN_TXN_W-1:0] din_txn = db_din_flit[`MHN_DAT_TXN];
  wire [TRK_W-1:0] din_trk = din_txn[TRK_W-1:0];
  wire din_txn_ok = (din_txn[`MHN_TXN_W-1:TRK_W] == {(`MHN_TXN_W - TRK_W) {1'b0}});
  wire din_beat = db_din_flit[`MHN_DAT_DATAID];
  wire din_to_alu = db_din_valid && trk_din_take && trk_din_to_alu;

  reg [SLOT_N-1:0] operand_hit;
  reg [SLOT_N-1:0] exec_hit;
  always @* begin
    for (idx2 = 0; idx2 < SLOT_N; idx2 = idx2 + 1) begin
      operand_hit[idx2] = din_to_alu && din_txn_ok && used_reg[idx2] &&
          (trk_reg[idx2*TRK_W+:TRK_W] == din_trk) &&
          (offset_reg[idx2*6+5] == din_beat);
      exec_hit[idx2] = trk_at_exec_valid && used_reg[idx2] &&
          (trk_reg[idx2*TRK_W+:TRK_W] == trk_at_exec_trk);
    end
  end

  // EXECUTION STATE
  reg [       2:0] state_reg;
  reg [       2:0] state_next;
  reg [SLOT_W-1:0] cur_reg;
  reg [SLOT_W-1:0] pick;
  reg              pick_any;

  always @* begin
    pick     = {SLOT_W{1'b0}};
    pick_any = |exec_reg;
    for (idx3 = SLOT_N - 1; idx3 >= 0; idx3 = idx3 - 1) begin
      if (exec_reg[idx3]) begin
        pick = idx3[SLOT_W-1:0];
      end
    end
  end

  wire [        TRK_W-1:0] cur_trk = trk_reg[cur_reg*TRK_W+:TRK_W];
  wire [`MHN_REQ_OP_W-1:0] cur_opcode = opcode_reg[cur_reg*`MHN_REQ_OP_W+:`MHN_REQ_OP_W];
  wire [              5:0] cur_offset = offset_reg[cur_reg*6+:6];
  wire [              2:0] cur_size = size_reg[cur_reg*3+:3];
  wire                     cur_compare = (cur_opcode == `MHN_OP_ATOMIC_COMPARE);
  wire                     cur_swap = (cur_opcode == `MHN_OP_ATOMIC_SWAP);
  wire [              2:0] cur_aop = cur_opcode[2:0];

  // slot bookkeeping
  always @* begin
    used_next          = used_reg;
    operand_valid_next = operand_valid_reg | operand_hit;
    exec_next          = exec_reg | exec_hit;
    if (state_reg == ST_IDLE && pick_any) begin
      exec_next[pick] = 1'b0;
    end
    if (state_reg == ST_DONE) begin
      used_next[cur_reg]          = 1'b0;
      operand_valid_next[cur_reg] = 1'b0;
    end
    if (trk_at_alloc_valid && at_slot_avail) begin
      used_next[free_slot]          = 1'b1;
      operand_valid_next[free_slot] = 1'b0;
      exec_next[free_slot]          = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      used_reg          <= {SLOT_N{1'b0}};
      operand_valid_reg <= {SLOT_N{1'b0}};
      exec_reg          <= {SLOT_N{1'b0}};
    end else begin
      used_reg          <= used_next;
      operand_valid_reg <= operand_valid_next;
      exec_reg          <= exec_next;
    end
  end

  // slot payload, qualified by used_reg
  always @(posedge clk) begin
    if (trk_at_alloc_valid && at_slot_avail) begin
      trk_reg[free_slot*TRK_W+:TRK_W]                    <= trk_at_alloc_trk;
      opcode_reg[free_slot*`MHN_REQ_OP_W+:`MHN_REQ_OP_W] <= trk_at_opcode;
      offset_reg[free_slot*6+:6]                         <= trk_at_offset;
      size_reg[free_slot*3+:3]                           <= trk_at_size;
    end
    for (idx4 = 0; idx4 < SLOT_N; idx4 = idx4 + 1) begin
      if (operand_hit[idx4]) begin
        operand_reg[idx4*DATA_W+:DATA_W]      <= db_din_flit[`MHN_DAT_DATA];
        operand_poison_reg[idx4*PSN_W+:PSN_W] <= db_din_flit[`MHN_DAT_POISON];
      end
    end
  end

  // SEQUENCER
  wire skip_write;
  always @* begin
    state_next = state_reg;
    case (state_reg)
      ST_IDLE:    if (pick_any) state_next = ST_READ;
      ST_READ:    if (db_at_brd_ready) state_next = ST_WAIT;
      ST_WAIT:    if (db_at_brd_rvalid) state_next = ST_EXTRACT;
      ST_EXTRACT: state_next = ST_COMPUTE;
      ST_COMPUTE: state_next = ST_MERGE;
      ST_MERGE:   state_next = skip_write ? ST_DONE : ST_WRITE;
      ST_WRITE:   if (db_at_bwr_ready) state_next = ST_DONE;
      default:    state_next = ST_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      cur_reg   <= {SLOT_W{1'b0}};
    end else begin
      state_reg <= state_next;
      if (state_reg == ST_IDLE && pick_any) begin
        cur_reg <= pick;
      end
    end
  end

  // OLD BEAT REGISTER
  reg [DATA_W-1:0] old_beat_reg;
  reg [ PSN_W-1:0] old_poison_reg;
  always @(posedge clk) begin
    if (state_reg == ST_WAIT && db_at_brd_rvalid) begin
      old_beat_reg   <= db_at_brd_data;
      old_poison_reg <= db_at_brd_poison;
    end
  end

  // EXTRACT
  // The compare value is the half of the window at the address and the swap
  // value the other half, so the swap lane is the address lane XOR half size.
  wire [4:0] lane = cur_offset[4:0];
  wire [5:0] window_bytes = 6'd1 << cur_size;
  wire [       4:0] value_bytes_m1 = cur_compare ? ((window_bytes[5:1]) - 5'd1) :
      (window_bytes[4:0] - 5'd1);
  wire [4:0] half_bytes = window_bytes[5:1];
  wire [4:0] swap_lane = lane ^ half_bytes;
  wire [4:0] window_lane = lane & ~(window_bytes[4:0] - 5'd1);
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the 64-bit chunk index of the last byte is needed.
  wire [4:0] window_last = window_lane + (window_bytes[4:0] - 5'd1);
  wire [4:0] line_last = lane + value_bytes_m1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [DATA_W-1:0] cur_operand = operand_reg[cur_reg*DATA_W+:DATA_W];
  wire [PSN_W-1:0] cur_operand_poison = operand_poison_reg[cur_reg*PSN_W+:PSN_W];

  /* verilator lint_off UNUSEDSIGNAL */
  // A value is at most 16 bytes, so only the low half of each shift is used.
  wire [DATA_W-1:0] old_shift = old_beat_reg >> {lane, 3'b000};
  wire [DATA_W-1:0] operand_shift = cur_operand >> {lane, 3'b000};
  wire [DATA_W-1:0] swap_shift = cur_operand >> {swap_lane, 3'b000};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [7:0] value_bits = {value_bytes_m1 + 5'd1, 3'b000};
  wire [VALUE_W-1:0] value_mask = ~({VALUE_W{1'b1}} << value_bits);

  // 64-bit chunks the operation touches in the line and in the operand
  wire [1:0] operand_first = cur_compare ? window_lane[4:3] : lane[4:3];
  wire [1:0] operand_last = cur_compare ? window_last[4:3] : line_last[4:3];
  reg [PSN_W-1:0] line_chunks;
  reg [PSN_W-1:0] operand_chunks;
  always @* begin
    for (idx5 = 0; idx5 < PSN_W; idx5 = idx5 + 1) begin
      line_chunks[idx5]    = (idx5[1:0] >= lane[4:3]) && (idx5[1:0] <= line_last[4:3]);
      operand_chunks[idx5] = (idx5[1:0] >= operand_first) && (idx5[1:0] <= operand_last);
    end
  end

  // sign bit of a 1 to 8 byte value
  reg [63:0] sign_fill;
  always @* begin
    case (cur_size[1:0])
      2'd0:    sign_fill = {{56{old_shift[7]}}, 8'd0};
      2'd1:    sign_fill = {{48{old_shift[15]}}, 16'd0};
      2'd2:    sign_fill = {{32{old_shift[31]}}, 32'd0};
      default: sign_fill = 64'd0;
    endcase
  end
  reg [63:0] operand_sign_fill;
  always @* begin
    case (cur_size[1:0])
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
      poisoned_reg       <= !operand_valid_reg[cur_reg] || |(old_poison_reg & line_chunks) ||
          |(cur_operand_poison & operand_chunks);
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
    if (cur_compare) begin
      new_value = swap_value_reg;
    end else if (!cur_swap) begin
      case (cur_aop)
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

  assign skip_write = poisoned_reg || (cur_compare && !equal_reg);

  reg [DATA_W-1:0] write_data_reg;
  reg [  BE_W-1:0] write_be_reg;
  reg [  BE_W-1:0] value_be;
  always @* begin
    value_be = {BE_W{1'b0}};
    for (idx6 = 0; idx6 < VALUE_W / 8; idx6 = idx6 + 1) begin
      value_be[idx6] = value_mask_reg[idx6*8];
    end
  end

  always @(posedge clk) begin
    if (state_reg == ST_MERGE) begin
      write_data_reg <= {{(DATA_W - VALUE_W) {1'b0}}, new_value & value_mask_reg} << {lane, 3'b000};
      write_be_reg <= value_be << lane;
    end
  end

  // DONE
  reg done_valid_reg;
  reg [TRK_W-1:0] done_trk_reg;
  reg done_poison_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      done_valid_reg  <= 1'b0;
      done_trk_reg    <= {TRK_W{1'b0}};
      done_poison_reg <= 1'b0;
    end else begin
      done_valid_reg <= (state_reg == ST_DONE);
      if (state_reg == ST_DONE) begin
        done_trk_reg    <= cur_trk;
        done_poison_reg <= poisoned_reg;
      end
    end
  end

  // BUFFER PORTS
  assign at_brd_valid   = (state_reg == ST_READ);
  assign at_brd_line    = cur_trk;
  assign at_brd_beat    = cur_offset[5];
  assign at_bwr_valid   = (state_reg == ST_WRITE);
  assign at_bwr_line    = cur_trk;
  assign at_bwr_beat    = cur_offset[5];
  assign at_bwr_data    = write_data_reg;
  assign at_bwr_be      = write_be_reg;
  assign at_done_valid  = done_valid_reg;
  assign at_done_trk    = done_trk_reg;
  assign at_done_poison = done_poison_reg;

endmodule
