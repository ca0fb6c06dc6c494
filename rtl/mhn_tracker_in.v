// Tracker inputs: CompAck and write data, quarantined waits, timers, faults and follow-up conditions.

`include "mhn_defs.vh"

module mhn_tracker_in (
    input  wire                                clk,
    input  wire                                rst_n,
    input  wire [  `MHN_SLOT_N*`MHN_NID_W-1:0] er_node_nid,
    input  wire [             `MHN_SLOT_N-1:0] er_quarantined,
    input  wire [               `MHN_TO_W-1:0] er_to_wdata,
    input  wire [               `MHN_TO_W-1:0] er_to_compack,
    input  wire [               `MHN_TO_W-1:0] er_to_pull,
    // RSP input
    input  wire                                se_rin_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only opcode, source and TxnID of a CompAck are used.
    input  wire [              `MHN_RSP_W-1:0] se_rin_flit,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                                trk_rin_take,
    // DAT input
    input  wire                                db_din_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Data bytes go to the buffer or the ALU, not through here.
    input  wire [              `MHN_DAT_W-1:0] db_din_flit,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                                trk_din_take,
    output wire                                trk_din_to_alu,
    // faults
    output wire                                trk_flt_valid,
    output wire [              `MHN_FLT_W-1:0] trk_flt,
    // entry state
    input  wire [              `MHN_TRK_N-1:0] valid_reg,
    input  wire [              `MHN_TRK_N-1:0] bi_reg,
    input  wire [              `MHN_TRK_N-1:0] pull_reg,
    input  wire [              `MHN_TRK_N-1:0] lkpend_reg,
    input  wire [              `MHN_TRK_N-1:0] lkbusy_reg,
    input  wire [              `MHN_TRK_N-1:0] lkdone_reg,
    input  wire [              `MHN_TRK_N-1:0] isat_reg,
    input  wire [  `MHN_TRK_N*`MHN_LINE_W-1:0] addr_flat,
    input  wire [`MHN_TRK_N*`MHN_REQ_OP_W-1:0] op_flat,
    input  wire [   `MHN_TRK_N*`MHN_NID_W-1:0] nid_flat,
    input  wire [  `MHN_TRK_N*`MHN_SLOT_W-1:0] slot_flat,
    input  wire [ `MHN_TRK_N*`MHN_CSLOT_W-1:0] stslot_flat,
    input  wire [            `MHN_TRK_N*6-1:0] atoff_flat,
    input  wire [   `MHN_TRK_N*`MHN_NID_W-1:0] dt_nid_flat,
    input  wire [   `MHN_TRK_N*`MHN_TXN_W-1:0] dt_txn_flat,
    input  wire [              `MHN_TRK_N-1:0] ack_reg,
    input  wire [              `MHN_TRK_N-1:0] ackgot_reg,
    input  wire [              `MHN_TRK_N-1:0] snp_reg,
    input  wire [              `MHN_TRK_N-1:0] wd_reg,
    input  wire [            `MHN_TRK_N*2-1:0] wbeat_flat,
    input  wire [            `MHN_TRK_N*2-1:0] wmode_flat,
    input  wire [              `MHN_TRK_N-1:0] rowner_reg,
    input  wire [              `MHN_TRK_N-1:0] wpend_reg,
    input  wire [              `MHN_TRK_N-1:0] rdq_reg,
    input  wire [              `MHN_TRK_N-1:0] pzq_reg,
    input  wire [              `MHN_TRK_N-1:0] mro_reg,
    input  wire [              `MHN_TRK_N-1:0] dsp_reg,
    input  wire [              `MHN_TRK_N-1:0] dso_reg,
    input  wire [              `MHN_TRK_N-1:0] mwp_reg,
    input  wire [              `MHN_TRK_N-1:0] rsp_reg,
    input  wire [            `MHN_TRK_N*2-1:0] fucond_flat,
    input  wire [              `MHN_TRK_N-1:0] bclr_reg,
    input  wire [    `MHN_TRK_N*`MHN_TO_W-1:0] tmr_flat,
    input  wire [              `MHN_TRK_N-1:0] fltp_reg,
    input  wire [    `MHN_TRK_N*`MHN_FC_W-1:0] fltcls_flat,
    input  wire [              `MHN_TRK_N-1:0] fltol_reg,
    input  wire [ `MHN_TRK_N*`MHN_CSLOT_W-1:0] own_flat,
    input  wire [              `MHN_TRK_N-1:0] atq_reg,
    // events for the entry state
    output wire                                ca_take,
    output wire [              `MHN_TRK_W-1:0] ca_idx,
    output wire                                wdi_take,
    output wire [              `MHN_TRK_W-1:0] wdi_idx,
    output wire [                         1:0] wdi_bit,
    output wire                                wdi_last,
    output reg                                 wdi_write,
    output reg                                 wdi_claim,
    output wire                                wdi_opz,
    output wire                                wdi_full,
    output reg  [              `MHN_TRK_N-1:0] wq_end,
    output reg  [              `MHN_TRK_N-1:0] tmr_run,
    output reg  [              `MHN_TRK_N-1:0] tmr_exp,
    output reg  [              `MHN_TRK_N-1:0] tmr_wd,
    output reg  [              `MHN_TRK_N-1:0] tmr_pull,
    output wire                                fl_fire,
    output wire [              `MHN_TRK_N-1:0] fl_grant,
    output wire [              `MHN_TRK_N-1:0] wr_settled,
    output reg  [              `MHN_TRK_N-1:0] fu_ready
);

  localparam integer N = `MHN_TRK_N;
  localparam integer TW = `MHN_TRK_W;
  wire [TW-1:0] fl_idx;

  // WRITE DATA MODES AND FOLLOW-UP CONDITIONS (shared with the protocol engine)
  localparam [1:0] WD_COPYBACK = 2'd0;
  localparam [1:0] WD_EVICT = 2'd1;
  localparam [1:0] WD_ALWAYS = 2'd2;
  localparam [1:0] FU_NOW = 2'd0;
  localparam [1:0] FU_POSTED = 2'd1;
  localparam [1:0] FU_B = 2'd2;

  // TIMER KINDS
  localparam [1:0] TK_NONE = 2'd0;
  localparam [1:0] TK_WDATA = 2'd1;
  localparam [1:0] TK_COMPACK = 2'd2;
  localparam [1:0] TK_PULL = 2'd3;

  // ENTRY FIELDS
  wire [`MHN_LINE_W-1:0] addr_of[0:N-1];
  wire [`MHN_REQ_OP_W-1:0] op_of[0:N-1];
  wire [`MHN_NID_W-1:0] nid_of[0:N-1];
  wire [`MHN_SLOT_W-1:0] slot_of[0:N-1];
  wire [`MHN_CSLOT_W-1:0] stslot_of[0:N-1];
  wire [6-1:0] atoff_of[0:N-1];
  wire [`MHN_NID_W-1:0] dt_nid_of[0:N-1];
  wire [`MHN_TXN_W-1:0] dt_txn_of[0:N-1];
  wire [2-1:0] wbeat_of[0:N-1];
  wire [2-1:0] wmode_of[0:N-1];
  wire [2-1:0] fucond_of[0:N-1];
  wire [`MHN_TO_W-1:0] tmr_of[0:N-1];
  wire [`MHN_FC_W-1:0] fltcls_of[0:N-1];
  wire [`MHN_CSLOT_W-1:0] own_of[0:N-1];
  genvar g;
  generate
    for (g = 0; g < N; g = g + 1) begin : g_unflat
      assign addr_of[g] = addr_flat[g*`MHN_LINE_W+:`MHN_LINE_W];
      assign op_of[g] = op_flat[g*`MHN_REQ_OP_W+:`MHN_REQ_OP_W];
      assign nid_of[g] = nid_flat[g*`MHN_NID_W+:`MHN_NID_W];
      assign slot_of[g] = slot_flat[g*`MHN_SLOT_W+:`MHN_SLOT_W];
      assign stslot_of[g] = stslot_flat[g*`MHN_CSLOT_W+:`MHN_CSLOT_W];
      assign atoff_of[g] = atoff_flat[g*6+:6];
      assign dt_nid_of[g] = dt_nid_flat[g*`MHN_NID_W+:`MHN_NID_W];
      assign dt_txn_of[g] = dt_txn_flat[g*`MHN_TXN_W+:`MHN_TXN_W];
      assign wbeat_of[g] = wbeat_flat[g*2+:2];
      assign wmode_of[g] = wmode_flat[g*2+:2];
      assign fucond_of[g] = fucond_flat[g*2+:2];
      assign tmr_of[g] = tmr_flat[g*`MHN_TO_W+:`MHN_TO_W];
      assign fltcls_of[g] = fltcls_flat[g*`MHN_FC_W+:`MHN_FC_W];
      assign own_of[g] = own_flat[g*`MHN_CSLOT_W+:`MHN_CSLOT_W];
    end
  endgenerate

  // COMPACK INPUT
  wire [`MHN_TXN_W-1:0] ca_txn = se_rin_flit[`MHN_RSP_TXN];
  assign ca_idx = ca_txn[TW-1:0];
  wire ca_in_range = (ca_txn[`MHN_TXN_W-1:TW] == {(`MHN_TXN_W - TW) {1'b0}});
  wire ca_is = se_rin_valid & (se_rin_flit[`MHN_RSP_OPCODE] == `MHN_RSP_COMP_ACK);
  wire ca_src_ok = valid_reg[ca_idx] & (se_rin_flit[`MHN_RSP_SRC] == dt_nid_of[ca_idx]);
  assign ca_take = ca_is & ca_in_range & ca_src_ok & ack_reg[ca_idx];
  wire ca_dup = ca_in_range & ca_src_ok & ackgot_reg[ca_idx];
  wire ca_refuse = ca_is & ~ca_take;
  assign trk_rin_take = ca_take;

  // WRITE DATA INPUT
  wire [`MHN_DAT_OP_W-1:0] wdi_op = db_din_flit[`MHN_DAT_OPCODE];
  wire [`MHN_TXN_W-1:0] wdi_txn = db_din_flit[`MHN_DAT_TXN];
  assign wdi_idx = wdi_txn[TW-1:0];
  wire wdi_beat = db_din_flit[`MHN_DAT_DATAID];
  assign wdi_bit = wdi_beat ? 2'b10 : 2'b01;
  wire [`MHN_ST_W-1:0] wdi_resp = db_din_flit[`MHN_DAT_RESP];
  wire wdi_cancel = (wdi_op == `MHN_DAT_WRITE_DATA_CANCEL);
  wire wdi_op_ok = (wdi_op == `MHN_DAT_COPY_BACK_WR_DATA) ||
      (wdi_op == `MHN_DAT_NON_COPY_BACK_WR_DATA) || wdi_cancel;
  wire wdi_at = isat_reg[wdi_idx];
  wire wdi_at_ok = (wdi_op == `MHN_DAT_NON_COPY_BACK_WR_DATA) & (wdi_beat == atoff_of[wdi_idx][5]);
  assign wdi_take = db_din_valid & wdi_op_ok &
      (wdi_txn[`MHN_TXN_W-1:TW] == {(`MHN_TXN_W - TW) {1'b0}}) & valid_reg[wdi_idx] &
      wd_reg[wdi_idx] & ~rsp_reg[wdi_idx] & ~atq_reg[wdi_idx] & (~wdi_at | wdi_at_ok) &
      ~|(wbeat_of[wdi_idx] & wdi_bit) & (db_din_flit[`MHN_DAT_SRC] == nid_of[wdi_idx]);
  assign wdi_last = wdi_take & (wdi_at | ((wbeat_of[wdi_idx] | wdi_bit) == 2'b11));

  // operand poison: any poisoned 64-bit chunk that holds an enabled byte
  wire [`MHN_BE_W-1:0] wdi_be = db_din_flit[`MHN_DAT_BE];
  wire [`MHN_POISON_W-1:0] wdi_poison = db_din_flit[`MHN_DAT_POISON];
  reg [`MHN_POISON_W-1:0] wdi_chunk;
  always @(*) begin : comb_1
    integer c;
    for (c = 0; c < `MHN_POISON_W; c = c + 1) begin
      wdi_chunk[c] = |wdi_be[c*8+:8];
    end
  end
  assign wdi_opz  = |(wdi_poison & wdi_chunk);
  assign wdi_full = &wdi_be;
  wire wdi_pd = wdi_resp[2];
  always @(*) begin : comb_2
    wdi_claim = 1'b0;
    case (wmode_of[wdi_idx])
      WD_COPYBACK: begin
        wdi_write = wdi_pd & ~wdi_cancel & rowner_reg[wdi_idx];
        wdi_claim = wdi_pd & ~wdi_cancel & ~rowner_reg[wdi_idx];
      end
      WD_EVICT:  wdi_write = (wdi_resp != `MHN_ST_I) & ~wdi_cancel;
      WD_ALWAYS: wdi_write = ~wdi_cancel;
      default:   wdi_write = 1'b0;
    endcase
  end
  assign trk_din_take   = wdi_take;
  assign trk_din_to_alu = wdi_take & wdi_at;

  // QUARANTINED WAITS
  // Waits on a quarantined node end at once and log nothing.
  always @(*) begin : comb_3
    integer iq;
    for (iq = 0; iq < N; iq = iq + 1) begin
      wq_end[iq] = valid_reg[iq] & ~bi_reg[iq] &
          er_quarantined[pull_reg[iq] ? {1'b0, stslot_of[iq]} : slot_of[iq]];
    end
  end

  // TIMERS
  reg [1:0] tmr_kind[0:N-1];
  reg [`MHN_TO_W-1:0] tmr_lim;
  wire [N-1:0] ack_alone = ack_reg & ~(snp_reg | rdq_reg | pzq_reg | mro_reg | dsp_reg | dso_reg |
      rsp_reg | lkpend_reg | lkbusy_reg);
  always @(*) begin : comb_4
    integer i4;
    for (i4 = 0; i4 < N; i4 = i4 + 1) begin
      if (wd_reg[i4] & ~rsp_reg[i4] & ~atq_reg[i4]) begin
        tmr_kind[i4] = TK_WDATA;
      end else if (ack_alone[i4]) begin
        tmr_kind[i4] = pull_reg[i4] ? TK_PULL : TK_COMPACK;
      end else begin
        tmr_kind[i4] = TK_NONE;
      end
      case (tmr_kind[i4])
        TK_WDATA: tmr_lim = er_to_wdata;
        TK_COMPACK: tmr_lim = er_to_compack;
        default: tmr_lim = er_to_pull;
      endcase
      tmr_run[i4]  = valid_reg[i4] & ~wq_end[i4] & (tmr_kind[i4] != TK_NONE);
      tmr_exp[i4]  = tmr_run[i4] & (tmr_of[i4] >= tmr_lim);
      tmr_wd[i4]   = (tmr_kind[i4] == TK_WDATA);
      tmr_pull[i4] = (tmr_kind[i4] == TK_PULL);
    end
  end

  // FAULT OUTPUT
  wire [N-1:0] flt_req = valid_reg & (fltp_reg | fltol_reg);
  wire fl_valid;
  assign fl_fire = fl_valid & ~ca_refuse;
  mhn_rr_arbiter #(
      .N(N),
      .W(TW)
  ) u_pick_flt (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (flt_req),
      .take       (fl_fire),
      .grant_valid(fl_valid),
      .grant      (fl_grant),
      .grant_index(fl_idx)
  );
  reg                  flt_v_reg;
  reg [`MHN_FLT_W-1:0] flt_reg;
  reg [`MHN_FLT_W-1:0] flt_rec;
  always @(*) begin : comb_5
    flt_rec = {`MHN_FLT_W{1'b0}};
    if (ca_refuse) begin
      flt_rec[`MHN_FLT_CLASS] = ca_dup ? `MHN_FC_DUP_COMPACK : `MHN_FC_UNEXP_RSP;
      flt_rec[`MHN_FLT_NID] = se_rin_flit[`MHN_RSP_SRC];
      flt_rec[`MHN_FLT_TXN] = ca_txn;
      flt_rec[`MHN_FLT_OPCODE] = {2'b00, `MHN_RSP_COMP_ACK};
      flt_rec[`MHN_FLT_ADDR]   = (ca_in_range & valid_reg[ca_idx]) ? {addr_of[ca_idx], 6'd0} :
          {`MHN_PA_W{1'b0}};
      flt_rec[`MHN_FLT_TRK] = ca_idx;
      flt_rec[`MHN_FLT_TRKV] = ca_in_range & valid_reg[ca_idx];
    end else if (!fltp_reg[fl_idx]) begin
      flt_rec[`MHN_FLT_CLASS]  = `MHN_FC_OWNER_LOST;
      flt_rec[`MHN_FLT_NID]    = er_node_nid[{1'b0, own_of[fl_idx]}*`MHN_NID_W+:`MHN_NID_W];
      flt_rec[`MHN_FLT_TXN]    = dt_txn_of[fl_idx];
      flt_rec[`MHN_FLT_OPCODE] = op_of[fl_idx];
      flt_rec[`MHN_FLT_ADDR]   = {addr_of[fl_idx], 6'd0};
      flt_rec[`MHN_FLT_TRK]    = fl_idx;
      flt_rec[`MHN_FLT_TRKV]   = 1'b1;
    end else begin
      flt_rec[`MHN_FLT_CLASS]  = fltcls_of[fl_idx];
      flt_rec[`MHN_FLT_NID]    = dt_nid_of[fl_idx];
      flt_rec[`MHN_FLT_TXN]    = dt_txn_of[fl_idx];
      flt_rec[`MHN_FLT_OPCODE] = op_of[fl_idx];
      flt_rec[`MHN_FLT_ADDR]   = {addr_of[fl_idx], 6'd0};
      flt_rec[`MHN_FLT_TRK]    = fl_idx;
      flt_rec[`MHN_FLT_TRKV]   = 1'b1;
    end
  end
  always @(posedge clk) begin
    if (!rst_n) begin
      flt_v_reg <= 1'b0;
      flt_reg   <= {`MHN_FLT_W{1'b0}};
    end else begin
      flt_v_reg <= ca_refuse | fl_fire;
      flt_reg   <= flt_rec;
    end
  end
  assign trk_flt_valid = flt_v_reg;
  assign trk_flt       = flt_reg;

  // FOLLOW-UP CONDITIONS
  assign wr_settled    = ~(wd_reg | wpend_reg | mwp_reg | snp_reg | pzq_reg | rdq_reg | mro_reg);
  always @(*) begin : comb_6
    integer i6;
    for (i6 = 0; i6 < N; i6 = i6 + 1) begin
      case (fucond_of[i6])
        FU_NOW: fu_ready[i6] = 1'b1;
        FU_POSTED: fu_ready[i6] = wr_settled[i6];
        FU_B: fu_ready[i6] = wr_settled[i6] & bclr_reg[i6];
        default:
        fu_ready[i6] = ~ack_reg[i6] & lkdone_reg[i6] & ~lkpend_reg[i6] & ~lkbusy_reg[i6] &
            wr_settled[i6] & ~dsp_reg[i6] & ~dso_reg[i6];
      endcase
    end
  end

endmodule
