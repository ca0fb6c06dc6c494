// Fault counters per class and per node slot, and the quarantine decision.

`include "mhn_defs.vh"

module mhn_err_count #(
    parameter integer SRC_N   = 9,
    parameter integer CLASS_N = 26
) (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire [                 SRC_N-1:0] in_valid,
    input  wire [      SRC_N*`MHN_FLT_W-1:0] in_flt,
    input  wire [`MHN_SLOT_N*`MHN_NID_W-1:0] node_nid,
    input  wire [           `MHN_SLOT_N-1:0] node_valid,
    input  wire [           `MHN_SLOT_N-1:0] quarantined,
    input  wire [                       7:0] quar_threshold,
    input  wire [               CLASS_N-1:0] class_clear,
    input  wire [           `MHN_SLOT_N-1:0] node_clear,
    input  wire [           `MHN_SLOT_N-1:0] node_release,    // releases that complete now
    output wire [            CLASS_N*32-1:0] class_count,
    output wire [        `MHN_SLOT_N*16-1:0] node_count,
    output reg  [           `MHN_SLOT_N-1:0] quarantine,      // slots that reach quarantine now
    output wire                              wr_err_seen,     // AXI_WR_ERR counted now
    output wire                              wr_lost_seen     // AXI_WR_LOST counted now
);

  localparam integer CLASS_CNT_W = 32;
  localparam integer NODE_CNT_W = 16;
  localparam integer ADD_W = 4 + `MHN_FLT_REPEAT_W;  // faults of one cycle, with repeats
  localparam [CLASS_CNT_W-1:0] CLASS_CNT_MAX = {CLASS_CNT_W{1'b1}};
  localparam [NODE_CNT_W-1:0] NODE_CNT_MAX = {NODE_CNT_W{1'b1}};

  localparam integer FAULT_W = `MHN_FLT_REPEAT_W + 1;  // faults of one source
  localparam integer RECENT_N = 3;  // adds still dropped after a release

  integer k;
  integer c;

  // The sums of a level are masked to their exact width (a level adds twice the sources of the
  // one below), so that synthesis trims the upper adder bits.
  function automatic [ADD_W-1:0] tree_sum;
    input [SRC_N*ADD_W-1:0] terms;
    reg [SRC_N*ADD_W-1:0] sums;
    reg [ADD_W-1:0] level_mask;
    integer i;
    integer span;
    begin
      sums = terms;
      level_mask = {ADD_W{1'b1}} >> (ADD_W - FAULT_W);
      for (span = 1; span < SRC_N; span = span * 2) begin
        level_mask = {level_mask[ADD_W-2:0], 1'b1};
        for (i = 0; i + span < SRC_N; i = i + 2 * span) begin
          sums[i*ADD_W+:ADD_W] = (sums[i*ADD_W+:ADD_W] + sums[(i+span)*ADD_W+:ADD_W]) & level_mask;
        end
      end
      tree_sum = sums[0+:ADD_W];
    end
  endfunction

  // SOURCE SLOT LOOKUP
  // The lowest valid slot with the source NID takes the fault, as at the ingress.
  reg [`MHN_SLOT_N-1:0] node_take[0:SRC_N-1];
  reg [CLASS_N-1:0] class_take[0:SRC_N-1];
  reg [ADD_W-1:0] faults[0:SRC_N-1];
  reg [SRC_N-1:0] timeout;
  reg [SRC_N-1:0] judged_quarantined;

  always @(*) begin : source_decode
    integer s;
    integer n;
    integer m;
    /* verilator lint_off UNUSEDSIGNAL */  // counting needs the class and the source node only
    reg [`MHN_FLT_W-1:0] record;
    /* verilator lint_on UNUSEDSIGNAL */
    reg [`MHN_FC_W-1:0] class_code;
    reg counts;
    reg [`MHN_SLOT_N-1:0] slot_match;
    reg [`MHN_SLOT_N-1:0] slot_lower;

    for (s = 0; s < SRC_N; s = s + 1) begin
      record = in_flt[s*`MHN_FLT_W+:`MHN_FLT_W];
      class_code = record[`MHN_FLT_CLASS];
      faults[s] = {{(ADD_W - `MHN_FLT_REPEAT_W) {1'b0}}, record[`MHN_FLT_REPEAT]} + 1'b1;
      counts = (class_code >= `MHN_FC_BAD_OPCODE && class_code <= `MHN_FC_PULL_TIMEOUT &&
          class_code != `MHN_FC_UNKNOWN_SRC) || class_code == `MHN_FC_WRONG_LANE ||
          class_code == `MHN_FC_BAD_TGT;
      timeout[s] = (class_code >= `MHN_FC_SNP_TIMEOUT && class_code <= `MHN_FC_PULL_TIMEOUT) ||
          class_code == `MHN_FC_CREDIT_UNUSED;
      judged_quarantined[s] = class_code == `MHN_FC_QUARANTINED;
      for (n = 0; n < `MHN_SLOT_N; n = n + 1) begin
        slot_match[n] = node_valid[n] && node_nid[n*`MHN_NID_W+:`MHN_NID_W] == record[`MHN_FLT_NID];
      end
      slot_lower = {`MHN_SLOT_N{1'b0}};
      for (n = 1; n < `MHN_SLOT_N; n = n + 1) begin
        slot_lower[n] = slot_lower[n-1] || slot_match[n-1];
      end
      node_take[s] = slot_match & ~slot_lower & {`MHN_SLOT_N{in_valid[s] && counts}};
      class_take[s][0] = 1'b0;
      for (m = 1; m < CLASS_N; m = m + 1) begin
        class_take[s][m] = in_valid[s] && class_code == m[`MHN_FC_W-1:0];
      end
    end
  end

  // RELEASE STATE
  // A record reaches this unit some cycles after its input judged it, so a release also drops the
  // adds still on their way. Every fault port is registered, so a record shown up to the cycle
  // after the release was judged by then and is dropped with the count. A later QUARANTINED
  // record of a released slot was judged before the release, until the slot is quarantined again.
  reg [RECENT_N-1:0] recent_reg[0:`MHN_SLOT_N-1];
  reg [`MHN_SLOT_N-1:0] released_reg;
  reg [`MHN_SLOT_N-1:0] node_recent;
  reg [`MHN_SLOT_N-1:0] node_drop;

  always @(*) begin
    for (k = 0; k < `MHN_SLOT_N; k = k + 1) begin
      node_recent[k] = recent_reg[k] != {RECENT_N{1'b0}};
      node_drop[k]   = node_clear[k] || node_recent[k];
    end
  end

  // FAULTS OF THE CYCLE
  reg [ADD_W-1:0] node_add_next[0:`MHN_SLOT_N-1];
  reg [`MHN_SLOT_N-1:0] node_timeout_next;
  reg [ADD_W-1:0] class_add_next[0:CLASS_N-1];

  always @(*) begin : cycle_sums
    integer s;
    integer n;
    integer m;
    reg [SRC_N*ADD_W-1:0] terms;

    for (n = 0; n < `MHN_SLOT_N; n = n + 1) begin
      node_timeout_next[n] = 1'b0;
      for (s = 0; s < SRC_N; s = s + 1) begin
        terms[s*ADD_W+:ADD_W] = faults[s] &
            {ADD_W{node_take[s][n] && !(judged_quarantined[s] && released_reg[n])}};
        node_timeout_next[n] = node_timeout_next[n] || (node_take[s][n] && timeout[s]);
      end
      node_add_next[n] = tree_sum(terms);
    end
    for (m = 0; m < CLASS_N; m = m + 1) begin
      for (s = 0; s < SRC_N; s = s + 1) begin
        terms[s*ADD_W+:ADD_W] = faults[s] & {ADD_W{class_take[s][m]}};
      end
      class_add_next[m] = tree_sum(terms);
    end
  end

  // ADD STAGE
  reg [ADD_W-1:0] node_add_reg[0:`MHN_SLOT_N-1];
  reg [`MHN_SLOT_N-1:0] node_timeout_reg;
  reg [ADD_W-1:0] class_add_reg[0:CLASS_N-1];
  reg [NODE_CNT_W-1:0] node_cnt_reg[0:`MHN_SLOT_N-1];
  reg [CLASS_CNT_W-1:0] class_cnt_reg[0:CLASS_N-1];
  reg [NODE_CNT_W-1:0] node_cnt_next[0:`MHN_SLOT_N-1];
  reg [CLASS_CNT_W-1:0] class_cnt_next[0:CLASS_N-1];
  reg [NODE_CNT_W:0] node_sum;
  reg [CLASS_CNT_W:0] class_sum;
  reg threshold_hit;

  assign wr_err_seen  = class_add_reg[`MHN_FC_AXI_WR_ERR] != {ADD_W{1'b0}};
  assign wr_lost_seen = class_add_reg[`MHN_FC_AXI_WR_LOST] != {ADD_W{1'b0}};

  always @(*) begin
    for (k = 0; k < `MHN_SLOT_N; k = k + 1) begin
      node_sum = {1'b0, node_cnt_reg[k]} + {{(NODE_CNT_W + 1 - ADD_W) {1'b0}}, node_add_reg[k]};
      node_cnt_next[k] = node_sum[NODE_CNT_W] ? NODE_CNT_MAX : node_sum[NODE_CNT_W-1:0];
      threshold_hit = quar_threshold != 8'd0 &&
          node_cnt_next[k] >= {{(NODE_CNT_W - 8) {1'b0}}, quar_threshold};
      quarantine[k] = node_add_reg[k] != {ADD_W{1'b0}} && (node_timeout_reg[k] || threshold_hit) &&
          !quarantined[k] && !node_recent[k];
    end
    for (c = 0; c < CLASS_N; c = c + 1) begin
      class_sum = {1'b0, class_cnt_reg[c]} + {{(CLASS_CNT_W + 1 - ADD_W) {1'b0}}, class_add_reg[c]};
      class_cnt_next[c] = class_sum[CLASS_CNT_W] ? CLASS_CNT_MAX : class_sum[CLASS_CNT_W-1:0];
    end
  end

  // RELEASE WINDOW
  always @(posedge clk) begin
    if (!rst_n) begin
      for (k = 0; k < `MHN_SLOT_N; k = k + 1) begin
        recent_reg[k] <= {RECENT_N{1'b0}};
      end
      released_reg <= {`MHN_SLOT_N{1'b0}};
    end else begin
      for (k = 0; k < `MHN_SLOT_N; k = k + 1) begin
        recent_reg[k] <= {recent_reg[k][RECENT_N-2:0], node_release[k]};
      end
      released_reg <= (released_reg | node_release) & ~quarantine;
    end
  end

  // A clear in the cycle of an add wins, so software reads zero after its write.
  always @(posedge clk) begin
    if (!rst_n) begin
      for (k = 0; k < `MHN_SLOT_N; k = k + 1) begin
        node_add_reg[k] <= {ADD_W{1'b0}};
        node_cnt_reg[k] <= {NODE_CNT_W{1'b0}};
      end
      for (c = 0; c < CLASS_N; c = c + 1) begin
        class_add_reg[c] <= {ADD_W{1'b0}};
        class_cnt_reg[c] <= {CLASS_CNT_W{1'b0}};
      end
      node_timeout_reg <= {`MHN_SLOT_N{1'b0}};
    end else begin
      for (k = 0; k < `MHN_SLOT_N; k = k + 1) begin
        node_add_reg[k] <= node_add_next[k];
        node_cnt_reg[k] <= node_drop[k] ? {NODE_CNT_W{1'b0}} : node_cnt_next[k];
      end
      for (c = 0; c < CLASS_N; c = c + 1) begin
        class_add_reg[c] <= class_add_next[c];
        class_cnt_reg[c] <= class_clear[c] ? {CLASS_CNT_W{1'b0}} : class_cnt_next[c];
      end
      node_timeout_reg <= node_timeout_next;
    end
  end

  genvar gk;
  genvar gc;
  generate
    for (gk = 0; gk < `MHN_SLOT_N; gk = gk + 1) begin : g_node
      assign node_count[gk*NODE_CNT_W+:NODE_CNT_W] = node_cnt_reg[gk];
    end
    for (gc = 0; gc < CLASS_N; gc = gc + 1) begin : g_class
      assign class_count[gc*CLASS_CNT_W+:CLASS_CNT_W] = class_cnt_reg[gc];
    end
  endgenerate

endmodule
