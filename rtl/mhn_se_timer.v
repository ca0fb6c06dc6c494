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
    output wire [  `MHN_TRK_W-1:0] next_head_trk,
    output wire [`MHN_CSLOT_W-1:0] next_head_slot,
    output wire [       SEQ_W-1:0] next_head_seq,
    output wire [       SEQ_W-1:0] next_seq,
    output wire [   `MHN_TO_W-1:0] head_time,
    output wire [   `MHN_TO_W-1:0] head_age,
    output wire [   `MHN_TO_W-1:0] now,
    output wire                    room
);

  // Every snoop has the same timeout, so entries expire in the order they were
  // pushed and only the head is ever compared. Sends and expiries both run at
  // most one a cycle, so at most er_to_snp + 1 entries are live.
  localparam integer ROOM_LIMIT = DEPTH - 1;
  localparam integer ENTRY_W = `MHN_TRK_W + `MHN_CSLOT_W + `MHN_TO_W;
  localparam integer ROW_W = INDEX_W - 1;
  localparam integer RAM_W = 64;
  localparam [`MHN_TO_W-1:0] AGE_LIMIT = {1'b1, {(`MHN_TO_W - 1) {1'b0}}};  // older is stale

  reg [SEQ_W-1:0] wr_seq_reg;  // entries pushed
  reg [SEQ_W-1:0] rd_seq_reg;  // entries popped
  reg [SEQ_W-1:0] fetch_seq_reg;  // entries moved out of the RAM or past it
  reg [`MHN_TO_W-1:0] now_reg;

  // PREFETCH BUFFER
  // The head and the entry behind it sit in flops, and one RAM read may be in
  // flight behind them. Pops then run one a cycle while the RAM's read takes
  // a cycle. A push goes straight to the buffer while the RAM holds no entry
  // and the buffer has a free place, so an entry pushed into an empty queue
  // is the head in the next cycle, as it would be from flops.
  reg [ENTRY_W-1:0] buffer0_reg;
  reg [ENTRY_W-1:0] buffer1_reg;
  reg [1:0] buffer_count_reg;
  reg read_valid_reg;  // RAM read data arrives this cycle
  reg read_bank_reg;

  wire [SEQ_W-1:0] count = wr_seq_reg - rd_seq_reg;
  wire empty = (buffer_count_reg == 2'd0);
  reg [`MHN_TO_W-1:0] age_reg;  // now_reg minus the head's send cycle
  wire do_pop = pop && head_expired;
  wire [`MHN_TO_W-1:0] now_next = now_reg + {{(`MHN_TO_W - 1) {1'b0}}, 1'b1};
  wire ram_empty = (fetch_seq_reg == wr_seq_reg);
  wire [ENTRY_W-1:0] push_entry = {push_trk, push_slot, now_next};

  // Entries kept in the buffer after this cycle's pop, the read data included.
  wire [1:0] kept = buffer_count_reg + {1'b0, read_valid_reg} - {1'b0, do_pop};
  wire push_direct = push && ram_empty && (kept < 2'd2);
  wire fetch = !ram_empty && (kept < 2'd2);

  // RAM
  // Two two-port macros by entry parity give the 256 entries, and the word
  // holds one entry. The read row is never the row written in that cycle,
  // because unfetched entries are fewer than DEPTH.
  wire push_ram = push && !push_direct;
  wire [ROW_W-1:0] write_row = wr_seq_reg[INDEX_W-1:1];
  wire [ROW_W-1:0] read_row = fetch_seq_reg[INDEX_W-1:1];
  wire [RAM_W-1:0] write_word = {{(RAM_W - ENTRY_W) {1'b0}}, push_entry};
  wire [RAM_W-1:0] read_even;
  wire [RAM_W-1:0] read_odd;
  /* verilator lint_off UNUSEDSIGNAL */  // the RAM word is wider than an entry
  wire [RAM_W-1:0] read_word;
  /* verilator lint_on UNUSEDSIGNAL */

  mhn_ram_128x64_1r1w u_even (
      .clk    (clk),
      .rd_en  (fetch && !fetch_seq_reg[0]),
      .rd_addr(read_row),
      .rd_data(read_even),
      .wr_en  (push_ram && !wr_seq_reg[0]),
      .wr_addr(write_row),
      .wr_data(write_word)
  );

  mhn_ram_128x64_1r1w u_odd (
      .clk    (clk),
      .rd_en  (fetch && fetch_seq_reg[0]),
      .rd_addr(read_row),
      .rd_data(read_odd),
      .wr_en  (push_ram && wr_seq_reg[0]),
      .wr_addr(write_row),
      .wr_data(write_word)
  );

  assign read_word = read_bank_reg ? read_odd : read_even;

  wire [ENTRY_W-1:0] read_entry = read_word[ENTRY_W-1:0];

  // BUFFER UPDATE
  // The buffer, the read data and a direct push are lined up in queue order
  // and the popped head is dropped.
  reg  [ENTRY_W-1:0] line0;
  reg  [ENTRY_W-1:0] line1;
  reg  [ENTRY_W-1:0] line2;
  reg  [        1:0] line_count;

  always @* begin
    line0      = buffer0_reg;
    line1      = buffer1_reg;
    line2      = read_entry;
    line_count = buffer_count_reg;
    if (read_valid_reg) begin
      if (buffer_count_reg == 2'd0) begin
        line0 = read_entry;
      end else begin
        line1 = read_entry;
      end
      line_count = line_count + 2'd1;
    end
    if (push_direct) begin
      case (line_count)
        2'd0: line0 = push_entry;
        2'd1: line1 = push_entry;
        default: line2 = push_entry;
      endcase
    end
  end

  wire [  ENTRY_W-1:0] buffer0_next = do_pop ? line1 : line0;
  wire [  ENTRY_W-1:0] buffer1_next = do_pop ? line2 : line1;

  // HEAD AGE
  // The age of both head candidates is computed before the pop is known, so
  // the expiry compares and the DAT input hold start from a flop with no
  // subtract of their own in front.
  wire [`MHN_TO_W-1:0] age0_next = now_next - line0[`MHN_TO_W-1:0];
  wire [`MHN_TO_W-1:0] age1_next = now_next - line1[`MHN_TO_W-1:0];
  wire [`MHN_TO_W-1:0] age_next = do_pop ? age1_next : age0_next;

  // SEQUENCE COUNTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_seq_reg       <= {SEQ_W{1'b0}};
      rd_seq_reg       <= {SEQ_W{1'b0}};
      fetch_seq_reg    <= {SEQ_W{1'b0}};
      now_reg          <= {`MHN_TO_W{1'b0}};
      buffer_count_reg <= 2'd0;
      read_valid_reg   <= 1'b0;
      read_bank_reg    <= 1'b0;
    end else begin
      wr_seq_reg       <= wr_seq_reg + {{(SEQ_W - 1) {1'b0}}, push};
      rd_seq_reg       <= rd_seq_reg + {{(SEQ_W - 1) {1'b0}}, do_pop};
      fetch_seq_reg    <= fetch_seq_reg + {{(SEQ_W - 1) {1'b0}}, fetch || push_direct};
      now_reg          <= now_next;
      buffer_count_reg <= kept + {1'b0, push_direct};
      read_valid_reg   <= fetch;
      read_bank_reg    <= fetch_seq_reg[0];
    end
  end

  always @(posedge clk) begin
    buffer0_reg <= buffer0_next;
    buffer1_reg <= buffer1_next;
    age_reg     <= age_next;
  end

  // One place is kept for the snoop picked in this cycle's flit build stage. A flit
  // valid at the port in the send cycle plus er_to_snp still meets the wait,
  // so the entry expires one cycle later.
  assign room = (count < ROOM_LIMIT[SEQ_W-1:0]);
  assign head_time = buffer0_reg[`MHN_TO_W-1:0];
  assign now = now_reg;
  assign head_age = age_reg;
  assign head_expired = !empty && (age_reg > er_to_snp) && (age_reg < AGE_LIMIT);
  assign head_trk = buffer0_reg[ENTRY_W-1-:`MHN_TRK_W];
  assign head_slot = buffer0_reg[`MHN_TO_W+:`MHN_CSLOT_W];
  assign next_head_trk = buffer0_next[ENTRY_W-1-:`MHN_TRK_W];
  assign next_head_slot = buffer0_next[`MHN_TO_W+:`MHN_CSLOT_W];
  assign next_head_seq = rd_seq_reg + {{(SEQ_W - 1) {1'b0}}, do_pop};
  assign next_seq = wr_seq_reg + {{(SEQ_W - 1) {1'b0}}, push};

endmodule
