// Write data pacing: sends DBIDResp and CompDBIDResp oldest first while the write beats owed stay in the budget.

`include "mhn_defs.vh"

module mhn_tracker_pace (
    input  wire                                clk,
    input  wire                                rst_n,
    input  wire [              `MHN_TRK_N-1:0] valid_reg,
    input  wire [              `MHN_TRK_N-1:0] is_atomic_reg,
    input  wire [              `MHN_TRK_N-1:0] write_data_expected_reg,
    input  wire [              `MHN_TRK_N-1:0] atomic_slot_wanted_reg,
    input  wire [            `MHN_TRK_N*2-1:0] write_beats_flat,
    input  wire [              `MHN_TRK_N-1:0] response_queued_reg,
    input  wire [`MHN_TRK_N*`MHN_RSP_OP_W-1:0] response_opcode_flat,
    input  wire                                response_take,
    input  wire [              `MHN_TRK_W-1:0] response_index,
    output wire [              `MHN_TRK_N-1:0] response_paced,
    output wire [                          4:0] data_held
);

  localparam integer N = `MHN_TRK_N;
  localparam integer TW = `MHN_TRK_W;
  localparam integer OW = `MHN_WD_OWED_W;
  localparam integer QN = 16;
  localparam integer QW = 4;

  // OWED BEATS PER ENTRY
  // An entry owes beats from the cycle after its DBIDResp was taken until
  // its write data wait ends. Beats it has taken are no longer owed.
  wire [N-1:0] wait_running = valid_reg & write_data_expected_reg & ~response_queued_reg &
      ~atomic_slot_wanted_reg;
  wire [N-1:0] data_response;
  wire [N-1:0] two_beats;
  wire [1:0] owed[0:N-1];
  genvar g;
  generate
    for (g = 0; g < N; g = g + 1) begin : g_entry
      wire [`MHN_RSP_OP_W-1:0] opcode = response_opcode_flat[g*`MHN_RSP_OP_W+:`MHN_RSP_OP_W];
      wire [1:0] beats = write_beats_flat[g*2+:2];
      assign data_response[g] = (opcode == `MHN_RSP_DBID_RESP) | (opcode == `MHN_RSP_COMP_DBID_RESP);
      assign two_beats[g] = ~is_atomic_reg[g];
      assign owed[g] = ~wait_running[g] ? 2'd0 :
          (is_atomic_reg[g] ? 2'd1 : ({1'b0, ~beats[0]} + {1'b0, ~beats[1]}));
    end
  endgenerate

  // ADDER TREE
  // Pairs are summed level by level in place, which gives a balanced tree.
  reg [OW-1:0] owed_sum;
  always @(*) begin : comb_sum
    integer width;
    integer k;
    reg [OW-1:0] level_sum[0:N-1];
    for (k = 0; k < N; k = k + 1) begin
      level_sum[k] = {{(OW - 2) {1'b0}}, owed[k]};
    end
    for (width = N >> 1; width >= 1; width = width >> 1) begin
      for (k = 0; k < width; k = k + 1) begin
        level_sum[k] = level_sum[2*k] + level_sum[2*k+1];
      end
    end
    owed_sum = level_sum[0];
  end

  // The sum is registered, so in any cycle it misses the DBIDResp taken in
  // the cycle before. That one is added from taken_beats_reg.
  reg [OW-1:0] owed_sum_reg;
  reg [1:0] taken_beats_reg;
  wire take_counts = response_take & data_response[response_index] &
      write_data_expected_reg[response_index];
  wire [1:0] take_beats = ~take_counts ? 2'd0 : (two_beats[response_index] ? 2'd2 : 2'd1);
  always @(posedge clk) begin
    if (!rst_n) begin
      owed_sum_reg    <= {OW{1'b0}};
      taken_beats_reg <= 2'd0;
    end else begin
      owed_sum_reg    <= owed_sum;
      taken_beats_reg <= take_beats;
    end
  end

  // ROOM FOR ONE OR TWO BEATS
  wire [OW-1:0] owed_total = owed_sum_reg + {{(OW - 2) {1'b0}}, taken_beats_reg};
  wire room_one = (owed_total + {{(OW - 1) {1'b0}}, 1'b1}) <= `MHN_WD_BUDGET;
  wire room_two = (owed_total + {{(OW - 2) {1'b0}}, 2'd2}) <= `MHN_WD_BUDGET;

  // ORDER QUEUE
  // Every DBIDResp and CompDBIDResp that opens a write data wait is pushed
  // in the cycle after it is queued, and only the queue's head may be sent,
  // so a response held for the budget is never passed by a newer one. At
  // most two are queued in a cycle (one at L4 and one at an atomic's slot),
  // and when both come in one cycle the lower entry goes first. A head whose
  // response is gone, taken or dropped, is popped.
  wire [N-1:0] data_waiting = response_queued_reg & data_response & write_data_expected_reg;
  wire [N-1:0] data_queued = valid_reg & data_waiting;
  reg [N-1:0] data_queued_prev_reg;
  wire [N-1:0] data_rising = data_queued & ~data_queued_prev_reg;
  wire [N-1:0] rising_upward[0:TW];
  wire [N-1:0] rising_downward[0:TW];

  assign rising_upward[0]   = data_rising;
  assign rising_downward[0] = data_rising;

  genvar level;
  generate
    for (level = 0; level < TW; level = level + 1) begin : g_rising_prefix
      assign rising_upward[level+1] = rising_upward[level] | (rising_upward[level] << (1 << level));
      assign rising_downward[level+1] = rising_downward[level] | (rising_downward[level] >> (1 << level));
    end
  endgenerate

  wire [N-1:0] rising_lowest = data_rising & ~(rising_upward[TW] << 1);
  wire [N-1:0] rising_highest = data_rising & ~(rising_downward[TW] >> 1);
  wire push_one = |data_rising;
  wire push_two = push_one & (rising_lowest != rising_highest);
  reg [TW-1:0] lowest_index;
  reg [TW-1:0] highest_index;
  always @(*) begin : comb_rising
    integer r;
    lowest_index  = {TW{1'b0}};
    highest_index = {TW{1'b0}};
    for (r = 0; r < N; r = r + 1) begin
      lowest_index  = lowest_index | (r[TW-1:0] & {TW{rising_lowest[r]}});
      highest_index = highest_index | (r[TW-1:0] & {TW{rising_highest[r]}});
    end
  end

  reg [TW-1:0] order_reg[0:QN-1];
  reg [QW-1:0] head_reg;
  reg [QW-1:0] tail_reg;
  reg [QW:0] count_reg;
  wire order_any = count_reg != {(QW + 1) {1'b0}};
  wire [TW-1:0] head_index = order_reg[head_reg];
  wire [N-1:0] head_bit = order_any ? ({{(N - 1) {1'b0}}, 1'b1} << head_index) : {N{1'b0}};
  wire head_gone = order_any & ~|(head_bit & data_queued);
  wire head_taken = order_any & response_take & (response_index == head_index);
  wire pop = head_gone | head_taken;
  wire [1:0] push_count = {1'b0, push_one} + {1'b0, push_two};

  always @(posedge clk) begin
    if (!rst_n) begin
      data_queued_prev_reg <= {N{1'b0}};
      head_reg             <= {QW{1'b0}};
      tail_reg             <= {QW{1'b0}};
      count_reg            <= {(QW + 1) {1'b0}};
    end else begin
      data_queued_prev_reg <= data_queued;
      head_reg             <= head_reg + {{(QW - 1) {1'b0}}, pop};
      tail_reg             <= tail_reg + {{(QW - 2) {1'b0}}, push_count};
      count_reg            <= count_reg + {{(QW - 1) {1'b0}}, push_count} - {{QW{1'b0}}, pop};
    end
  end

  // queue storage, qualified by count_reg
  always @(posedge clk) begin
    if (push_one) begin
      order_reg[tail_reg] <= lowest_index;
    end
    if (push_two) begin
      order_reg[tail_reg+1'b1] <= highest_index;
    end
  end

  // Responses waiting for their push count as held, so a lookup at L4 sees
  // every response queued before it.
  assign data_held = count_reg + {3'd0, push_count};

  // PACED RESPONSES
  // Only the head may go, and only with room for its beats.
  wire [N-1:0] room_for = (two_beats & {N{room_two}}) | (~two_beats & {N{room_one}});
  assign response_paced = data_waiting & ~(head_bit & room_for);

endmodule
