// Tracker inputs: CompAck and write data, quarantined waits, timers and follow-up conditions.

`include "mhn_defs.vh"

module mhn_tracker_in (
    input  wire                                clk,
    input  wire                                rst_n,
    input  wire [  `MHN_SLOT_N*`MHN_NID_W-1:0] er_node_nid,
    input  wire [             `MHN_SLOT_N-1:0] er_node_valid,
    input  wire [             `MHN_SLOT_N-1:0] er_quarantined,
    input  wire [             `MHN_SLOT_N-1:0] quarantine_view,
    output wire [             `MHN_SLOT_N-1:0] timed_out,
    input  wire [               `MHN_TO_W-1:0] er_to_wdata,
    input  wire [               `MHN_TO_W-1:0] er_to_compack,
    input  wire [               `MHN_TO_W-1:0] er_to_pull,
    // RSP input
    input  wire                                ack_rin_valid,
    input  wire [         `MHN_ACK_WAIT_W-1:0] ack_rin_wait,
    /* verilator lint_off UNUSEDSIGNAL */  // only opcode, source and TxnID of a CompAck are used
    input  wire [              `MHN_RSP_W-1:0] ack_rin_flit,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                                trk_rin_take,
    // DAT input
    input  wire                                db_din_head,
    input  wire [                 `MHN_TO_W:0] db_din_age,
    input  wire [                 `MHN_TO_W:0] db_din_behind_age,
    output wire                                trk_din_hold,
    input  wire                                db_din_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // data bytes go to the buffer or the ALU, not through here
    input  wire [              `MHN_DAT_W-1:0] db_din_flit,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                                trk_din_take,
    output wire                                trk_din_to_alu,
    output wire                                trk_din_first_beat,
    // refused CompAck fault
    output wire                                trk_ack_flt_valid,
    output wire [              `MHN_FLT_W-1:0] trk_ack_flt,
    input  wire [              `MHN_FLT_W-1:0] late_ack_record,
    // entry state
    input  wire [              `MHN_TRK_N-1:0] valid_reg,
    input  wire [              `MHN_TRK_N-1:0] home_entry_reg,
    input  wire [              `MHN_TRK_N-1:0] pull_reg,
    input  wire [              `MHN_TRK_N-1:0] lookup_pending_reg,
    input  wire [              `MHN_TRK_N-1:0] lookup_busy_reg,
    input  wire [              `MHN_TRK_N-1:0] lookup_done_reg,
    input  wire [              `MHN_TRK_N-1:0] is_atomic_reg,
    input  wire [              `MHN_TRK_N-1:0] copy_back_reg,
    input  wire [              `MHN_TRK_N-1:0] cancel_allowed_reg,
    input  wire [  `MHN_TRK_N*`MHN_SLOT_W-1:0] slot_flat,
    input  wire [ `MHN_TRK_N*`MHN_CSLOT_W-1:0] stash_slot_flat,
    // record reads at compack_index and write_data_index
    input  wire [             `MHN_LINE_W-1:0] compack_record_addr,
    input  wire [              `MHN_NID_W-1:0] compack_record_target_nid,
    input  wire [              `MHN_NID_W-1:0] write_data_record_nid,
    input  wire                                write_data_record_atomic_beat,
    input  wire [              `MHN_TRK_N-1:0] compack_expected_reg,
    input  wire [              `MHN_TRK_N-1:0] compack_received_reg,
    input  wire [              `MHN_TRK_N-1:0] compack_timer_started_reg,
    input  wire                                compack_in_phase,
    input  wire [              `MHN_TRK_N-1:0] snoop_outstanding_reg,
    input  wire [              `MHN_TRK_N-1:0] write_data_expected_reg,
    input  wire [            `MHN_TRK_N*2-1:0] write_beats_flat,
    input  wire [            `MHN_TRK_N*2-1:0] write_mode_flat,
    input  wire [              `MHN_TRK_N-1:0] requester_owner_reg,
    input  wire [              `MHN_TRK_N-1:0] write_waits_snoop_reg,
    input  wire [              `MHN_TRK_N-1:0] memory_read_queued_reg,
    input  wire [              `MHN_TRK_N-1:0] poison_write_queued_reg,
    input  wire [              `MHN_TRK_N-1:0] memory_read_outstanding_reg,
    input  wire [              `MHN_TRK_N-1:0] data_send_queued_reg,
    input  wire [              `MHN_TRK_N-1:0] data_send_outstanding_reg,
    input  wire [              `MHN_TRK_N-1:0] memory_write_queued_reg,
    input  wire [              `MHN_TRK_N-1:0] response_queued_reg,
    input  wire [            `MHN_TRK_N*2-1:0] followup_condition_flat,
    input  wire [              `MHN_TRK_N-1:0] posted_writes_clear_reg,
    input  wire [    `MHN_TRK_N*`MHN_TO_W-1:0] timer_flat,
    input  wire [              `MHN_TRK_N-1:0] compack_timeout_pending,
    input  wire [              `MHN_TRK_N-1:0] pull_timeout_pending,
    input  wire [              `MHN_TRK_N-1:0] atomic_slot_wanted_reg,
    input  wire [              `MHN_TRK_N-1:0] timer_head_start,
    // events for the entry state
    output wire                                compack_take,
    output wire [              `MHN_TRK_W-1:0] compack_index,
    output wire                                write_data_take,
    output wire [              `MHN_TRK_W-1:0] write_data_index,
    output wire [                         1:0] write_data_beat_bit,
    output wire                                write_data_last,
    output reg                                 write_data_write,
    output reg                                 write_data_claim,
    output wire                                write_data_operand_poison,
    output wire                                write_data_full,
    output reg  [              `MHN_TRK_N-1:0] quarantine_wait_end,
    output reg  [              `MHN_TRK_N-1:0] timer_run,
    output reg  [              `MHN_TRK_N-1:0] timer_expired,
    output reg  [              `MHN_TRK_N-1:0] timer_write_data,
    output reg  [              `MHN_TRK_N-1:0] timer_pull,
    output wire                                late_ack_convert,
    output wire [              `MHN_TRK_N-1:0] writes_settled,
    output reg  [              `MHN_TRK_N-1:0] followup_ready
);

  localparam integer N = `MHN_TRK_N;
  localparam integer TW = `MHN_TRK_W;

  // TIMER KINDS
  localparam [1:0] TIMER_NONE = 2'd0;
  localparam [1:0] TIMER_WDATA = 2'd1;
  localparam [1:0] TIMER_COMPACK = 2'd2;
  localparam [1:0] TIMER_PULL = 2'd3;

  // SLOT DECODE
  function automatic [`MHN_SLOT_N-1:0] slot_bit;
    input [`MHN_SLOT_W-1:0] slot;
    reg [3:0] high;
    reg [7:0] low;
    begin
      high = 4'd1 << slot[4:3];
      low = 8'd1 << slot[2:0];
      slot_bit = {{8{high[3]}} & low, {8{high[2]}} & low, {8{high[1]}} & low, {8{high[0]}} & low};
    end
  endfunction

  // slots of a source node (none for an unknown node)
  function automatic [`MHN_SLOT_N-1:0] source_slot;
    input [`MHN_SLOT_N-1:0] node_valid;
    input [`MHN_SLOT_N*`MHN_NID_W-1:0] node_nid;
    input [`MHN_NID_W-1:0] nid;
    integer s;
    begin
      for (s = 0; s < `MHN_SLOT_N; s = s + 1) begin
        source_slot[s] = node_valid[s] & (node_nid[s*`MHN_NID_W+:`MHN_NID_W] == nid);
      end
    end
  endfunction

  // ENTRY FIELDS
  wire [`MHN_SLOT_W-1:0] slot_of[0:N-1];
  wire [`MHN_CSLOT_W-1:0] stash_slot_of[0:N-1];
  wire [1:0] write_beats_of[0:N-1];
  wire [1:0] write_mode_of[0:N-1];
  wire [1:0] followup_condition_of[0:N-1];
  wire [`MHN_TO_W-1:0] timer_of[0:N-1];
  genvar g;
  generate
    for (g = 0; g < N; g = g + 1) begin : g_unflat
      assign slot_of[g] = slot_flat[g*`MHN_SLOT_W+:`MHN_SLOT_W];
      assign stash_slot_of[g] = stash_slot_flat[g*`MHN_CSLOT_W+:`MHN_CSLOT_W];
      assign write_beats_of[g] = write_beats_flat[g*2+:2];
      assign write_mode_of[g] = write_mode_flat[g*2+:2];
      assign followup_condition_of[g] = followup_condition_flat[g*2+:2];
      assign timer_of[g] = timer_flat[g*`MHN_TO_W+:`MHN_TO_W];
    end
  endgenerate

  // COMPACK INPUT
  wire [`MHN_TXN_W-1:0] compack_txn = ack_rin_flit[`MHN_RSP_TXN];
  assign compack_index = compack_txn[TW-1:0];
  wire compack_in_range = (compack_txn[`MHN_TXN_W-1:TW] == {(`MHN_TXN_W - TW) {1'b0}});
  wire compack_valid = ack_rin_valid & (ack_rin_flit[`MHN_RSP_OPCODE] == `MHN_RSP_COMP_ACK);
  wire compack_source_ok = valid_reg[compack_index] & (ack_rin_flit[`MHN_RSP_SRC] == compack_record_target_nid);
  // A CompAck from a node of no valid slot, or of a quarantined slot, is
  // dropped and logged as such.
  wire [`MHN_SLOT_N-1:0] compack_source_slot = source_slot(er_node_valid, er_node_nid, ack_rin_flit[`MHN_RSP_SRC]);
  wire compack_source_known = |compack_source_slot;
  // A node is quarantined from the cycle one of our timers blames it.
  wire [`MHN_SLOT_N-1:0] quarantined;
  wire compack_source_quarantined = |(compack_source_slot & quarantined);
  // The CompAck met its wait when it was valid at the port no later than
  // the deadline (see TIMERS). An entry takes its CompAck only in its
  // CompAck phase at the CompAck's port cycle (mhn_tracker_phase).
  wire compack_late;
  assign compack_take = compack_valid & compack_in_range & compack_source_ok & compack_in_phase &
      compack_source_known & ~compack_source_quarantined & ~compack_late;
  wire compack_duplicate = compack_in_range & compack_source_ok & compack_received_reg[compack_index];
  wire compack_refused = compack_valid & ~compack_take;
  assign trk_rin_take = compack_take;

  // WRITE DATA INPUT
  wire [`MHN_DAT_OP_W-1:0] write_data_opcode = db_din_flit[`MHN_DAT_OPCODE];
  wire [`MHN_TXN_W-1:0] write_data_txn = db_din_flit[`MHN_DAT_TXN];
  assign write_data_index = write_data_txn[TW-1:0];
  wire write_data_beat = db_din_flit[`MHN_DAT_DATAID];
  assign write_data_beat_bit = write_data_beat ? 2'b10 : 2'b01;
  wire [`MHN_ST_W-1:0] write_data_resp = db_din_flit[`MHN_DAT_RESP];
  wire write_data_cancel = (write_data_opcode == `MHN_DAT_WRITE_DATA_CANCEL);
  // A beat whose opcode its request does not allow is not a beat of the
  // write, so the data buffer logs it as UNEXP_DAT and the wait goes on.
  wire write_data_opcode_ok = copy_back_reg[write_data_index] ?
      (write_data_opcode == `MHN_DAT_COPY_BACK_WR_DATA) :
      ((write_data_opcode == `MHN_DAT_NON_COPY_BACK_WR_DATA) | (write_data_cancel & cancel_allowed_reg[write_data_index]));
  // A beat shown once the quarantine view holds its node came after the
  // expiry cycle, so it is refused as the CompAck is, and the data buffer
  // logs it as QUARANTINED. Otherwise a last beat shown in the first cycle
  // of the view would complete the write that the quarantine cancels.
  wire [`MHN_SLOT_N-1:0] write_data_source_slot = source_slot(er_node_valid, er_node_nid, db_din_flit[`MHN_DAT_SRC]);
  wire write_data_source_quarantined = |(write_data_source_slot & quarantined);
  wire write_data_atomic = is_atomic_reg[write_data_index];
  wire write_data_atomic_ok = (write_data_beat == write_data_record_atomic_beat);
  assign write_data_take = db_din_valid & write_data_opcode_ok & ~write_data_source_quarantined &
      (write_data_txn[`MHN_TXN_W-1:TW] == {(`MHN_TXN_W - TW) {1'b0}}) & valid_reg[write_data_index] &
      write_data_expected_reg[write_data_index] & ~response_queued_reg[write_data_index] & ~atomic_slot_wanted_reg[write_data_index] & (~write_data_atomic | write_data_atomic_ok) &
      ~|(write_beats_of[write_data_index] & write_data_beat_bit) & (db_din_flit[`MHN_DAT_SRC] == write_data_record_nid);
  assign write_data_last = write_data_take & (write_data_atomic | ((write_beats_of[write_data_index] | write_data_beat_bit) == 2'b11));

  // FIRST BEAT OF EACH WRITE
  // A second beat whose opcode, or CopyBackWrData Resp, differs from the
  // first ends the write as cancelled. The tracker does not take it, so the
  // data buffer logs it as UNEXP_DAT, and the held first beat is never
  // released. The stored beat is read only while write_beats is nonzero, so
  // it needs no reset.
  reg [`MHN_DAT_OP_W-1:0] first_opcode_reg[0:N-1];
  reg [`MHN_ST_W-1:0] first_resp_reg[0:N-1];
  always @(posedge clk) begin : seq_first
    integer f;
    for (f = 0; f < N; f = f + 1) begin
      if (write_data_take && !write_data_last && (write_data_index == f[TW-1:0])) begin
        first_opcode_reg[f] <= write_data_opcode;
        first_resp_reg[f]   <= write_data_resp;
      end
    end
  end
  // Every entry compares its first beat with the shown beat, so only the
  // one-bit result goes through the select by TxnID.
  reg [N-1:0] first_beat_differs;
  always @(*) begin : comb_first_differs
    integer d;
    for (d = 0; d < N; d = d + 1) begin
      first_beat_differs[d] = (write_data_opcode != first_opcode_reg[d]) |
          ((write_data_opcode == `MHN_DAT_COPY_BACK_WR_DATA) & (write_data_resp != first_resp_reg[d]));
    end
  end
  wire write_data_second = |write_beats_of[write_data_index];
  wire write_data_disagree = write_data_second & first_beat_differs[write_data_index];

  // operand poison: any poisoned 64-bit chunk that holds an enabled byte
  wire [`MHN_BE_W-1:0] write_data_byte_enable = db_din_flit[`MHN_DAT_BE];
  wire [`MHN_POISON_W-1:0] write_data_poison = db_din_flit[`MHN_DAT_POISON];
  reg [`MHN_POISON_W-1:0] write_data_chunk;
  always @(*) begin : comb_1
    integer c;
    for (c = 0; c < `MHN_POISON_W; c = c + 1) begin
      write_data_chunk[c] = |write_data_byte_enable[c*8+:8];
    end
  end
  assign write_data_operand_poison = |(write_data_poison & write_data_chunk);
  assign write_data_full = &write_data_byte_enable;
  wire write_data_pass_dirty = write_data_resp[2];
  wire write_data_evict_owner = (write_data_resp == `MHN_ST_UC) & ~write_data_cancel &
      requester_owner_reg[write_data_index];
  always @(*) begin : comb_2
    write_data_claim = 1'b0;
    if (write_data_disagree) begin
      write_data_write = 1'b0;
    end else begin
      case (write_mode_of[write_data_index])
        `MHN_WD_COPYBACK: begin
          write_data_write = write_data_pass_dirty & ~write_data_cancel & requester_owner_reg[write_data_index];
          write_data_claim = write_data_pass_dirty & ~write_data_cancel & ~requester_owner_reg[write_data_index];
        end
        // UC data is written only from the owner at L4; any other data that
        // is not Resp I is a contradicted claim and is dropped.
        `MHN_WD_EVICT: begin
          write_data_write = write_data_evict_owner;
          write_data_claim = (write_data_resp != `MHN_ST_I) & ~write_data_cancel &
            ~write_data_evict_owner;
        end
        `MHN_WD_ALWAYS: write_data_write = ~write_data_cancel;
        default: write_data_write = 1'b0;
      endcase
    end
  end
  assign trk_din_take = write_data_take & ~write_data_disagree;
  assign trk_din_to_alu = trk_din_take & write_data_atomic;
  assign trk_din_first_beat = write_data_take & ~write_data_last;

  // QUARANTINED WAITS
  // Waits on a quarantined node end at once and log nothing. A timeout
  // quarantines its node at once, and the error unit shows that in
  // QUAR_STATUS a few cycles later. Until then the slot stays in
  // timed_out_reg, which joins the snoop engine's timeouts and QUAR_STATUS
  // in the quarantine view that every input checks, so no second wait on it
  // times out and its flits are refused as QUARANTINED.
  reg [`MHN_SLOT_N-1:0] timed_out_reg;
  reg [`MHN_SLOT_N-1:0] timed_out_set;
  assign quarantined = quarantine_view | timed_out_reg;
  assign timed_out = timed_out_reg;
  always @(*) begin : comb_3
    integer iq;
    for (iq = 0; iq < N; iq = iq + 1) begin
      quarantine_wait_end[iq] = valid_reg[iq] & ~home_entry_reg[iq] &
          |(quarantined & slot_bit(pull_reg[iq] ? {1'b0, stash_slot_of[iq]} : slot_of[iq]));
    end
  end

  // TIMERS
  // An entry's timer counts from zero in the cycle after its wait started,
  // so it holds c - s - 1 in cycle c of a wait that started in cycle s (the
  // port cycle of the last CompData beat or of the dataless grant).
  //
  // CompAck and pull waits are judged by the port cycle of the CompAck. A
  // CompAck shown with lane wait w was valid at the port in cycle c - 1 - w,
  // and once cycle c ends every flit valid at the port up to that cycle has
  // been shown, since the lane keeps arrival order and w is zero with no
  // head. So the CompAck met its wait of T cycles when timer <= T + w, and
  // a wait with no CompAck expires in the first cycle with
  // timer >= T + w (the equal case is the CompAck valid in cycle s + T, so
  // a CompAck taken in that cycle stops the expiry).
  //
  // The write data timer runs from the cycle its DBIDResp is valid at the
  // port, so it holds c - s in cycle c. The DAT queue head shown with age a
  // was valid at the port in cycle c - a, and the queue keeps arrival order.
  // So a wait with no head expires once timer >= W + 1, and with a head once
  // the head came after s + W, timer >= W + a + 1. In that cycle
  // the queue is held, so a late beat is shown after its node is in
  // timed_out_reg and is logged as QUARANTINED. That compare is made a cycle
  // ahead (see WRITE DATA DUE FLAGS).
  reg [1:0] timer_kind[0:N-1];
  reg [N-1:0] write_data_expiry;  // before a CompAck take
  reg [N-1:0] ack_expiry;  // before a CompAck take
  reg [N-1:0] ack_late;  // a CompAck now would be late
  wire [N-1:0] compack_wait_running = compack_expected_reg & compack_timer_started_reg;
  wire [N-1:0] write_data_timed = write_data_expected_reg & ~response_queued_reg & ~atomic_slot_wanted_reg;
  wire [N-1:0] write_data_due;
  wire write_data_timeout_changed;
  wire [N-1:0] ack_timed = compack_wait_running & ~write_data_timed;
  wire [N-1:0] compack_entry = {{(N - 1) {1'b0}}, 1'b1} << compack_index;
  // CompAck and pull deadlines
  // Each entry registers timer - T for the next cycle, from its timer's
  // next value (the wait unit's rule: saturate while running, else zero, or
  // one when a forwarded answer started the wait in the cycle before)
  // and this cycle's T, and keeps its sign, whether it reaches past the
  // lane wait's range and its low bits. Then timer >= T + w takes one
  // compare of those low bits with w. In the cycle after a register write
  // changes a timeout, or after the entry's pull flag changes, the excess
  // is stale, so the entry neither expires nor finds a CompAck late. Its
  // expiry then comes one cycle later than the new value gives, which is
  // still s + T + 1 or later.
  localparam integer WAIT_W = `MHN_ACK_WAIT_W;
  localparam integer EXCESS_W = `MHN_TO_W + 1;

  function automatic [WAIT_W+1:0] excess_fields;  // sign, large, low bits
    input [`MHN_TO_W-1:0] timer;
    input [`MHN_TO_W-1:0] timeout;
    reg [EXCESS_W-1:0] excess;
    begin
      excess = {1'b0, timer} - {1'b0, timeout};
      excess_fields = {excess[EXCESS_W-1], ~excess[EXCESS_W-1] & (|excess[EXCESS_W-2:WAIT_W]),
                       excess[WAIT_W-1:0]};
    end
  endfunction

  wire [WAIT_W+1:0] idle_compack_fields = excess_fields({`MHN_TO_W{1'b0}}, er_to_compack);
  wire [WAIT_W+1:0] idle_pull_fields = excess_fields({`MHN_TO_W{1'b0}}, er_to_pull);
  wire [WAIT_W+1:0] first_compack_fields = excess_fields({{(`MHN_TO_W - 1) {1'b0}}, 1'b1}, er_to_compack);
  wire [WAIT_W+1:0] first_pull_fields = excess_fields({{(`MHN_TO_W - 1) {1'b0}}, 1'b1}, er_to_pull);
  reg [N-1:0] excess_negative_next;
  reg [N-1:0] excess_large_next;
  reg [N*WAIT_W-1:0] excess_low_next;
  always @(*) begin : comb_excess
    integer ie;
    reg [`MHN_TO_W-1:0] timer_step;
    for (ie = 0; ie < N; ie = ie + 1) begin
      timer_step = (&timer_of[ie]) ? timer_of[ie] : timer_of[ie] + 1'b1;
      if (timer_run[ie]) begin
        {excess_negative_next[ie], excess_large_next[ie], excess_low_next[ie*WAIT_W+:WAIT_W]} =
            excess_fields(timer_step, pull_reg[ie] ? er_to_pull : er_to_compack);
      end else if (timer_head_start[ie]) begin
        {excess_negative_next[ie], excess_large_next[ie], excess_low_next[ie*WAIT_W+:WAIT_W]} =
            pull_reg[ie] ? first_pull_fields : first_compack_fields;
      end else begin
        {excess_negative_next[ie], excess_large_next[ie], excess_low_next[ie*WAIT_W+:WAIT_W]} =
            pull_reg[ie] ? idle_pull_fields : idle_compack_fields;
      end
    end
  end

  reg [N-1:0] excess_negative_reg;
  reg [N-1:0] excess_large_reg;
  reg [N*WAIT_W-1:0] excess_low_reg;
  reg [N-1:0] excess_pull_reg;  // pull flag the excess was formed with
  reg [`MHN_TO_W-1:0] compack_timeout_reg;
  reg [`MHN_TO_W-1:0] pull_timeout_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      excess_negative_reg <= {N{1'b1}};
      excess_large_reg    <= {N{1'b0}};
      excess_low_reg      <= {(N * WAIT_W) {1'b0}};
      excess_pull_reg     <= {N{1'b0}};
      compack_timeout_reg <= `MHN_TO_COMPACK_DEFAULT;
      pull_timeout_reg    <= `MHN_TO_PULL_DEFAULT;
    end else begin
      excess_negative_reg <= excess_negative_next;
      excess_large_reg    <= excess_large_next;
      excess_low_reg      <= excess_low_next;
      excess_pull_reg     <= pull_reg;
      compack_timeout_reg <= er_to_compack;
      pull_timeout_reg    <= er_to_pull;
    end
  end

  wire ack_timeout_changed = (er_to_compack != compack_timeout_reg) | (er_to_pull != pull_timeout_reg);
  wire [N-1:0] excess_fresh = ~({N{ack_timeout_changed}} | (pull_reg ^ excess_pull_reg));
  reg [N-1:0] ack_reached;  // timer >= T + w
  reg [N-1:0] ack_passed;  // timer > T + w
  always @(*) begin : comb_reached
    integer ir;
    reg [WAIT_W-1:0] low;
    for (ir = 0; ir < N; ir = ir + 1) begin
      low = excess_low_reg[ir*WAIT_W+:WAIT_W];
      ack_reached[ir] = excess_fresh[ir] & ~excess_negative_reg[ir] &
          (excess_large_reg[ir] | (low >= ack_rin_wait));
      ack_passed[ir] = excess_fresh[ir] & ~excess_negative_reg[ir] &
          (excess_large_reg[ir] | (low > ack_rin_wait));
    end
  end
  always @(*) begin : comb_late
    integer il;
    for (il = 0; il < N; il = il + 1) begin
      ack_late[il] = ack_timed[il] & ack_passed[il];
    end
  end
  assign compack_late = ack_late[compack_index];
  always @(*) begin : comb_4
    integer i4;
    timed_out_set = {`MHN_SLOT_N{1'b0}};
    for (i4 = 0; i4 < N; i4 = i4 + 1) begin
      if (write_data_timed[i4]) begin
        timer_kind[i4] = TIMER_WDATA;
      end else if (compack_wait_running[i4]) begin
        timer_kind[i4] = pull_reg[i4] ? TIMER_PULL : TIMER_COMPACK;
      end else begin
        timer_kind[i4] = TIMER_NONE;
      end
      timer_run[i4] = valid_reg[i4] & ~quarantine_wait_end[i4] & (timer_kind[i4] != TIMER_NONE);
      write_data_expiry[i4] = timer_run[i4] & write_data_timed[i4] & write_data_due[i4] &
          ~write_data_timeout_changed;
      ack_expiry[i4] = timer_run[i4] & ~write_data_timed[i4] & ack_reached[i4];
      timer_expired[i4] = (write_data_expiry[i4] | ack_expiry[i4]) &
          ~(compack_take & compack_entry[i4]);
      timer_write_data[i4] = (timer_kind[i4] == TIMER_WDATA);
      timer_pull[i4] = (timer_kind[i4] == TIMER_PULL);
      if (timer_expired[i4]) begin
        timed_out_set = timed_out_set |
            slot_bit((timer_kind[i4] == TIMER_PULL) ? {1'b0, stash_slot_of[i4]} : slot_of[i4]);
      end
    end
  end

  // WRITE DATA DUE FLAGS
  // Each entry compares its timer with the deadline of the next cycle for
  // each head the DAT queue can show then: the same head a cycle older, the
  // flit behind it or a new flit after a pop (behind age plus one), or no
  // head. With timer' = run ? min(timer + 1, 4095) : 0 the flag is
  // timer' >= W + 1 + a', which is run & (timer >= W + a') once W + a' is
  // raised to 4096 from 4095 and above. The age saturates at 4096 and the
  // timer at 4095, so no flag is lost at either end.
  //
  // The next cycle picks its flag from the queue's registered head, so its
  // expiries equal the compare of that cycle's timer with that cycle's
  // deadline. That holds while WDATA_TIMEOUT is unchanged. In the cycle after
  // a register write changes it the flags are stale, so no write data wait
  // expires and the DAT queue is held. The waits are judged with the new
  // value in the next cycle, which the held queue leaves unchanged, and an
  // expiry cycle of s + T + 2 or later is within the specification.
  localparam integer LIMIT_W = `MHN_TO_W + 1;
  localparam [LIMIT_W-1:0] AGE_MAX = {1'b1, {(LIMIT_W - 1) {1'b0}}};
  localparam [LIMIT_W-1:0] LIMIT_NEVER = AGE_MAX;  // above every timer value
  localparam [LIMIT_W-1:0] TIMER_CEILING = {1'b0, {(LIMIT_W - 1) {1'b1}}};

  function automatic [LIMIT_W-1:0] due_limit;
    input [`MHN_TO_W-1:0] timeout;
    input [LIMIT_W-1:0] age;
    reg [LIMIT_W-1:0] sum;
    begin
      sum = {1'b0, timeout} + age;
      due_limit = (sum >= TIMER_CEILING) ? LIMIT_NEVER : sum;
    end
  endfunction

  wire [LIMIT_W-1:0] head_age_next = (db_din_age == AGE_MAX) ? AGE_MAX : db_din_age + 1'b1;
  wire [LIMIT_W-1:0] behind_age_next = (db_din_behind_age == AGE_MAX) ? AGE_MAX : db_din_behind_age + 1'b1;
  wire [LIMIT_W-1:0] limit_kept = due_limit(er_to_wdata, head_age_next);
  wire [LIMIT_W-1:0] limit_moved = due_limit(er_to_wdata, behind_age_next);
  wire [LIMIT_W-1:0] limit_empty = due_limit(er_to_wdata, {LIMIT_W{1'b0}});

  reg [N-1:0] due_if_kept_reg;
  reg [N-1:0] due_if_moved_reg;
  reg [N-1:0] due_if_empty_reg;
  reg [N-1:0] due_if_kept_next;
  reg [N-1:0] due_if_moved_next;
  reg [N-1:0] due_if_empty_next;
  reg din_head_reg;
  reg din_pop_reg;
  reg [`MHN_TO_W-1:0] wdata_timeout_reg;

  always @(*) begin : comb_due
    integer id;
    for (id = 0; id < N; id = id + 1) begin
      due_if_kept_next[id]  = timer_run[id] & ({1'b0, timer_of[id]} >= limit_kept);
      due_if_moved_next[id] = timer_run[id] & ({1'b0, timer_of[id]} >= limit_moved);
      due_if_empty_next[id] = timer_run[id] & ({1'b0, timer_of[id]} >= limit_empty);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      due_if_kept_reg   <= {N{1'b0}};
      due_if_moved_reg  <= {N{1'b0}};
      due_if_empty_reg  <= {N{1'b0}};
      din_head_reg      <= 1'b0;
      din_pop_reg       <= 1'b0;
      wdata_timeout_reg <= `MHN_TO_WDATA_DEFAULT;
    end else begin
      due_if_kept_reg   <= due_if_kept_next;
      due_if_moved_reg  <= due_if_moved_next;
      due_if_empty_reg  <= due_if_empty_next;
      din_head_reg      <= db_din_head;
      din_pop_reg       <= db_din_valid;
      wdata_timeout_reg <= er_to_wdata;
    end
  end

  wire din_head_kept = din_head_reg & ~din_pop_reg;
  assign write_data_due = ~db_din_head ? due_if_empty_reg : (din_head_kept ? due_if_kept_reg : due_if_moved_reg);
  assign write_data_timeout_changed = (er_to_wdata != wdata_timeout_reg);

  // DAT INPUT HOLD
  // The CompAck's own entry is kept apart, so the CompAck take, the deepest
  // input, comes last on the hold.
  wire write_data_expiry_other = |(write_data_expiry & ~compack_entry);
  assign trk_din_hold = db_din_head & (write_data_timeout_changed | write_data_expiry_other |
      (write_data_expiry[compack_index] & ~compack_take));

  always @(posedge clk) begin
    if (!rst_n) begin
      timed_out_reg <= {`MHN_SLOT_N{1'b0}};
    end else begin
      timed_out_reg <= (timed_out_reg & ~er_quarantined & er_node_valid) | timed_out_set;
    end
  end

  // REFUSED COMPACK
  // A refused CompAck is logged in its cycle on a record of its own, which
  // the acknowledgement lane sends on its fault port, so a stream of them
  // never holds back the entry faults. The late CompAck of an entry whose
  // CompAck or pull timeout is not logged yet logs that timeout in its cycle
  // instead, on the record the fault unit builds for the entry, and is left
  // pending on the entry as QUARANTINED, so the log shows the timeout first. A write data timer that expires as a CompAck
  // is refused is no CompAck wait, so that CompAck is logged as usual.
  //
  // Every entry judges a CompAck against its own timer, and only the one-bit
  // results go through the select by TxnID. A refused CompAck with its source
  // and entry right is converted when its entry has a timeout pending or
  // expiring. It is refused either by the entry (no CompAck expected, or
  // late) or by its source (unknown or quarantined), so both parts are formed
  // per entry ahead of the select. The expiry's quarantine term is selected
  // on its own, because it comes through the entry's choice of waited slot
  // and would otherwise lead every other term into the select.
  wire [N-1:0] ack_timeout_pending = compack_timeout_pending | pull_timeout_pending;
  wire [N-1:0] ack_expiry_open = valid_reg & compack_wait_running & ~write_data_timed & ack_reached;
  wire [N-1:0] ack_refused_by_entry = ~compack_expected_reg | ack_late;
  wire ack_timeout_due = ack_timeout_pending[compack_index] |
      (ack_expiry_open[compack_index] & ~quarantine_wait_end[compack_index]);
  wire compack_source_refused = ~compack_source_known | compack_source_quarantined;
  assign late_ack_convert = compack_valid & compack_in_range & compack_source_ok & ack_timeout_due &
      (ack_refused_by_entry[compack_index] | compack_source_refused);

  // CompAck record
  reg [`MHN_FLT_W-1:0] ack_record;
  always @(*) begin : comb_ack
    ack_record = {`MHN_FLT_W{1'b0}};
    if (late_ack_convert) begin
      ack_record = late_ack_record;
    end else begin
      if (!compack_source_known) begin
        ack_record[`MHN_FLT_CLASS] = `MHN_FC_UNKNOWN_SRC;
      end else if (compack_source_quarantined) begin
        ack_record[`MHN_FLT_CLASS] = `MHN_FC_QUARANTINED;
      end else if (compack_duplicate) begin
        ack_record[`MHN_FLT_CLASS] = `MHN_FC_DUP_COMPACK;
      end else begin
        ack_record[`MHN_FLT_CLASS] = `MHN_FC_UNEXP_RSP;
      end
      ack_record[`MHN_FLT_NID]    = ack_rin_flit[`MHN_RSP_SRC];
      ack_record[`MHN_FLT_TXN]    = compack_txn;
      ack_record[`MHN_FLT_OPCODE] = {2'b00, `MHN_RSP_COMP_ACK};
      ack_record[`MHN_FLT_ADDR]   = (compack_in_range & valid_reg[compack_index]) ? {compack_record_addr, 6'd0} :
          {`MHN_PA_W{1'b0}};
      ack_record[`MHN_FLT_TRK]    = compack_index;
      ack_record[`MHN_FLT_TRKV]   = compack_in_range & valid_reg[compack_index];
    end
  end

  reg                  ack_fault_valid_reg;
  reg [`MHN_FLT_W-1:0] ack_record_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      ack_fault_valid_reg <= 1'b0;
      ack_record_reg      <= {`MHN_FLT_W{1'b0}};
    end else begin
      ack_fault_valid_reg <= compack_refused;
      ack_record_reg      <= ack_record;
    end
  end
  assign trk_ack_flt_valid = ack_fault_valid_reg;
  assign trk_ack_flt       = ack_record_reg;

  // FOLLOW-UP CONDITIONS
  assign writes_settled    = ~(write_data_expected_reg | write_waits_snoop_reg | memory_write_queued_reg | snoop_outstanding_reg | poison_write_queued_reg | memory_read_queued_reg | memory_read_outstanding_reg);
  always @(*) begin : comb_6
    integer i6;
    for (i6 = 0; i6 < N; i6 = i6 + 1) begin
      case (followup_condition_of[i6])
        `MHN_FU_NOW: followup_ready[i6] = 1'b1;
        `MHN_FU_POSTED: followup_ready[i6] = writes_settled[i6];
        `MHN_FU_B: followup_ready[i6] = writes_settled[i6] & posted_writes_clear_reg[i6];
        default:
        followup_ready[i6] = ~compack_expected_reg[i6] & lookup_done_reg[i6] & ~lookup_pending_reg[i6] & ~lookup_busy_reg[i6] &
            writes_settled[i6] & ~data_send_queued_reg[i6] & ~data_send_outstanding_reg[i6];
      endcase
    end
  end

endmodule
