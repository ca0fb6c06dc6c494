// CompAck phase at the CompAck's own port cycle: owner answers seen at the ports and a short history of phase events.

`include "mhn_defs.vh"

module mhn_tracker_phase (
    input  wire                               clk,
    input  wire                               rst_n,
    input  wire [ `MHN_SLOT_N*`MHN_NID_W-1:0] er_node_nid,
    input  wire [            `MHN_SLOT_N-1:0] er_node_valid,
    // snoop answers at the ports
    input  wire                               s_rsp_snp_flitv,
    /* verilator lint_off UNUSEDSIGNAL */  // only opcode, source and TxnID of an answer are used
    input  wire [             `MHN_RSP_W-1:0] s_rsp_snp_flit,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                               s_dat_flitv,
    /* verilator lint_off UNUSEDSIGNAL */  // only opcode, source and TxnID of a beat are used
    input  wire [             `MHN_DAT_W-1:0] s_dat_flit,
    /* verilator lint_on UNUSEDSIGNAL */
    // phase events of the wait unit and the snoop engine
    input  wire                               forward_send,
    input  wire [             `MHN_TRK_W-1:0] forward_send_index,
    input  wire                               grant_start,
    input  wire [             `MHN_TRK_W-1:0] grant_start_index,
    input  wire                               send_start,
    input  wire [             `MHN_TRK_W-1:0] send_start_index,
    input  wire                               read_start,
    input  wire [             `MHN_TRK_W-1:0] read_start_index,
    input  wire                               se_fwd_expiry_valid,
    input  wire [             `MHN_TRK_W-1:0] se_fwd_expiry_trk,
    // entry state
    input  wire [             `MHN_TRK_N-1:0] forward_open_reg,
    input  wire [`MHN_TRK_N*`MHN_CSLOT_W-1:0] recorded_owner_flat,
    input  wire [             `MHN_TRK_N-1:0] compack_expected_reg,
    input  wire [             `MHN_TRK_N-1:0] compack_open_reg,
    // CompAck at the head of the acknowledgement lane
    input  wire [        `MHN_ACK_WAIT_W-1:0] ack_rin_wait,
    /* verilator lint_off UNUSEDSIGNAL */  // only the TxnID of a CompAck is used
    input  wire [             `MHN_RSP_W-1:0] ack_rin_flit,
    /* verilator lint_on UNUSEDSIGNAL */
    output reg                                compack_in_phase,
    // entry events
    output reg  [             `MHN_TRK_N-1:0] forward_close,
    output reg  [             `MHN_TRK_N-1:0] forward_answer_fwded,
    output wire [             `MHN_TRK_N-1:0] trk_done_hold
);

  localparam integer N = `MHN_TRK_N;
  localparam integer TW = `MHN_TRK_W;
  localparam integer CS_N = `MHN_CSLOT_N;
  localparam integer CS_W = `MHN_CSLOT_W;
  localparam integer NID_W = `MHN_NID_W;
  localparam integer TXN_W = `MHN_TXN_W;
  localparam integer WAIT_W = `MHN_ACK_WAIT_W;

  // A CompAck shown with lane wait w was valid at the port w + 1 cycles
  // before, and the lane never shows a wait above its depth less one.
  localparam integer HISTORY = `MHN_ACK_IN_CRD - 1;

  // EVENT KINDS
  // Open kinds start a phase, so before them the entry took no CompAck.
  // Close kinds end the forwarding snoop's phase, which was open before.
  localparam integer KIND_N = 6;
  localparam integer K_FORWARD = 0;
  localparam integer K_GRANT = 1;
  localparam integer K_SEND = 2;
  localparam integer K_READ = 3;
  localparam integer K_RSP_ANSWER = 4;
  localparam integer K_DAT_ANSWER = 5;
  localparam integer CLOSE_FIRST = K_RSP_ANSWER;

  // ENTRY FIELDS
  wire [CS_W-1:0] recorded_owner_of[0:N-1];
  genvar g;
  generate
    for (g = 0; g < N; g = g + 1) begin : g_unflat
      assign recorded_owner_of[g] = recorded_owner_flat[g*CS_W+:CS_W];
    end
  endgenerate

  // ANSWER TAPS
  // The answers are registered at the ports and judged in the next cycle,
  // which is the first cycle after the answer's port cycle, so the phase
  // closes exactly then.
  wire [`MHN_RSP_OP_W-1:0] rsp_port_opcode = s_rsp_snp_flit[`MHN_RSP_OPCODE];
  wire [TXN_W-1:0] rsp_port_txn = s_rsp_snp_flit[`MHN_RSP_TXN];
  wire rsp_port_answer = s_rsp_snp_flitv && (rsp_port_txn[TXN_W-1:TW] == {(TXN_W - TW) {1'b0}}) &&
      ((rsp_port_opcode == `MHN_RSP_SNP_RESP) || (rsp_port_opcode == `MHN_RSP_SNP_RESP_FWDED));
  wire [`MHN_DAT_OP_W-1:0] dat_port_opcode = s_dat_flit[`MHN_DAT_OPCODE];
  wire [TXN_W-1:0] dat_port_txn = s_dat_flit[`MHN_DAT_TXN];
  wire dat_port_answer = s_dat_flitv && (dat_port_txn[TXN_W-1:TW] == {(TXN_W - TW) {1'b0}}) &&
      ((dat_port_opcode == `MHN_DAT_SNP_RESP_DATA) || (dat_port_opcode == `MHN_DAT_SNP_RESP_DATA_PTL) ||
       (dat_port_opcode == `MHN_DAT_SNP_RESP_DATA_FWDED));

  reg rsp_tap_valid_reg;
  reg rsp_tap_fwded_reg;
  reg [TW-1:0] rsp_tap_index_reg;
  reg [NID_W-1:0] rsp_tap_source_reg;
  reg dat_tap_valid_reg;
  reg dat_tap_fwded_reg;
  reg [TW-1:0] dat_tap_index_reg;
  reg [NID_W-1:0] dat_tap_source_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_tap_valid_reg <= 1'b0;
      dat_tap_valid_reg <= 1'b0;
    end else begin
      rsp_tap_valid_reg <= rsp_port_answer;
      dat_tap_valid_reg <= dat_port_answer;
    end
  end

  always @(posedge clk) begin
    rsp_tap_fwded_reg  <= (rsp_port_opcode == `MHN_RSP_SNP_RESP_FWDED);
    rsp_tap_index_reg  <= rsp_port_txn[TW-1:0];
    rsp_tap_source_reg <= s_rsp_snp_flit[`MHN_RSP_SRC];
    dat_tap_fwded_reg  <= (dat_port_opcode == `MHN_DAT_SNP_RESP_DATA_FWDED);
    dat_tap_index_reg  <= dat_port_txn[TW-1:0];
    dat_tap_source_reg <= s_dat_flit[`MHN_DAT_SRC];
  end

  // source slots, the lowest matching caching slot as the snoop engine picks it
  reg            rsp_source_hit;
  reg [CS_W-1:0] rsp_source_slot;
  reg            dat_source_hit;
  reg [CS_W-1:0] dat_source_slot;
  always @(*) begin : comb_source
    integer s;
    rsp_source_hit  = 1'b0;
    rsp_source_slot = {CS_W{1'b0}};
    dat_source_hit  = 1'b0;
    dat_source_slot = {CS_W{1'b0}};
    for (s = CS_N - 1; s >= 0; s = s - 1) begin
      if (er_node_valid[s] && (er_node_nid[s*NID_W+:NID_W] == rsp_tap_source_reg)) begin
        rsp_source_hit  = 1'b1;
        rsp_source_slot = s[CS_W-1:0];
      end
      if (er_node_valid[s] && (er_node_nid[s*NID_W+:NID_W] == dat_tap_source_reg)) begin
        dat_source_hit  = 1'b1;
        dat_source_slot = s[CS_W-1:0];
      end
    end
  end

  // OWNER'S ANSWER
  // The first answer of the snooped owner ends the phase: its RSP flit, or
  // the second beat of its data answer. A data beat that comes first makes
  // the data answer the owner's, so a later RSP flit is a second answer. An
  // answer in the cycle the snoop's expiry reaches us came after the phase.
  reg [N-1:0] beat_seen_reg;  // one beat of the owner's data answer is in
  reg [N-1:0] beat_seen_next;
  reg [N-1:0] rsp_close;
  reg [N-1:0] dat_close;
  reg [N-1:0] expiry_close;

  always @(*) begin : comb_answer
    integer i;
    reg rsp_owner;
    reg dat_owner;
    for (i = 0; i < N; i = i + 1) begin
      expiry_close[i] = se_fwd_expiry_valid && (se_fwd_expiry_trk == i[TW-1:0]) && forward_open_reg[i];
      rsp_owner = rsp_tap_valid_reg && (rsp_tap_index_reg == i[TW-1:0]) && rsp_source_hit &&
          (recorded_owner_of[i] == rsp_source_slot);
      dat_owner = dat_tap_valid_reg && (dat_tap_index_reg == i[TW-1:0]) && dat_source_hit &&
          (recorded_owner_of[i] == dat_source_slot);
      rsp_close[i] = rsp_owner && forward_open_reg[i] && !expiry_close[i] && !beat_seen_reg[i];
      dat_close[i] = dat_owner && forward_open_reg[i] && !expiry_close[i] && beat_seen_reg[i];
      forward_close[i] = rsp_close[i] || dat_close[i] || expiry_close[i];
      forward_answer_fwded[i] = (rsp_close[i] && rsp_tap_fwded_reg) || (dat_close[i] && dat_tap_fwded_reg);
      beat_seen_next[i] = beat_seen_reg[i] ||
          (dat_owner && forward_open_reg[i] && !expiry_close[i] && !beat_seen_reg[i]);
      if (forward_send && (forward_send_index == i[TW-1:0])) begin
        beat_seen_next[i] = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_seen_reg <= {N{1'b0}};
    end else begin
      beat_seen_reg <= beat_seen_next;
    end
  end

  // EVENT HISTORY
  // Age a holds the events whose first cycle of the new phase was a cycles
  // ago. Every kind but the expiry moves the entry's flag in that cycle.
  // The expiry arrives registered from the snoop engine, so it sits at age
  // 1 when it moves the flag, and has its own stream from age 2 on.
  reg [KIND_N-1:0] event_valid;
  reg [KIND_N*TW-1:0] event_index;
  always @(*) begin
    event_valid[K_FORWARD]           = forward_send;
    event_index[K_FORWARD*TW+:TW]    = forward_send_index;
    event_valid[K_GRANT]             = grant_start;
    event_index[K_GRANT*TW+:TW]      = grant_start_index;
    event_valid[K_SEND]              = send_start;
    event_index[K_SEND*TW+:TW]       = send_start_index;
    event_valid[K_READ]              = read_start;
    event_index[K_READ*TW+:TW]       = read_start_index;
    event_valid[K_RSP_ANSWER]        = |rsp_close;
    event_index[K_RSP_ANSWER*TW+:TW] = rsp_tap_index_reg;
    event_valid[K_DAT_ANSWER]        = |dat_close;
    event_index[K_DAT_ANSWER*TW+:TW] = dat_tap_index_reg;
  end
  wire expiry_valid = |expiry_close;

  reg [KIND_N-1:0] history_valid_reg[1:HISTORY];
  reg [KIND_N*TW-1:0] history_index_reg[1:HISTORY];
  reg expiry_valid_reg[2:HISTORY];
  reg [TW-1:0] expiry_index_reg[2:HISTORY];

  always @(posedge clk) begin : seq_history_valid
    integer a;
    if (!rst_n) begin
      for (a = 1; a <= HISTORY; a = a + 1) begin
        history_valid_reg[a] <= {KIND_N{1'b0}};
      end
      for (a = 2; a <= HISTORY; a = a + 1) begin
        expiry_valid_reg[a] <= 1'b0;
      end
    end else begin
      history_valid_reg[1] <= event_valid;
      expiry_valid_reg[2]  <= expiry_valid;
      for (a = 2; a <= HISTORY; a = a + 1) begin
        history_valid_reg[a] <= history_valid_reg[a-1];
      end
      for (a = 3; a <= HISTORY; a = a + 1) begin
        expiry_valid_reg[a] <= expiry_valid_reg[a-1];
      end
    end
  end

  always @(posedge clk) begin : seq_history_index
    integer a;
    history_index_reg[1] <= event_index;
    expiry_index_reg[2]  <= se_fwd_expiry_trk;
    for (a = 2; a <= HISTORY; a = a + 1) begin
      history_index_reg[a] <= history_index_reg[a-1];
    end
    for (a = 3; a <= HISTORY; a = a + 1) begin
      expiry_index_reg[a] <= expiry_index_reg[a-1];
    end
  end

  // expiries by age, the one of this cycle at age 1
  reg expiry_age_valid[1:HISTORY];
  reg [TW-1:0] expiry_age_index[1:HISTORY];
  always @(*) begin : comb_expiry_age
    integer a;
    expiry_age_valid[1] = expiry_valid;
    expiry_age_index[1] = se_fwd_expiry_trk;
    for (a = 2; a <= HISTORY; a = a + 1) begin
      expiry_age_valid[a] = expiry_valid_reg[a];
      expiry_age_index[a] = expiry_index_reg[a];
    end
  end

  // PHASE AT THE COMPACK'S PORT CYCLE
  // The flag holds the phase of the cycle before. A CompAck with lane wait
  // w came w cycles earlier, so the earliest event of its entry in the last
  // w cycles gives its phase instead: closed before an open kind, open
  // before a close kind. The expiry reaches the flag a cycle late, so a
  // CompAck of the cycle before (w = 0) finds it from age 1.
  /* verilator lint_off UNUSEDSIGNAL */  // a TxnID out of the entry range is refused by the input unit
  wire [TXN_W-1:0] ack_txn = ack_rin_flit[`MHN_RSP_TXN];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [TW-1:0] ack_index = ack_txn[TW-1:0];
  reg [HISTORY:1] open_hit;
  reg [HISTORY:1] close_hit;

  always @(*) begin : comb_hits
    integer a;
    integer k;
    for (a = 1; a <= HISTORY; a = a + 1) begin
      open_hit[a]  = 1'b0;
      close_hit[a] = expiry_age_valid[a] && (expiry_age_index[a] == ack_index);
      for (k = 0; k < KIND_N; k = k + 1) begin
        if (history_valid_reg[a][k] && (history_index_reg[a][k*TW+:TW] == ack_index)) begin
          if (k < CLOSE_FIRST) begin
            open_hit[a] = 1'b1;
          end else begin
            close_hit[a] = 1'b1;
          end
        end
      end
    end
  end

  always @(*) begin : comb_phase
    integer a;
    compack_in_phase = compack_open_reg[ack_index];
    if ((ack_rin_wait == {`MHN_ACK_WAIT_W{1'b0}}) && expiry_age_valid[1] &&
        (expiry_age_index[1] == ack_index)) begin
      compack_in_phase = 1'b0;
    end
    for (a = 1; a <= HISTORY; a = a + 1) begin
      if (a[WAIT_W:0] <= {1'b0, ack_rin_wait}) begin
        if (open_hit[a]) begin
          compack_in_phase = 1'b0;
        end else if (close_hit[a]) begin
          compack_in_phase = compack_expected_reg[ack_index];
        end
      end
    end
  end

  // COMPLETION HOLD
  // A snoop job that ends a phase completes only once the lane has shown
  // every CompAck up to the phase's last port cycle, so a CompAck of the
  // phase is in before the completion decides what R gets. The hold is
  // formed a cycle ahead from this cycle's lane wait, which the next head
  // never exceeds. The snoop engine holds a job itself in the cycle after
  // its expiry.
  reg [N-1:0] done_hold_next;
  reg [N-1:0] done_hold_reg;

  always @(*) begin : comb_hold
    integer i;
    integer a;
    for (i = 0; i < N; i = i + 1) begin
      done_hold_next[i] = (ack_rin_wait > {{(WAIT_W - 1) {1'b0}}, 1'b1}) && (rsp_close[i] || dat_close[i]);
      for (a = 1; a <= HISTORY - 2; a = a + 1) begin
        if ({1'b0, ack_rin_wait} > a[WAIT_W:0] + 1'b1) begin
          if ((history_valid_reg[a][K_RSP_ANSWER] &&
               (history_index_reg[a][K_RSP_ANSWER*TW+:TW] == i[TW-1:0])) ||
              (history_valid_reg[a][K_DAT_ANSWER] &&
               (history_index_reg[a][K_DAT_ANSWER*TW+:TW] == i[TW-1:0])) ||
              (expiry_age_valid[a] && (expiry_age_index[a] == i[TW-1:0]))) begin
            done_hold_next[i] = 1'b1;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      done_hold_reg <= {N{1'b0}};
    end else begin
      done_hold_reg <= done_hold_next;
    end
  end

  assign trk_done_hold = done_hold_reg;

endmodule
