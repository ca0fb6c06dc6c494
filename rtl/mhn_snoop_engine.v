// Snoop engine: SNP output, RSP input, answer checks, merge and snoop timeouts.

`include "mhn_defs.vh"
`include "mhn_se_job.vh"

module mhn_snoop_engine (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire [            `MHN_NID_W-1:0] home_nid,
    input  wire                              sf_init_done,
    input  wire [`MHN_SLOT_N*`MHN_NID_W-1:0] er_node_nid,
    input  wire [           `MHN_SLOT_N-1:0] er_node_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // only caching slots time out here, so only they clear timed_out_reg
    input  wire [           `MHN_SLOT_N-1:0] er_quarantined,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [           `MHN_SLOT_N-1:0] quarantine_view,
    output wire [          `MHN_CSLOT_N-1:0] se_timed_out,
    input  wire [             `MHN_TO_W-1:0] er_to_snp,
    input  wire                              s_rsp_snp_flitv,
    input  wire [            `MHN_RSP_W-1:0] s_rsp_snp_flit,
    output wire                              s_rsp_snp_lcrdv,
    output wire                              m_snp_flitv,
    output wire [            `MHN_SNP_W-1:0] m_snp_flit,
    input  wire                              m_snp_lcrdv,
    input  wire                              trk_snp_valid,
    input  wire [            `MHN_TRK_W-1:0] trk_snp_trk,
    input  wire [         `MHN_SNP_OP_W-1:0] trk_snp_opcode,
    input  wire [          `MHN_CSLOT_N-1:0] trk_snp_targets,
    input  wire [           `MHN_LINE_W-1:0] trk_snp_addr,
    input  wire                              trk_snp_fwd,
    input  wire [            `MHN_NID_W-1:0] trk_snp_fwd_nid,
    input  wire [            `MHN_TXN_W-1:0] trk_snp_fwd_txn,
    input  wire                              trk_snp_ret_to_src,
    input  wire                              trk_snp_dngtsd,
    input  wire                              trk_snp_dndp,
    input  wire [           `MHN_LPID_W-1:0] trk_snp_lpid,
    input  wire                              trk_snp_lpid_valid,
    input  wire [          `MHN_CSLOT_N-1:0] trk_snp_presence,
    input  wire                              trk_snp_owner_valid,
    input  wire [          `MHN_CSLOT_W-1:0] trk_snp_owner,
    input  wire                              trk_snp_stash,
    input  wire [          `MHN_CSLOT_W-1:0] trk_snp_stash_slot,
    input  wire [         `MHN_SNP_OP_W-1:0] trk_snp_stash_opcode,
    input  wire [         `MHN_REQ_OP_W-1:0] trk_snp_req_opcode,
    input  wire [            `MHN_TXN_W-1:0] trk_snp_req_txn,
    output wire                              se_done_valid,
    output wire [            `MHN_TRK_W-1:0] se_done_trk,
    output wire                              se_done_data,
    output wire                              se_done_dirty,
    output wire                              se_done_fwded,
    output wire [             `MHN_ST_W-1:0] se_done_fwd_state,
    output wire                              se_done_pull,
    output wire [            `MHN_TXN_W-1:0] se_done_pull_txn,
    output wire                              se_done_timeout,
    output wire                              se_done_owner_lost,
    output wire                              se_fwd_expiry_valid,
    output wire [            `MHN_TRK_W-1:0] se_fwd_expiry_trk,
    input  wire [            `MHN_TRK_N-1:0] trk_done_hold,
    input  wire                              db_din_head,
    input  wire                              db_din_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // port cycles are kept modulo 2**MHN_TO_W, as the timer keeps them
    input  wire [               `MHN_TO_W:0] db_din_age,
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */  // only the header is read, the data buffer keeps the payload
    input  wire [            `MHN_DAT_W-1:0] db_din_flit,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                              se_din_hold,
    output wire                              se_din_take,
    output wire                              se_din_write,
    output wire                              se_flt_valid,
    output wire [            `MHN_FLT_W-1:0] se_flt,
    output wire                              se_flt2_valid,
    output wire [            `MHN_FLT_W-1:0] se_flt2
);

  localparam integer TRK_W = `MHN_TRK_W;
  localparam integer TXN_W = `MHN_TXN_W;
  localparam integer CS_N = `MHN_CSLOT_N;
  localparam integer CS_W = `MHN_CSLOT_W;
  localparam integer SLOT_N = `MHN_SLOT_N;
  localparam integer SLOT_W = `MHN_SLOT_W;
  localparam integer NID_W = `MHN_NID_W;
  localparam integer OP_W = `MHN_SNP_OP_W;
  localparam integer LINE_W = `MHN_LINE_W;
  localparam integer ST_W = `MHN_ST_W;
  localparam integer SEQ_W = 13;
  localparam integer TIMER_DEPTH = 256;
  localparam integer TIMER_INDEX_W = 8;

  // answer kinds, shared with mhn_se_check
  localparam [2:0] KIND_RESP = 3'd0;
  localparam [2:0] KIND_RESP_FWDED = 3'd1;
  localparam [2:0] KIND_DATA = 3'd2;
  localparam [2:0] KIND_DATA_PTL = 3'd3;
  localparam [2:0] KIND_DATA_FWDED = 3'd4;

  // PENDING QUARANTINE
  // A snoop timeout quarantines its target, but the error unit shows that a
  // few cycles later. Until then the slot is kept in timed_out_reg, which
  // the quarantine view gives to every input from the cycle after the
  // expiry, this engine's own lanes included, so a late answer is logged
  // QUARANTINED and other waits on it end at once. The view also carries
  // the tracker's timeouts.
  reg  [      CS_N-1:0] timed_out_reg;
  wire [      CS_N-1:0] quarantined = quarantine_view[CS_N-1:0] | timed_out_reg;

  // RSP INPUT
  wire                  rin_head_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // TgtID, RespErr, PCrdType and GRP mean nothing in a snoop answer
  wire [`MHN_RSP_W-1:0] rin_flit;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ `MHN_TO_W-1:0] rin_time;
  wire [ `MHN_TO_W-1:0] now;
  wire                  fault_room;
  wire                  rin_hold;
  wire                  rin_show = rin_head_valid && fault_room && !rin_hold;

  mhn_se_rsp_queue u_rsp_queue (
      .clk            (clk),
      .rst_n          (rst_n),
      .sf_init_done   (sf_init_done),
      .s_rsp_snp_flitv(s_rsp_snp_flitv),
      .s_rsp_snp_flit (s_rsp_snp_flit),
      .s_rsp_snp_lcrdv(s_rsp_snp_lcrdv),
      .now            (now),
      .pop            (rin_show),
      .head_valid     (rin_head_valid),
      .head_flit      (rin_flit),
      .head_time      (rin_time)
  );

  // SOURCE LOOKUP
  // The source is also used one-hot, so its quarantine checks and the job
  // table's slot compares and row selects are an AND-OR of the match and
  // skip the encoder and the select by slot.
  wire              rsp_src_hit;
  wire [SLOT_N-1:0] rsp_src_first;
  wire              dat_src_hit;
  wire [SLOT_N-1:0] dat_src_first;
  /* verilator lint_off UNUSEDSIGNAL */  // only the caching slot bits; caching itself is read one-hot
  wire [SLOT_W-1:0] rsp_src_slot;
  wire [SLOT_W-1:0] dat_src_slot;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [ NID_W-1:0] rsp_src = rin_flit[`MHN_RSP_SRC];
  wire [ NID_W-1:0] dat_src = db_din_flit[`MHN_DAT_SRC];

  mhn_se_source u_rsp_source (
      .er_node_nid  (er_node_nid),
      .er_node_valid(er_node_valid),
      .src          (rsp_src),
      .hit          (rsp_src_hit),
      .first        (rsp_src_first),
      .slot         (rsp_src_slot)
  );

  mhn_se_source u_dat_source (
      .er_node_nid  (er_node_nid),
      .er_node_valid(er_node_valid),
      .src          (dat_src),
      .hit          (dat_src_hit),
      .first        (dat_src_first),
      .slot         (dat_src_slot)
  );

  // JOB TABLE PORTS
  wire rsp_active;
  wire rsp_fwd_job;
  wire rsp_sent;
  wire rsp_waiting;
  wire rsp_half;
  wire rsp_is_owner;
  wire rsp_in_presence;
  wire rsp_dndp;
  wire [`MHN_SC_W-1:0] rsp_plain_class;
  wire [`MHN_SC_W-1:0] rsp_stash_class;
  wire rsp_stash_here;
  wire rsp_unique_here;
  wire [LINE_W-1:0] rsp_addr;
  wire dat_active;
  wire dat_fwd_job;
  wire dat_sent;
  wire dat_waiting;
  wire dat_half;
  wire dat_is_owner;
  wire dat_in_presence;
  wire dat_dndp;
  wire dat_accepted;
  wire dat_same_header;
  wire [`MHN_SC_W-1:0] dat_plain_class;
  wire [`MHN_SC_W-1:0] dat_stash_class;
  wire dat_stash_here;
  wire dat_unique_here;
  wire [LINE_W-1:0] dat_addr;
  wire timer_active;
  wire timer_fwd_job;
  wire timer_waiting;
  wire timer_current;
  wire [`MHN_REQ_OP_W-1:0] timer_req_opcode;
  wire [TXN_W-1:0] timer_req_txn;
  wire [LINE_W-1:0] timer_addr;

  // RSP DECODE
  wire [`MHN_RSP_OP_W-1:0] rsp_opcode = rin_flit[`MHN_RSP_OPCODE];
  wire [TXN_W-1:0] rsp_txn = rin_flit[`MHN_RSP_TXN];
  wire [TRK_W-1:0] rsp_trk = rsp_txn[TRK_W-1:0];
  wire [CS_W-1:0] rsp_cslot = rsp_src_slot[CS_W-1:0];
  wire [ST_W-1:0] rsp_fwd_field = rin_flit[`MHN_RSP_FWDSTATE];
  wire rsp_fwded_op = (rsp_opcode == `MHN_RSP_SNP_RESP_FWDED);
  wire rsp_is_snoop = (rsp_opcode == `MHN_RSP_SNP_RESP) || rsp_fwded_op;
  wire rsp_caching = |rsp_src_first[CS_N-1:0];
  wire timer_fire;
  wire [TRK_W-1:0] timer_trk;
  wire [CS_W-1:0] timer_slot;
  wire [TRK_W-1:0] timer_next_trk;
  wire rsp_job = rsp_active && (rsp_txn[TXN_W-1:TRK_W] == {(TXN_W - TRK_W) {1'b0}});
  wire rsp_target = rsp_job && rsp_caching && rsp_sent;
  // A forwarding snoop that was sent stays open when its target is
  // quarantined, because the target may already have sent the requester its
  // data, so its answer is still taken until the snoop times out. Neither
  // lane shows a flit in the cycle a snoop expires (both are held then), so
  // the registered view is enough here.
  wire rsp_kept_open = rsp_target && rsp_waiting && rsp_fwd_job;
  wire rsp_quar = rsp_src_hit && !rsp_kept_open && (|(rsp_src_first & quarantine_view) ||
      |(rsp_src_first[CS_N-1:0] & quarantined));
  // bits 46:45 of a SnpResp are reserved and ignored
  wire rsp_pull_field = !rsp_fwded_op && rsp_fwd_field[0];
  wire rsp_allowed;
  wire rsp_pull_ok;
  wire rsp_pull_bad;

  mhn_se_check u_rsp_check (
      .plain_class(rsp_plain_class),
      .stash_class(rsp_stash_class),
      .stash_here (rsp_stash_here),
      .unique_here(rsp_unique_here),
      .kind       (rsp_fwded_op ? KIND_RESP_FWDED : KIND_RESP),
      .resp       (rin_flit[`MHN_RSP_RESP]),
      .fwd_state  (rsp_fwd_field),
      .pull_bit   (rsp_fwd_field[0]),
      .is_owner   (rsp_is_owner),
      .in_presence(rsp_in_presence),
      .dndp       (rsp_dndp),
      .allowed    (rsp_allowed),
      .pull_ok    (rsp_pull_ok),
      .pull_bad   (rsp_pull_bad)
  );

  // DAT DECODE
  wire [`MHN_DAT_OP_W-1:0] dat_opcode = db_din_flit[`MHN_DAT_OPCODE];
  wire [TXN_W-1:0] dat_txn = db_din_flit[`MHN_DAT_TXN];
  wire [TRK_W-1:0] dat_trk = dat_txn[TRK_W-1:0];
  wire [CS_W-1:0] dat_cslot = dat_src_slot[CS_W-1:0];
  wire dat_beat = db_din_flit[`MHN_DAT_DATAID];
  wire [ST_W-1:0] dat_resp = db_din_flit[`MHN_DAT_RESP];
  wire [ST_W-1:0] dat_fwd_field = db_din_flit[`MHN_DAT_FWDSTATE];
  wire                     dat_is_snoop = (dat_opcode == `MHN_DAT_SNP_RESP_DATA) ||
      (dat_opcode == `MHN_DAT_SNP_RESP_DATA_PTL) || (dat_opcode == `MHN_DAT_SNP_RESP_DATA_FWDED);
  wire [2:0] dat_kind = (dat_opcode == `MHN_DAT_SNP_RESP_DATA_PTL) ? KIND_DATA_PTL :
      (dat_opcode == `MHN_DAT_SNP_RESP_DATA_FWDED) ? KIND_DATA_FWDED : KIND_DATA;
  wire dat_valid = db_din_valid && dat_is_snoop;
  // A caching source is one of the low CS_N slots, so the low bits of the
  // one-hot source stand for dat_caching and dat_cslot.
  wire dat_caching = |dat_src_first[CS_N-1:0];
  wire dat_job = dat_active && (dat_txn[TXN_W-1:TRK_W] == {(TXN_W - TRK_W) {1'b0}});
  wire dat_target = dat_job && dat_caching && dat_sent;
  wire dat_kept_open = dat_target && dat_waiting && dat_fwd_job;
  wire dat_quar = dat_src_hit && !dat_kept_open && (|(dat_src_first & quarantine_view) ||
      |(dat_src_first[CS_N-1:0] & quarantined));
  wire dat_allowed;
  wire dat_pull_bad;
  /* verilator lint_off UNUSEDSIGNAL */  // a data answer never carries an allowed DataPull
  wire dat_pull_ok;
  /* verilator lint_on UNUSEDSIGNAL */

  mhn_se_check u_dat_check (
      .plain_class(dat_plain_class),
      .stash_class(dat_stash_class),
      .stash_here (dat_stash_here),
      .unique_here(dat_unique_here),
      .kind       (dat_kind),
      .resp       (dat_resp),
      .fwd_state  (dat_fwd_field),
      .pull_bit   (dat_fwd_field[0]),
      .is_owner   (dat_is_owner),
      .in_presence(dat_in_presence),
      .dndp       (dat_dndp),
      .allowed    (dat_allowed),
      .pull_ok    (dat_pull_ok),
      .pull_bad   (dat_pull_bad)
  );

  // DAT OUTCOME
  // The first beat is checked against the answer set, the second against the
  // first. A rejected answer still swallows its second beat without a record.
  // Snoop data that belongs to no snoop of ours is left to the data buffer,
  // which logs it as UNEXP_DAT.
  wire dat_unknown = dat_valid && !dat_src_hit;
  wire dat_quar_flit = dat_valid && dat_quar;
  wire dat_live = dat_valid && dat_src_hit && !dat_quar && dat_target;
  wire dat_first = dat_live && !dat_half && dat_waiting;
  wire dat_first_ok = dat_first && dat_allowed;
  wire dat_claim = dat_first && !dat_allowed;
  wire dat_bad_pull = dat_first_ok && dat_pull_bad;
  wire dat_second = dat_live && dat_half;
  wire dat_second_checked = dat_second && dat_accepted && dat_is_owner;
  wire dat_second_ok = dat_second_checked && dat_same_header;
  wire dat_mismatch = dat_second_checked && !dat_same_header;
  wire dat_dup = dat_live && !dat_half && !dat_waiting;
  wire dat_lost = (dat_claim && dat_is_owner) || dat_mismatch;

  assign se_din_take  = dat_valid && (!dat_src_hit || dat_quar || dat_target);
  assign se_din_write = dat_first_ok || dat_second_ok;

  // RSP OUTCOME
  // A DAT answer from the same target in the same cycle wins, and the RSP
  // answer counts as a duplicate.
  wire dat_touch = dat_live && (dat_trk == rsp_trk) && (dat_cslot == rsp_cslot);
  wire rsp_open = rsp_waiting && !rsp_half && !dat_touch;
  // This lane carries snoop answers only. The lane check comes before the
  // source lookup, so a CompAck or an unknown opcode here is WRONG_LANE from
  // any source.
  wire rsp_wrong_lane = rin_show && !rsp_is_snoop;
  wire rsp_unknown = rin_show && rsp_is_snoop && !rsp_src_hit;
  wire rsp_quar_flit = rin_show && rsp_is_snoop && rsp_quar;
  wire rsp_live = rin_show && rsp_is_snoop && rsp_src_hit && !rsp_quar;
  wire rsp_answer = rsp_live && rsp_target && rsp_open;
  wire rsp_accept = rsp_answer && rsp_allowed;
  wire rsp_claim = rsp_answer && !rsp_allowed;
  wire rsp_bad_pull = rsp_accept && rsp_pull_bad;
  wire rsp_dup = rsp_live && rsp_target && !rsp_open;
  wire rsp_stray = rsp_live && !rsp_target;

  // TIMEOUTS
  wire timer_expired;
  wire [`MHN_TO_W-1:0] timer_time;
  wire [`MHN_TO_W-1:0] timer_age;
  wire [SEQ_W-1:0] timer_next_seq;
  wire [CS_W-1:0] timer_next_slot;
  wire [SEQ_W-1:0] timer_next_head_seq;
  wire timer_room;
  wire build_valid;
  wire [TRK_W-1:0] build_trk;
  wire [CS_W-1:0] build_slot;

  // Answers are judged by their port cycle against their own snoop's
  // deadline. Entries expire in send order, so an answer is shown only when
  // it met the oldest entry's deadline, or no entry is left that expired
  // before it arrived. Until then it waits at the head of its queue and the
  // timer entries ahead of it are settled, one a cycle. A snoop of that
  // answer that expired before the answer arrived has then timed out.
  wire [`MHN_TO_W-1:0] rin_wait = rin_time - timer_time;
  wire rin_early = rin_head_valid && (rin_wait <= er_to_snp) && !rin_wait[`MHN_TO_W-1];

  // The DAT input queue is in the data buffer, and db_din_age gives back
  // the port cycle of its head. An expired snoop is settled once the queue
  // is empty or its head arrived after the deadline, since the queue keeps
  // arrival order. A beat that met the deadline completes the answer however
  // long it waits in the queue. The beat's arrival measured from the timer
  // head's send cycle is the head's age less the beat's age.
  wire [`MHN_TO_W-1:0] din_age = timer_age - db_din_age[`MHN_TO_W-1:0];
  wire din_late = db_din_head && (din_age > er_to_snp) && !din_age[`MHN_TO_W-1];
  // Only a snoop answer is held in the expiry cycle. Write data at the head
  // is shown in that cycle and taken, since its node is not yet quarantined.
  wire din_late_answer = din_late && dat_is_snoop;

  // A forwarding snoop to a quarantined target still times out.
  wire timer_due = timer_expired && timer_active && timer_current && timer_waiting &&
      (!quarantined[timer_slot] || timer_fwd_job);
  // An expired entry that is not due leaves at once, even while the RSP head
  // met its deadline, so the entries behind it never wait on a stream of
  // answers and the holds stay short.
  wire timer_settled = !db_din_head || din_late;
  wire timer_pop = timer_expired && (!timer_due || (!rin_early && fault_room && timer_settled));
  assign rin_hold    = timer_expired && !rin_early;
  assign se_din_hold = timer_expired && din_late_answer;
  assign timer_fire  = timer_pop && timer_due;

  mhn_se_timer #(
      .DEPTH  (TIMER_DEPTH),
      .INDEX_W(TIMER_INDEX_W),
      .SEQ_W  (SEQ_W)
  ) u_timer (
      .clk           (clk),
      .rst_n         (rst_n),
      .er_to_snp     (er_to_snp),
      .push          (build_valid),
      .push_trk      (build_trk),
      .push_slot     (build_slot),
      .pop           (timer_pop),
      .head_expired  (timer_expired),
      .head_trk      (timer_trk),
      .head_slot     (timer_slot),
      .next_head_trk (timer_next_trk),
      .next_head_slot(timer_next_slot),
      .next_head_seq (timer_next_head_seq),
      .next_seq      (timer_next_seq),
      .head_time     (timer_time),
      .head_age      (timer_age),
      .now           (now),
      .room          (timer_room)
  );

  wire [CS_N-1:0] expiring = {CS_N{timer_fire}} & ({{(CS_N - 1) {1'b0}}, 1'b1} << timer_slot);

  always @(posedge clk) begin
    if (!rst_n) begin
      timed_out_reg <= {CS_N{1'b0}};
    end else begin
      timed_out_reg <= (timed_out_reg & ~er_quarantined[CS_N-1:0] & er_node_valid[CS_N-1:0]) |
          expiring;
    end
  end

  assign se_timed_out = timed_out_reg;

  // FORWARDING SNOOP EXPIRY
  // The tracker ends the snoop's CompAck phase from this register, a cycle
  // after the expiry cycle. Its completion hold covers the job only from the
  // cycle after that, so the job is held here in that cycle.
  reg             fwd_expiry_valid_reg;
  reg [TRK_W-1:0] fwd_expiry_trk_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      fwd_expiry_valid_reg <= 1'b0;
    end else begin
      fwd_expiry_valid_reg <= timer_fire && timer_fwd_job;
    end
  end
  always @(posedge clk) begin
    fwd_expiry_trk_reg <= timer_trk;
  end
  assign se_fwd_expiry_valid = fwd_expiry_valid_reg;
  assign se_fwd_expiry_trk   = fwd_expiry_trk_reg;
  wire [`MHN_TRK_N-1:0] done_hold = trk_done_hold |
      ({`MHN_TRK_N{fwd_expiry_valid_reg}} & ({{(`MHN_TRK_N - 1) {1'b0}}, 1'b1} << fwd_expiry_trk_reg));

  // JOB TABLE
  wire send_any;
  wire [TRK_W-1:0] send_trk;
  wire [CS_W-1:0] send_slot;
  wire send_go;
  wire [OP_W-1:0] build_opcode;
  wire [LINE_W-1:0] build_addr;
  wire [NID_W-1:0] build_fwd_nid;
  wire [TXN_W-1:0] build_fwd_txn;
  wire build_ret_to_src;
  wire build_dngtsd;
  wire build_dndp;
  wire [`MHN_LPID_W-1:0] build_lpid;
  wire build_lpid_valid;

  mhn_se_jobs #(
      .SEQ_W(SEQ_W)
  ) u_jobs (
      .clk                 (clk),
      .rst_n               (rst_n),
      .quarantined         (quarantined),
      .trk_snp_valid       (trk_snp_valid),
      .trk_snp_trk         (trk_snp_trk),
      .trk_snp_opcode      (trk_snp_opcode),
      .trk_snp_targets     (trk_snp_targets),
      .trk_snp_addr        (trk_snp_addr),
      .trk_snp_fwd         (trk_snp_fwd),
      .trk_snp_fwd_nid     (trk_snp_fwd_nid),
      .trk_snp_fwd_txn     (trk_snp_fwd_txn),
      .trk_snp_ret_to_src  (trk_snp_ret_to_src),
      .trk_snp_dngtsd      (trk_snp_dngtsd),
      .trk_snp_dndp        (trk_snp_dndp),
      .trk_snp_lpid        (trk_snp_lpid),
      .trk_snp_lpid_valid  (trk_snp_lpid_valid),
      .trk_snp_presence    (trk_snp_presence),
      .trk_snp_owner_valid (trk_snp_owner_valid),
      .trk_snp_owner       (trk_snp_owner),
      .trk_snp_stash       (trk_snp_stash),
      .trk_snp_stash_slot  (trk_snp_stash_slot),
      .trk_snp_stash_opcode(trk_snp_stash_opcode),
      .trk_snp_req_opcode  (trk_snp_req_opcode),
      .trk_snp_req_txn     (trk_snp_req_txn),
      .issue_seq           (timer_next_seq),
      .send_any            (send_any),
      .send_trk            (send_trk),
      .send_slot           (send_slot),
      .send_go             (send_go),
      .rsp_trk             (rsp_trk),
      .rsp_slot            (rsp_cslot),
      .rsp_slot_bit        (rsp_src_first[CS_N-1:0]),
      .rsp_answer          (rsp_answer),
      .rsp_accept          (rsp_accept),
      .rsp_fwded           (rsp_fwded_op),
      .rsp_fwd_state       (rsp_fwd_field),
      .rsp_pull            (rsp_pull_ok),
      .rsp_pull_txn        (rin_flit[`MHN_RSP_DBID]),
      .rsp_lost            (rsp_claim && rsp_is_owner),
      .rsp_active          (rsp_active),
      .rsp_fwd_job         (rsp_fwd_job),
      .rsp_sent            (rsp_sent),
      .rsp_waiting         (rsp_waiting),
      .rsp_half            (rsp_half),
      .rsp_is_owner        (rsp_is_owner),
      .rsp_in_presence     (rsp_in_presence),
      .rsp_dndp            (rsp_dndp),
      .rsp_plain_class     (rsp_plain_class),
      .rsp_stash_class     (rsp_stash_class),
      .rsp_stash_here      (rsp_stash_here),
      .rsp_unique_here     (rsp_unique_here),
      .rsp_addr            (rsp_addr),
      .dat_trk             (dat_trk),
      .dat_slot            (dat_cslot),
      .dat_slot_bit        (dat_src_first[CS_N-1:0]),
      .dat_first           (dat_first),
      .dat_first_ok        (dat_first_ok),
      .dat_opcode          (dat_opcode),
      .dat_resp            (dat_resp),
      .dat_fwd_state       (dat_fwd_field),
      .dat_beat            (dat_beat),
      .dat_finish          (dat_second),
      .dat_second_ok       (dat_second_ok),
      .dat_lost            (dat_lost),
      .dat_active          (dat_active),
      .dat_fwd_job         (dat_fwd_job),
      .dat_sent            (dat_sent),
      .dat_waiting         (dat_waiting),
      .dat_half            (dat_half),
      .dat_is_owner        (dat_is_owner),
      .dat_in_presence     (dat_in_presence),
      .dat_dndp            (dat_dndp),
      .dat_accepted        (dat_accepted),
      .dat_same_header     (dat_same_header),
      .dat_plain_class     (dat_plain_class),
      .dat_stash_class     (dat_stash_class),
      .dat_stash_here      (dat_stash_here),
      .dat_unique_here     (dat_unique_here),
      .dat_addr            (dat_addr),
      .timer_trk           (timer_trk),
      .timer_slot          (timer_slot),
      .timer_next_trk      (timer_next_trk),
      .timer_next_slot     (timer_next_slot),
      .timer_next_seq      (timer_next_head_seq),
      .timer_fire          (timer_fire),
      .done_hold           (done_hold),
      .timer_active        (timer_active),
      .timer_fwd_job       (timer_fwd_job),
      .timer_waiting       (timer_waiting),
      .timer_current       (timer_current),
      .timer_req_opcode    (timer_req_opcode),
      .timer_req_txn       (timer_req_txn),
      .timer_addr          (timer_addr),
      .build_slot          (build_slot),
      .build_opcode        (build_opcode),
      .build_addr          (build_addr),
      .build_fwd_nid       (build_fwd_nid),
      .build_fwd_txn       (build_fwd_txn),
      .build_ret_to_src    (build_ret_to_src),
      .build_dngtsd        (build_dngtsd),
      .build_dndp          (build_dndp),
      .build_lpid          (build_lpid),
      .build_lpid_valid    (build_lpid_valid),
      .se_done_valid       (se_done_valid),
      .se_done_trk         (se_done_trk),
      .se_done_data        (se_done_data),
      .se_done_dirty       (se_done_dirty),
      .se_done_fwded       (se_done_fwded),
      .se_done_fwd_state   (se_done_fwd_state),
      .se_done_pull        (se_done_pull),
      .se_done_pull_txn    (se_done_pull_txn),
      .se_done_timeout     (se_done_timeout),
      .se_done_owner_lost  (se_done_owner_lost)
  );

  // SNP OUTPUT
  mhn_se_send u_send (
      .clk             (clk),
      .rst_n           (rst_n),
      .home_nid        (home_nid),
      .er_node_nid     (er_node_nid[CS_N*NID_W-1:0]),
      .quarantined     (quarantined),
      .m_snp_lcrdv     (m_snp_lcrdv),
      .m_snp_flitv     (m_snp_flitv),
      .m_snp_flit      (m_snp_flit),
      .send_any        (send_any),
      .send_trk        (send_trk),
      .send_slot       (send_slot),
      .timer_room      (timer_room),
      .send_go         (send_go),
      .build_valid     (build_valid),
      .build_trk_reg   (build_trk),
      .build_slot_reg  (build_slot),
      .build_opcode    (build_opcode),
      .build_addr      (build_addr),
      .build_fwd_nid   (build_fwd_nid),
      .build_fwd_txn   (build_fwd_txn),
      .build_ret_to_src(build_ret_to_src),
      .build_dngtsd    (build_dngtsd),
      .build_dndp      (build_dndp),
      .build_lpid      (build_lpid),
      .build_lpid_valid(build_lpid_valid)
  );

  // FAULTS
  // One record per flit. A DataPull that is ignored is logged only when the
  // rest of the answer is in its set, and an answer outside its set that
  // also carries a DataPull it may not carry leaves a second record.
  wire dat_claim_pull = dat_claim && dat_pull_bad;
  wire rsp_claim_pull = rsp_claim && rsp_pull_bad;
  wire dat_fault = dat_unknown || dat_quar_flit || dat_dup || dat_claim || dat_mismatch ||
      dat_bad_pull;
  wire rsp_fault = rsp_wrong_lane || rsp_unknown || rsp_quar_flit || rsp_stray || rsp_dup ||
      rsp_claim || rsp_bad_pull;

  mhn_se_faults u_faults (
      .clk             (clk),
      .rst_n           (rst_n),
      .er_node_nid     (er_node_nid[CS_N*NID_W-1:0]),
      .dat_fault       (dat_fault),
      .dat_claim_pull  (dat_claim_pull),
      .dat_unknown     (dat_unknown),
      .dat_quar_flit   (dat_quar_flit),
      .dat_dup         (dat_dup),
      .dat_dirty_claim (dat_claim || dat_mismatch),
      .dat_in_job      (dat_live),
      .dat_src         (dat_src),
      .dat_txn         (dat_txn),
      .dat_opcode      (dat_opcode),
      .dat_addr        (dat_addr),
      .dat_trk         (dat_trk),
      .rsp_fault       (rsp_fault),
      .rsp_claim_pull  (rsp_claim_pull),
      .rsp_wrong_lane  (rsp_wrong_lane),
      .rsp_unknown     (rsp_unknown),
      .rsp_quar_flit   (rsp_quar_flit),
      .rsp_stray_pull  (rsp_stray && rsp_pull_field),
      .rsp_dup         (rsp_dup),
      .rsp_claim       (rsp_claim),
      .rsp_bad_pull    (rsp_bad_pull),
      .rsp_in_job      (rsp_live && rsp_target),
      .rsp_src         (rsp_src),
      .rsp_txn         (rsp_txn),
      .rsp_opcode      (rsp_opcode),
      .rsp_addr        (rsp_addr),
      .rsp_trk         (rsp_trk),
      .timer_fire      (timer_fire),
      .timer_slot      (timer_slot),
      .timer_req_txn   (timer_req_txn),
      .timer_req_opcode(timer_req_opcode),
      .timer_addr      (timer_addr),
      .timer_trk       (timer_trk),
      .fault_room      (fault_room),
      .se_flt_valid    (se_flt_valid),
      .se_flt          (se_flt),
      .se_flt2_valid   (se_flt2_valid),
      .se_flt2         (se_flt2)
  );

endmodule
