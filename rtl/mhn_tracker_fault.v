// Tracker entry faults: a pending count per entry and class, and one record a cycle.

`include "mhn_defs.vh"

module mhn_tracker_fault (
    input  wire                               clk,
    input  wire                               rst_n,
    input  wire [ `MHN_SLOT_N*`MHN_NID_W-1:0] er_node_nid,
    // entry allocation
    input  wire                               req_accept,
    input  wire [             `MHN_TRK_W-1:0] alloc_index,
    input  wire                               victim_alloc,
    input  wire                               sweep_alloc,
    input  wire [             `MHN_TRK_W-1:0] spare_index,
    // faults raised this cycle
    input  wire [             `MHN_TRK_N-1:0] dirty_claim_set,
    input  wire [             `MHN_TRK_N-1:0] write_data_timeout_set,
    input  wire [             `MHN_TRK_N-1:0] compack_timeout_set,
    input  wire [             `MHN_TRK_N-1:0] pull_timeout_set,
    input  wire [             `MHN_TRK_N-1:0] unexpected_ack_set,
    input  wire [           `MHN_TRK_N*2-1:0] owner_lost_add_flat,
    input  wire                               late_ack_convert,
    input  wire [             `MHN_TRK_W-1:0] compack_index,
    // entry state and the record read at fault_index
    input  wire [             `MHN_TRK_N-1:0] valid_reg,
    input  wire [             `MHN_TRK_N-1:0] pull_reg,
    output wire [             `MHN_TRK_W-1:0] fault_index,
    input  wire [            `MHN_LINE_W-1:0] entry_record_addr,
    input  wire [          `MHN_REQ_OP_W-1:0] entry_record_opcode,
    input  wire [             `MHN_NID_W-1:0] entry_record_nid,
    input  wire [             `MHN_TXN_W-1:0] entry_record_txn,
    input  wire [             `MHN_NID_W-1:0] entry_record_target_nid,
    input  wire [`MHN_TRK_N*`MHN_CSLOT_W-1:0] recorded_owner_flat,
    // the record read at compack_index and the late CompAck's record
    input  wire [            `MHN_LINE_W-1:0] compack_record_addr,
    input  wire [          `MHN_REQ_OP_W-1:0] compack_record_opcode,
    input  wire [             `MHN_TXN_W-1:0] compack_record_txn,
    input  wire [             `MHN_NID_W-1:0] compack_record_target_nid,
    output wire [             `MHN_FLT_W-1:0] late_ack_record,
    // pending faults and the fault port
    output wire [             `MHN_TRK_N-1:0] fault_pending,
    output wire [             `MHN_TRK_N-1:0] compack_timeout_pending,
    output wire [             `MHN_TRK_N-1:0] pull_timeout_pending,
    output wire                               trk_flt_valid,
    output wire [             `MHN_FLT_W-1:0] trk_flt
);

  localparam integer N = `MHN_TRK_N;
  localparam integer TW = `MHN_TRK_W;
  localparam integer COUNT_W = `MHN_FLT_REPEAT_W;
  localparam [COUNT_W-1:0] COUNT_MAX = {COUNT_W{1'b1}};

  // FAULT CLASSES OF AN ENTRY
  // Listed in the order the pick logs them. The last class is raised at most
  // once in an entry's life, so it keeps a flag instead of a count.
  localparam integer CLASS_N = 7;
  localparam integer COUNTED_N = 6;
  localparam integer K_DIRTY_CLAIM = 0;
  localparam integer K_WRITE_DATA = 1;
  localparam integer K_COMPACK = 2;
  localparam integer K_PULL = 3;
  localparam integer K_OWNER_LOST = 4;
  localparam integer K_LATE_ACK = 5;  // a late CompAck, logged as QUARANTINED
  localparam integer K_UNEXP_ACK = 6;  // R's CompAck taken before a plain answer of the owner

  // ENTRY FIELDS
  wire [`MHN_CSLOT_W-1:0] recorded_owner_of[0:N-1];
  wire [1:0] owner_lost_add[0:N-1];

  genvar g;
  generate
    for (g = 0; g < N; g = g + 1) begin : g_unflat
      assign recorded_owner_of[g] = recorded_owner_flat[g*`MHN_CSLOT_W+:`MHN_CSLOT_W];
      assign owner_lost_add[g] = owner_lost_add_flat[g*2+:2];
    end
  endgenerate

  // PENDING COUNTS
  // An entry raises at most four faults of one class in its life (OWNER_LOST, the most, at its
  // two lookups, at its snoop completion and for R's copy-back), so the count never reaches its
  // maximum. The bound checker holds it to that.
  reg [COUNT_W-1:0] count_reg[0:N-1][0:COUNTED_N-1];
  reg [COUNT_W-1:0] count_next[0:N-1][0:COUNTED_N-1];
  reg [COUNT_W-1:0] count_add[0:COUNTED_N-1];
  reg [N-1:0] unexpected_ack_reg;
  reg [N-1:0] unexpected_ack_next;
  reg [COUNT_W:0] count_sum;
  reg entry_new;
  reg [N-1:0] pending[0:CLASS_N-1];
  reg [N-1:0] any_pending;

  always @(*) begin : comb_pending
    integer i;
    integer k;
    for (k = 0; k < CLASS_N; k = k + 1) begin
      pending[k] = {N{1'b0}};
    end
    for (i = 0; i < N; i = i + 1) begin
      for (k = 0; k < COUNTED_N; k = k + 1) begin
        pending[k][i] = count_reg[i][k] != {COUNT_W{1'b0}};
      end
      pending[K_UNEXP_ACK][i] = unexpected_ack_reg[i];
      any_pending[i] = pending[K_DIRTY_CLAIM][i] | pending[K_WRITE_DATA][i] |
          pending[K_COMPACK][i] | pending[K_PULL][i] | pending[K_OWNER_LOST][i] |
          pending[K_LATE_ACK][i] | pending[K_UNEXP_ACK][i];
    end
  end

  assign fault_pending           = any_pending;
  assign compack_timeout_pending = pending[K_COMPACK];
  assign pull_timeout_pending    = pending[K_PULL];

  // ENTRY PICK
  // One entry a cycle logs its first pending class with every fault of that class it holds. The
  // entry of a CompAck converted as late in this cycle waits, since that CompAck's record carries
  // the entry's timeout now.
  wire fault_pick_valid;
  wire [N-1:0] fault_grant;
  wire fault_fire = fault_pick_valid & ~(late_ack_convert & fault_grant[compack_index]);

  mhn_rr_arbiter #(
      .N(N),
      .W(TW)
  ) u_pick_fault (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (valid_reg & any_pending),
      .take       (fault_fire),
      .grant_valid(fault_pick_valid),
      .grant      (fault_grant),
      .grant_index(fault_index)
  );

  // first pending class of every entry
  reg [CLASS_N-1:0] first_class[0:N-1];
  reg [COUNT_W-1:0] first_count[0:N-1];

  always @(*) begin : comb_first
    integer i;
    integer k;
    for (i = 0; i < N; i = i + 1) begin
      first_class[i] = {CLASS_N{1'b0}};
      first_count[i] = {COUNT_W{1'b0}};
      if (pending[K_UNEXP_ACK][i]) begin
        first_class[i][K_UNEXP_ACK] = 1'b1;
        first_count[i] = {{(COUNT_W - 1) {1'b0}}, 1'b1};
      end
      for (k = COUNTED_N - 1; k >= 0; k = k - 1) begin
        if (pending[k][i]) begin
          first_class[i] = {CLASS_N{1'b0}};
          first_class[i][k] = 1'b1;
          first_count[i] = count_reg[i][k];
        end
      end
    end
  end

  // class and count of the granted entry
  reg [CLASS_N-1:0] take_class;
  reg [COUNT_W-1:0] take_count;

  always @(*) begin : comb_take
    integer i;
    take_class = {CLASS_N{1'b0}};
    take_count = {COUNT_W{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      take_class = take_class | (first_class[i] & {CLASS_N{fault_grant[i]}});
      take_count = take_count | (first_count[i] & {COUNT_W{fault_grant[i]}});
    end
  end

  // COUNT UPDATE
  // A taken class leaves whole, and a fault raised in the same cycle stays for the next pick. A
  // CompAck converted as late takes one timeout of its entry, raised now or before, to its own
  // record and leaves one late CompAck.
  always @(*) begin : comb_count
    integer i;
    integer k;
    for (i = 0; i < N; i = i + 1) begin
      count_add[K_DIRTY_CLAIM] = {{(COUNT_W - 1) {1'b0}}, dirty_claim_set[i]};
      count_add[K_WRITE_DATA] = {{(COUNT_W - 1) {1'b0}}, write_data_timeout_set[i]};
      count_add[K_COMPACK] = {{(COUNT_W - 1) {1'b0}}, compack_timeout_set[i]};
      count_add[K_PULL] = {{(COUNT_W - 1) {1'b0}}, pull_timeout_set[i]};
      count_add[K_OWNER_LOST] = {{(COUNT_W - 2) {1'b0}}, owner_lost_add[i]};
      count_add[K_LATE_ACK] = {
        {(COUNT_W - 1) {1'b0}}, late_ack_convert && (compack_index == i[TW-1:0])
      };
      // a new entry starts with nothing pending
      entry_new = (req_accept && (alloc_index == i[TW-1:0])) ||
          ((victim_alloc || sweep_alloc) && (spare_index == i[TW-1:0]));
      unexpected_ack_next[i] = unexpected_ack_reg[i] | unexpected_ack_set[i];
      if (entry_new || (fault_fire && fault_grant[i] && first_class[i][K_UNEXP_ACK])) begin
        unexpected_ack_next[i] = unexpected_ack_set[i];
      end
      for (k = 0; k < COUNTED_N; k = k + 1) begin
        count_sum = {1'b0, count_reg[i][k]} + {1'b0, count_add[k]};
        if (entry_new || (fault_fire && fault_grant[i] && first_class[i][k])) begin
          count_sum = {1'b0, count_add[k]};
        end
        count_next[i][k] = count_sum[COUNT_W] ? COUNT_MAX : count_sum[COUNT_W-1:0];
      end
      if (late_ack_convert && (compack_index == i[TW-1:0])) begin
        if (pull_reg[i] && (count_next[i][K_PULL] != {COUNT_W{1'b0}})) begin
          count_next[i][K_PULL] = count_next[i][K_PULL] - 1'b1;
        end else if (!pull_reg[i] && (count_next[i][K_COMPACK] != {COUNT_W{1'b0}})) begin
          count_next[i][K_COMPACK] = count_next[i][K_COMPACK] - 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin : seq_count
    integer i;
    integer k;
    if (!rst_n) begin
      unexpected_ack_reg <= {N{1'b0}};
      for (i = 0; i < N; i = i + 1) begin
        for (k = 0; k < COUNTED_N; k = k + 1) begin
          count_reg[i][k] <= {COUNT_W{1'b0}};
        end
      end
    end else begin
      unexpected_ack_reg <= unexpected_ack_next;
      for (i = 0; i < N; i = i + 1) begin
        for (k = 0; k < COUNTED_N; k = k + 1) begin
          count_reg[i][k] <= count_next[i][k];
        end
      end
    end
  end

  // RECORD
  // One builder serves the entry pick and the late CompAck. Write data faults name the requester
  // even after a pull made the stashee the entry's data target, and every class carries the
  // requester's TxnID, also when it names the stashee. OWNER_LOST names the owner recorded at L4,
  // and a late CompAck is logged as it would have been on arrival.
  function automatic [`MHN_FLT_W-1:0] entry_fault;
    input [`MHN_FC_W-1:0] fault_class;
    input [`MHN_LINE_W-1:0] addr;
    input [`MHN_REQ_OP_W-1:0] opcode;
    input [`MHN_NID_W-1:0] nid;
    input [`MHN_TXN_W-1:0] txn;
    input [`MHN_NID_W-1:0] target_nid;
    input [TW-1:0] index;
    reg requester;
    begin
      requester = (fault_class == `MHN_FC_DIRTY_CLAIM) || (fault_class == `MHN_FC_WDATA_TIMEOUT);
      entry_fault = {`MHN_FLT_W{1'b0}};
      entry_fault[`MHN_FLT_CLASS] = fault_class;
      entry_fault[`MHN_FLT_OPCODE] = opcode;
      entry_fault[`MHN_FLT_ADDR] = {addr, 6'd0};
      entry_fault[`MHN_FLT_TRK] = index;
      entry_fault[`MHN_FLT_TRKV] = 1'b1;
      entry_fault[`MHN_FLT_NID] = requester ? nid : target_nid;
      entry_fault[`MHN_FLT_TXN] = txn;
    end
  endfunction

  reg [ `MHN_FC_W-1:0] take_fault_class;
  reg [`MHN_FLT_W-1:0] fault_record;

  always @(*) begin : comb_record
    if (take_class[K_DIRTY_CLAIM]) begin
      take_fault_class = `MHN_FC_DIRTY_CLAIM;
    end else if (take_class[K_WRITE_DATA]) begin
      take_fault_class = `MHN_FC_WDATA_TIMEOUT;
    end else if (take_class[K_COMPACK]) begin
      take_fault_class = `MHN_FC_COMPACK_TIMEOUT;
    end else if (take_class[K_PULL]) begin
      take_fault_class = `MHN_FC_PULL_TIMEOUT;
    end else if (take_class[K_OWNER_LOST]) begin
      take_fault_class = `MHN_FC_OWNER_LOST;
    end else if (take_class[K_UNEXP_ACK]) begin
      take_fault_class = `MHN_FC_UNEXP_RSP;
    end else begin
      take_fault_class = `MHN_FC_QUARANTINED;
    end
    fault_record = entry_fault(
      take_fault_class,
      entry_record_addr,
      entry_record_opcode,
      entry_record_nid,
      entry_record_txn,
      entry_record_target_nid,
      fault_index
    );
    fault_record[`MHN_FLT_REPEAT] = take_count - 1'b1;
    if (take_fault_class == `MHN_FC_OWNER_LOST) begin
      fault_record[`MHN_FLT_NID] =
          er_node_nid[{1'b0, recorded_owner_of[fault_index]}*`MHN_NID_W+:`MHN_NID_W];
    end
    if (take_class[K_LATE_ACK] || take_class[K_UNEXP_ACK]) begin
      fault_record[`MHN_FLT_TXN]    = {{(`MHN_TXN_W - TW) {1'b0}}, fault_index};
      fault_record[`MHN_FLT_OPCODE] = {2'b00, `MHN_RSP_COMP_ACK};
    end
  end

  // The late CompAck's own record carries its entry's timeout. Neither
  // class names the requester, so no requester node is read.
  assign late_ack_record = entry_fault(
      pull_reg[compack_index] ? `MHN_FC_PULL_TIMEOUT : `MHN_FC_COMPACK_TIMEOUT,
      compack_record_addr,
      compack_record_opcode,
      {`MHN_NID_W{1'b0}},
      compack_record_txn,
      compack_record_target_nid,
      compack_index
  );

  reg                  fault_valid_reg;
  reg [`MHN_FLT_W-1:0] fault_record_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      fault_valid_reg  <= 1'b0;
      fault_record_reg <= {`MHN_FLT_W{1'b0}};
    end else begin
      fault_valid_reg  <= fault_fire;
      fault_record_reg <= fault_record;
    end
  end

  assign trk_flt_valid = fault_valid_reg;
  assign trk_flt       = fault_record_reg;

endmodule
