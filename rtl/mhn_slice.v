// Top of one Manresa-HN home node slice.

`include "mhn_defs.vh"

module mhn_slice (
    input  wire                        clk,
    input  wire                        rst_n,
    // straps
    input  wire [`MHN_NID_W-1:0]       home_nid,
    input  wire [2:0]                  slice_id,
    // REQ in
    input  wire                        s_req_flitv,
    input  wire [`MHN_REQ_W-1:0]       s_req_flit,
    output wire                        s_req_lcrdv,
    // RSP in, acknowledgement lane
    input  wire                        s_rsp_ack_flitv,
    input  wire [`MHN_RSP_W-1:0]       s_rsp_ack_flit,
    output wire                        s_rsp_ack_lcrdv,
    // RSP in, snoop-response lane
    input  wire                        s_rsp_snp_flitv,
    input  wire [`MHN_RSP_W-1:0]       s_rsp_snp_flit,
    output wire                        s_rsp_snp_lcrdv,
    // DAT in
    input  wire                        s_dat_flitv,
    input  wire [`MHN_DAT_W-1:0]       s_dat_flit,
    output wire                        s_dat_lcrdv,
    // RSP out
    output wire                        m_rsp_flitv,
    output wire [`MHN_RSP_W-1:0]       m_rsp_flit,
    input  wire                        m_rsp_lcrdv,
    // SNP out
    output wire                        m_snp_flitv,
    output wire [`MHN_SNP_W-1:0]       m_snp_flit,
    input  wire                        m_snp_lcrdv,
    // DAT out
    output wire                        m_dat_flitv,
    output wire [`MHN_DAT_W-1:0]       m_dat_flit,
    input  wire                        m_dat_lcrdv,
    // AXI4 master
    output wire                        m_axi_awvalid,
    input  wire                        m_axi_awready,
    output wire [`MHN_AXI_ID_W-1:0]    m_axi_awid,
    output wire [`MHN_PA_W-1:0]        m_axi_awaddr,
    output wire [7:0]                  m_axi_awlen,
    output wire [2:0]                  m_axi_awsize,
    output wire [1:0]                  m_axi_awburst,
    output wire                        m_axi_awlock,
    output wire [3:0]                  m_axi_awcache,
    output wire [2:0]                  m_axi_awprot,
    output wire [3:0]                  m_axi_awqos,
    output wire                        m_axi_wvalid,
    input  wire                        m_axi_wready,
    output wire [`MHN_DATA_W-1:0]      m_axi_wdata,
    output wire [`MHN_BE_W-1:0]        m_axi_wstrb,
    output wire                        m_axi_wlast,
    output wire [`MHN_POISON_W-1:0]    m_axi_wuser,
    input  wire                        m_axi_bvalid,
    output wire                        m_axi_bready,
    input  wire [`MHN_AXI_ID_W-1:0]    m_axi_bid,
    input  wire [1:0]                  m_axi_bresp,
    output wire                        m_axi_arvalid,
    input  wire                        m_axi_arready,
    output wire [`MHN_AXI_ID_W-1:0]    m_axi_arid,
    output wire [`MHN_PA_W-1:0]        m_axi_araddr,
    output wire [7:0]                  m_axi_arlen,
    output wire [2:0]                  m_axi_arsize,
    output wire [1:0]                  m_axi_arburst,
    output wire                        m_axi_arlock,
    output wire [3:0]                  m_axi_arcache,
    output wire [2:0]                  m_axi_arprot,
    output wire [3:0]                  m_axi_arqos,
    input  wire                        m_axi_rvalid,
    output wire                        m_axi_rready,
    input  wire [`MHN_AXI_ID_W-1:0]    m_axi_rid,
    input  wire [`MHN_DATA_W-1:0]      m_axi_rdata,
    input  wire [1:0]                  m_axi_rresp,
    input  wire                        m_axi_rlast,
    input  wire [`MHN_POISON_W-1:0]    m_axi_ruser,
    // APB4 slave
    input  wire                        s_apb_psel,
    input  wire                        s_apb_penable,
    input  wire                        s_apb_pwrite,
    input  wire [`MHN_APB_ADDR_W-1:0]  s_apb_paddr,
    input  wire [31:0]                 s_apb_pwdata,
    input  wire [3:0]                  s_apb_pstrb,
    input  wire [2:0]                  s_apb_pprot,
    output wire                        s_apb_pready,
    output wire [31:0]                 s_apb_prdata,
    output wire                        s_apb_pslverr,
    // interrupt
    output wire                        irq
);

  // PORTS QUIET IN RESET
  // Registered outputs still show the state before a reset in its first cycle,
  // so every valid, ready, credit and irq output is gated with rst_n.
  wire m_rsp_flitv_unit;
  wire s_rsp_ack_lcrdv_unit;
  wire s_rsp_snp_lcrdv_unit;
  wire m_snp_flitv_unit;
  wire s_dat_lcrdv_unit;
  wire m_dat_flitv_unit;
  wire m_axi_awvalid_unit;
  wire m_axi_wvalid_unit;
  wire m_axi_bready_unit;
  wire m_axi_arvalid_unit;
  wire m_axi_rready_unit;
  wire s_apb_pready_unit;
  wire irq_unit;

  // NODE TABLE, TIMEOUTS AND STATUS (error unit)
  wire [`MHN_SLOT_N*`MHN_NID_W-1:0] er_node_nid;
  wire [`MHN_SLOT_N-1:0]            er_node_valid;
  wire [`MHN_SLOT_N-1:0]            er_node_trusted;
  wire [`MHN_SLOT_N-1:0]            er_quarantined;
  wire [`MHN_TO_W-1:0]              er_to_snp;
  wire [`MHN_TO_W-1:0]              er_to_wdata;
  wire [`MHN_TO_W-1:0]              er_to_compack;
  wire [`MHN_TO_W-1:0]              er_to_pull;
  wire [`MHN_TO_W-1:0]              er_to_credit;
  wire                              er_rel_valid;
  wire [`MHN_CSLOT_W-1:0]           er_rel_slot;

  // QUARANTINE VIEW
  // A timeout quarantines its node at once, while QUAR_STATUS shows it a few
  // cycles later. The view is built from flops only (QUAR_STATUS and the
  // timed-out slots of the tracker and the snoop engine), so every unit
  // refuses the node's flits from the cycle after the expiry and no expiry
  // compare reaches another unit's input in its own cycle.
  wire [`MHN_SLOT_N-1:0]            trk_timed_out;
  wire [`MHN_CSLOT_N-1:0]           se_timed_out;
  wire [`MHN_SLOT_N-1:0]            ing_timed_out;
  wire [`MHN_SLOT_N-1:0]            quarantine_view = er_quarantined | trk_timed_out | ing_timed_out |
      {{(`MHN_SLOT_N - `MHN_CSLOT_N) {1'b0}}, se_timed_out};

  // FAULT PORTS
  wire                              ing_flt_valid;
  wire [`MHN_FLT_W-1:0]             ing_flt;
  wire                              trk_flt_valid;
  wire [`MHN_FLT_W-1:0]             trk_flt;
  wire                              trk_ack_flt_valid;
  wire [`MHN_FLT_W-1:0]             trk_ack_flt;
  wire                              se_flt_valid;
  wire [`MHN_FLT_W-1:0]             se_flt;
  wire                              se_flt2_valid;
  wire [`MHN_FLT_W-1:0]             se_flt2;
  wire                              db_flt_valid;
  wire [`MHN_FLT_W-1:0]             db_flt;
  wire                              mi_flt_valid;
  wire [`MHN_FLT_W-1:0]             mi_flt;
  wire                              ack_flt_valid;
  wire [`MHN_FLT_W-1:0]             ack_flt;
  wire                              sf_flt_valid;
  wire [`MHN_FLT_W-1:0]             sf_flt;
  wire [`MHN_FLT_PORTS-1:0]         flt_valid;
  wire [`MHN_FLT_PORTS*`MHN_FLT_W-1:0] flt;

  assign flt_valid[`MHN_FLT_PORT_ING]                       = ing_flt_valid;
  assign flt[`MHN_FLT_PORT_ING*`MHN_FLT_W+:`MHN_FLT_W]      = ing_flt;
  assign flt_valid[`MHN_FLT_PORT_TRK]                       = trk_flt_valid;
  assign flt[`MHN_FLT_PORT_TRK*`MHN_FLT_W+:`MHN_FLT_W]      = trk_flt;
  assign flt_valid[`MHN_FLT_PORT_SE]                        = se_flt_valid;
  assign flt[`MHN_FLT_PORT_SE*`MHN_FLT_W+:`MHN_FLT_W]       = se_flt;
  assign flt_valid[`MHN_FLT_PORT_SE2]                       = se_flt2_valid;
  assign flt[`MHN_FLT_PORT_SE2*`MHN_FLT_W+:`MHN_FLT_W]      = se_flt2;
  assign flt_valid[`MHN_FLT_PORT_ACK]                       = ack_flt_valid;
  assign flt[`MHN_FLT_PORT_ACK*`MHN_FLT_W+:`MHN_FLT_W]      = ack_flt;
  assign flt_valid[`MHN_FLT_PORT_DB]                        = db_flt_valid;
  assign flt[`MHN_FLT_PORT_DB*`MHN_FLT_W+:`MHN_FLT_W]       = db_flt;
  assign flt_valid[`MHN_FLT_PORT_MI]                        = mi_flt_valid;
  assign flt[`MHN_FLT_PORT_MI*`MHN_FLT_W+:`MHN_FLT_W]       = mi_flt;
  assign flt_valid[`MHN_FLT_PORT_SF]                        = sf_flt_valid;
  assign flt[`MHN_FLT_PORT_SF*`MHN_FLT_W+:`MHN_FLT_W]       = sf_flt;

  // INGRESS TO TRACKER (L1)
  wire                              ing_req_valid;
  wire [`MHN_RQ_W-1:0]              ing_req;
  wire [1:0]                        ing_pcrd_reserve;
  wire                              ing_pcrd_next;
  wire                              trk_req_accept;
  wire                              trk_req_retry;
  wire [`MHN_TRK_W:0]               trk_free_count;
  wire                              trk_grant_room;
  wire                              trk_pcrd_release;
  wire                              trk_owe_valid;
  wire [`MHN_SLOT_W-1:0]            trk_owe_slot;
  wire                              ing_rsp_valid;
  wire [`MHN_RSP_W-1:0]             ing_rsp_flit;
  wire                              trk_ing_rsp_ready;
  wire                              trk_ing_rsp_sent;

  // LOOKUP PIPELINE
  wire                              sf_init_done;
  wire                              trk_lk_valid;
  wire                              sf_lk_ready;
  wire [`MHN_TRK_W-1:0]             trk_lk_trk;
  wire [`MHN_LINE_W-1:0]            trk_lk_addr;
  wire [`MHN_SF_SET_W-1:0]          sf_pin_set;
  wire [`MHN_SF_WAYS-1:0]           trk_pin_ways;
  wire                              trk_held_valid;
  wire [`MHN_SF_WAY_W-1:0]          trk_held_way;
  wire                              sf_res_valid;
  wire [`MHN_TRK_W-1:0]             sf_res_trk;
  wire [`MHN_LINE_W-1:0]            sf_res_addr;
  wire                              sf_res_hit;
  wire [`MHN_SF_WAY_W-1:0]          sf_res_way;
  wire [`MHN_CSLOT_N-1:0]           sf_res_presence;
  wire                              sf_res_owner_valid;
  wire [`MHN_CSLOT_W-1:0]           sf_res_owner;
  wire                              sf_res_owner_quar;
  wire                              sf_res_alloc_ok;
  wire                              sf_res_victim_valid;
  wire [`MHN_LINE_W-1:0]            sf_res_victim_addr;
  wire [`MHN_CSLOT_N-1:0]           sf_res_victim_presence;
  wire                              sf_res_victim_owner_valid;
  wire                              sf_res_victim_owner_quar;
  wire [`MHN_CSLOT_W-1:0]           sf_res_victim_owner;
  wire                              trk_upd_valid;
  wire                              trk_upd_line_valid;
  wire [`MHN_CSLOT_N-1:0]           trk_upd_presence;
  wire                              trk_upd_owner_valid;
  wire [`MHN_CSLOT_W-1:0]           trk_upd_owner;
  wire                              sf_pz_valid;
  wire [`MHN_LINE_W-1:0]            sf_pz_addr;
  wire                              trk_pz_ready;
  wire                              trk_pz_room;
  wire                              trk_pz_batch_room;
  wire                              sf_rel_busy;
  wire                              sf_rel_done;

  // SNOOP JOBS AND RESULTS
  wire                              trk_snp_valid;
  wire [`MHN_TRK_W-1:0]             trk_snp_trk;
  wire [`MHN_SNP_OP_W-1:0]          trk_snp_opcode;
  wire [`MHN_CSLOT_N-1:0]           trk_snp_targets;
  wire [`MHN_LINE_W-1:0]            trk_snp_addr;
  wire                              trk_snp_fwd;
  wire [`MHN_NID_W-1:0]             trk_snp_fwd_nid;
  wire [`MHN_TXN_W-1:0]             trk_snp_fwd_txn;
  wire                              trk_snp_ret_to_src;
  wire                              trk_snp_dngtsd;
  wire                              trk_snp_dndp;
  wire [`MHN_LPID_W-1:0]            trk_snp_lpid;
  wire                              trk_snp_lpid_valid;
  wire [`MHN_CSLOT_N-1:0]           trk_snp_presence;
  wire                              trk_snp_owner_valid;
  wire [`MHN_CSLOT_W-1:0]           trk_snp_owner;
  wire                              se_done_valid;
  wire [`MHN_TRK_W-1:0]             se_done_trk;
  wire                              se_done_data;
  wire                              se_done_dirty;
  wire                              se_done_fwded;
  wire [`MHN_ST_W-1:0]              se_done_fwd_state;
  wire                              se_done_pull;
  wire [`MHN_TXN_W-1:0]             se_done_pull_txn;
  wire                              se_done_timeout;
  wire                              se_done_owner_lost;
  wire                              se_fwd_expiry_valid;
  wire [`MHN_TRK_W-1:0]             se_fwd_expiry_trk;
  wire [`MHN_TRK_N-1:0]             trk_done_hold;
  wire                              trk_snp_stash;
  wire [`MHN_CSLOT_W-1:0]           trk_snp_stash_slot;
  wire [`MHN_SNP_OP_W-1:0]          trk_snp_stash_opcode;
  wire [`MHN_REQ_OP_W-1:0]          trk_snp_req_opcode;
  wire [`MHN_TXN_W-1:0]             trk_snp_req_txn;

  // ACKNOWLEDGEMENT LANE
  wire                              ack_rin_valid;
  wire [`MHN_RSP_W-1:0]             ack_rin_flit;
  wire [`MHN_ACK_WAIT_W-1:0]        ack_rin_wait;
  wire                              trk_rin_take;

  // DATA BUFFER
  wire                              db_din_head;
  wire                              db_din_valid;
  wire [`MHN_DAT_W-1:0]             db_din_flit;
  wire [`MHN_TO_W:0]                db_din_age;
  wire [`MHN_TO_W:0]                db_din_behind_age;
  wire                              trk_din_take;
  wire                              trk_din_to_alu;
  wire                              trk_din_first_beat;
  wire                              se_din_hold;
  wire                              trk_din_hold;
  wire                              din_hold = se_din_hold | trk_din_hold;
  wire                              se_din_take;
  wire                              se_din_write;
  wire                              trk_alloc_valid;
  wire [`MHN_TRK_W-1:0]             trk_alloc_trk;
  wire                              trk_clear_valid;
  wire [`MHN_TRK_W-1:0]             trk_clear_trk;
  wire                              trk_ds_valid;
  wire [`MHN_TRK_W-1:0]             trk_ds_trk;
  wire [`MHN_TRK_W-1:0]             trk_ds_line;
  wire [1:0]                        trk_ds_beats;
  wire [`MHN_NID_W-1:0]             trk_ds_tgt;
  wire [`MHN_TXN_W-1:0]             trk_ds_txn;
  wire [`MHN_DAT_OP_W-1:0]          trk_ds_opcode;
  wire [`MHN_ST_W-1:0]              trk_ds_resp;
  wire [3:0]                        trk_ds_resp_err;
  wire                              db_ds_done_valid;
  wire [`MHN_TRK_W-1:0]             db_ds_done_trk;
  wire [`MHN_TRK_N-1:0]             trk_pu_lines;
  wire                              trk_cp_valid;
  wire [`MHN_TRK_W-1:0]             trk_cp_src;
  wire [`MHN_TRK_W-1:0]             trk_cp_dst;
  wire [`MHN_TRK_N-1:0]             trk_cp_stale_lines;
  wire                              db_cp_ready;
  wire                              db_cp_done_valid;
  wire [`MHN_TRK_W-1:0]             db_cp_done_trk;
  wire [`MHN_TRK_W-1:0]             db_cp_done_src;

  // MEMORY INTERFACE
  wire                              trk_mr_valid;
  wire [`MHN_TRK_W-1:0]             trk_mr_trk;
  wire [`MHN_LINE_W-1:0]            trk_mr_addr;
  wire                              trk_mr_ct;
  wire [`MHN_NID_W-1:0]             trk_mr_tgt;
  wire [`MHN_TXN_W-1:0]             trk_mr_txn;
  wire [`MHN_ST_W-1:0]              trk_mr_resp;
  wire [`MHN_REQ_OP_W-1:0]          trk_mr_opcode;
  wire [`MHN_TXN_W-1:0]             trk_mr_req_txn;
  wire                              mi_mr_done_valid;
  wire [`MHN_TRK_W-1:0]             mi_mr_done_trk;
  wire [1:0]                        mi_mr_done_err;
  wire [3:0]                        mi_mr_done_beat_err;
  wire                              mi_mr_done_ct;
  wire [1:0]                        mi_mr_done_sent;
  wire                              trk_mw_valid;
  wire [`MHN_TRK_W-1:0]             trk_mw_trk;
  wire [`MHN_LINE_W-1:0]            trk_mw_addr;
  wire                              trk_mw_poison_all;
  wire                              trk_mw_owes_resp;
  wire [`MHN_TRK_N-1:0]             trk_mw_match;
  wire [`MHN_REQ_OP_W-1:0]          trk_mw_opcode;
  wire [`MHN_TXN_W-1:0]             trk_mw_txn;
  wire                              mi_mw_done_valid;
  wire [`MHN_TRK_W-1:0]             mi_mw_done_trk;
  wire [1:0]                        mi_mw_done_err;
  wire                              mi_mw_done_cancelled;
  wire [`MHN_TRK_N-1:0]             mi_mw_rewrite;
  wire                              mi_mw_error_valid;
  wire [`MHN_TRK_W-1:0]             mi_mw_error_trk;
  wire [1:0]                        mi_mw_error_resp;
  wire                              mi_ct_valid;
  wire [`MHN_DAT_W-1:0]             mi_ct_flit;
  wire                              db_ct_ready;
  wire                              mi_fill_valid;
  wire [`MHN_TRK_W-1:0]             mi_fill_line;
  wire                              mi_fill_beat;
  wire [`MHN_DATA_W-1:0]            mi_fill_data;
  wire [`MHN_POISON_W-1:0]          mi_fill_poison;
  wire                              mi_fill_err;
  wire [`MHN_POISON_W-1:0]          mi_fill_first_poison;
  wire                              trk_at_exec_skip;
  wire [`MHN_TRK_N-1:0]             trk_atomic_lines;
  wire                              mi_fill_atomic = trk_atomic_lines[mi_fill_line];
  wire [`MHN_TRK_N-1:0]             trk_poison_read_lines;
  wire                              mi_fill_for_poison = trk_poison_read_lines[mi_fill_line];
  wire [`MHN_TRK_N-1:0]             trk_pull_lines;
  wire                              mi_fill_pull = trk_pull_lines[mi_fill_line];
  wire [`MHN_POISON_W-1:0]          db_fill_poison = mi_fill_poison | {`MHN_POISON_W{mi_fill_for_poison}};
  wire [`MHN_POISON_W-1:0]          db_fill_first_poison = mi_fill_first_poison | {`MHN_POISON_W{mi_fill_for_poison}};
  wire                              mi_brd_valid;
  wire                              db_brd_ready;
  wire [`MHN_TRK_W-1:0]             mi_brd_line;
  wire                              mi_brd_beat;
  wire                              db_brd_rvalid;
  wire [`MHN_DATA_W-1:0]            db_brd_data;
  wire [`MHN_BE_W-1:0]              db_brd_be;
  wire [`MHN_POISON_W-1:0]          db_brd_poison;

  // ATOMICS
  wire                              at_slot_avail;
  wire                              trk_at_alloc_valid;
  wire [`MHN_TRK_W-1:0]             trk_at_alloc_trk;
  wire [`MHN_REQ_OP_W-1:0]          trk_at_opcode;
  wire [5:0]                        trk_at_offset;
  wire [2:0]                        trk_at_size;
  wire                              trk_at_exec_valid;
  wire [`MHN_TRK_W-1:0]             trk_at_exec_trk;
  wire                              trk_at_check_valid;
  wire [`MHN_TRK_W-1:0]             trk_at_check_trk;
  wire                              at_check_valid;
  wire [`MHN_TRK_W-1:0]             at_check_trk;
  wire                              at_check_poison;
  wire                              at_done_valid;
  wire [`MHN_TRK_W-1:0]             at_done_trk;
  wire                              at_done_poison;
  wire                              at_done_unchanged;
  wire                              at_brd_valid;
  wire                              db_at_brd_ready;
  wire                              db_at_brd_pending;
  wire [`MHN_TRK_W-1:0]             at_brd_line;
  wire                              at_brd_beat;
  wire                              db_at_brd_rvalid;
  wire [`MHN_DATA_W-1:0]            db_at_brd_data;
  wire [`MHN_POISON_W-1:0]          db_at_brd_poison;
  wire                              at_bwr_valid;
  wire                              db_at_bwr_ready;
  wire [`MHN_TRK_W-1:0]             at_bwr_line;
  wire                              at_bwr_beat;
  wire [`MHN_DATA_W-1:0]            at_bwr_data;
  wire [`MHN_BE_W-1:0]              at_bwr_be;

  // PROTOCOL ENGINE
  wire                              trk_pe_valid;
  wire [`MHN_TRK_W-1:0]             trk_pe_trk;
  wire [`MHN_REQ_OP_W-1:0]          trk_pe_opcode;
  wire [`MHN_SLOT_W-1:0]            trk_pe_slot;
  wire                              trk_pe_trusted;
  wire                              trk_pe_stash;
  wire                              trk_pe_pull;
  wire                              trk_pe_bi_free;
  wire                              trk_pe_bi_valid;
  wire [`MHN_TRK_W-1:0]             trk_pe_bi_trk;
  wire                              trk_pe_retry_ok;
  wire                              trk_pe_plain;
  wire                              trk_pe_slot_short;
  wire                              trk_pe_pace_short;
  wire                              pe_redo;
  wire                              pe_retry;
  wire                              pe_upd_valid;
  wire                              pe_upd_line_valid;
  wire [`MHN_CSLOT_N-1:0]           pe_upd_presence;
  wire                              pe_upd_owner_valid;
  wire [`MHN_CSLOT_W-1:0]           pe_upd_owner;
  wire                              pe_bi_valid;
  wire                              pe_snp_valid;
  wire [`MHN_SNP_OP_W-1:0]          pe_snp_opcode;
  wire [`MHN_CSLOT_N-1:0]           pe_snp_targets;
  wire                              pe_snp_fwd;
  wire                              pe_wd_valid;
  wire [1:0]                        pe_wd_mode;
  wire                              pe_r_owner;
  wire                              pe_rsp_valid;
  wire [`MHN_RSP_OP_W-1:0]          pe_rsp_opcode;
  wire [`MHN_ST_W-1:0]              pe_rsp_resp;
  wire                              pe_l4_valid;
  wire                              pe_l4_ds;
  wire                              pe_l4_rd;
  wire                              pe_l4_mw;
  wire                              pe_l4_pz;
  wire [`MHN_ST_W-1:0]              pe_l4_grant;
  wire                              pe_l4_rsp_valid;
  wire [`MHN_RSP_OP_W-1:0]          pe_l4_rsp_opcode;
  wire [`MHN_ST_W-1:0]              pe_l4_rsp_resp;
  wire                              pe_l4_fu_valid;
  wire [`MHN_RSP_OP_W-1:0]          pe_l4_fu_opcode;
  wire [1:0]                        pe_l4_fu_cond;
  wire                              pe_cmp_valid;
  wire [`MHN_TRK_W-1:0]             pe_cmp_trk;
  wire                              pe_cmp_ds;
  wire                              pe_cmp_rd;
  wire                              pe_cmp_mw;
  wire                              pe_cmp_pz;
  wire [`MHN_ST_W-1:0]              pe_cmp_grant;
  wire                              pe_cmp_rsp_valid;
  wire [`MHN_RSP_OP_W-1:0]          pe_cmp_rsp_opcode;
  wire [`MHN_ST_W-1:0]              pe_cmp_rsp_resp;
  wire                              pe_cmp_fu_valid;
  wire [`MHN_RSP_OP_W-1:0]          pe_cmp_fu_opcode;
  wire [1:0]                        pe_cmp_fu_cond;

  // STASH UNIT
  wire                              trk_st_valid;
  wire [`MHN_TRK_W-1:0]             trk_st_trk;
  wire [`MHN_REQ_OP_W-1:0]          trk_st_opcode;
  wire                              trk_st_ok;
  wire [`MHN_CSLOT_W-1:0]           trk_st_slot;
  wire                              st_rsp_valid;
  wire                              st_snp_valid;
  wire [`MHN_SNP_OP_W-1:0]          st_snp_opcode;
  wire [`MHN_CSLOT_N-1:0]           st_snp_targets;
  wire                              st_fu_valid;
  wire                              st_cmp_valid;
  wire [`MHN_TRK_W-1:0]             st_cmp_trk;
  wire                              st_cmp_pull;
  wire [`MHN_REQ_OP_W-1:0]          st_cmp_pull_opcode;
  wire                              st_cmp_fu_valid;
  wire [1:0]                        st_cmp_fu_cond;

  // REQUEST INGRESS
  mhn_req_ingress u_req_ingress (
      .clk              (clk),
      .rst_n            (rst_n),
      .home_nid         (home_nid),
      .slice_id         (slice_id),
      .s_req_flitv      (s_req_flitv),
      .s_req_flit       (s_req_flit),
      .s_req_lcrdv      (s_req_lcrdv),
      .sf_init_done     (sf_init_done),
      .er_node_nid      (er_node_nid),
      .er_node_valid    (er_node_valid),
      .er_node_trusted  (er_node_trusted),
      .er_quarantined   (er_quarantined),
      .quarantine_view  (quarantine_view),
      .er_to_credit     (er_to_credit),
      .ing_req_valid    (ing_req_valid),
      .ing_req          (ing_req),
      .ing_pcrd_reserve (ing_pcrd_reserve),
      .ing_pcrd_next    (ing_pcrd_next),
      .trk_req_accept   (trk_req_accept),
      .trk_req_retry    (trk_req_retry),
      .trk_free_count   (trk_free_count),
      .trk_grant_room   (trk_grant_room),
      .trk_pcrd_release (trk_pcrd_release),
      .trk_owe_valid    (trk_owe_valid),
      .trk_owe_slot     (trk_owe_slot),
      .ing_rsp_valid    (ing_rsp_valid),
      .ing_rsp_flit     (ing_rsp_flit),
      .trk_ing_rsp_ready(trk_ing_rsp_ready),
      .trk_ing_rsp_sent (trk_ing_rsp_sent),
      .ing_flt_valid    (ing_flt_valid),
      .ing_flt          (ing_flt),
      .ing_timed_out    (ing_timed_out)
  );

  // TRACKER (with the protocol engine and the stash unit)
  mhn_tracker u_tracker (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .home_nid                 (home_nid),
      .er_node_nid              (er_node_nid),
      .er_node_valid            (er_node_valid),
      .er_node_trusted          (er_node_trusted),
      .er_quarantined           (er_quarantined),
      .quarantine_view          (quarantine_view),
      .trk_timed_out            (trk_timed_out),
      .er_to_wdata              (er_to_wdata),
      .er_to_compack            (er_to_compack),
      .er_to_pull               (er_to_pull),
      .ing_req_valid            (ing_req_valid),
      .ing_req                  (ing_req),
      .ing_pcrd_reserve         (ing_pcrd_reserve),
      .ing_pcrd_next            (ing_pcrd_next),
      .trk_req_accept           (trk_req_accept),
      .trk_req_retry            (trk_req_retry),
      .trk_free_count           (trk_free_count),
      .trk_grant_room           (trk_grant_room),
      .trk_pcrd_release         (trk_pcrd_release),
      .trk_owe_valid            (trk_owe_valid),
      .trk_owe_slot             (trk_owe_slot),
      .ing_rsp_valid            (ing_rsp_valid),
      .ing_rsp_flit             (ing_rsp_flit),
      .trk_ing_rsp_ready        (trk_ing_rsp_ready),
      .trk_ing_rsp_sent         (trk_ing_rsp_sent),
      .sf_init_done             (sf_init_done),
      .trk_lk_valid             (trk_lk_valid),
      .sf_lk_ready              (sf_lk_ready),
      .trk_lk_trk               (trk_lk_trk),
      .trk_lk_addr              (trk_lk_addr),
      .sf_pin_set               (sf_pin_set),
      .trk_pin_ways             (trk_pin_ways),
      .trk_held_valid           (trk_held_valid),
      .trk_held_way             (trk_held_way),
      .sf_res_valid             (sf_res_valid),
      .sf_res_trk               (sf_res_trk),
      .sf_res_addr              (sf_res_addr),
      .sf_res_hit               (sf_res_hit),
      .sf_res_way               (sf_res_way),
      .sf_res_presence          (sf_res_presence),
      .sf_res_owner_valid       (sf_res_owner_valid),
      .sf_res_owner             (sf_res_owner),
      .sf_res_owner_quar        (sf_res_owner_quar),
      .sf_res_alloc_ok          (sf_res_alloc_ok),
      .sf_res_victim_valid      (sf_res_victim_valid),
      .sf_res_victim_addr       (sf_res_victim_addr),
      .sf_res_victim_presence   (sf_res_victim_presence),
      .sf_res_victim_owner_valid(sf_res_victim_owner_valid),
      .sf_res_victim_owner_quar (sf_res_victim_owner_quar),
      .sf_res_victim_owner      (sf_res_victim_owner),
      .trk_upd_valid            (trk_upd_valid),
      .trk_upd_line_valid       (trk_upd_line_valid),
      .trk_upd_presence         (trk_upd_presence),
      .trk_upd_owner_valid      (trk_upd_owner_valid),
      .trk_upd_owner            (trk_upd_owner),
      .sf_rel_busy              (sf_rel_busy),
      .sf_pz_valid              (sf_pz_valid),
      .sf_pz_addr               (sf_pz_addr),
      .trk_pz_ready             (trk_pz_ready),
      .trk_pz_room              (trk_pz_room),
      .trk_pz_batch_room        (trk_pz_batch_room),
      .trk_snp_valid            (trk_snp_valid),
      .trk_snp_trk              (trk_snp_trk),
      .trk_snp_opcode           (trk_snp_opcode),
      .trk_snp_targets          (trk_snp_targets),
      .trk_snp_addr             (trk_snp_addr),
      .trk_snp_fwd              (trk_snp_fwd),
      .trk_snp_fwd_nid          (trk_snp_fwd_nid),
      .trk_snp_fwd_txn          (trk_snp_fwd_txn),
      .trk_snp_ret_to_src       (trk_snp_ret_to_src),
      .trk_snp_dngtsd           (trk_snp_dngtsd),
      .trk_snp_dndp             (trk_snp_dndp),
      .trk_snp_lpid             (trk_snp_lpid),
      .trk_snp_lpid_valid       (trk_snp_lpid_valid),
      .trk_snp_presence         (trk_snp_presence),
      .trk_snp_owner_valid      (trk_snp_owner_valid),
      .trk_snp_owner            (trk_snp_owner),
      .trk_snp_stash            (trk_snp_stash),
      .trk_snp_stash_slot       (trk_snp_stash_slot),
      .trk_snp_stash_opcode     (trk_snp_stash_opcode),
      .trk_snp_req_opcode       (trk_snp_req_opcode),
      .trk_snp_req_txn          (trk_snp_req_txn),
      .se_done_valid            (se_done_valid),
      .se_done_trk              (se_done_trk),
      .se_done_data             (se_done_data),
      .se_done_dirty            (se_done_dirty),
      .se_done_fwded            (se_done_fwded),
      .se_done_fwd_state        (se_done_fwd_state),
      .se_done_pull             (se_done_pull),
      .se_done_pull_txn         (se_done_pull_txn),
      .se_done_timeout          (se_done_timeout),
      .se_done_owner_lost       (se_done_owner_lost),
      .snp_out_valid            (m_snp_flitv),
      .snp_out_flit             (m_snp_flit),
      .se_fwd_expiry_valid      (se_fwd_expiry_valid),
      .se_fwd_expiry_trk        (se_fwd_expiry_trk),
      .trk_done_hold            (trk_done_hold),
      .s_rsp_snp_flitv          (s_rsp_snp_flitv),
      .s_rsp_snp_flit           (s_rsp_snp_flit),
      .s_dat_flitv              (s_dat_flitv),
      .s_dat_flit               (s_dat_flit),
      .ack_rin_valid            (ack_rin_valid),
      .ack_rin_flit             (ack_rin_flit),
      .ack_rin_wait             (ack_rin_wait),
      .trk_rin_take             (trk_rin_take),
      .db_din_head              (db_din_head),
      .db_din_age               (db_din_age),
      .db_din_behind_age        (db_din_behind_age),
      .trk_din_hold             (trk_din_hold),
      .db_din_valid             (db_din_valid),
      .db_din_flit              (db_din_flit),
      .trk_din_take             (trk_din_take),
      .trk_din_to_alu           (trk_din_to_alu),
      .trk_din_first_beat       (trk_din_first_beat),
      .trk_alloc_valid          (trk_alloc_valid),
      .trk_alloc_trk            (trk_alloc_trk),
      .trk_clear_valid          (trk_clear_valid),
      .trk_clear_trk            (trk_clear_trk),
      .trk_ds_valid             (trk_ds_valid),
      .trk_ds_trk               (trk_ds_trk),
      .trk_ds_line              (trk_ds_line),
      .trk_ds_beats             (trk_ds_beats),
      .trk_ds_tgt               (trk_ds_tgt),
      .trk_ds_txn               (trk_ds_txn),
      .trk_ds_opcode            (trk_ds_opcode),
      .trk_ds_resp              (trk_ds_resp),
      .trk_ds_resp_err          (trk_ds_resp_err),
      .db_ds_done_valid         (db_ds_done_valid),
      .db_ds_done_trk           (db_ds_done_trk),
      .trk_pu_lines             (trk_pu_lines),
      .trk_cp_valid             (trk_cp_valid),
      .trk_cp_src               (trk_cp_src),
      .trk_cp_dst               (trk_cp_dst),
      .trk_cp_stale_lines       (trk_cp_stale_lines),
      .db_cp_ready              (db_cp_ready),
      .db_cp_done_valid         (db_cp_done_valid),
      .db_cp_done_trk           (db_cp_done_trk),
      .db_cp_done_src           (db_cp_done_src),
      .trk_mr_valid             (trk_mr_valid),
      .trk_mr_trk               (trk_mr_trk),
      .trk_mr_addr              (trk_mr_addr),
      .trk_mr_ct                (trk_mr_ct),
      .trk_mr_tgt               (trk_mr_tgt),
      .trk_mr_txn               (trk_mr_txn),
      .trk_mr_resp              (trk_mr_resp),
      .trk_mr_opcode            (trk_mr_opcode),
      .trk_mr_req_txn           (trk_mr_req_txn),
      .mi_mr_done_valid         (mi_mr_done_valid),
      .mi_mr_done_trk           (mi_mr_done_trk),
      .mi_mr_done_err           (mi_mr_done_err),
      .mi_mr_done_beat_err      (mi_mr_done_beat_err),
      .mi_mr_done_ct            (mi_mr_done_ct),
      .mi_mr_done_sent          (mi_mr_done_sent),
      .trk_mw_valid             (trk_mw_valid),
      .trk_mw_trk               (trk_mw_trk),
      .trk_mw_addr              (trk_mw_addr),
      .trk_mw_poison_all        (trk_mw_poison_all),
      .trk_mw_owes_resp         (trk_mw_owes_resp),
      .trk_mw_match             (trk_mw_match),
      .trk_mw_opcode            (trk_mw_opcode),
      .trk_mw_txn               (trk_mw_txn),
      .mi_mw_done_valid         (mi_mw_done_valid),
      .mi_mw_done_trk           (mi_mw_done_trk),
      .mi_mw_done_err           (mi_mw_done_err),
      .mi_mw_done_cancelled     (mi_mw_done_cancelled),
      .mi_mw_rewrite            (mi_mw_rewrite),
      .mi_mw_error_valid        (mi_mw_error_valid),
      .mi_mw_error_trk          (mi_mw_error_trk),
      .mi_mw_error_resp         (mi_mw_error_resp),
      .at_slot_avail            (at_slot_avail),
      .trk_at_alloc_valid       (trk_at_alloc_valid),
      .trk_at_alloc_trk         (trk_at_alloc_trk),
      .trk_at_opcode            (trk_at_opcode),
      .trk_at_offset            (trk_at_offset),
      .trk_at_size              (trk_at_size),
      .trk_at_exec_valid        (trk_at_exec_valid),
      .trk_at_exec_trk          (trk_at_exec_trk),
      .trk_at_exec_skip         (trk_at_exec_skip),
      .trk_atomic_lines         (trk_atomic_lines),
      .trk_poison_read_lines    (trk_poison_read_lines),
      .trk_pull_lines           (trk_pull_lines),
      .trk_at_check_valid       (trk_at_check_valid),
      .trk_at_check_trk         (trk_at_check_trk),
      .at_check_valid           (at_check_valid),
      .at_check_trk             (at_check_trk),
      .at_check_poison          (at_check_poison),
      .at_done_valid            (at_done_valid),
      .at_done_trk              (at_done_trk),
      .at_done_poison           (at_done_poison),
      .at_done_unchanged        (at_done_unchanged),
      .trk_pe_valid(trk_pe_valid),
      .trk_pe_trk(trk_pe_trk),
      .trk_pe_opcode(trk_pe_opcode),
      .trk_pe_slot(trk_pe_slot),
      .trk_pe_trusted(trk_pe_trusted),
      .trk_pe_stash(trk_pe_stash),
      .trk_pe_pull(trk_pe_pull),
      .trk_pe_bi_free(trk_pe_bi_free),
      .trk_pe_bi_valid(trk_pe_bi_valid),
      .trk_pe_bi_trk(trk_pe_bi_trk),
      .trk_pe_retry_ok(trk_pe_retry_ok),
      .trk_pe_plain(trk_pe_plain),
      .trk_pe_slot_short(trk_pe_slot_short),
      .trk_pe_pace_short(trk_pe_pace_short),
      .pe_redo(pe_redo),
      .pe_retry(pe_retry),
      .pe_upd_valid(pe_upd_valid),
      .pe_upd_line_valid(pe_upd_line_valid),
      .pe_upd_presence(pe_upd_presence),
      .pe_upd_owner_valid(pe_upd_owner_valid),
      .pe_upd_owner(pe_upd_owner),
      .pe_bi_valid(pe_bi_valid),
      .pe_snp_valid(pe_snp_valid),
      .pe_snp_opcode(pe_snp_opcode),
      .pe_snp_targets(pe_snp_targets),
      .pe_snp_fwd(pe_snp_fwd),
      .pe_wd_valid(pe_wd_valid),
      .pe_wd_mode(pe_wd_mode),
      .pe_r_owner(pe_r_owner),
      .pe_rsp_valid(pe_rsp_valid),
      .pe_rsp_opcode(pe_rsp_opcode),
      .pe_rsp_resp(pe_rsp_resp),
      .pe_l4_valid(pe_l4_valid),
      .pe_l4_ds(pe_l4_ds),
      .pe_l4_rd(pe_l4_rd),
      .pe_l4_mw(pe_l4_mw),
      .pe_l4_pz(pe_l4_pz),
      .pe_l4_grant(pe_l4_grant),
      .pe_l4_rsp_valid(pe_l4_rsp_valid),
      .pe_l4_rsp_opcode(pe_l4_rsp_opcode),
      .pe_l4_rsp_resp(pe_l4_rsp_resp),
      .pe_l4_fu_valid(pe_l4_fu_valid),
      .pe_l4_fu_opcode(pe_l4_fu_opcode),
      .pe_l4_fu_cond(pe_l4_fu_cond),
      .pe_cmp_valid(pe_cmp_valid),
      .pe_cmp_trk(pe_cmp_trk),
      .pe_cmp_ds(pe_cmp_ds),
      .pe_cmp_rd(pe_cmp_rd),
      .pe_cmp_mw(pe_cmp_mw),
      .pe_cmp_pz(pe_cmp_pz),
      .pe_cmp_grant(pe_cmp_grant),
      .pe_cmp_rsp_valid(pe_cmp_rsp_valid),
      .pe_cmp_rsp_opcode(pe_cmp_rsp_opcode),
      .pe_cmp_rsp_resp(pe_cmp_rsp_resp),
      .pe_cmp_fu_valid(pe_cmp_fu_valid),
      .pe_cmp_fu_opcode(pe_cmp_fu_opcode),
      .pe_cmp_fu_cond(pe_cmp_fu_cond),
      .trk_st_valid(trk_st_valid),
      .trk_st_trk(trk_st_trk),
      .trk_st_opcode(trk_st_opcode),
      .trk_st_ok(trk_st_ok),
      .trk_st_slot(trk_st_slot),
      .st_rsp_valid(st_rsp_valid),
      .st_snp_valid(st_snp_valid),
      .st_snp_opcode(st_snp_opcode),
      .st_snp_targets(st_snp_targets),
      .st_fu_valid(st_fu_valid),
      .st_cmp_valid(st_cmp_valid),
      .st_cmp_trk(st_cmp_trk),
      .st_cmp_pull(st_cmp_pull),
      .st_cmp_pull_opcode(st_cmp_pull_opcode),
      .st_cmp_fu_valid(st_cmp_fu_valid),
      .st_cmp_fu_cond(st_cmp_fu_cond),
      .m_rsp_flitv              (m_rsp_flitv_unit),
      .m_rsp_flit               (m_rsp_flit),
      .m_rsp_lcrdv              (m_rsp_lcrdv),
      .trk_flt_valid            (trk_flt_valid),
      .trk_flt                  (trk_flt),
      .trk_ack_flt_valid        (trk_ack_flt_valid),
      .trk_ack_flt              (trk_ack_flt)
  );

  // PROTOCOL ENGINE
  mhn_proto_engine u_proto_engine (
      .clk(clk),
      .rst_n(rst_n),
      .er_node_trusted(er_node_trusted),
      .sf_res_hit(sf_res_hit),
      .sf_res_presence(sf_res_presence),
      .sf_res_owner_valid(sf_res_owner_valid),
      .sf_res_owner(sf_res_owner),
      .sf_res_owner_quar(sf_res_owner_quar),
      .sf_res_alloc_ok(sf_res_alloc_ok),
      .sf_res_victim_valid(sf_res_victim_valid),
      .trk_pe_valid(trk_pe_valid),
      .trk_pe_trk(trk_pe_trk),
      .trk_pe_opcode(trk_pe_opcode),
      .trk_pe_slot(trk_pe_slot),
      .trk_pe_trusted(trk_pe_trusted),
      .trk_pe_stash(trk_pe_stash),
      .trk_pe_pull(trk_pe_pull),
      .trk_pe_bi_free(trk_pe_bi_free),
      .trk_pe_bi_valid(trk_pe_bi_valid),
      .trk_pe_bi_trk(trk_pe_bi_trk),
      .trk_pe_retry_ok(trk_pe_retry_ok),
      .trk_pe_plain(trk_pe_plain),
      .trk_pe_slot_short(trk_pe_slot_short),
      .trk_pe_pace_short(trk_pe_pace_short),
      .pe_redo(pe_redo),
      .pe_retry(pe_retry),
      .pe_upd_valid(pe_upd_valid),
      .pe_upd_line_valid(pe_upd_line_valid),
      .pe_upd_presence(pe_upd_presence),
      .pe_upd_owner_valid(pe_upd_owner_valid),
      .pe_upd_owner(pe_upd_owner),
      .pe_bi_valid(pe_bi_valid),
      .pe_snp_valid(pe_snp_valid),
      .pe_snp_opcode(pe_snp_opcode),
      .pe_snp_targets(pe_snp_targets),
      .pe_snp_fwd(pe_snp_fwd),
      .pe_wd_valid(pe_wd_valid),
      .pe_wd_mode(pe_wd_mode),
      .pe_r_owner(pe_r_owner),
      .pe_rsp_valid(pe_rsp_valid),
      .pe_rsp_opcode(pe_rsp_opcode),
      .pe_rsp_resp(pe_rsp_resp),
      .pe_l4_valid(pe_l4_valid),
      .pe_l4_ds(pe_l4_ds),
      .pe_l4_rd(pe_l4_rd),
      .pe_l4_mw(pe_l4_mw),
      .pe_l4_pz(pe_l4_pz),
      .pe_l4_grant(pe_l4_grant),
      .pe_l4_rsp_valid(pe_l4_rsp_valid),
      .pe_l4_rsp_opcode(pe_l4_rsp_opcode),
      .pe_l4_rsp_resp(pe_l4_rsp_resp),
      .pe_l4_fu_valid(pe_l4_fu_valid),
      .pe_l4_fu_opcode(pe_l4_fu_opcode),
      .pe_l4_fu_cond(pe_l4_fu_cond),
      .pe_cmp_valid(pe_cmp_valid),
      .pe_cmp_trk(pe_cmp_trk),
      .pe_cmp_ds(pe_cmp_ds),
      .pe_cmp_rd(pe_cmp_rd),
      .pe_cmp_mw(pe_cmp_mw),
      .pe_cmp_pz(pe_cmp_pz),
      .pe_cmp_grant(pe_cmp_grant),
      .pe_cmp_rsp_valid(pe_cmp_rsp_valid),
      .pe_cmp_rsp_opcode(pe_cmp_rsp_opcode),
      .pe_cmp_rsp_resp(pe_cmp_rsp_resp),
      .pe_cmp_fu_valid(pe_cmp_fu_valid),
      .pe_cmp_fu_opcode(pe_cmp_fu_opcode),
      .pe_cmp_fu_cond(pe_cmp_fu_cond),
      .se_done_valid(se_done_valid),
      .se_done_trk(se_done_trk),
      .se_done_data(se_done_data),
      .se_done_dirty(se_done_dirty),
      .se_done_fwded(se_done_fwded),
      .se_done_pull(se_done_pull),
      .se_done_owner_lost(se_done_owner_lost)
  );

  // STASH UNIT
  mhn_stash_unit u_stash_unit (
      .clk(clk),
      .rst_n(rst_n),
      .sf_res_hit(sf_res_hit),
      .sf_res_presence(sf_res_presence),
      .trk_st_valid(trk_st_valid),
      .trk_st_trk(trk_st_trk),
      .trk_st_opcode(trk_st_opcode),
      .trk_st_ok(trk_st_ok),
      .trk_st_slot(trk_st_slot),
      .st_rsp_valid(st_rsp_valid),
      .st_snp_valid(st_snp_valid),
      .st_snp_opcode(st_snp_opcode),
      .st_snp_targets(st_snp_targets),
      .st_fu_valid(st_fu_valid),
      .se_done_valid(se_done_valid),
      .se_done_trk(se_done_trk),
      .se_done_pull(se_done_pull),
      .st_cmp_valid(st_cmp_valid),
      .st_cmp_trk(st_cmp_trk),
      .st_cmp_pull(st_cmp_pull),
      .st_cmp_pull_opcode(st_cmp_pull_opcode),
      .st_cmp_fu_valid(st_cmp_fu_valid),
      .st_cmp_fu_cond(st_cmp_fu_cond)
  );

  // SNOOP FILTER
  mhn_snoop_filter u_snoop_filter (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .slice_id                 (slice_id),
      .er_quarantined           (quarantine_view[`MHN_CSLOT_N-1:0]),
      .er_node_nid              (er_node_nid),
      .sf_init_done             (sf_init_done),
      .trk_lk_valid             (trk_lk_valid),
      .sf_lk_ready              (sf_lk_ready),
      .trk_lk_trk               (trk_lk_trk),
      .trk_lk_addr              (trk_lk_addr),
      .sf_pin_set               (sf_pin_set),
      .trk_pin_ways             (trk_pin_ways),
      .trk_held_valid           (trk_held_valid),
      .trk_held_way             (trk_held_way),
      .sf_res_valid             (sf_res_valid),
      .sf_res_trk               (sf_res_trk),
      .sf_res_addr              (sf_res_addr),
      .sf_res_hit               (sf_res_hit),
      .sf_res_way               (sf_res_way),
      .sf_res_presence          (sf_res_presence),
      .sf_res_owner_valid       (sf_res_owner_valid),
      .sf_res_owner             (sf_res_owner),
      .sf_res_owner_quar        (sf_res_owner_quar),
      .sf_res_alloc_ok          (sf_res_alloc_ok),
      .sf_res_victim_valid      (sf_res_victim_valid),
      .sf_res_victim_addr       (sf_res_victim_addr),
      .sf_res_victim_presence   (sf_res_victim_presence),
      .sf_res_victim_owner_valid(sf_res_victim_owner_valid),
      .sf_res_victim_owner_quar (sf_res_victim_owner_quar),
      .sf_res_victim_owner      (sf_res_victim_owner),
      .trk_upd_valid            (trk_upd_valid),
      .trk_upd_line_valid       (trk_upd_line_valid),
      .trk_upd_presence         (trk_upd_presence),
      .trk_upd_owner_valid      (trk_upd_owner_valid),
      .trk_upd_owner            (trk_upd_owner),
      .er_rel_valid             (er_rel_valid),
      .er_rel_slot              (er_rel_slot),
      .sf_rel_busy              (sf_rel_busy),
      .sf_rel_done              (sf_rel_done),
      .sf_pz_valid              (sf_pz_valid),
      .sf_pz_addr               (sf_pz_addr),
      .trk_pz_ready             (trk_pz_ready),
      .trk_pz_room              (trk_pz_room),
      .trk_pz_batch_room        (trk_pz_batch_room),
      .sf_flt_valid             (sf_flt_valid),
      .sf_flt                   (sf_flt)
  );

  // ACKNOWLEDGEMENT LANE
  mhn_ack_lane u_ack_lane (
      .clk            (clk),
      .rst_n          (rst_n),
      .sf_init_done   (sf_init_done),
      .s_rsp_ack_flitv(s_rsp_ack_flitv),
      .s_rsp_ack_flit (s_rsp_ack_flit),
      .s_rsp_ack_lcrdv(s_rsp_ack_lcrdv_unit),
      .ack_rin_valid  (ack_rin_valid),
      .ack_rin_flit   (ack_rin_flit),
      .ack_rin_wait   (ack_rin_wait),
      .trk_rin_take   (trk_rin_take),
      .trk_ack_flt_valid(trk_ack_flt_valid),
      .trk_ack_flt    (trk_ack_flt),
      .ack_flt_valid  (ack_flt_valid),
      .ack_flt        (ack_flt)
  );

  // SNOOP ENGINE
  mhn_snoop_engine u_snoop_engine (
      .clk                (clk),
      .rst_n              (rst_n),
      .home_nid           (home_nid),
      .sf_init_done       (sf_init_done),
      .er_node_nid        (er_node_nid),
      .er_node_valid      (er_node_valid),
      .er_quarantined     (er_quarantined),
      .quarantine_view    (quarantine_view),
      .se_timed_out       (se_timed_out),
      .er_to_snp          (er_to_snp),
      .s_rsp_snp_flitv    (s_rsp_snp_flitv),
      .s_rsp_snp_flit     (s_rsp_snp_flit),
      .s_rsp_snp_lcrdv    (s_rsp_snp_lcrdv_unit),
      .m_snp_flitv        (m_snp_flitv_unit),
      .m_snp_flit         (m_snp_flit),
      .m_snp_lcrdv        (m_snp_lcrdv),
      .trk_snp_valid      (trk_snp_valid),
      .trk_snp_trk        (trk_snp_trk),
      .trk_snp_opcode     (trk_snp_opcode),
      .trk_snp_targets    (trk_snp_targets),
      .trk_snp_addr       (trk_snp_addr),
      .trk_snp_fwd        (trk_snp_fwd),
      .trk_snp_fwd_nid    (trk_snp_fwd_nid),
      .trk_snp_fwd_txn    (trk_snp_fwd_txn),
      .trk_snp_ret_to_src (trk_snp_ret_to_src),
      .trk_snp_dngtsd     (trk_snp_dngtsd),
      .trk_snp_dndp       (trk_snp_dndp),
      .trk_snp_lpid       (trk_snp_lpid),
      .trk_snp_lpid_valid (trk_snp_lpid_valid),
      .trk_snp_presence   (trk_snp_presence),
      .trk_snp_owner_valid(trk_snp_owner_valid),
      .trk_snp_owner      (trk_snp_owner),
      .trk_snp_stash      (trk_snp_stash),
      .trk_snp_stash_slot (trk_snp_stash_slot),
      .trk_snp_stash_opcode(trk_snp_stash_opcode),
      .trk_snp_req_opcode (trk_snp_req_opcode),
      .trk_snp_req_txn    (trk_snp_req_txn),
      .se_done_valid      (se_done_valid),
      .se_done_trk        (se_done_trk),
      .se_done_data       (se_done_data),
      .se_done_dirty      (se_done_dirty),
      .se_done_fwded      (se_done_fwded),
      .se_done_fwd_state  (se_done_fwd_state),
      .se_done_pull       (se_done_pull),
      .se_done_pull_txn   (se_done_pull_txn),
      .se_done_timeout    (se_done_timeout),
      .se_done_owner_lost (se_done_owner_lost),
      .se_fwd_expiry_valid(se_fwd_expiry_valid),
      .se_fwd_expiry_trk  (se_fwd_expiry_trk),
      .trk_done_hold      (trk_done_hold),
      .db_din_head        (db_din_head),
      .db_din_valid       (db_din_valid),
      .db_din_flit        (db_din_flit),
      .db_din_age         (db_din_age),
      .se_din_hold        (se_din_hold),
      .se_din_take        (se_din_take),
      .se_din_write       (se_din_write),
      .se_flt_valid       (se_flt_valid),
      .se_flt             (se_flt),
      .se_flt2_valid      (se_flt2_valid),
      .se_flt2            (se_flt2)
  );

  // DATA BUFFER
  mhn_data_buffer u_data_buffer (
      .clk              (clk),
      .rst_n            (rst_n),
      .home_nid         (home_nid),
      .sf_init_done     (sf_init_done),
      .er_node_nid      (er_node_nid),
      .er_node_valid    (er_node_valid),
      .quarantine_view  (quarantine_view),
      .s_dat_flitv      (s_dat_flitv),
      .s_dat_flit       (s_dat_flit),
      .s_dat_lcrdv      (s_dat_lcrdv_unit),
      .m_dat_flitv      (m_dat_flitv_unit),
      .m_dat_flit       (m_dat_flit),
      .m_dat_lcrdv      (m_dat_lcrdv),
      .db_din_head      (db_din_head),
      .db_din_valid     (db_din_valid),
      .db_din_flit      (db_din_flit),
      .db_din_age       (db_din_age),
      .db_din_behind_age (db_din_behind_age),
      .trk_din_take     (trk_din_take),
      .trk_din_to_alu   (trk_din_to_alu),
      .trk_din_first_beat (trk_din_first_beat),
      .se_din_hold      (din_hold),
      .se_din_take      (se_din_take),
      .se_din_write     (se_din_write),
      .trk_alloc_valid  (trk_alloc_valid),
      .trk_alloc_trk    (trk_alloc_trk),
      .trk_clear_valid  (trk_clear_valid),
      .trk_clear_trk    (trk_clear_trk),
      .trk_ds_valid     (trk_ds_valid),
      .trk_ds_trk       (trk_ds_trk),
      .trk_ds_line      (trk_ds_line),
      .trk_ds_beats     (trk_ds_beats),
      .trk_ds_tgt       (trk_ds_tgt),
      .trk_ds_txn       (trk_ds_txn),
      .trk_ds_opcode    (trk_ds_opcode),
      .trk_ds_resp      (trk_ds_resp),
      .trk_ds_resp_err  (trk_ds_resp_err),
      .db_ds_done_valid (db_ds_done_valid),
      .db_ds_done_trk   (db_ds_done_trk),
      .mi_ct_valid      (mi_ct_valid),
      .mi_ct_flit       (mi_ct_flit),
      .db_ct_ready      (db_ct_ready),
      .mi_fill_valid    (mi_fill_valid),
      .mi_fill_line     (mi_fill_line),
      .mi_fill_beat     (mi_fill_beat),
      .mi_fill_data     (mi_fill_data),
      .mi_fill_poison   (db_fill_poison),
      .mi_fill_err      (mi_fill_err),
      .mi_fill_atomic   (mi_fill_atomic),
      .mi_fill_pull     (mi_fill_pull),
      .mi_fill_first_poison(db_fill_first_poison),
      .mi_brd_valid     (mi_brd_valid),
      .db_brd_ready     (db_brd_ready),
      .mi_brd_line      (mi_brd_line),
      .mi_brd_beat      (mi_brd_beat),
      .db_brd_rvalid    (db_brd_rvalid),
      .db_brd_data      (db_brd_data),
      .db_brd_be        (db_brd_be),
      .db_brd_poison    (db_brd_poison),
      .at_brd_valid     (at_brd_valid),
      .db_at_brd_ready  (db_at_brd_ready),
      .db_at_brd_pending(db_at_brd_pending),
      .at_brd_line      (at_brd_line),
      .at_brd_beat      (at_brd_beat),
      .db_at_brd_rvalid (db_at_brd_rvalid),
      .db_at_brd_data   (db_at_brd_data),
      .db_at_brd_poison (db_at_brd_poison),
      .at_bwr_valid     (at_bwr_valid),
      .db_at_bwr_ready  (db_at_bwr_ready),
      .at_bwr_line      (at_bwr_line),
      .at_bwr_beat      (at_bwr_beat),
      .at_bwr_data      (at_bwr_data),
      .at_bwr_be        (at_bwr_be),
      .trk_pu_lines     (trk_pu_lines),
      .trk_cp_valid     (trk_cp_valid),
      .trk_cp_src       (trk_cp_src),
      .trk_cp_dst       (trk_cp_dst),
      .trk_cp_stale_lines(trk_cp_stale_lines),
      .trk_pull_lines   (trk_pull_lines),
      .db_cp_ready      (db_cp_ready),
      .db_cp_done_valid (db_cp_done_valid),
      .db_cp_done_trk   (db_cp_done_trk),
      .db_cp_done_src   (db_cp_done_src),
      .db_flt_valid     (db_flt_valid),
      .db_flt           (db_flt)
  );

  // MEMORY INTERFACE
  mhn_mem_if u_mem_if (
      .clk                 (clk),
      .rst_n               (rst_n),
      .home_nid            (home_nid),
      .trk_mr_valid        (trk_mr_valid),
      .trk_mr_trk          (trk_mr_trk),
      .trk_mr_addr         (trk_mr_addr),
      .trk_mr_ct           (trk_mr_ct),
      .trk_mr_tgt          (trk_mr_tgt),
      .trk_mr_txn          (trk_mr_txn),
      .trk_mr_resp         (trk_mr_resp),
      .trk_mr_opcode       (trk_mr_opcode),
      .trk_mr_req_txn      (trk_mr_req_txn),
      .mi_mr_done_valid    (mi_mr_done_valid),
      .mi_mr_done_trk      (mi_mr_done_trk),
      .mi_mr_done_err      (mi_mr_done_err),
      .mi_mr_done_beat_err (mi_mr_done_beat_err),
      .mi_mr_done_ct       (mi_mr_done_ct),
      .mi_mr_done_sent     (mi_mr_done_sent),
      .trk_mw_valid        (trk_mw_valid),
      .trk_mw_trk          (trk_mw_trk),
      .trk_mw_addr         (trk_mw_addr),
      .trk_mw_poison_all   (trk_mw_poison_all),
      .trk_mw_owes_resp    (trk_mw_owes_resp),
      .trk_mw_match        (trk_mw_match),
      .trk_mw_opcode       (trk_mw_opcode),
      .trk_mw_txn          (trk_mw_txn),
      .mi_mw_done_valid    (mi_mw_done_valid),
      .mi_mw_done_trk      (mi_mw_done_trk),
      .mi_mw_done_err      (mi_mw_done_err),
      .mi_mw_done_cancelled(mi_mw_done_cancelled),
      .mi_mw_rewrite       (mi_mw_rewrite),
      .mi_mw_error_valid   (mi_mw_error_valid),
      .mi_mw_error_trk     (mi_mw_error_trk),
      .mi_mw_error_resp    (mi_mw_error_resp),
      .mi_ct_valid         (mi_ct_valid),
      .mi_ct_flit          (mi_ct_flit),
      .db_ct_ready         (db_ct_ready),
      .mi_fill_valid       (mi_fill_valid),
      .mi_fill_line        (mi_fill_line),
      .mi_fill_beat        (mi_fill_beat),
      .mi_fill_data        (mi_fill_data),
      .mi_fill_poison      (mi_fill_poison),
      .mi_fill_err         (mi_fill_err),
      .mi_fill_first_poison(mi_fill_first_poison),
      .mi_brd_valid        (mi_brd_valid),
      .db_brd_ready        (db_brd_ready),
      .mi_brd_line         (mi_brd_line),
      .mi_brd_beat         (mi_brd_beat),
      .db_brd_rvalid       (db_brd_rvalid),
      .db_brd_data         (db_brd_data),
      .db_brd_be           (db_brd_be),
      .db_brd_poison       (db_brd_poison),
      .m_axi_awvalid       (m_axi_awvalid_unit),
      .m_axi_awready       (m_axi_awready),
      .m_axi_awid          (m_axi_awid),
      .m_axi_awaddr        (m_axi_awaddr),
      .m_axi_awlen         (m_axi_awlen),
      .m_axi_awsize        (m_axi_awsize),
      .m_axi_awburst       (m_axi_awburst),
      .m_axi_awlock        (m_axi_awlock),
      .m_axi_awcache       (m_axi_awcache),
      .m_axi_awprot        (m_axi_awprot),
      .m_axi_awqos         (m_axi_awqos),
      .m_axi_wvalid        (m_axi_wvalid_unit),
      .m_axi_wready        (m_axi_wready),
      .m_axi_wdata         (m_axi_wdata),
      .m_axi_wstrb         (m_axi_wstrb),
      .m_axi_wlast         (m_axi_wlast),
      .m_axi_wuser         (m_axi_wuser),
      .m_axi_bvalid        (m_axi_bvalid),
      .m_axi_bready        (m_axi_bready_unit),
      .m_axi_bid           (m_axi_bid),
      .m_axi_bresp         (m_axi_bresp),
      .m_axi_arvalid       (m_axi_arvalid_unit),
      .m_axi_arready       (m_axi_arready),
      .m_axi_arid          (m_axi_arid),
      .m_axi_araddr        (m_axi_araddr),
      .m_axi_arlen         (m_axi_arlen),
      .m_axi_arsize        (m_axi_arsize),
      .m_axi_arburst       (m_axi_arburst),
      .m_axi_arlock        (m_axi_arlock),
      .m_axi_arcache       (m_axi_arcache),
      .m_axi_arprot        (m_axi_arprot),
      .m_axi_arqos         (m_axi_arqos),
      .m_axi_rvalid        (m_axi_rvalid),
      .m_axi_rready        (m_axi_rready_unit),
      .m_axi_rid           (m_axi_rid),
      .m_axi_rdata         (m_axi_rdata),
      .m_axi_rresp         (m_axi_rresp),
      .m_axi_rlast         (m_axi_rlast),
      .m_axi_ruser         (m_axi_ruser),
      .mi_flt_valid        (mi_flt_valid),
      .mi_flt              (mi_flt)
  );

  // ATOMICS ALU
  mhn_atomic_alu u_atomic_alu (
      .clk               (clk),
      .rst_n             (rst_n),
      .at_slot_avail     (at_slot_avail),
      .trk_at_alloc_valid(trk_at_alloc_valid),
      .trk_at_alloc_trk  (trk_at_alloc_trk),
      .trk_at_opcode     (trk_at_opcode),
      .trk_at_offset     (trk_at_offset),
      .trk_at_size       (trk_at_size),
      .db_din_valid      (db_din_valid),
      .db_din_flit       (db_din_flit),
      .trk_din_take      (trk_din_take),
      .trk_din_to_alu    (trk_din_to_alu),
      .trk_at_exec_valid (trk_at_exec_valid),
      .trk_at_exec_trk   (trk_at_exec_trk),
      .trk_at_exec_skip  (trk_at_exec_skip),
      .trk_at_check_valid(trk_at_check_valid),
      .trk_at_check_trk  (trk_at_check_trk),
      .at_check_valid    (at_check_valid),
      .at_check_trk      (at_check_trk),
      .at_check_poison   (at_check_poison),
      .at_brd_valid      (at_brd_valid),
      .db_at_brd_ready   (db_at_brd_ready),
      .db_at_brd_pending (db_at_brd_pending),
      .at_brd_line       (at_brd_line),
      .at_brd_beat       (at_brd_beat),
      .db_at_brd_rvalid  (db_at_brd_rvalid),
      .db_at_brd_data    (db_at_brd_data),
      .db_at_brd_poison  (db_at_brd_poison),
      .at_bwr_valid      (at_bwr_valid),
      .db_at_bwr_ready   (db_at_bwr_ready),
      .at_bwr_line       (at_bwr_line),
      .at_bwr_beat       (at_bwr_beat),
      .at_bwr_data       (at_bwr_data),
      .at_bwr_be         (at_bwr_be),
      .at_done_valid     (at_done_valid),
      .at_done_trk       (at_done_trk),
      .at_done_poison    (at_done_poison),
      .at_done_unchanged (at_done_unchanged)
  );

  // ERROR CONTAINMENT AND REGISTERS
  mhn_err_regs u_err_regs (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_apb_psel     (s_apb_psel),
      .s_apb_penable  (s_apb_penable),
      .s_apb_pwrite   (s_apb_pwrite),
      .s_apb_paddr    (s_apb_paddr),
      .s_apb_pwdata   (s_apb_pwdata),
      .s_apb_pstrb    (s_apb_pstrb),
      .s_apb_pprot    (s_apb_pprot),
      .s_apb_pready   (s_apb_pready_unit),
      .s_apb_prdata   (s_apb_prdata),
      .s_apb_pslverr  (s_apb_pslverr),
      .irq            (irq_unit),
      .sf_init_done   (sf_init_done),
      .sf_rel_busy    (sf_rel_busy),
      .sf_rel_done    (sf_rel_done),
      .flt_valid      (flt_valid),
      .flt            (flt),
      .er_node_nid    (er_node_nid),
      .er_node_valid  (er_node_valid),
      .er_node_trusted(er_node_trusted),
      .er_quarantined (er_quarantined),
      .er_to_snp      (er_to_snp),
      .er_to_wdata    (er_to_wdata),
      .er_to_compack  (er_to_compack),
      .er_to_pull     (er_to_pull),
      .er_to_credit   (er_to_credit),
      .er_rel_valid   (er_rel_valid),
      .er_rel_slot    (er_rel_slot)
  );

  // GATED OUTPUTS
  assign m_rsp_flitv     = m_rsp_flitv_unit & rst_n;
  assign s_rsp_ack_lcrdv = s_rsp_ack_lcrdv_unit & rst_n;
  assign s_rsp_snp_lcrdv = s_rsp_snp_lcrdv_unit & rst_n;
  assign m_snp_flitv     = m_snp_flitv_unit & rst_n;
  assign s_dat_lcrdv     = s_dat_lcrdv_unit & rst_n;
  assign m_dat_flitv     = m_dat_flitv_unit & rst_n;
  assign m_axi_awvalid   = m_axi_awvalid_unit & rst_n;
  assign m_axi_wvalid    = m_axi_wvalid_unit & rst_n;
  assign m_axi_bready    = m_axi_bready_unit & rst_n;
  assign m_axi_arvalid   = m_axi_arvalid_unit & rst_n;
  assign m_axi_rready    = m_axi_rready_unit & rst_n;
  assign s_apb_pready    = s_apb_pready_unit & rst_n;
  assign irq             = irq_unit & rst_n;

endmodule
