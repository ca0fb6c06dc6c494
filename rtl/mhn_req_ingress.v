// Request ingress: REQ queue and link credits, L1 checks, rejections, retries and protocol credits.

`include "mhn_defs.vh"

module mhn_req_ingress (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire [            `MHN_NID_W-1:0] home_nid,
    input  wire [                       2:0] slice_id,
    // REQ in
    input  wire                              s_req_flitv,
    input  wire [            `MHN_REQ_W-1:0] s_req_flit,
    output wire                              s_req_lcrdv,
    input  wire                              sf_init_done,
    // node table and credit timeout
    input  wire [`MHN_SLOT_N*`MHN_NID_W-1:0] er_node_nid,
    input  wire [           `MHN_SLOT_N-1:0] er_node_valid,
    input  wire [           `MHN_SLOT_N-1:0] er_node_trusted,
    input  wire [           `MHN_SLOT_N-1:0] er_quarantined,
    input  wire [           `MHN_SLOT_N-1:0] quarantine_view,
    input  wire [             `MHN_TO_W-1:0] er_to_credit,
    // checked request to the tracker
    output wire                              ing_req_valid,
    output wire [             `MHN_RQ_W-1:0] ing_req,
    output wire [                       1:0] ing_pcrd_reserve,
    output wire                              ing_pcrd_next,
    input  wire                              trk_req_accept,
    input  wire                              trk_req_retry,
    input  wire [              `MHN_TRK_W:0] trk_free_count,
    input  wire                              trk_grant_room,
    input  wire                              trk_pcrd_release,
    input  wire                              trk_owe_valid,
    input  wire [           `MHN_SLOT_W-1:0] trk_owe_slot,
    // Comp NDERR, RetryAck and PCrdGrant to the RSP output arbiter, and each one's send at m_rsp
    output wire                              ing_rsp_valid,
    output wire [            `MHN_RSP_W-1:0] ing_rsp_flit,
    input  wire                              trk_ing_rsp_ready,
    input  wire                              trk_ing_rsp_sent,
    // faults, and slots whose grant expired
    output wire                              ing_flt_valid,
    output wire [            `MHN_FLT_W-1:0] ing_flt,
    output wire [           `MHN_SLOT_N-1:0] ing_timed_out
);

  localparam integer TAIL_N = `MHN_REQ_IN_CRD - 1;  // the L0 register is the queue head
  localparam integer RSPQ_N = 4;  // matches RSPQ_FULL and the two-bit pointers
  localparam integer RSPQ_W = 1 + `MHN_SLOT_W + `MHN_NID_W + `MHN_TXN_W;
  localparam [`MHN_CRD_W-1:0] CRD_SLOTS = `MHN_REQ_IN_CRD;
  localparam [2:0] TAIL_FULL = `MHN_REQ_IN_CRD - 1;
  localparam [1:0] TAIL_LAST = TAIL_FULL[1:0] - 2'd1;
  localparam [2:0] RSPQ_FULL = 3'd4;
  localparam [1:0] KIND_COMP = 2'd0;  // response kinds
  localparam [1:0] KIND_RETRY = 2'd1;
  localparam [1:0] KIND_GRANT = 2'd2;

  // LINK CREDITS
  // Held counts credits granted whose slot has not been freed again, so it covers credits at the
  // sender, flits on the link and flits in the queue.
  reg  [`MHN_CRD_W-1:0] crd_held_reg;
  reg  [`MHN_CRD_W-1:0] crd_held_next;
  reg                   lcrdv_reg;
  wire                  l0_take;

  // A slot freed in this cycle is granted again at once, which keeps the credit loop at four
  // cycles so that four credits sustain one request a cycle.
  wire                  crd_grant = sf_init_done && (crd_held_reg < CRD_SLOTS || l0_take);

  always @(*) begin
    crd_held_next = crd_held_reg;
    if (crd_grant) begin
      crd_held_next = crd_held_next + 1'b1;
    end
    if (l0_take) begin
      crd_held_next = crd_held_next - 1'b1;
    end
  end

  assign s_req_lcrdv = lcrdv_reg && rst_n;

  // REQ QUEUE TAIL
  reg  [`MHN_REQ_W-1:0] tail_mem_reg                                        [0:TAIL_N-1];
  reg  [           1:0] tail_wr_reg;
  reg  [           1:0] tail_rd_reg;
  reg  [           2:0] tail_count_reg;
  reg  [           2:0] tail_count_next;

  // L0 REGISTER
  reg                   l0_valid_reg;
  reg  [`MHN_REQ_W-1:0] l0_flit_reg;
  wire                  l0_load = !l0_valid_reg || l0_take;
  wire                  tail_empty = tail_count_reg == 3'd0;
  wire                  tail_pop = l0_load && !tail_empty;
  wire                  tail_push = s_req_flitv && !(l0_load && tail_empty);
  wire                  bypass = s_req_flitv && l0_load && tail_empty;

  always @(*) begin
    tail_count_next = tail_count_reg;
    if (tail_push && tail_count_reg != TAIL_FULL) begin
      tail_count_next = tail_count_next + 3'd1;
    end
    if (tail_pop) begin
      tail_count_next = tail_count_next - 3'd1;
    end
  end

  // GRANTED CREDIT MATCH
  wire                   qry_hit;
  wire                   qry_idx;
  wire                   fresh_has_credit;

  // L1 DECODE AND CHECKS
  wire                   dec_src_known;
  wire [`MHN_SLOT_W-1:0] dec_src_slot;
  wire                   dec_fail;
  wire [  `MHN_FC_W-1:0] dec_fail_class;
  wire                   dec_credit_wanted;
  wire [  `MHN_RQ_W-1:0] dec_rec;

  mhn_req_decode u_decode (
      .flit           (l0_flit_reg),
      .home_nid       (home_nid),
      .slice_id       (slice_id),
      .er_node_nid    (er_node_nid),
      .er_node_valid  (er_node_valid),
      .er_node_trusted(er_node_trusted),
      .er_quarantined (quarantine_view),
      .src_known      (dec_src_known),
      .src_slot       (dec_src_slot),
      .fail           (dec_fail),
      .fail_class     (dec_fail_class),
      .credit_wanted  (dec_credit_wanted),
      .credited       (fresh_has_credit),
      .rec            (dec_rec)
  );

  assign fresh_has_credit = dec_credit_wanted && dec_src_known && qry_hit;
  wire                  fresh_fail = dec_fail || (dec_credit_wanted && !fresh_has_credit);
  wire [ `MHN_FC_W-1:0] fresh_class = dec_fail ? dec_fail_class : `MHN_FC_NO_CREDIT;

  // L1 HOLD
  // The verdict and record of a request that stays in L0 are frozen, so ing_req holds still while
  // the node table, the quarantine vector or the grant slots change under it.
  reg                   hold_valid_reg;
  reg  [ `MHN_RQ_W-1:0] hold_rec_reg;
  reg                   hold_fail_reg;
  reg  [ `MHN_FC_W-1:0] hold_class_reg;
  reg                   hold_has_credit_reg;
  reg                   hold_credit_idx_reg;

  wire [ `MHN_RQ_W-1:0] fresh_rec = dec_rec;
  wire [ `MHN_RQ_W-1:0] l1_rec = hold_valid_reg ? hold_rec_reg : fresh_rec;
  wire                  l1_fail = hold_valid_reg ? hold_fail_reg : fresh_fail;
  wire [ `MHN_FC_W-1:0] l1_class = hold_valid_reg ? hold_class_reg : fresh_class;
  wire                  l1_has_credit = hold_valid_reg ? hold_has_credit_reg : fresh_has_credit;
  wire                  l1_credit_idx = hold_valid_reg ? hold_credit_idx_reg : qry_idx;

  // L1 OUTCOME
  // A rejection yields its fault port slot to a reclaimed grant, which is rare and never back to back.
  reg  [           2:0] rspq_count_reg;
  wire                  rspq_space = rspq_count_reg != RSPQ_FULL;
  wire                  expired_valid;
  wire [`MHN_NID_W-1:0] expired_nid;
  wire                  reject_go = l0_valid_reg && l1_fail && rspq_space && !expired_valid;
  wire                  accepted = ing_req_valid && trk_req_accept;
  wire                  retried = ing_req_valid && trk_req_retry && !trk_req_accept;

  assign ing_req_valid = l0_valid_reg && !l1_fail && rspq_space;
  assign ing_req       = l1_rec;
  assign l0_take       = reject_go || accepted || retried;

  // PROTOCOL CREDITS
  wire                   grant_valid;
  wire [ `MHN_NID_W-1:0] grant_nid;
  wire                   grant_issue;
  wire                   out_take;
  reg                    out_valid_reg;
  reg  [ `MHN_RSP_W-1:0] out_flit_reg;
  reg  [            1:0] out_kind_reg;
  reg  [`MHN_SLOT_W-1:0] out_slot_reg;

  mhn_req_credit u_credit (
      .clk             (clk),
      .rst_n           (rst_n),
      .er_node_nid     (er_node_nid),
      .er_node_valid   (er_node_valid),
      .er_quarantined  (er_quarantined),
      .quarantine_view (quarantine_view),
      .er_to_credit    (er_to_credit),
      .trk_free_count  (trk_free_count),
      .trk_grant_room  (trk_grant_room),
      .trk_pcrd_release(trk_pcrd_release),
      .arrive_valid    (s_req_flitv && !s_req_flit[`MHN_REQ_ALLOWRETRY]),
      .arrive_nid      (s_req_flit[`MHN_REQ_SRC]),
      .qry_slot        (dec_src_slot),
      .qry_hit         (qry_hit),
      .qry_idx         (qry_idx),
      .hold_valid      (l0_valid_reg && l1_has_credit),
      .hold_idx        (l1_credit_idx),
      .use_valid       (l0_take && l1_has_credit),
      .use_idx         (l1_credit_idx),
      .use_arrived     (accepted),
      .owe_valid       (out_take && out_kind_reg == KIND_RETRY),
      .owe_slot        (out_slot_reg),
      .trk_owe_valid   (trk_owe_valid),
      .trk_owe_slot    (trk_owe_slot),
      .grant_valid     (grant_valid),
      .grant_nid       (grant_nid),
      .grant_issue     (grant_issue),
      .grant_taken     (out_take && out_kind_reg == KIND_GRANT),
      .rsp_taken       (out_take),
      .rsp_at_port     (trk_ing_rsp_sent),
      .expired_valid   (expired_valid),
      .expired_nid     (expired_nid),
      .expired_take    (expired_valid),
      .timed_out       (ing_timed_out),
      .pcrd_reserve    (ing_pcrd_reserve),
      .pcrd_next       (ing_pcrd_next)
  );

  // RESPONSE QUEUE
  reg [RSPQ_W-1:0] rspq_mem_reg[0:RSPQ_N-1];
  reg [1:0] rspq_wr_reg;
  reg [1:0] rspq_rd_reg;
  reg [2:0] rspq_count_next;
  wire rspq_push = reject_go || retried;
  wire [RSPQ_W-1:0] rspq_in = {
    retried, l1_rec[`MHN_RQ_SRCSLOT], l1_rec[`MHN_RQ_SRCNID], l1_rec[`MHN_RQ_TXN]
  };
  wire [RSPQ_W-1:0] rspq_head = rspq_mem_reg[rspq_rd_reg];
  wire rspq_head_retry = rspq_head[RSPQ_W-1];
  wire [`MHN_SLOT_W-1:0] rspq_head_slot = rspq_head[RSPQ_W-2-:`MHN_SLOT_W];
  wire [`MHN_NID_W-1:0] rspq_head_tgt = rspq_head[`MHN_TXN_W+:`MHN_NID_W];
  wire [`MHN_TXN_W-1:0] rspq_head_txn = rspq_head[`MHN_TXN_W-1:0];

  // RSP OUTPUT REGISTER
  // Grants and queued responses alternate when both wait, so a stream of rejections cannot hold
  // back a PCrdGrant.
  reg prefer_grant_reg;
  reg prefer_grant_next;
  wire rspq_has = rspq_count_reg != 3'd0;
  wire out_free = !out_valid_reg || trk_ing_rsp_ready;
  wire pick_grant = grant_valid && (!rspq_has || prefer_grant_reg);
  wire rspq_pop = out_free && rspq_has && !pick_grant;
  reg [`MHN_RSP_W-1:0] out_flit_next;

  assign grant_issue = out_free && pick_grant;
  assign out_take    = out_valid_reg && trk_ing_rsp_ready;

  always @(*) begin
    rspq_count_next = rspq_count_reg;
    if (rspq_push) begin
      rspq_count_next = rspq_count_next + 3'd1;
    end
    if (rspq_pop) begin
      rspq_count_next = rspq_count_next - 3'd1;
    end

    prefer_grant_next = prefer_grant_reg;
    if (grant_issue) begin
      prefer_grant_next = 1'b0;
    end else if (rspq_pop && grant_valid) begin
      prefer_grant_next = 1'b1;
    end

    out_flit_next                    = {`MHN_RSP_W{1'b0}};
    out_flit_next[`MHN_RSP_SRC]      = home_nid;
    out_flit_next[`MHN_RSP_PCRDTYPE] = 4'd0;
    if (pick_grant) begin
      out_flit_next[`MHN_RSP_TGT]    = grant_nid;
      out_flit_next[`MHN_RSP_OPCODE] = `MHN_RSP_PCRD_GRANT;
    end else begin
      out_flit_next[`MHN_RSP_TGT] = rspq_head_tgt;
      out_flit_next[`MHN_RSP_TXN] = rspq_head_txn;
      if (rspq_head_retry) begin
        out_flit_next[`MHN_RSP_OPCODE] = `MHN_RSP_RETRY_ACK;
      end else begin
        out_flit_next[`MHN_RSP_OPCODE]  = `MHN_RSP_COMP;
        out_flit_next[`MHN_RSP_RESPERR] = `MHN_ERR_NDERR;
        out_flit_next[`MHN_RSP_RESP]    = `MHN_ST_I;
      end
    end
  end

  assign ing_rsp_valid = out_valid_reg;
  assign ing_rsp_flit  = out_flit_reg;

  // FAULT RECORD
  reg                  flt_valid_reg;
  reg [`MHN_FLT_W-1:0] flt_reg;
  reg [`MHN_FLT_W-1:0] flt_next;

  always @(*) begin
    flt_next = {`MHN_FLT_W{1'b0}};
    if (expired_valid) begin
      flt_next[`MHN_FLT_CLASS] = `MHN_FC_CREDIT_UNUSED;
      flt_next[`MHN_FLT_NID]   = expired_nid;
    end else begin
      flt_next[`MHN_FLT_CLASS]  = l1_class;
      flt_next[`MHN_FLT_NID]    = l1_rec[`MHN_RQ_SRCNID];
      flt_next[`MHN_FLT_TXN]    = l1_rec[`MHN_RQ_TXN];
      flt_next[`MHN_FLT_OPCODE] = l1_rec[`MHN_RQ_OPCODE];
      flt_next[`MHN_FLT_ADDR]   = l1_rec[`MHN_RQ_ADDR];
    end
  end

  assign ing_flt_valid = flt_valid_reg;
  assign ing_flt       = flt_reg;

  // CONTROL REGISTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      crd_held_reg     <= {`MHN_CRD_W{1'b0}};
      lcrdv_reg        <= 1'b0;
      tail_wr_reg      <= 2'd0;
      tail_rd_reg      <= 2'd0;
      tail_count_reg   <= 3'd0;
      l0_valid_reg     <= 1'b0;
      hold_valid_reg   <= 1'b0;
      rspq_wr_reg      <= 2'd0;
      rspq_rd_reg      <= 2'd0;
      rspq_count_reg   <= 3'd0;
      out_valid_reg    <= 1'b0;
      out_kind_reg     <= KIND_COMP;
      out_slot_reg     <= {`MHN_SLOT_W{1'b0}};
      prefer_grant_reg <= 1'b0;
      flt_valid_reg    <= 1'b0;
    end else begin
      crd_held_reg   <= crd_held_next;
      lcrdv_reg      <= crd_grant;
      tail_count_reg <= tail_count_next;
      if (tail_push) begin
        tail_wr_reg <= (tail_wr_reg == TAIL_LAST) ? 2'd0 : tail_wr_reg + 2'd1;
      end
      if (tail_pop) begin
        tail_rd_reg <= (tail_rd_reg == TAIL_LAST) ? 2'd0 : tail_rd_reg + 2'd1;
      end
      if (l0_load) begin
        l0_valid_reg <= !tail_empty || s_req_flitv;
      end
      hold_valid_reg <= l0_valid_reg && !l0_take;
      rspq_count_reg <= rspq_count_next;
      if (rspq_push) begin
        rspq_wr_reg <= rspq_wr_reg + 2'd1;
      end
      if (rspq_pop) begin
        rspq_rd_reg <= rspq_rd_reg + 2'd1;
      end
      if (out_free) begin
        out_valid_reg <= pick_grant || rspq_has;
        out_kind_reg  <= pick_grant ? KIND_GRANT : (rspq_head_retry ? KIND_RETRY : KIND_COMP);
        out_slot_reg  <= rspq_head_slot;
      end
      prefer_grant_reg <= prefer_grant_next;
      flt_valid_reg    <= expired_valid || reject_go;
    end
  end

  // DATA REGISTERS
  always @(posedge clk) begin
    if (tail_push) begin
      tail_mem_reg[tail_wr_reg] <= s_req_flit;
    end
    if (tail_pop) begin
      l0_flit_reg <= tail_mem_reg[tail_rd_reg];
    end else if (bypass) begin
      l0_flit_reg <= s_req_flit;
    end
    hold_rec_reg        <= l1_rec;
    hold_fail_reg       <= l1_fail;
    hold_class_reg      <= l1_class;
    hold_has_credit_reg <= l1_has_credit;
    hold_credit_idx_reg <= l1_credit_idx;
    if (rspq_push) begin
      rspq_mem_reg[rspq_wr_reg] <= rspq_in;
    end
    if (out_free) begin
      out_flit_reg <= out_flit_next;
    end
    flt_reg <= flt_next;
  end

endmodule
