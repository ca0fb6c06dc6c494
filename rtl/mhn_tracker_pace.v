// Write data pacing: holds DBIDResp and CompDBIDResp while the write beats owed would pass the budget.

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
    output wire [              `MHN_TRK_N-1:0] response_paced
);

  localparam integer N = `MHN_TRK_N;
  localparam integer OW = `MHN_WD_OWED_W;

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
  assign response_paced = response_queued_reg & data_response & write_data_expected_reg &
      ~((two_beats & {N{room_two}}) | (~two_beats & {N{room_one}}));

endmodule
