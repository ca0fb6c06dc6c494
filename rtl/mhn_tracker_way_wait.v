// Tracker queue of the requests that wait for a way of a pinned filter set.

`include "mhn_defs.vh"

module mhn_tracker_way_wait (
    input  wire                  clk,
    input  wire                  rst_n,
    // entry allocation
    input  wire                  req_accept,
    input  wire [`MHN_TRK_W-1:0] alloc_index,
    // lookup in L2
    input  wire                  l2_valid,
    input  wire [`MHN_TRK_W-1:0] l2_trk,
    input  wire [`MHN_TRK_N-1:0] set_match,
    // lookup in L4
    input  wire                  l4,
    input  wire [`MHN_TRK_W-1:0] l4_trk,
    input  wire                  l4_exempt,
    input  wire                  l4_no_way,
    input  wire                  l4_redo,
    // queue state
    output wire                  l4_way_yield,
    output wire [`MHN_TRK_N-1:0] way_queued
);

  localparam integer N = `MHN_TRK_N;
  localparam integer TW = `MHN_TRK_W;

  reg  [ N-1:0] waiting_reg;
  reg  [ N-1:0] waiting_next;
  reg  [TW-1:0] ahead_reg                                      [0:N-1];
  reg  [TW-1:0] ahead_next                                     [0:N-1];

  // L2: OTHER WAITERS OF THE SET
  // Lookups of one set are serialized from L1 to L4, so this count is still
  // exact when the lookup reaches L4.
  wire [ N-1:0] l2_self = {{(N - 1) {1'b0}}, 1'b1} << l2_trk;
  wire [ N-1:0] l2_others = set_match & waiting_reg & ~l2_self;

  reg           l3_any_reg;
  reg  [ N-1:0] l3_others_reg;
  reg           l4_any_reg;
  reg  [TW-1:0] l4_count_reg;
  reg  [ N-1:0] l4_others_reg;

  // L3: POPULATION COUNT
  // A balanced adder tree keeps the 128-bit count off a serial chain. Node k
  // adds nodes 2k + 1 and 2k + 2, and the leaves are the waiter bits.
  genvar node;
  wire [TW:0] count_tree[0:2*N-2];

  generate
    for (node = 0; node < N; node = node + 1) begin : g_leaf
      assign count_tree[N-1+node] = {{TW{1'b0}}, l3_others_reg[node]};
    end
    for (node = 0; node < N - 1; node = node + 1) begin : g_add
      assign count_tree[node] = count_tree[2*node+1] + count_tree[2*node+2];
    end
  endgenerate

  /* verilator lint_off UNUSEDSIGNAL */  // the waiter is never counted, so the count stays below N
  wire [TW:0] l3_count = count_tree[0];
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_n) begin
      l3_any_reg    <= 1'b0;
      l3_others_reg <= {N{1'b0}};
      l4_any_reg    <= 1'b0;
      l4_count_reg  <= {TW{1'b0}};
      l4_others_reg <= {N{1'b0}};
    end else begin
      l3_any_reg    <= l2_valid & (|l2_others);
      l3_others_reg <= l2_valid ? l2_others : {N{1'b0}};
      l4_any_reg    <= l3_any_reg;
      l4_count_reg  <= l3_count[TW-1:0];
      l4_others_reg <= l3_others_reg;
    end
  end

  // L4: YIELD, JOIN OR LEAVE
  // Only the oldest waiter of a set may take or pin one of its ways. Every
  // other lookup of the set, except a pull's second lookup, joins the queue
  // and is made again once all older waiters have left.
  wire l4_self_waiting = waiting_reg[l4_trk];
  wire l4_self_first = (ahead_reg[l4_trk] == {TW{1'b0}});
  wire l4_checked = l4 & ~l4_exempt;
  assign l4_way_yield = l4_checked & (l4_self_waiting ? ~l4_self_first : l4_any_reg);

  wire join_behind = l4_way_yield & ~l4_self_waiting;
  wire join_first = l4_checked & ~l4_way_yield & ~l4_self_waiting & l4_no_way;
  wire leave = l4_checked & ~l4_way_yield & l4_self_waiting & ~l4_redo;

  always @(*) begin : comb_queue
    integer i;
    waiting_next = waiting_reg;
    for (i = 0; i < N; i = i + 1) begin
      ahead_next[i] = ahead_reg[i];
      if (leave && l4_others_reg[i]) begin
        ahead_next[i] = ahead_reg[i] - {{(TW - 1) {1'b0}}, 1'b1};
      end
      if (l4_trk == i[TW-1:0]) begin
        if (join_behind) begin
          waiting_next[i] = 1'b1;
          ahead_next[i]   = l4_count_reg;
        end
        if (join_first) begin
          waiting_next[i] = 1'b1;
          ahead_next[i]   = {TW{1'b0}};
        end
        if (leave) begin
          waiting_next[i] = 1'b0;
        end
      end
      if (req_accept && (alloc_index == i[TW-1:0])) begin
        waiting_next[i] = 1'b0;
      end
    end
  end

  always @(posedge clk) begin : seq_queue
    integer i2;
    if (!rst_n) begin
      waiting_reg <= {N{1'b0}};
      for (i2 = 0; i2 < N; i2 = i2 + 1) begin
        ahead_reg[i2] <= {TW{1'b0}};
      end
    end else begin
      waiting_reg <= waiting_next;
      for (i2 = 0; i2 < N; i2 = i2 + 1) begin
        ahead_reg[i2] <= ahead_next[i2];
      end
    end
  end

  // A queued waiter makes no lookup until it is the oldest of its set.
  genvar g;
  generate
    for (g = 0; g < N; g = g + 1) begin : g_queued
      assign way_queued[g] = waiting_reg[g] & (ahead_reg[g] != {TW{1'b0}});
    end
  endgenerate

endmodule
