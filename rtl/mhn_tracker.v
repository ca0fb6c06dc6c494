// Transaction tracker: 128 entries, address CAM, hazard chain, schedulers and timers.

`include "mhn_defs.vh"
`include "mhn_tracker_record.vh"

module mhn_tracker (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire [            `MHN_NID_W-1:0] home_nid,
    input  wire [`MHN_SLOT_N*`MHN_NID_W-1:0] er_node_nid,
    input  wire [           `MHN_SLOT_N-1:0] er_node_valid,
    input  wire [           `MHN_SLOT_N-1:0] er_node_trusted,
    input  wire [           `MHN_SLOT_N-1:0] er_quarantined,
    input  wire [           `MHN_SLOT_N-1:0] quarantine_view,
    output wire [           `MHN_SLOT_N-1:0] trk_timed_out,
    input  wire [             `MHN_TO_W-1:0] er_to_wdata,
    input  wire [             `MHN_TO_W-1:0] er_to_compack,
    input  wire [             `MHN_TO_W-1:0] er_to_pull,
    // ingress
    input  wire                              ing_req_valid,
    input  wire [             `MHN_RQ_W-1:0] ing_req,
    input  wire [                       1:0] ing_pcrd_reserve,
    input  wire                              ing_pcrd_next,
    output wire                              trk_req_accept,
    output wire                              trk_req_retry,
    output wire [              `MHN_TRK_W:0] trk_free_count,
    output wire                              trk_grant_room,
    output wire                              trk_pcrd_release,
    output wire                              trk_owe_valid,
    output wire [           `MHN_SLOT_W-1:0] trk_owe_slot,
    input  wire                              ing_rsp_valid,
    input  wire [            `MHN_RSP_W-1:0] ing_rsp_flit,
    output wire                              trk_ing_rsp_ready,
    output wire                              trk_ing_rsp_sent,
    // lookup pipeline
    input  wire                              sf_init_done,
    output wire                              trk_lk_valid,
    input  wire                              sf_lk_ready,
    output wire [            `MHN_TRK_W-1:0] trk_lk_trk,
    output wire [           `MHN_LINE_W-1:0] trk_lk_addr,
    input  wire [         `MHN_SF_SET_W-1:0] sf_pin_set,
    output wire [          `MHN_SF_WAYS-1:0] trk_pin_ways,
    output wire                              trk_held_valid,
    output wire [         `MHN_SF_WAY_W-1:0] trk_held_way,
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
    input  wire                              sf_res_victim_owner_quar,
    input  wire [          `MHN_CSLOT_W-1:0] sf_res_victim_owner,
    output wire                              trk_upd_valid,
    output wire                              trk_upd_line_valid,
    output wire [          `MHN_CSLOT_N-1:0] trk_upd_presence,
    output wire                              trk_upd_owner_valid,
    output wire [          `MHN_CSLOT_W-1:0] trk_upd_owner,
    input  wire                              sf_rel_busy,
    input  wire                              sf_pz_valid,
    input  wire [           `MHN_LINE_W-1:0] sf_pz_addr,
    output wire                              trk_pz_ready,
    output wire                              trk_pz_room,
    output wire                              trk_pz_batch_room,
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
    input  wire                              snp_out_valid,
    input  wire [            `MHN_SNP_W-1:0] snp_out_flit,
    input  wire                              se_fwd_expiry_valid,
    input  wire [            `MHN_TRK_W-1:0] se_fwd_expiry_trk,
    output wire [            `MHN_TRK_N-1:0] trk_done_hold,
    input  wire                              s_rsp_snp_flitv,
    input  wire [            `MHN_RSP_W-1:0] s_rsp_snp_flit,
    input  wire                              s_dat_flitv,
    input  wire [            `MHN_DAT_W-1:0] s_dat_flit,
    input  wire                              ack_rin_valid,
    input  wire [       `MHN_ACK_WAIT_W-1:0] ack_rin_wait,
    input  wire [            `MHN_RSP_W-1:0] ack_rin_flit,
    output wire                              trk_rin_take,
    // data buffer
    input  wire                              db_din_head,
    input  wire [               `MHN_TO_W:0] db_din_age,
    input  wire [               `MHN_TO_W:0] db_din_behind_age,
    output wire                              trk_din_hold,
    input  wire                              db_din_valid,
    input  wire [            `MHN_DAT_W-1:0] db_din_flit,
    output wire                              trk_din_take,
    output wire                              trk_din_to_alu,
    output wire                              trk_din_first_beat,
    output wire                              trk_alloc_valid,
    output wire [            `MHN_TRK_W-1:0] trk_alloc_trk,
    output wire                              trk_clear_valid,
    output wire [            `MHN_TRK_W-1:0] trk_clear_trk,
    output wire                              trk_ds_valid,
    output wire [            `MHN_TRK_W-1:0] trk_ds_trk,
    output wire [            `MHN_TRK_W-1:0] trk_ds_line,
    output wire [                       1:0] trk_ds_beats,
    output wire [            `MHN_NID_W-1:0] trk_ds_tgt,
    output wire [            `MHN_TXN_W-1:0] trk_ds_txn,
    output wire [         `MHN_DAT_OP_W-1:0] trk_ds_opcode,
    output wire [             `MHN_ST_W-1:0] trk_ds_resp,
    output wire [                       3:0] trk_ds_resp_err,
    input  wire                              db_ds_done_valid,
    input  wire [            `MHN_TRK_W-1:0] db_ds_done_trk,
    output wire [            `MHN_TRK_N-1:0] trk_pu_lines,
    output wire                              trk_cp_valid,
    output wire [            `MHN_TRK_W-1:0] trk_cp_src,
    output wire [            `MHN_TRK_W-1:0] trk_cp_dst,
    output wire [            `MHN_TRK_N-1:0] trk_cp_stale_lines,
    input  wire                              db_cp_ready,
    input  wire                              db_cp_done_valid,
    input  wire [            `MHN_TRK_W-1:0] db_cp_done_trk,
    input  wire [            `MHN_TRK_W-1:0] db_cp_done_src,
    // memory interface
    output wire                              trk_mr_valid,
    output wire [            `MHN_TRK_W-1:0] trk_mr_trk,
    output wire [           `MHN_LINE_W-1:0] trk_mr_addr,
    output wire                              trk_mr_ct,
    output wire [            `MHN_NID_W-1:0] trk_mr_tgt,
    output wire [            `MHN_TXN_W-1:0] trk_mr_txn,
    output wire [             `MHN_ST_W-1:0] trk_mr_resp,
    output wire [         `MHN_REQ_OP_W-1:0] trk_mr_opcode,
    output wire [            `MHN_TXN_W-1:0] trk_mr_req_txn,
    input  wire                              mi_mr_done_valid,
    input  wire [            `MHN_TRK_W-1:0] mi_mr_done_trk,
    input  wire [                       1:0] mi_mr_done_err,
    input  wire [                       3:0] mi_mr_done_beat_err,
    input  wire                              mi_mr_done_ct,
    input  wire [                       1:0] mi_mr_done_sent,
    output wire                              trk_mw_valid,
    output wire [            `MHN_TRK_W-1:0] trk_mw_trk,
    output wire [           `MHN_LINE_W-1:0] trk_mw_addr,
    output wire                              trk_mw_poison_all,
    output wire                              trk_mw_owes_resp,
    output wire [            `MHN_TRK_N-1:0] trk_mw_match,
    output wire [         `MHN_REQ_OP_W-1:0] trk_mw_opcode,
    output wire [            `MHN_TXN_W-1:0] trk_mw_txn,
    input  wire                              mi_mw_done_valid,
    input  wire [            `MHN_TRK_W-1:0] mi_mw_done_trk,
    input  wire [                       1:0] mi_mw_done_err,
    input  wire                              mi_mw_done_cancelled,
    input  wire [            `MHN_TRK_N-1:0] mi_mw_rewrite,
    input  wire                              mi_mw_error_valid,
    input  wire [            `MHN_TRK_W-1:0] mi_mw_error_trk,
    input  wire [                       1:0] mi_mw_error_resp,
    // atomics
    input  wire                              at_slot_avail,
    output wire                              trk_at_alloc_valid,
    output wire [            `MHN_TRK_W-1:0] trk_at_alloc_trk,
    output wire [         `MHN_REQ_OP_W-1:0] trk_at_opcode,
    output wire [                       5:0] trk_at_offset,
    output wire [                       2:0] trk_at_size,
    output wire                              trk_at_exec_valid,
    output wire [            `MHN_TRK_W-1:0] trk_at_exec_trk,
    output wire                              trk_at_exec_skip,
    output wire [              `MHN_TRK_N-1:0] trk_atomic_lines,
    output wire [              `MHN_TRK_N-1:0] trk_poison_read_lines,
    output wire [              `MHN_TRK_N-1:0] trk_pull_lines,
    output wire                              trk_at_check_valid,
    output wire [            `MHN_TRK_W-1:0] trk_at_check_trk,
    input  wire                              at_check_valid,
    input  wire [            `MHN_TRK_W-1:0] at_check_trk,
    input  wire                              at_check_poison,
    input  wire                              at_done_valid,
    input  wire [            `MHN_TRK_W-1:0] at_done_trk,
    input  wire                              at_done_poison,
    input  wire                              at_done_unchanged,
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
    output wire                              trk_pe_retry_ok,
    output wire                              trk_pe_plain,
    output wire                              trk_pe_slot_short,
    output wire                              trk_pe_pace_short,
    input  wire                              pe_redo,
    input  wire                              pe_retry,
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
    output wire [            `MHN_FLT_W-1:0] trk_flt,
    output wire                              trk_ack_flt_valid,
    output wire [            `MHN_FLT_W-1:0] trk_ack_flt
);

  localparam integer N = `MHN_TRK_N;

  // INTERNAL NETS
  wire [              `MHN_TRK_W-1:0] replay_index_next;
  wire [              `MHN_TRK_W-1:0] l3_index_next;
  wire [              `MHN_TRK_W-1:0] l3_trk_reg;
  wire [              `MHN_TRK_W-1:0] response_index;
  wire [              `MHN_TRK_W-1:0] fault_index;
  wire [             `MHN_LINE_W-1:0] replay_record_addr;
  wire [             `MHN_LINE_W-1:0] l3_record_addr;
  wire [           `MHN_REQ_OP_W-1:0] l3_record_opcode;
  wire [           `MHN_REQ_OP_W-1:0] l3_record_pull_opcode;
  wire [             `MHN_SLOT_W-1:0] l3_record_slot;
  wire [            `MHN_CSLOT_W-1:0] l3_record_stash_slot;
  /* verilator lint_off UNUSEDSIGNAL */  // the L4 word is read only in the fields its users need
  wire [               `MHN_TR_W-1:0] l4_record;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [             `MHN_LINE_W-1:0] snoop_record_addr;
  wire [           `MHN_REQ_OP_W-1:0] snoop_record_opcode;
  wire [              `MHN_TXN_W-1:0] snoop_record_txn;
  wire [             `MHN_LINE_W-1:0] check_record_addr;
  wire [              `MHN_NID_W-1:0] check_record_target_nid;
  wire [              `MHN_TXN_W-1:0] check_record_target_txn;
  wire [           `MHN_REQ_OP_W-1:0] check_record_opcode;
  wire [              `MHN_TXN_W-1:0] check_record_txn;
  wire [             `MHN_LINE_W-1:0] memory_write_record_addr;
  wire [              `MHN_NID_W-1:0] data_send_record_target_nid;
  wire [              `MHN_TXN_W-1:0] data_send_record_target_txn;
  wire [              `MHN_NID_W-1:0] response_record_nid;
  wire [              `MHN_TXN_W-1:0] response_record_txn;
  wire [              `MHN_NID_W-1:0] response_record_target_nid;
  wire [              `MHN_TXN_W-1:0] response_record_target_txn;
  wire [             `MHN_SLOT_W-1:0] response_record_slot;
  wire [              `MHN_GRP_W-1:0] response_record_stash_group;
  wire [           `MHN_REQ_OP_W-1:0] atomic_record_opcode;
  wire [                         5:0] atomic_record_offset;
  wire [                         2:0] atomic_record_size;
  wire [             `MHN_LINE_W-1:0] compack_record_addr;
  wire [           `MHN_REQ_OP_W-1:0] compack_record_opcode;
  wire [              `MHN_TXN_W-1:0] compack_record_txn;
  wire [              `MHN_NID_W-1:0] compack_record_target_nid;
  wire [              `MHN_NID_W-1:0] write_data_record_nid;
  wire                                write_data_record_atomic_beat;
  wire [             `MHN_LINE_W-1:0] fault_record_addr;
  wire [           `MHN_REQ_OP_W-1:0] fault_record_opcode;
  wire [              `MHN_NID_W-1:0] fault_record_nid;
  wire [              `MHN_TXN_W-1:0] fault_record_txn;
  wire [              `MHN_NID_W-1:0] fault_record_target_nid;
  wire [              `MHN_TRK_N-1:0] compack_expected_reg;
  wire [              `MHN_TRK_N-1:0] compack_received_reg;
  wire [              `MHN_TRK_N-1:0] compack_timer_started_reg;
  wire [              `MHN_TRK_N-1:0] compack_open_reg;
  wire [              `MHN_TRK_N-1:0] forward_open_reg;
  wire [              `MHN_TRK_N-1:0] forward_close;
  wire [              `MHN_TRK_N-1:0] forward_answer_fwded;
  wire [              `MHN_TRK_N-1:0] timer_head_start;
  wire [              `MHN_TRK_N-1:0] unexpected_ack_set;
  wire                                compack_in_phase;
  wire                                forward_send;
  wire [              `MHN_TRK_W-1:0] forward_send_index;
  wire                                grant_start;
  wire [              `MHN_TRK_W-1:0] grant_start_index;
  wire                                send_start;
  wire                                read_start;
  wire [              `MHN_TRK_N-1:0] active_reg;
  wire [  `MHN_TRK_N*`MHN_LINE_W-1:0] addr_flat;
  wire [              `MHN_TRK_W-1:0] alloc_index;
  wire [              `MHN_TRK_N-1:0] line_clear_queued_reg;
  wire                                line_clear_fire;
  wire [              `MHN_TRK_N-1:0] line_clear_grant;
  wire                                atomic_slot_fire;
  wire [              `MHN_TRK_N-1:0] atomic_slot_grant;
  wire [              `MHN_TRK_N-1:0] atomic_compdata_go;
  wire [              `MHN_TRK_N-1:0] atomic_compdata_wanted_reg;
  wire [              `MHN_TRK_N-1:0] atomic_slot_wanted_reg;
  wire [              `MHN_TRK_N-1:0] atomic_running_reg;
  wire [              `MHN_TRK_N-1:0] atomic_exec_wanted_reg;
  wire [              `MHN_TRK_N-1:0] atomic_exec_grant;
  wire                                atomic_exec_fire;
  wire [              `MHN_TRK_N-1:0] atomic_check_wanted_reg;
  wire [              `MHN_TRK_N-1:0] atomic_check_running_reg;
  wire [              `MHN_TRK_N-1:0] atomic_check_grant;
  wire                                atomic_check_fire;
  wire [              `MHN_TRK_N-1:0] posted_writes_clear_reg;
  wire                                victim_alloc;
  wire                                victim_owner_lost;
  wire [              `MHN_TRK_W-1:0] spare_index;
  wire [              `MHN_TRK_N-1:0] home_entry_reg;
  wire [              `MHN_TRK_N-1:0] back_invalidation_queued_reg;
  wire [ `MHN_TRK_N*`MHN_CSLOT_W-1:0] victim_owner_flat;
  wire [              `MHN_TRK_N-1:0] victim_owner_valid_reg;
  wire [ `MHN_TRK_N*`MHN_CSLOT_N-1:0] victim_presence_flat;
  wire                                back_invalidation_fire;
  wire [              `MHN_TRK_N-1:0] back_invalidation_grant;
  wire [              `MHN_TRK_W-1:0] compack_index;
  wire                                compack_take;
  wire [              `MHN_TRK_N-1:0] check_match;
  wire [              `MHN_TRK_N-1:0] lookup_match;
  wire [              `MHN_TRK_N-1:0] request_match;
  wire [              `MHN_TRK_N-1:0] set_match;
  wire [              `MHN_TRK_N-1:0] victim_match;
  wire                                chained;
  wire [              `MHN_TRK_W-1:0] check_pick_index;
  wire [             `MHN_LINE_W-1:0] check_addr;
  wire                                check_clear;
  wire                                check_fire;
  wire [              `MHN_TRK_N-1:0] check_grant;
  wire                                check_is_read;
  wire                                check_forward;
  wire                                check_copy;
  wire                                l4_owner_discarded;
  wire [              `MHN_TRK_N-1:0] owner_discarded_reg;
  wire [              `MHN_TRK_N-1:0] pull_discard_mark;
  wire [              `MHN_TRK_W-1:0] forward_source;
  wire [              `MHN_TRK_N-1:0] post_match;
  wire [              `MHN_TRK_N-1:0] newest_post_reg;
  wire [              `MHN_TRK_N-1:0] line_whole;
  wire [              `MHN_TRK_N-1:0] forward_blocked_reg;
  wire [              `MHN_TRK_N-1:0] forward_source_busy_reg;
  wire [              `MHN_TRK_N-1:0] send_other_line_reg;
  wire [   `MHN_TRK_N*`MHN_TRK_W-1:0] send_line_index_flat;
  wire                                write_data_full;
  wire [              `MHN_TRK_N-1:0] data_send_grant;
  wire                                data_send_fire;
  wire [            `MHN_TRK_N*2-1:0] data_send_beats_flat;
  wire [              `MHN_TRK_N-1:0] data_send_outstanding_reg;
  wire [              `MHN_TRK_N-1:0] data_send_queued_reg;
  wire [            `MHN_TRK_N*2-1:0] response_error_flat;
  wire [            `MHN_TRK_N*4-1:0] beat_error_limit_flat;
  wire [              `MHN_TRK_N-1:0] expect_compack_reg;
  wire [              `MHN_TRK_N-1:0] dirty_claim_set;
  wire [              `MHN_TRK_N-1:0] write_data_timeout_set;
  wire [              `MHN_TRK_N-1:0] compack_timeout_set;
  wire [              `MHN_TRK_N-1:0] pull_timeout_set;
  wire [            `MHN_TRK_N*2-1:0] owner_lost_add_flat;
  wire [              `MHN_TRK_N-1:0] fault_pending;
  wire [              `MHN_TRK_N-1:0] compack_timeout_pending;
  wire [              `MHN_TRK_N-1:0] pull_timeout_pending;
  wire                                late_ack_convert;
  wire [              `MHN_FLT_W-1:0] late_ack_record;
  wire [              `MHN_TRK_N-1:0] followup_ready;
  wire [              `MHN_TRK_N-1:0] followup_waiting_reg;
  wire [            `MHN_TRK_N*2-1:0] followup_condition_flat;
  wire [    `MHN_TRK_N*`MHN_ST_W-1:0] granted_state_flat;
  wire [              `MHN_TRK_N-1:0] head_reg;
  wire [              `MHN_TRK_N-1:0] is_atomic_reg;
  wire [              `MHN_TRK_N-1:0] atomic_data_reg;
  wire [              `MHN_TRK_N-1:0] write_unique_full_reg;
  wire [              `MHN_TRK_N-1:0] full_stash_reg;
  wire [              `MHN_TRK_N-1:0] copy_back_reg;
  wire [              `MHN_TRK_N-1:0] cancel_allowed_reg;
  wire                                l4;
  wire                                l4_go;
  wire                                l4_memory_read;
  wire                                l4_owner_quarantined;
  wire                                l4_engine_go;
  wire                                l4_redo;
  wire                                l4_requester_quarantined;
  wire                                l4_pull_quarantined;
  wire                                l4_quarantined_end;
  wire                                l4_retry;
  wire                                l4_requester_end;
  wire [              `MHN_TRK_N-1:0] credited_reg;
  wire [              `MHN_TRK_N-1:0] response_stashee_reg;
  wire                                l4_snoop;
  wire [              `MHN_TRK_N-1:0] atomic_line_loaded_reg;
  wire [              `MHN_TRK_W-1:0] l4_trk_reg;
  wire                                l4_valid_reg;
  wire                                plain_room;
  wire                                bi_room;
  wire [                         4:0] data_held;
  wire                                sweep_room;
  /* verilator lint_off UNUSEDSIGNAL */  // read by the bound checker only
  wire [                  `MHN_TRK_W:0] sweep_count_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */  // read by the bound checker
  wire [                         3:0] slot_claims_reg;
  wire [                         3:0] credit_owed;
  wire [                         3:0] credit_reserve;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                                lookup_fire;
  wire [              `MHN_TRK_N-1:0] lookup_busy_reg;
  wire [              `MHN_TRK_N-1:0] lookup_done_reg;
  wire [              `MHN_TRK_N-1:0] lookup_pending_reg;
  wire [             `MHN_LINE_W-1:0] lookup_addr;
  wire [              `MHN_TRK_N-1:0] stash_lpid_valid_reg;
  wire [              `MHN_TRK_N-1:0] memory_read_outstanding_reg;
  wire [              `MHN_TRK_N-1:0] memory_read_for_poison_reg;
  wire [              `MHN_TRK_N-1:0] memory_write_grant;
  wire                                memory_write_fire;
  wire [              `MHN_TRK_N-1:0] memory_write_outstanding_reg;
  wire [              `MHN_TRK_N-1:0] memory_write_held_reg;
  wire [              `MHN_TRK_N-1:0] memory_write_queued_reg;
  wire [              `MHN_TRK_N-1:0] memory_write_poisoned_reg;
  wire [   `MHN_TRK_N*`MHN_TRK_W-1:0] successor_flat;
  wire [              `MHN_TRK_N-1:0] successor_valid_reg;
  wire [ `MHN_TRK_N*`MHN_CSLOT_W-1:0] recorded_owner_flat;
  wire [              `MHN_TRK_N-1:0] credit_release_grant;
  wire                                credit_release_fire;
  wire [              `MHN_TRK_N-1:0] credit_release_pending_reg;
  wire [              `MHN_TRK_N-1:0] pull_reg;
  wire                                sweep_alloc;
  wire [              `MHN_TRK_N-1:0] poison_write_queued_reg;
  wire                                l4_read_blocked_reg;
  wire                                l4_expect_compack_reg;
  wire [              `MHN_TRK_N-1:0] read_blocker;
  wire [              `MHN_TRK_N-1:0] memory_read_queued_reg;
  wire [              `MHN_TRK_N-1:0] head_release;
  wire                                replay_any;
  wire [              `MHN_TRK_N-1:0] requester_owner_reg;
  wire [              `MHN_TRK_N-1:0] replay_grant;
  wire [             `MHN_LINE_W-1:0] request_line;
  wire [              `MHN_TRK_N-1:0] response_grant;
  wire                                response_take;
  wire [              `MHN_TRK_N-1:0] response_queued_reg;
  wire [`MHN_TRK_N*`MHN_RSP_OP_W-1:0] response_opcode_flat;
  wire [    `MHN_TRK_N*`MHN_ST_W-1:0] response_state_flat;
  wire [            `MHN_TRK_N*3-1:0] chain_position_flat;
  wire [  `MHN_TRK_N*`MHN_SLOT_W-1:0] slot_flat;
  wire [              `MHN_TRK_N-1:0] snoop_outstanding_reg;
  wire                                stash_path;
  wire                                stash_hold_way;
  wire                                stash_victim_clear;
  wire [              `MHN_TRK_N-1:0] stash_ok_reg;
  wire [ `MHN_TRK_N*`MHN_CSLOT_W-1:0] stash_slot_flat;
  wire                                tail_release;
  wire [                         2:0] tail_position;
  wire [              `MHN_TRK_N-1:0] tail_match;
  wire [              `MHN_TRK_N-1:0] timer_expired;
  wire [    `MHN_TRK_N*`MHN_TO_W-1:0] timer_flat;
  wire [              `MHN_TRK_N-1:0] timer_pull;
  wire [              `MHN_TRK_N-1:0] timer_run;
  wire [              `MHN_TRK_N-1:0] timer_write_data;
  wire [              `MHN_TRK_N-1:0] trusted_reg;
  wire [              `MHN_TRK_N-1:0] valid_reg;
  wire                                victim_chained;
  wire [              `MHN_TRK_N-1:0] victim_head;
  wire [              `MHN_TRK_W-1:0] victim_head_index;
  wire                                victim_is_new;
  wire [                         2:0] victim_head_position;
  wire [`MHN_TRK_N*`MHN_SF_WAY_W-1:0] way_flat;
  wire [              `MHN_TRK_N-1:0] way_valid_reg;
  wire [            `MHN_TRK_N*2-1:0] write_beats_flat;
  wire [              `MHN_TRK_N-1:0] write_data_expected_reg;
  wire [                         1:0] write_data_beat_bit;
  wire                                write_data_claim;
  wire [              `MHN_TRK_W-1:0] write_data_index;
  wire                                write_data_last;
  wire                                write_data_operand_poison;
  wire                                write_data_take;
  wire                                write_data_write;
  wire [            `MHN_TRK_N*2-1:0] write_mode_flat;
  wire [              `MHN_TRK_N-1:0] write_waits_snoop_reg;
  wire [              `MHN_TRK_N-1:0] quarantine_wait_end;
  wire [              `MHN_TRK_N-1:0] write_in_flight;
  wire [              `MHN_TRK_N-1:0] writes_settled;
  wire [              `MHN_TRK_N-1:0] pull_lookup_wanted_reg;
  wire [              `MHN_TRK_N-1:0] pulled_write_reg;
  wire [              `MHN_TRK_N-1:0] pull_filled_reg;
  wire                                pull_lookup_fire;
  wire [              `MHN_TRK_N-1:0] pull_lookup_grant;
  wire [              `MHN_TRK_W-1:0] pull_lookup_index;

  wire [              `MHN_TRK_N-1:0] write_without_data_reg;
  wire [              `MHN_TRK_N-1:0] dirty_snoop_data_reg;

  // WRITE ERRORS FOR PERSISTS
  // The first failing B of a posted write is taken one cycle late, and its
  // line is compared with every entry, so the persists of the line count it.
  // The write stays in the CAM until the B of its rewrite, so it is still
  // posted in that cycle.
  reg                                 write_error_valid_reg;
  reg  [              `MHN_TRK_W-1:0] write_error_trk_reg;
  reg  [                         1:0] write_error_resp_reg;
  wire [              `MHN_TRK_N-1:0] write_error_match;
  wire [             `MHN_LINE_W-1:0] write_error_addr;

  always @(posedge clk) begin
    if (!rst_n) begin
      write_error_valid_reg <= 1'b0;
    end else begin
      write_error_valid_reg <= mi_mw_error_valid;
    end
  end

  always @(posedge clk) begin
    if (mi_mw_error_valid) begin
      write_error_trk_reg  <= mi_mw_error_trk;
      write_error_resp_reg <= mi_mw_error_resp;
    end
  end

  wire [              `MHN_TRK_W-1:0] write_error_read_index = mi_mw_error_valid ? mi_mw_error_trk : write_error_trk_reg;

  // ADDRESS COMPARES
  mhn_tracker_cam u_cam (
      .entry_addr  (addr_flat),
      .req_addr    (request_line),
      .victim_addr (sf_res_victim_addr),
      .lookup_addr (lookup_addr),
      .check_addr  (check_addr),
      .post_addr   (trk_mw_addr),
      .error_addr  (write_error_addr),
      .pin_set     (sf_pin_set),
      .req_match   (request_match),
      .victim_match(victim_match),
      .look_match  (lookup_match),
      .check_match (check_match),
      .post_match  (post_match),
      .error_match (write_error_match),
      .set_match   (set_match)
  );

  assign trk_mw_match = post_match;

  // POSTED WRITE REQUEST FIELDS
  // The opcode and TxnID of a post follow it a cycle later, read at the
  // registered index, so the memory write pick drives no record multiplexer
  // for them.
  reg [`MHN_TRK_W-1:0] memory_write_post_reg;

  always @(posedge clk) begin
    if (trk_mw_valid) begin
      memory_write_post_reg <= trk_mw_trk;
    end
  end

  // POSTED LINES
  // A poison rewrite counts as a write from its read on. Reads also wait for
  // queued poison rewrites, so no read passes a line marked for poisoning.
  assign write_in_flight   = valid_reg & (memory_write_outstanding_reg | memory_write_queued_reg | (memory_read_outstanding_reg & memory_read_for_poison_reg));
  assign read_blocker = write_in_flight | (valid_reg & poison_write_queued_reg);

  // RELEASE
  wire [N-1:0] entry_busy = compack_expected_reg | snoop_outstanding_reg | back_invalidation_queued_reg | line_clear_queued_reg | write_data_expected_reg | write_waits_snoop_reg | memory_read_queued_reg |
      poison_write_queued_reg | memory_read_outstanding_reg | data_send_queued_reg | data_send_outstanding_reg | memory_write_queued_reg | response_queued_reg | followup_waiting_reg | lookup_pending_reg | lookup_busy_reg |
      fault_pending | atomic_slot_wanted_reg | atomic_compdata_wanted_reg | atomic_exec_wanted_reg | atomic_running_reg | pull_lookup_wanted_reg |
      atomic_check_wanted_reg | atomic_check_running_reg;
  assign head_release = valid_reg & active_reg & head_reg & lookup_done_reg & ~entry_busy;

  // PULLED WRITEUNIQUE*STASH
  // The second lookup starts once R's data and every snoop answer are in and
  // the line is whole.
  mhn_rr_arbiter #(
      .N(N),
      .W(`MHN_TRK_W)
  ) u_pick_pull_lookup (
      .clk(clk),
      .rst_n(rst_n),
      .request    (valid_reg & pull_lookup_wanted_reg & ~write_data_expected_reg & ~snoop_outstanding_reg & ~write_waits_snoop_reg &
                   (line_whole | pull_filled_reg)),
      .take(pull_lookup_fire),
      .grant_valid(pull_lookup_fire),
      .grant(pull_lookup_grant),
      .grant_index(pull_lookup_index)
  );

  // DISCARDED OWNER DATA
  // A WriteUniqueFull that discarded an owner's dirty copy has every chunk R
  // did not fully write poisoned in its line as the line is posted, or when
  // a pull would start to make it whole.
  assign trk_pu_lines = (owner_discarded_reg & ~line_whole &
      (memory_write_fire ? memory_write_grant : {`MHN_TRK_N{1'b0}})) | pull_discard_mark;

  // A quarantined end or a retry writes nothing and holds no way.
  assign l4_requester_end   = l4_requester_quarantined | l4_retry;
  assign l4_quarantined_end = l4_requester_end | l4_pull_quarantined;

  // A quarantined owner found at L4 gets its line posted poisoned first.
  assign l4_owner_quarantined = l4_engine_go & sf_res_hit & sf_res_owner_quar;

  // So does the line of a victim whose owner is quarantined.
  assign victim_owner_lost = victim_alloc & sf_res_victim_owner_quar;

  // PROTOCOL CREDIT OWED FOR A RETRY AT L4
  // The ingress counts the credit once the RetryAck is taken for m_rsp, as
  // it does for its own.
  wire response_retry;
  reg owe_valid_reg;
  reg [`MHN_SLOT_W-1:0] owe_slot_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      owe_valid_reg <= 1'b0;
      owe_slot_reg  <= {`MHN_SLOT_W{1'b0}};
    end else begin
      owe_valid_reg <= response_take & response_retry;
      owe_slot_reg  <= response_record_slot;
    end
  end
  assign trk_owe_valid = owe_valid_reg;
  assign trk_owe_slot  = owe_slot_reg;

  // FILTER UPDATE
  // A stash that takes a victim's way frees it; the engine writes nothing then.
  assign trk_atomic_lines     = is_atomic_reg;
  assign trk_poison_read_lines = memory_read_for_poison_reg;
  // the read or copy that makes a pulled write's line whole for its stashee
  assign trk_pull_lines       = pulled_write_reg & ~pull_filled_reg & ~memory_read_for_poison_reg;
  assign trk_upd_valid        = pe_upd_valid | stash_victim_clear;
  assign trk_upd_line_valid   = pe_upd_valid & pe_upd_line_valid;
  assign trk_upd_presence     = pe_upd_valid ? pe_upd_presence : {`MHN_CSLOT_N{1'b0}};
  assign trk_upd_owner_valid  = pe_upd_valid & pe_upd_owner_valid;
  assign trk_upd_owner        = pe_upd_owner;


  mhn_tracker_front u_front (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .er_node_trusted         (er_node_trusted),
      .er_quarantined          (quarantine_view),
      .ing_req_valid           (ing_req_valid),
      .ing_req                 (ing_req),
      .plain_room              (plain_room),
      .trk_req_accept          (trk_req_accept),
      .trk_req_retry           (trk_req_retry),
      .trk_free_count          (trk_free_count),
      .trk_pcrd_release        (trk_pcrd_release),
      .request_line            (request_line),
      .trk_lk_valid            (trk_lk_valid),
      .sf_lk_ready             (sf_lk_ready),
      .trk_lk_trk              (trk_lk_trk),
      .trk_lk_addr             (trk_lk_addr),
      .trk_pin_ways            (trk_pin_ways),
      .trk_held_valid          (trk_held_valid),
      .trk_held_way            (trk_held_way),
      .sf_res_valid            (sf_res_valid),
      .sf_res_hit              (sf_res_hit),
      .sf_res_presence         (sf_res_presence),
      .sf_res_alloc_ok         (sf_res_alloc_ok),
      .sf_res_victim_valid     (sf_res_victim_valid),
      .sf_res_victim_addr      (sf_res_victim_addr),
      .sf_pz_valid             (sf_pz_valid),
      .sf_pz_addr              (sf_pz_addr),
      .trk_pz_ready            (trk_pz_ready),
      .bi_room                 (bi_room),
      .sweep_room              (sweep_room),
      .trk_pe_valid            (trk_pe_valid),
      .trk_pe_trk              (trk_pe_trk),
      .trk_pe_opcode           (trk_pe_opcode),
      .trk_pe_slot             (trk_pe_slot),
      .trk_pe_trusted          (trk_pe_trusted),
      .trk_pe_stash            (trk_pe_stash),
      .trk_pe_pull             (trk_pe_pull),
      .trk_pe_bi_free          (trk_pe_bi_free),
      .trk_pe_bi_valid         (trk_pe_bi_valid),
      .trk_pe_bi_trk           (trk_pe_bi_trk),
      .trk_pe_retry_ok         (trk_pe_retry_ok),
      .trk_pe_plain            (trk_pe_plain),
      .pe_redo                 (pe_redo),
      .pe_retry                (pe_retry),
      .pe_bi_valid             (pe_bi_valid),
      .trk_st_valid            (trk_st_valid),
      .trk_st_trk              (trk_st_trk),
      .trk_st_opcode           (trk_st_opcode),
      .trk_st_ok               (trk_st_ok),
      .trk_st_slot             (trk_st_slot),
      .trk_alloc_valid         (trk_alloc_valid),
      .trk_alloc_trk           (trk_alloc_trk),
      .trk_clear_valid         (trk_clear_valid),
      .trk_clear_trk           (trk_clear_trk),
      .lookup_addr             (lookup_addr),
      .request_match           (request_match),
      .victim_match            (victim_match),
      .lookup_match            (lookup_match),
      .set_match               (set_match),
      .valid_reg               (valid_reg),
      .active_reg              (active_reg),
      .head_reg                (head_reg),
      .successor_valid_reg     (successor_valid_reg),
      .chain_position_flat     (chain_position_flat),
      .lookup_pending_reg      (lookup_pending_reg),
      .lookup_busy_reg         (lookup_busy_reg),
      .lookup_done_reg         (lookup_done_reg),
      .way_valid_reg           (way_valid_reg),
      .way_flat                (way_flat),
      .pull_reg                (pull_reg),
      .credited_reg            (credited_reg),
      .credit_release_pending_reg(credit_release_pending_reg),
      .line_clear_queued_reg   (line_clear_queued_reg),
      .trusted_reg             (trusted_reg),
      .expect_compack_reg      (expect_compack_reg),
      .stash_ok_reg            (stash_ok_reg),
      .replay_index_next       (replay_index_next),
      .l3_index_next           (l3_index_next),
      .l3_trk_reg              (l3_trk_reg),
      .replay_record_addr      (replay_record_addr),
      .l3_record_addr          (l3_record_addr),
      .l3_record_opcode        (l3_record_opcode),
      .l3_record_pull_opcode   (l3_record_pull_opcode),
      .l3_record_slot          (l3_record_slot),
      .l3_record_stash_slot    (l3_record_stash_slot),
      .l4_record               (l4_record),
      .read_blocker            (read_blocker),
      .head_release            (head_release),
      .alloc_index             (alloc_index),
      .chained                 (chained),
      .tail_release            (tail_release),
      .tail_match              (tail_match),
      .tail_position           (tail_position),
      .victim_is_new           (victim_is_new),
      .lookup_fire             (lookup_fire),
      .replay_any              (replay_any),
      .replay_grant            (replay_grant),
      .l4_valid_reg            (l4_valid_reg),
      .l4_trk_reg              (l4_trk_reg),
      .l4                      (l4),
      .l4_requester_quarantined(l4_requester_quarantined),
      .l4_pull_quarantined     (l4_pull_quarantined),
      .l4_redo                 (l4_redo),
      .l4_retry                (l4_retry),
      .l4_go                   (l4_go),
      .l4_engine_go            (l4_engine_go),
      .stash_path              (stash_path),
      .stash_hold_way          (stash_hold_way),
      .stash_victim_clear      (stash_victim_clear),
      .l4_read_blocked_reg     (l4_read_blocked_reg),
      .l4_expect_compack_reg   (l4_expect_compack_reg),
      .victim_alloc            (victim_alloc),
      .spare_index             (spare_index),
      .victim_head             (victim_head),
      .victim_chained          (victim_chained),
      .victim_head_index       (victim_head_index),
      .victim_head_position    (victim_head_position),
      .sweep_alloc             (sweep_alloc),
      .line_clear_fire         (line_clear_fire),
      .line_clear_grant        (line_clear_grant),
      .credit_release_fire     (credit_release_fire),
      .credit_release_grant    (credit_release_grant)
  );

  assign trk_pz_room = sweep_room;

  // CREDITED RESERVE AND OPERAND SLOT CLAIMS
  mhn_tracker_reserve u_reserve (
      .clk             (clk),
      .rst_n           (rst_n),
      .valid_reg       (valid_reg),
      .credited_reg    (credited_reg),
      .lookup_done_reg (lookup_done_reg),
      .pull_reg        (pull_reg),
      .is_atomic_reg   (is_atomic_reg),
      .ing_req_valid   (ing_req_valid),
      .ing_req_credited(ing_req[`MHN_RQ_CREDITED]),
      .ing_pcrd_reserve(ing_pcrd_reserve),
      .ing_pcrd_next   (ing_pcrd_next),
      .free_count      (trk_free_count),
      .sweep_busy      (sf_rel_busy),
      .sweep_alloc     (sweep_alloc),
      .spare_index     (spare_index),
      .l3_trk_reg      (l3_trk_reg),
      .l4_engine_go    (l4_engine_go),
      .at_done_valid   (at_done_valid),
      .atomic_slot_fire(atomic_slot_fire),
      .data_held       (data_held),
      .plain_room      (plain_room),
      .bi_room         (bi_room),
      .sweep_room      (sweep_room),
      .batch_room      (trk_pz_batch_room),
      .grant_room      (trk_grant_room),
      .sweep_count_reg (sweep_count_reg),
      .slot_short      (trk_pe_slot_short),
      .pace_short      (trk_pe_pace_short),
      .slot_claims_reg (slot_claims_reg),
      .credit_owed     (credit_owed),
      .credit_reserve  (credit_reserve)
  );

  mhn_tracker_chain u_chain (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .req_accept                  (trk_req_accept),
      .alloc_index                 (alloc_index),
      .ing_req                     (ing_req),
      .chained                     (chained),
      .tail_release                (tail_release),
      .tail_match                  (tail_match),
      .tail_position               (tail_position),
      .victim_is_new               (victim_is_new),
      .lookup_fire                 (lookup_fire),
      .replay_any                  (replay_any),
      .replay_grant                (replay_grant),
      .l4                          (l4),
      .l4_trk                      (l4_trk_reg),
      .l4_requester_quarantined    (l4_quarantined_end),
      .l4_redo                     (l4_redo),
      .sf_res_way                  (sf_res_way),
      .sf_res_hit                  (sf_res_hit),
      .pe_upd_valid                (pe_upd_valid),
      .l4_hold_way                 (stash_hold_way),
      .pe_upd_line_valid           (pe_upd_line_valid),
      .victim_alloc                (victim_alloc),
      .spare_index                 (spare_index),
      .sf_res_victim_presence      (sf_res_victim_presence),
      .sf_res_victim_owner_valid   (sf_res_victim_owner_valid),
      .sf_res_victim_owner         (sf_res_victim_owner),
      .victim_chained              (victim_chained),
      .victim_head_index           (victim_head_index),
      .victim_head_position        (victim_head_position),
      .victim_head                 (victim_head),
      .sweep_alloc                 (sweep_alloc),
      .st_cmp_valid                (st_cmp_valid),
      .st_cmp_trk                  (st_cmp_trk),
      .st_cmp_pull                 (st_cmp_pull),
      .pull_lookup_fire            (pull_lookup_fire),
      .pull_lookup_grant           (pull_lookup_grant),
      .head_release                (head_release),
      .memory_write_outstanding_reg(memory_write_outstanding_reg),
      .forward_source_busy         (forward_source_busy_reg),
      .mi_mw_done_valid            (mi_mw_done_valid),
      .mi_mw_done_trk              (mi_mw_done_trk),
      .credit_release_fire         (credit_release_fire),
      .credit_release_grant        (credit_release_grant),
      .valid_reg                   (valid_reg),
      .active_reg                  (active_reg),
      .head_reg                    (head_reg),
      .successor_valid_reg         (successor_valid_reg),
      .successor_flat              (successor_flat),
      .chain_position_flat         (chain_position_flat),
      .lookup_pending_reg          (lookup_pending_reg),
      .lookup_busy_reg             (lookup_busy_reg),
      .lookup_done_reg             (lookup_done_reg),
      .way_valid_reg               (way_valid_reg),
      .way_flat                    (way_flat),
      .home_entry_reg              (home_entry_reg),
      .victim_presence_flat        (victim_presence_flat),
      .victim_owner_valid_reg      (victim_owner_valid_reg),
      .victim_owner_flat           (victim_owner_flat),
      .pull_reg                    (pull_reg),
      .credited_reg                (credited_reg),
      .credit_release_pending_reg  (credit_release_pending_reg),
      .expect_compack_reg          (expect_compack_reg),
      .trusted_reg                 (trusted_reg),
      .stash_ok_reg                (stash_ok_reg),
      .stash_lpid_valid_reg        (stash_lpid_valid_reg)
  );

  mhn_tracker_record u_record (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .home_nid                   (home_nid),
      .req_accept                 (trk_req_accept),
      .alloc_index                (alloc_index),
      .ing_req                    (ing_req),
      .victim_alloc               (victim_alloc),
      .sweep_alloc                (sweep_alloc),
      .spare_index                (spare_index),
      .sf_res_victim_addr         (sf_res_victim_addr),
      .sf_pz_addr                 (sf_pz_addr),
      .st_cmp_valid               (st_cmp_valid),
      .st_cmp_trk                 (st_cmp_trk),
      .st_cmp_pull                (st_cmp_pull),
      .st_cmp_pull_opcode         (st_cmp_pull_opcode),
      .pull_lookup_fire           (pull_lookup_fire),
      .pull_lookup_grant          (pull_lookup_grant),
      .se_done_valid              (se_done_valid),
      .se_done_pull               (se_done_pull),
      .se_done_trk                (se_done_trk),
      .se_done_pull_txn           (se_done_pull_txn),
      .pull_reg                   (pull_reg),
      .addr_flat                  (addr_flat),
      .slot_flat                  (slot_flat),
      .stash_slot_flat            (stash_slot_flat),
      .is_atomic_reg              (is_atomic_reg),
      .atomic_data_reg            (atomic_data_reg),
      .write_unique_full_reg      (write_unique_full_reg),
      .full_stash_reg             (full_stash_reg),
      .copy_back_reg              (copy_back_reg),
      .cancel_allowed_reg         (cancel_allowed_reg),
      .replay_index_next          (replay_index_next),
      .replay_record_addr         (replay_record_addr),
      .l3_index_next              (l3_index_next),
      .l3_index                   (l3_trk_reg),
      .l3_record_addr             (l3_record_addr),
      .l3_record_opcode           (l3_record_opcode),
      .l3_record_pull_opcode      (l3_record_pull_opcode),
      .l3_record_slot             (l3_record_slot),
      .l3_record_stash_slot       (l3_record_stash_slot),
      .l4_index                   (l4_trk_reg),
      .l4_record                  (l4_record),
      .snoop_index                (trk_snp_trk),
      .snoop_record_addr          (snoop_record_addr),
      .snoop_record_opcode        (snoop_record_opcode),
      .snoop_record_txn           (snoop_record_txn),
      .check_index                (check_pick_index),
      .check_record_addr          (check_record_addr),
      .check_record_target_nid    (check_record_target_nid),
      .check_record_target_txn    (check_record_target_txn),
      .check_record_opcode        (check_record_opcode),
      .check_record_txn           (check_record_txn),
      .memory_write_index         (trk_mw_trk),
      .memory_write_record_addr   (memory_write_record_addr),
      .post_index                 (memory_write_post_reg),
      .post_record_opcode         (trk_mw_opcode),
      .post_record_txn            (trk_mw_txn),
      .data_send_index            (trk_ds_trk),
      .data_send_record_target_nid(data_send_record_target_nid),
      .data_send_record_target_txn(data_send_record_target_txn),
      .response_index             (response_index),
      .response_record_nid        (response_record_nid),
      .response_record_txn        (response_record_txn),
      .response_record_target_nid (response_record_target_nid),
      .response_record_target_txn (response_record_target_txn),
      .response_record_stash_group(response_record_stash_group),
      .response_record_slot       (response_record_slot),
      .atomic_index               (trk_at_alloc_trk),
      .atomic_record_opcode       (atomic_record_opcode),
      .atomic_record_offset       (atomic_record_offset),
      .atomic_record_size         (atomic_record_size),
      .compack_index              (compack_index),
      .compack_record_addr        (compack_record_addr),
      .compack_record_opcode      (compack_record_opcode),
      .compack_record_txn         (compack_record_txn),
      .compack_record_target_nid  (compack_record_target_nid),
      .write_data_index           (write_data_index),
      .write_data_record_nid      (write_data_record_nid),
      .write_data_record_atomic_beat(write_data_record_atomic_beat),
      .fault_index                (fault_index),
      .fault_record_addr          (fault_record_addr),
      .fault_record_opcode        (fault_record_opcode),
      .fault_record_nid           (fault_record_nid),
      .fault_record_txn           (fault_record_txn),
      .fault_record_target_nid    (fault_record_target_nid),
      .write_error_read_index     (write_error_read_index),
      .write_error_addr           (write_error_addr)
  );

  mhn_tracker_wait u_wait (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .req_accept                    (trk_req_accept),
      .alloc_index                   (alloc_index),
      .victim_alloc                  (victim_alloc),
      .victim_owner_lost             (victim_owner_lost),
      .sweep_alloc                   (sweep_alloc),
      .spare_index                   (spare_index),
      .sf_res_victim_presence        (sf_res_victim_presence),
      .sf_res_victim_owner_valid     (sf_res_victim_owner_valid),
      .sf_res_victim_owner           (sf_res_victim_owner),
      .l4                            (l4),
      .l4_go                         (l4_go),
      .l4_trk                        (l4_trk_reg),
      .l4_requester_quarantined      (l4_quarantined_end),
      .l4_pull_quarantined           (l4_pull_quarantined),
      .l4_redo                       (l4_redo),
      .l4_engine_go                  (l4_engine_go),
      .l4_owner_quarantined          (l4_owner_quarantined),
      .l4_snoop                      (l4_snoop),
      .l4_expect_compack             (l4_expect_compack_reg),
      .stash_path                    (stash_path),
      .sf_res_hit                    (sf_res_hit),
      .sf_res_owner_valid            (sf_res_owner_valid),
      .sf_res_owner                  (sf_res_owner),
      .sf_res_owner_quar             (sf_res_owner_quar),
      .pe_wd_valid                   (pe_wd_valid),
      .pe_wd_mode                    (pe_wd_mode),
      .pe_r_owner                    (pe_r_owner),
      .pe_stash                      (trk_pe_stash),
      .pe_l4_valid                   (pe_l4_valid),
      .pe_l4_pz                      (pe_l4_pz),
      .pe_cmp_valid                  (pe_cmp_valid),
      .pe_cmp_trk                    (pe_cmp_trk),
      .pe_cmp_pz                     (pe_cmp_pz),
      .se_done_valid                 (se_done_valid),
      .se_done_trk                   (se_done_trk),
      .se_done_data                  (se_done_data),
      .se_done_dirty                 (se_done_dirty),
      .se_done_owner_lost            (se_done_owner_lost),
      .se_done_pull                  (se_done_pull),
      .se_done_fwded                 (se_done_fwded),
      .se_done_timeout               (se_done_timeout),
      .pull_lookup_fire              (pull_lookup_fire),
      .pull_lookup_grant             (pull_lookup_grant),
      .back_invalidation_fire        (back_invalidation_fire),
      .back_invalidation_grant       (back_invalidation_grant),
      .line_clear_fire               (line_clear_fire),
      .line_clear_grant              (line_clear_grant),
      .compack_take                  (compack_take),
      .compack_index                 (compack_index),
      .snp_out_valid                 (snp_out_valid),
      .snp_out_flit                  (snp_out_flit),
      .db_ds_done_valid              (db_ds_done_valid),
      .db_ds_done_trk                (db_ds_done_trk),
      .mi_mr_done_valid              (mi_mr_done_valid),
      .mi_mr_done_trk                (mi_mr_done_trk),
      .mi_mr_done_sent               (mi_mr_done_sent),
      .response_take                 (response_take),
      .response_grant                (response_grant),
      .write_data_take               (write_data_take),
      .write_data_index              (write_data_index),
      .write_data_beat_bit           (write_data_beat_bit),
      .write_data_last               (write_data_last),
      .write_data_write              (write_data_write),
      .write_data_claim              (write_data_claim),
      .write_data_full               (write_data_full),
      .quarantine_wait_end           (quarantine_wait_end),
      .timer_run                     (timer_run),
      .timer_expired                 (timer_expired),
      .timer_write_data              (timer_write_data),
      .timer_pull                    (timer_pull),
      .forward_close                 (forward_close),
      .forward_answer_fwded          (forward_answer_fwded),
      .is_atomic_reg                 (is_atomic_reg),
      .pull_reg                      (pull_reg),
      .atomic_slot_wanted_reg        (atomic_slot_wanted_reg),
      .compack_expected_reg          (compack_expected_reg),
      .compack_received_reg          (compack_received_reg),
      .compack_timer_started_reg     (compack_timer_started_reg),
      .compack_open_reg              (compack_open_reg),
      .forward_open_reg              (forward_open_reg),
      .timer_head_start              (timer_head_start),
      .forward_send                  (forward_send),
      .forward_send_index            (forward_send_index),
      .grant_start                   (grant_start),
      .grant_start_index             (grant_start_index),
      .send_start                    (send_start),
      .read_start                    (read_start),
      .snoop_outstanding_reg         (snoop_outstanding_reg),
      .back_invalidation_queued_reg  (back_invalidation_queued_reg),
      .line_clear_queued_reg         (line_clear_queued_reg),
      .write_data_expected_reg       (write_data_expected_reg),
      .write_beats_flat              (write_beats_flat),
      .write_mode_flat               (write_mode_flat),
      .requester_owner_reg           (requester_owner_reg),
      .write_waits_snoop_reg         (write_waits_snoop_reg),
      .write_without_data_reg        (write_without_data_reg),
      .dirty_snoop_data_reg          (dirty_snoop_data_reg),
      .line_whole                    (line_whole),
      .forward_blocked_reg           (forward_blocked_reg),
      .pull_lookup_wanted_reg        (pull_lookup_wanted_reg),
      .pulled_write_reg              (pulled_write_reg),
      .timer_flat                    (timer_flat),
      .dirty_claim_set               (dirty_claim_set),
      .write_data_timeout_set        (write_data_timeout_set),
      .compack_timeout_set           (compack_timeout_set),
      .pull_timeout_set              (pull_timeout_set),
      .unexpected_ack_set            (unexpected_ack_set),
      .owner_lost_add_flat           (owner_lost_add_flat),
      .recorded_owner_flat           (recorded_owner_flat)
  );

  mhn_tracker_phase u_phase (
      .clk                 (clk),
      .rst_n               (rst_n),
      .er_node_nid         (er_node_nid),
      .er_node_valid       (er_node_valid),
      .s_rsp_snp_flitv     (s_rsp_snp_flitv),
      .s_rsp_snp_flit      (s_rsp_snp_flit),
      .s_dat_flitv         (s_dat_flitv),
      .s_dat_flit          (s_dat_flit),
      .forward_send        (forward_send),
      .forward_send_index  (forward_send_index),
      .grant_start         (grant_start),
      .grant_start_index   (grant_start_index),
      .send_start          (send_start),
      .send_start_index    (db_ds_done_trk),
      .read_start          (read_start),
      .read_start_index    (mi_mr_done_trk),
      .se_fwd_expiry_valid (se_fwd_expiry_valid),
      .se_fwd_expiry_trk   (se_fwd_expiry_trk),
      .forward_open_reg    (forward_open_reg),
      .recorded_owner_flat (recorded_owner_flat),
      .compack_expected_reg(compack_expected_reg),
      .compack_open_reg    (compack_open_reg),
      .ack_rin_wait        (ack_rin_wait),
      .ack_rin_flit        (ack_rin_flit),
      .compack_in_phase    (compack_in_phase),
      .forward_close       (forward_close),
      .forward_answer_fwded(forward_answer_fwded),
      .trk_done_hold       (trk_done_hold)
  );

  mhn_tracker_action u_action (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .req_accept                  (trk_req_accept),
      .alloc_index                 (alloc_index),
      .victim_alloc                (victim_alloc),
      .victim_owner_lost           (victim_owner_lost),
      .sweep_alloc                 (sweep_alloc),
      .spare_index                 (spare_index),
      .l4                          (l4),
      .l4_go                       (l4_go),
      .l4_trk                      (l4_trk_reg),
      .l4_requester_quarantined    (l4_requester_end),
      .l4_pull_quarantined         (l4_pull_quarantined),
      .l4_redo                     (l4_redo),
      .l4_engine_go                (l4_engine_go),
      .l4_owner_quarantined        (l4_owner_quarantined),
      .l4_snoop                    (l4_snoop),
      .l4_owner_discarded          (l4_owner_discarded),
      .l4_memory_read              (l4_memory_read),
      .pe_l4_valid                 (pe_l4_valid),
      .pe_l4_ds                    (pe_l4_ds),
      .pe_l4_rd                    (pe_l4_rd),
      .pe_l4_mw                    (pe_l4_mw),
      .pe_l4_pz                    (pe_l4_pz),
      .pe_l4_grant                 (pe_l4_grant),
      .pe_cmp_valid                (pe_cmp_valid),
      .pe_cmp_trk                  (pe_cmp_trk),
      .pe_cmp_ds                   (pe_cmp_ds),
      .pe_cmp_rd                   (pe_cmp_rd),
      .pe_cmp_mw                   (pe_cmp_mw),
      .pe_cmp_pz                   (pe_cmp_pz),
      .pe_cmp_grant                (pe_cmp_grant),
      .se_done_valid               (se_done_valid),
      .se_done_trk                 (se_done_trk),
      .se_done_data                (se_done_data),
      .se_done_dirty               (se_done_dirty),
      .se_done_owner_lost          (se_done_owner_lost),
      .write_data_take             (write_data_take),
      .write_data_index            (write_data_index),
      .write_data_last             (write_data_last),
      .write_data_write            (write_data_write),
      .atomic_slot_fire            (atomic_slot_fire),
      .atomic_slot_grant           (atomic_slot_grant),
      .atomic_compdata_go          (atomic_compdata_go),
      .atomic_exec_fire            (atomic_exec_fire),
      .atomic_exec_grant           (atomic_exec_grant),
      .atomic_check_fire           (atomic_check_fire),
      .atomic_check_grant          (atomic_check_grant),
      .at_check_valid              (at_check_valid),
      .at_check_trk                (at_check_trk),
      .at_done_valid               (at_done_valid),
      .at_done_trk                 (at_done_trk),
      .at_done_poison              (at_done_poison),
      .at_done_unchanged           (at_done_unchanged),
      .quarantine_wait_end         (quarantine_wait_end),
      .mi_mr_done_valid            (mi_mr_done_valid),
      .mi_mr_done_trk              (mi_mr_done_trk),
      .mi_mr_done_sent             (mi_mr_done_sent),
      .check_fire                  (check_fire),
      .check_grant                 (check_grant),
      .check_is_read               (check_is_read),
      .check_clear                 (check_clear),
      .check_forward               (check_forward),
      .check_copy                  (check_copy),
      .forward_source              (forward_source),
      .db_cp_done_valid            (db_cp_done_valid),
      .db_cp_done_trk              (db_cp_done_trk),
      .db_cp_done_src              (db_cp_done_src),
      .post_match                  (post_match),
      .data_send_fire              (data_send_fire),
      .data_send_grant             (data_send_grant),
      .db_ds_done_valid            (db_ds_done_valid),
      .db_ds_done_trk              (db_ds_done_trk),
      .memory_write_fire           (memory_write_fire),
      .memory_write_grant          (memory_write_grant),
      .mi_mw_done_valid            (mi_mw_done_valid),
      .mi_mw_done_trk              (mi_mw_done_trk),
      .timer_expired               (timer_expired),
      .timer_write_data            (timer_write_data),
      .is_atomic_reg               (is_atomic_reg),
      .atomic_data_reg             (atomic_data_reg),
      .snoop_outstanding_reg       (snoop_outstanding_reg),
      .write_data_expected_reg     (write_data_expected_reg),
      .write_mode_flat             (write_mode_flat),
      .requester_owner_reg         (requester_owner_reg),
      .write_waits_snoop_reg       (write_waits_snoop_reg),
      .write_without_data_reg      (write_without_data_reg),
      .dirty_snoop_data_reg        (dirty_snoop_data_reg),
      .pulled_write_reg            (pulled_write_reg),
      .pull_lookup_wanted_reg      (pull_lookup_wanted_reg),
      .line_whole                  (line_whole),
      .compack_received_reg        (compack_received_reg),
      .response_error_flat         (response_error_flat),
      .compack_take                (compack_take),
      .compack_index               (compack_index),
      .memory_read_queued_reg      (memory_read_queued_reg),
      .pull_filled_reg             (pull_filled_reg),
      .poison_write_queued_reg     (poison_write_queued_reg),
      .memory_read_outstanding_reg (memory_read_outstanding_reg),
      .memory_read_for_poison_reg  (memory_read_for_poison_reg),
      .data_send_queued_reg        (data_send_queued_reg),
      .data_send_beats_flat        (data_send_beats_flat),
      .data_send_outstanding_reg   (data_send_outstanding_reg),
      .memory_write_queued_reg     (memory_write_queued_reg),
      .memory_write_poisoned_reg   (memory_write_poisoned_reg),
      .memory_write_outstanding_reg(memory_write_outstanding_reg),
      .memory_write_held_reg       (memory_write_held_reg),
      .granted_state_flat          (granted_state_flat),
      .atomic_slot_wanted_reg      (atomic_slot_wanted_reg),
      .atomic_compdata_wanted_reg  (atomic_compdata_wanted_reg),
      .atomic_check_wanted_reg     (atomic_check_wanted_reg),
      .atomic_check_running_reg    (atomic_check_running_reg),
      .atomic_exec_wanted_reg      (atomic_exec_wanted_reg),
      .atomic_running_reg          (atomic_running_reg),
      .atomic_line_loaded_reg      (atomic_line_loaded_reg),
      .owner_discarded_reg         (owner_discarded_reg),
      .pull_discard_mark           (pull_discard_mark),
      .newest_post_reg             (newest_post_reg),
      .forward_source_busy_reg     (forward_source_busy_reg),
      .send_other_line_reg         (send_other_line_reg),
      .send_line_index_flat        (send_line_index_flat)
  );

  mhn_tracker_reply u_reply (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .req_accept                (trk_req_accept),
      .alloc_index               (alloc_index),
      .victim_alloc              (victim_alloc),
      .sweep_alloc               (sweep_alloc),
      .spare_index               (spare_index),
      .l4                        (l4),
      .l4_go                     (l4_go),
      .l4_trk                    (l4_trk_reg),
      .l4_requester_quarantined  (l4_requester_quarantined),
      .l4_pull_quarantined       (l4_pull_quarantined),
      .l4_retry                  (l4_retry),
      .l4_redo                   (l4_redo),
      .stash_path                (stash_path),
      .pe_rsp_valid              (pe_rsp_valid),
      .pe_rsp_opcode             (pe_rsp_opcode),
      .pe_rsp_resp               (pe_rsp_resp),
      .st_rsp_valid              (st_rsp_valid),
      .st_fu_valid               (st_fu_valid),
      .pe_l4_valid               (pe_l4_valid),
      .pe_l4_rsp_valid           (pe_l4_rsp_valid),
      .pe_l4_rsp_opcode          (pe_l4_rsp_opcode),
      .pe_l4_rsp_resp            (pe_l4_rsp_resp),
      .pe_l4_fu_valid            (pe_l4_fu_valid),
      .pe_l4_fu_opcode           (pe_l4_fu_opcode),
      .pe_l4_fu_cond             (pe_l4_fu_cond),
      .pe_cmp_valid              (pe_cmp_valid),
      .pe_cmp_trk                (pe_cmp_trk),
      .pe_cmp_rsp_valid          (pe_cmp_rsp_valid),
      .pe_cmp_rsp_opcode         (pe_cmp_rsp_opcode),
      .pe_cmp_rsp_resp           (pe_cmp_rsp_resp),
      .pe_cmp_fu_valid           (pe_cmp_fu_valid),
      .pe_cmp_fu_opcode          (pe_cmp_fu_opcode),
      .pe_cmp_fu_cond            (pe_cmp_fu_cond),
      .st_cmp_valid              (st_cmp_valid),
      .st_cmp_trk                (st_cmp_trk),
      .st_cmp_fu_valid           (st_cmp_fu_valid),
      .st_cmp_fu_cond            (st_cmp_fu_cond),
      .write_data_take           (write_data_take),
      .write_data_index          (write_data_index),
      .write_data_last           (write_data_last),
      .write_data_operand_poison (write_data_operand_poison),
      .atomic_slot_fire          (atomic_slot_fire),
      .atomic_slot_grant         (atomic_slot_grant),
      .at_check_valid            (at_check_valid),
      .at_check_trk              (at_check_trk),
      .at_check_poison           (at_check_poison),
      .at_done_valid             (at_done_valid),
      .at_done_trk               (at_done_trk),
      .at_done_poison            (at_done_poison),
      .quarantine_wait_end       (quarantine_wait_end),
      .mi_mr_done_valid          (mi_mr_done_valid),
      .mi_mr_done_trk            (mi_mr_done_trk),
      .mi_mr_done_err            (mi_mr_done_err),
      .mi_mr_done_beat_err       (mi_mr_done_beat_err),
      .mi_mr_done_ct             (mi_mr_done_ct),
      .check_fire                (check_fire),
      .check_grant               (check_grant),
      .check_is_read             (check_is_read),
      .check_clear               (check_clear),
      .db_cp_done_valid          (db_cp_done_valid),
      .db_cp_done_trk            (db_cp_done_trk),
      .db_ds_done_valid          (db_ds_done_valid),
      .db_ds_done_trk            (db_ds_done_trk),
      .write_error_valid         (write_error_valid_reg),
      .write_error_resp          (write_error_resp_reg),
      .write_error_match         (write_error_match),
      .response_take             (response_take),
      .response_grant            (response_grant),
      .followup_ready            (followup_ready),
      .timer_expired             (timer_expired),
      .timer_write_data          (timer_write_data),
      .pull_discard_mark         (pull_discard_mark),
      .is_atomic_reg             (is_atomic_reg),
      .atomic_data_reg           (atomic_data_reg),
      .write_data_expected_reg   (write_data_expected_reg),
      .write_mode_flat           (write_mode_flat),
      .pulled_write_reg          (pulled_write_reg),
      .compack_received_reg      (compack_received_reg),
      .compack_take              (compack_take),
      .compack_index             (compack_index),
      .memory_read_for_poison_reg(memory_read_for_poison_reg),
      .atomic_slot_wanted_reg    (atomic_slot_wanted_reg),
      .response_error_flat       (response_error_flat),
      .beat_error_limit_flat     (beat_error_limit_flat),
      .response_queued_reg       (response_queued_reg),
      .response_stashee_reg      (response_stashee_reg),
      .response_opcode_flat      (response_opcode_flat),
      .response_state_flat       (response_state_flat),
      .followup_waiting_reg      (followup_waiting_reg),
      .followup_condition_flat   (followup_condition_flat),
      .posted_writes_clear_reg   (posted_writes_clear_reg)
  );


  mhn_tracker_in u_in (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .er_node_nid                   (er_node_nid),
      .er_node_valid                 (er_node_valid),
      .er_quarantined                (er_quarantined),
      .quarantine_view               (quarantine_view),
      .timed_out                     (trk_timed_out),
      .er_to_wdata                   (er_to_wdata),
      .er_to_compack                 (er_to_compack),
      .er_to_pull                    (er_to_pull),
      .ack_rin_valid                 (ack_rin_valid),
      .ack_rin_wait                  (ack_rin_wait),
      .ack_rin_flit                  (ack_rin_flit),
      .trk_rin_take                  (trk_rin_take),
      .db_din_head                   (db_din_head),
      .db_din_age                    (db_din_age),
      .db_din_behind_age             (db_din_behind_age),
      .trk_din_hold                  (trk_din_hold),
      .db_din_valid                  (db_din_valid),
      .db_din_flit                   (db_din_flit),
      .trk_din_take                  (trk_din_take),
      .trk_din_to_alu                (trk_din_to_alu),
      .trk_din_first_beat            (trk_din_first_beat),
      .trk_ack_flt_valid             (trk_ack_flt_valid),
      .trk_ack_flt                   (trk_ack_flt),
      .late_ack_record               (late_ack_record),
      .valid_reg                     (valid_reg),
      .home_entry_reg                (home_entry_reg),
      .pull_reg                      (pull_reg),
      .lookup_pending_reg            (lookup_pending_reg),
      .lookup_busy_reg               (lookup_busy_reg),
      .lookup_done_reg               (lookup_done_reg),
      .is_atomic_reg                 (is_atomic_reg),
      .copy_back_reg                 (copy_back_reg),
      .cancel_allowed_reg            (cancel_allowed_reg),
      .slot_flat                     (slot_flat),
      .stash_slot_flat               (stash_slot_flat),
      .compack_record_addr           (compack_record_addr),
      .compack_record_target_nid     (compack_record_target_nid),
      .write_data_record_nid         (write_data_record_nid),
      .write_data_record_atomic_beat (write_data_record_atomic_beat),
      .compack_expected_reg          (compack_expected_reg),
      .compack_received_reg          (compack_received_reg),
      .compack_timer_started_reg     (compack_timer_started_reg),
      .compack_in_phase              (compack_in_phase),
      .snoop_outstanding_reg         (snoop_outstanding_reg),
      .write_data_expected_reg       (write_data_expected_reg),
      .write_beats_flat              (write_beats_flat),
      .write_mode_flat               (write_mode_flat),
      .requester_owner_reg           (requester_owner_reg),
      .write_waits_snoop_reg         (write_waits_snoop_reg),
      .memory_read_queued_reg        (memory_read_queued_reg),
      .poison_write_queued_reg       (poison_write_queued_reg),
      .memory_read_outstanding_reg   (memory_read_outstanding_reg),
      .data_send_queued_reg          (data_send_queued_reg),
      .data_send_outstanding_reg     (data_send_outstanding_reg),
      .memory_write_queued_reg       (memory_write_queued_reg),
      .response_queued_reg           (response_queued_reg),
      .followup_condition_flat       (followup_condition_flat),
      .posted_writes_clear_reg       (posted_writes_clear_reg),
      .timer_flat                    (timer_flat),
      .compack_timeout_pending       (compack_timeout_pending),
      .pull_timeout_pending          (pull_timeout_pending),
      .atomic_slot_wanted_reg        (atomic_slot_wanted_reg),
      .timer_head_start              (timer_head_start),
      .compack_take                  (compack_take),
      .compack_index                 (compack_index),
      .write_data_take               (write_data_take),
      .write_data_index              (write_data_index),
      .write_data_beat_bit           (write_data_beat_bit),
      .write_data_last               (write_data_last),
      .write_data_write              (write_data_write),
      .write_data_claim              (write_data_claim),
      .write_data_operand_poison     (write_data_operand_poison),
      .write_data_full               (write_data_full),
      .quarantine_wait_end           (quarantine_wait_end),
      .timer_run                     (timer_run),
      .timer_expired                 (timer_expired),
      .timer_write_data              (timer_write_data),
      .timer_pull                    (timer_pull),
      .late_ack_convert              (late_ack_convert),
      .writes_settled                (writes_settled),
      .followup_ready                (followup_ready)
  );

  mhn_tracker_fault u_fault (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .er_node_nid            (er_node_nid),
      .req_accept             (trk_req_accept),
      .alloc_index            (alloc_index),
      .victim_alloc           (victim_alloc),
      .sweep_alloc            (sweep_alloc),
      .spare_index            (spare_index),
      .dirty_claim_set        (dirty_claim_set),
      .write_data_timeout_set (write_data_timeout_set),
      .compack_timeout_set    (compack_timeout_set),
      .pull_timeout_set       (pull_timeout_set),
      .unexpected_ack_set     (unexpected_ack_set),
      .owner_lost_add_flat    (owner_lost_add_flat),
      .late_ack_convert       (late_ack_convert),
      .compack_index          (compack_index),
      .valid_reg              (valid_reg),
      .pull_reg               (pull_reg),
      .fault_index            (fault_index),
      .entry_record_addr      (fault_record_addr),
      .entry_record_opcode    (fault_record_opcode),
      .entry_record_nid       (fault_record_nid),
      .entry_record_txn       (fault_record_txn),
      .entry_record_target_nid(fault_record_target_nid),
      .recorded_owner_flat    (recorded_owner_flat),
      .compack_record_addr    (compack_record_addr),
      .compack_record_opcode  (compack_record_opcode),
      .compack_record_txn     (compack_record_txn),
      .compack_record_target_nid(compack_record_target_nid),
      .late_ack_record        (late_ack_record),
      .fault_pending          (fault_pending),
      .compack_timeout_pending(compack_timeout_pending),
      .pull_timeout_pending   (pull_timeout_pending),
      .trk_flt_valid          (trk_flt_valid),
      .trk_flt                (trk_flt)
  );

  // WRITE DATA PACING
  wire [`MHN_TRK_N-1:0] response_paced;
  mhn_tracker_pace u_pace (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .valid_reg              (valid_reg),
      .is_atomic_reg          (is_atomic_reg),
      .write_data_expected_reg(write_data_expected_reg),
      .atomic_slot_wanted_reg (atomic_slot_wanted_reg),
      .write_beats_flat       (write_beats_flat),
      .response_queued_reg    (response_queued_reg),
      .response_opcode_flat   (response_opcode_flat),
      .response_take          (response_take),
      .response_index         (response_index),
      .response_paced         (response_paced),
      .data_held              (data_held)
  );

  mhn_tracker_out u_out (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .home_nid                    (home_nid),
      .l4_go                       (l4_go),
      .l4_trk_reg                  (l4_trk_reg),
      .l4_owner_quarantined        (l4_owner_quarantined),
      .stash_path                  (stash_path),
      .l4_read_blocked_reg         (l4_read_blocked_reg),
      .sf_res_hit                  (sf_res_hit),
      .sf_res_presence             (sf_res_presence),
      .sf_res_owner_valid          (sf_res_owner_valid),
      .sf_res_owner                (sf_res_owner),
      .pe_snp_valid                (pe_snp_valid),
      .pe_snp_opcode               (pe_snp_opcode),
      .pe_snp_targets              (pe_snp_targets),
      .pe_snp_fwd                  (pe_snp_fwd),
      .st_snp_valid                (st_snp_valid),
      .pe_stash                    (trk_pe_stash),
      .pe_stash_slot               (l4_record[`MHN_TR_STASH_SLOT]),
      .st_snp_opcode               (st_snp_opcode),
      .st_snp_targets              (st_snp_targets),
      .pe_l4_valid                 (pe_l4_valid),
      .pe_l4_rd                    (pe_l4_rd),
      .pe_l4_pz                    (pe_l4_pz),
      .pe_l4_grant                 (pe_l4_grant),
      .trk_snp_valid               (trk_snp_valid),
      .trk_snp_trk                 (trk_snp_trk),
      .trk_snp_opcode              (trk_snp_opcode),
      .trk_snp_targets             (trk_snp_targets),
      .trk_snp_addr                (trk_snp_addr),
      .trk_snp_fwd                 (trk_snp_fwd),
      .trk_snp_fwd_nid             (trk_snp_fwd_nid),
      .trk_snp_fwd_txn             (trk_snp_fwd_txn),
      .trk_snp_ret_to_src          (trk_snp_ret_to_src),
      .trk_snp_dngtsd              (trk_snp_dngtsd),
      .trk_snp_dndp                (trk_snp_dndp),
      .trk_snp_lpid                (trk_snp_lpid),
      .trk_snp_lpid_valid          (trk_snp_lpid_valid),
      .trk_snp_presence            (trk_snp_presence),
      .trk_snp_owner_valid         (trk_snp_owner_valid),
      .trk_snp_owner               (trk_snp_owner),
      .trk_snp_stash               (trk_snp_stash),
      .trk_snp_stash_slot          (trk_snp_stash_slot),
      .trk_snp_stash_opcode        (trk_snp_stash_opcode),
      .trk_snp_req_opcode          (trk_snp_req_opcode),
      .trk_snp_req_txn             (trk_snp_req_txn),
      .trk_ds_valid                (trk_ds_valid),
      .trk_ds_trk                  (trk_ds_trk),
      .trk_ds_line                 (trk_ds_line),
      .trk_ds_beats                (trk_ds_beats),
      .trk_ds_tgt                  (trk_ds_tgt),
      .trk_ds_txn                  (trk_ds_txn),
      .trk_ds_opcode               (trk_ds_opcode),
      .trk_ds_resp                 (trk_ds_resp),
      .trk_ds_resp_err             (trk_ds_resp_err),
      .trk_mr_valid                (trk_mr_valid),
      .trk_mr_trk                  (trk_mr_trk),
      .trk_mr_addr                 (trk_mr_addr),
      .trk_mr_ct                   (trk_mr_ct),
      .trk_mr_tgt                  (trk_mr_tgt),
      .trk_mr_txn                  (trk_mr_txn),
      .trk_mr_resp                 (trk_mr_resp),
      .trk_mr_opcode               (trk_mr_opcode),
      .trk_mr_req_txn              (trk_mr_req_txn),
      .trk_mw_valid                (trk_mw_valid),
      .trk_mw_trk                  (trk_mw_trk),
      .trk_mw_addr                 (trk_mw_addr),
      .trk_mw_poison_all           (trk_mw_poison_all),
      .trk_mw_owes_resp            (trk_mw_owes_resp),
      .trk_cp_valid                (trk_cp_valid),
      .trk_cp_src                  (trk_cp_src),
      .trk_cp_dst                  (trk_cp_dst),
      .trk_cp_stale_lines          (trk_cp_stale_lines),
      .db_cp_ready                 (db_cp_ready),
      .at_slot_avail               (at_slot_avail),
      .trk_at_alloc_valid          (trk_at_alloc_valid),
      .trk_at_alloc_trk            (trk_at_alloc_trk),
      .trk_at_opcode               (trk_at_opcode),
      .trk_at_offset               (trk_at_offset),
      .trk_at_size                 (trk_at_size),
      .trk_at_exec_valid           (trk_at_exec_valid),
      .trk_at_exec_trk             (trk_at_exec_trk),
      .trk_at_exec_skip            (trk_at_exec_skip),
      .trk_at_check_valid          (trk_at_check_valid),
      .trk_at_check_trk            (trk_at_check_trk),
      .ing_rsp_valid               (ing_rsp_valid),
      .ing_rsp_flit                (ing_rsp_flit),
      .trk_ing_rsp_ready           (trk_ing_rsp_ready),
      .trk_ing_rsp_sent            (trk_ing_rsp_sent),
      .m_rsp_flitv                 (m_rsp_flitv),
      .m_rsp_flit                  (m_rsp_flit),
      .m_rsp_lcrdv                 (m_rsp_lcrdv),
      .check_pick_index            (check_pick_index),
      .check_addr                  (check_addr),
      .check_match                 (check_match),
      .write_in_flight             (write_in_flight),
      .read_blocker                (read_blocker),
      .sweep_alloc                 (sweep_alloc),
      .sf_pz_addr                  (sf_pz_addr),
      .writes_settled              (writes_settled),
      .mi_mw_done_valid            (mi_mw_done_valid),
      .mi_mw_done_trk              (mi_mw_done_trk),
      .mi_mw_rewrite               (mi_mw_rewrite),
      .mi_mw_error_valid           (mi_mw_error_valid),
      .mi_mw_error_trk             (mi_mw_error_trk),
      .write_error_valid_reg       (write_error_valid_reg),
      .write_error_match           (write_error_match),
      .newest_post_reg             (newest_post_reg),
      .line_whole                  (line_whole),
      .forward_blocked_reg         (forward_blocked_reg),
      .pulled_write_reg            (pulled_write_reg),
      .pull_filled_reg             (pull_filled_reg),
      .send_other_line_reg         (send_other_line_reg),
      .send_line_index_flat        (send_line_index_flat),
      .valid_reg                   (valid_reg),
      .victim_owner_valid_reg      (victim_owner_valid_reg),
      .stash_lpid_valid_reg        (stash_lpid_valid_reg),
      .is_atomic_reg               (is_atomic_reg),
      .write_unique_full_reg       (write_unique_full_reg),
      .full_stash_reg              (full_stash_reg),
      .l4_record                   (l4_record),
      .snoop_record_addr           (snoop_record_addr),
      .snoop_record_opcode         (snoop_record_opcode),
      .snoop_record_txn            (snoop_record_txn),
      .check_record_addr           (check_record_addr),
      .check_record_target_nid     (check_record_target_nid),
      .check_record_target_txn     (check_record_target_txn),
      .check_record_opcode         (check_record_opcode),
      .check_record_txn            (check_record_txn),
      .memory_write_record_addr    (memory_write_record_addr),
      .data_send_record_target_nid (data_send_record_target_nid),
      .data_send_record_target_txn (data_send_record_target_txn),
      .response_record_nid         (response_record_nid),
      .response_record_txn         (response_record_txn),
      .response_record_target_nid  (response_record_target_nid),
      .response_record_target_txn  (response_record_target_txn),
      .response_record_stash_group (response_record_stash_group),
      .response_retry              (response_retry),
      .atomic_record_opcode        (atomic_record_opcode),
      .atomic_record_offset        (atomic_record_offset),
      .atomic_record_size          (atomic_record_size),
      .victim_presence_flat        (victim_presence_flat),
      .victim_owner_flat           (victim_owner_flat),
      .snoop_outstanding_reg       (snoop_outstanding_reg),
      .back_invalidation_queued_reg(back_invalidation_queued_reg),
      .line_clear_queued_reg       (line_clear_queued_reg),
      .write_data_expected_reg     (write_data_expected_reg),
      .memory_read_queued_reg      (memory_read_queued_reg),
      .poison_write_queued_reg     (poison_write_queued_reg),
      .memory_read_outstanding_reg (memory_read_outstanding_reg),
      .memory_read_for_poison_reg  (memory_read_for_poison_reg),
      .data_send_queued_reg        (data_send_queued_reg),
      .data_send_beats_flat        (data_send_beats_flat),
      .data_send_outstanding_reg   (data_send_outstanding_reg),
      .memory_write_queued_reg     (memory_write_queued_reg),
      .memory_write_poisoned_reg   (memory_write_poisoned_reg),
      .memory_write_outstanding_reg(memory_write_outstanding_reg),
      .memory_write_held_reg       (memory_write_held_reg),
      .granted_state_flat          (granted_state_flat),
      .response_error_flat         (response_error_flat),
      .beat_error_limit_flat       (beat_error_limit_flat),
      .response_queued_reg         (response_queued_reg),
      .response_paced              (response_paced),
      .response_stashee_reg        (response_stashee_reg),
      .response_opcode_flat        (response_opcode_flat),
      .response_state_flat         (response_state_flat),
      .followup_waiting_reg        (followup_waiting_reg),
      .followup_condition_flat     (followup_condition_flat),
      .posted_writes_clear_reg     (posted_writes_clear_reg),
      .atomic_slot_wanted_reg      (atomic_slot_wanted_reg),
      .atomic_compdata_wanted_reg  (atomic_compdata_wanted_reg),
      .atomic_check_wanted_reg     (atomic_check_wanted_reg),
      .atomic_check_running_reg    (atomic_check_running_reg),
      .atomic_exec_wanted_reg      (atomic_exec_wanted_reg),
      .atomic_line_loaded_reg      (atomic_line_loaded_reg),
      .l4_snoop                    (l4_snoop),
      .l4_owner_discarded          (l4_owner_discarded),
      .l4_memory_read              (l4_memory_read),
      .back_invalidation_fire      (back_invalidation_fire),
      .back_invalidation_grant     (back_invalidation_grant),
      .check_fire                  (check_fire),
      .check_grant                 (check_grant),
      .check_is_read               (check_is_read),
      .check_clear                 (check_clear),
      .check_forward               (check_forward),
      .check_copy                  (check_copy),
      .forward_source              (forward_source),
      .memory_write_fire           (memory_write_fire),
      .memory_write_grant          (memory_write_grant),
      .data_send_fire              (data_send_fire),
      .data_send_grant             (data_send_grant),
      .response_take               (response_take),
      .response_grant              (response_grant),
      .response_index              (response_index),
      .atomic_slot_fire            (atomic_slot_fire),
      .atomic_slot_grant           (atomic_slot_grant),
      .atomic_compdata_go          (atomic_compdata_go),
      .atomic_exec_fire            (atomic_exec_fire),
      .atomic_exec_grant           (atomic_exec_grant),
      .atomic_check_fire           (atomic_check_fire),
      .atomic_check_grant          (atomic_check_grant)
  );

  // UNUSED INPUTS AND PICK OUTPUTS
  /* verilator lint_off UNUSEDSIGNAL */  // read only by the bound checker
  wire unused_checked = &{1'b0, l4_valid_reg, successor_flat, sf_res_trk};
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */  // the protocol engine reads these filter results itself
  wire unused_filter = &{1'b0, sf_res_addr};
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */  // no request reaches the tracker before the init sweep ends
  wire unused_init = &{1'b0, sf_init_done};
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */  // the protocol engine decodes the rest of the snoop outcome
  wire unused_snoop_outcome = &{1'b0, se_done_fwd_state};
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */  // the memory interface handles write errors and cancels
  wire unused_write_done = &{1'b0, mi_mw_done_err, mi_mw_done_cancelled};
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */  // entries take this pick by its one-hot grant
  wire unused_pull_lookup = &{1'b0, pull_lookup_index};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
