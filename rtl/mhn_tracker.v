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
    output wire                              trk_snp_stash,
    output wire [          `MHN_CSLOT_W-1:0] trk_snp_stash_slot,
    output wire [         `MHN_SNP_OP_W-1:0] trk_snp_stash_opcode,
    output wire [         `MHN_REQ_OP_W-1:0] trk_snp_req_opcode,
    output wire [            `MHN_TXN_W-1:0] trk_snp_req_txn,
    input  wire                              se_done_valid,
    input  wire [            `MHN_TRK_W-1:0] se_done_trk,
    input  wire                              se_done_data,
    input  wire                              se_done_dirty,
    input  wire                              se_done_fwded,
    input  wire [             `MHN_ST_W-1:0] se_done_fwd_state,
    input  wire                              se_done_pull,
    input  wire [            `MHN_TXN_W-1:0] se_done_pull_txn,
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
    output wire [            `MHN_TRK_N-1:0] trk_mw_match,
    input  wire                              mi_mw_done_valid,
    input  wire [            `MHN_TRK_W-1:0] mi_mw_done_trk,
    input  wire [                       1:0] mi_mw_done_err,
    input  wire                              mi_mw_done_cancelled,
    input  wire [            `MHN_TRK_N-1:0] mi_mw_rewrite,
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
    output wire                              trk_pe_stash,
    output wire                              trk_pe_pull,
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
  localparam integer NW = `MHN_NID_W;
  localparam integer XW = `MHN_TXN_W;

  // INTERNAL NETS
  wire [              `MHN_TRK_N-1:0] ack_reg;
  wire [              `MHN_TRK_N-1:0] ackgot_reg;
  wire [              `MHN_TRK_N-1:0] active_reg;
  wire [  `MHN_TRK_N*`MHN_LINE_W-1:0] addr_flat;
  wire [              `MHN_TRK_W-1:0] al_idx;
  wire [              `MHN_TRK_N-1:0] allocp_reg;
  wire                                ap_fire;
  wire [              `MHN_TRK_W-1:0] ap_idx;
  wire                                aq_fire;
  wire [              `MHN_TRK_W-1:0] aq_idx;
  wire [              `MHN_TRK_N-1:0] at_cd_go;
  wire [              `MHN_TRK_N-1:0] atcd_reg;
  wire [            `MHN_TRK_N*6-1:0] atoff_flat;
  wire [              `MHN_TRK_N-1:0] atq_reg;
  wire [            `MHN_TRK_N*3-1:0] atsize_flat;
  wire [              `MHN_TRK_N-1:0] atw_reg;
  wire [              `MHN_TRK_N-1:0] atx_reg;
  wire [              `MHN_TRK_W-1:0] ax_idx;
  wire                                ax_valid;
  wire [              `MHN_TRK_N-1:0] bclr_reg;
  wire                                bi_go;
  wire [              `MHN_TRK_W-1:0] bi_idx;
  wire [              `MHN_TRK_N-1:0] bi_reg;
  wire [              `MHN_TRK_N-1:0] bisnp_reg;
  wire [ `MHN_TRK_N*`MHN_CSLOT_W-1:0] bown_flat;
  wire [              `MHN_TRK_N-1:0] bownv_reg;
  wire [ `MHN_TRK_N*`MHN_CSLOT_N-1:0] bpres_flat;
  wire                                bs_fire;
  wire [              `MHN_TRK_W-1:0] bs_idx;
  wire [              `MHN_TRK_W-1:0] ca_idx;
  wire                                ca_take;
  wire [              `MHN_TRK_N-1:0] cam_chk;
  wire [              `MHN_TRK_N-1:0] cam_look;
  wire [              `MHN_TRK_N-1:0] cam_req;
  wire [              `MHN_TRK_N-1:0] cam_set;
  wire [              `MHN_TRK_N-1:0] cam_vic;
  wire                                chained;
  wire [             `MHN_LINE_W-1:0] check_addr;
  wire                                chk_clear;
  wire                                chk_fire;
  wire [              `MHN_TRK_W-1:0] chk_idx;
  wire                                chk_is_rd;
  wire                                chk_fwd;
  wire [              `MHN_TRK_W-1:0] chk_src;
  wire [              `MHN_TRK_N-1:0] cam_post;
  wire [              `MHN_TRK_N-1:0] newest_reg;
  wire [              `MHN_TRK_N-1:0] whole;
  wire [              `MHN_TRK_N-1:0] nofwd_reg;
  wire [              `MHN_TRK_N-1:0] keep_reg;
  wire [              `MHN_TRK_N-1:0] dslv_reg;
  wire [   `MHN_TRK_N*`MHN_TRK_W-1:0] dsl_flat;
  wire                                wdi_full;
  wire [              `MHN_TRK_W-1:0] ds_idx;
  wire                                ds_valid;
  wire [            `MHN_TRK_N*2-1:0] dsbeats_flat;
  wire [              `MHN_TRK_N-1:0] dso_reg;
  wire [              `MHN_TRK_N-1:0] dsp_reg;
  wire [   `MHN_TRK_N*`MHN_NID_W-1:0] dt_nid_flat;
  wire [   `MHN_TRK_N*`MHN_TXN_W-1:0] dt_txn_flat;
  wire [            `MHN_TRK_N*2-1:0] err_flat;
  wire [              `MHN_TRK_N-1:0] expack_reg;
  wire                                fl_fire;
  wire [              `MHN_TRK_W-1:0] fl_idx;
  wire [    `MHN_TRK_N*`MHN_FC_W-1:0] fltcls_flat;
  wire [              `MHN_TRK_N-1:0] fltol_reg;
  wire [              `MHN_TRK_N-1:0] fltp_reg;
  wire [              `MHN_TRK_N-1:0] fu_ready;
  wire [              `MHN_TRK_N-1:0] fu_reg;
  wire [            `MHN_TRK_N*2-1:0] fucond_flat;
  wire [    `MHN_TRK_N*`MHN_ST_W-1:0] grant_flat;
  wire [   `MHN_TRK_N*`MHN_GRP_W-1:0] grp_flat;
  wire [              `MHN_TRK_N-1:0] head_reg;
  wire [              `MHN_TRK_N-1:0] isat_reg;
  wire                                l4;
  wire                                l4_go;
  wire                                l4_mr;
  wire                                l4_oq;
  wire                                l4_pe;
  wire                                l4_redo;
  wire                                l4_rq;
  wire                                l4_snp;
  wire [              `MHN_TRK_N-1:0] ld_reg;
  wire [              `MHN_TRK_W-1:0] lk4_trk_reg;
  wire                                lk4_v_reg;
  wire                                lk_fire;
  wire [              `MHN_TRK_N-1:0] lkbusy_reg;
  wire [              `MHN_TRK_N-1:0] lkdone_reg;
  wire [              `MHN_TRK_N-1:0] lkpend_reg;
  wire [             `MHN_LINE_W-1:0] look_addr;
  wire [  `MHN_TRK_N*`MHN_LPID_W-1:0] lpid_flat;
  wire [              `MHN_TRK_N-1:0] lpidv_reg;
  wire [              `MHN_TRK_N-1:0] mro_reg;
  wire [              `MHN_TRK_N-1:0] mrpz_reg;
  wire [              `MHN_TRK_W-1:0] mw_idx;
  wire                                mw_valid;
  wire [              `MHN_TRK_N-1:0] mwo_reg;
  wire [              `MHN_TRK_N-1:0] mwp_reg;
  wire [              `MHN_TRK_N-1:0] mwpz_reg;
  wire [   `MHN_TRK_N*`MHN_TRK_W-1:0] next_flat;
  wire [              `MHN_TRK_N-1:0] nextv_reg;
  wire [   `MHN_TRK_N*`MHN_NID_W-1:0] nid_flat;
  wire [`MHN_TRK_N*`MHN_REQ_OP_W-1:0] op_flat;
  wire [ `MHN_TRK_N*`MHN_CSLOT_W-1:0] own_flat;
  wire [              `MHN_TRK_W-1:0] pc_idx;
  wire                                pc_valid;
  wire [              `MHN_TRK_N-1:0] pcrdp_reg;
  wire [              `MHN_TRK_N-1:0] pull_reg;
  wire [`MHN_TRK_N*`MHN_REQ_OP_W-1:0] pullop_flat;
  wire                                pz_alloc;
  wire [              `MHN_TRK_N-1:0] pzq_reg;
  wire                                r4_block_reg;
  wire                                r4_expack_reg;
  wire [              `MHN_TRK_N-1:0] rd_block;
  wire [              `MHN_TRK_N-1:0] rdq_reg;
  wire [              `MHN_TRK_N-1:0] rel;
  wire                                replay_any;
  wire [              `MHN_TRK_N-1:0] rowner_reg;
  wire [              `MHN_TRK_W-1:0] rp_idx;
  wire [             `MHN_LINE_W-1:0] rq_line;
  wire [              `MHN_TRK_W-1:0] rs_idx;
  wire                                rs_take;
  wire [              `MHN_TRK_N-1:0] rsp_reg;
  wire [`MHN_TRK_N*`MHN_RSP_OP_W-1:0] rspop_flat;
  wire [    `MHN_TRK_N*`MHN_ST_W-1:0] rspres_flat;
  wire [            `MHN_TRK_N*3-1:0] seq_flat;
  wire [  `MHN_TRK_N*`MHN_SLOT_W-1:0] slot_flat;
  wire [              `MHN_TRK_N-1:0] snp_reg;
  wire                                st_path;
  wire [   `MHN_TRK_N*`MHN_NID_W-1:0] stnid_flat;
  wire [              `MHN_TRK_N-1:0] stok_reg;
  wire [ `MHN_TRK_N*`MHN_CSLOT_W-1:0] stslot_flat;
  wire                                tail_rel;
  wire [                         2:0] tail_seq;
  wire [              `MHN_TRK_N-1:0] tail_vec;
  wire [              `MHN_TRK_N-1:0] tmr_exp;
  wire [    `MHN_TRK_N*`MHN_TO_W-1:0] tmr_flat;
  wire [              `MHN_TRK_N-1:0] tmr_pull;
  wire [              `MHN_TRK_N-1:0] tmr_run;
  wire [              `MHN_TRK_N-1:0] tmr_wd;
  wire [              `MHN_TRK_N-1:0] trusted_reg;
  wire [   `MHN_TRK_N*`MHN_TXN_W-1:0] txn_flat;
  wire [              `MHN_TRK_N-1:0] valid_reg;
  wire                                vic_chain;
  wire [              `MHN_TRK_N-1:0] vic_head;
  wire [              `MHN_TRK_W-1:0] vic_idx;
  wire                                vic_new;
  wire [                         2:0] vic_seq;
  wire [`MHN_TRK_N*`MHN_SF_WAY_W-1:0] way_flat;
  wire [              `MHN_TRK_N-1:0] wayv_reg;
  wire [            `MHN_TRK_N*2-1:0] wbeat_flat;
  wire [              `MHN_TRK_N-1:0] wd_reg;
  wire [                         1:0] wdi_bit;
  wire                                wdi_claim;
  wire [              `MHN_TRK_W-1:0] wdi_idx;
  wire                                wdi_last;
  wire                                wdi_opz;
  wire                                wdi_take;
  wire                                wdi_write;
  wire [            `MHN_TRK_N*2-1:0] wmode_flat;
  wire [              `MHN_TRK_N-1:0] wpend_reg;
  wire [              `MHN_TRK_N-1:0] wq_end;
  wire [              `MHN_TRK_N-1:0] wr_any;
  wire [              `MHN_TRK_N-1:0] wr_settled;
  wire [              `MHN_TRK_N-1:0] wpl_reg;
  wire [              `MHN_TRK_N-1:0] wup_reg;
  wire                                wp_go;
  wire [              `MHN_TRK_W-1:0] wp_idx;

  // ADDRESS COMPARES
  mhn_tracker_cam u_cam (
      .entry_addr  (addr_flat),
      .req_addr    (rq_line),
      .victim_addr (sf_res_victim_addr),
      .look_addr   (look_addr),
      .check_addr  (check_addr),
      .post_addr   (trk_mw_addr),
      .pin_set     (sf_pin_set),
      .req_match   (cam_req),
      .victim_match(cam_vic),
      .look_match  (cam_look),
      .check_match (cam_chk),
      .post_match  (cam_post),
      .set_match   (cam_set)
  );

  assign trk_mw_match = cam_post;

  // STASHEE TXNID
  // Taken from the DBID of the accepted DataPull answer and qualified by
  // pull_reg, which is set from the same snoop outcome.
  reg [XW-1:0] pulltxn_reg[0:N-1];

  always @(posedge clk) begin
    if (se_done_valid && se_done_pull) begin
      pulltxn_reg[se_done_trk] <= se_done_pull_txn;
    end
  end

  // DATA TARGET (the stashee while a pull is served)
  genvar g;
  generate
    for (g = 0; g < N; g = g + 1) begin : g_target
      assign dt_nid_flat[g*NW+:NW] = pull_reg[g] ? stnid_flat[g*NW+:NW] : nid_flat[g*NW+:NW];
      assign dt_txn_flat[g*XW+:XW] = pull_reg[g] ? pulltxn_reg[g] : txn_flat[g*XW+:XW];
    end
  endgenerate

  // POSTED LINES
  // A poison rewrite counts as a write from its read on. Reads also wait for
  // queued poison rewrites, so no read passes a line marked for poisoning.
  assign wr_any   = valid_reg & (mwo_reg | mwp_reg | (mro_reg & mrpz_reg));
  assign rd_block = wr_any | (valid_reg & pzq_reg);

  // RELEASE
  wire [N-1:0] busy = ack_reg | snp_reg | bisnp_reg | allocp_reg | wd_reg | wpend_reg | rdq_reg |
      pzq_reg | mro_reg | dsp_reg | dso_reg | mwp_reg | rsp_reg | fu_reg | lkpend_reg | lkbusy_reg |
      fltp_reg | fltol_reg | atq_reg | atcd_reg | atx_reg | atw_reg | wpl_reg;
  assign rel = valid_reg & active_reg & head_reg & lkdone_reg & ~busy;

  // PULLED WRITEUNIQUE*STASH
  // The second lookup starts once R's data and every snoop answer are in.
  mhn_tracker_pick #(
      .N(N),
      .W(`MHN_TRK_W)
  ) u_pick_wpull (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (valid_reg & wpl_reg & ~wd_reg & ~snp_reg & ~wpend_reg),
      .take      (wp_go),
      .pick_valid(wp_go),
      .pick_idx  (wp_idx)
  );

  // A quarantined owner found at L4 gets its line posted poisoned first.
  assign l4_oq               = l4_pe & sf_res_hit & sf_res_owner_quar;

  // FILTER UPDATE
  assign trk_upd_valid       = pe_upd_valid;
  assign trk_upd_line_valid  = pe_upd_line_valid;
  assign trk_upd_presence    = pe_upd_presence;
  assign trk_upd_owner_valid = pe_upd_owner_valid;
  assign trk_upd_owner       = pe_upd_owner;


  mhn_tracker_front u_front (
      .clk               (clk),
      .rst_n             (rst_n),
      .er_node_trusted   (er_node_trusted),
      .er_quarantined    (er_quarantined),
      .ing_req_valid     (ing_req_valid),
      .ing_req           (ing_req),
      .ing_pcrd_reserve  (ing_pcrd_reserve),
      .trk_req_accept    (trk_req_accept),
      .trk_req_retry     (trk_req_retry),
      .trk_free_count    (trk_free_count),
      .trk_pcrd_head     (trk_pcrd_head),
      .rq_line           (rq_line),
      .trk_lk_valid      (trk_lk_valid),
      .sf_lk_ready       (sf_lk_ready),
      .trk_lk_trk        (trk_lk_trk),
      .trk_lk_addr       (trk_lk_addr),
      .trk_pin_ways      (trk_pin_ways),
      .sf_res_valid      (sf_res_valid),
      .sf_res_hit        (sf_res_hit),
      .sf_res_presence   (sf_res_presence),
      .sf_res_victim_addr(sf_res_victim_addr),
      .sf_pz_valid       (sf_pz_valid),
      .sf_pz_addr        (sf_pz_addr),
      .trk_pz_ready      (trk_pz_ready),
      .trk_pe_valid      (trk_pe_valid),
      .trk_pe_trk        (trk_pe_trk),
      .trk_pe_opcode     (trk_pe_opcode),
      .trk_pe_slot       (trk_pe_slot),
      .trk_pe_trusted    (trk_pe_trusted),
      .trk_pe_stash      (trk_pe_stash),
      .trk_pe_pull       (trk_pe_pull),
      .trk_pe_bi_free    (trk_pe_bi_free),
      .trk_pe_bi_valid   (trk_pe_bi_valid),
      .trk_pe_bi_trk     (trk_pe_bi_trk),
      .pe_redo           (pe_redo),
      .pe_bi_valid       (pe_bi_valid),
      .trk_st_valid      (trk_st_valid),
      .trk_st_trk        (trk_st_trk),
      .trk_st_opcode     (trk_st_opcode),
      .trk_st_ok         (trk_st_ok),
      .trk_st_slot       (trk_st_slot),
      .trk_alloc_valid   (trk_alloc_valid),
      .trk_alloc_trk     (trk_alloc_trk),
      .look_addr         (look_addr),
      .cam_req           (cam_req),
      .cam_vic           (cam_vic),
      .cam_look          (cam_look),
      .cam_set           (cam_set),
      .valid_reg         (valid_reg),
      .active_reg        (active_reg),
      .head_reg          (head_reg),
      .nextv_reg         (nextv_reg),
      .seq_flat          (seq_flat),
      .lkpend_reg        (lkpend_reg),
      .lkbusy_reg        (lkbusy_reg),
      .lkdone_reg        (lkdone_reg),
      .wayv_reg          (wayv_reg),
      .way_flat          (way_flat),
      .pull_reg          (pull_reg),
      .pcrdp_reg         (pcrdp_reg),
      .allocp_reg        (allocp_reg),
      .trusted_reg       (trusted_reg),
      .expack_reg        (expack_reg),
      .stok_reg          (stok_reg),
      .addr_flat         (addr_flat),
      .op_flat           (op_flat),
      .pullop_flat       (pullop_flat),
      .slot_flat         (slot_flat),
      .stslot_flat       (stslot_flat),
      .rd_block          (rd_block),
      .rel               (rel),
      .al_idx            (al_idx),
      .chained           (chained),
      .tail_rel          (tail_rel),
      .tail_vec          (tail_vec),
      .tail_seq          (tail_seq),
      .vic_new           (vic_new),
      .lk_fire           (lk_fire),
      .replay_any        (replay_any),
      .rp_idx            (rp_idx),
      .lk4_v_reg         (lk4_v_reg),
      .lk4_trk_reg       (lk4_trk_reg),
      .l4                (l4),
      .l4_rq             (l4_rq),
      .l4_redo           (l4_redo),
      .l4_go             (l4_go),
      .l4_pe             (l4_pe),
      .st_path           (st_path),
      .r4_block_reg      (r4_block_reg),
      .r4_expack_reg     (r4_expack_reg),
      .bi_go             (bi_go),
      .bi_idx            (bi_idx),
      .vic_head          (vic_head),
      .vic_chain         (vic_chain),
      .vic_idx           (vic_idx),
      .vic_seq           (vic_seq),
      .pz_alloc          (pz_alloc),
      .ap_fire           (ap_fire),
      .ap_idx            (ap_idx),
      .pc_valid          (pc_valid),
      .pc_idx            (pc_idx)
  );

  mhn_tracker_chain u_chain (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .home_nid                 (home_nid),
      .req_accept               (trk_req_accept),
      .al_idx                   (al_idx),
      .ing_req                  (ing_req),
      .chained                  (chained),
      .tail_rel                 (tail_rel),
      .tail_vec                 (tail_vec),
      .tail_seq                 (tail_seq),
      .vic_new                  (vic_new),
      .lk_fire                  (lk_fire),
      .replay_any               (replay_any),
      .rp_idx                   (rp_idx),
      .l4                       (l4),
      .lk4_trk                  (lk4_trk_reg),
      .l4_rq                    (l4_rq),
      .l4_redo                  (l4_redo),
      .sf_res_way               (sf_res_way),
      .sf_res_hit               (sf_res_hit),
      .pe_upd_valid             (pe_upd_valid),
      .pe_upd_line_valid        (pe_upd_line_valid),
      .bi_go                    (bi_go),
      .bi_idx                   (bi_idx),
      .sf_res_victim_addr       (sf_res_victim_addr),
      .sf_res_victim_presence   (sf_res_victim_presence),
      .sf_res_victim_owner_valid(sf_res_victim_owner_valid),
      .sf_res_victim_owner      (sf_res_victim_owner),
      .vic_chain                (vic_chain),
      .vic_idx                  (vic_idx),
      .vic_seq                  (vic_seq),
      .vic_head                 (vic_head),
      .pz_alloc                 (pz_alloc),
      .sf_pz_addr               (sf_pz_addr),
      .st_cmp_valid             (st_cmp_valid),
      .st_cmp_trk               (st_cmp_trk),
      .st_cmp_pull              (st_cmp_pull),
      .st_cmp_pull_opcode       (st_cmp_pull_opcode),
      .wp_go                    (wp_go),
      .wp_idx                   (wp_idx),
      .rel                      (rel),
      .mwo_reg                  (mwo_reg),
      .fwd_keep                 (keep_reg),
      .mi_mw_done_valid         (mi_mw_done_valid),
      .mi_mw_done_trk           (mi_mw_done_trk),
      .pc_valid                 (pc_valid),
      .pc_idx                   (pc_idx),
      .valid_reg                (valid_reg),
      .active_reg               (active_reg),
      .head_reg                 (head_reg),
      .nextv_reg                (nextv_reg),
      .next_flat                (next_flat),
      .seq_flat                 (seq_flat),
      .lkpend_reg               (lkpend_reg),
      .lkbusy_reg               (lkbusy_reg),
      .lkdone_reg               (lkdone_reg),
      .wayv_reg                 (wayv_reg),
      .way_flat                 (way_flat),
      .bi_reg                   (bi_reg),
      .bpres_flat               (bpres_flat),
      .bownv_reg                (bownv_reg),
      .bown_flat                (bown_flat),
      .pull_reg                 (pull_reg),
      .pcrdp_reg                (pcrdp_reg),
      .addr_flat                (addr_flat),
      .op_flat                  (op_flat),
      .nid_flat                 (nid_flat),
      .txn_flat                 (txn_flat),
      .slot_flat                (slot_flat),
      .stslot_flat              (stslot_flat),
      .stnid_flat               (stnid_flat),
      .lpid_flat                (lpid_flat),
      .grp_flat                 (grp_flat),
      .pullop_flat              (pullop_flat),
      .atoff_flat               (atoff_flat),
      .atsize_flat              (atsize_flat),
      .expack_reg               (expack_reg),
      .trusted_reg              (trusted_reg),
      .stok_reg                 (stok_reg),
      .lpidv_reg                (lpidv_reg),
      .isat_reg                 (isat_reg)
  );

  mhn_tracker_work u_work (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .req_accept               (trk_req_accept),
      .al_idx                   (al_idx),
      .bi_go                    (bi_go),
      .pz_alloc                 (pz_alloc),
      .bi_idx                   (bi_idx),
      .sf_res_victim_presence   (sf_res_victim_presence),
      .sf_res_victim_owner_valid(sf_res_victim_owner_valid),
      .sf_res_victim_owner      (sf_res_victim_owner),
      .l4                       (l4),
      .l4_go                    (l4_go),
      .lk4_trk                  (lk4_trk_reg),
      .l4_rq                    (l4_rq),
      .l4_redo                  (l4_redo),
      .l4_pe                    (l4_pe),
      .l4_oq                    (l4_oq),
      .l4_snp                   (l4_snp),
      .l4_mr                    (l4_mr),
      .r4_expack                (r4_expack_reg),
      .st_path                  (st_path),
      .sf_res_hit               (sf_res_hit),
      .sf_res_owner_valid       (sf_res_owner_valid),
      .sf_res_owner             (sf_res_owner),
      .sf_res_owner_quar        (sf_res_owner_quar),
      .pe_wd_valid              (pe_wd_valid),
      .pe_wd_mode               (pe_wd_mode),
      .pe_r_owner               (pe_r_owner),
      .pe_rsp_valid             (pe_rsp_valid),
      .pe_rsp_opcode            (pe_rsp_opcode),
      .pe_rsp_resp              (pe_rsp_resp),
      .st_rsp_valid             (st_rsp_valid),
      .st_fu_valid              (st_fu_valid),
      .pe_l4_valid              (pe_l4_valid),
      .pe_l4_ds                 (pe_l4_ds),
      .pe_l4_rd                 (pe_l4_rd),
      .pe_l4_mw                 (pe_l4_mw),
      .pe_l4_pz                 (pe_l4_pz),
      .pe_l4_grant              (pe_l4_grant),
      .pe_l4_rsp_valid          (pe_l4_rsp_valid),
      .pe_l4_rsp_opcode         (pe_l4_rsp_opcode),
      .pe_l4_rsp_resp           (pe_l4_rsp_resp),
      .pe_l4_fu_valid           (pe_l4_fu_valid),
      .pe_l4_fu_opcode          (pe_l4_fu_opcode),
      .pe_l4_fu_cond            (pe_l4_fu_cond),
      .pe_cmp_valid             (pe_cmp_valid),
      .pe_cmp_trk               (pe_cmp_trk),
      .pe_cmp_ds                (pe_cmp_ds),
      .pe_cmp_rd                (pe_cmp_rd),
      .pe_cmp_mw                (pe_cmp_mw),
      .pe_cmp_pz                (pe_cmp_pz),
      .pe_cmp_grant             (pe_cmp_grant),
      .pe_cmp_rsp_valid         (pe_cmp_rsp_valid),
      .pe_cmp_rsp_opcode        (pe_cmp_rsp_opcode),
      .pe_cmp_rsp_resp          (pe_cmp_rsp_resp),
      .pe_cmp_fu_valid          (pe_cmp_fu_valid),
      .pe_cmp_fu_opcode         (pe_cmp_fu_opcode),
      .pe_cmp_fu_cond           (pe_cmp_fu_cond),
      .se_done_valid            (se_done_valid),
      .se_done_trk              (se_done_trk),
      .se_done_data             (se_done_data),
      .se_done_dirty            (se_done_dirty),
      .se_done_owner_lost       (se_done_owner_lost),
      .se_done_pull             (se_done_pull),
      .pe_stash                 (trk_pe_stash),
      .wp_go                    (wp_go),
      .wp_idx                   (wp_idx),
      .st_cmp_valid             (st_cmp_valid),
      .st_cmp_trk               (st_cmp_trk),
      .st_cmp_fu_valid          (st_cmp_fu_valid),
      .st_cmp_fu_cond           (st_cmp_fu_cond),
      .bs_fire                  (bs_fire),
      .bs_idx                   (bs_idx),
      .ap_fire                  (ap_fire),
      .ap_idx                   (ap_idx),
      .ca_take                  (ca_take),
      .ca_idx                   (ca_idx),
      .wdi_take                 (wdi_take),
      .wdi_idx                  (wdi_idx),
      .wdi_bit                  (wdi_bit),
      .wdi_last                 (wdi_last),
      .wdi_write                (wdi_write),
      .wdi_claim                (wdi_claim),
      .wdi_opz                  (wdi_opz),
      .aq_fire                  (aq_fire),
      .aq_idx                   (aq_idx),
      .at_cd_go                 (at_cd_go),
      .ax_valid                 (ax_valid),
      .ax_idx                   (ax_idx),
      .at_done_valid            (at_done_valid),
      .at_done_trk              (at_done_trk),
      .at_done_poison           (at_done_poison),
      .wq_end                   (wq_end),
      .mi_mr_done_valid         (mi_mr_done_valid),
      .mi_mr_done_trk           (mi_mr_done_trk),
      .mi_mr_done_err           (mi_mr_done_err),
      .mi_mr_done_sent          (mi_mr_done_sent),
      .chk_fire                 (chk_fire),
      .chk_idx                  (chk_idx),
      .chk_is_rd                (chk_is_rd),
      .chk_clear                (chk_clear),
      .chk_fwd                  (chk_fwd),
      .chk_src                  (chk_src),
      .post_match               (cam_post),
      .wdi_full                 (wdi_full),
      .ds_valid                 (ds_valid),
      .ds_idx                   (ds_idx),
      .db_ds_done_valid         (db_ds_done_valid),
      .db_ds_done_trk           (db_ds_done_trk),
      .mw_valid                 (mw_valid),
      .mw_idx                   (mw_idx),
      .mi_mw_done_valid         (mi_mw_done_valid),
      .mi_mw_done_trk           (mi_mw_done_trk),
      .rs_take                  (rs_take),
      .rs_idx                   (rs_idx),
      .fu_ready                 (fu_ready),
      .tmr_run                  (tmr_run),
      .tmr_exp                  (tmr_exp),
      .tmr_wd                   (tmr_wd),
      .tmr_pull                 (tmr_pull),
      .fl_fire                  (fl_fire),
      .fl_idx                   (fl_idx),
      .isat_reg                 (isat_reg),
      .op_flat                  (op_flat),
      .ack_reg                  (ack_reg),
      .ackgot_reg               (ackgot_reg),
      .snp_reg                  (snp_reg),
      .bisnp_reg                (bisnp_reg),
      .allocp_reg               (allocp_reg),
      .wd_reg                   (wd_reg),
      .wbeat_flat               (wbeat_flat),
      .wmode_flat               (wmode_flat),
      .rowner_reg               (rowner_reg),
      .wpend_reg                (wpend_reg),
      .rdq_reg                  (rdq_reg),
      .pzq_reg                  (pzq_reg),
      .mro_reg                  (mro_reg),
      .mrpz_reg                 (mrpz_reg),
      .dsp_reg                  (dsp_reg),
      .dsbeats_flat             (dsbeats_flat),
      .dso_reg                  (dso_reg),
      .mwp_reg                  (mwp_reg),
      .mwpz_reg                 (mwpz_reg),
      .mwo_reg                  (mwo_reg),
      .grant_flat               (grant_flat),
      .err_flat                 (err_flat),
      .rsp_reg                  (rsp_reg),
      .rspop_flat               (rspop_flat),
      .rspres_flat              (rspres_flat),
      .fu_reg                   (fu_reg),
      .fucond_flat              (fucond_flat),
      .bclr_reg                 (bclr_reg),
      .tmr_flat                 (tmr_flat),
      .fltp_reg                 (fltp_reg),
      .fltcls_flat              (fltcls_flat),
      .fltol_reg                (fltol_reg),
      .own_flat                 (own_flat),
      .atq_reg                  (atq_reg),
      .atcd_reg                 (atcd_reg),
      .atx_reg                  (atx_reg),
      .atw_reg                  (atw_reg),
      .ld_reg                   (ld_reg),
      .newest_reg               (newest_reg),
      .whole                    (whole),
      .nofwd_reg                (nofwd_reg),
      .wpl_reg                  (wpl_reg),
      .wup_reg                  (wup_reg),
      .keep_reg                 (keep_reg),
      .dslv_reg                 (dslv_reg),
      .dsl_flat                 (dsl_flat)
  );

  mhn_tracker_in u_in (
      .clk           (clk),
      .rst_n         (rst_n),
      .er_node_nid   (er_node_nid),
      .er_quarantined(er_quarantined),
      .er_to_wdata   (er_to_wdata),
      .er_to_compack (er_to_compack),
      .er_to_pull    (er_to_pull),
      .se_rin_valid  (se_rin_valid),
      .se_rin_flit   (se_rin_flit),
      .trk_rin_take  (trk_rin_take),
      .db_din_valid  (db_din_valid),
      .db_din_flit   (db_din_flit),
      .trk_din_take  (trk_din_take),
      .trk_din_to_alu(trk_din_to_alu),
      .trk_flt_valid (trk_flt_valid),
      .trk_flt       (trk_flt),
      .valid_reg     (valid_reg),
      .bi_reg        (bi_reg),
      .pull_reg      (pull_reg),
      .lkpend_reg    (lkpend_reg),
      .lkbusy_reg    (lkbusy_reg),
      .lkdone_reg    (lkdone_reg),
      .isat_reg      (isat_reg),
      .addr_flat     (addr_flat),
      .op_flat       (op_flat),
      .nid_flat      (nid_flat),
      .slot_flat     (slot_flat),
      .stslot_flat   (stslot_flat),
      .atoff_flat    (atoff_flat),
      .dt_nid_flat   (dt_nid_flat),
      .dt_txn_flat   (dt_txn_flat),
      .ack_reg       (ack_reg),
      .ackgot_reg    (ackgot_reg),
      .snp_reg       (snp_reg),
      .wd_reg        (wd_reg),
      .wbeat_flat    (wbeat_flat),
      .wmode_flat    (wmode_flat),
      .rowner_reg    (rowner_reg),
      .wpend_reg     (wpend_reg),
      .rdq_reg       (rdq_reg),
      .pzq_reg       (pzq_reg),
      .mro_reg       (mro_reg),
      .dsp_reg       (dsp_reg),
      .dso_reg       (dso_reg),
      .mwp_reg       (mwp_reg),
      .rsp_reg       (rsp_reg),
      .fucond_flat   (fucond_flat),
      .bclr_reg      (bclr_reg),
      .tmr_flat      (tmr_flat),
      .fltp_reg      (fltp_reg),
      .fltcls_flat   (fltcls_flat),
      .fltol_reg     (fltol_reg),
      .own_flat      (own_flat),
      .atq_reg       (atq_reg),
      .ca_take       (ca_take),
      .ca_idx        (ca_idx),
      .wdi_take      (wdi_take),
      .wdi_idx       (wdi_idx),
      .wdi_bit       (wdi_bit),
      .wdi_last      (wdi_last),
      .wdi_write     (wdi_write),
      .wdi_claim     (wdi_claim),
      .wdi_opz       (wdi_opz),
      .wdi_full      (wdi_full),
      .wq_end        (wq_end),
      .tmr_run       (tmr_run),
      .tmr_exp       (tmr_exp),
      .tmr_wd        (tmr_wd),
      .tmr_pull      (tmr_pull),
      .fl_fire       (fl_fire),
      .fl_idx        (fl_idx),
      .wr_settled    (wr_settled),
      .fu_ready      (fu_ready)
  );

  mhn_tracker_out u_out (
      .clk                 (clk),
      .rst_n               (rst_n),
      .home_nid            (home_nid),
      .l4_go               (l4_go),
      .lk4_trk_reg         (lk4_trk_reg),
      .l4_oq               (l4_oq),
      .st_path             (st_path),
      .r4_block_reg        (r4_block_reg),
      .sf_res_hit          (sf_res_hit),
      .sf_res_presence     (sf_res_presence),
      .sf_res_owner_valid  (sf_res_owner_valid),
      .sf_res_owner        (sf_res_owner),
      .pe_snp_valid        (pe_snp_valid),
      .pe_snp_opcode       (pe_snp_opcode),
      .pe_snp_targets      (pe_snp_targets),
      .pe_snp_fwd          (pe_snp_fwd),
      .st_snp_valid        (st_snp_valid),
      .pe_stash            (trk_pe_stash),
      .pe_stash_slot       (stslot_flat[lk4_trk_reg*`MHN_CSLOT_W+:`MHN_CSLOT_W]),
      .st_snp_opcode       (st_snp_opcode),
      .st_snp_targets      (st_snp_targets),
      .pe_l4_valid         (pe_l4_valid),
      .pe_l4_rd            (pe_l4_rd),
      .pe_l4_pz            (pe_l4_pz),
      .pe_l4_grant         (pe_l4_grant),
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
      .trk_ds_valid        (trk_ds_valid),
      .trk_ds_trk          (trk_ds_trk),
      .trk_ds_line         (trk_ds_line),
      .trk_ds_beats        (trk_ds_beats),
      .trk_ds_tgt          (trk_ds_tgt),
      .trk_ds_txn          (trk_ds_txn),
      .trk_ds_opcode       (trk_ds_opcode),
      .trk_ds_resp         (trk_ds_resp),
      .trk_ds_resp_err     (trk_ds_resp_err),
      .trk_mr_valid        (trk_mr_valid),
      .trk_mr_trk          (trk_mr_trk),
      .trk_mr_addr         (trk_mr_addr),
      .trk_mr_ct           (trk_mr_ct),
      .trk_mr_tgt          (trk_mr_tgt),
      .trk_mr_txn          (trk_mr_txn),
      .trk_mr_resp         (trk_mr_resp),
      .trk_mw_valid        (trk_mw_valid),
      .trk_mw_trk          (trk_mw_trk),
      .trk_mw_addr         (trk_mw_addr),
      .trk_mw_poison_all   (trk_mw_poison_all),
      .trk_mw_owes_resp    (trk_mw_owes_resp),
      .at_slot_avail       (at_slot_avail),
      .trk_at_alloc_valid  (trk_at_alloc_valid),
      .trk_at_alloc_trk    (trk_at_alloc_trk),
      .trk_at_opcode       (trk_at_opcode),
      .trk_at_offset       (trk_at_offset),
      .trk_at_size         (trk_at_size),
      .trk_at_exec_valid   (trk_at_exec_valid),
      .trk_at_exec_trk     (trk_at_exec_trk),
      .ing_rsp_valid       (ing_rsp_valid),
      .ing_rsp_flit        (ing_rsp_flit),
      .trk_ing_rsp_ready   (trk_ing_rsp_ready),
      .m_rsp_flitv         (m_rsp_flitv),
      .m_rsp_flit          (m_rsp_flit),
      .m_rsp_lcrdv         (m_rsp_lcrdv),
      .check_addr          (check_addr),
      .cam_chk             (cam_chk),
      .wr_any              (wr_any),
      .rd_block            (rd_block),
      .pz_alloc            (pz_alloc),
      .sf_pz_addr          (sf_pz_addr),
      .wr_settled          (wr_settled),
      .mi_mw_done_valid    (mi_mw_done_valid),
      .mi_mw_done_trk      (mi_mw_done_trk),
      .mi_mw_rewrite       (mi_mw_rewrite),
      .newest_reg          (newest_reg),
      .whole               (whole),
      .nofwd_reg           (nofwd_reg),
      .wup_reg             (wup_reg),
      .dslv_reg            (dslv_reg),
      .dsl_flat            (dsl_flat),
      .valid_reg           (valid_reg),
      .bownv_reg           (bownv_reg),
      .lpidv_reg           (lpidv_reg),
      .isat_reg            (isat_reg),
      .addr_flat           (addr_flat),
      .op_flat             (op_flat),
      .nid_flat            (nid_flat),
      .txn_flat            (txn_flat),
      .lpid_flat           (lpid_flat),
      .grp_flat            (grp_flat),
      .atoff_flat          (atoff_flat),
      .atsize_flat         (atsize_flat),
      .bpres_flat          (bpres_flat),
      .bown_flat           (bown_flat),
      .dt_nid_flat         (dt_nid_flat),
      .dt_txn_flat         (dt_txn_flat),
      .snp_reg             (snp_reg),
      .bisnp_reg           (bisnp_reg),
      .allocp_reg          (allocp_reg),
      .wd_reg              (wd_reg),
      .rdq_reg             (rdq_reg),
      .pzq_reg             (pzq_reg),
      .mro_reg             (mro_reg),
      .mrpz_reg            (mrpz_reg),
      .dsp_reg             (dsp_reg),
      .dsbeats_flat        (dsbeats_flat),
      .dso_reg             (dso_reg),
      .mwp_reg             (mwp_reg),
      .mwpz_reg            (mwpz_reg),
      .mwo_reg             (mwo_reg),
      .grant_flat          (grant_flat),
      .err_flat            (err_flat),
      .rsp_reg             (rsp_reg),
      .rspop_flat          (rspop_flat),
      .rspres_flat         (rspres_flat),
      .fu_reg              (fu_reg),
      .fucond_flat         (fucond_flat),
      .bclr_reg            (bclr_reg),
      .atq_reg             (atq_reg),
      .atcd_reg            (atcd_reg),
      .atx_reg             (atx_reg),
      .ld_reg              (ld_reg),
      .l4_snp              (l4_snp),
      .l4_mr               (l4_mr),
      .bs_fire             (bs_fire),
      .bs_idx              (bs_idx),
      .chk_fire            (chk_fire),
      .chk_idx             (chk_idx),
      .chk_is_rd           (chk_is_rd),
      .chk_clear           (chk_clear),
      .chk_fwd             (chk_fwd),
      .chk_src             (chk_src),
      .mw_valid            (mw_valid),
      .mw_idx              (mw_idx),
      .ds_valid            (ds_valid),
      .ds_idx              (ds_idx),
      .rs_take             (rs_take),
      .rs_idx              (rs_idx),
      .aq_fire             (aq_fire),
      .aq_idx              (aq_idx),
      .at_cd_go            (at_cd_go),
      .ax_valid            (ax_valid),
      .ax_idx              (ax_idx)
  );

  /* verilator lint_off UNUSEDSIGNAL */
  // The snoop outcome is decoded by the protocol engine and the stash unit,
  // the filter result checks live in the bound checker, and AXI write errors
  // are handled by the memory interface. The L4 valid and the chain links are
  // read by the bound checker.
  wire unused_ok = &{1'b0, lk4_v_reg, next_flat, er_node_valid, sf_init_done, sf_res_trk, sf_res_addr, sf_res_alloc_ok,
                     sf_res_victim_valid, se_done_fwded, se_done_fwd_state,
                     se_done_timeout, mi_mw_done_err, mi_mw_done_cancelled};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
