// Transaction tracker: 128 entries, address CAM, hazard chain, schedulers and timers.

`include "mhn_defs.vh"

module mhn_tracker (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire [            `MHN_NID_W-1:0] home_nid,
    input  wire [`MHN_SLOT_N*`MHN_NID_W-1:0] er_node_nid,
    input  wire [           `MHN_SLOT_N-1:0] er_node_valid,
    input  wire [           `MHN_SLOT_N-1:0] er_node_trusted,
    input  wire [           `MHN_SLOT_N-1:0] er_quarantined,
    input  wire [             `MHN_TO_W-1:0] er_to_wdata,
    input  wire [             `MHN_TO_W-1:0] er_to_compack,
    input  wire [             `MHN_TO_W-1:0] er_to_pull,
    // ingress
    input  wire                              ing_req_valid,
    input  wire [             `MHN_RQ_W-1:0] ing_req,
    input  wire [                       1:0] ing_pcrd_reserve,
    output wire                              trk_req_accept,
    output wire                              trk_req_retry,
    output wire [              `MHN_TRK_W:0] trk_free_count,
    output wire                              trk_pcrd_head,
    input  wire                              ing_rsp_valid,
    input  wire [            `MHN_RSP_W-1:0] ing_rsp_flit,
    output wire                              trk_ing_rsp_ready,
    // lookup pipeline
    input  wire                              sf_init_done,
    output wire                              trk_lk_valid,
    input  wire                              sf_lk_ready,
    output wire [            `MHN_TRK_W-1:0] trk_lk_trk,
    output wire [           `MHN_LINE_W-1:0] trk_lk_addr,
    input  wire [         `MHN_SF_SET_W-1:0] sf_pin_set,
    output wire [          `MHN_SF_WAYS-1:0] trk_pin_ways,
    input  wire                              sf_res_valid,
    input  wire [            `MHN_TRK_W-1:0] sf_res_trk,
    input  wire [           `MHN_LINE_W-1:0] sf_res_addr,
    input  wire                              sf_res_hit,
    input  wire [         `MHN_SF_WAY_W-1:0] sf_res_way,
    input  wire [          `MHN_CSLOT_N-1:0] sf_res_presence,
    input  wire                              sf_res_owner_valid,
    input  wire [          `MHN_CSLOT_W-1:0] sf_res_owner,
    input  wire                              sf_res_owner_quar,
    input  wire                              sf_res_alloc_ok,
    input  wire                              sf_res_victim_valid,
    input  wire [           `MHN_LINE_W-1:0] sf_res_victim_addr,
    input  wire [          `MHN_CSLOT_N-1:0] sf_res_victim_presence,
    input  wire                              sf_res_victim_owner_valid,
    input  wire [          `MHN_CSLOT_W-1:0] sf_res_victim_owner,
    output wire                              trk_upd_valid,
    output wire                              trk_upd_line_valid,
    output wire [          `MHN_CSLOT_N-1:0] trk_upd_presence,
    output wire                              trk_upd_owner_valid,
    output wire [          `MHN_CSLOT_W-1:0] trk_upd_owner,
    input  wire                              sf_pz_valid,
    input  wire [           `MHN_LINE_W-1:0] sf_pz_addr,
    output wire                              trk_pz_ready,
    // snoop jobs
    output wire                              trk_snp_valid,
    output wire [            `MHN_TRK_W-1:0] trk_snp_trk,
    output wire [         `MHN_SNP_OP_W-1:0] trk_snp_opcode,
    output wire [          `MHN_CSLOT_N-1:0] trk_snp_targets,
    output wire [           `MHN_LINE_W-1:0] trk_snp_addr,
    output wire                              trk_snp_fwd,
    output wire [            `MHN_NID_W-1:0] trk_snp_fwd_nid,
    output wire [            `MHN_TXN_W-1:0] trk_snp_fwd_txn,
    output wire                              trk_snp_ret_to_src,
    output wire                              trk_snp_dngtsd,
    output wire                              trk_snp_dndp,
    output wire [           `MHN_LPID_W-1:0] trk_snp_lpid,
    output wire                              trk_snp_lpid_valid,
    output wire [          `MHN_CSLOT_N-1:0] trk_snp_presence,
    output wire                              trk_snp_owner_valid,
    output wire [          `MHN_CSLOT_W-1:0] trk_snp_owner,
    input  wire                              se_done_valid,
    input  wire [            `MHN_TRK_W-1:0] se_done_trk,
    input  wire                              se_done_data,
    input  wire                              se_done_dirty,
    input  wire                              se_done_fwded,
    input  wire [             `MHN_ST_W-1:0] se_done_fwd_state,
    input  wire                              se_done_pull,
    input  wire                              se_done_timeout,
    input  wire                              se_done_owner_lost,
    input  wire                              se_rin_valid,
    input  wire [            `MHN_RSP_W-1:0] se_rin_flit,
    output wire                              trk_rin_take,
    // data buffer
    input  wire                              db_din_valid,
    input  wire [            `MHN_DAT_W-1:0] db_din_flit,
    output wire                              trk_din_take,
    output wire                              trk_din_to_alu,
    output wire                              trk_alloc_valid,
    output wire [            `MHN_TRK_W-1:0] trk_alloc_trk,
    output wire                              trk_ds_valid,
    output wire [            `MHN_TRK_W-1:0] trk_ds_trk,
    output wire [            `MHN_TRK_W-1:0] trk_ds_line,
    output wire [                       1:0] trk_ds_beats,
    output wire [            `MHN_NID_W-1:0] trk_ds_tgt,
    output wire [            `MHN_TXN_W-1:0] trk_ds_txn,
    output wire [         `MHN_DAT_OP_W-1:0] trk_ds_opcode,
    output wire [             `MHN_ST_W-1:0] trk_ds_resp,
    output wire [                       1:0] trk_ds_resp_err,
    input  wire                              db_ds_done_valid,
    input  wire [            `MHN_TRK_W-1:0] db_ds_done_trk,
    // memory interface
    output wire                              trk_mr_valid,
    output wire [            `MHN_TRK_W-1:0] trk_mr_trk,
    output wire [           `MHN_LINE_W-1:0] trk_mr_addr,
    output wire                              trk_mr_ct,
    output wire [            `MHN_NID_W-1:0] trk_mr_tgt,
    output wire [            `MHN_TXN_W-1:0] trk_mr_txn,
    output wire [             `MHN_ST_W-1:0] trk_mr_resp,
    input  wire                              mi_mr_done_valid,
    input  wire [            `MHN_TRK_W-1:0] mi_mr_done_trk,
    input  wire [                       1:0] mi_mr_done_err,
    input  wire [                       1:0] mi_mr_done_sent,
    output wire                              trk_mw_valid,
    output wire [            `MHN_TRK_W-1:0] trk_mw_trk,
    output wire [           `MHN_LINE_W-1:0] trk_mw_addr,
    output wire                              trk_mw_poison_all,
    output wire                              trk_mw_owes_resp,
    input  wire                              mi_mw_done_valid,
    input  wire [            `MHN_TRK_W-1:0] mi_mw_done_trk,
    input  wire [                       1:0] mi_mw_done_err,
    input  wire                              mi_mw_done_cancelled,
    // atomics
    input  wire                              at_slot_avail,
    output wire                              trk_at_alloc_valid,
    output wire [            `MHN_TRK_W-1:0] trk_at_alloc_trk,
    output wire [         `MHN_REQ_OP_W-1:0] trk_at_opcode,
    output wire [                       5:0] trk_at_offset,
    output wire [                       2:0] trk_at_size,
    output wire                              trk_at_exec_valid,
    output wire [            `MHN_TRK_W-1:0] trk_at_exec_trk,
    input  wire                              at_done_valid,
    input  wire [            `MHN_TRK_W-1:0] at_done_trk,
    input  wire                              at_done_poison,
    // protocol engine
    output wire                              trk_pe_valid,
    output wire [            `MHN_TRK_W-1:0] trk_pe_trk,
    output wire [         `MHN_REQ_OP_W-1:0] trk_pe_opcode,
    output wire [           `MHN_SLOT_W-1:0] trk_pe_slot,
    output wire                              trk_pe_trusted,
    output wire                              trk_pe_bi_free,
    output wire                              trk_pe_bi_valid,
    output wire [            `MHN_TRK_W-1:0] trk_pe_bi_trk,
    input  wire                              pe_redo,
    input  wire                              pe_upd_valid,
    input  wire                              pe_upd_line_valid,
    input  wire [          `MHN_CSLOT_N-1:0] pe_upd_presence,
    input  wire                              pe_upd_owner_valid,
    input  wire [          `MHN_CSLOT_W-1:0] pe_upd_owner,
    input  wire                              pe_bi_valid,
    input  wire                              pe_snp_valid,
    input  wire [         `MHN_SNP_OP_W-1:0] pe_snp_opcode,
    input  wire [          `MHN_CSLOT_N-1:0] pe_snp_targets,
    input  wire                              pe_snp_fwd,
    input  wire                              pe_wd_valid,
    input  wire [                       1:0] pe_wd_mode,
    input  wire                              pe_r_owner,
    input  wire                              pe_rsp_valid,
    input  wire [         `MHN_RSP_OP_W-1:0] pe_rsp_opcode,
    input  wire [             `MHN_ST_W-1:0] pe_rsp_resp,
    input  wire                              pe_l4_valid,
    input  wire                              pe_l4_ds,
    input  wire                              pe_l4_rd,
    input  wire                              pe_l4_mw,
    input  wire                              pe_l4_pz,
    input  wire [             `MHN_ST_W-1:0] pe_l4_grant,
    input  wire                              pe_l4_rsp_valid,
    input  wire [         `MHN_RSP_OP_W-1:0] pe_l4_rsp_opcode,
    input  wire [             `MHN_ST_W-1:0] pe_l4_rsp_resp,
    input  wire                              pe_l4_fu_valid,
    input  wire [         `MHN_RSP_OP_W-1:0] pe_l4_fu_opcode,
    input  wire [                       1:0] pe_l4_fu_cond,
    input  wire                              pe_cmp_valid,
    input  wire [            `MHN_TRK_W-1:0] pe_cmp_trk,
    input  wire                              pe_cmp_ds,
    input  wire                              pe_cmp_rd,
    input  wire                              pe_cmp_mw,
    input  wire                              pe_cmp_pz,
    input  wire [             `MHN_ST_W-1:0] pe_cmp_grant,
    input  wire                              pe_cmp_rsp_valid,
    input  wire [         `MHN_RSP_OP_W-1:0] pe_cmp_rsp_opcode,
    input  wire [             `MHN_ST_W-1:0] pe_cmp_rsp_resp,
    input  wire                              pe_cmp_fu_valid,
    input  wire [         `MHN_RSP_OP_W-1:0] pe_cmp_fu_opcode,
    input  wire [                       1:0] pe_cmp_fu_cond,
    // stash unit
    output wire                              trk_st_valid,
    output wire [            `MHN_TRK_W-1:0] trk_st_trk,
    output wire [         `MHN_REQ_OP_W-1:0] trk_st_opcode,
    output wire                              trk_st_ok,
    output wire [          `MHN_CSLOT_W-1:0] trk_st_slot,
    input  wire                              st_rsp_valid,
    input  wire                              st_snp_valid,
    input  wire [         `MHN_SNP_OP_W-1:0] st_snp_opcode,
    input  wire [          `MHN_CSLOT_N-1:0] st_snp_targets,
    input  wire                              st_fu_valid,
    input  wire                              st_cmp_valid,
    input  wire [            `MHN_TRK_W-1:0] st_cmp_trk,
    input  wire                              st_cmp_pull,
    input  wire [         `MHN_REQ_OP_W-1:0] st_cmp_pull_opcode,
    input  wire                              st_cmp_fu_valid,
    input  wire [                       1:0] st_cmp_fu_cond,
    // RSP out
    output wire                              m_rsp_flitv,
    output wire [            `MHN_RSP_W-1:0] m_rsp_flit,
    input  wire                              m_rsp_lcrdv,
    // faults
    output wire                              trk_flt_valid,
    output wire [            `MHN_FLT_W-1:0] trk_flt
);

  localparam integer N = `MHN_TRK_N;
  localparam integer TW = `MHN_TRK_W;
  localparam integer LW = `MHN_LINE_W;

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

  // ENTRY RECORD
  reg [LW-1:0] addr_reg[0:N-1];
  reg [LW-1:0] addr_next[0:N-1];
  reg [`MHN_REQ_OP_W-1:0] op_reg[0:N-1];
  reg [`MHN_REQ_OP_W-1:0] op_next[0:N-1];
  reg [`MHN_NID_W-1:0] nid_reg[0:N-1];
  reg [`MHN_NID_W-1:0] nid_next[0:N-1];
  reg [`MHN_TXN_W-1:0] txn_reg[0:N-1];
  reg [`MHN_TXN_W-1:0] txn_next[0:N-1];
  reg [`MHN_SLOT_W-1:0] slot_reg[0:N-1];
  reg [`MHN_SLOT_W-1:0] slot_next[0:N-1];
  reg [`MHN_CSLOT_W-1:0] stslot_reg[0:N-1];
  reg [`MHN_CSLOT_W-1:0] stslot_next[0:N-1];
  reg [`MHN_NID_W-1:0] stnid_reg[0:N-1];
  reg [`MHN_NID_W-1:0] stnid_next[0:N-1];
  reg [`MHN_LPID_W-1:0] lpid_reg[0:N-1];
  reg [`MHN_LPID_W-1:0] lpid_next[0:N-1];
  reg [`MHN_GRP_W-1:0] grp_reg[0:N-1];
  reg [`MHN_GRP_W-1:0] grp_next[0:N-1];
  reg [`MHN_REQ_OP_W-1:0] pullop_reg[0:N-1];
  reg [`MHN_REQ_OP_W-1:0] pullop_next[0:N-1];
  reg [N-1:0] expack_reg;
  reg [N-1:0] expack_next;
  reg [N-1:0] credited_reg;
  reg [N-1:0] credited_next;
  reg [N-1:0] trusted_reg;
  reg [N-1:0] trusted_next;
  reg [N-1:0] stok_reg;
  reg [N-1:0] stok_next;
  reg [N-1:0] lpidv_reg;
  reg [N-1:0] lpidv_next;

  // CHAIN AND LOOKUP STATE
  reg [N-1:0] valid_reg;  // entry in use (active or posted)
  reg [N-1:0] valid_next;
  reg [N-1:0] active_reg;  // member of its line's chain
  reg [N-1:0] active_next;
  reg [N-1:0] head_reg;
  reg [N-1:0] head_next;
  reg [N-1:0] nextv_reg;
  reg [N-1:0] nextv_next;
  reg [TW-1:0] next_reg[0:N-1];
  reg [TW-1:0] next_next[0:N-1];
  reg [2:0] seq_reg[0:N-1];  // position in chain, modulo 8
  reg [2:0] seq_next[0:N-1];
  reg [N-1:0] lkpend_reg;
  reg [N-1:0] lkpend_next;
  reg [N-1:0] lkbusy_reg;
  reg [N-1:0] lkbusy_next;
  reg [N-1:0] lkdone_reg;
  reg [N-1:0] lkdone_next;
  reg [N-1:0] wayv_reg;
  reg [N-1:0] wayv_next;
  reg [`MHN_SF_WAY_W-1:0] way_reg[0:N-1];
  reg [`MHN_SF_WAY_W-1:0] way_next[0:N-1];
  reg [N-1:0] bi_reg;
  reg [N-1:0] bi_next;
  reg [`MHN_CSLOT_N-1:0] bpres_reg[0:N-1];
  reg [`MHN_CSLOT_N-1:0] bpres_next[0:N-1];
  reg [N-1:0] bownv_reg;
  reg [N-1:0] bownv_next;
  reg [`MHN_CSLOT_W-1:0] bown_reg[0:N-1];
  reg [`MHN_CSLOT_W-1:0] bown_next[0:N-1];
  reg [N-1:0] pull_reg;
  reg [N-1:0] pull_next;
  reg [N-1:0] pcrdp_reg;  // credited entry became head, not yet reported
  reg [N-1:0] pcrdp_next;

  // WAITS AND ACTIONS
  reg [N-1:0] ack_reg;  // CompAck expected
  reg [N-1:0] ack_next;
  reg [N-1:0] ackgot_reg;
  reg [N-1:0] ackgot_next;
  reg [N-1:0] snp_reg;  // snoop job outstanding
  reg [N-1:0] snp_next;
  reg [N-1:0] bisnp_reg;  // back-invalidation job not yet issued
  reg [N-1:0] bisnp_next;
  reg [N-1:0] allocp_reg;  // buffer line clear not yet issued
  reg [N-1:0] allocp_next;
  reg [N-1:0] wd_reg;  // write data expected
  reg [N-1:0] wd_next;
  reg [1:0] wbeat_reg[0:N-1];
  reg [1:0] wbeat_next[0:N-1];
  reg [1:0] wmode_reg[0:N-1];
  reg [1:0] wmode_next[0:N-1];
  reg [N-1:0] rowner_reg;
  reg [N-1:0] rowner_next;
  reg [N-1:0] wpend_reg;  // write waits for the snoop outcome
  reg [N-1:0] wpend_next;
  reg [N-1:0] rdq_reg;  // memory read for the data target queued
  reg [N-1:0] rdq_next;
  reg [N-1:0] pzq_reg;  // poison rewrite queued (read, then write all poisoned)
  reg [N-1:0] pzq_next;
  reg [N-1:0] mro_reg;  // memory read outstanding
  reg [N-1:0] mro_next;
  reg [N-1:0] mrpz_reg;  // outstanding read belongs to the poison rewrite
  reg [N-1:0] mrpz_next;
  reg [N-1:0] dsp_reg;  // data send queued
  reg [N-1:0] dsp_next;
  reg [1:0] dsbeats_reg[0:N-1];
  reg [1:0] dsbeats_next[0:N-1];
  reg [N-1:0] dso_reg;  // data send outstanding
  reg [N-1:0] dso_next;
  reg [N-1:0] mwp_reg;  // memory write queued
  reg [N-1:0] mwp_next;
  reg [N-1:0] mwpz_reg;
  reg [N-1:0] mwpz_next;
  reg [N-1:0] mwo_reg;  // memory write outstanding until B
  reg [N-1:0] mwo_next;
  reg [`MHN_ST_W-1:0] grant_reg[0:N-1];
  reg [`MHN_ST_W-1:0] grant_next[0:N-1];
  reg [1:0] err_reg[0:N-1];
  reg [1:0] err_next[0:N-1];
  reg [N-1:0] rsp_reg;  // response queued
  reg [N-1:0] rsp_next;
  reg [`MHN_RSP_OP_W-1:0] rspop_reg[0:N-1];
  reg [`MHN_RSP_OP_W-1:0] rspop_next[0:N-1];
  reg [`MHN_ST_W-1:0] rspres_reg[0:N-1];
  reg [`MHN_ST_W-1:0] rspres_next[0:N-1];
  reg [N-1:0] fu_reg;  // follow-up response waiting for its condition
  reg [N-1:0] fu_next;
  reg [`MHN_RSP_OP_W-1:0] fuop_reg[0:N-1];
  reg [`MHN_RSP_OP_W-1:0] fuop_next[0:N-1];
  reg [1:0] fucond_reg[0:N-1];
  reg [1:0] fucond_next[0:N-1];
  reg [N-1:0] bclr_reg;  // no posted write to the line is left
  reg [N-1:0] bclr_next;
  reg [`MHN_TO_W-1:0] tmr_reg[0:N-1];
  reg [`MHN_TO_W-1:0] tmr_next[0:N-1];
  reg [N-1:0] fltp_reg;
  reg [N-1:0] fltp_next;
  reg [`MHN_FC_W-1:0] fltcls_reg[0:N-1];
  reg [`MHN_FC_W-1:0] fltcls_next[0:N-1];

  genvar g;

  // REQUEST FIELDS
  wire [`MHN_PA_W-1:0] rq_pa = ing_req[`MHN_RQ_ADDR];
  wire [LW-1:0] rq_line = rq_pa[`MHN_PA_W-1:6];
  wire [`MHN_REQ_OP_W-1:0] rq_op = ing_req[`MHN_RQ_OPCODE];
  wire rq_credited = ing_req[`MHN_RQ_CREDITED];

  // DATA TARGET (the stashee while a pull is served)
  reg [`MHN_NID_W-1:0] dt_nid[0:N-1];
  reg [`MHN_TXN_W-1:0] dt_txn[0:N-1];
  always @(*) begin : comb_1
    integer i;
    for (i = 0; i < N; i = i + 1) begin
      dt_nid[i] = pull_reg[i] ? stnid_reg[i] : nid_reg[i];
      dt_txn[i] = pull_reg[i] ? {{(`MHN_TXN_W - TW) {1'b0}}, i[TW-1:0]} : txn_reg[i];
    end
  end

  // ADDRESS COMPARES
  wire [N*LW-1:0] addr_flat;
  generate
    for (g = 0; g < N; g = g + 1) begin : g_flat
      assign addr_flat[g*LW+:LW] = addr_reg[g];
    end
  endgenerate

  reg  [TW-1:0] lk3_trk_reg;
  wire [TW-1:0] chk_idx;
  wire [ N-1:0] cam_req;
  wire [ N-1:0] cam_vic;
  wire [ N-1:0] cam_look;
  wire [ N-1:0] cam_chk;
  wire [ N-1:0] cam_pz;
  wire [ N-1:0] cam_set;

  mhn_tracker_cam u_cam (
      .entry_addr  (addr_flat),
      .req_addr    (rq_line),
      .victim_addr (sf_res_victim_addr),
      .look_addr   (addr_reg[lk3_trk_reg]),
      .check_addr  (addr_reg[chk_idx]),
      .sweep_addr  (sf_pz_addr),
      .pin_set     (sf_pin_set),
      .req_match   (cam_req),
      .victim_match(cam_vic),
      .look_match  (cam_look),
      .check_match (cam_chk),
      .sweep_match (cam_pz),
      .set_match   (cam_set)
  );

  // POSTED LINES
  wire [N-1:0] wr_any = valid_reg & (mwo_reg | mwp_reg);

  // RELEASE
  wire [N-1:0] busy = ack_reg | snp_reg | bisnp_reg | allocp_reg | wd_reg | wpend_reg | rdq_reg |
      pzq_reg | mro_reg | dsp_reg | dso_reg | mwp_reg | rsp_reg | fu_reg | lkpend_reg | lkbusy_reg |
      fltp_reg;
  wire [N-1:0] rel = valid_reg & active_reg & head_reg & lkdone_reg & ~busy;

  // FREE ENTRIES
  reg [TW:0] free_count_reg;
  reg [TW:0] free_pop;
  always @(*) begin : comb_2
    integer i2;
    free_pop = {(TW + 1) {1'b0}};
    for (i2 = 0; i2 < N; i2 = i2 + 1) begin
      free_pop = free_pop + {{TW{1'b0}}, ~valid_reg[i2]};
    end
  end

  reg [TW-1:0] free_lo;
  always @(*) begin : comb_3
    integer i3;
    free_lo = {TW{1'b0}};
    for (i3 = N - 1; i3 >= 0; i3 = i3 - 1) begin
      if (!valid_reg[i3]) begin
        free_lo = i3[TW-1:0];
      end
    end
  end

  // L1: CHAIN CHECK FOR A NEW REQUEST
  wire [ N-1:0] req_chain = cam_req & valid_reg & active_reg;
  wire          chained = |req_chain;
  wire [ N-1:0] tail_vec = req_chain & ~nextv_reg;
  wire [ N-1:0] hd_vec = req_chain & head_reg;
  reg  [TW-1:0] tail_idx;
  reg  [   2:0] tail_seq;
  reg  [   2:0] head_seq;
  always @(*) begin : comb_4
    integer i4;
    tail_idx = {TW{1'b0}};
    tail_seq = 3'd0;
    head_seq = 3'd0;
    for (i4 = 0; i4 < N; i4 = i4 + 1) begin
      if (tail_vec[i4]) begin
        tail_idx = tail_idx | i4[TW-1:0];
        tail_seq = tail_seq | seq_reg[i4];
      end
      if (hd_vec[i4]) begin
        head_seq = head_seq | seq_reg[i4];
      end
    end
  end
  wire [  2:0] chain_len = tail_seq - head_seq + 3'd1;
  wire         cap_hit = chained & (chain_len >= `MHN_CHAIN_CAP);
  wire [ TW:0] reserve_plain = `MHN_TRK_BI_RESERVE + {{(TW - 1) {1'b0}}, ing_pcrd_reserve};
  wire         room_plain = (free_count_reg > reserve_plain);
  wire         room_credit = (free_count_reg > `MHN_TRK_BI_RESERVE);
  wire [N-1:0] replay_req = valid_reg & head_reg & lkpend_reg & ~lkbusy_reg;
  wire         replay_any = |replay_req;
  wire         l1_slot = chained | ~replay_any;

  assign trk_req_retry = ing_req_valid & ~rq_credited & (~room_plain | cap_hit);
  assign trk_req_accept = ing_req_valid & ~trk_req_retry &
      (rq_credited ? room_credit : room_plain) & l1_slot;
  wire [TW-1:0] al_idx = free_lo;
  wire          tail_rel = |(tail_vec & rel);  // the tail is a lone head releasing now

  // L4 BACK-INVALIDATION PLACEMENT (needed at L1 for a same-line new request)
  reg           lk4_v_reg;
  reg  [TW-1:0] lk4_trk_reg;
  wire          l4 = lk4_v_reg & sf_res_valid;
  wire          bi_go = l4 & pe_bi_valid & trk_pe_valid;
  wire          vic_new = bi_go & trk_req_accept & ~chained & (rq_line == sf_res_victim_addr);

  // L1: LOOKUP LAUNCH
  wire [TW-1:0] rp_idx;
  wire          rp_valid;
  wire          new_lk = trk_req_accept & ~chained & ~vic_new;
  assign trk_lk_valid = replay_any | new_lk;
  assign trk_lk_trk   = replay_any ? rp_idx : al_idx;
  assign trk_lk_addr  = replay_any ? addr_reg[rp_idx] : rq_line;
  wire lk_fire = trk_lk_valid & sf_lk_ready;

  mhn_tracker_pick #(
      .N(N),
      .W(TW)
  ) u_pick_replay (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (replay_req),
      .take      (lk_fire),
      .pick_valid(rp_valid),
      .pick_idx  (rp_idx)
  );

  // L2 AND L3
  reg          lk2_v_reg;
  reg [TW-1:0] lk2_trk_reg;
  reg          lk3_v_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      lk2_v_reg   <= 1'b0;
      lk2_trk_reg <= {TW{1'b0}};
      lk3_v_reg   <= 1'b0;
      lk3_trk_reg <= {TW{1'b0}};
      lk4_v_reg   <= 1'b0;
      lk4_trk_reg <= {TW{1'b0}};
    end else begin
      lk2_v_reg   <= lk_fire;
      lk2_trk_reg <= trk_lk_trk;
      lk3_v_reg   <= lk2_v_reg;
      lk3_trk_reg <= lk2_trk_reg;
      lk4_v_reg   <= lk3_v_reg;
      lk4_trk_reg <= lk3_trk_reg;
    end
  end

  // L3 record read for L4
  reg [`MHN_REQ_OP_W-1:0] r4_op_reg;
  reg [`MHN_SLOT_W-1:0] r4_slot_reg;
  reg r4_trusted_reg;
  reg r4_expack_reg;
  reg r4_pull_reg;
  reg r4_block_reg;
  wire l3_block = |(cam_look & wr_any);
  always @(posedge clk) begin
    if (!rst_n) begin
      r4_op_reg      <= {`MHN_REQ_OP_W{1'b0}};
      r4_slot_reg    <= {`MHN_SLOT_W{1'b0}};
      r4_trusted_reg <= 1'b0;
      r4_expack_reg  <= 1'b0;
      r4_pull_reg    <= 1'b0;
      r4_block_reg   <= 1'b0;
    end else begin
      r4_pull_reg <= pull_reg[lk3_trk_reg];
      r4_op_reg <= pull_reg[lk3_trk_reg] ? pullop_reg[lk3_trk_reg] : op_reg[lk3_trk_reg];
      r4_slot_reg    <= pull_reg[lk3_trk_reg] ? {1'b0, stslot_reg[lk3_trk_reg]} :
          slot_reg[lk3_trk_reg];
      r4_trusted_reg <= pull_reg[lk3_trk_reg] ? er_node_trusted[{1'b0, stslot_reg[lk3_trk_reg]}] :
          trusted_reg[lk3_trk_reg];
      r4_expack_reg <= pull_reg[lk3_trk_reg] | expack_reg[lk3_trk_reg];
      r4_block_reg <= l3_block;
    end
  end

  // L4: PROTOCOL ENGINE OR STASH UNIT
  wire is_stash = (r4_op_reg == `MHN_OP_STASH_ONCE_SHARED) ||
      (r4_op_reg == `MHN_OP_STASH_ONCE_UNIQUE) || (r4_op_reg == `MHN_OP_STASH_ONCE_SEP_SHARED) ||
      (r4_op_reg == `MHN_OP_STASH_ONCE_SEP_UNIQUE);
  wire st_path = is_stash & ~r4_pull_reg;
  wire [N-1:0] al_vec = trk_req_accept ? ({{(N - 1) {1'b0}}, 1'b1} << al_idx) : {N{1'b0}};
  wire [N-1:0] bi_free_vec = ~valid_reg & ~al_vec;
  reg [TW-1:0] bi_idx;
  always @(*) begin : comb_5
    integer i5;
    bi_idx = {TW{1'b0}};
    for (i5 = 0; i5 < N; i5 = i5 + 1) begin
      if (bi_free_vec[i5]) begin
        bi_idx = i5[TW-1:0];
      end
    end
  end

  assign trk_pe_valid    = l4 & ~st_path;
  assign trk_pe_trk      = lk4_trk_reg;
  assign trk_pe_opcode   = r4_op_reg;
  assign trk_pe_slot     = r4_slot_reg;
  assign trk_pe_trusted  = r4_trusted_reg;
  assign trk_pe_bi_free  = |bi_free_vec;
  assign trk_pe_bi_valid = bi_go;
  assign trk_pe_bi_trk   = bi_idx;

  assign trk_st_valid    = l4 & st_path;
  assign trk_st_trk      = lk4_trk_reg;
  assign trk_st_opcode   = r4_op_reg;
  assign trk_st_ok       = stok_reg[lk4_trk_reg];
  assign trk_st_slot     = stslot_reg[lk4_trk_reg];

  wire l4_redo = trk_pe_valid & pe_redo;
  wire l4_go = l4 & ~l4_redo;

  // filter update
  assign trk_upd_valid       = pe_upd_valid;
  assign trk_upd_line_valid  = pe_upd_line_valid;
  assign trk_upd_presence    = pe_upd_presence;
  assign trk_upd_owner_valid = pe_upd_owner_valid;
  assign trk_upd_owner       = pe_upd_owner;

  // victim chain: the back-invalidation goes ahead of the line's head
  wire [ N-1:0] vic_head = cam_vic & valid_reg & active_reg & head_reg;
  wire          vic_chain = |vic_head;
  reg  [TW-1:0] vic_idx;
  reg  [   2:0] vic_seq;
  always @(*) begin : comb_6
    integer i6;
    vic_idx = {TW{1'b0}};
    vic_seq = 3'd0;
    for (i6 = 0; i6 < N; i6 = i6 + 1) begin
      if (vic_head[i6]) begin
        vic_idx = vic_idx | i6[TW-1:0];
        vic_seq = vic_seq | seq_reg[i6];
      end
    end
  end

  // SNOOP JOB OUTPUT
  // L4 jobs go out at once; back-invalidation jobs wait for a free cycle.
  wire l4_snp = l4_go & (pe_snp_valid | st_snp_valid);
  wire [N-1:0] bisnp_req = valid_reg & bisnp_reg & ~allocp_reg;
  wire [TW-1:0] bs_idx;
  wire bs_valid;
  wire bs_fire = bs_valid & ~l4_snp;
  mhn_tracker_pick #(
      .N(N),
      .W(TW)
  ) u_pick_bisnp (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (bisnp_req),
      .take      (bs_fire),
      .pick_valid(bs_valid),
      .pick_idx  (bs_idx)
  );

  assign trk_snp_valid = l4_snp | bs_fire;
  assign trk_snp_trk = l4_snp ? lk4_trk_reg : bs_idx;
  assign trk_snp_opcode      = l4_snp ? (st_path ? st_snp_opcode : pe_snp_opcode) :
      `MHN_SNP_CLEAN_INVALID;
  assign trk_snp_targets = l4_snp ? (st_path ? st_snp_targets : pe_snp_targets) : bpres_reg[bs_idx];
  assign trk_snp_addr = addr_reg[trk_snp_trk];
  assign trk_snp_fwd = l4_snp & ~st_path & pe_snp_fwd;
  assign trk_snp_fwd_nid = dt_nid[lk4_trk_reg];
  assign trk_snp_fwd_txn = dt_txn[lk4_trk_reg];
  assign trk_snp_ret_to_src = 1'b0;
  assign trk_snp_dngtsd = 1'b0;
  assign trk_snp_dndp = 1'b0;
  assign trk_snp_lpid = lpid_reg[lk4_trk_reg];
  assign trk_snp_lpid_valid = l4_snp & st_path & lpidv_reg[lk4_trk_reg];
  assign trk_snp_presence    = l4_snp ? (sf_res_hit ? sf_res_presence : {`MHN_CSLOT_N{1'b0}}) :
      bpres_reg[bs_idx];
  assign trk_snp_owner_valid = l4_snp ? (sf_res_hit & sf_res_owner_valid) : bownv_reg[bs_idx];
  assign trk_snp_owner = l4_snp ? sf_res_owner : bown_reg[bs_idx];

  // POSTED-WRITE CHECK
  // One waiting entry a cycle compares its line against every queued or
  // outstanding memory write; reads and persist responses go ahead only when
  // none is left.
  wire [N-1:0] fu_posted_ok;
  reg  [N-1:0] fu_b;
  always @(*) begin : comb_7
    integer i7;
    for (i7 = 0; i7 < N; i7 = i7 + 1) begin
      fu_b[i7] = fu_reg[i7] & (fucond_reg[i7] == FU_B);
    end
  end
  wire [N-1:0] rd_want = valid_reg & ~allocp_reg & ~mro_reg & ~mwo_reg & ~mwp_reg &
      (pzq_reg | rdq_reg);
  wire [N-1:0] b_want = valid_reg & fu_b & ~rsp_reg & fu_posted_ok & ~bclr_reg;
  wire chk_valid;
  wire l4_mr;
  wire chk_clear = ~|(cam_chk & wr_any);
  wire chk_is_rd = rd_want[chk_idx];
  wire chk_fire = chk_valid & (~chk_is_rd | ~l4_mr);
  mhn_tracker_pick #(
      .N(N),
      .W(TW)
  ) u_pick_check (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (rd_want | b_want),
      .take      (chk_fire),
      .pick_valid(chk_valid),
      .pick_idx  (chk_idx)
  );
  wire chk_mr = chk_fire & chk_is_rd & chk_clear;

  // MEMORY READ OUTPUT
  wire l4_act_rd = pe_l4_valid & pe_l4_rd & ~pe_l4_pz & ~r4_block_reg;
  assign l4_mr = l4_go & l4_act_rd;
  wire [TW-1:0] mr_idx = l4_mr ? lk4_trk_reg : chk_idx;
  wire mr_pz = ~l4_mr & pzq_reg[chk_idx];
  assign trk_mr_valid = l4_mr | chk_mr;
  assign trk_mr_trk   = mr_idx;
  assign trk_mr_addr  = addr_reg[mr_idx];
  assign trk_mr_ct    = ~mr_pz;
  assign trk_mr_tgt   = dt_nid[mr_idx];
  assign trk_mr_txn   = dt_txn[mr_idx];
  assign trk_mr_resp  = l4_mr ? pe_l4_grant : grant_reg[mr_idx];

  // MEMORY WRITE OUTPUT
  wire [N-1:0] mw_req = valid_reg & mwp_reg & ~mwo_reg;
  wire [TW-1:0] mw_idx;
  wire mw_valid;
  mhn_tracker_pick #(
      .N(N),
      .W(TW)
  ) u_pick_mw (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (mw_req),
      .take      (mw_valid),
      .pick_valid(mw_valid),
      .pick_idx  (mw_idx)
  );
  assign trk_mw_valid      = mw_valid;
  assign trk_mw_trk        = mw_idx;
  assign trk_mw_addr       = addr_reg[mw_idx];
  assign trk_mw_poison_all = mwpz_reg[mw_idx];
  assign trk_mw_owes_resp  = fu_reg[mw_idx] & (fucond_reg[mw_idx] == FU_B);

  // DATA SEND OUTPUT
  wire [N-1:0] ds_req = valid_reg & dsp_reg & ~dso_reg;
  wire [TW-1:0] ds_idx;
  wire ds_valid;
  mhn_tracker_pick #(
      .N(N),
      .W(TW)
  ) u_pick_ds (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (ds_req),
      .take      (ds_valid),
      .pick_valid(ds_valid),
      .pick_idx  (ds_idx)
  );
  assign trk_ds_valid    = ds_valid;
  assign trk_ds_trk      = ds_idx;
  assign trk_ds_line     = ds_idx;
  assign trk_ds_beats    = dsbeats_reg[ds_idx];
  assign trk_ds_tgt      = dt_nid[ds_idx];
  assign trk_ds_txn      = dt_txn[ds_idx];
  assign trk_ds_opcode   = `MHN_DAT_COMP_DATA;
  assign trk_ds_resp     = grant_reg[ds_idx];
  assign trk_ds_resp_err = err_reg[ds_idx];

  // BUFFER LINE CLEAR
  // Request entries clear their line in L2; back-invalidation and sweep
  // entries take a later cycle.
  reg alloc_v_reg;
  reg [TW-1:0] alloc_trk_reg;
  wire [TW-1:0] ap_idx;
  wire ap_valid;
  wire ap_fire = ap_valid & ~trk_req_accept;
  mhn_tracker_pick #(
      .N(N),
      .W(TW)
  ) u_pick_alloc (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (valid_reg & allocp_reg),
      .take      (ap_fire),
      .pick_valid(ap_valid),
      .pick_idx  (ap_idx)
  );
  always @(posedge clk) begin
    if (!rst_n) begin
      alloc_v_reg   <= 1'b0;
      alloc_trk_reg <= {TW{1'b0}};
    end else begin
      alloc_v_reg   <= trk_req_accept | ap_fire;
      alloc_trk_reg <= trk_req_accept ? al_idx : ap_idx;
    end
  end
  assign trk_alloc_valid = alloc_v_reg;
  assign trk_alloc_trk   = alloc_trk_reg;

  // RELEASE SWEEP POISON ENTRIES
  wire pz_line_busy = |(cam_pz & valid_reg & active_reg);
  assign trk_pz_ready = ~lk4_v_reg & ~pz_line_busy & (free_count_reg > 1);
  wire pz_alloc = sf_pz_valid & trk_pz_ready;

  // RSP OUTPUT
  wire [N-1:0] rsp_req = valid_reg & rsp_reg;
  wire [TW-1:0] rs_idx;
  wire rs_valid;
  wire rs_take;
  mhn_tracker_pick #(
      .N(N),
      .W(TW)
  ) u_pick_rsp (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (rsp_req),
      .take      (rs_take),
      .pick_valid(rs_valid),
      .pick_idx  (rs_idx)
  );
  reg [`MHN_RSP_W-1:0] rs_flit;
  always @(*) begin
    rs_flit                   = {`MHN_RSP_W{1'b0}};
    rs_flit[`MHN_RSP_TGT]     = nid_reg[rs_idx];
    rs_flit[`MHN_RSP_SRC]     = home_nid;
    rs_flit[`MHN_RSP_TXN]     = txn_reg[rs_idx];
    rs_flit[`MHN_RSP_OPCODE]  = rspop_reg[rs_idx];
    rs_flit[`MHN_RSP_RESPERR] = err_reg[rs_idx];
    rs_flit[`MHN_RSP_RESP]    = rspres_reg[rs_idx];
    rs_flit[`MHN_RSP_DBID]    = {{(`MHN_TXN_W - TW) {1'b0}}, rs_idx};
    rs_flit[`MHN_RSP_GRP]     = grp_reg[rs_idx];
  end

  mhn_tracker_rsp_arb u_rsp_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .trk_valid  (rs_valid),
      .trk_flit   (rs_flit),
      .trk_ready  (rs_take),
      .ing_valid  (ing_rsp_valid),
      .ing_flit   (ing_rsp_flit),
      .ing_ready  (trk_ing_rsp_ready),
      .m_rsp_flitv(m_rsp_flitv),
      .m_rsp_flit (m_rsp_flit),
      .m_rsp_lcrdv(m_rsp_lcrdv)
  );

  // COMPACK INPUT
  wire [`MHN_TXN_W-1:0] ca_txn = se_rin_flit[`MHN_RSP_TXN];
  wire [TW-1:0] ca_idx = ca_txn[TW-1:0];
  wire ca_in_range = (ca_txn[`MHN_TXN_W-1:TW] == {(`MHN_TXN_W - TW) {1'b0}});
  wire ca_is = se_rin_valid & (se_rin_flit[`MHN_RSP_OPCODE] == `MHN_RSP_COMP_ACK);
  wire ca_src_ok = valid_reg[ca_idx] & (se_rin_flit[`MHN_RSP_SRC] == dt_nid[ca_idx]);
  wire ca_take = ca_is & ca_in_range & ca_src_ok & ack_reg[ca_idx];
  wire ca_dup = ca_in_range & ca_src_ok & ackgot_reg[ca_idx];
  wire ca_refuse = ca_is & ~ca_take;
  assign trk_rin_take = ca_take;

  // WRITE DATA INPUT
  wire [`MHN_DAT_OP_W-1:0] wdi_op = db_din_flit[`MHN_DAT_OPCODE];
  wire [`MHN_TXN_W-1:0] wdi_txn = db_din_flit[`MHN_DAT_TXN];
  wire [TW-1:0] wdi_idx = wdi_txn[TW-1:0];
  wire wdi_beat = db_din_flit[`MHN_DAT_DATAID];
  wire [1:0] wdi_bit = wdi_beat ? 2'b10 : 2'b01;
  wire [`MHN_ST_W-1:0] wdi_resp = db_din_flit[`MHN_DAT_RESP];
  wire wdi_cancel = (wdi_op == `MHN_DAT_WRITE_DATA_CANCEL);
  wire wdi_op_ok = (wdi_op == `MHN_DAT_COPY_BACK_WR_DATA) ||
      (wdi_op == `MHN_DAT_NON_COPY_BACK_WR_DATA) || wdi_cancel;
  wire wdi_take = db_din_valid & wdi_op_ok &
      (wdi_txn[`MHN_TXN_W-1:TW] == {(`MHN_TXN_W - TW) {1'b0}}) & valid_reg[wdi_idx] &
      wd_reg[wdi_idx] & ~|(wbeat_reg[wdi_idx] & wdi_bit) &
      (db_din_flit[`MHN_DAT_SRC] == nid_reg[wdi_idx]);
  wire wdi_last = wdi_take & ((wbeat_reg[wdi_idx] | wdi_bit) == 2'b11);
  wire wdi_pd = wdi_resp[2];
  reg wdi_write;
  reg wdi_claim;
  always @(*) begin
    wdi_claim = 1'b0;
    case (wmode_reg[wdi_idx])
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
  assign trk_din_to_alu = 1'b0;

  // TIMERS
  reg [N-1:0] tmr_run;
  reg [N-1:0] tmr_exp;
  reg [1:0] tmr_kind[0:N-1];
  reg [`MHN_TO_W-1:0] tmr_lim;
  wire [N-1:0] ack_alone = ack_reg & ~(snp_reg | rdq_reg | pzq_reg | mro_reg | dsp_reg | dso_reg |
      rsp_reg | lkpend_reg | lkbusy_reg);
  always @(*) begin : comb_8
    integer i8;
    for (i8 = 0; i8 < N; i8 = i8 + 1) begin
      if (wd_reg[i8] & ~rsp_reg[i8]) begin
        tmr_kind[i8] = TK_WDATA;
      end else if (ack_alone[i8]) begin
        tmr_kind[i8] = pull_reg[i8] ? TK_PULL : TK_COMPACK;
      end else begin
        tmr_kind[i8] = TK_NONE;
      end
      case (tmr_kind[i8])
        TK_WDATA: tmr_lim = er_to_wdata;
        TK_COMPACK: tmr_lim = er_to_compack;
        default: tmr_lim = er_to_pull;
      endcase
      tmr_run[i8] = valid_reg[i8] & (tmr_kind[i8] != TK_NONE);
      tmr_exp[i8] = tmr_run[i8] & (tmr_reg[i8] >= tmr_lim);
    end
  end

  // FAULT OUTPUT
  wire [N-1:0] flt_req = valid_reg & fltp_reg;
  wire [TW-1:0] fl_idx;
  wire fl_valid;
  wire fl_fire = fl_valid & ~ca_refuse;
  mhn_tracker_pick #(
      .N(N),
      .W(TW)
  ) u_pick_flt (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (flt_req),
      .take      (fl_fire),
      .pick_valid(fl_valid),
      .pick_idx  (fl_idx)
  );
  reg                  flt_v_reg;
  reg [`MHN_FLT_W-1:0] flt_reg;
  reg [`MHN_FLT_W-1:0] flt_rec;
  always @(*) begin
    flt_rec = {`MHN_FLT_W{1'b0}};
    if (ca_refuse) begin
      flt_rec[`MHN_FLT_CLASS] = ca_dup ? `MHN_FC_DUP_COMPACK : `MHN_FC_UNEXP_RSP;
      flt_rec[`MHN_FLT_NID] = se_rin_flit[`MHN_RSP_SRC];
      flt_rec[`MHN_FLT_TXN] = ca_txn;
      flt_rec[`MHN_FLT_OPCODE] = {2'b00, `MHN_RSP_COMP_ACK};
      flt_rec[`MHN_FLT_ADDR]   = (ca_in_range & valid_reg[ca_idx]) ? {addr_reg[ca_idx], 6'd0} :
          {`MHN_PA_W{1'b0}};
      flt_rec[`MHN_FLT_TRK] = ca_idx;
      flt_rec[`MHN_FLT_TRKV] = ca_in_range & valid_reg[ca_idx];
    end else begin
      flt_rec[`MHN_FLT_CLASS]  = fltcls_reg[fl_idx];
      flt_rec[`MHN_FLT_NID]    = dt_nid[fl_idx];
      flt_rec[`MHN_FLT_TXN]    = dt_txn[fl_idx];
      flt_rec[`MHN_FLT_OPCODE] = op_reg[fl_idx];
      flt_rec[`MHN_FLT_ADDR]   = {addr_reg[fl_idx], 6'd0};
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

  // PROTOCOL CREDIT HEAD REPORT
  wire [TW-1:0] pc_idx;
  wire pc_valid;
  mhn_tracker_pick #(
      .N(N),
      .W(TW)
  ) u_pick_pcrd (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (valid_reg & pcrdp_reg),
      .take      (pc_valid),
      .pick_valid(pc_valid),
      .pick_idx  (pc_idx)
  );
  reg pcrd_head_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      pcrd_head_reg <= 1'b0;
    end else begin
      pcrd_head_reg <= pc_valid;
    end
  end
  assign trk_pcrd_head = pcrd_head_reg;

  // PINNED WAYS
  reg [`MHN_SF_WAYS-1:0] pin_ways;
  always @(*) begin : comb_9
    integer i9;
    pin_ways = {`MHN_SF_WAYS{1'b0}};
    for (i9 = 0; i9 < N; i9 = i9 + 1) begin
      if (cam_set[i9] & valid_reg[i9] & active_reg[i9] & head_reg[i9] & lkdone_reg[i9] &
          wayv_reg[i9]) begin
        pin_ways = pin_ways | ({{(`MHN_SF_WAYS - 1) {1'b0}}, 1'b1} << way_reg[i9]);
      end
    end
  end
  assign trk_pin_ways = pin_ways;

  // FOLLOW-UP CONDITIONS
  wire [N-1:0] wr_settled = ~(wd_reg | wpend_reg | mwp_reg | snp_reg | pzq_reg | rdq_reg | mro_reg);
  assign fu_posted_ok = wr_settled;
  reg [N-1:0] fu_ready;
  always @(*) begin : comb_10
    integer i10;
    for (i10 = 0; i10 < N; i10 = i10 + 1) begin
      case (fucond_reg[i10])
        FU_NOW: fu_ready[i10] = 1'b1;
        FU_POSTED: fu_ready[i10] = wr_settled[i10];
        FU_B: fu_ready[i10] = wr_settled[i10] & bclr_reg[i10];
        default:
        fu_ready[i10] = ~ack_reg[i10] & lkdone_reg[i10] & ~lkpend_reg[i10] & ~lkbusy_reg[i10] &
            wr_settled[i10] & ~dsp_reg[i10] & ~dso_reg[i10];
      endcase
    end
  end

  // ATOMICS (not executed by this tracker)
  assign trk_at_alloc_valid = 1'b0;
  assign trk_at_alloc_trk   = {TW{1'b0}};
  assign trk_at_opcode      = {`MHN_REQ_OP_W{1'b0}};
  assign trk_at_offset      = 6'd0;
  assign trk_at_size        = 3'd0;
  assign trk_at_exec_valid  = 1'b0;
  assign trk_at_exec_trk    = {TW{1'b0}};

  // ENTRY NEXT STATE
  reg a_here;
  reg a_l4;
  reg a_ds;
  reg a_rd;
  reg a_mw;
  reg a_pz;
  reg [`MHN_ST_W-1:0] a_grant;
  reg a_rsp_v;
  reg [`MHN_RSP_OP_W-1:0] a_rsp_op;
  reg [`MHN_ST_W-1:0] a_rsp_resp;
  reg a_fu_v;
  reg [`MHN_RSP_OP_W-1:0] a_fu_op;
  reg [1:0] a_fu_cond;

  always @(*) begin : comb_11
    integer i11;
    valid_next    = valid_reg;
    active_next   = active_reg;
    head_next     = head_reg;
    nextv_next    = nextv_reg;
    lkpend_next   = lkpend_reg;
    lkbusy_next   = lkbusy_reg;
    lkdone_next   = lkdone_reg;
    wayv_next     = wayv_reg;
    bi_next       = bi_reg;
    bownv_next    = bownv_reg;
    pull_next     = pull_reg;
    pcrdp_next    = pcrdp_reg;
    expack_next   = expack_reg;
    credited_next = credited_reg;
    trusted_next  = trusted_reg;
    stok_next     = stok_reg;
    lpidv_next    = lpidv_reg;
    ack_next      = ack_reg;
    ackgot_next   = ackgot_reg;
    snp_next      = snp_reg;
    bisnp_next    = bisnp_reg;
    allocp_next   = allocp_reg;
    wd_next       = wd_reg;
    rowner_next   = rowner_reg;
    wpend_next    = wpend_reg;
    rdq_next      = rdq_reg;
    pzq_next      = pzq_reg;
    mro_next      = mro_reg;
    mrpz_next     = mrpz_reg;
    dsp_next      = dsp_reg;
    dso_next      = dso_reg;
    mwp_next      = mwp_reg;
    mwpz_next     = mwpz_reg;
    mwo_next      = mwo_reg;
    rsp_next      = rsp_reg;
    fu_next       = fu_reg;
    bclr_next     = bclr_reg;
    fltp_next     = fltp_reg;
    a_here        = 1'b0;
    a_l4          = 1'b0;
    a_ds          = 1'b0;
    a_rd          = 1'b0;
    a_mw          = 1'b0;
    a_pz          = 1'b0;
    a_grant       = `MHN_ST_I;
    a_rsp_v       = 1'b0;
    a_rsp_op      = `MHN_RSP_COMP;
    a_rsp_resp    = `MHN_ST_I;
    a_fu_v        = 1'b0;
    a_fu_op       = `MHN_RSP_COMP;
    a_fu_cond     = FU_NOW;

    for (i11 = 0; i11 < N; i11 = i11 + 1) begin
      addr_next[i11] = addr_reg[i11];
      op_next[i11] = op_reg[i11];
      nid_next[i11] = nid_reg[i11];
      txn_next[i11] = txn_reg[i11];
      slot_next[i11] = slot_reg[i11];
      stslot_next[i11] = stslot_reg[i11];
      stnid_next[i11] = stnid_reg[i11];
      lpid_next[i11] = lpid_reg[i11];
      grp_next[i11] = grp_reg[i11];
      pullop_next[i11] = pullop_reg[i11];
      next_next[i11] = next_reg[i11];
      seq_next[i11] = seq_reg[i11];
      way_next[i11] = way_reg[i11];
      bpres_next[i11] = bpres_reg[i11];
      bown_next[i11] = bown_reg[i11];
      wbeat_next[i11] = wbeat_reg[i11];
      wmode_next[i11] = wmode_reg[i11];
      dsbeats_next[i11] = dsbeats_reg[i11];
      grant_next[i11] = grant_reg[i11];
      err_next[i11] = err_reg[i11];
      rspop_next[i11] = rspop_reg[i11];
      rspres_next[i11] = rspres_reg[i11];
      fuop_next[i11] = fuop_reg[i11];
      fucond_next[i11] = fucond_reg[i11];
      fltcls_next[i11] = fltcls_reg[i11];
      tmr_next[i11]     = tmr_run[i11] ? ((&tmr_reg[i11]) ? tmr_reg[i11] : tmr_reg[i11] + 1'b1) :
          {`MHN_TO_W{1'b0}};

      // release of a head; its successor becomes head and replays
      if (rel[i11]) begin
        active_next[i11] = 1'b0;
        head_next[i11]   = 1'b0;
        nextv_next[i11]  = 1'b0;
        lkdone_next[i11] = 1'b0;
        wayv_next[i11]   = 1'b0;
        valid_next[i11]  = mwo_reg[i11];
      end
      // L1 replay launch
      if (lk_fire && replay_any && (rp_idx == i11[TW-1:0])) begin
        lkpend_next[i11] = 1'b0;
        lkbusy_next[i11] = 1'b1;
      end

      // L1 allocation of a new request
      if (trk_req_accept && (al_idx == i11[TW-1:0])) begin
        valid_next[i11]    = 1'b1;
        active_next[i11]   = 1'b1;
        addr_next[i11]     = rq_line;
        op_next[i11]       = rq_op;
        nid_next[i11]      = ing_req[`MHN_RQ_SRCNID];
        txn_next[i11]      = ing_req[`MHN_RQ_TXN];
        slot_next[i11]     = ing_req[`MHN_RQ_SRCSLOT];
        expack_next[i11]   = ing_req[`MHN_RQ_EXPCOMPACK];
        credited_next[i11] = rq_credited;
        trusted_next[i11]  = ing_req[`MHN_RQ_TRUSTED];
        stok_next[i11]     = ing_req[`MHN_RQ_STASHOK];
        stslot_next[i11]   = ing_req[`MHN_RQ_STASHSLOT];
        stnid_next[i11]    = ing_req[`MHN_RQ_STASHNID];
        lpid_next[i11]     = ing_req[`MHN_RQ_STASHLPID];
        lpidv_next[i11]    = ing_req[`MHN_RQ_STASHLPIDV];
        grp_next[i11]      = ing_req[`MHN_RQ_STASHGRP];
        bi_next[i11]       = 1'b0;
        pull_next[i11]     = 1'b0;
        nextv_next[i11]    = 1'b0;
        lkdone_next[i11]   = 1'b0;
        wayv_next[i11]     = 1'b0;
        ack_next[i11]      = 1'b0;
        ackgot_next[i11]   = 1'b0;
        snp_next[i11]      = 1'b0;
        bisnp_next[i11]    = 1'b0;
        allocp_next[i11]   = 1'b0;
        wd_next[i11]       = 1'b0;
        wbeat_next[i11]    = 2'b00;
        wpend_next[i11]    = 1'b0;
        rdq_next[i11]      = 1'b0;
        pzq_next[i11]      = 1'b0;
        mro_next[i11]      = 1'b0;
        dsp_next[i11]      = 1'b0;
        dso_next[i11]      = 1'b0;
        mwp_next[i11]      = 1'b0;
        mwpz_next[i11]     = 1'b0;
        mwo_next[i11]      = 1'b0;
        rsp_next[i11]      = 1'b0;
        fu_next[i11]       = 1'b0;
        bclr_next[i11]     = 1'b0;
        fltp_next[i11]     = 1'b0;
        err_next[i11]      = (rq_op >= `MHN_OP_ATOMIC_STORE) ? `MHN_ERR_NDERR : `MHN_ERR_OK;
        grant_next[i11]    = `MHN_ST_I;
        if (chained && !tail_rel) begin
          head_next[i11]   = 1'b0;
          lkpend_next[i11] = 1'b1;
          lkbusy_next[i11] = 1'b0;
          seq_next[i11]    = tail_seq + 3'd1;
          pcrdp_next[i11]  = 1'b0;
        end else if (vic_new) begin
          head_next[i11]   = 1'b0;
          lkpend_next[i11] = 1'b1;
          lkbusy_next[i11] = 1'b0;
          seq_next[i11]    = 3'd1;
          pcrdp_next[i11]  = 1'b0;
        end else begin
          head_next[i11]   = 1'b1;
          lkpend_next[i11] = ~lk_fire | replay_any | chained;
          lkbusy_next[i11] = lk_fire & ~replay_any & ~chained;
          seq_next[i11]    = 3'd0;
          pcrdp_next[i11]  = rq_credited;
        end
      end

      // link behind the tail
      if (trk_req_accept && chained && !tail_rel && tail_vec[i11]) begin
        nextv_next[i11] = 1'b1;
        next_next[i11]  = al_idx;
      end

      // L4 outcome
      if (l4 && (lk4_trk_reg == i11[TW-1:0])) begin
        lkbusy_next[i11] = 1'b0;
        if (l4_redo) begin
          lkpend_next[i11] = 1'b1;
        end else begin
          lkdone_next[i11] = 1'b1;
          way_next[i11]    = sf_res_way;
          wayv_next[i11]   = pe_upd_valid ? pe_upd_line_valid : sf_res_hit;
          if (l4_snp) begin
            snp_next[i11] = 1'b1;
          end
          if (r4_expack_reg && !st_path) begin
            ack_next[i11] = 1'b1;
          end
          if (pe_wd_valid) begin
            wd_next[i11]     = 1'b1;
            wbeat_next[i11]  = 2'b00;
            wmode_next[i11]  = pe_wd_mode;
            rowner_next[i11] = pe_r_owner;
          end
          if (pe_rsp_valid || st_rsp_valid) begin
            rsp_next[i11]    = 1'b1;
            rspop_next[i11]  = st_path ? `MHN_RSP_COMP : pe_rsp_opcode;
            rspres_next[i11] = st_path ? `MHN_ST_I : pe_rsp_resp;
          end
          if (st_fu_valid) begin
            fu_next[i11]     = 1'b1;
            fuop_next[i11]   = `MHN_RSP_STASH_DONE;
            fucond_next[i11] = FU_NOW;
          end
          if (l4_mr) begin
            mro_next[i11]  = 1'b1;
            mrpz_next[i11] = 1'b0;
          end
        end
      end

      // back-invalidation entry
      if (bi_go && (bi_idx == i11[TW-1:0])) begin
        valid_next[i11]    = 1'b1;
        active_next[i11]   = 1'b1;
        head_next[i11]     = 1'b1;
        bi_next[i11]       = 1'b1;
        addr_next[i11]     = sf_res_victim_addr;
        op_next[i11]       = {`MHN_REQ_OP_W{1'b0}};
        nid_next[i11]      = home_nid;
        txn_next[i11]      = {`MHN_TXN_W{1'b0}};
        slot_next[i11]     = {`MHN_SLOT_W{1'b0}};
        expack_next[i11]   = 1'b0;
        credited_next[i11] = 1'b0;
        stok_next[i11]     = 1'b0;
        pull_next[i11]     = 1'b0;
        pcrdp_next[i11]    = 1'b0;
        lkpend_next[i11]   = 1'b0;
        lkbusy_next[i11]   = 1'b0;
        lkdone_next[i11]   = 1'b1;
        wayv_next[i11]     = 1'b0;
        bpres_next[i11]    = sf_res_victim_presence;
        bownv_next[i11]    = sf_res_victim_owner_valid;
        bown_next[i11]     = sf_res_victim_owner;
        bisnp_next[i11]    = |sf_res_victim_presence;
        snp_next[i11]      = 1'b0;
        allocp_next[i11]   = 1'b1;
        ack_next[i11]      = 1'b0;
        ackgot_next[i11]   = 1'b0;
        wd_next[i11]       = 1'b0;
        wpend_next[i11]    = 1'b0;
        rdq_next[i11]      = 1'b0;
        pzq_next[i11]      = 1'b0;
        mro_next[i11]      = 1'b0;
        dsp_next[i11]      = 1'b0;
        dso_next[i11]      = 1'b0;
        mwp_next[i11]      = 1'b0;
        mwpz_next[i11]     = 1'b0;
        mwo_next[i11]      = 1'b0;
        rsp_next[i11]      = 1'b0;
        fu_next[i11]       = 1'b0;
        bclr_next[i11]     = 1'b0;
        fltp_next[i11]     = 1'b0;
        err_next[i11]      = `MHN_ERR_OK;
        grant_next[i11]    = `MHN_ST_I;
        if (vic_chain) begin
          nextv_next[i11] = 1'b1;
          next_next[i11]  = vic_idx;
          seq_next[i11]   = vic_seq - 3'd1;
        end else if (vic_new) begin
          nextv_next[i11] = 1'b1;
          next_next[i11]  = al_idx;
          seq_next[i11]   = 3'd0;
        end else begin
          nextv_next[i11] = 1'b0;
          seq_next[i11]   = 3'd0;
        end
      end
      if (bi_go && vic_head[i11]) begin
        head_next[i11]  = 1'b0;
        pcrdp_next[i11] = 1'b0;
      end

      // release sweep poison entry
      if (pz_alloc && !bi_go && (bi_idx == i11[TW-1:0])) begin
        valid_next[i11]    = 1'b1;
        active_next[i11]   = 1'b1;
        head_next[i11]     = 1'b1;
        bi_next[i11]       = 1'b1;
        addr_next[i11]     = sf_pz_addr;
        op_next[i11]       = {`MHN_REQ_OP_W{1'b0}};
        nid_next[i11]      = home_nid;
        txn_next[i11]      = {`MHN_TXN_W{1'b0}};
        expack_next[i11]   = 1'b0;
        credited_next[i11] = 1'b0;
        stok_next[i11]     = 1'b0;
        pull_next[i11]     = 1'b0;
        pcrdp_next[i11]    = 1'b0;
        nextv_next[i11]    = 1'b0;
        seq_next[i11]      = 3'd0;
        lkpend_next[i11]   = 1'b0;
        lkbusy_next[i11]   = 1'b0;
        lkdone_next[i11]   = 1'b1;
        wayv_next[i11]     = 1'b0;
        bisnp_next[i11]    = 1'b0;
        snp_next[i11]      = 1'b0;
        allocp_next[i11]   = 1'b1;
        ack_next[i11]      = 1'b0;
        ackgot_next[i11]   = 1'b0;
        wd_next[i11]       = 1'b0;
        wpend_next[i11]    = 1'b0;
        rdq_next[i11]      = 1'b0;
        pzq_next[i11]      = 1'b1;
        mro_next[i11]      = 1'b0;
        dsp_next[i11]      = 1'b0;
        dso_next[i11]      = 1'b0;
        mwp_next[i11]      = 1'b0;
        mwpz_next[i11]     = 1'b0;
        mwo_next[i11]      = 1'b0;
        rsp_next[i11]      = 1'b0;
        fu_next[i11]       = 1'b0;
        bclr_next[i11]     = 1'b0;
        fltp_next[i11]     = 1'b0;
        err_next[i11]      = `MHN_ERR_OK;
        grant_next[i11]    = `MHN_ST_I;
      end

      // actions from the request table (no snoop) or the completion table
      a_l4   = l4_go && pe_l4_valid && (lk4_trk_reg == i11[TW-1:0]);
      a_here = a_l4 || (pe_cmp_valid && (pe_cmp_trk == i11[TW-1:0]));
      if (a_l4) begin
        a_ds       = pe_l4_ds;
        a_rd       = pe_l4_rd & ~l4_mr;
        a_mw       = pe_l4_mw;
        a_pz       = pe_l4_pz;
        a_grant    = pe_l4_grant;
        a_rsp_v    = pe_l4_rsp_valid;
        a_rsp_op   = pe_l4_rsp_opcode;
        a_rsp_resp = pe_l4_rsp_resp;
        a_fu_v     = pe_l4_fu_valid;
        a_fu_op    = pe_l4_fu_opcode;
        a_fu_cond  = pe_l4_fu_cond;
      end else begin
        a_ds       = pe_cmp_ds;
        a_rd       = pe_cmp_rd;
        a_mw       = pe_cmp_mw;
        a_pz       = pe_cmp_pz;
        a_grant    = pe_cmp_grant;
        a_rsp_v    = pe_cmp_rsp_valid;
        a_rsp_op   = pe_cmp_rsp_opcode;
        a_rsp_resp = pe_cmp_rsp_resp;
        a_fu_v     = pe_cmp_fu_valid;
        a_fu_op    = pe_cmp_fu_opcode;
        a_fu_cond  = pe_cmp_fu_cond;
      end
      if (a_here) begin
        grant_next[i11] = a_grant;
        if (a_ds) begin
          dsp_next[i11]     = 1'b1;
          dsbeats_next[i11] = 2'b11;
        end
        if (a_rd) begin
          rdq_next[i11] = 1'b1;
        end
        if (a_mw) begin
          mwp_next[i11]  = 1'b1;
          mwpz_next[i11] = 1'b0;
        end
        if (a_pz) begin
          pzq_next[i11] = 1'b1;
        end
        if (a_rsp_v) begin
          rsp_next[i11]    = 1'b1;
          rspop_next[i11]  = a_rsp_op;
          rspres_next[i11] = a_rsp_resp;
        end
        if (a_fu_v) begin
          fu_next[i11]     = 1'b1;
          fuop_next[i11]   = a_fu_op;
          fucond_next[i11] = a_fu_cond;
          bclr_next[i11]   = 1'b0;
        end
      end

      // snoop outcome
      if (se_done_valid && (se_done_trk == i11[TW-1:0])) begin
        snp_next[i11] = 1'b0;
      end
      if (st_cmp_valid && (st_cmp_trk == i11[TW-1:0])) begin
        if (st_cmp_pull) begin
          pull_next[i11]   = 1'b1;
          pullop_next[i11] = st_cmp_pull_opcode;
          lkpend_next[i11] = 1'b1;
          lkdone_next[i11] = 1'b0;
          wayv_next[i11]   = 1'b0;
        end
        if (st_cmp_fu_valid) begin
          fu_next[i11]     = 1'b1;
          fuop_next[i11]   = `MHN_RSP_STASH_DONE;
          fucond_next[i11] = st_cmp_fu_cond;
        end
      end
      if (wpend_reg[i11] && !snp_reg[i11]) begin
        wpend_next[i11] = 1'b0;
        mwp_next[i11]   = 1'b1;
        mwpz_next[i11]  = 1'b0;
      end

      // back-invalidation job issued
      if (bs_fire && (bs_idx == i11[TW-1:0])) begin
        bisnp_next[i11] = 1'b0;
        snp_next[i11]   = 1'b1;
      end
      if (ap_fire && (ap_idx == i11[TW-1:0])) begin
        allocp_next[i11] = 1'b0;
      end

      // CompAck
      if (ca_take && (ca_idx == i11[TW-1:0])) begin
        ack_next[i11]    = 1'b0;
        ackgot_next[i11] = 1'b1;
      end

      // write data
      if (wdi_take && (wdi_idx == i11[TW-1:0])) begin
        wbeat_next[i11] = wbeat_reg[i11] | wdi_bit;
        if (wdi_last) begin
          wd_next[i11] = 1'b0;
          if (wdi_write) begin
            if (snp_reg[i11] || (l4_snp && (lk4_trk_reg == i11[TW-1:0]))) begin
              wpend_next[i11] = 1'b1;
            end else begin
              mwp_next[i11]  = 1'b1;
              mwpz_next[i11] = 1'b0;
            end
          end
          if (wdi_claim) begin
            fltp_next[i11]   = 1'b1;
            fltcls_next[i11] = `MHN_FC_DIRTY_CLAIM;
          end
        end
      end

      // memory read done
      if (mi_mr_done_valid && (mi_mr_done_trk == i11[TW-1:0])) begin
        mro_next[i11] = 1'b0;
        if (mrpz_reg[i11]) begin
          mwp_next[i11]  = 1'b1;
          mwpz_next[i11] = 1'b1;
        end else begin
          err_next[i11] = mi_mr_done_err;
          if (mi_mr_done_sent != 2'b11) begin
            dsp_next[i11]     = 1'b1;
            dsbeats_next[i11] = ~mi_mr_done_sent;
          end
        end
      end

      // posted-write check and memory read issue
      if (chk_fire && (chk_idx == i11[TW-1:0])) begin
        if (!chk_is_rd) begin
          bclr_next[i11] = chk_clear;
        end else if (chk_clear) begin
          mro_next[i11] = 1'b1;
          if (pzq_reg[i11]) begin
            pzq_next[i11]  = 1'b0;
            mrpz_next[i11] = 1'b1;
          end else begin
            rdq_next[i11]  = 1'b0;
            mrpz_next[i11] = 1'b0;
          end
        end
      end

      // data send
      if (ds_valid && (ds_idx == i11[TW-1:0])) begin
        dsp_next[i11] = 1'b0;
        dso_next[i11] = 1'b1;
      end
      if (db_ds_done_valid && (db_ds_done_trk == i11[TW-1:0])) begin
        dso_next[i11] = 1'b0;
      end

      // memory write
      if (mw_valid && (mw_idx == i11[TW-1:0])) begin
        mwp_next[i11] = 1'b0;
        mwo_next[i11] = 1'b1;
      end
      if (mi_mw_done_valid && (mi_mw_done_trk == i11[TW-1:0])) begin
        mwo_next[i11] = 1'b0;
        if (!active_reg[i11] || rel[i11]) begin
          valid_next[i11] = 1'b0;
        end
      end

      // responses
      if (rs_take && (rs_idx == i11[TW-1:0])) begin
        rsp_next[i11] = 1'b0;
      end
      if (fu_reg[i11] && fu_ready[i11] && (!rsp_reg[i11] || (rs_take && (rs_idx == i11[TW-1:0])))) begin
        fu_next[i11]     = 1'b0;
        rsp_next[i11]    = 1'b1;
        rspop_next[i11]  = fuop_reg[i11];
        rspres_next[i11] = `MHN_ST_I;
      end

      // timer expiry
      if (tmr_exp[i11]) begin
        fltp_next[i11] = 1'b1;
        if (tmr_kind[i11] == TK_WDATA) begin
          fltcls_next[i11] = `MHN_FC_WDATA_TIMEOUT;
          wd_next[i11]     = 1'b0;
          err_next[i11]    = `MHN_ERR_NDERR;
        end else begin
          fltcls_next[i11] = (tmr_kind[i11] == TK_PULL) ? `MHN_FC_PULL_TIMEOUT :
              `MHN_FC_COMPACK_TIMEOUT;
          ack_next[i11] = 1'b0;
        end
      end
      if (fl_fire && (fl_idx == i11[TW-1:0])) begin
        fltp_next[i11] = 1'b0;
      end
      if (pc_valid && (pc_idx == i11[TW-1:0])) begin
        pcrdp_next[i11] = 1'b0;
      end
    end

    // successors of released heads
    for (i11 = 0; i11 < N; i11 = i11 + 1) begin
      if (rel[i11] && nextv_reg[i11]) begin
        head_next[next_reg[i11]]   = 1'b1;
        lkpend_next[next_reg[i11]] = 1'b1;
        if (credited_reg[next_reg[i11]]) begin
          pcrdp_next[next_reg[i11]] = 1'b1;
        end
      end
    end
  end

  // FREE COUNT
  assign trk_free_count = free_count_reg;
  wire [1:0] alloc_n = {1'b0, trk_req_accept} + {1'b0, bi_go | pz_alloc};

  // UNUSED INPUTS
  // The snoop outcome is decoded by the protocol engine and the stash unit,
  // the filter result checks live in the bound checker, atomics are not
  // executed, and AXI write errors are handled by the memory interface.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, er_node_nid, er_node_valid, er_quarantined, ing_req, sf_init_done,
                     sf_res_trk, sf_res_addr, sf_res_owner_quar, sf_res_alloc_ok,
                     sf_res_victim_valid, se_done_data, se_done_dirty, se_done_fwded,
                     se_done_fwd_state, se_done_pull, se_done_timeout, se_done_owner_lost,
                     se_rin_flit, db_din_flit, mi_mw_done_err, mi_mw_done_cancelled,
                     at_slot_avail, at_done_valid, at_done_trk, at_done_poison, rq_pa, rp_valid};
  /* verilator lint_on UNUSEDSIGNAL */

  // REGISTERS
  always @(posedge clk) begin : seq_12
    integer i12;
    if (!rst_n) begin
      valid_reg      <= {N{1'b0}};
      active_reg     <= {N{1'b0}};
      head_reg       <= {N{1'b0}};
      nextv_reg      <= {N{1'b0}};
      lkpend_reg     <= {N{1'b0}};
      lkbusy_reg     <= {N{1'b0}};
      lkdone_reg     <= {N{1'b0}};
      wayv_reg       <= {N{1'b0}};
      bi_reg         <= {N{1'b0}};
      bownv_reg      <= {N{1'b0}};
      pull_reg       <= {N{1'b0}};
      pcrdp_reg      <= {N{1'b0}};
      expack_reg     <= {N{1'b0}};
      credited_reg   <= {N{1'b0}};
      trusted_reg    <= {N{1'b0}};
      stok_reg       <= {N{1'b0}};
      lpidv_reg      <= {N{1'b0}};
      ack_reg        <= {N{1'b0}};
      ackgot_reg     <= {N{1'b0}};
      snp_reg        <= {N{1'b0}};
      bisnp_reg      <= {N{1'b0}};
      allocp_reg     <= {N{1'b0}};
      wd_reg         <= {N{1'b0}};
      rowner_reg     <= {N{1'b0}};
      wpend_reg      <= {N{1'b0}};
      rdq_reg        <= {N{1'b0}};
      pzq_reg        <= {N{1'b0}};
      mro_reg        <= {N{1'b0}};
      mrpz_reg       <= {N{1'b0}};
      dsp_reg        <= {N{1'b0}};
      dso_reg        <= {N{1'b0}};
      mwp_reg        <= {N{1'b0}};
      mwpz_reg       <= {N{1'b0}};
      mwo_reg        <= {N{1'b0}};
      rsp_reg        <= {N{1'b0}};
      fu_reg         <= {N{1'b0}};
      bclr_reg       <= {N{1'b0}};
      fltp_reg       <= {N{1'b0}};
      free_count_reg <= {(TW + 1) {1'b0}};
      for (i12 = 0; i12 < N; i12 = i12 + 1) begin
        next_reg[i12]  <= {TW{1'b0}};
        seq_reg[i12]   <= 3'd0;
        wbeat_reg[i12] <= 2'b00;
        tmr_reg[i12]   <= {`MHN_TO_W{1'b0}};
      end
    end else begin
      valid_reg      <= valid_next;
      active_reg     <= active_next;
      head_reg       <= head_next;
      nextv_reg      <= nextv_next;
      lkpend_reg     <= lkpend_next;
      lkbusy_reg     <= lkbusy_next;
      lkdone_reg     <= lkdone_next;
      wayv_reg       <= wayv_next;
      bi_reg         <= bi_next;
      bownv_reg      <= bownv_next;
      pull_reg       <= pull_next;
      pcrdp_reg      <= pcrdp_next;
      expack_reg     <= expack_next;
      credited_reg   <= credited_next;
      trusted_reg    <= trusted_next;
      stok_reg       <= stok_next;
      lpidv_reg      <= lpidv_next;
      ack_reg        <= ack_next;
      ackgot_reg     <= ackgot_next;
      snp_reg        <= snp_next;
      bisnp_reg      <= bisnp_next;
      allocp_reg     <= allocp_next;
      wd_reg         <= wd_next;
      rowner_reg     <= rowner_next;
      wpend_reg      <= wpend_next;
      rdq_reg        <= rdq_next;
      pzq_reg        <= pzq_next;
      mro_reg        <= mro_next;
      mrpz_reg       <= mrpz_next;
      dsp_reg        <= dsp_next;
      dso_reg        <= dso_next;
      mwp_reg        <= mwp_next;
      mwpz_reg       <= mwpz_next;
      mwo_reg        <= mwo_next;
      rsp_reg        <= rsp_next;
      fu_reg         <= fu_next;
      bclr_reg       <= bclr_next;
      fltp_reg       <= fltp_next;
      free_count_reg <= free_pop - {{(TW - 1) {1'b0}}, alloc_n};
      for (i12 = 0; i12 < N; i12 = i12 + 1) begin
        next_reg[i12]  <= next_next[i12];
        seq_reg[i12]   <= seq_next[i12];
        wbeat_reg[i12] <= wbeat_next[i12];
        tmr_reg[i12]   <= tmr_next[i12];
      end
    end
  end

  // Record fields are qualified by the control state above and need no reset.
  always @(posedge clk) begin : seq_13
    integer i13;
    for (i13 = 0; i13 < N; i13 = i13 + 1) begin
      addr_reg[i13]    <= addr_next[i13];
      op_reg[i13]      <= op_next[i13];
      nid_reg[i13]     <= nid_next[i13];
      txn_reg[i13]     <= txn_next[i13];
      slot_reg[i13]    <= slot_next[i13];
      stslot_reg[i13]  <= stslot_next[i13];
      stnid_reg[i13]   <= stnid_next[i13];
      lpid_reg[i13]    <= lpid_next[i13];
      grp_reg[i13]     <= grp_next[i13];
      pullop_reg[i13]  <= pullop_next[i13];
      way_reg[i13]     <= way_next[i13];
      bpres_reg[i13]   <= bpres_next[i13];
      bown_reg[i13]    <= bown_next[i13];
      wmode_reg[i13]   <= wmode_next[i13];
      dsbeats_reg[i13] <= dsbeats_next[i13];
      grant_reg[i13]   <= grant_next[i13];
      err_reg[i13]     <= err_next[i13];
      rspop_reg[i13]   <= rspop_next[i13];
      rspres_reg[i13]  <= rspres_next[i13];
      fuop_reg[i13]    <= fuop_next[i13];
      fucond_reg[i13]  <= fucond_next[i13];
      fltcls_reg[i13]  <= fltcls_next[i13];
    end
  end

endmodule
