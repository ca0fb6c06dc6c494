// Unit testbench of the tracker with the protocol engine and the stash unit.

`timescale 1ns / 1ps
`include "mhn_defs.vh"

module tb_tracker;

  localparam int N = `MHN_TRK_N;
  localparam logic [10:0] HOME = 11'h7f0;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // NODE TABLE: caching slots 0-15 have NID 0x100+slot, slots 0-7 trusted
  logic [`MHN_SLOT_N*`MHN_NID_W-1:0] er_node_nid;
  logic [`MHN_SLOT_N-1:0] er_node_valid = '1;
  logic [`MHN_SLOT_N-1:0] er_node_trusted = 32'h0000_00ff;
  logic [`MHN_SLOT_N-1:0] er_quarantined = '0;
  logic [`MHN_TO_W-1:0] er_to_wdata = 12'd40;
  logic [`MHN_TO_W-1:0] er_to_compack = 12'd40;
  logic [`MHN_TO_W-1:0] er_to_pull = 12'd40;
  for (genvar s = 0; s < `MHN_SLOT_N; s++) begin : g_nid
    assign er_node_nid[s*`MHN_NID_W+:`MHN_NID_W] = 11'h100 + s;
  end
  function automatic logic [10:0] nid_of(int slot);
    return 11'h100 + slot;
  endfunction

  // DUT SIGNALS
  logic ing_req_valid = 1'b0;
  logic [`MHN_RQ_W-1:0] ing_req = '0;
  logic [1:0] ing_pcrd_reserve = '0;
  logic ing_pcrd_next = 1'b0;
  logic trk_req_accept, trk_req_retry, trk_pcrd_release, trk_owe_valid;
  logic [`MHN_SLOT_W-1:0] trk_owe_slot;
  logic [`MHN_TRK_W:0] trk_free_count;
  logic ing_rsp_valid = 1'b0;
  logic [`MHN_RSP_W-1:0] ing_rsp_flit = '0;
  logic trk_ing_rsp_ready, trk_ing_rsp_sent;
  logic trk_lk_valid, sf_lk_ready;
  logic [`MHN_TRK_W-1:0] trk_lk_trk;
  logic [`MHN_LINE_W-1:0] trk_lk_addr;
  logic [`MHN_SF_SET_W-1:0] sf_pin_set;
  logic [`MHN_SF_SET_W-1:0] sf_pin_set_test = '0;
  logic pin_follow = 1'b0;  // sf_pin_set follows the lookup in L2, as the filter drives it
  logic [`MHN_SF_WAYS-1:0] trk_pin_ways;
  logic trk_held_valid;
  logic [`MHN_SF_WAY_W-1:0] trk_held_way;
  logic sf_res_valid;
  logic [`MHN_TRK_W-1:0] sf_res_trk;
  logic [`MHN_LINE_W-1:0] sf_res_addr;
  logic sf_res_hit;
  logic [`MHN_SF_WAY_W-1:0] sf_res_way;
  logic [`MHN_CSLOT_N-1:0] sf_res_presence;
  logic sf_res_owner_valid;
  logic [`MHN_CSLOT_W-1:0] sf_res_owner;
  logic sf_res_owner_quar;
  logic sf_res_alloc_ok;
  logic sf_res_victim_valid;
  logic [`MHN_LINE_W-1:0] sf_res_victim_addr;
  logic [`MHN_CSLOT_N-1:0] sf_res_victim_presence;
  logic sf_res_victim_owner_valid;
  logic sf_res_victim_owner_quar;
  logic [`MHN_CSLOT_W-1:0] sf_res_victim_owner;
  logic trk_upd_valid, trk_upd_line_valid, trk_upd_owner_valid;
  logic [`MHN_CSLOT_N-1:0] trk_upd_presence;
  logic [`MHN_CSLOT_W-1:0] trk_upd_owner;
  logic sf_rel_busy = 1'b0;
  logic sf_pz_valid = 1'b0;
  logic [`MHN_LINE_W-1:0] sf_pz_addr = '0;
  logic trk_pz_ready;
  logic trk_pz_room;
  logic trk_pz_batch_room;
  logic trk_grant_room;
  logic trk_snp_valid, trk_snp_fwd, trk_snp_ret_to_src, trk_snp_dngtsd, trk_snp_dndp;
  logic [`MHN_TRK_W-1:0] trk_snp_trk;
  logic [`MHN_SNP_OP_W-1:0] trk_snp_opcode;
  logic [`MHN_CSLOT_N-1:0] trk_snp_targets, trk_snp_presence;
  logic [`MHN_LINE_W-1:0] trk_snp_addr;
  logic [ `MHN_NID_W-1:0] trk_snp_fwd_nid;
  logic [ `MHN_TXN_W-1:0] trk_snp_fwd_txn;
  logic [`MHN_LPID_W-1:0] trk_snp_lpid;
  logic trk_snp_lpid_valid, trk_snp_owner_valid;
  logic [`MHN_CSLOT_W-1:0] trk_snp_owner;
  logic trk_snp_stash;
  logic [`MHN_CSLOT_W-1:0] trk_snp_stash_slot;
  logic [`MHN_SNP_OP_W-1:0] trk_snp_stash_opcode;
  logic [`MHN_REQ_OP_W-1:0] trk_snp_req_opcode;
  logic [`MHN_TXN_W-1:0] trk_snp_req_txn;
  logic se_done_valid = 1'b0;
  logic [`MHN_TRK_W-1:0] se_done_trk = '0;
  logic se_done_data = 1'b0, se_done_dirty = 1'b0, se_done_fwded = 1'b0;
  logic [`MHN_ST_W-1:0] se_done_fwd_state = '0;
  logic se_done_pull = 1'b0, se_done_timeout = 1'b0, se_done_owner_lost = 1'b0;
  logic [`MHN_TXN_W-1:0] se_done_pull_txn = '0;
  // snoop answers at the ports and the snoop engine's forwarding expiry
  logic s_rsp_snp_flitv = 1'b0;
  logic [`MHN_RSP_W-1:0] s_rsp_snp_flit = '0;
  logic s_dat_flitv = 1'b0;
  logic [`MHN_DAT_W-1:0] s_dat_flit = '0;
  logic se_fwd_expiry_valid = 1'b0;
  logic [`MHN_TRK_W-1:0] se_fwd_expiry_trk = '0;
  logic [`MHN_TRK_N-1:0] trk_done_hold;
  logic ack_rin_valid = 1'b0;
  logic [`MHN_RSP_W-1:0] ack_rin_flit = '0;
  logic [`MHN_ACK_WAIT_W-1:0] ack_rin_wait = '0;
  logic trk_rin_take;
  logic db_din_valid = 1'b0;
  logic [`MHN_DAT_W-1:0] db_din_flit = '0;
  // The flit shown is the queue head, valid at the port in the cycle before.
  wire db_din_head = db_din_valid;
  logic [`MHN_TO_W:0] db_din_age = (`MHN_TO_W + 1)'(1);  // shown the cycle after the port
  logic [`MHN_TO_W:0] db_din_behind_age = '0;  // every beat is shown alone
  wire trk_din_hold;
  logic trk_din_take, trk_din_to_alu;
  wire trk_din_first_beat;
  logic trk_alloc_valid;
  logic [`MHN_TRK_W-1:0] trk_alloc_trk;
  logic trk_clear_valid;
  logic [`MHN_TRK_W-1:0] trk_clear_trk;
  logic trk_ds_valid;
  logic [`MHN_TRK_W-1:0] trk_ds_trk, trk_ds_line;
  logic [1:0] trk_ds_beats;
  logic [`MHN_NID_W-1:0] trk_ds_tgt;
  logic [`MHN_TXN_W-1:0] trk_ds_txn;
  logic [`MHN_DAT_OP_W-1:0] trk_ds_opcode;
  logic [`MHN_ST_W-1:0] trk_ds_resp;
  logic [3:0] trk_ds_resp_err;
  logic db_ds_done_valid = 1'b0;
  logic [`MHN_TRK_W-1:0] db_ds_done_trk = '0;
  logic trk_mr_valid, trk_mr_ct;
  logic [`MHN_TRK_W-1:0] trk_mr_trk;
  logic [`MHN_LINE_W-1:0] trk_mr_addr;
  logic [`MHN_NID_W-1:0] trk_mr_tgt;
  logic [`MHN_TXN_W-1:0] trk_mr_txn;
  logic [`MHN_ST_W-1:0] trk_mr_resp;
  logic [`MHN_REQ_OP_W-1:0] trk_mr_opcode;  // not checked by this bench
  logic [`MHN_TXN_W-1:0] trk_mr_req_txn;  // not checked by this bench
  logic mi_mr_done_valid = 1'b0;
  logic [`MHN_TRK_W-1:0] mi_mr_done_trk = '0;
  logic [1:0] mi_mr_done_err = '0, mi_mr_done_sent = '0;
  logic [3:0] mi_mr_done_beat_err = '0;
  logic mi_mr_done_ct = 1'b0;
  logic trk_mw_valid, trk_mw_poison_all, trk_mw_owes_resp;
  logic [`MHN_TRK_W-1:0] trk_mw_trk;
  logic [`MHN_LINE_W-1:0] trk_mw_addr;
  logic mi_mw_done_valid = 1'b0;
  logic [`MHN_TRK_W-1:0] mi_mw_done_trk = '0;
  logic [1:0] mi_mw_done_err = '0;
  logic mi_mw_done_cancelled = 1'b0;
  logic [`MHN_TRK_N-1:0] trk_mw_match;
  logic [`MHN_REQ_OP_W-1:0] trk_mw_opcode;  // not checked by this bench
  logic [`MHN_TXN_W-1:0] trk_mw_txn;  // not checked by this bench
  logic [`MHN_TRK_N-1:0] mi_mw_rewrite = '0;
  logic mi_mw_error_valid = 1'b0;
  logic [`MHN_TRK_W-1:0] mi_mw_error_trk = '0;
  logic [1:0] mi_mw_error_resp = '0;
  logic trk_at_alloc_valid, trk_at_exec_valid;
  logic [`MHN_TRK_W-1:0] trk_at_alloc_trk, trk_at_exec_trk;
  logic [`MHN_REQ_OP_W-1:0] trk_at_opcode;
  logic [5:0] trk_at_offset;
  logic [2:0] trk_at_size;
  logic m_rsp_flitv;
  logic [`MHN_RSP_W-1:0] m_rsp_flit;
  logic m_rsp_lcrdv;
  logic trk_flt_valid;
  logic [`MHN_FLT_W-1:0] trk_flt;
  logic trk_ack_flt_valid;
  logic [`MHN_FLT_W-1:0] trk_ack_flt;
  logic [`MHN_NID_W-1:0] home_nid = HOME;
  logic sf_init_done = 1'b1;
  logic at_slot_avail = 1'b0;
  logic at_done_valid = 1'b0;
  logic [`MHN_TRK_W-1:0] at_done_trk = '0;
  logic at_done_poison = 1'b0;
  logic at_done_unchanged = 1'b0;
  logic [`MHN_TRK_N-1:0] trk_pu_lines;
  logic [`MHN_TRK_N-1:0] trk_atomic_lines;  // not checked by this bench
  logic [`MHN_TRK_N-1:0] trk_poison_read_lines;  // not checked by this bench
  logic [`MHN_TRK_N-1:0] trk_pull_lines;  // not checked by this bench
  logic trk_at_exec_skip;  // not checked by this bench
  logic trk_cp_valid;
  logic [`MHN_TRK_W-1:0] trk_cp_src, trk_cp_dst;
  logic [`MHN_TRK_N-1:0] trk_cp_stale_lines;
  logic db_cp_ready = 1'b1;
  logic db_cp_done_valid = 1'b0;
  logic [`MHN_TRK_W-1:0] db_cp_done_trk = '0;
  logic [`MHN_TRK_W-1:0] db_cp_done_src = '0;
  logic trk_at_check_valid;
  logic [`MHN_TRK_W-1:0] trk_at_check_trk;
  logic at_check_valid = 1'b0;
  logic [`MHN_TRK_W-1:0] at_check_trk = '0;
  logic at_check_poison = 1'b0;

  // engine wires
  logic trk_pe_valid, trk_pe_trusted, trk_pe_bi_free, trk_pe_bi_valid;
  logic trk_pe_stash, trk_pe_pull;
  logic [`MHN_TRK_W-1:0] trk_pe_trk, trk_pe_bi_trk;
  logic [`MHN_REQ_OP_W-1:0] trk_pe_opcode;
  logic [  `MHN_SLOT_W-1:0] trk_pe_slot;
  logic trk_pe_retry_ok, trk_pe_plain, trk_pe_slot_short, trk_pe_pace_short, pe_retry;
  logic pe_redo, pe_upd_valid, pe_upd_line_valid, pe_upd_owner_valid, pe_bi_valid;
  logic [`MHN_CSLOT_N-1:0] pe_upd_presence, pe_snp_targets;
  logic [`MHN_CSLOT_W-1:0] pe_upd_owner;
  logic pe_snp_valid, pe_snp_fwd, pe_wd_valid, pe_r_owner, pe_rsp_valid;
  logic [`MHN_SNP_OP_W-1:0] pe_snp_opcode;
  logic [1:0] pe_wd_mode;
  logic [`MHN_RSP_OP_W-1:0] pe_rsp_opcode;
  logic [`MHN_ST_W-1:0] pe_rsp_resp;
  logic pe_l4_valid, pe_l4_ds, pe_l4_rd, pe_l4_mw, pe_l4_pz, pe_l4_rsp_valid, pe_l4_fu_valid;
  logic [`MHN_ST_W-1:0] pe_l4_grant, pe_l4_rsp_resp;
  logic [`MHN_RSP_OP_W-1:0] pe_l4_rsp_opcode, pe_l4_fu_opcode;
  logic [1:0] pe_l4_fu_cond;
  logic pe_cmp_valid, pe_cmp_ds, pe_cmp_rd, pe_cmp_mw, pe_cmp_pz, pe_cmp_rsp_valid, pe_cmp_fu_valid;
  logic [`MHN_TRK_W-1:0] pe_cmp_trk;
  logic [`MHN_ST_W-1:0] pe_cmp_grant, pe_cmp_rsp_resp;
  logic [`MHN_RSP_OP_W-1:0] pe_cmp_rsp_opcode, pe_cmp_fu_opcode;
  logic [1:0] pe_cmp_fu_cond;
  logic trk_st_valid, trk_st_ok;
  logic [`MHN_TRK_W-1:0] trk_st_trk, st_cmp_trk;
  logic [`MHN_REQ_OP_W-1:0] trk_st_opcode, st_cmp_pull_opcode;
  logic [`MHN_CSLOT_W-1:0] trk_st_slot;
  logic st_rsp_valid, st_snp_valid, st_fu_valid, st_cmp_valid, st_cmp_pull, st_cmp_fu_valid;
  logic [`MHN_SNP_OP_W-1:0] st_snp_opcode;
  logic [`MHN_CSLOT_N-1:0] st_snp_targets;
  logic [1:0] st_cmp_fu_cond;

  // ERROR UNIT MODEL
  // A timeout record quarantines its node, which the error unit shows three
  // cycles after the fault port. The model shows it for one cycle only, so
  // later tests can use the node again.
  logic [`MHN_SLOT_N-1:0] timeout_quar_q[3] = '{default: '0};
  wire [`MHN_SLOT_N-1:0] timeout_quar = timeout_quar_q[2];
  function automatic logic [`MHN_SLOT_N-1:0] timeout_slot(logic valid, logic [`MHN_FLT_W-1:0] flt);
    logic [`MHN_FC_W-1:0] fc = flt[`MHN_FLT_CLASS];
    logic [`MHN_NID_W-1:0] nid = flt[`MHN_FLT_NID];
    return (valid && fc >= `MHN_FC_SNP_TIMEOUT && fc <= `MHN_FC_PULL_TIMEOUT &&
            nid >= 11'h100 && nid < 11'h100 + `MHN_SLOT_N) ?
        (`MHN_SLOT_N'(1) << (nid - 11'h100)) : '0;
  endfunction
  always @(posedge clk) begin
    timeout_quar_q[0] <= timeout_slot(trk_flt_valid, trk_flt) |
        timeout_slot(trk_ack_flt_valid, trk_ack_flt);
    timeout_quar_q[1] <= timeout_quar_q[0];
    timeout_quar_q[2] <= timeout_quar_q[1];
  end

  // The slice gives every unit the tracker's pending timeouts with QUAR_STATUS.
  wire [`MHN_SLOT_N-1:0] trk_timed_out;
  // SNP output: a job's flit is valid at m_snp in the cycle after the job,
  // and a forwarding snoop goes to the owner
  logic snp_out_valid = 1'b0;
  logic [`MHN_SNP_W-1:0] snp_out_flit = '0;
  int fwd_owner[N];
  always @(posedge clk) begin
    snp_out_valid <= trk_snp_valid;
    snp_out_flit  <= '0;
    snp_out_flit[`MHN_SNP_OPCODE] <= trk_snp_opcode;
    snp_out_flit[`MHN_SNP_TXN] <= `MHN_TXN_W'(trk_snp_trk);
    snp_out_flit[`MHN_SNP_TGT] <= trk_snp_fwd ? nid_of(int'(trk_snp_owner)) : '0;
    if (trk_snp_valid && trk_snp_fwd) fwd_owner[trk_snp_trk] = int'(trk_snp_owner);
  end

  mhn_tracker u_tracker (
      .*,
      .er_quarantined (er_quarantined | timeout_quar),
      .quarantine_view(er_quarantined | timeout_quar | trk_timed_out)
  );

  mhn_proto_engine u_proto_engine (.*);

  mhn_stash_unit u_stash_unit (.*);

  // SCOREBOARD
  int n_pass = 0;
  int n_fail = 0;
  task automatic check(input bit cond, input string what);
    if (cond) begin
      n_pass++;
    end else begin
      n_fail++;
      $display("FAIL at %0t: %s", $time, what);
    end
  endtask

  // FILTER MODEL
  // Three-stage pipeline from the L1 handshake to the L4 result, and a table of
  // lines with presence and owner. A victim can be armed for the next miss.
  typedef struct packed {
    logic [15:0] pres;
    logic ov;
    logic [3:0] own;
  } sf_line_t;
  sf_line_t sf_tab[logic [`MHN_LINE_W-1:0]];
  logic sf_stall = 1'b0;
  logic sf_no_alloc = 1'b0;  // the filter refuses every way
  logic [`MHN_SF_WAY_W-1:0] sf_way_of[logic [`MHN_LINE_W-1:0]];  // way of a line, else way 3
  logic vic_arm = 1'b0;
  logic [`MHN_LINE_W-1:0] vic_addr = '0;
  logic [15:0] vic_pres = '0;
  logic p2_v = 0, p3_v = 0, p4_v = 0;
  logic [`MHN_TRK_W-1:0] p2_t, p3_t, p4_t;
  logic [`MHN_LINE_W-1:0] p2_a, p3_a, p4_a;
  int lk_count [logic [`MHN_TRK_W-1:0]];
  int lk_cycle;
  int cyc = 0;
  always @(posedge clk) cyc <= cyc + 1;

  assign sf_lk_ready = ~sf_stall;
  assign sf_pin_set = pin_follow ? p2_a[`MHN_SF_LINE_SET] : sf_pin_set_test;

  // held way sent with each lookup in L2
  typedef struct {
    logic [`MHN_TRK_W-1:0] trk;
    logic valid;
    logic [`MHN_SF_WAY_W-1:0] way;
  } held_t;
  held_t held_q[$];
  always @(posedge clk) begin
    if (p2_v) held_q.push_back('{p2_t, trk_held_valid, trk_held_way});
  end
  function automatic int held_find(logic [`MHN_TRK_W-1:0] t, int nth);
    int n;
    n = 0;
    foreach (held_q[k]) begin
      if (held_q[k].trk == t) begin
        if (n == nth) return k;
        n++;
      end
    end
    return -1;
  endfunction
  always @(posedge clk) begin
    p2_v <= trk_lk_valid & sf_lk_ready;
    p2_t <= trk_lk_trk;
    p2_a <= trk_lk_addr;
    p3_v <= p2_v;
    p3_t <= p2_t;
    p3_a <= p2_a;
    p4_v <= p3_v;
    p4_t <= p3_t;
    p4_a <= p3_a;
    if (trk_lk_valid & sf_lk_ready) begin
      lk_count[trk_lk_trk] = lk_count.exists(trk_lk_trk) ? lk_count[trk_lk_trk] + 1 : 1;
      lk_cycle = cyc;
    end
  end
  always_comb begin
    sf_res_valid = p4_v;
    sf_res_trk = p4_t;
    sf_res_addr = p4_a;
    sf_res_hit = p4_v && sf_tab.exists(p4_a);
    sf_res_way = sf_way_of.exists(p4_a) ? sf_way_of[p4_a] : 4'd3;
    sf_res_presence = sf_res_hit ? sf_tab[p4_a].pres & ~er_quarantined[15:0] : '0;
    sf_res_owner = sf_res_hit ? sf_tab[p4_a].own : '0;
    sf_res_owner_quar = sf_res_hit && sf_tab[p4_a].ov && er_quarantined[sf_tab[p4_a].own];
    sf_res_owner_valid = sf_res_hit ? sf_tab[p4_a].ov && !sf_res_owner_quar : 1'b0;
    sf_res_alloc_ok = sf_res_hit || !sf_no_alloc;
    sf_res_victim_valid = vic_arm && !sf_res_hit;
    sf_res_victim_addr = vic_addr;
    sf_res_victim_presence = vic_pres;
    sf_res_victim_owner_valid = 1'b0;
    sf_res_victim_owner_quar = 1'b0;
    sf_res_victim_owner = '0;
  end
  logic upd_seen = 0;
  logic [15:0] upd_pres;
  logic upd_ov;
  logic [3:0] upd_own;
  logic upd_lv;
  always @(posedge clk) begin
    if (sf_res_valid && trk_upd_valid) begin
      upd_seen <= 1'b1;
      upd_pres <= trk_upd_presence;
      upd_ov   <= trk_upd_owner_valid;
      upd_own  <= trk_upd_owner;
      upd_lv   <= trk_upd_line_valid;
      if (trk_upd_line_valid) begin
        sf_tab[sf_res_addr] = '{trk_upd_presence, trk_upd_owner_valid, trk_upd_owner};
      end else begin
        sf_tab.delete(sf_res_addr);
      end
    end
    if (sf_res_valid && sf_res_victim_valid && trk_upd_valid) begin
      vic_arm <= 1'b0;
      sf_tab.delete(vic_addr);
    end
  end

  // OUTPUT MONITORS
  typedef struct {
    int cyc;
    logic [6:0] trk;
    logic [4:0] op;
    logic [15:0] tg;
    logic fwd;
    logic [10:0] fnid;
    logic [11:0] ftxn;
    logic [41:0] addr;
    logic ov;
    logic [3:0] own;
  } snp_t;
  typedef struct {
    int cyc;
    logic [6:0] trk;
    logic ct;
    logic [10:0] tgt;
    logic [11:0] txn;
    logic [2:0] resp;
    logic [41:0] addr;
  } mr_t;
  typedef struct {
    int cyc;
    logic [6:0] trk;
    logic pz;
    logic owes;
  } mw_t;
  typedef struct {
    int cyc;
    logic [6:0] trk;
    logic [1:0] beats;
    logic [10:0] tgt;
    logic [11:0] txn;
    logic [2:0] resp;
    logic [1:0] err;
    logic [6:0] line;
  } ds_t;
  typedef struct {
    int cyc;
    logic [6:0] trk;
    logic [6:0] op;
    logic [5:0] off;
    logic [2:0] size;
  } ata_t;
  typedef struct {
    int cyc;
    logic [6:0] trk;
  } atx_t;
  ata_t ata_q[$];
  atx_t atx_q[$];
  atx_t atc_q[$];  // poison checks asked of the ALU
  typedef struct {
    int cyc;
    logic [6:0] src;
    logic [6:0] dst;
  } cp_t;
  cp_t cp_q[$];  // line copies asked of the data buffer
  int pu_cyc[logic [6:0]];  // lines whose unwritten chunks were poisoned
  int ds_done_cyc[logic [6:0]];
  int mr_done_cyc[logic [6:0]];  // a read whose beats all went out as cut-through
  snp_t snp_q[$];
  mr_t mr_q[$];
  mw_t mw_q[$];
  ds_t ds_q[$];
  logic [`MHN_RSP_W-1:0] rsp_q[$];
  logic [`MHN_FLT_W-1:0] flt_q[$];
  logic [`MHN_FLT_W-1:0] entry_flt_q[$];  // the entry records only, not the refused CompAcks
  int snp_out_cyc[logic [6:0]];  // cycle the entry's snoop was valid at m_snp
  logic done_hold_seen = 1'b0;
  int pcrd_releases = 0;
  int owe_slots[$];
    logic rsp_credit_return = 1'b0;
  logic rsp_hold = 1'b0;  // keep returned RSP credits until released
  int rsp_owed = 0;
  logic rsp_credit_init = 1'b0;
  assign m_rsp_lcrdv = rsp_credit_return | rsp_credit_init;
  int mr_lat = 2;  // cycles from AR to done
  int ds_lat = 2;  // cycles from a data send to its done
  int cp_lat = 6;  // cycles from a line copy to its done
  int cp_bad = 0;  // copies asked while the copy unit was busy
  logic [1:0] mr_err = 2'b00;  // RespErr of the model's read done
  logic mw_hold = 0;  // hold B responses
  int mw_pending[$];

  always @(posedge clk) begin
    if (trk_snp_valid)
      snp_q.push_back('{cyc, trk_snp_trk, trk_snp_opcode, trk_snp_targets, trk_snp_fwd,
                      trk_snp_fwd_nid, trk_snp_fwd_txn, trk_snp_addr, trk_snp_owner_valid,
                      trk_snp_owner});
    if (trk_mr_valid)
      mr_q.push_back('{cyc, trk_mr_trk, trk_mr_ct, trk_mr_tgt, trk_mr_txn, trk_mr_resp, trk_mr_addr
                     });
    if (trk_mw_valid) begin
      mw_q.push_back('{cyc, trk_mw_trk, trk_mw_poison_all, trk_mw_owes_resp});
      mw_pending.push_back(trk_mw_trk);
    end
    if (trk_ds_valid)
      ds_q.push_back('{cyc, trk_ds_trk, trk_ds_beats, trk_ds_tgt, trk_ds_txn, trk_ds_resp,
                     trk_ds_resp_err[1:0], trk_ds_line});
    if (m_rsp_flitv) rsp_q.push_back(m_rsp_flit);
        if (rsp_hold) begin
      if (m_rsp_flitv) rsp_owed++;
      rsp_credit_return <= 1'b0;
    end else if (m_rsp_flitv) begin
      rsp_credit_return <= 1'b1;
    end else if (rsp_owed > 0) begin
      rsp_owed--;
      rsp_credit_return <= 1'b1;
    end else begin
      rsp_credit_return <= 1'b0;
    end
    // a refused CompAck's record leaves on the acknowledgement lane's port
    if (trk_ack_flt_valid) flt_q.push_back(trk_ack_flt);
    if (trk_flt_valid) flt_q.push_back(trk_flt);
    if (trk_flt_valid) entry_flt_q.push_back(trk_flt);
    if (snp_out_valid) snp_out_cyc[7'(snp_out_flit[`MHN_SNP_TXN])] = cyc;
    if (trk_done_hold != '0) done_hold_seen = 1'b1;
    if (trk_pcrd_release) pcrd_releases++;
    if (trk_owe_valid) owe_slots.push_back(int'(trk_owe_slot));
    if (trk_at_alloc_valid)
      ata_q.push_back('{cyc, trk_at_alloc_trk, trk_at_opcode, trk_at_offset, trk_at_size});
    if (trk_at_exec_valid) atx_q.push_back('{cyc, trk_at_exec_trk});
    if (trk_at_check_valid) atc_q.push_back('{cyc, trk_at_check_trk});
    if (trk_cp_valid) cp_q.push_back('{cyc, trk_cp_src, trk_cp_dst});
    for (int l = 0; l < `MHN_TRK_N; l++) if (trk_pu_lines[l]) pu_cyc[7'(l)] = cyc;
    if (db_ds_done_valid) ds_done_cyc[db_ds_done_trk] = cyc;
    if (mi_mr_done_valid && mi_mr_done_sent == 2'b11) mr_done_cyc[mi_mr_done_trk] = cyc;
  end

  // MEMORY AND DATA BUFFER MODELS
  // Read done after mr_lat cycles with both beats sent when cut-through;
  // data sends done two cycles after issue; B after one cycle unless held.
  always @(posedge clk) begin
    if (trk_mr_valid) begin
      automatic logic [6:0] t = trk_mr_trk;
      automatic logic c = trk_mr_ct;
      fork
        begin
          repeat (mr_lat) @(posedge clk);
          @(negedge clk);
          mi_mr_done_valid = 1'b1;
          mi_mr_done_trk   = t;
          mi_mr_done_sent  = c ? 2'b11 : 2'b00;
          mi_mr_done_err   = mr_err;
          mi_mr_done_beat_err = {mr_err, mr_err};
          mi_mr_done_ct    = c;
          @(negedge clk);
          mi_mr_done_valid = 1'b0;
          mi_mr_done_err   = 2'b00;
          mi_mr_done_beat_err = 4'b0000;
          mi_mr_done_ct    = 1'b0;
        end
      join_none
    end
    // one copy at a time, done cp_lat cycles after it was asked
    if (trk_cp_valid) begin
      automatic logic [6:0] src = trk_cp_src;
      automatic logic [6:0] dst = trk_cp_dst;
      if (!db_cp_ready) cp_bad++;
      fork
        begin
          @(negedge clk);
          db_cp_ready = 1'b0;
          repeat (cp_lat) @(posedge clk);
          @(negedge clk);
          db_cp_done_valid = 1'b1;
          db_cp_done_trk   = dst;
          db_cp_done_src   = src;
          @(negedge clk);
          db_cp_done_valid = 1'b0;
          db_cp_ready      = 1'b1;
        end
      join_none
    end
    if (trk_ds_valid) begin
      automatic logic [6:0] t = trk_ds_trk;
      fork
        begin
          repeat (ds_lat) @(posedge clk);
          @(negedge clk);
          db_ds_done_valid = 1'b1;
          db_ds_done_trk   = t;
          @(negedge clk);
          db_ds_done_valid = 1'b0;
        end
      join_none
    end
  end
  always @(negedge clk) begin
    mi_mw_done_valid <= 1'b0;
    if (!mw_hold && mw_pending.size() > 0) begin
      mi_mw_done_valid <= 1'b1;
      mi_mw_done_trk   <= mw_pending.pop_front();
    end
  end

    // trk_ing_rsp_sent must mark exactly the cycles an ingress flit is on m_rsp
  int ing_taken = 0;
  int ing_sent_count = 0;
  int ing_sent_bad = 0;
  logic [`MHN_RSP_W-1:0] ing_taken_q[$];
  always @(posedge clk) begin
    if (trk_ing_rsp_ready) ing_taken_q.push_back(ing_rsp_flit);
    if (trk_ing_rsp_sent) begin
      ing_sent_count++;
      if (!m_rsp_flitv || ing_taken_q.size() == 0 || m_rsp_flit != ing_taken_q[0]) ing_sent_bad++;
      if (ing_taken_q.size() > 0) void'(ing_taken_q.pop_front());
    end
    if (trk_ing_rsp_ready) ing_taken++;
  end

  // STIMULUS HELPERS
  function automatic logic [`MHN_LINE_W-1:0] line(int n);
    return `MHN_LINE_W'(n) << 3 | 42'h1000;  // distinct sets
  endfunction

  logic last_accept;
  int   last_trk;
  task automatic req(input logic [6:0] op, input logic [41:0] ln, input int slot,
                     input logic [11:0] txn, input bit expack, input bit credited = 0,
                     input int stash_slot = -1, input logic [7:0] grp = 8'h0,
                     input logic [5:0] offset = 6'd0, input logic [2:0] size = 3'd6);
    logic [`MHN_RQ_W-1:0] r;
    r = '0;
    r[`MHN_RQ_OPCODE] = op;
    r[`MHN_RQ_ADDR] = {ln, offset};
    r[`MHN_RQ_SIZE] = size;
    r[`MHN_RQ_SRCNID] = nid_of(slot);
    r[`MHN_RQ_TXN] = txn;
    r[`MHN_RQ_SRCSLOT] = slot[4:0];
    r[`MHN_RQ_EXPCOMPACK] = expack;
    r[`MHN_RQ_CREDITED] = credited;
    r[`MHN_RQ_TRUSTED] = er_node_trusted[slot];
    r[`MHN_RQ_CACHING] = (slot < 16);
    if (stash_slot >= 0) begin
      r[`MHN_RQ_STASHOK]   = 1'b1;
      r[`MHN_RQ_STASHSLOT] = stash_slot[3:0];
      r[`MHN_RQ_STASHNID]  = nid_of(stash_slot);
    end
    r[`MHN_RQ_STASHGRP] = grp;
    @(negedge clk);
    ing_req = r;
    ing_req_valid = 1'b1;
    forever begin
      @(posedge clk);
      if (trk_req_accept || trk_req_retry) break;
    end
    last_accept = trk_req_accept;
    last_trk = u_tracker.alloc_index;
    @(negedge clk);
    ing_req_valid = 1'b0;
  endtask

    logic ack_took = 1'b0;

  task automatic compack_from(input int trk, input logic [10:0] nid);
    @(negedge clk);
    ack_rin_flit = '0;
    ack_rin_flit[`MHN_RSP_OPCODE] = `MHN_RSP_COMP_ACK;
    ack_rin_flit[`MHN_RSP_SRC] = nid;
    ack_rin_flit[`MHN_RSP_TGT] = HOME;
    ack_rin_flit[`MHN_RSP_TXN] = 12'(trk);
    ack_rin_valid = 1'b1;
    @(negedge clk);
    ack_rin_valid = 1'b0;
  endtask

  // The acknowledgement lane shows heads with lane wait w_before from cycle
  // first on, and in cycle show its head is the CompAck with lane wait w
  // (valid at the port in cycle show - 1 - w).
  task automatic compack_lane(input int trk, input int slot, input int first, input int show,
                              input int w_before, input int w);
    @(negedge clk);
    while (cyc < first) @(negedge clk);
    while (cyc < show) begin
      ack_rin_wait = `MHN_ACK_WAIT_W'(w_before);
      @(negedge clk);
    end
    ack_rin_flit = '0;
    ack_rin_flit[`MHN_RSP_OPCODE] = `MHN_RSP_COMP_ACK;
    ack_rin_flit[`MHN_RSP_SRC] = nid_of(slot);
    ack_rin_flit[`MHN_RSP_TGT] = HOME;
    ack_rin_flit[`MHN_RSP_TXN] = 12'(trk);
    ack_rin_wait = `MHN_ACK_WAIT_W'(w);
    ack_rin_valid = 1'b1;
    #1 ack_took = trk_rin_take;
    @(negedge clk);
    ack_rin_valid = 1'b0;
    ack_rin_wait = '0;
  endtask

  task automatic compack(input int trk, input int slot);
    @(negedge clk);
    ack_rin_flit = '0;
    ack_rin_flit[`MHN_RSP_OPCODE] = `MHN_RSP_COMP_ACK;
    ack_rin_flit[`MHN_RSP_SRC] = nid_of(slot);
    ack_rin_flit[`MHN_RSP_TGT] = HOME;
    ack_rin_flit[`MHN_RSP_TXN] = 12'(trk);
    ack_rin_valid = 1'b1;
    #1 ack_took = trk_rin_take;
    @(negedge clk);
    ack_rin_valid = 1'b0;
  endtask

    // A stream of CompAcks that no entry expects, each refused and logged in
  // its cycle on the CompAck record.
  logic ack_flood = 1'b0;
  always @(negedge clk) begin
    if (ack_flood) begin
      ack_rin_flit = '0;
      ack_rin_flit[`MHN_RSP_OPCODE] = `MHN_RSP_COMP_ACK;
      ack_rin_flit[`MHN_RSP_SRC] = nid_of(7);
      ack_rin_flit[`MHN_RSP_TGT] = HOME;
      ack_rin_flit[`MHN_RSP_TXN] = 12'hfff;
      ack_rin_valid = 1'b1;
    end else if (ack_rin_valid && ack_rin_flit[`MHN_RSP_TXN] == 12'hfff) begin
      ack_rin_valid = 1'b0;
    end
  end

  logic took;
  task automatic wdata(input int trk, input int slot, input logic [3:0] op, input logic [2:0] resp,
                       input int beat, input logic [31:0] be = 32'h0);
    @(negedge clk);
    db_din_flit = '0;
    db_din_flit[`MHN_DAT_BE] = be;
    db_din_flit[`MHN_DAT_OPCODE] = op;
    db_din_flit[`MHN_DAT_SRC] = nid_of(slot);
    db_din_flit[`MHN_DAT_TXN] = 12'(trk);
    db_din_flit[`MHN_DAT_RESP] = resp;
    db_din_flit[`MHN_DAT_DATAID] = beat[0];
    db_din_valid = 1'b1;
    #1 took = trk_din_take;
    @(negedge clk);
    db_din_valid = 1'b0;
  endtask

  // A forwarding snoop still open is first answered by its owner at the
  // port, as the snoop engine completes a job only after its answer is in.
  // The job completes once the tracker's completion hold allows it.
  task automatic snoop_done(input int trk, input bit data, input bit dirty, input bit fwded,
                            input bit pull = 0, input logic [11:0] pull_txn = 12'h000);
    @(negedge clk);
    if (u_tracker.forward_open_reg[trk]) begin
      owner_answer(trk, fwded);
      idle(2);
    end
    done_slot(trk);
    se_done_valid    = 1'b1;
    se_done_trk      = 7'(trk);
    se_done_data     = data;
    se_done_dirty    = dirty;
    se_done_fwded    = fwded;
    se_done_pull     = pull;
    se_done_pull_txn = pull_txn;
    @(negedge clk);
    se_done_valid    = 1'b0;
    se_done_pull_txn = 12'h000;
  endtask

  // A ReadShared of slot 3 over slot 5 as trusted owner, which sends
  // SnpSharedFwd to slot 5. Returns once the snoop was valid at m_snp.
  task automatic forward_read(input int ln, input logic [11:0] txn, output int trk);
    sf_tab[line(ln)] = '{16'h0020, 1'b1, 4'd5};
    req(`MHN_OP_READ_SHARED, line(ln), 3, txn, 1);
    trk = last_trk;
    for (int w = 0; w < 20 && !snp_out_cyc.exists(7'(trk)); w++) @(posedge clk);
    check(snp_out_cyc.exists(7'(trk)) && snp_q.size() == 1 && snp_q[0].op == `MHN_SNP_SHARED_FWD,
          "SnpSharedFwd valid at m_snp");
  endtask

  // A forwarding snoop whose owner timed out completes with the line lost.
  task automatic snoop_timeout(input int trk);
    done_slot(trk);
    se_done_valid      = 1'b1;
    se_done_trk        = 7'(trk);
    se_done_data       = 1'b0;
    se_done_dirty      = 1'b0;
    se_done_fwded      = 1'b0;
    se_done_pull       = 1'b0;
    se_done_timeout    = 1'b1;
    se_done_owner_lost = 1'b1;
    @(negedge clk);
    se_done_valid      = 1'b0;
    se_done_timeout    = 1'b0;
    se_done_owner_lost = 1'b0;
  endtask

  // the entry record of UNEXP_RSP for R's CompAck on entry t, if any
  function automatic int unexpected_ack_record(int t);
    foreach (entry_flt_q[j]) begin
      if (entry_flt_q[j][`MHN_FLT_CLASS] == `MHN_FC_UNEXP_RSP && entry_flt_q[j][`MHN_FLT_TRK] == 7'(t))
        return j;
    end
    return -1;
  endfunction

  function automatic bit unexpected_ack_fields(int k, int t, int slot);
    return k >= 0 && entry_flt_q[k][`MHN_FLT_TRKV] && entry_flt_q[k][`MHN_FLT_NID] == nid_of(slot) &&
        entry_flt_q[k][`MHN_FLT_TXN] == 12'(t) &&
        entry_flt_q[k][`MHN_FLT_OPCODE] == {2'b00, `MHN_RSP_COMP_ACK};
  endfunction

  function automatic bit data_to(int slot);
    foreach (ds_q[j]) if (ds_q[j].tgt == nid_of(slot)) return 1;
    foreach (mr_q[j]) if (mr_q[j].ct && mr_q[j].tgt == nid_of(slot)) return 1;
    return 0;
  endfunction

  // The snoop engine picks a done in a cycle without the tracker's hold and
  // shows it in the next. Returns at the falling edge of that next cycle.
  task automatic done_slot(input int trk);
    @(negedge clk);
    while (trk_done_hold[trk]) @(negedge clk);
    @(negedge clk);
  endtask

  // The owner's answer to a forwarding snoop at the port: SnpResp I, or
  // SnpRespFwded I/SC, or a data answer of two beats.
  int answer_cycle;  // port cycle of the last answer, its last beat for data
  task automatic owner_answer(input int trk, input bit fwded, input bit data = 0);
    if (data) begin
      for (int b = 0; b < 2; b++) begin
        @(negedge clk);
        s_dat_flit = '0;
        s_dat_flit[`MHN_DAT_OPCODE] = fwded ? `MHN_DAT_SNP_RESP_DATA_FWDED : `MHN_DAT_SNP_RESP_DATA;
        s_dat_flit[`MHN_DAT_SRC] = nid_of(fwd_owner[trk]);
        s_dat_flit[`MHN_DAT_TXN] = 12'(trk);
        s_dat_flit[`MHN_DAT_DATAID] = b[0];
        s_dat_flitv = 1'b1;
        answer_cycle = cyc;
      end
      @(negedge clk);
      s_dat_flitv = 1'b0;
    end else begin
      @(negedge clk);
      s_rsp_snp_flit = '0;
      s_rsp_snp_flit[`MHN_RSP_OPCODE] = fwded ? `MHN_RSP_SNP_RESP_FWDED : `MHN_RSP_SNP_RESP;
      s_rsp_snp_flit[`MHN_RSP_SRC] = nid_of(fwd_owner[trk]);
      s_rsp_snp_flit[`MHN_RSP_TGT] = HOME;
      s_rsp_snp_flit[`MHN_RSP_TXN] = 12'(trk);
      s_rsp_snp_flit[`MHN_RSP_FWDSTATE] = fwded ? `MHN_ST_SC : `MHN_ST_I;
      s_rsp_snp_flitv = 1'b1;
      answer_cycle = cyc;
      @(negedge clk);
      s_rsp_snp_flitv = 1'b0;
    end
  endtask

  // The snoop engine shows the expiry of a forwarding snoop a cycle after
  // its expiry cycle.
  int expiry_cycle;
  task automatic fwd_expiry(input int trk);
    @(negedge clk);
    se_fwd_expiry_valid = 1'b1;
    se_fwd_expiry_trk = 7'(trk);
    expiry_cycle = cyc - 1;
    @(negedge clk);
    se_fwd_expiry_valid = 1'b0;
  endtask

    // RetryAcks from the ingress use up the RSP credits while they are held
  task automatic hold_rsp_credits();
    rsp_hold = 1'b1;
    @(negedge clk);
    ing_rsp_flit = '0;
    ing_rsp_flit[`MHN_RSP_OPCODE] = `MHN_RSP_RETRY_ACK;
    ing_rsp_flit[`MHN_RSP_TGT] = nid_of(9);
    ing_rsp_flit[`MHN_RSP_SRC] = HOME;
    ing_rsp_valid = 1'b1;
    while (u_tracker.u_out.u_rsp_arb.credit_reg != '0) @(negedge clk);
    ing_rsp_valid = 1'b0;
  endtask

  task automatic idle(input int n);
    repeat (n) @(posedge clk);
  endtask

  // Held DBIDResps leave oldest first through the pacing order queue, which
  // takes a cycle, so data waits for its DBIDResp rather than a fixed time.
  task automatic wait_dbid(input logic [11:0] txn, input int limit);
    for (int w = 0; w < limit && rsp_find(`MHN_RSP_DBID_RESP, txn) < 0; w++) idle(1);
  endtask

  function automatic bit entry_free(int t);
    return !u_tracker.valid_reg[t];
  endfunction

  function automatic int rsp_find(logic [4:0] op, logic [11:0] txn);
    foreach (rsp_q[k]) begin
      if (rsp_q[k][`MHN_RSP_OPCODE] == op && rsp_q[k][`MHN_RSP_TXN] == txn) return k;
    end
    return -1;
  endfunction

  function automatic int flt_find(logic [4:0] cls);
    foreach (flt_q[k]) if (flt_q[k][`MHN_FLT_CLASS] == cls) return k;
    return -1;
  endfunction

  // wait until every beat of an entry's read data has left
  task automatic data_out(input int trk);
    int waited;
    waited = 0;
    while (!ds_done_cyc.exists(7'(trk)) && !mr_done_cyc.exists(7'(trk)) && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    check(waited < 200, $sformatf("read data of entry %0d sent", trk));
    idle(1);
  endtask

  task automatic clear_qs();
    snp_q.delete();
    mr_q.delete();
    mw_q.delete();
    ds_q.delete();
    rsp_q.delete();
    flt_q.delete();
    entry_flt_q.delete();
    snp_out_cyc.delete();
    done_hold_seen = 1'b0;
    ata_q.delete();
    atx_q.delete();
    atc_q.delete();
    cp_q.delete();
    pu_cyc.delete();
    ds_done_cyc.delete();
    mr_done_cyc.delete();
  endtask

  // one operand beat of an atomic
  task automatic operand(input int trk, input int slot, input int beat,
                         input logic [31:0] be = 32'h0000_00ff, input logic [3:0] poison = 4'h0);
    @(negedge clk);
    db_din_flit = '0;
    db_din_flit[`MHN_DAT_OPCODE] = `MHN_DAT_NON_COPY_BACK_WR_DATA;
    db_din_flit[`MHN_DAT_SRC] = nid_of(slot);
    db_din_flit[`MHN_DAT_TXN] = 12'(trk);
    db_din_flit[`MHN_DAT_DATAID] = beat[0];
    db_din_flit[`MHN_DAT_BE] = be;
    db_din_flit[`MHN_DAT_POISON] = poison;
    db_din_valid = 1'b1;
    #1 took = trk_din_take && trk_din_to_alu;
    @(negedge clk);
    db_din_valid = 1'b0;
  endtask

  // A beat or CompAck shown in the first cycle the quarantine view holds its
  // node, the cycle after the expiry cycle. Notes whether the entry's
  // quarantined wait end is raised in that cycle.
  logic quar_with_beat;
  task automatic wdata_quarantined(input int trk, input int slot, input logic [3:0] op,
                                   input logic [2:0] resp, input int beat,
                                   input logic [31:0] be = 32'h0);
    @(negedge clk);
    db_din_flit = '0;
    db_din_flit[`MHN_DAT_BE] = be;
    db_din_flit[`MHN_DAT_OPCODE] = op;
    db_din_flit[`MHN_DAT_SRC] = nid_of(slot);
    db_din_flit[`MHN_DAT_TXN] = 12'(trk);
    db_din_flit[`MHN_DAT_RESP] = resp;
    db_din_flit[`MHN_DAT_DATAID] = beat[0];
    db_din_valid = 1'b1;
    er_quarantined[slot] = 1'b1;
    #1 took = trk_din_take;
    quar_with_beat = u_tracker.u_in.quarantine_wait_end[trk];
    @(negedge clk);
    db_din_valid = 1'b0;
  endtask

  task automatic compack_quarantined(input int trk, input int slot);
    @(negedge clk);
    ack_rin_flit = '0;
    ack_rin_flit[`MHN_RSP_OPCODE] = `MHN_RSP_COMP_ACK;
    ack_rin_flit[`MHN_RSP_SRC] = nid_of(slot);
    ack_rin_flit[`MHN_RSP_TGT] = HOME;
    ack_rin_flit[`MHN_RSP_TXN] = 12'(trk);
    ack_rin_valid = 1'b1;
    er_quarantined[slot] = 1'b1;
    #1 ack_took = trk_rin_take;
    quar_with_beat = u_tracker.u_in.quarantine_wait_end[trk];
    @(negedge clk);
    ack_rin_valid = 1'b0;
  endtask

  // ALU MODEL OF THE POISON CHECK
  // Answers every check chk_lat cycles later; the target chunk is poisoned
  // when chk_poison is set.
  int chk_lat = 3;
  logic chk_poison = 1'b0;
  always @(posedge clk) begin
    if (trk_at_check_valid) begin
      automatic logic [`MHN_TRK_W-1:0] t = trk_at_check_trk;
      automatic logic p = chk_poison;
      fork
        begin
          repeat (chk_lat - 1) @(posedge clk);
          @(negedge clk);
          at_check_valid  = 1'b1;
          at_check_trk    = t;
          at_check_poison = p;
          @(negedge clk);
          at_check_valid  = 1'b0;
          at_check_poison = 1'b0;
        end
      join_none
    end
  end

  task automatic alu_done(input int trk, input bit poison, input bit unchanged = 1'b0);
    @(negedge clk);
    at_done_valid     = 1'b1;
    at_done_trk       = 7'(trk);
    at_done_poison    = poison;
    at_done_unchanged = unchanged;
    @(negedge clk);
    at_done_valid     = 1'b0;
    at_done_poison    = 1'b0;
    at_done_unchanged = 1'b0;
  endtask

  // The first failing B of a posted write, as the memory interface shows it
  task automatic write_error(input int trk, input logic [1:0] err);
    @(negedge clk);
    mi_mw_error_valid = 1'b1;
    mi_mw_error_trk   = 7'(trk);
    mi_mw_error_resp  = err;
    @(negedge clk);
    mi_mw_error_valid = 1'b0;
  endtask

  task automatic mem_read_err(input int trk, input logic [1:0] err);
    @(negedge clk);
    mi_mr_done_valid = 1'b1;
    mi_mr_done_trk   = 7'(trk);
    mi_mr_done_err   = err;
    mi_mr_done_sent  = 2'b00;
    @(negedge clk);
    mi_mr_done_valid = 1'b0;
    mi_mr_done_err   = 2'b00;
  endtask


  // RANDOM TRAFFIC
  // Requester, snooped-node and memory models answer on their own: snoop jobs
  // end after a random delay, write data follows DBIDResp, and CompAck follows
  // the data or the Comp. The run ends when every request has retired.
  typedef struct {
    int at;
    logic [6:0] trk;
    int slot;
  } ack_t;
  typedef struct {
    int at;
    logic [6:0] trk;
    bit data;
    bit dirty;
    bit fwded;
  } sd_t;
  typedef struct {
    int at;
    logic [6:0] trk;
    int slot;
    logic [2:0] resp;
    int beat;
  } wd_t;
  ack_t ack_pend[$];
  sd_t sd_pend[$];
  wd_t wd_pend[$];
  bit rnd_on = 0;
  bit rnd_expack[N];
  int rnd_slot[N];
  bit rnd_live[N];
  int rnd_done = 0;
  int rnd_issued = 0;
  int rnd_retried = 0;

  function automatic bit is_read_ack(int t);
    return rnd_expack[t];
  endfunction

  always @(posedge clk) begin
    if (rnd_on) begin
      // snoop jobs end after a random delay
      if (trk_snp_valid) begin
        automatic bit d = $urandom_range(0, 1);
        automatic bit dirty = d && trk_snp_owner_valid && trk_snp_targets[trk_snp_owner];
        sd_pend.push_back('{cyc + $urandom_range(1, 12), trk_snp_trk, d && !trk_snp_fwd, dirty,
                          trk_snp_fwd});
        if (trk_snp_fwd && rnd_live[trk_snp_trk] && rnd_expack[trk_snp_trk])
          ack_pend.push_back('{cyc + $urandom_range(2, 20), trk_snp_trk, rnd_slot[trk_snp_trk]});
      end
      // data to requesters
      if (mi_mr_done_valid && mi_mr_done_sent == 2'b11 && rnd_live[mi_mr_done_trk] &&
          rnd_expack[mi_mr_done_trk] && !u_tracker.memory_read_for_poison_reg[mi_mr_done_trk])
        ack_pend.push_back('{cyc + $urandom_range(1, 10), mi_mr_done_trk, rnd_slot[mi_mr_done_trk]
                           });
      if (db_ds_done_valid && rnd_live[db_ds_done_trk] && rnd_expack[db_ds_done_trk])
        ack_pend.push_back('{cyc + $urandom_range(1, 10), db_ds_done_trk, rnd_slot[db_ds_done_trk]
                           });
      // write data after DBIDResp
      if (m_rsp_flitv && (m_rsp_flit[`MHN_RSP_OPCODE] == `MHN_RSP_COMP_DBID_RESP ||
                          m_rsp_flit[`MHN_RSP_OPCODE] == `MHN_RSP_DBID_RESP)) begin
        automatic logic [6:0] t = m_rsp_flit[`MHN_RSP_DBID];
        automatic logic [2:0] r = u_tracker.requester_owner_reg[t] ? `MHN_ST_UC_PD : `MHN_ST_I;
        automatic int d0 = cyc + $urandom_range(1, 8);
        if (u_tracker.u_wait.write_mode_reg[t] == 2'd2) r = `MHN_ST_I;
        wd_pend.push_back('{d0, t, rnd_slot[t], r, 0});
        wd_pend.push_back('{d0 + 1, t, rnd_slot[t], r, 1});
      end
      // dataless grants with CompAck
      if (m_rsp_flitv && m_rsp_flit[`MHN_RSP_OPCODE] == `MHN_RSP_COMP) begin
        automatic logic [6:0] t = m_rsp_flit[`MHN_RSP_DBID];
        if (rnd_live[t] && rnd_expack[t])
          ack_pend.push_back('{cyc + $urandom_range(1, 10), t, rnd_slot[t]});
      end
    end
  end

  // the hold of the cycle before, when the snoop engine would have picked
  logic [N-1:0] done_hold_q = '0;
  always @(posedge clk) done_hold_q <= trk_done_hold;

  // one driver per input channel
  always @(negedge clk) begin
    if (rnd_on) begin
      se_done_valid = 1'b0;
      ack_rin_valid  = 1'b0;
      db_din_valid  = 1'b0;
      s_rsp_snp_flitv = 1'b0;
      // a forwarding snoop's owner answers at the port first, and a job
      // completes once the completion hold allows it
      foreach (sd_pend[k]) begin
        if (sd_pend[k].at <= cyc && u_tracker.forward_open_reg[sd_pend[k].trk]) begin
          s_rsp_snp_flit = '0;
          s_rsp_snp_flit[`MHN_RSP_OPCODE] = sd_pend[k].fwded ? `MHN_RSP_SNP_RESP_FWDED : `MHN_RSP_SNP_RESP;
          s_rsp_snp_flit[`MHN_RSP_SRC] = nid_of(fwd_owner[sd_pend[k].trk]);
          s_rsp_snp_flit[`MHN_RSP_TXN] = 12'(sd_pend[k].trk);
          s_rsp_snp_flitv = 1'b1;
          sd_pend[k].at = cyc + 3;
          break;
        end
      end
      foreach (sd_pend[k]) begin
        if (sd_pend[k].at <= cyc && !done_hold_q[sd_pend[k].trk] &&
            !u_tracker.forward_open_reg[sd_pend[k].trk]) begin
          se_done_valid = 1'b1;
          se_done_trk = sd_pend[k].trk;
          se_done_data = sd_pend[k].data;
          se_done_dirty = sd_pend[k].dirty;
          se_done_fwded = sd_pend[k].fwded;
          se_done_pull = 1'b0;
          se_done_owner_lost = 1'b0;
          sd_pend.delete(k);
          break;
        end
      end
      foreach (ack_pend[k]) begin
        if (ack_pend[k].at <= cyc) begin
          ack_rin_flit = '0;
          ack_rin_flit[`MHN_RSP_OPCODE] = `MHN_RSP_COMP_ACK;
          ack_rin_flit[`MHN_RSP_SRC] = nid_of(ack_pend[k].slot);
          ack_rin_flit[`MHN_RSP_TXN] = 12'(ack_pend[k].trk);
          ack_rin_valid = 1'b1;
          ack_pend.delete(k);
          break;
        end
      end
      foreach (wd_pend[k]) begin
        if (wd_pend[k].at <= cyc) begin
          db_din_flit = '0;
          db_din_flit[`MHN_DAT_OPCODE] = (u_tracker.u_wait.write_mode_reg[wd_pend[k].trk] == 2'd2) ?
              `MHN_DAT_NON_COPY_BACK_WR_DATA : `MHN_DAT_COPY_BACK_WR_DATA;
          db_din_flit[`MHN_DAT_SRC] = nid_of(wd_pend[k].slot);
          db_din_flit[`MHN_DAT_TXN] = 12'(wd_pend[k].trk);
          db_din_flit[`MHN_DAT_RESP] = wd_pend[k].resp;
          db_din_flit[`MHN_DAT_DATAID] = wd_pend[k].beat[0];
          db_din_valid = 1'b1;
          wd_pend.delete(k);
          break;
        end
      end
    end
  end

  // retirements of random requests
  always @(posedge clk) begin
    if (rnd_on) begin
      for (int t = 0; t < N; t++) begin
        if (rnd_live[t] && !u_tracker.valid_reg[t]) begin
          rnd_live[t] = 0;
          rnd_done++;
        end
      end
    end
  end

  task automatic rand_run();
    logic [6:0] ops[8];
    int slot, op_i, wait_n, lnum;
    bit ea;
    int seed;
    ops[0] = `MHN_OP_READ_SHARED;
    ops[1] = `MHN_OP_READ_UNIQUE;
    ops[2] = `MHN_OP_READ_NO_SNP;
    ops[3] = `MHN_OP_READ_ONCE;
    ops[4] = `MHN_OP_CLEAN_SHARED;
    ops[5] = `MHN_OP_WRITE_BACK_FULL;
    ops[6] = `MHN_OP_WRITE_NO_SNP_FULL;
    ops[7] = `MHN_OP_CLEAN_UNIQUE;
    seed   = 26;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    sf_tab.delete();
    rnd_on = 1;
    for (int n = 0; n < 400; n++) begin
      op_i = $urandom_range(0, 7);
      slot = $urandom_range(0, 9);
      lnum = $urandom_range(0, 3);
      if (ops[op_i] == `MHN_OP_WRITE_NO_SNP_FULL || ops[op_i] == `MHN_OP_READ_NO_SNP) slot = 20;
      ea = (ops[op_i] == `MHN_OP_READ_SHARED) || (ops[op_i] == `MHN_OP_READ_UNIQUE) ||
          (ops[op_i] == `MHN_OP_CLEAN_UNIQUE);
      req(ops[op_i], line(60 + lnum), slot, 12'(n), ea);
      if (last_accept) begin
        rnd_issued++;
        rnd_expack[last_trk] = ea;
        rnd_slot[last_trk]   = slot;
        rnd_live[last_trk]   = 1;
      end else begin
        rnd_retried++;
      end
      wait_n = $urandom_range(0, 3);
      if (wait_n > 0) idle(wait_n);
    end
    for (int w = 0; w < 3000 && rnd_done < rnd_issued; w++) idle(1);
    idle(20);
    rnd_on = 0;
    @(negedge clk);
    se_done_valid = 0;
    s_rsp_snp_flitv = 0;
    ack_rin_valid  = 0;
    db_din_valid  = 0;
    $display("random: %0d accepted, %0d retried, %0d retired", rnd_issued, rnd_retried, rnd_done);
    check(rnd_issued > 100, "random requests flow");
    check(rnd_done == rnd_issued, "every random request retired");
    check(u_tracker.valid_reg == '0, "tracker empty after random traffic");
    check(trk_free_count == N, "free count back to full");
    k = 0;
    foreach (flt_q[j]) begin
      if (flt_q[j][`MHN_FLT_CLASS] != `MHN_FC_DIRTY_CLAIM) k++;
    end
    check(k == 0, "no timeout or refused CompAck in random traffic");
  endtask

  // TESTS
  int t0, t1, t2, t3, t4, k;

  initial begin
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    // link credits for RSP out
    repeat (15) begin
      @(negedge clk);
      rsp_credit_init = 1'b1;
    end
    @(negedge clk);
    rsp_credit_init = 1'b0;
    idle(2);
    check(trk_free_count == N, "free count after reset");

    // 1. ReadShared miss: trusted alone gets UC, memory read with cut-through at L4
    $display("test 1: ReadShared miss");
    clear_qs();
    req(`MHN_OP_READ_SHARED, line(1), 2, 12'h011, 1);
    t0 = last_trk;
    check(last_accept, "ReadShared accepted");
    idle(6);
    check(mr_q.size() == 1, "one memory read");
    if (mr_q.size() == 1) begin
      check(mr_q[0].trk == t0 && mr_q[0].ct && mr_q[0].tgt == nid_of(2) && mr_q[0].txn == 12'h011,
            "memory read fields");
      check(mr_q[0].resp == `MHN_ST_UC, "trusted lone reader granted UC");
      check(mr_q[0].cyc - lk_cycle == 3, "memory read issued in L4");
      check(mr_q[0].addr == line(1), "memory read address");
    end
    check(sf_tab.exists(line(1)) && sf_tab[line(1)].pres == 16'h0004 && sf_tab[line(1
          )].ov && sf_tab[line(1)].own == 4'd2, "filter records requester as owner");
    check(snp_q.size() == 0, "no snoop on a miss");
    check(!entry_free(t0), "entry held until CompAck");
    @(negedge clk);
    sf_pin_set_test = line(1) [14:3];
    #1 check(trk_pin_ways == 12'h008, "way of the finished head is pinned");
    sf_pin_set_test = line(2) [14:3];
    #1 check(trk_pin_ways == 12'h000, "no pin in another set");
    compack(t0, 2);
    idle(3);
    check(entry_free(t0), "entry released on CompAck");
    sf_pin_set_test = line(1) [14:3];
    #1 check(trk_pin_ways == 12'h000, "pin dropped at release");
    check(flt_q.size() == 0, "no fault");

    // 2. ReadNoSnp without CompAck releases after the data
    $display("test 2: ReadNoSnp");
    clear_qs();
    req(`MHN_OP_READ_NO_SNP, line(2), 20, 12'h022, 0);
    t0 = last_trk;
    idle(8);
    check(mr_q.size() == 1 && mr_q[0].resp == `MHN_ST_I && mr_q[0].ct, "ReadNoSnp reads memory");
    check(!sf_tab.exists(line(2)), "ReadNoSnp leaves the filter alone");
    check(entry_free(t0), "ReadNoSnp released after data");

    // 3. ReadUnique with two sharers and an untrusted owner: SnpUnique, data from the slice
    $display("test 3: ReadUnique over sharers");
    clear_qs();
    sf_tab[line(3)] = '{16'h0300, 1'b1, 4'd9};  // slots 8 and 9, owner 9 untrusted
    req(`MHN_OP_READ_UNIQUE, line(3), 1, 12'h033, 1);
    t0 = last_trk;
    idle(6);
    check(snp_q.size() == 1, "one snoop job");
    if (snp_q.size() == 1) begin
      check(snp_q[0].op == `MHN_SNP_UNIQUE && snp_q[0].tg == 16'h0300 && !snp_q[0].fwd,
            "SnpUnique to both holders, not forwarded");
    end
    check(sf_tab[line(3)].pres == 16'h0002 && sf_tab[line(3)].own == 4'd1, "filter P={R}, O=R");
    check(mr_q.size() == 0, "no memory read before snoops");
    // a CompAck before the grant is out of phase: refused, logged, and the
    // entry still waits for its CompAck after the data
    compack(t0, 1);
    check(!ack_took, "CompAck before the grant refused");
    idle(2);
    k = flt_find(`MHN_FC_UNEXP_RSP);
    check(k >= 0 && flt_q[k][`MHN_FLT_TRKV] && flt_q[k][`MHN_FLT_TRK] == t0,
          "CompAck before the grant logged UNEXP_RSP on its entry");
    snoop_done(t0, 1, 1, 0);
    idle(4);
    check(
        ds_q.size() == 1 && ds_q[0].resp == `MHN_ST_UC_PD && ds_q[0].beats == 2'b11 &&
          ds_q[0].tgt == nid_of(
        1) && ds_q[0].txn == 12'h033, "CompData UD from snoop data");
    check(mw_q.size() == 0, "dirty data passed, not written");
    check(!entry_free(t0), "held for CompAck");
    compack(t0, 1);
    idle(3);
    check(entry_free(t0), "released");

    // 4. ReadShared with a trusted owner: forwarded snoop, no data from the slice
    $display("test 4: forwarded ReadShared");
    clear_qs();
    sf_tab[line(4)] = '{16'h0020, 1'b1, 4'd5};
    req(`MHN_OP_READ_SHARED, line(4), 3, 12'h044, 1);
    t0 = last_trk;
    idle(6);
    check(
        snp_q.size() == 1 && snp_q[0].op == `MHN_SNP_SHARED_FWD && snp_q[0].fwd &&
          snp_q[0].tg == 16'h0020 && snp_q[0].fnid == nid_of(
        3) && snp_q[0].ftxn == 12'h044,
        "SnpSharedFwd to the trusted owner with requester identity");
    check(sf_tab[line(4)].pres == 16'h0028 && sf_tab[line(4)].own == 4'd5,
          "filter adds requester, keeps owner");
    // CompAck overtakes the snoop response: the line must stay held
    compack(t0, 3);
    idle(3);
    check(!entry_free(t0), "held until the snoop response");
    snoop_done(t0, 1, 1, 1);
    idle(4);
    check(ds_q.size() == 0 && mr_q.size() == 0, "no slice data on a forwarded read");
    check(mw_q.size() == 1 && mw_q[0].trk == t0, "owner's dirty copy written to memory");
    idle(3);
    check(entry_free(t0), "released after write posted and B");

    // 4b. A forwarding snoop times out after R's CompAck is in: R has the
    // owner's data already, so the slice sends R nothing and only posts the
    // line poisoned (design review R23).
    $display("test 4b: forwarding owner timed out after R's CompAck");
    clear_qs();
    sf_tab[line(83)] = '{16'h0020, 1'b1, 4'd5};
    req(`MHN_OP_READ_SHARED, line(83), 3, 12'h045, 1);
    t0 = last_trk;
    idle(6);
    check(snp_q.size() == 1 && snp_q[0].op == `MHN_SNP_SHARED_FWD, "SnpSharedFwd to the trusted owner");
    compack(t0, 3);
    check(ack_took, "R's CompAck taken while the snoop is open");
    idle(3);
    fwd_expiry(t0);
    snoop_timeout(t0);
    idle(30);
    check(ds_q.size() == 0, "no data send to R");
    begin
      bit ct_read = 0;
      foreach (mr_q[m]) if (mr_q[m].ct) ct_read = 1;
      check(!ct_read, "no CompData to R from memory");
    end
    check(rsp_find(`MHN_RSP_COMP, 12'h045) < 0, "no response to R");
    check(mw_q.size() == 1 && mw_q[0].trk == t0 && mw_q[0].pz, "line posted poisoned");
    check(flt_find(`MHN_FC_OWNER_LOST) >= 0, "OWNER_LOST logged");
    check(flt_find(`MHN_FC_UNEXP_RSP) < 0, "no UNEXP_RSP after a timed-out forwarding snoop");
    check(entry_free(t0), "entry released");

    // 4c. The forwarding phase ends in the cycle the owner's plain answer is
    // in. A CompAck valid up to that cycle is taken however long it waits in
    // the lane, the data target gets nothing more and the CompAck is logged
    // UNEXP_RSP once the answer is checked. A CompAck valid later is refused
    // and R gets its CompData.
    $display("test 4c: CompAck around the owner's plain answer");
    for (int d = -2; d <= 2; d++) begin
      clear_qs();
      forward_read(100 + d + 2, 12'h0c0 + 12'(d + 2), t0);
      idle(2);
      owner_answer(t0, 0);
      compack_lane(t0, 3, 0, answer_cycle + d + 1 + 4, 4, 4);
      if (d <= 0) begin
        check(ack_took, $sformatf("CompAck valid %0d cycles from the plain answer taken", d));
        snoop_done(t0, 0, 0, 0);
        idle(6);
        k = unexpected_ack_record(t0);
        check(unexpected_ack_fields(k, t0, 3),
              $sformatf("CompAck %0d cycles from the plain answer logged UNEXP_RSP at the check", d));
        check(!data_to(3) && rsp_find(`MHN_RSP_COMP, 12'h0c0 + 12'(d + 2)) < 0,
              "the data target gets nothing more");
        check(entry_free(t0), "entry retires");
      end else begin
        check(!ack_took, $sformatf("CompAck valid %0d cycles after the plain answer refused", d));
        idle(2);
        k = flt_find(`MHN_FC_UNEXP_RSP);
        check(k >= 0 && flt_q[k][`MHN_FLT_TRK] == 7'(t0) && flt_q[k][`MHN_FLT_NID] == nid_of(3),
              "refused CompAck logged UNEXP_RSP");
        snoop_done(t0, 0, 0, 0);
        data_out(t0);
        check(data_to(3), "R gets its CompData after the refused CompAck");
        compack(t0, 3);
        check(ack_took, "R's CompAck after its CompData taken");
        idle(3);
        check(entry_free(t0), "entry retires");
        check(unexpected_ack_record(t0) < 0, "no UNEXP_RSP at the check after a refused CompAck");
      end
    end

    // 4d. The phase opens in the cycle the forwarding snoop is valid at m_snp.
    $display("test 4d: CompAck around the forwarding snoop at m_snp");
    clear_qs();
    forward_read(105, 12'h0c5, t0);
    t1 = snp_out_cyc[7'(t0)];
    compack_lane(t0, 3, 0, t1 + 6, 6, 6);
    check(!ack_took, "CompAck valid the cycle before the forwarding snoop refused");
    compack_lane(t0, 3, 0, t1 + 7, 6, 6);
    check(ack_took, "CompAck valid with the forwarding snoop taken");
    snoop_done(t0, 0, 0, 1);
    idle(4);
    check(entry_free(t0), "forwarded read retires");
    check(flt_find(`MHN_FC_UNEXP_RSP) >= 0 && unexpected_ack_record(t0) < 0,
          "only the early CompAck logged");

    // 4e. The CompAck wait opens with the last CompData beat.
    $display("test 4e: CompAck around the last CompData beat");
    clear_qs();
    sf_tab[line(106)] = '{16'h0300, 1'b1, 4'd9};
    req(`MHN_OP_READ_UNIQUE, line(106), 1, 12'h0c6, 1);
    t0 = last_trk;
    idle(6);
    snoop_done(t0, 1, 1, 0);
    for (int w = 0; w < 40 && !ds_done_cyc.exists(7'(t0)); w++) @(posedge clk);
    t1 = ds_done_cyc[7'(t0)];
    compack_lane(t0, 1, 0, t1 + 5, 5, 5);
    check(!ack_took, "CompAck valid the cycle before the last CompData beat refused");
    compack_lane(t0, 1, 0, t1 + 6, 5, 5);
    check(ack_took, "CompAck valid with the last CompData beat taken");
    idle(3);
    check(entry_free(t0), "released");

    // 4f. For a forwarding snoop that times out, the phase ends in the cycle
    // before its expiry cycle. The snoop engine shows the expiry in the cycle
    // after, so a CompAck shown then with lane wait 1 was valid in the last
    // cycle of the phase, and one with no wait in the expiry cycle.
    $display("test 4f: CompAck around a forwarding snoop's expiry");
    for (int v = 0; v < 2; v++) begin
      clear_qs();
      forward_read(107 + v, 12'h0c7 + 12'(v), t0);
      idle(4);
      fork
        fwd_expiry(t0);
        compack_lane(t0, 3, 0, 0, 0, 1 - v);
      join
      if (v == 0) begin
        check(ack_took, "CompAck valid the cycle before the expiry cycle taken");
        snoop_timeout(t0);
        idle(30);
        check(!data_to(3), "no data to R after the timeout");
        check(flt_find(`MHN_FC_UNEXP_RSP) < 0, "no UNEXP_RSP after a timeout");
        check(entry_free(t0), "entry released");
      end else begin
        check(!ack_took, "CompAck valid in the expiry cycle refused");
        idle(2);
        check(flt_find(`MHN_FC_UNEXP_RSP) >= 0, "CompAck in the expiry cycle logged UNEXP_RSP");
        snoop_timeout(t0);
        data_out(t0);
        check(data_to(3), "R gets the lost line after its refused CompAck");
        compack(t0, 3);
        check(ack_took, "R's CompAck after its data taken");
        idle(30);
        check(entry_free(t0), "entry released");
      end
    end

    // 4g. The CompAck wait after a forwarded answer runs from the answer's
    // port cycle.
    $display("test 4g: CompAck wait from the forwarded answer");
    er_to_compack = 12'd16;
    for (int v = 0; v < 2; v++) begin
      clear_qs();
      forward_read(109 + v, 12'h0c9 + 12'(v), t0);
      idle(2);
      owner_answer(t0, 1);
      compack_lane(t0, 3, 0, answer_cycle + 16 + v + 1 + 3, 3, 3);
      if (v == 0) begin
        check(ack_took, "CompAck valid at the deadline from the forwarded answer taken");
        snoop_done(t0, 0, 0, 1);
        idle(4);
        check(flt_find(`MHN_FC_COMPACK_TIMEOUT) < 0, "no CompAck timeout");
      end else begin
        check(!ack_took, "CompAck valid a cycle after that deadline refused");
        idle(4);
        k = flt_find(`MHN_FC_COMPACK_TIMEOUT);
        check(k >= 0 && flt_q[k][`MHN_FLT_NID] == nid_of(3), "CompAck timeout of the forwarded read");
        snoop_done(t0, 0, 0, 1);
        idle(4);
      end
      check(entry_free(t0), "entry released");
    end
    er_to_compack = 12'd40;

    // 4h. A job that ends the phase completes only after the lane has shown
    // every CompAck of the phase: here R's CompAck, valid with the plain
    // answer, waits six cycles in the lane.
    $display("test 4h: completion waits for the CompAcks of the phase");
    clear_qs();
    forward_read(111, 12'h0cb, t0);
    idle(2);
    @(negedge clk);
    t1 = cyc + 1;
    fork
      owner_answer(t0, 0);
      compack_lane(t0, 3, 0, t1 + 7, 6, 6);
      begin
        idle(3);
        snoop_done(t0, 0, 0, 0);
        t2 = cyc - 1;  // the cycle se_done was valid
      end
    join
    check(answer_cycle == t1, $sformatf("answer valid in the planned cycle %0d, was %0d", t1, answer_cycle));
    check(ack_took, "CompAck valid with the plain answer taken after its lane wait");
    check(done_hold_seen, "completion held");
    check(t2 >= t1 + 8, $sformatf("job completed in cycle %0d, after the CompAck was shown in %0d", t2, t1 + 7));
    idle(6);
    check(unexpected_ack_fields(unexpected_ack_record(t0), t0, 3), "UNEXP_RSP at the check");
    check(!data_to(3), "the data target gets nothing more");
    check(entry_free(t0), "entry retires");

    // 5. WriteBackFull from the owner
    $display("test 5: WriteBackFull");
    clear_qs();
    sf_tab[line(5)] = '{16'h0040, 1'b1, 4'd6};
    req(`MHN_OP_WRITE_BACK_FULL, line(5), 6, 12'h055, 0);
    t0 = last_trk;
    idle(8);
    k = rsp_find(`MHN_RSP_COMP_DBID_RESP, 12'h055);
    check(k >= 0, "CompDBIDResp sent");
    if (k >= 0) begin
      check(rsp_q[k][`MHN_RSP_DBID] == 12'(t0) && rsp_q[k][`MHN_RSP_TGT] == nid_of(6
            ) && rsp_q[k][`MHN_RSP_SRC] == HOME, "CompDBIDResp fields");
    end
    check(!sf_tab.exists(line(5)), "line freed in the filter");
    wdata(t0, 6, `MHN_DAT_COPY_BACK_WR_DATA, `MHN_ST_UC_PD, 0);
    check(took, "beat 0 taken");
    wdata(t0, 6, `MHN_DAT_COPY_BACK_WR_DATA, `MHN_ST_UC_PD, 1);
    check(took, "beat 1 taken");
    wdata(t0, 6, `MHN_DAT_COPY_BACK_WR_DATA, `MHN_ST_UC_PD, 1);
    check(!took, "duplicate beat refused");
    idle(4);
    check(mw_q.size() == 1 && mw_q[0].trk == t0 && !mw_q[0].pz, "posted write");
    idle(3);
    check(entry_free(t0), "WriteBack retired after B");

    // 6. WriteBack whose data says I is dropped
    $display("test 6: WriteBack with I data");
    clear_qs();
    req(`MHN_OP_WRITE_BACK_FULL, line(6), 6, 12'h066, 0);
    t0 = last_trk;
    idle(8);
    wdata(t0, 6, `MHN_DAT_COPY_BACK_WR_DATA, `MHN_ST_I, 0);
    wdata(t0, 6, `MHN_DAT_COPY_BACK_WR_DATA, `MHN_ST_I, 1);
    idle(4);
    check(mw_q.size() == 0, "I data not written");
    check(entry_free(t0), "retired");

    // 7. Hazard chain: second request waits, replays after CompAck
    $display("test 7: hazard chain");
    clear_qs();
    lk_count.delete();
    req(`MHN_OP_READ_SHARED, line(7), 2, 12'h071, 1);
    t0 = last_trk;
    req(`MHN_OP_READ_SHARED, line(7), 3, 12'h072, 1);
    t1 = last_trk;
    check(last_accept, "chained request accepted");
    idle(8);
    check(lk_count.exists(t0) && !lk_count.exists(t1), "chained entry does no lookup");
    check(mr_q.size() == 1, "only the head reads memory");
    compack(t0, 2);
    idle(8);
    check(lk_count.exists(t1), "successor replays after release");
    check(mr_q.size() == 1, "successor reads no memory");
    check(
        snp_q.size() == 1 && snp_q[0].trk == t1 && snp_q[0].op == `MHN_SNP_SHARED_FWD &&
          snp_q[0].tg == 16'h0004,
        "successor snoops the first reader, now owner");
    check(sf_tab[line(7)].pres == 16'h000c, "both sharers recorded");
    snoop_done(t1, 0, 0, 1);
    compack(t1, 3);
    idle(3);
    check(entry_free(t0) && entry_free(t1), "chain drained");

    // 8. Chain cap: fifth plain request retried, credited one accepted
    $display("test 8: chain cap");
    clear_qs();
    lk_count.delete();
    req(`MHN_OP_READ_NO_SNP, line(8), 1, 12'h081, 1);
    t0 = last_trk;
    req(`MHN_OP_READ_NO_SNP, line(8), 2, 12'h082, 1);
    t1 = last_trk;
    req(`MHN_OP_READ_NO_SNP, line(8), 3, 12'h083, 1);
    t2 = last_trk;
    req(`MHN_OP_READ_NO_SNP, line(8), 4, 12'h084, 1);
    t3 = last_trk;
    check(last_accept, "fourth accepted");
    req(`MHN_OP_READ_NO_SNP, line(8), 5, 12'h085, 1);
    check(!last_accept, "fifth retried");
    req(`MHN_OP_READ_NO_SNP, line(8), 5, 12'h086, 1, 1);
    t4 = last_trk;
    check(last_accept, "credited request accepted past the cap");
    // Each link answers once its data is out, since the replay latency of a
    // new chain head is not fixed.
    data_out(t0);
    compack(t0, 1);
    data_out(t1);
    compack(t1, 2);
    data_out(t2);
    compack(t2, 3);
    data_out(t3);
    compack(t3, 4);
    data_out(t4);
    check(pcrd_releases == 0, "credited entry not reported before its release");
    compack(t4, 5);
    idle(4);
    check(entry_free(t4), "credited entry retired");
    idle(4);
    check(pcrd_releases == 1, "credited entry reported at its release once");

    // 9. CompAck faults: duplicate and unexpected
    $display("test 9: CompAck faults");
    clear_qs();
    compack(t4, 5);
    idle(3);
    check(flt_find(`MHN_FC_DUP_COMPACK) >= 0 || flt_find(`MHN_FC_UNEXP_RSP) >= 0,
          "CompAck to a retired entry logged");
    req(`MHN_OP_READ_SHARED, line(9), 2, 12'h091, 1);
    t0 = last_trk;
    idle(6);
    compack(t0, 7);
    idle(2);
    check(flt_find(`MHN_FC_UNEXP_RSP) >= 0, "CompAck from the wrong node logged");
    check(!entry_free(t0), "wrong-node CompAck not taken");
    compack(t0, 2);
    idle(3);
    check(entry_free(t0), "right CompAck taken");

    // 10. CompAck timeout
    $display("test 10: CompAck timeout");
    clear_qs();
    req(`MHN_OP_READ_SHARED, line(10), 2, 12'h0a1, 1);
    t0 = last_trk;
    idle(60);
    k = flt_find(`MHN_FC_COMPACK_TIMEOUT);
    check(k >= 0, "CompAck timeout logged");
    if (k >= 0) begin
      check(flt_q[k][`MHN_FLT_NID] == nid_of(2
            ) && flt_q[k][`MHN_FLT_TRK] == t0 && flt_q[k][`MHN_FLT_TRKV],
            "timeout record names node and tracker");
    end
    check(entry_free(t0), "entry released after CompAck timeout");

    // 10b. The CompAck wait is judged by the port cycle of the CompAck, which
    // the lane wait gives back. The wait starts in the cycle the last
    // CompData beat is valid at the port.
    $display("test 10b: CompAck judged by its port cycle");
    begin
      int d;
      int kq;
      er_to_compack = 12'd16;
      // met: valid at the port in cycle d + 16, shown after 5 cycles in the lane
      clear_qs();
      req(`MHN_OP_READ_SHARED, line(80), 2, 12'h0a2, 1);
      t0 = last_trk;
      while (!ds_done_cyc.exists(t0) && !mr_done_cyc.exists(t0)) @(posedge clk);
      d = ds_done_cyc.exists(t0) ? ds_done_cyc[t0] : mr_done_cyc[t0];
      compack_lane(t0, 2, d + 1, d + 16 + 1 + 5, 5, 5);
      check(ack_took, "CompAck valid at the deadline taken after its lane wait");
      idle(4);
      check(flt_find(`MHN_FC_COMPACK_TIMEOUT) < 0, "no timeout for a CompAck at the deadline");
      check(entry_free(t0), "entry released");
      // late: valid at the port in cycle d + 17, shown after 5 cycles
      clear_qs();
      req(`MHN_OP_READ_SHARED, line(81), 3, 12'h0a3, 1);
      t0 = last_trk;
      while (!ds_done_cyc.exists(t0) && !mr_done_cyc.exists(t0)) @(posedge clk);
      d = ds_done_cyc.exists(t0) ? ds_done_cyc[t0] : mr_done_cyc[t0];
      compack_lane(t0, 3, d + 1, d + 17 + 1 + 5, 5, 5);
      check(!ack_took, "CompAck one cycle late refused");
      idle(4);
      k = flt_find(`MHN_FC_COMPACK_TIMEOUT);
      kq = flt_find(`MHN_FC_QUARANTINED);
      check(k >= 0 && flt_q[k][`MHN_FLT_NID] == nid_of(3), "timeout of the late CompAck logged");
      check(kq > k && flt_q[kq][`MHN_FLT_NID] == nid_of(3) && flt_q[kq][`MHN_FLT_TXN] == 12'(t0),
            "late CompAck logged QUARANTINED after the timeout");
      check(flt_find(`MHN_FC_UNEXP_RSP) < 0, "late CompAck not logged UNEXP_RSP");
      check(entry_free(t0), "entry released after the timeout");
      // late, shown in the cycle the expiry is first known: the heads before
      // it came from cycle d + 15 or earlier
      clear_qs();
      req(`MHN_OP_READ_SHARED, line(82), 4, 12'h0a4, 1);
      t0 = last_trk;
      while (!ds_done_cyc.exists(t0) && !mr_done_cyc.exists(t0)) @(posedge clk);
      d = ds_done_cyc.exists(t0) ? ds_done_cyc[t0] : mr_done_cyc[t0];
      compack_lane(t0, 4, d + 1, d + 17 + 1 + 4, 5, 4);
      check(!ack_took, "late CompAck behind a backlog refused");
      idle(4);
      k = flt_find(`MHN_FC_COMPACK_TIMEOUT);
      kq = flt_find(`MHN_FC_QUARANTINED);
      check(k >= 0 && kq > k && flt_q[kq][`MHN_FLT_NID] == nid_of(4),
            "timeout logged before the late CompAck in the cycle of both");
      check(entry_free(t0), "entry released after the timeout");
      er_to_compack = 12'd40;
    end

    // 10c. A COMPACK_TIMEOUT write applies to a running wait. Raised in the
    // cycle the old value would expire, the wait goes on. Lowered below the
    // timer, the wait expires a cycle or more later.
    $display("test 10c: CompAck timeout written during the wait");
    begin
      int d;
      er_to_compack = 12'd16;
      clear_qs();
      req(`MHN_OP_READ_SHARED, line(76), 5, 12'h0a5, 1);
      t0 = last_trk;
      while (!ds_done_cyc.exists(t0) && !mr_done_cyc.exists(t0)) @(posedge clk);
      d = ds_done_cyc.exists(t0) ? ds_done_cyc[t0] : mr_done_cyc[t0];
      @(negedge clk);
      while (cyc < d + 17) @(negedge clk);
      er_to_compack = 12'd40;
      compack_lane(t0, 5, d + 18, d + 30, 0, 0);
      check(ack_took, "CompAck after the old deadline taken once the timeout was raised");
      idle(4);
      check(flt_find(`MHN_FC_COMPACK_TIMEOUT) < 0, "no timeout on the old value");
      check(entry_free(t0), "entry released");

      clear_qs();
      req(`MHN_OP_READ_SHARED, line(77), 6, 12'h0a6, 1);
      t0 = last_trk;
      while (!ds_done_cyc.exists(t0) && !mr_done_cyc.exists(t0)) @(posedge clk);
      d = ds_done_cyc.exists(t0) ? ds_done_cyc[t0] : mr_done_cyc[t0];
      @(negedge clk);
      while (cyc < d + 20) @(negedge clk);
      check(flt_find(`MHN_FC_COMPACK_TIMEOUT) < 0, "no timeout before the write");
      er_to_compack = 12'd16;
      idle(8);
      k = flt_find(`MHN_FC_COMPACK_TIMEOUT);
      check(k >= 0 && flt_q[k][`MHN_FLT_NID] == nid_of(6), "timeout logged on the lowered value");
      check(entry_free(t0), "entry released after the timeout");
      er_to_compack = 12'd40;
    end

    // 11. WriteNoSnp: DBIDResp, data, posted write, then Comp
    $display("test 11: WriteNoSnpFull");
    clear_qs();
    mw_hold = 1;
    req(`MHN_OP_WRITE_NO_SNP_FULL, line(11), 20, 12'h0b1, 0);
    t0 = last_trk;
    idle(8);
    check(rsp_find(`MHN_RSP_DBID_RESP, 12'h0b1) >= 0, "DBIDResp");
    check(rsp_find(`MHN_RSP_COMP, 12'h0b1) < 0, "no Comp before data");
    wdata(t0, 20, `MHN_DAT_NON_COPY_BACK_WR_DATA, `MHN_ST_I, 0);
    wdata(t0, 20, `MHN_DAT_NON_COPY_BACK_WR_DATA, `MHN_ST_I, 1);
    idle(6);
    check(mw_q.size() == 1, "write posted");
    check(rsp_find(`MHN_RSP_COMP, 12'h0b1) >= 0, "Comp after the write is posted");

    // 12. CleanSharedPersist waits for B of the older posted write
    $display("test 12: CleanSharedPersist after a posted write");
    req(`MHN_OP_CLEAN_SHARED_PERSIST, line(11), 21, 12'h0c1, 0);
    t1 = last_trk;
    idle(10);
    check(rsp_find(`MHN_RSP_COMP, 12'h0c1) < 0, "persist Comp held while B is outstanding");
    mw_hold = 0;
    idle(10);
    check(rsp_find(`MHN_RSP_COMP, 12'h0c1) >= 0, "persist Comp after B");
    check(entry_free(t0) && entry_free(t1), "both retired");

    // 13. Reads wait for B of a posted write to the line
    $display("test 13: read after posted write");
    clear_qs();
    mw_hold = 1;
    req(`MHN_OP_WRITE_NO_SNP_FULL, line(13), 20, 12'h0d1, 0);
    t0 = last_trk;
    idle(6);
    wdata(t0, 20, `MHN_DAT_NON_COPY_BACK_WR_DATA, `MHN_ST_I, 0);
    wdata(t0, 20, `MHN_DAT_NON_COPY_BACK_WR_DATA, `MHN_ST_I, 1);
    idle(6);
    req(`MHN_OP_READ_NO_SNP, line(13), 21, 12'h0d2, 0);
    t1 = last_trk;
    idle(10);
    check(mr_q.size() == 0, "read held behind the posted write");
    mw_hold = 0;
    idle(8);
    check(mr_q.size() == 1 && mr_q[0].trk == t1, "read issued after B");
    idle(4);
    check(entry_free(t1), "read retired");

    // 13b. A whole posted line is forwarded without waiting for its B, and
    // the posted entry outlives its B until the send is done
    $display("test 13b: read forwarded from a whole posted line");
    clear_qs();
    mw_hold = 1;
    req(`MHN_OP_WRITE_NO_SNP_FULL, line(69), 20, 12'h0d3, 0);
    t0 = last_trk;
    idle(6);
    wdata(t0, 20, `MHN_DAT_NON_COPY_BACK_WR_DATA, `MHN_ST_I, 0, 32'hffff_ffff);
    wdata(t0, 20, `MHN_DAT_NON_COPY_BACK_WR_DATA, `MHN_ST_I, 1, 32'hffff_ffff);
    idle(6);
    check(mw_q.size() == 1 && mw_q[0].trk == t0, "whole write posted");
    ds_lat = 24;
    req(`MHN_OP_READ_NO_SNP, line(69), 21, 12'h0d4, 0);
    t1 = last_trk;
    idle(10);
    check(mr_q.size() == 0, "no memory read for a whole posted line");
    check(
        ds_q.size() == 1 && ds_q[0].trk == t1 && ds_q[0].line == 7'(t0) &&
              ds_q[0].beats == 2'b11 && ds_q[0].tgt == nid_of(
        21) && ds_q[0].txn == 12'h0d4 && ds_q[0].err == `MHN_ERR_OK,
        "CompData from the posted entry's line, DBID = reader");
    mw_hold = 0;
    idle(6);
    check(!entry_free(t0), "posted entry kept after its B while its line is sent");
    idle(20);
    check(entry_free(t0) && entry_free(t1), "both retired after the send");
    ds_lat = 2;

    // 13c. A partial newest posted line over a whole older one: the read waits for B
    $display("test 13c: partial newest posted line");
    clear_qs();
    mw_hold = 1;
    req(`MHN_OP_WRITE_NO_SNP_FULL, line(70), 20, 12'h0d5, 0);
    t0 = last_trk;
    req(`MHN_OP_WRITE_NO_SNP_PTL, line(70), 21, 12'h0d6, 0);
    t1 = last_trk;
    idle(6);
    wdata(t0, 20, `MHN_DAT_NON_COPY_BACK_WR_DATA, `MHN_ST_I, 0, 32'hffff_ffff);
    wdata(t0, 20, `MHN_DAT_NON_COPY_BACK_WR_DATA, `MHN_ST_I, 1, 32'hffff_ffff);
    idle(10);
    wait_dbid(12'h0d6, 8);
    wdata(t1, 21, `MHN_DAT_NON_COPY_BACK_WR_DATA, `MHN_ST_I, 0, 32'h0000_00f0);
    wdata(t1, 21, `MHN_DAT_NON_COPY_BACK_WR_DATA, `MHN_ST_I, 1, 32'h0000_0000);
    idle(6);
    check(mw_q.size() == 2, "both writes posted");
    req(`MHN_OP_READ_NO_SNP, line(70), 22, 12'h0d7, 0);
    t2 = last_trk;
    idle(12);
    check(mr_q.size() == 0 && ds_q.size() == 0, "read waits behind a partial newest line");
    mw_hold = 0;
    idle(10);
    check(mr_q.size() == 1 && mr_q[0].trk == t2 && ds_q.size() == 0, "read goes to memory after B");
    idle(6);
    check(entry_free(t0) && entry_free(t1) && entry_free(t2), "all retired");

    // 13d. A whole newest posted line over a partial older one is forwarded
    $display("test 13d: whole newest posted line over a partial one");
    clear_qs();
    mw_hold = 1;
    req(`MHN_OP_WRITE_NO_SNP_PTL, line(71), 20, 12'h0d8, 0);
    t0 = last_trk;
    req(`MHN_OP_WRITE_NO_SNP_FULL, line(71), 21, 12'h0d9, 0);
    t1 = last_trk;
    idle(6);
    wdata(t0, 20, `MHN_DAT_NON_COPY_BACK_WR_DATA, `MHN_ST_I, 0, 32'h0000_000f);
    wdata(t0, 20, `MHN_DAT_NON_COPY_BACK_WR_DATA, `MHN_ST_I, 1, 32'h0000_0000);
    idle(10);
    wait_dbid(12'h0d9, 8);
    wdata(t1, 21, `MHN_DAT_NON_COPY_BACK_WR_DATA, `MHN_ST_I, 0, 32'hffff_ffff);
    wdata(t1, 21, `MHN_DAT_NON_COPY_BACK_WR_DATA, `MHN_ST_I, 1, 32'hffff_ffff);
    idle(6);
    req(`MHN_OP_READ_NO_SNP, line(71), 22, 12'h0da, 0);
    t2 = last_trk;
    idle(10);
    check(mr_q.size() == 0 && ds_q.size() == 1 && ds_q[0].trk == t2 && ds_q[0].line == 7'(t1),
          "read takes the newest whole line");
    mw_hold = 0;
    idle(10);
    check(entry_free(t0) && entry_free(t1) && entry_free(t2), "all retired");

    // 13e. An atomic behind a whole posted line copies that line into its own
    // line instead of reading memory, and the posted entry outlives its B
    // until the copy is done
    $display("test 13e: atomic takes the newest whole posted line");
    clear_qs();
    mw_hold = 1;
    req(`MHN_OP_WRITE_NO_SNP_FULL, line(90), 20, 12'h0db, 0);
    t0 = last_trk;
    idle(6);
    wdata(t0, 20, `MHN_DAT_NON_COPY_BACK_WR_DATA, `MHN_ST_I, 0, 32'hffff_ffff);
    wdata(t0, 20, `MHN_DAT_NON_COPY_BACK_WR_DATA, `MHN_ST_I, 1, 32'hffff_ffff);
    idle(6);
    check(mw_q.size() == 1 && mw_q[0].trk == t0, "whole write posted");
    cp_lat = 30;
    at_slot_avail = 1'b1;
    req(`MHN_OP_ATOMIC_LOAD, line(90), 21, 12'h0dc, 0, 0, -1, 8'h0, 6'h10, 3'd3);
    t1 = last_trk;
    idle(6);
    wait_dbid(12'h0dc, 8);
    operand(t1, 21, 0, 32'h0000_0001);
    idle(8);
    check(cp_q.size() == 1 && cp_q[0].src == 7'(t0) && cp_q[0].dst == 7'(t1),
          "copy of the posted line into the atomic's line");
    check(mr_q.size() == 0, "no memory read for a whole posted line");
    mw_hold = 0;
    idle(6);
    check(!entry_free(t0), "posted entry kept after its B while it is copied");
    check(atc_q.size() == 0 && ds_q.size() == 0, "nothing before the copy is done");
    idle(30);
    check(entry_free(t0), "posted entry retired after the copy");
    check(atc_q.size() == 1 && atc_q[0].trk == t1, "poison check after the copy");
    check(ds_q.size() == 1 && ds_q[0].trk == t1 && ds_q[0].line == 7'(t1) &&
          ds_q[0].err == `MHN_ERR_OK, "CompData from the atomic's own line");
    check(atx_q.size() == 1 && atx_q[0].trk == t1, "executed");
    alu_done(t1, 0);
    idle(4);
    check(mw_q.size() == 2 && mw_q[1].trk == t1 && !mw_q[1].pz, "new line posted");
    idle(6);
    check(entry_free(t1), "atomic retired");
    check(cp_bad == 0, "no copy asked of a busy copy unit");
    cp_lat = 6;
    at_slot_avail = 1'b0;

    // 13f. Persists of a line take the first failing B of its posted writes
    // that comes back after they arrived
    $display("test 13f: persist RespErr from a failing posted write");
    clear_qs();
    mw_hold = 1;
    req(`MHN_OP_WRITE_NO_SNP_FULL, line(72), 20, 12'h0e1, 0);
    t0 = last_trk;
    idle(6);
    wdata(t0, 20, `MHN_DAT_NON_COPY_BACK_WR_DATA, `MHN_ST_I, 0, 32'hffff_ffff);
    wdata(t0, 20, `MHN_DAT_NON_COPY_BACK_WR_DATA, `MHN_ST_I, 1, 32'hffff_ffff);
    idle(6);
    check(mw_q.size() == 1 && mw_q[0].trk == t0, "write posted");
    req(`MHN_OP_CLEAN_SHARED_PERSIST_SEP, line(72), 21, 12'h0e2, 0);
    t1 = last_trk;
    req(`MHN_OP_CLEAN_SHARED_PERSIST, line(72), 22, 12'h0e3, 0);
    t2 = last_trk;
    idle(10);
    write_error(t0, `MHN_ERR_DERR);
    idle(10);
    check(rsp_find(`MHN_RSP_PERSIST, 12'h0e2) < 0 && rsp_find(`MHN_RSP_COMP, 12'h0e3) < 0,
          "persist responses wait for the rewrite's B");
    mw_hold = 0;
    idle(30);
    k = rsp_find(`MHN_RSP_PERSIST, 12'h0e2);
    check(k >= 0 && rsp_q[k][`MHN_RSP_RESPERR] == `MHN_ERR_DERR, "Persist carries DERR");
    k = rsp_find(`MHN_RSP_COMP, 12'h0e3);
    check(k >= 0 && rsp_q[k][`MHN_RSP_RESPERR] == `MHN_ERR_DERR,
          "CleanSharedPersist Comp carries DERR");
    check(entry_free(t0) && entry_free(t1) && entry_free(t2), "all retired");

    // A failing B that came back before the persist arrived does not count,
    // although the write is still being written again.
    clear_qs();
    mw_hold = 1;
    req(`MHN_OP_WRITE_NO_SNP_FULL, line(73), 20, 12'h0e4, 0);
    t0 = last_trk;
    idle(6);
    wdata(t0, 20, `MHN_DAT_NON_COPY_BACK_WR_DATA, `MHN_ST_I, 0, 32'hffff_ffff);
    wdata(t0, 20, `MHN_DAT_NON_COPY_BACK_WR_DATA, `MHN_ST_I, 1, 32'hffff_ffff);
    idle(6);
    write_error(t0, `MHN_ERR_NDERR);
    idle(2);
    req(`MHN_OP_CLEAN_SHARED_PERSIST, line(73), 21, 12'h0e5, 0);
    t1 = last_trk;
    idle(10);
    check(rsp_find(`MHN_RSP_COMP, 12'h0e5) < 0, "persist Comp waits for the rewrite's B");
    mw_hold = 0;
    idle(20);
    k = rsp_find(`MHN_RSP_COMP, 12'h0e5);
    check(k >= 0 && rsp_q[k][`MHN_RSP_RESPERR] == `MHN_ERR_OK,
          "a B before the persist arrived leaves RespErr OK");
    check(entry_free(t0) && entry_free(t1), "both retired");

    // 13g. No forward from a whole posted line while its failing B is shown
    // or its rewrite is flagged; the read then goes to memory
    $display("test 13g: no forward from a line whose write failed");
    clear_qs();
    mw_hold = 1;
    req(`MHN_OP_WRITE_NO_SNP_FULL, line(74), 20, 12'h0f1, 0);
    t0 = last_trk;
    idle(6);
    wdata(t0, 20, `MHN_DAT_NON_COPY_BACK_WR_DATA, `MHN_ST_I, 0, 32'hffff_ffff);
    wdata(t0, 20, `MHN_DAT_NON_COPY_BACK_WR_DATA, `MHN_ST_I, 1, 32'hffff_ffff);
    idle(6);
    check(mw_q.size() == 1 && mw_q[0].trk == t0, "whole write posted");
    // the B shown for many cycles stands for the cycle of any forward decision
    @(negedge clk);
    mi_mw_error_valid = 1'b1;
    mi_mw_error_trk   = 7'(t0);
    mi_mw_error_resp  = `MHN_ERR_DERR;
    req(`MHN_OP_READ_NO_SNP, line(74), 21, 12'h0f2, 0);
    t1 = last_trk;
    idle(12);
    check(ds_q.size() == 0 && mr_q.size() == 0, "no forward in the cycles of the failing B");
    @(negedge clk);
    mi_mw_error_valid = 1'b0;
    mi_mw_rewrite[t0] = 1'b1;
    idle(12);
    check(ds_q.size() == 0 && mr_q.size() == 0, "no forward while the rewrite is flagged");
    // the flag drops with the B of the rewrite, as in the memory interface
    mw_hold = 0;
    do @(posedge clk); while (!(mi_mw_done_valid && mi_mw_done_trk == 7'(t0)));
    @(negedge clk);
    mi_mw_rewrite[t0] = 1'b0;
    idle(12);
    check(mr_q.size() == 1 && mr_q[0].trk == t1 && ds_q.size() == 0, "read goes to memory after B");
    idle(6);
    check(entry_free(t0) && entry_free(t1), "both retired");

    // 14. Back-invalidation of a victim on a new allocation
    $display("test 14: back-invalidation");
    clear_qs();
    lk_count.delete();
    vic_arm = 1;
    vic_addr = line(40);
    vic_pres = 16'h0101;
    sf_tab[line(40)] = '{16'h0101, 1'b0, 4'd0};
    req(`MHN_OP_READ_SHARED, line(14), 2, 12'h0e1, 1);
    t0 = last_trk;
    idle(8);
    k = -1;
    foreach (snp_q[j]) if (snp_q[j].op == `MHN_SNP_CLEAN_INVALID) k = j;
    check(k >= 0, "back-invalidation snoop issued");
    if (k >= 0) begin
      check(snp_q[k].tg == 16'h0101 && snp_q[k].addr == line(40) && snp_q[k].trk != t0,
            "SnpCleanInvalid to the victim holders from its own entry");
      t1 = snp_q[k].trk;
      // a request to the victim line waits behind the back-invalidation
      req(`MHN_OP_READ_SHARED, line(40), 3, 12'h0e2, 1);
      t2 = last_trk;
      idle(6);
      check(!lk_count.exists(t2), "victim-line request chained behind back-invalidation");
      snoop_done(t1, 1, 1, 0);
      idle(6);
      check(mw_q.size() >= 1 && mw_q[0].trk == t1, "dirty victim data written");
      idle(8);
      check(lk_count.exists(t2), "victim-line request replays after back-invalidation");
      compack(t2, 3);
    end
    compack(t0, 2);
    idle(6);
    check(entry_free(t0) && entry_free(t1), "back-invalidation and request retired");

    // 15. StashOnceSepShared with a pull
    $display("test 15: StashOnceSepShared with DataPull");
    clear_qs();
    lk_count.delete();
    req(`MHN_OP_STASH_ONCE_SEP_SHARED, line(15), 20, 12'h0f1, 0, 0, 4, 8'h5a);
    t0 = last_trk;
    idle(8);
    check(rsp_find(`MHN_RSP_COMP, 12'h0f1) >= 0, "Comp first");
    check(snp_q.size() == 1 && snp_q[0].op == `MHN_SNP_STASH_SHARED && snp_q[0].tg == 16'h0010,
          "SnpStashShared to the stashee");
    snoop_done(t0, 0, 0, 0, 1, 12'h3c7);
    idle(8);
    check(lk_count.exists(t0) && lk_count[t0] == 2, "pull replays a lookup");
    check(mr_q.size() == 1 && mr_q[0].tgt == nid_of(4
          ) && mr_q[0].txn == 12'h3c7 && mr_q[0].trk == t0 && mr_q[0].ct,
          "stashee gets cut-through CompData with TxnID = DBID of its DataPull answer");
    check(sf_tab.exists(line(15)) && sf_tab[line(15)].pres[4], "stashee recorded in the filter");
    check(rsp_find(`MHN_RSP_STASH_DONE, 12'h0f1) < 0, "StashDone waits for the stashee");
    compack(t0, 4);
    idle(6);
    k = rsp_find(`MHN_RSP_STASH_DONE, 12'h0f1);
    check(k >= 0, "StashDone sent");
    if (k >= 0) check(rsp_q[k][`MHN_RSP_GRP] == 8'h5a, "StashDone carries the group");
    check(entry_free(t0), "stash retired");

    // 15b. The pull wait starts at the last CompData beat to the stashee;
    // R's Comp leaving after the pull's lookup starts nothing.
    $display("test 15b: R's late Comp does not start the pull wait");
    begin
      int d;
      clear_qs();
      er_to_pull = 12'd16;
      hold_rsp_credits();
      req(`MHN_OP_STASH_ONCE_SEP_SHARED, line(84), 20, 12'h0f2, 0, 0, 4);
      t0 = last_trk;
      idle(8);
      check(rsp_find(`MHN_RSP_COMP, 12'h0f2) < 0, "R's Comp waits for a credit");
      mr_lat = 30;
      snoop_done(t0, 0, 0, 0, 1, 12'h3c8);
      while (mr_q.size() == 0) @(posedge clk);
      idle(2);
      rsp_hold = 1'b0;
      while (rsp_find(`MHN_RSP_COMP, 12'h0f2) < 0) @(posedge clk);
      while (!mr_done_cyc.exists(t0)) @(posedge clk);
      d = mr_done_cyc[t0];
      check(flt_find(`MHN_FC_PULL_TIMEOUT) < 0, "no pull timeout before the CompData left");
      compack_lane(t0, 4, d + 1, d + 16 + 1, 0, 0);
      check(ack_took, "stashee's CompAck at the deadline taken");
      idle(6);
      check(flt_find(`MHN_FC_PULL_TIMEOUT) < 0, "no pull timeout");
      check(rsp_find(`MHN_RSP_STASH_DONE, 12'h0f2) >= 0, "StashDone after the stashee's CompAck");
      check(entry_free(t0), "stash retired");
      mr_lat = 2;
      er_to_pull = 12'd40;
    end

    // 15c. A stash holds the way of its line from its first lookup to its
    // end, through the second lookup of its pull, so no other lookup of the
    // set takes it as a victim; the pull's own lookup is not kept from it.
    $display("test 15c: stash way held through the pull");
    clear_qs();
    sf_tab[line(85)] = '{16'h0008, 1'b1, 4'd3};
    req(`MHN_OP_STASH_ONCE_SHARED, line(85), 20, 12'h0f3, 0, 0, 4);
    t0 = last_trk;
    idle(8);
    check(snp_q.size() == 1 && snp_q[0].op == `MHN_SNP_STASH_SHARED, "SnpStashShared to the stashee");
    @(negedge clk);
    sf_pin_set_test = line(85) [14:3];
    #1 check(trk_pin_ways == 12'h008, "stash pins its way after its first lookup");
    sf_stall = 1'b1;
    snoop_done(t0, 0, 0, 0, 1, 12'h3c9);
    idle(4);
    @(negedge clk);
    #1 check(trk_pin_ways == 12'h008, "way still pinned while the pull waits for its lookup");
    while (!(trk_lk_valid && trk_lk_trk == t0)) @(negedge clk);
    sf_stall = 1'b0;
    @(negedge clk);
    #1 check(trk_pin_ways == 12'h000, "the pull's own lookup is not kept from its way");
    @(negedge clk);
    #1 check(trk_pin_ways == 12'h008, "way pinned again once the pull's lookup has left L2");
    idle(6);
    check(snp_q.size() == 2 && snp_q[1].fwd && snp_q[1].tg == 16'h0008,
          "pull's own snoop goes to the owner");
    @(negedge clk);
    #1 check(trk_pin_ways == 12'h008, "way pinned after the pull's lookup");
    snoop_done(t0, 0, 0, 1);
    idle(4);
    compack(t0, 4);
    idle(6);
    check(entry_free(t0), "stash retired");
    @(negedge clk);
    #1 check(trk_pin_ways == 12'h000, "pin dropped at the end of the stash");
    sf_pin_set_test = '0;

    // 15d. A stash whose line is absent reserves a way at its first lookup:
    // the victim there gets its back-invalidation and its way is freed, the
    // way stays pinned, and the pull's second lookup is sent that way.
    $display("test 15d: stash of an absent line reserves a way");
    clear_qs();
    held_q.delete();
    vic_arm = 1;
    vic_addr = line(87);
    vic_pres = 16'h0101;
    sf_tab[line(87)] = '{16'h0101, 1'b0, 4'd0};
    upd_seen = 0;
    req(`MHN_OP_STASH_ONCE_SHARED, line(86), 20, 12'h0f4, 0, 0, 4);
    t0 = last_trk;
    idle(8);
    check(upd_seen && !upd_lv, "first lookup frees the victim's way");
    check(!sf_tab.exists(line(87)), "victim line out of the filter");
    k = -1;
    foreach (snp_q[j]) if (snp_q[j].op == `MHN_SNP_CLEAN_INVALID) k = j;
    check(k >= 0 && snp_q[k].tg == 16'h0101 && snp_q[k].addr == line(87) && snp_q[k].trk != t0,
          "back-invalidation of the victim from its own entry");
    if (k >= 0) t1 = snp_q[k].trk;
    check(rsp_find(`MHN_RSP_COMP, 12'h0f4) >= 0, "Comp at L4");
    k = -1;
    foreach (snp_q[j]) if (snp_q[j].op == `MHN_SNP_STASH_SHARED) k = j;
    check(k >= 0 && snp_q[k].tg == 16'h0010, "SnpStashShared to the stashee");
    @(negedge clk);
    sf_pin_set_test = line(86) [14:3];
    #1 check(trk_pin_ways == 12'h008, "reserved way pinned after the first lookup");
    snoop_done(t1, 0, 0, 0);
    idle(4);
    upd_seen = 0;
    snoop_done(t0, 0, 0, 0, 1, 12'h3ca);
    idle(8);
    k = held_find(7'(t0), 0);
    check(k >= 0 && held_q[k].valid == 1'b0, "first lookup holds no way yet");
    k = held_find(7'(t0), 1);
    check(k >= 0 && held_q[k].valid && held_q[k].way == 4'd3, "pull lookup sent with its held way");
    check(upd_seen && upd_lv && sf_tab.exists(line(86)) && sf_tab[line(86)].pres[4],
          "stashee recorded in the held way");
    check(mr_q.size() == 1 && mr_q[0].tgt == nid_of(4) && mr_q[0].txn == 12'h3ca,
          "stashee gets the line");
    compack(t0, 4);
    idle(6);
    check(entry_free(t0) && entry_free(t1), "stash and back-invalidation retired");
    @(negedge clk);
    #1 check(trk_pin_ways == 12'h000, "pin dropped at the end of the stash");
    sf_pin_set_test = '0;

    // 15e. A stash of an absent line whose lookup finds no way sends nothing
    // and looks the line up again, like a read. The filter model refuses the
    // way with no pin in the tracker, which the pinned-way limit keeps from
    // happening in the slice.
    $display("test 15e: stash waits for a way");
    clear_qs();
    lk_count.delete();
    sf_no_alloc = 1'b1;
    req(`MHN_OP_STASH_ONCE_SEP_UNIQUE, line(88), 20, 12'h0f5, 0, 0, 4);
    t0 = last_trk;
    idle(30);
    check(lk_count.exists(t0) && lk_count[t0] > 1, "lookup made again while no way is free");
    check(rsp_q.size() == 0 && snp_q.size() == 0, "nothing sent while waiting for a way");
    sf_no_alloc = 1'b0;
    idle(10);
    check(rsp_find(`MHN_RSP_COMP, 12'h0f5) >= 0, "Comp once a way is free");
    check(snp_q.size() == 1 && snp_q[0].op == `MHN_SNP_STASH_UNIQUE, "SnpStashUnique once a way is free");
    @(negedge clk);
    sf_pin_set_test = line(88) [14:3];
    #1 check(trk_pin_ways == 12'h008, "reserved way pinned");
    snoop_done(t0, 0, 0, 0, 0);
    idle(6);
    check(rsp_find(`MHN_RSP_STASH_DONE, 12'h0f5) >= 0, "StashDone at the decline");
    check(entry_free(t0), "declined stash retired");
    @(negedge clk);
    #1 check(trk_pin_ways == 12'h000, "pin dropped at the decline");
    sf_pin_set_test = '0;

    // 15f. A WriteUnique*Stash whose line is absent holds the way of its
    // first lookup and its pull records the stashee there.
    $display("test 15f: WriteUnique*Stash of an absent line holds a way");
    clear_qs();
    held_q.delete();
    req(`MHN_OP_WRITE_UNIQUE_FULL_STASH, line(89), 20, 12'h0f6, 0, 0, 4);
    t0 = last_trk;
    idle(8);
    check(snp_q.size() == 1 && snp_q[0].tg == 16'h0010, "offer to the stashee");
    @(negedge clk);
    sf_pin_set_test = line(89) [14:3];
    #1 check(trk_pin_ways == 12'h008, "way of the offer pinned");
    wdata(t0, 20, `MHN_DAT_NON_COPY_BACK_WR_DATA, `MHN_ST_I, 0, 32'hffff_ffff);
    wdata(t0, 20, `MHN_DAT_NON_COPY_BACK_WR_DATA, `MHN_ST_I, 1, 32'hffff_ffff);
    snoop_done(t0, 0, 0, 0, 1, 12'h3cb);
    idle(12);
    k = held_find(7'(t0), 1);
    check(k >= 0 && held_q[k].valid && held_q[k].way == 4'd3, "pull lookup sent with its held way");
    check(sf_tab.exists(line(89)) && sf_tab[line(89)].pres == 16'h0010 && sf_tab[line(89)].ov &&
          sf_tab[line(89)].own == 4'd4, "stashee recorded as owner");
    check(ds_q.size() == 1 && ds_q[0].tgt == nid_of(4) && ds_q[0].txn == 12'h3cb,
          "whole line sent to the stashee");
    compack(t0, 4);
    idle(10);
    check(rsp_find(`MHN_RSP_COMP, 12'h0f6) >= 0, "R's Comp");
    check(mw_q.size() == 0, "pulled line never written");
    check(entry_free(t0), "pulled write retired");
    #1 check(trk_pin_ways == 12'h000, "pin dropped at the end");
    sf_pin_set_test = '0;

    // 15g. A stashee quarantined by the pull's second lookup gets one Comp
    // NDERR with the TxnID of its answer; the stash then ends.
    $display("test 15g: stashee quarantined by its pull lookup");
    clear_qs();
    req(`MHN_OP_STASH_ONCE_SEP_SHARED, line(90), 20, 12'h0f7, 0, 0, 4, 8'h33);
    t0 = last_trk;
    idle(8);
    check(snp_q.size() == 1 && snp_q[0].op == `MHN_SNP_STASH_SHARED, "SnpStashShared to the stashee");
    upd_seen = 0;
    @(negedge clk);
    er_quarantined[4] = 1'b1;
    snoop_done(t0, 0, 0, 0, 1, 12'h3cc);
    idle(12);
    k = rsp_find(`MHN_RSP_COMP, 12'h3cc);
    check(k >= 0 && rsp_q[k][`MHN_RSP_TGT] == nid_of(4) && rsp_q[k][`MHN_RSP_RESPERR] == `MHN_ERR_NDERR,
          "stashee gets Comp NDERR with the TxnID of its DataPull answer");
    check(mr_q.size() == 0 && ds_q.size() == 0 && snp_q.size() == 1, "no read, data or snoop for the pull");
    check(!upd_seen && !sf_tab.exists(line(90)), "filter not written by the pull lookup");
    k = rsp_find(`MHN_RSP_STASH_DONE, 12'h0f7);
    check(k >= 0 && rsp_q[k][`MHN_RSP_TGT] == nid_of(20) && rsp_q[k][`MHN_RSP_RESPERR] == `MHN_ERR_OK,
          "StashDone to R");
    k = rsp_find(`MHN_RSP_COMP, 12'h0f7);
    check(k >= 0 && rsp_q[k][`MHN_RSP_RESPERR] == `MHN_ERR_OK, "R's Comp unchanged");
    check(entry_free(t0), "stash retired without a CompAck");
    er_quarantined[4] = 1'b0;

    // 15h. A pulled WriteUnique*Stash whose stashee is quarantined by the
    // second lookup is posted as the plain WriteUnique, and R gets its Comp.
    $display("test 15h: pulled write with a quarantined stashee");
    clear_qs();
    req(`MHN_OP_WRITE_UNIQUE_FULL_STASH, line(91), 20, 12'h0f8, 0, 0, 4);
    t0 = last_trk;
    idle(8);
    check(rsp_find(`MHN_RSP_DBID_RESP, 12'h0f8) >= 0, "DBIDResp");
    wdata(t0, 20, `MHN_DAT_NON_COPY_BACK_WR_DATA, `MHN_ST_I, 0, 32'hffff_ffff);
    wdata(t0, 20, `MHN_DAT_NON_COPY_BACK_WR_DATA, `MHN_ST_I, 1, 32'hffff_ffff);
    upd_seen = 0;
    @(negedge clk);
    er_quarantined[4] = 1'b1;
    snoop_done(t0, 0, 0, 0, 1, 12'h3cd);
    idle(16);
    k = rsp_find(`MHN_RSP_COMP, 12'h3cd);
    check(k >= 0 && rsp_q[k][`MHN_RSP_TGT] == nid_of(4) && rsp_q[k][`MHN_RSP_RESPERR] == `MHN_ERR_NDERR,
          "stashee gets Comp NDERR");
    check(ds_q.size() == 0 && mr_q.size() == 0, "no line for the quarantined stashee");
    check(mw_q.size() == 1 && mw_q[0].trk == t0 && !mw_q[0].pz, "line posted");
    k = rsp_find(`MHN_RSP_COMP, 12'h0f8);
    check(k >= 0 && rsp_q[k][`MHN_RSP_TGT] == nid_of(20) && rsp_q[k][`MHN_RSP_RESPERR] == `MHN_ERR_OK,
          "R's Comp");
    check(!upd_seen && !sf_tab.exists(line(91)), "stashee not recorded");
    idle(6);
    check(entry_free(t0), "write retired");
    er_quarantined[4] = 1'b0;

    // 15i. The same with R's data cancelled: memory makes the line whole
    // before the pull's lookup, and nothing is posted.
    $display("test 15i: cancelled pulled write with a quarantined stashee");
    clear_qs();
    req(`MHN_OP_WRITE_UNIQUE_PTL_STASH, line(92), 20, 12'h0f9, 0, 0, 4);
    t0 = last_trk;
    idle(8);
    wdata(t0, 20, `MHN_DAT_WRITE_DATA_CANCEL, `MHN_ST_I, 0);
    wdata(t0, 20, `MHN_DAT_WRITE_DATA_CANCEL, `MHN_ST_I, 1);
    @(negedge clk);
    er_quarantined[4] = 1'b1;
    snoop_done(t0, 0, 0, 0, 1, 12'h3ce);
    idle(20);
    k = rsp_find(`MHN_RSP_COMP, 12'h3ce);
    check(k >= 0 && rsp_q[k][`MHN_RSP_TGT] == nid_of(4) && rsp_q[k][`MHN_RSP_RESPERR] == `MHN_ERR_NDERR,
          "stashee gets Comp NDERR");
    check(mr_q.size() == 1 && mr_q[0].trk == t0 && !mr_q[0].ct, "line made whole before the pull's lookup");
    check(mw_q.size() == 0 && ds_q.size() == 0, "nothing posted or sent");
    check(rsp_find(`MHN_RSP_COMP, 12'h0f9) >= 0, "R's Comp");
    check(entry_free(t0), "write retired");
    er_quarantined[4] = 1'b0;

    // 15k. A pulled partial write makes its line whole before its second
    // lookup. A stashee quarantined while memory fills the line gets Comp
    // NDERR at that lookup, and the line is posted.
    $display("test 15k: stashee quarantined while its pulled line is filled");
    clear_qs();
    held_q.delete();
    req(`MHN_OP_WRITE_UNIQUE_PTL_STASH, line(94), 20, 12'h0fd, 0, 0, 4);
    t0 = last_trk;
    idle(8);
    wdata(t0, 20, `MHN_DAT_NON_COPY_BACK_WR_DATA, `MHN_ST_I, 0, 32'h0000_00ff);
    wdata(t0, 20, `MHN_DAT_NON_COPY_BACK_WR_DATA, `MHN_ST_I, 1, 32'h0000_0000);
    mr_lat = 30;
    snoop_done(t0, 0, 0, 0, 1, 12'h3cf);
    idle(8);
    check(mr_q.size() == 1 && mr_q[0].trk == t0 && !mr_q[0].ct, "memory fills the line first");
    check(held_find(7'(t0), 1) < 0, "no second lookup before the line is whole");
    @(negedge clk);
    er_quarantined[4] = 1'b1;
    idle(40);
    k = held_find(7'(t0), 1);
    check(k >= 0 && held_q[k].valid, "second lookup once the line is whole");
    k = rsp_find(`MHN_RSP_COMP, 12'h3cf);
    check(k >= 0 && rsp_q[k][`MHN_RSP_TGT] == nid_of(4) && rsp_q[k][`MHN_RSP_RESPERR] == `MHN_ERR_NDERR,
          "stashee gets Comp NDERR");
    check(ds_q.size() == 0 && mr_q.size() == 1, "no line for the quarantined stashee");
    check(mw_q.size() == 1 && mw_q[0].trk == t0, "line posted");
    check(rsp_find(`MHN_RSP_COMP, 12'h0fd) >= 0, "R's Comp");
    idle(6);
    check(entry_free(t0), "write retired");
    er_quarantined[4] = 1'b0;
    mr_lat = 2;

    // 15l. Without the quarantine the same pull sends the filled line to the
    // stashee right after its lookup, and R's Comp follows.
    $display("test 15l: pulled partial write filled before its lookup");
    clear_qs();
    req(`MHN_OP_WRITE_UNIQUE_PTL_STASH, line(95), 20, 12'h0fe, 0, 0, 4);
    t0 = last_trk;
    idle(8);
    wdata(t0, 20, `MHN_DAT_NON_COPY_BACK_WR_DATA, `MHN_ST_I, 0, 32'h0000_00ff);
    wdata(t0, 20, `MHN_DAT_NON_COPY_BACK_WR_DATA, `MHN_ST_I, 1, 32'h0000_0000);
    snoop_done(t0, 0, 0, 0, 1, 12'h3d0);
    idle(16);
    check(mr_q.size() == 1 && mr_q[0].trk == t0, "one memory read, before the lookup");
    check(ds_q.size() == 1 && ds_q[0].tgt == nid_of(4) && ds_q[0].txn == 12'h3d0, "line sent to the stashee");
    check(sf_tab.exists(line(95)) && sf_tab[line(95)].own == 4'd4, "stashee recorded as owner");
    compack(t0, 4);
    idle(8);
    check(rsp_find(`MHN_RSP_COMP, 12'h0fe) >= 0 && mw_q.size() == 0, "R's Comp, nothing written");
    check(entry_free(t0), "pulled write retired");

    // 15j. Pinned-way limit. Ten heads with AllowRetry 1 pin ten ways of one
    // set. A request with AllowRetry 1 that would pin another way is retried
    // at its lookup and its source is owed a credit. A request that pins no
    // way and two credited requests are served, and the credited ones take
    // the last two ways.
    $display("test 15j: pinned-way limit");
    begin
      logic [`MHN_LINE_W-1:0] lp[10];
      logic [`MHN_LINE_W-1:0] lx, ly, lz;
      int tp[10];
      int tx, ty, tz, tr;
      int releases_before;
      // A declaration's initializer in this block runs once at time zero,
      // so the count is taken here.
      releases_before = pcrd_releases;
      clear_qs();
      owe_slots.delete();
      pin_follow = 1'b1;
      // The pins are held for about 150 cycles, so the CompAck wait is set
      // past them. The tracker takes any value its timeout port carries.
      er_to_compack = 12'd400;
      for (int k = 0; k < 10; k++) begin
        lp[k] = line(93) + (`MHN_LINE_W'(k + 1) << 15);
        sf_way_of[lp[k]] = `MHN_SF_WAY_W'(k);
        req(`MHN_OP_READ_SHARED, lp[k], 2, 12'h200 + 12'(k), 1);
        tp[k] = last_trk;
        idle(6);
      end
      check(mr_q.size() == 10, "ten misses served and pinned");
      lx = line(93) + (`MHN_LINE_W'(11) << 15);
      ly = line(93) + (`MHN_LINE_W'(12) << 15);
      lz = line(93) + (`MHN_LINE_W'(13) << 15);
      sf_way_of[lx] = 4'd10;
      sf_way_of[ly] = 4'd11;
      @(negedge clk);
      sf_pin_set_test = lx[14:3];
      pin_follow = 1'b0;
      #1 check($countones(trk_pin_ways) == 10, "ten ways pinned");
      pin_follow = 1'b1;
      req(`MHN_OP_READ_SHARED, lx, 3, 12'h20a, 1);
      tr = last_trk;
      idle(10);
      tx = rsp_find(`MHN_RSP_RETRY_ACK, 12'h20a);
      check(tx >= 0, "eleventh pin retried with RetryAck");
      if (tx >= 0) check(rsp_q[tx][`MHN_RSP_DBID] == '0 && rsp_q[tx][`MHN_RSP_PCRDTYPE] == '0 &&
                         rsp_q[tx][`MHN_RSP_RESPERR] == `MHN_ERR_OK, "RetryAck fields");
      check(owe_slots.size() == 1 && owe_slots[0] == 3, "source owed one credit");
      check(entry_free(tr), "retried entry retired");
      check(mr_q.size() == 10 && !sf_tab.exists(lx), "retried lookup wrote nothing and read nothing");
      req(`MHN_OP_CLEAN_SHARED, lz, 4, 12'h20b, 0);
      tz = last_trk;
      idle(10);
      check(rsp_find(`MHN_RSP_COMP, 12'h20b) >= 0 && rsp_find(`MHN_RSP_RETRY_ACK, 12'h20b) < 0,
            "CleanShared to an absent line pins nothing and is served");
      check(entry_free(tz), "CleanShared retired");
      req(`MHN_OP_READ_SHARED, lx, 3, 12'h20c, 1, 1);
      tx = last_trk;
      idle(8);
      req(`MHN_OP_READ_SHARED, ly, 5, 12'h20d, 1, 1);
      ty = last_trk;
      idle(8);
      check(rsp_find(`MHN_RSP_RETRY_ACK, 12'h20c) < 0 && rsp_find(`MHN_RSP_RETRY_ACK, 12'h20d) < 0,
            "credited requests are not retried");
      check(mr_q.size() == 12, "both credited requests served");
      @(negedge clk);
      sf_pin_set_test = lx[14:3];
      pin_follow = 1'b0;
      #1 check(trk_pin_ways == 12'hFFF, "the credited requests took the last two ways");
      pin_follow = 1'b1;
      for (int k = 0; k < 10; k++) compack(tp[k], 2);
      compack(tx, 3);
      compack(ty, 5);
      idle(6);
      for (int k = 0; k < 10; k++) check(entry_free(tp[k]), "pinning entry retired");
      check(entry_free(tx) && entry_free(ty), "credited entries retired");
      idle(4);
      check(pcrd_releases == releases_before + 2, "both credited entries reported at release");
      pin_follow = 1'b0;
      sf_pin_set_test = '0;
      er_to_compack = 12'd40;
      for (int k = 0; k < 10; k++) sf_tab.delete(lp[k]);
      sf_tab.delete(lx);
      sf_tab.delete(ly);
      sf_way_of.delete();
    end

    // 16. StashOnceUnique declined
    $display("test 16: declined stash");
    clear_qs();
    req(`MHN_OP_STASH_ONCE_UNIQUE, line(16), 20, 12'h101, 0, 0, 5);
    t0 = last_trk;
    idle(8);
    check(snp_q.size() == 1 && snp_q[0].op == `MHN_SNP_STASH_UNIQUE, "SnpStashUnique");
    snoop_done(t0, 0, 0, 0, 0);
    idle(4);
    check(mr_q.size() == 0, "no memory read on a declined pull");
    check(entry_free(t0), "declined stash retired");

    // 16b. Pulled stash served from snoop data: the buffered CompData carries the pull TxnID
    $display("test 16b: pulled stash from an untrusted owner's data");
    clear_qs();
    sf_tab[line(61)] = '{16'h0200, 1'b1, 4'd9};  // owner 9, untrusted
    req(`MHN_OP_STASH_ONCE_SHARED, line(61), 20, 12'h131, 0, 0, 4);
    t0 = last_trk;
    idle(8);
    check(snp_q.size() == 1 && snp_q[0].op == `MHN_SNP_STASH_SHARED, "SnpStashShared");
    snp_q.delete();
    snoop_done(t0, 0, 0, 0, 1, 12'h0a5);
    idle(8);
    check(snp_q.size() == 1 && snp_q[0].op == `MHN_SNP_SHARED && snp_q[0].tg == 16'h0200,
          "pull lookup snoops the owner");
    snoop_done(t0, 1, 1, 0);
    idle(6);
    check(ds_q.size() == 1 && ds_q[0].trk == t0 && ds_q[0].tgt == nid_of(4
          ) && ds_q[0].txn == 12'h0a5 && ds_q[0].beats == 2'b11,
          "buffered CompData to the stashee with TxnID = DBID of its DataPull answer");
    check(mr_q.size() == 0, "no memory read when the owner gave data");
    compack(t0, 4);
    idle(8);
    check(entry_free(t0), "pulled stash retired");

    // 16c. Pulled stash with a trusted owner: the forwarded snoop names the pull TxnID
    $display("test 16c: pulled stash forwarded by a trusted owner");
    clear_qs();
    sf_tab[line(62)] = '{16'h0020, 1'b1, 4'd5};  // owner 5, trusted
    req(`MHN_OP_STASH_ONCE_SHARED, line(62), 20, 12'h141, 0, 0, 4);
    t0 = last_trk;
    idle(8);
    snp_q.delete();
    snoop_done(t0, 0, 0, 0, 1, 12'hf3e);
    idle(8);
    check(
        snp_q.size() == 1 && snp_q[0].op == `MHN_SNP_SHARED_FWD && snp_q[0].fwd &&
              snp_q[0].fnid == nid_of(
        4) && snp_q[0].ftxn == 12'hf3e, "SnpSharedFwd names the stashee and its pull TxnID");
    snoop_done(t0, 0, 0, 1);
    compack(t0, 4);
    idle(8);
    check(entry_free(t0), "forwarded pull retired");

    // 17. WriteBack data timeout
    $display("test 17: write data timeout");
    clear_qs();
    req(`MHN_OP_WRITE_BACK_FULL, line(17), 6, 12'h111, 0);
    t0 = last_trk;
    idle(60);
    check(flt_find(`MHN_FC_WDATA_TIMEOUT) >= 0, "write data timeout logged");
    check(mw_q.size() == 0 && entry_free(t0), "nothing written, entry retired");

    // 18. CleanUnique with a sharer: SnpCleanInvalid, Comp UC, release on CompAck
    $display("test 18: CleanUnique");
    clear_qs();
    sf_tab[line(18)] = '{16'h0006, 1'b0, 4'd0};
    req(`MHN_OP_CLEAN_UNIQUE, line(18), 1, 12'h121, 1);
    t0 = last_trk;
    idle(6);
    check(snp_q.size() == 1 && snp_q[0].op == `MHN_SNP_CLEAN_INVALID && snp_q[0].tg == 16'h0004,
          "SnpCleanInvalid to the other sharer only");
    snoop_done(t0, 0, 0, 0);
    idle(5);
    k = rsp_find(`MHN_RSP_COMP, 12'h121);
    check(k >= 0 && rsp_q[k][`MHN_RSP_RESP] == `MHN_ST_UC, "Comp UC");
    check(!entry_free(t0), "held until CompAck");
    compack(t0, 1);
    idle(3);
    check(entry_free(t0), "released");

    // 19. Release and link in one cycle: a same-line request meets the CompAck
    $display("test 19: release and link in the same cycle");
    for (int off = -2; off <= 2; off++) begin
      clear_qs();
      req(`MHN_OP_READ_NO_SNP, line(19), 2, 12'h131, 1);
      t0 = last_trk;
      idle(8);
      fork
        begin
          if (off > 0) idle(off);
          compack(t0, 2);
        end
        begin
          if (off < 0) idle(-off);
          req(`MHN_OP_READ_NO_SNP, line(19), 3, 12'h132, 1);
          t1 = last_trk;
        end
      join
      idle(12);
      check(mr_q.size() == 2 && mr_q[1].trk == t1, $sformatf("successor served, offset %0d", off));
      compack(t1, 3);
      idle(4);
      check(entry_free(t0) && entry_free(t1), $sformatf("both retired, offset %0d", off));
    end

    // 20. ReadOnceMakeInvalid takes dirty data to the requester and drops it
    $display("test 20: ReadOnceMakeInvalid");
    clear_qs();
    sf_tab[line(20)] = '{16'h0200, 1'b1, 4'd9};
    req(`MHN_OP_READ_ONCE_MAKE_INV, line(20), 21, 12'h141, 0);
    t0 = last_trk;
    idle(6);
    // one job: SnpMakeInvalid, with the owner named so that it gets SnpUnique
    check(
        snp_q.size() == 1 && snp_q[0].op == `MHN_SNP_MAKE_INVALID && snp_q[0].tg == 16'h0200 &&
          snp_q[0].ov && snp_q[0].own == 4'd9,
        "job to the holder names the owner");
    check(!sf_tab.exists(line(20)), "line cleared in the filter");
    snoop_done(t0, 1, 1, 0);
    idle(6);
    check(ds_q.size() == 1 && ds_q[0].resp == `MHN_ST_I, "CompData I from snoop data");
    check(mw_q.size() == 0, "dirty data discarded");
    check(entry_free(t0), "retired");

    // 21. MakeInvalid discards dirty data
    $display("test 21: MakeInvalid");
    clear_qs();
    sf_tab[line(21)] = '{16'h0300, 1'b1, 4'd8};
    req(`MHN_OP_MAKE_INVALID, line(21), 22, 12'h151, 0);
    t0 = last_trk;
    idle(6);
    check(snp_q.size() == 1 && snp_q[0].op == `MHN_SNP_MAKE_INVALID && snp_q[0].tg == 16'h0300,
          "SnpMakeInvalid to all holders");
    snoop_done(t0, 0, 0, 0);
    idle(5);
    check(rsp_find(`MHN_RSP_COMP, 12'h151) >= 0 && mw_q.size() == 0 && mr_q.size() == 0,
          "Comp, no memory traffic");
    check(entry_free(t0), "retired");

    // 22. WriteUniquePtl with a holder: snoop and data both before the write
    $display("test 22: WriteUniquePtl");
    clear_qs();
    sf_tab[line(22)] = '{16'h0010, 1'b1, 4'd4};
    req(`MHN_OP_WRITE_UNIQUE_PTL, line(22), 20, 12'h161, 0);
    t0 = last_trk;
    idle(6);
    wait_dbid(12'h161, 4);
    check(snp_q.size() == 1 && snp_q[0].op == `MHN_SNP_CLEAN_INVALID && snp_q[0].tg == 16'h0010,
          "SnpCleanInvalid to the holder");
    check(rsp_find(`MHN_RSP_DBID_RESP, 12'h161) >= 0, "DBIDResp");
    wdata(t0, 20, `MHN_DAT_NON_COPY_BACK_WR_DATA, `MHN_ST_I, 0);
    wdata(t0, 20, `MHN_DAT_NON_COPY_BACK_WR_DATA, `MHN_ST_I, 1);
    idle(4);
    check(mw_q.size() == 0, "write waits for the snoop data");
    snoop_done(t0, 1, 1, 0);
    idle(6);
    check(mw_q.size() == 1 && mw_q[0].trk == t0, "merged line written once");
    check(rsp_find(`MHN_RSP_COMP, 12'h161) >= 0, "Comp after posting");
    idle(3);
    check(entry_free(t0), "retired");

    // 22a. WriteUniqueFull whose SnpMakeInvalid reached the owner: a partial
    // beat has its unwritten chunks poisoned as the line is posted, and a
    // write data timeout posts the whole line poisoned; without an owner
    // nothing is poisoned
    $display("test 22a: WriteUniqueFull over a discarded owner");
    clear_qs();
    sf_tab[line(91)] = '{16'h0010, 1'b1, 4'd4};
    req(`MHN_OP_WRITE_UNIQUE_FULL, line(91), 20, 12'h16a, 0);
    t0 = last_trk;
    idle(6);
    check(snp_q.size() == 1 && snp_q[0].op == `MHN_SNP_MAKE_INVALID && snp_q[0].tg == 16'h0010,
          "SnpMakeInvalid to the owner");
    snoop_done(t0, 0, 0, 0);
    wdata(t0, 20, `MHN_DAT_NON_COPY_BACK_WR_DATA, `MHN_ST_I, 0, 32'hffff_ffff);
    wdata(t0, 20, `MHN_DAT_NON_COPY_BACK_WR_DATA, `MHN_ST_I, 1, 32'h0000_ffff);
    idle(6);
    check(mw_q.size() == 1 && mw_q[0].trk == t0, "line posted");
    check(mw_q.size() == 1 && pu_cyc.exists(t0) && pu_cyc[t0] == mw_q[0].cyc,
          "unwritten chunks poisoned in the cycle of the post");
    idle(3);
    check(entry_free(t0), "retired");

    clear_qs();
    sf_tab[line(92)] = '{16'h0010, 1'b0, 4'd0};
    req(`MHN_OP_WRITE_UNIQUE_FULL, line(92), 20, 12'h16b, 0);
    t0 = last_trk;
    idle(6);
    snoop_done(t0, 0, 0, 0);
    wdata(t0, 20, `MHN_DAT_NON_COPY_BACK_WR_DATA, `MHN_ST_I, 0, 32'hffff_ffff);
    wdata(t0, 20, `MHN_DAT_NON_COPY_BACK_WR_DATA, `MHN_ST_I, 1, 32'h0000_ffff);
    idle(6);
    check(mw_q.size() == 1 && mw_q[0].trk == t0 && pu_cyc.size() == 0,
          "no owner: partial line posted as written");
    idle(3);
    check(entry_free(t0), "retired");

    clear_qs();
    sf_tab[line(93)] = '{16'h0010, 1'b1, 4'd4};
    req(`MHN_OP_WRITE_UNIQUE_FULL, line(93), 20, 12'h16c, 0);
    t0 = last_trk;
    idle(6);
    snoop_done(t0, 0, 0, 0);
    idle(60);
    check(flt_find(`MHN_FC_WDATA_TIMEOUT) >= 0, "write data timeout logged");
    check(mw_q.size() == 1 && mw_q[0].trk == t0 && mw_q[0].pz,
          "timed-out write posts the whole line poisoned");
    k = rsp_find(`MHN_RSP_COMP, 12'h16c);
    check(k >= 0 && rsp_q[k][`MHN_RSP_RESPERR] == `MHN_ERR_NDERR, "Comp NDERR");
    idle(3);
    check(entry_free(t0), "retired");

    // 22b. WriteUniquePtl cancelled while the owner's dirty answer is pending
    $display("test 22b: WriteUniquePtl cancelled before dirty snoop data");
    clear_qs();
    sf_tab[line(63)] = '{16'h0010, 1'b1, 4'd4};
    req(`MHN_OP_WRITE_UNIQUE_PTL, line(63), 20, 12'h162, 0);
    t0 = last_trk;
    idle(6);
    wdata(t0, 20, `MHN_DAT_WRITE_DATA_CANCEL, `MHN_ST_I, 0);
    check(took, "cancel beat 0 taken");
    wdata(t0, 20, `MHN_DAT_WRITE_DATA_CANCEL, `MHN_ST_I, 1);
    check(took, "cancel beat 1 taken");
    idle(4);
    check(mw_q.size() == 0, "nothing posted before the snoop outcome");
    check(rsp_find(`MHN_RSP_COMP, 12'h162) < 0, "no Comp before the snoop outcome");
    snoop_done(t0, 1, 1, 0);
    idle(6);
    check(mw_q.size() == 1 && mw_q[0].trk == t0 && !mw_q[0].pz,
          "owner's dirty line posted after the cancel");
    k = rsp_find(`MHN_RSP_COMP, 12'h162);
    check(k >= 0 && rsp_q[k][`MHN_RSP_RESPERR] == `MHN_ERR_OK, "Comp OK after posting");
    idle(3);
    check(entry_free(t0) && flt_q.size() == 0, "retired without a fault");

    // 22c. WriteUniquePtl cancelled after the owner's dirty answer
    $display("test 22c: WriteUniquePtl cancelled after dirty snoop data");
    clear_qs();
    sf_tab[line(64)] = '{16'h0010, 1'b1, 4'd4};
    req(`MHN_OP_WRITE_UNIQUE_PTL, line(64), 20, 12'h163, 0);
    t0 = last_trk;
    idle(6);
    snoop_done(t0, 1, 1, 0);
    idle(4);
    check(mw_q.size() == 0, "nothing posted before R's data");
    wdata(t0, 20, `MHN_DAT_WRITE_DATA_CANCEL, `MHN_ST_I, 1);
    wdata(t0, 20, `MHN_DAT_WRITE_DATA_CANCEL, `MHN_ST_I, 0);
    idle(6);
    check(mw_q.size() == 1 && mw_q[0].trk == t0, "owner's dirty line posted");
    k = rsp_find(`MHN_RSP_COMP, 12'h163);
    check(k >= 0 && rsp_q[k][`MHN_RSP_RESPERR] == `MHN_ERR_OK, "Comp OK");
    idle(3);
    check(entry_free(t0), "retired");

    // 22d. WriteUniquePtl cancelled with a clean answer: nothing to write
    $display("test 22d: WriteUniquePtl cancelled, no dirty data");
    clear_qs();
    sf_tab[line(65)] = '{16'h0010, 1'b1, 4'd4};
    req(`MHN_OP_WRITE_UNIQUE_PTL, line(65), 20, 12'h164, 0);
    t0 = last_trk;
    idle(6);
    wdata(t0, 20, `MHN_DAT_WRITE_DATA_CANCEL, `MHN_ST_I, 0);
    wdata(t0, 20, `MHN_DAT_WRITE_DATA_CANCEL, `MHN_ST_I, 1);
    snoop_done(t0, 0, 0, 0);
    idle(6);
    check(mw_q.size() == 0, "no write without R's bytes or dirty data");
    k = rsp_find(`MHN_RSP_COMP, 12'h164);
    check(k >= 0 && rsp_q[k][`MHN_RSP_RESPERR] == `MHN_ERR_OK, "Comp OK");
    idle(3);
    check(entry_free(t0), "retired");

    // 22e. WriteUniquePtl write data timeout after the owner's dirty answer
    $display("test 22e: WriteUniquePtl write data timeout with dirty snoop data");
    clear_qs();
    sf_tab[line(66)] = '{16'h0010, 1'b1, 4'd4};
    req(`MHN_OP_WRITE_UNIQUE_PTL, line(66), 20, 12'h165, 0);
    t0 = last_trk;
    idle(6);
    snoop_done(t0, 1, 1, 0);
    idle(60);
    check(flt_find(`MHN_FC_WDATA_TIMEOUT) >= 0, "write data timeout logged");
    check(mw_q.size() == 1 && mw_q[0].trk == t0 && !mw_q[0].pz, "owner's dirty line posted");
    k = rsp_find(`MHN_RSP_COMP, 12'h165);
    check(k >= 0 && rsp_q[k][`MHN_RSP_RESPERR] == `MHN_ERR_NDERR, "Comp NDERR");
    idle(3);
    check(entry_free(t0), "retired");

    // 22f. WriteUniquePtl write data timeout while the dirty answer is still pending
    $display("test 22f: WriteUniquePtl write data timeout before dirty snoop data");
    clear_qs();
    sf_tab[line(67)] = '{16'h0010, 1'b1, 4'd4};
    req(`MHN_OP_WRITE_UNIQUE_PTL, line(67), 20, 12'h166, 0);
    t0 = last_trk;
    idle(60);
    check(flt_find(`MHN_FC_WDATA_TIMEOUT) >= 0, "write data timeout logged");
    check(mw_q.size() == 0 && rsp_find(`MHN_RSP_COMP, 12'h166) < 0, "waits for the snoop outcome");
    snoop_done(t0, 1, 1, 0);
    idle(6);
    check(mw_q.size() == 1 && mw_q[0].trk == t0, "owner's dirty line posted");
    k = rsp_find(`MHN_RSP_COMP, 12'h166);
    check(k >= 0 && rsp_q[k][`MHN_RSP_RESPERR] == `MHN_ERR_NDERR, "Comp NDERR");
    idle(3);
    check(entry_free(t0), "retired");

    // 22g. Requester quarantined before its data: the owner's dirty data is still posted
    $display("test 22g: WriteUniquePtl of a quarantined requester with dirty snoop data");
    clear_qs();
    sf_tab[line(68)] = '{16'h0010, 1'b1, 4'd4};
    req(`MHN_OP_WRITE_UNIQUE_PTL, line(68), 21, 12'h167, 0);
    t0 = last_trk;
    idle(6);
    er_quarantined[21] = 1'b1;
    idle(4);
    snoop_done(t0, 1, 1, 0);
    idle(6);
    check(mw_q.size() == 1 && mw_q[0].trk == t0, "owner's dirty line posted");
    k = rsp_find(`MHN_RSP_COMP, 12'h167);
    check(k >= 0 && rsp_q[k][`MHN_RSP_RESPERR] == `MHN_ERR_NDERR, "Comp NDERR");
    check(flt_find(`MHN_FC_WDATA_TIMEOUT) < 0, "no timeout record");
    idle(3);
    check(entry_free(t0), "retired");
    er_quarantined[21] = 1'b0;

    // 22h. WriteUniquePtl from a present caching node: only the other holders are snooped
    $display("test 22h: WriteUniquePtl does not snoop its requester");
    clear_qs();
    sf_tab[line(72)] = '{16'h0024, 1'b0, 4'd0};  // slots 2 and 5
    req(`MHN_OP_WRITE_UNIQUE_PTL, line(72), 2, 12'h168, 0);
    t0 = last_trk;
    idle(6);
    check(snp_q.size() == 1 && snp_q[0].op == `MHN_SNP_CLEAN_INVALID && snp_q[0].tg == 16'h0020,
          "SnpCleanInvalid to the other holder only");
    check(!sf_tab.exists(line(72)), "line removed from the filter");
    wdata(t0, 2, `MHN_DAT_NON_COPY_BACK_WR_DATA, `MHN_ST_I, 0);
    wdata(t0, 2, `MHN_DAT_NON_COPY_BACK_WR_DATA, `MHN_ST_I, 1);
    snoop_done(t0, 0, 0, 0);
    idle(6);
    check(mw_q.size() == 1 && rsp_find(`MHN_RSP_COMP, 12'h168) >= 0, "posted and completed");
    idle(3);
    check(entry_free(t0), "retired");

    // 22i. CleanShared whose owner answers with partial dirty data: the bytes are posted
    $display("test 22i: CleanShared with partial dirty snoop data");
    clear_qs();
    sf_tab[line(73)] = '{16'h0010, 1'b1, 4'd4};
    req(`MHN_OP_CLEAN_SHARED, line(73), 20, 12'h169, 0);
    t0 = last_trk;
    idle(6);
    check(snp_q.size() == 1 && snp_q[0].op == `MHN_SNP_CLEAN_SHARED, "SnpCleanShared to the owner");
    snoop_done(t0, 0, 1, 0);
    idle(6);
    check(mw_q.size() == 1 && mw_q[0].trk == t0 && !mw_q[0].pz, "partial dirty data posted");
    check(rsp_find(`MHN_RSP_COMP, 12'h169) >= 0, "Comp after posting");
    idle(3);
    check(entry_free(t0), "retired");

    // 22j. ReadShared whose owner answers with partial dirty data: posted, then memory merge
    $display("test 22j: ReadShared with partial dirty snoop data");
    clear_qs();
    mw_hold = 1;
    sf_tab[line(74)] = '{16'h0200, 1'b1, 4'd9};  // owner 9, untrusted
    req(`MHN_OP_READ_SHARED, line(74), 2, 12'h16a, 1);
    t0 = last_trk;
    idle(6);
    snoop_done(t0, 0, 1, 0);
    idle(6);
    check(mw_q.size() == 1 && mw_q[0].trk == t0, "partial dirty data posted");
    check(mr_q.size() == 0 && ds_q.size() == 0, "memory merge read waits for the B");
    mw_hold = 0;
    idle(8);
    check(mr_q.size() == 1 && mr_q[0].trk == t0, "memory read fills the rest of the line");
    data_out(t0);
    compack(t0, 2);
    idle(4);
    check(entry_free(t0), "retired");

    // 23. CleanSharedPersistSep: Comp after snoops, Persist after B
    $display("test 23: CleanSharedPersistSep");
    clear_qs();
    mw_hold = 1;
    sf_tab[line(23)] = '{16'h0040, 1'b1, 4'd6};
    req(`MHN_OP_CLEAN_SHARED_PERSIST_SEP, line(23), 21, 12'h171, 0, 0, -1, 8'h33);
    t0 = last_trk;
    idle(6);
    check(snp_q.size() == 1 && snp_q[0].op == `MHN_SNP_CLEAN_SHARED, "SnpCleanShared");
    snoop_done(t0, 1, 1, 0);
    idle(8);
    check(rsp_find(`MHN_RSP_COMP, 12'h171) >= 0, "Comp after snoops");
    check(mw_q.size() == 1 && mw_q[0].owes, "dirty data written, write owes the persist");
    check(rsp_find(`MHN_RSP_PERSIST, 12'h171) < 0, "Persist held until B");
    mw_hold = 0;
    idle(8);
    k = rsp_find(`MHN_RSP_PERSIST, 12'h171);
    check(k >= 0 && rsp_q[k][`MHN_RSP_GRP] == 8'h33, "Persist with its group after B");
    check(entry_free(t0), "retired");

    // 24. Evict removes the requester
    $display("test 24: Evict");
    clear_qs();
    sf_tab[line(24)] = '{16'h0006, 1'b1, 4'd2};
    req(`MHN_OP_EVICT, line(24), 2, 12'h181, 0);
    t0 = last_trk;
    idle(8);
    check(rsp_find(`MHN_RSP_COMP, 12'h181) >= 0, "Comp");
    check(sf_tab[line(24)].pres == 16'h0002 && !sf_tab[line(24)].ov, "requester and owner cleared");
    check(entry_free(t0), "retired");

    // 25. Owner lost on a snoop: line read, rewritten poisoned, then read for the requester
    $display("test 25: owner lost");
    clear_qs();
    sf_tab[line(25)] = '{16'h0800, 1'b1, 4'd11};
    req(`MHN_OP_READ_SHARED, line(25), 1, 12'h191, 1);
    t0 = last_trk;
    idle(6);
    @(negedge clk);
    se_done_valid = 1'b1;
    se_done_trk = 7'(t0);
    se_done_data = 0;
    se_done_dirty = 0;
    se_done_fwded = 0;
    se_done_owner_lost = 1;
    @(negedge clk);
    se_done_valid = 1'b0;
    se_done_owner_lost = 0;
    idle(20);
    check(mr_q.size() == 2 && !mr_q[0].ct && mr_q[1].ct, "poison read, then requester read");
    check(mw_q.size() == 1 && mw_q[0].pz, "line rewritten with poison");
    if (mr_q.size() == 2 && mw_q.size() == 1) begin
      check(mr_q[1].cyc > mw_q[0].cyc, "requester read after the poison write");
    end
    compack(t0, 1);
    idle(3);
    check(entry_free(t0), "retired");

    // 26. AtomicLoad over a dirty owner: SnpUnique to every holder, requester included
    $display("test 26: AtomicLoad with dirty snoop data");
    clear_qs();
    // The tracker claims an operand slot for every atomic past L4 and stops
    // at eight claims, so the ALU always has a slot for the one that waits.
    // The bench offers it at once, as the ALU with one claim does.
    at_slot_avail = 1'b1;
    sf_tab[line(26)] = '{16'h0024, 1'b1, 4'd5};
    req(`MHN_OP_ATOMIC_LOAD, line(26), 2, 12'h1a1, 0, 0, -1, 8'h0, 6'h28, 3'd3);
    t0 = last_trk;
    operand(t0, 2, 1);
    check(!took, "operand before DBIDResp refused");
    idle(6);
    check(
        snp_q.size() == 1 && snp_q[0].op == `MHN_SNP_UNIQUE && snp_q[0].tg == 16'h0024 &&
          !snp_q[0].fwd,
        "SnpUnique to owner and requester");
    check(!sf_tab.exists(line(26)), "line removed from the filter at L4");
    check(ata_q.size() == 1, "operand slot taken once");
    if (ata_q.size() == 1) begin
      check(
          ata_q[0].trk == t0 && ata_q[0].op == `MHN_OP_ATOMIC_LOAD && ata_q[0].off == 6'h28 &&
            ata_q[0].size == 3'd3,
          "slot request fields");
    end
    k = rsp_find(`MHN_RSP_DBID_RESP, 12'h1a1);
    check(k >= 0 && rsp_q[k][`MHN_RSP_DBID] == 12'(t0), "DBIDResp after the slot");
    operand(t0, 2, 0);
    check(!took, "operand with the wrong DataID refused");
    operand(t0, 2, 1);
    check(took, "operand beat to the ALU");
    idle(3);
    check(ds_q.size() == 0 && atx_q.size() == 0, "nothing before the old line is in");
    snoop_done(t0, 1, 1, 0);
    idle(12);
    check(mr_q.size() == 0, "no memory read with dirty snoop data");
    check(atc_q.size() == 1 && atc_q[0].trk == t0, "poison check of the target asked before the CompData");
    check(ds_q.size() == 1, "old line returned");
    if (ds_q.size() == 1) begin
      check(
          ds_q[0].trk == t0 && ds_q[0].beats == 2'b11 && ds_q[0].resp == `MHN_ST_I &&
            ds_q[0].tgt == nid_of(
          2) && ds_q[0].txn == 12'h1a1 && ds_q[0].err == `MHN_ERR_OK, "CompData I of the old line");
    end
    check(atx_q.size() == 1 && ds_done_cyc.exists(t0) && atx_q[0].cyc > ds_done_cyc[t0],
          "execution after the CompData left");
    check(mw_q.size() == 0, "nothing posted before the ALU is done");
    alu_done(t0, 0);
    idle(4);
    check(mw_q.size() == 1 && mw_q[0].trk == t0 && !mw_q[0].pz, "new line posted");
    check(rsp_find(`MHN_RSP_COMP, 12'h1a1) < 0, "no Comp for AtomicLoad");
    idle(3);
    check(entry_free(t0), "AtomicLoad retired");

    // 27. AtomicStore on a miss: memory read without cut-through, Comp after posting
    $display("test 27: AtomicStore from memory");
    clear_qs();
    req(`MHN_OP_ATOMIC_STORE, line(27), 20, 12'h1b1, 0, 0, -1, 8'h0, 6'h04, 3'd2);
    t0 = last_trk;
    idle(8);
    check(snp_q.size() == 0, "no snoop on a miss");
    check(mr_q.size() == 1 && mr_q[0].trk == t0 && !mr_q[0].ct, "memory read, no cut-through");
    check(rsp_find(`MHN_RSP_DBID_RESP, 12'h1b1) >= 0, "DBIDResp");
    idle(4);
    check(atx_q.size() == 0, "no execution before the operand");
    operand(t0, 20, 0, 32'h0000_00f0);
    check(took, "operand taken");
    idle(4);
    check(ds_q.size() == 0, "no CompData for AtomicStore");
    check(atx_q.size() == 1 && atx_q[0].trk == t0, "executed");
    check(rsp_find(`MHN_RSP_COMP, 12'h1b1) < 0, "Comp waits for the ALU");
    alu_done(t0, 0);
    idle(6);
    check(mw_q.size() == 1 && mw_q[0].trk == t0, "new line posted");
    k = rsp_find(`MHN_RSP_COMP, 12'h1b1);
    check(k >= 0 && rsp_q[k][`MHN_RSP_RESPERR] == `MHN_ERR_OK, "Comp OK");
    idle(3);
    check(entry_free(t0), "AtomicStore retired");

    // 28. AtomicStore on a poisoned target: not performed, DERR, nothing posted
    $display("test 28: AtomicStore not performed");
    clear_qs();
    req(`MHN_OP_ATOMIC_STORE, line(28), 20, 12'h1c1, 0, 0, -1, 8'h0, 6'h00, 3'd3);
    t0 = last_trk;
    idle(6);
    operand(t0, 20, 0);
    idle(4);
    check(atx_q.size() == 1, "executed");
    alu_done(t0, 1);
    idle(4);
    check(mw_q.size() == 0, "memory unchanged");
    k = rsp_find(`MHN_RSP_COMP, 12'h1c1);
    check(k >= 0 && rsp_q[k][`MHN_RSP_RESPERR] == `MHN_ERR_DERR, "Comp DERR");
    check(entry_free(t0), "retired");

    // 29. AtomicCompare with a poisoned operand chunk: CompData DERR, not posted
    $display("test 29: AtomicCompare with poisoned operand");
    clear_qs();
    req(`MHN_OP_ATOMIC_COMPARE, line(29), 20, 12'h1d1, 0, 0, -1, 8'h0, 6'h30, 3'd4);
    t0 = last_trk;
    idle(6);
    operand(t0, 20, 1, 32'hffff_0000, 4'b1000);
    check(took, "operand taken");
    idle(10);
    check(ds_q.size() == 1 && ds_q[0].err == `MHN_ERR_DERR && ds_q[0].resp == `MHN_ST_I,
          "CompData DERR");
    idle(2);
    check(atx_q.size() == 1, "executed to free the slot");
    alu_done(t0, 1);
    idle(4);
    check(mw_q.size() == 0, "nothing posted");
    check(entry_free(t0), "retired");

    // 30. AtomicSwap without operand: write data timeout, NDERR, dirty data still posted
    $display("test 30: AtomicSwap write data timeout");
    clear_qs();
    sf_tab[line(30)] = '{16'h0080, 1'b1, 4'd7};
    req(`MHN_OP_ATOMIC_SWAP, line(30), 20, 12'h1e1, 0, 0, -1, 8'h0, 6'h08, 3'd3);
    t0 = last_trk;
    idle(6);
    snoop_done(t0, 1, 1, 0);
    idle(60);
    check(flt_find(`MHN_FC_WDATA_TIMEOUT) >= 0, "write data timeout logged");
    check(ds_q.size() == 1 && ds_q[0].err == `MHN_ERR_NDERR, "CompData NDERR with the old line");
    check(atx_q.size() == 1, "executed to free the slot");
    alu_done(t0, 1);
    idle(4);
    check(mw_q.size() == 1 && mw_q[0].trk == t0, "dirty snoop data posted");
    idle(3);
    check(entry_free(t0), "retired");

    // 31. AtomicLoad whose memory read fails: not performed, DERR, nothing posted
    $display("test 31: AtomicLoad with a read error");
    clear_qs();
    mr_err = `MHN_ERR_DERR;
    req(`MHN_OP_ATOMIC_LOAD, line(31), 20, 12'h1f1, 0, 0, -1, 8'h0, 6'h00, 3'd0);
    t0 = last_trk;
    idle(6);
    mr_err = `MHN_ERR_OK;
    operand(t0, 20, 0, 32'h0000_0001);
    idle(12);
    check(ds_q.size() == 1 && ds_q[0].err == `MHN_ERR_DERR, "CompData DERR");
    check(atx_q.size() == 1, "executed to free the slot");
    alu_done(t0, 0);
    idle(4);
    check(mw_q.size() == 0, "nothing posted after a failed read");
    check(entry_free(t0), "retired");

    // 31b. AtomicLoad whose target chunk is poisoned in memory: the ALU's
    // check of the old line answers before the CompData, which carries DERR,
    // and the execution follows the CompData and is not performed.
    $display("test 31b: AtomicLoad with a poisoned target chunk");
    clear_qs();
    chk_poison = 1'b1;
    req(`MHN_OP_ATOMIC_LOAD, line(87), 20, 12'h1f2, 0, 0, -1, 8'h0, 6'h10, 3'd3);
    t0 = last_trk;
    idle(6);
    operand(t0, 20, 0, 32'h0000_0001);
    idle(14);
    chk_poison = 1'b0;
    check(atc_q.size() == 1 && atc_q[0].trk == t0, "poison check asked once");
    check(ds_q.size() == 1 && ds_q[0].err == `MHN_ERR_DERR, "CompData DERR for a poisoned target");
    check(ds_q.size() == 1 && atc_q.size() == 1 && ds_q[0].cyc > atc_q[0].cyc,
          "CompData after the check");
    check(atx_q.size() == 1 && ds_done_cyc.exists(t0) && atx_q[0].cyc > ds_done_cyc[t0],
          "execution after the CompData left");
    alu_done(t0, 1);
    idle(4);
    check(mw_q.size() == 0, "nothing posted");
    check(entry_free(t0), "retired");

    // 31c. AtomicCompare that does not match: CompData of the old line,
    // nothing posted, and the entry retires; with dirty snoop data the old
    // line is still posted.
    $display("test 31c: AtomicCompare without a match");
    clear_qs();
    req(`MHN_OP_ATOMIC_COMPARE, line(88), 20, 12'h1f3, 0, 0, -1, 8'h0, 6'h00, 3'd3);
    t0 = last_trk;
    idle(6);
    operand(t0, 20, 0, 32'h0000_0001);
    idle(14);
    check(ds_q.size() == 1 && ds_q[0].err == `MHN_ERR_OK, "CompData OK of the old line");
    check(atx_q.size() == 1, "executed");
    alu_done(t0, 0, 1);
    idle(4);
    check(mw_q.size() == 0, "nothing posted for a compare without a match");
    check(rsp_find(`MHN_RSP_COMP, 12'h1f3) < 0, "no Comp for AtomicCompare");
    idle(3);
    check(entry_free(t0), "retired without a write");

    clear_qs();
    sf_tab[line(89)] = '{16'h0080, 1'b1, 4'd7};
    req(`MHN_OP_ATOMIC_COMPARE, line(89), 20, 12'h1f4, 0, 0, -1, 8'h0, 6'h00, 3'd3);
    t0 = last_trk;
    idle(6);
    operand(t0, 20, 0, 32'h0000_0001);
    snoop_done(t0, 1, 1, 0);
    idle(14);
    check(ds_q.size() == 1, "CompData of the snooped line");
    alu_done(t0, 0, 1);
    idle(4);
    check(mw_q.size() == 1 && mw_q[0].trk == t0 && !mw_q[0].pz, "dirty old line posted unchanged");
    idle(3);
    check(entry_free(t0), "retired");

    // 32. Quarantined requester at L4: one Comp NDERR and nothing else
    $display("test 32: request of a quarantined node at L4");
    clear_qs();
    sf_tab[line(32)]  = '{16'h0300, 1'b0, 4'd0};
    er_quarantined[3] = 1'b1;
    req(`MHN_OP_READ_UNIQUE, line(32), 3, 12'h201, 1);
    t0 = last_trk;
    idle(8);
    k = rsp_find(`MHN_RSP_COMP, 12'h201);
    check(k >= 0 && rsp_q[k][`MHN_RSP_RESPERR] == `MHN_ERR_NDERR, "Comp NDERR");
    check(rsp_q.size() == 1 && snp_q.size() == 0 && mr_q.size() == 0 && ds_q.size() == 0,
          "no other message");
    check(sf_tab[line(32)].pres == 16'h0300, "filter unchanged");
    check(entry_free(t0) && flt_q.size() == 0, "retired without a fault");
    er_quarantined[3] = 1'b0;

    // 33. Quarantine ends the waits for CompAck and write data at once
    $display("test 33: quarantine ends waits");
    clear_qs();
    req(`MHN_OP_READ_SHARED, line(33), 4, 12'h211, 1);
    t0 = last_trk;
    req(`MHN_OP_WRITE_NO_SNP_FULL, line(34), 21, 12'h212, 0);
    t1 = last_trk;
    idle(8);
    check(!entry_free(t0) && !entry_free(t1), "both waiting");
    er_quarantined[4]  = 1'b1;
    er_quarantined[21] = 1'b1;
    idle(6);
    check(entry_free(t0), "CompAck wait ended");
    k = rsp_find(`MHN_RSP_COMP, 12'h212);
    check(k >= 0 && rsp_q[k][`MHN_RSP_RESPERR] == `MHN_ERR_NDERR, "write completes with NDERR");
    check(mw_q.size() == 0, "nothing written");
    check(entry_free(t1), "write retired");
    check(flt_q.size() == 0, "no timeout record");
    er_quarantined[4]  = 1'b0;
    er_quarantined[21] = 1'b0;

    // 34. Owner quarantined during its WriteBack: line posted poisoned, OWNER_LOST
    $display("test 34: quarantined copy-back owner");
    clear_qs();
    sf_tab[line(35)] = '{16'h0040, 1'b1, 4'd6};
    req(`MHN_OP_WRITE_BACK_FULL, line(35), 6, 12'h221, 0);
    t0 = last_trk;
    idle(8);
    er_quarantined[6] = 1'b1;
    idle(16);
    check(mr_q.size() == 1 && !mr_q[0].ct, "line read for the poisoned write");
    check(mw_q.size() == 1 && mw_q[0].pz, "line written with every poison bit");
    k = flt_find(`MHN_FC_OWNER_LOST);
    check(k >= 0 && flt_q[k][`MHN_FLT_NID] == nid_of(6), "OWNER_LOST names the owner");
    check(flt_find(`MHN_FC_WDATA_TIMEOUT) < 0, "no timeout record");
    check(entry_free(t0), "retired");
    er_quarantined[6] = 1'b0;

    // 35. Quarantined owner found at L4: poisoned write first, then the read
    $display("test 35: quarantined owner at L4");
    clear_qs();
    mw_hold = 1;
    sf_tab[line(36)] = '{16'h0a00, 1'b1, 4'd11};  // owner 11 quarantined, sharer 9
    er_quarantined[11] = 1'b1;
    req(`MHN_OP_READ_UNIQUE, line(36), 1, 12'h231, 1);
    t0 = last_trk;
    idle(6);
    check(snp_q.size() == 1 && snp_q[0].tg == 16'h0200 && snp_q[0].op == `MHN_SNP_UNIQUE,
          "only the live sharer is snooped");
    check(sf_tab[line(36)].pres == 16'h0002 && sf_tab[line(36)].own == 4'd1,
          "owner replaced by the requester");
    snoop_done(t0, 0, 0, 0);
    idle(10);
    check(mr_q.size() == 1 && !mr_q[0].ct, "poison read only");
    check(mw_q.size() == 1 && mw_q[0].pz, "poisoned write of the line");
    k = flt_find(`MHN_FC_OWNER_LOST);
    check(k >= 0 && flt_q[k][`MHN_FLT_NID] == nid_of(11), "OWNER_LOST names the owner");
    mw_hold = 0;
    idle(10);
    check(mr_q.size() == 2 && mr_q[1].ct && mr_q[1].resp == `MHN_ST_UC,
          "requester reads the poisoned line after its B");
    compack(t0, 1);
    idle(3);
    check(entry_free(t0), "retired");
    er_quarantined[11] = 1'b0;

    // 36. Release sweep line: poisoned write, and a read of the line waits for its B
    $display("test 36: release sweep poison entry");
    clear_qs();
    mw_hold = 1;
    @(negedge clk);
    sf_rel_busy = 1'b1;
    @(negedge clk);
    check(trk_pz_batch_room && trk_grant_room, "idle tracker has room for a swept set");
    sf_pz_valid = 1'b1;
    sf_pz_addr  = line(37);
    @(posedge clk);
    while (!trk_pz_ready) @(posedge clk);
    @(negedge clk);
    sf_pz_valid = 1'b0;
    check(!trk_pz_batch_room, "no next set while a poisoned write of the sweep is open");
    req(`MHN_OP_READ_NO_SNP, line(37), 20, 12'h241, 0);
    t1 = last_trk;
    idle(10);
    check(mw_q.size() == 1 && mw_q[0].pz && mr_q.size() == 1 && !mr_q[0].ct,
          "sweep line read and written poisoned");
    check(mr_q.size() == 1, "read of the line held");
    check(!trk_pz_batch_room, "next set still waits for the poisoned B");
    mw_hold = 0;
    idle(10);
    check(mr_q.size() == 2 && mr_q[1].trk == t1 && mr_q[1].ct, "read after the poisoned B");
    check(entry_free(t1) && u_tracker.valid_reg == '0, "sweep entry and read retired");
    check(trk_pz_batch_room, "next set may be read once the sweep holds no entry");
    sf_rel_busy = 1'b0;

        // 38. Two faults of one entry while refused CompAcks arrive every cycle:
    // a pulled WriteUniqueFullStash whose requester sends no data and whose
    // stashee sends no CompAck
    $display("test 38: every fault class of an entry is logged");
    clear_qs();
    ack_flood = 1'b1;
    req(`MHN_OP_WRITE_UNIQUE_FULL_STASH, line(38), 20, 12'h381, 0, 0, 4);
    t0 = last_trk;
    idle(8);
    check(snp_q.size() == 1 && snp_q[0].op == `MHN_SNP_MAKE_INVALID && snp_q[0].tg == 16'h0010,
          "invalidating job carries the offer to the stashee");
    snoop_done(t0, 0, 0, 0, 1, 12'h3a8);
    idle(140);
    check(ds_q.size() == 1 && ds_q[0].tgt == nid_of(4) && ds_q[0].txn == 12'h3a8,
          "pulled line sent to the stashee");
    check(flt_find(`MHN_FC_WDATA_TIMEOUT) >= 0 && flt_find(`MHN_FC_PULL_TIMEOUT) >= 0,
          "entry faults are logged while refused CompAcks arrive every cycle");
    check(flt_find(`MHN_FC_UNEXP_RSP) >= 0, "the refused CompAcks are logged too");
    ack_flood = 1'b0;
    idle(10);
    k = flt_find(`MHN_FC_WDATA_TIMEOUT);
    check(k >= 0 && flt_q[k][`MHN_FLT_NID] == nid_of(20) && flt_q[k][`MHN_FLT_TRK] == t0,
          "write data timeout logged against the requester");
    k = flt_find(`MHN_FC_PULL_TIMEOUT);
    check(k >= 0 && flt_q[k][`MHN_FLT_NID] == nid_of(4) && flt_q[k][`MHN_FLT_TRK] == t0,
          "pull timeout logged against the stashee");
    idle(10);
    check(entry_free(t0), "pulled write retired after both records");

        // 39. The stashee's CompAck wait starts when the pulled line has left,
    // even while R's Comp waits for an RSP credit
    $display("test 39: pull timeout counted from the data send");
    clear_qs();
    req(`MHN_OP_WRITE_UNIQUE_FULL_STASH, line(39), 20, 12'h391, 0, 0, 4);
    t0 = last_trk;
    idle(8);
    check(rsp_find(`MHN_RSP_DBID_RESP, 12'h391) >= 0, "DBIDResp");
    wdata(t0, 20, `MHN_DAT_NON_COPY_BACK_WR_DATA, `MHN_ST_I, 0, 32'hffff_ffff);
    wdata(t0, 20, `MHN_DAT_NON_COPY_BACK_WR_DATA, `MHN_ST_I, 1, 32'hffff_ffff);
    hold_rsp_credits();
    snoop_done(t0, 0, 0, 0, 1, 12'h3b9);
    idle(12);
    check(ds_q.size() == 1 && ds_q[0].tgt == nid_of(4) && ds_q[0].txn == 12'h3b9,
          "whole line sent to the stashee");
    idle(55);
    check(rsp_find(`MHN_RSP_COMP, 12'h391) < 0, "R's Comp still waits for a credit");
    k = flt_find(`MHN_FC_PULL_TIMEOUT);
    check(k >= 0 && flt_q[k][`MHN_FLT_NID] == nid_of(4),
          "pull timeout counted from the last beat sent");
    rsp_hold = 1'b0;
    idle(40);
    check(rsp_find(`MHN_RSP_COMP, 12'h391) >= 0, "Comp after the credits return");
    check(entry_free(t0), "pulled write retired");

        // 40. An ingress PCrdGrant is reported in the cycle it is on m_rsp
    $display("test 40: ingress RSP flit on the port");
    clear_qs();
    ing_sent_count = 0;
    ing_taken = 0;
    ing_sent_bad = 0;
    @(negedge clk);
    ing_rsp_flit = '0;
    ing_rsp_flit[`MHN_RSP_OPCODE] = `MHN_RSP_PCRD_GRANT;
    ing_rsp_flit[`MHN_RSP_TGT] = nid_of(11);
    ing_rsp_flit[`MHN_RSP_SRC] = HOME;
    ing_rsp_valid = 1'b1;
    forever begin
      @(posedge clk);
      if (trk_ing_rsp_ready) break;
    end
    @(negedge clk);
    ing_rsp_valid = 1'b0;
    idle(4);
    check(ing_taken == 1 && ing_sent_count == 1 && ing_sent_bad == 0,
          "trk_ing_rsp_sent pulses once, with the PCrdGrant valid at m_rsp");
    k = rsp_find(`MHN_RSP_PCRD_GRANT, 12'h000);
    check(k >= 0 && rsp_q[k][`MHN_RSP_TGT] == nid_of(11), "PCrdGrant on the port");

        // 41. CompAcks from an unknown node and from a quarantined node
    $display("test 41: CompAck from an unknown or quarantined source");
    clear_qs();
    req(`MHN_OP_READ_SHARED, line(41), 3, 12'h411, 1);
    t0 = last_trk;
    idle(8);
    compack_from(t0, 11'h3f5);
    idle(3);
    k = flt_find(`MHN_FC_UNKNOWN_SRC);
    check(k >= 0 && flt_q[k][`MHN_FLT_NID] == 11'h3f5 && flt_q[k][`MHN_FLT_TXN] == 12'(t0),
          "CompAck from a node of no slot logged as UNKNOWN_SRC");
    check(flt_find(`MHN_FC_UNEXP_RSP) < 0, "and not as UNEXP_RSP");
    er_quarantined[9] = 1'b1;
    compack(t0, 9);
    idle(3);
    er_quarantined[9] = 1'b0;
    k = flt_find(`MHN_FC_QUARANTINED);
    check(k >= 0 && flt_q[k][`MHN_FLT_NID] == nid_of(9), "CompAck from a quarantined node logged");
    check(!entry_free(t0), "neither CompAck taken");
    compack(t0, 3);
    idle(4);
    check(entry_free(t0), "requester's CompAck taken");

        // 42. A CompAck on the acknowledgement lane is taken in the cycle it is shown
    $display("test 42: CompAck from the acknowledgement lane");
    clear_qs();
    req(`MHN_OP_READ_SHARED, line(42), 2, 12'h421, 1);
    t0 = last_trk;
    idle(8);
    check(mr_q.size() == 1 && mr_q[0].trk == t0, "read issued");
    ack_took = 1'b0;
    compack(t0, 2);
    check(ack_took, "trk_rin_take in the cycle of ack_rin_valid");
    idle(3);
    check(entry_free(t0), "entry released on the lane's CompAck");

        // 43. WriteEvictFull: UC data is written only from the owner at L4
    $display("test 43: WriteEvictFull from a writer that is not the owner");
    clear_qs();
    sf_tab[line(43)] = '{16'h0008, 1'b0, 4'd0};
    req(`MHN_OP_WRITE_EVICT_FULL, line(43), 3, 12'h431, 0);
    t0 = last_trk;
    idle(8);
    check(rsp_find(`MHN_RSP_COMP_DBID_RESP, 12'h431) >= 0, "CompDBIDResp");
    wdata(t0, 3, `MHN_DAT_COPY_BACK_WR_DATA, `MHN_ST_UC, 0, 32'hffff_ffff);
    wdata(t0, 3, `MHN_DAT_COPY_BACK_WR_DATA, `MHN_ST_UC, 1, 32'hffff_ffff);
    idle(8);
    check(mw_q.size() == 0, "UC data of a non-owner not written");
    k = flt_find(`MHN_FC_DIRTY_CLAIM);
    check(k >= 0 && flt_q[k][`MHN_FLT_NID] == nid_of(3) && flt_q[k][`MHN_FLT_TRK] == t0,
          "DIRTY_CLAIM against the writer");
    check(entry_free(t0), "dropped WriteEvictFull retired");
    clear_qs();
    sf_tab[line(44)] = '{16'h0008, 1'b1, 4'd3};
    req(`MHN_OP_WRITE_EVICT_FULL, line(44), 3, 12'h441, 0);
    t0 = last_trk;
    idle(8);
    wdata(t0, 3, `MHN_DAT_COPY_BACK_WR_DATA, `MHN_ST_UC, 0, 32'hffff_ffff);
    wdata(t0, 3, `MHN_DAT_COPY_BACK_WR_DATA, `MHN_ST_UC, 1, 32'hffff_ffff);
    idle(8);
    check(mw_q.size() == 1 && mw_q[0].trk == t0, "UC data of the owner written");
    check(flt_find(`MHN_FC_DIRTY_CLAIM) < 0, "no fault for the owner");

    // 45. Flits shown in the first cycle the quarantine view holds their
    // node. That cycle follows the expiry cycle, so the write beat, the
    // cancel, the atomic's operand and the CompAck are refused, and the
    // quarantine ends the wait: the write is cancelled with NDERR, the
    // owner's copy-back is taken as Resp I and posted poisoned, the atomic
    // gets NDERR, the CompAck counts as received. A beat shown a cycle
    // earlier, in the expiry cycle, is taken.
    $display("test 45: flits shown as their node's quarantine begins");
    clear_qs();
    req(`MHN_OP_WRITE_NO_SNP_FULL, line(45), 20, 12'h451, 0);
    t0 = last_trk;
    idle(8);
    check(rsp_find(`MHN_RSP_DBID_RESP, 12'h451) >= 0, "45a DBIDResp");
    wdata(t0, 20, `MHN_DAT_NON_COPY_BACK_WR_DATA, `MHN_ST_I, 1, 32'hffff_ffff);
    check(took, "45a first beat taken before the quarantine");
    wdata_quarantined(t0, 20, `MHN_DAT_NON_COPY_BACK_WR_DATA, `MHN_ST_I, 0, 32'hffff_ffff);
    check(!took && quar_with_beat, "45a last beat refused as the quarantine ends the wait");
    idle(8);
    check(mw_q.size() == 0, "45a nothing written");
    k = rsp_find(`MHN_RSP_COMP, 12'h451);
    check(k >= 0 && rsp_q[k][`MHN_RSP_RESPERR] == `MHN_ERR_NDERR, "45a Comp NDERR");
    check(flt_q.size() == 0, "45a no timeout record");
    idle(3);
    check(entry_free(t0), "45a retired");
    er_quarantined[20] = 1'b0;

    clear_qs();
    sf_tab[line(46)] = '{16'h0040, 1'b1, 4'd6};
    req(`MHN_OP_WRITE_BACK_FULL, line(46), 6, 12'h452, 0);
    t0 = last_trk;
    idle(8);
    check(rsp_find(`MHN_RSP_COMP_DBID_RESP, 12'h452) >= 0, "45b CompDBIDResp");
    wdata(t0, 6, `MHN_DAT_COPY_BACK_WR_DATA, `MHN_ST_UC_PD, 1, 32'hffff_ffff);
    wdata_quarantined(t0, 6, `MHN_DAT_COPY_BACK_WR_DATA, `MHN_ST_UC_PD, 0, 32'hffff_ffff);
    check(!took && quar_with_beat, "45b last copy-back beat refused as the quarantine ends the wait");
    idle(16);
    check(mw_q.size() == 1 && mw_q[0].trk == t0 && mw_q[0].pz, "45b line written once, with every poison bit");
    k = flt_find(`MHN_FC_OWNER_LOST);
    check(k >= 0 && flt_q[k][`MHN_FLT_NID] == nid_of(6), "45b OWNER_LOST names the owner");
    idle(3);
    check(entry_free(t0), "45b retired");
    er_quarantined[6] = 1'b0;

    clear_qs();
    req(`MHN_OP_WRITE_NO_SNP_PTL, line(47), 21, 12'h453, 0);
    t0 = last_trk;
    idle(8);
    wdata(t0, 21, `MHN_DAT_WRITE_DATA_CANCEL, `MHN_ST_I, 0);
    wdata_quarantined(t0, 21, `MHN_DAT_WRITE_DATA_CANCEL, `MHN_ST_I, 1);
    check(!took && quar_with_beat, "45c last WriteDataCancel beat refused as the quarantine ends the wait");
    idle(8);
    check(mw_q.size() == 0, "45c nothing written");
    k = rsp_find(`MHN_RSP_COMP, 12'h453);
    check(k >= 0 && rsp_q[k][`MHN_RSP_RESPERR] == `MHN_ERR_NDERR, "45c Comp NDERR");
    idle(3);
    check(entry_free(t0), "45c retired");
    er_quarantined[21] = 1'b0;

    // atomic operand
    clear_qs();
    at_slot_avail = 1'b1;
    req(`MHN_OP_ATOMIC_LOAD, line(49), 21, 12'h455, 0, 0, -1, 8'h0, 6'h10, 3'd3);
    t0 = last_trk;
    idle(6);
    wait_dbid(12'h455, 8);
    check(rsp_find(`MHN_RSP_DBID_RESP, 12'h455) >= 0, "45d DBIDResp");
    wdata_quarantined(t0, 21, `MHN_DAT_NON_COPY_BACK_WR_DATA, `MHN_ST_I, 0, 32'h0000_00ff);
    check(!took && quar_with_beat, "45d operand refused as the quarantine ends the wait");
    idle(30);
    check(ds_q.size() == 1 && ds_q[0].trk == t0 && ds_q[0].err == `MHN_ERR_NDERR,
          "45d CompData NDERR with the old line");
    if (atx_q.size() == 1) alu_done(t0, 0);
    idle(8);
    check(mw_q.size() == 0, "45d operation not performed");
    idle(6);
    check(entry_free(t0), "45d retired");
    at_slot_avail = 1'b0;
    er_quarantined[21] = 1'b0;

    // last beat shown in the expiry cycle, a cycle before the view
    clear_qs();
    sf_tab[line(50)] = '{16'h0040, 1'b1, 4'd6};
    req(`MHN_OP_WRITE_BACK_FULL, line(50), 6, 12'h456, 0);
    t0 = last_trk;
    idle(8);
    wdata(t0, 6, `MHN_DAT_COPY_BACK_WR_DATA, `MHN_ST_UC_PD, 0, 32'hffff_ffff);
    wdata(t0, 6, `MHN_DAT_COPY_BACK_WR_DATA, `MHN_ST_UC_PD, 1, 32'hffff_ffff);
    check(took, "45e last beat taken in the expiry cycle");
    er_quarantined[6] = 1'b1;
    idle(16);
    check(mw_q.size() == 1 && mw_q[0].trk == t0 && !mw_q[0].pz, "45e R's line written once, unpoisoned");
    check(flt_find(`MHN_FC_OWNER_LOST) < 0, "45e no OWNER_LOST");
    idle(3);
    check(entry_free(t0), "45e retired");
    er_quarantined[6] = 1'b0;

    // first beat taken in the expiry cycle, the last refused later
    clear_qs();
    sf_tab[line(51)] = '{16'h0040, 1'b1, 4'd6};
    req(`MHN_OP_WRITE_BACK_FULL, line(51), 6, 12'h457, 0);
    t0 = last_trk;
    idle(8);
    wdata(t0, 6, `MHN_DAT_COPY_BACK_WR_DATA, `MHN_ST_UC_PD, 0, 32'hffff_ffff);
    check(took, "45f first beat taken in the expiry cycle");
    er_quarantined[6] = 1'b1;
    wdata(t0, 6, `MHN_DAT_COPY_BACK_WR_DATA, `MHN_ST_UC_PD, 1, 32'hffff_ffff);
    check(!took, "45f last beat refused");
    idle(16);
    check(mw_q.size() == 1 && mw_q[0].trk == t0 && mw_q[0].pz, "45f line posted with every poison bit");
    k = flt_find(`MHN_FC_OWNER_LOST);
    check(k >= 0 && flt_q[k][`MHN_FLT_NID] == nid_of(6), "45f OWNER_LOST names the owner");
    idle(3);
    check(entry_free(t0), "45f retired");
    er_quarantined[6] = 1'b0;

    clear_qs();
    req(`MHN_OP_READ_SHARED, line(52), 4, 12'h458, 1);
    t0 = last_trk;
    idle(6);
    data_out(t0);
    compack_quarantined(t0, 4);
    check(!ack_took && quar_with_beat, "45g CompAck in the quarantine cycle refused");
    idle(6);
    check(entry_free(t0), "45g CompAck wait ended as received");
    k = flt_find(`MHN_FC_QUARANTINED);
    check(k >= 0 && flt_q[k][`MHN_FLT_NID] == nid_of(4), "45g CompAck logged as QUARANTINED");
    check(flt_find(`MHN_FC_COMPACK_TIMEOUT) < 0, "45g no CompAck timeout");
    er_quarantined[4] = 1'b0;

    clear_qs();
    req(`MHN_OP_STASH_ONCE_SEP_SHARED, line(53), 20, 12'h459, 0, 0, 4, 8'h45);
    t0 = last_trk;
    idle(8);
    snoop_done(t0, 0, 0, 0, 1, 12'h3c9);
    idle(8);
    check(mr_q.size() == 1 && mr_q[0].tgt == nid_of(4) && mr_q[0].ct, "45h CompData to the stashee");
    data_out(t0);
    compack_quarantined(t0, 4);
    check(!ack_took && quar_with_beat, "45h stashee's CompAck in the quarantine cycle refused");
    idle(6);
    check(rsp_find(`MHN_RSP_STASH_DONE, 12'h459) >= 0, "45h StashDone sent");
    check(flt_find(`MHN_FC_PULL_TIMEOUT) < 0, "45h no pull timeout");
    check(entry_free(t0), "45h pull wait ended as received");
    er_quarantined[4] = 1'b0;

    // 37. Random traffic on four lines with self-driving requester models
    $display("test 37: random traffic");
    clear_qs();
    rand_run();

    idle(5);
    if (n_fail == 0) $display("PASS");
    else $display("FAIL");
    $display("%0d passed, %0d failed", n_pass, n_fail);
    $finish;
  end

  // WATCHDOG
  initial begin
    repeat (20000) @(posedge clk);
    $display("FAIL: watchdog");
    $display("%0d passed, %0d failed", n_pass, n_fail + 1);
    $finish;
  end

endmodule
