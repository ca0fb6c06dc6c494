// Tracker outputs: snoop jobs, memory reads and writes, data sends, RSP flits and the atomics ALU.

`include "mhn_defs.vh"
`include "mhn_tracker_record.vh"

module mhn_tracker_out (
    input  wire                                clk,
    input  wire                                rst_n,
    input  wire [              `MHN_NID_W-1:0] home_nid,
    // L4 decision
    input  wire                                l4_go,
    input  wire [              `MHN_TRK_W-1:0] l4_trk_reg,
    input  wire                                l4_owner_quarantined,
    input  wire                                stash_path,
    input  wire                                l4_read_blocked_reg,
    input  wire                                sf_res_hit,
    input  wire [            `MHN_CSLOT_N-1:0] sf_res_presence,
    input  wire                                sf_res_owner_valid,
    input  wire [            `MHN_CSLOT_W-1:0] sf_res_owner,
    input  wire                                pe_snp_valid,
    input  wire [           `MHN_SNP_OP_W-1:0] pe_snp_opcode,
    input  wire [            `MHN_CSLOT_N-1:0] pe_snp_targets,
    input  wire                                pe_snp_fwd,
    input  wire                                st_snp_valid,
    input  wire                                pe_stash,
    input  wire [            `MHN_CSLOT_W-1:0] pe_stash_slot,
    input  wire [           `MHN_SNP_OP_W-1:0] st_snp_opcode,
    input  wire [            `MHN_CSLOT_N-1:0] st_snp_targets,
    input  wire                                pe_l4_valid,
    input  wire                                pe_l4_rd,
    input  wire                                pe_l4_pz,
    input  wire [               `MHN_ST_W-1:0] pe_l4_grant,
    // snoop jobs
    output wire                                trk_snp_valid,
    output wire [              `MHN_TRK_W-1:0] trk_snp_trk,
    output wire [           `MHN_SNP_OP_W-1:0] trk_snp_opcode,
    output wire [            `MHN_CSLOT_N-1:0] trk_snp_targets,
    output wire [             `MHN_LINE_W-1:0] trk_snp_addr,
    output wire                                trk_snp_fwd,
    output wire [              `MHN_NID_W-1:0] trk_snp_fwd_nid,
    output wire [              `MHN_TXN_W-1:0] trk_snp_fwd_txn,
    output wire                                trk_snp_ret_to_src,
    output wire                                trk_snp_dngtsd,
    output wire                                trk_snp_dndp,
    output wire [             `MHN_LPID_W-1:0] trk_snp_lpid,
    output wire                                trk_snp_lpid_valid,
    output wire [            `MHN_CSLOT_N-1:0] trk_snp_presence,
    output wire                                trk_snp_owner_valid,
    output wire [            `MHN_CSLOT_W-1:0] trk_snp_owner,
    output wire                                trk_snp_stash,
    output wire [            `MHN_CSLOT_W-1:0] trk_snp_stash_slot,
    output wire [           `MHN_SNP_OP_W-1:0] trk_snp_stash_opcode,
    output wire [           `MHN_REQ_OP_W-1:0] trk_snp_req_opcode,
    output wire [              `MHN_TXN_W-1:0] trk_snp_req_txn,
    // data sends
    output wire                                trk_ds_valid,
    output wire [              `MHN_TRK_W-1:0] trk_ds_trk,
    output wire [              `MHN_TRK_W-1:0] trk_ds_line,
    output wire [                         1:0] trk_ds_beats,
    output wire [              `MHN_NID_W-1:0] trk_ds_tgt,
    output wire [              `MHN_TXN_W-1:0] trk_ds_txn,
    output wire [           `MHN_DAT_OP_W-1:0] trk_ds_opcode,
    output wire [               `MHN_ST_W-1:0] trk_ds_resp,
    output wire [                         3:0] trk_ds_resp_err,
    // memory interface
    output wire                                trk_mr_valid,
    output wire [              `MHN_TRK_W-1:0] trk_mr_trk,
    output wire [             `MHN_LINE_W-1:0] trk_mr_addr,
    output wire                                trk_mr_ct,
    output wire [              `MHN_NID_W-1:0] trk_mr_tgt,
    output wire [              `MHN_TXN_W-1:0] trk_mr_txn,
    output wire [               `MHN_ST_W-1:0] trk_mr_resp,
    output wire [           `MHN_REQ_OP_W-1:0] trk_mr_opcode,
    output wire [              `MHN_TXN_W-1:0] trk_mr_req_txn,
    output wire                                trk_mw_valid,
    output wire [              `MHN_TRK_W-1:0] trk_mw_trk,
    output wire [             `MHN_LINE_W-1:0] trk_mw_addr,
    output wire                                trk_mw_poison_all,
    output wire                                trk_mw_owes_resp,
    // line copies from posted lines
    output wire                                trk_cp_valid,
    output wire [              `MHN_TRK_W-1:0] trk_cp_src,
    output wire [              `MHN_TRK_W-1:0] trk_cp_dst,
    output wire [              `MHN_TRK_N-1:0] trk_cp_stale_lines,
    input  wire                                db_cp_ready,
    // atomics
    input  wire                                at_slot_avail,
    output wire                                trk_at_alloc_valid,
    output wire [              `MHN_TRK_W-1:0] trk_at_alloc_trk,
    output wire [           `MHN_REQ_OP_W-1:0] trk_at_opcode,
    output wire [                         5:0] trk_at_offset,
    output wire [                         2:0] trk_at_size,
    output wire                                trk_at_exec_valid,
    output wire [              `MHN_TRK_W-1:0] trk_at_exec_trk,
    output wire                                trk_at_exec_skip,
    output wire                                trk_at_check_valid,
    output wire [              `MHN_TRK_W-1:0] trk_at_check_trk,
    // RSP out
    input  wire                                ing_rsp_valid,
    input  wire [              `MHN_RSP_W-1:0] ing_rsp_flit,
    output wire                                trk_ing_rsp_ready,
    output wire                                trk_ing_rsp_sent,
    output wire                                m_rsp_flitv,
    output wire [              `MHN_RSP_W-1:0] m_rsp_flit,
    input  wire                                m_rsp_lcrdv,
    // posted-write check
    output wire [              `MHN_TRK_W-1:0] check_pick_index,
    output wire [             `MHN_LINE_W-1:0] check_addr,
    input  wire [              `MHN_TRK_N-1:0] check_match,
    input  wire [              `MHN_TRK_N-1:0] write_in_flight,
    input  wire [              `MHN_TRK_N-1:0] read_blocker,
    input  wire                                sweep_alloc,
    input  wire [             `MHN_LINE_W-1:0] sf_pz_addr,
    input  wire [              `MHN_TRK_N-1:0] writes_settled,
    input  wire                                mi_mw_done_valid,
    input  wire [              `MHN_TRK_W-1:0] mi_mw_done_trk,
    input  wire [              `MHN_TRK_N-1:0] mi_mw_rewrite,
    input  wire                                mi_mw_error_valid,
    input  wire [              `MHN_TRK_W-1:0] mi_mw_error_trk,
    input  wire                                write_error_valid_reg,
    input  wire [              `MHN_TRK_N-1:0] write_error_match,
    // forwarding from posted lines
    input  wire [              `MHN_TRK_N-1:0] newest_post_reg,
    input  wire [              `MHN_TRK_N-1:0] line_whole,
    input  wire [              `MHN_TRK_N-1:0] forward_blocked_reg,
    input  wire [              `MHN_TRK_N-1:0] pulled_write_reg,
    input  wire [              `MHN_TRK_N-1:0] pull_filled_reg,
    input  wire [              `MHN_TRK_N-1:0] send_other_line_reg,
    input  wire [   `MHN_TRK_N*`MHN_TRK_W-1:0] send_line_index_flat,
    // entry state
    input  wire [              `MHN_TRK_N-1:0] valid_reg,
    input  wire [              `MHN_TRK_N-1:0] victim_owner_valid_reg,
    input  wire [              `MHN_TRK_N-1:0] stash_lpid_valid_reg,
    input  wire [              `MHN_TRK_N-1:0] is_atomic_reg,
    input  wire [              `MHN_TRK_N-1:0] write_unique_full_reg,
    input  wire [              `MHN_TRK_N-1:0] full_stash_reg,
    // record reads at l4_trk_reg, trk_snp_trk, check_pick_index, trk_mw_trk, trk_ds_trk,
    // response_index and trk_at_alloc_trk
    /* verilator lint_off UNUSEDSIGNAL */  // each port word is read only in the fields used here
    input  wire [               `MHN_TR_W-1:0] l4_record,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [             `MHN_LINE_W-1:0] snoop_record_addr,
    input  wire [           `MHN_REQ_OP_W-1:0] snoop_record_opcode,
    input  wire [              `MHN_TXN_W-1:0] snoop_record_txn,
    input  wire [             `MHN_LINE_W-1:0] check_record_addr,
    input  wire [              `MHN_NID_W-1:0] check_record_target_nid,
    input  wire [              `MHN_TXN_W-1:0] check_record_target_txn,
    input  wire [           `MHN_REQ_OP_W-1:0] check_record_opcode,
    input  wire [              `MHN_TXN_W-1:0] check_record_txn,
    input  wire [             `MHN_LINE_W-1:0] memory_write_record_addr,
    input  wire [              `MHN_NID_W-1:0] data_send_record_target_nid,
    input  wire [              `MHN_TXN_W-1:0] data_send_record_target_txn,
    input  wire [              `MHN_NID_W-1:0] response_record_nid,
    input  wire [              `MHN_TXN_W-1:0] response_record_txn,
    input  wire [              `MHN_NID_W-1:0] response_record_target_nid,
    input  wire [              `MHN_TXN_W-1:0] response_record_target_txn,
    input  wire [              `MHN_GRP_W-1:0] response_record_stash_group,
    input  wire [           `MHN_REQ_OP_W-1:0] atomic_record_opcode,
    input  wire [                         5:0] atomic_record_offset,
    input  wire [                         2:0] atomic_record_size,
    input  wire [ `MHN_TRK_N*`MHN_CSLOT_N-1:0] victim_presence_flat,
    input  wire [ `MHN_TRK_N*`MHN_CSLOT_W-1:0] victim_owner_flat,
    input  wire [              `MHN_TRK_N-1:0] snoop_outstanding_reg,
    input  wire [              `MHN_TRK_N-1:0] back_invalidation_queued_reg,
    input  wire [              `MHN_TRK_N-1:0] line_clear_queued_reg,
    input  wire [              `MHN_TRK_N-1:0] write_data_expected_reg,
    input  wire [              `MHN_TRK_N-1:0] memory_read_queued_reg,
    input  wire [              `MHN_TRK_N-1:0] poison_write_queued_reg,
    input  wire [              `MHN_TRK_N-1:0] memory_read_outstanding_reg,
    input  wire [              `MHN_TRK_N-1:0] memory_read_for_poison_reg,
    input  wire [              `MHN_TRK_N-1:0] data_send_queued_reg,
    input  wire [            `MHN_TRK_N*2-1:0] data_send_beats_flat,
    input  wire [              `MHN_TRK_N-1:0] data_send_outstanding_reg,
    input  wire [              `MHN_TRK_N-1:0] memory_write_queued_reg,
    input  wire [              `MHN_TRK_N-1:0] memory_write_poisoned_reg,
    input  wire [              `MHN_TRK_N-1:0] memory_write_outstanding_reg,
    input  wire [              `MHN_TRK_N-1:0] memory_write_held_reg,
    input  wire [    `MHN_TRK_N*`MHN_ST_W-1:0] granted_state_flat,
    input  wire [            `MHN_TRK_N*2-1:0] response_error_flat,
    input  wire [            `MHN_TRK_N*4-1:0] beat_error_limit_flat,
    input  wire [              `MHN_TRK_N-1:0] response_queued_reg,
    input  wire [              `MHN_TRK_N-1:0] response_paced,
    input  wire [              `MHN_TRK_N-1:0] response_stashee_reg,
    input  wire [`MHN_TRK_N*`MHN_RSP_OP_W-1:0] response_opcode_flat,
    input  wire [    `MHN_TRK_N*`MHN_ST_W-1:0] response_state_flat,
    input  wire [              `MHN_TRK_N-1:0] followup_waiting_reg,
    input  wire [            `MHN_TRK_N*2-1:0] followup_condition_flat,
    input  wire [              `MHN_TRK_N-1:0] posted_writes_clear_reg,
    input  wire [              `MHN_TRK_N-1:0] atomic_slot_wanted_reg,
    input  wire [              `MHN_TRK_N-1:0] atomic_compdata_wanted_reg,
    input  wire [              `MHN_TRK_N-1:0] atomic_check_wanted_reg,
    input  wire [              `MHN_TRK_N-1:0] atomic_check_running_reg,
    input  wire [              `MHN_TRK_N-1:0] atomic_exec_wanted_reg,
    input  wire [              `MHN_TRK_N-1:0] atomic_line_loaded_reg,
    // events for the entry state
    output wire                                l4_snoop,
    output wire                                l4_owner_discarded,
    output wire                                l4_memory_read,
    output wire                                back_invalidation_fire,
    output wire [              `MHN_TRK_N-1:0] back_invalidation_grant,
    output wire                                check_fire,
    output wire [              `MHN_TRK_N-1:0] check_grant,
    output wire                                check_is_read,
    output wire                                check_clear,
    output wire                                check_forward,
    output wire                                check_copy,
    output reg  [              `MHN_TRK_W-1:0] forward_source,
    output wire                                memory_write_fire,
    output wire [              `MHN_TRK_N-1:0] memory_write_grant,
    output wire                                data_send_fire,
    output wire [              `MHN_TRK_N-1:0] data_send_grant,
    output wire                                response_take,
    output wire [              `MHN_TRK_N-1:0] response_grant,
    output wire [              `MHN_TRK_W-1:0] response_index,
    output wire                                response_retry,
    output wire                                atomic_slot_fire,
    output wire [              `MHN_TRK_N-1:0] atomic_slot_grant,
    output wire [              `MHN_TRK_N-1:0] atomic_compdata_go,
    output wire                                atomic_exec_fire,
    output wire [              `MHN_TRK_N-1:0] atomic_exec_grant,
    output wire                                atomic_check_fire,
    output wire [              `MHN_TRK_N-1:0] atomic_check_grant
);

  localparam integer N = `MHN_TRK_N;
  localparam integer TW = `MHN_TRK_W;
  wire [TW-1:0] back_invalidation_index;
  wire [TW-1:0] check_index;
  wire [TW-1:0] memory_write_index;
  wire [TW-1:0] data_send_index;
  wire [TW-1:0] atomic_slot_index;
  wire [TW-1:0] atomic_exec_index;

  // ENTRY FIELDS
  wire [`MHN_CSLOT_N-1:0] victim_presence_of[0:N-1];
  wire [`MHN_CSLOT_W-1:0] victim_owner_of[0:N-1];
  wire [1:0] data_send_beats_of[0:N-1];
  wire [`MHN_ST_W-1:0] granted_state_of[0:N-1];
  wire [1:0] response_error_of[0:N-1];
  wire [3:0] beat_error_limit_of[0:N-1];
  wire [`MHN_RSP_OP_W-1:0] response_opcode_of[0:N-1];
  wire [`MHN_ST_W-1:0] response_state_of[0:N-1];
  wire [1:0] followup_condition_of[0:N-1];
  wire [TW-1:0] send_line_index_of[0:N-1];
  genvar g;
  generate
    for (g = 0; g < N; g = g + 1) begin : g_unflat
      assign victim_presence_of[g] = victim_presence_flat[g*`MHN_CSLOT_N+:`MHN_CSLOT_N];
      assign victim_owner_of[g] = victim_owner_flat[g*`MHN_CSLOT_W+:`MHN_CSLOT_W];
      assign data_send_beats_of[g] = data_send_beats_flat[g*2+:2];
      assign granted_state_of[g] = granted_state_flat[g*`MHN_ST_W+:`MHN_ST_W];
      assign response_error_of[g] = response_error_flat[g*2+:2];
      assign beat_error_limit_of[g] = beat_error_limit_flat[g*4+:4];
      assign response_opcode_of[g] = response_opcode_flat[g*`MHN_RSP_OP_W+:`MHN_RSP_OP_W];
      assign response_state_of[g] = response_state_flat[g*`MHN_ST_W+:`MHN_ST_W];
      assign followup_condition_of[g] = followup_condition_flat[g*2+:2];
      assign send_line_index_of[g] = send_line_index_flat[g*TW+:TW];
    end
  endgenerate

  // SNOOP JOB OUTPUT
  // L4 jobs go out at once; back-invalidation jobs wait for a free cycle.
  assign l4_snoop = l4_go & (pe_snp_valid | st_snp_valid);
  wire [N-1:0] back_invalidation_request = valid_reg & back_invalidation_queued_reg & ~line_clear_queued_reg;
  wire back_invalidation_pick_valid;
  assign back_invalidation_fire = back_invalidation_pick_valid & ~l4_snoop;
  mhn_rr_arbiter #(
      .N(N),
      .W(TW)
  ) u_pick_back_invalidation (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (back_invalidation_request),
      .take       (back_invalidation_fire),
      .grant_valid(back_invalidation_pick_valid),
      .grant      (back_invalidation_grant),
      .grant_index(back_invalidation_index)
  );

  assign trk_snp_valid = l4_snoop | back_invalidation_fire;
  assign trk_snp_trk = l4_snoop ? l4_trk_reg : back_invalidation_index;
  assign trk_snp_opcode      = l4_snoop ? (stash_path ? st_snp_opcode : pe_snp_opcode) :
      `MHN_SNP_CLEAN_INVALID;
  // A WriteUnique*Stash offer joins the stashee to the invalidating job.
  wire l4_stash_offer = l4_snoop & ~stash_path & pe_stash;
  wire [`MHN_CSLOT_N-1:0] stash_offer_bit = {{(`MHN_CSLOT_N - 1) {1'b0}}, 1'b1} << pe_stash_slot;
  assign trk_snp_targets = l4_snoop ? (stash_path ? st_snp_targets :
      (pe_snp_targets | (pe_stash ? stash_offer_bit : {`MHN_CSLOT_N{1'b0}}))) : victim_presence_of[back_invalidation_index];
  assign trk_snp_stash = l4_stash_offer;
  assign trk_snp_stash_slot = pe_stash_slot;
  assign trk_snp_stash_opcode = full_stash_reg[l4_trk_reg] ?
      `MHN_SNP_MAKE_INVALID_STASH : `MHN_SNP_UNIQUE_STASH;
  assign trk_snp_req_opcode = snoop_record_opcode;
  assign trk_snp_req_txn = snoop_record_txn;
  assign trk_snp_addr = snoop_record_addr;
  assign trk_snp_fwd = l4_snoop & ~stash_path & pe_snp_fwd;
  assign trk_snp_fwd_nid = l4_record[`MHN_TR_TARGET_NID];
  assign trk_snp_fwd_txn = l4_record[`MHN_TR_TARGET_TXN];
  assign trk_snp_ret_to_src = 1'b0;
  // SD is a permitted final state only after SnpOnce, SnpClean, SnpShared and SnpNotSharedDirty.
  reg snoop_sd_ok;

  always @(*) begin
    case (trk_snp_opcode)
      `MHN_SNP_ONCE, `MHN_SNP_ONCE_FWD, `MHN_SNP_CLEAN, `MHN_SNP_CLEAN_FWD, `MHN_SNP_SHARED,
      `MHN_SNP_SHARED_FWD, `MHN_SNP_NOT_SHARED_DIRTY, `MHN_SNP_NOT_SHARED_DIRTY_FWD:
      snoop_sd_ok = 1'b1;
      default: snoop_sd_ok = 1'b0;
    endcase
  end

  assign trk_snp_dngtsd = ~snoop_sd_ok;
  // Only stash snoops may be answered with a DataPull.
  assign trk_snp_dndp = ~(l4_snoop & stash_path);
  assign trk_snp_lpid = l4_record[`MHN_TR_STASH_LPID];
  assign trk_snp_lpid_valid = l4_snoop & (stash_path | pe_stash) & stash_lpid_valid_reg[l4_trk_reg];
  assign trk_snp_presence    = l4_snoop ? (sf_res_hit ? sf_res_presence : {`MHN_CSLOT_N{1'b0}}) :
      victim_presence_of[back_invalidation_index];
  assign trk_snp_owner_valid = l4_snoop ? (sf_res_hit & sf_res_owner_valid) : victim_owner_valid_reg[back_invalidation_index];
  assign trk_snp_owner = l4_snoop ? sf_res_owner : victim_owner_of[back_invalidation_index];
  // A WriteUniqueFull's SnpMakeInvalid to the owner discards the owner's data.
  wire l4_write_unique_full = write_unique_full_reg[l4_trk_reg];
  assign l4_owner_discarded = l4_snoop & ~stash_path & l4_write_unique_full & sf_res_hit & sf_res_owner_valid &
      pe_snp_targets[sf_res_owner];

  // POSTED-WRITE CHECK
  // One waiting entry a cycle compares its line against every queued or
  // outstanding memory write; reads and persist responses go ahead only when
  // none is left.
  reg [N-1:0] followup_on_b;
  always @(*) begin : comb_1
    integer i1;
    for (i1 = 0; i1 < N; i1 = i1 + 1) begin
      followup_on_b[i1] = followup_waiting_reg[i1] & (followup_condition_of[i1] == `MHN_FU_B);
    end
  end
  wire [N-1:0] read_check_wanted = valid_reg & ~line_clear_queued_reg & ~memory_read_outstanding_reg & ~memory_write_outstanding_reg &
      ~(memory_write_queued_reg & ~poison_write_queued_reg) & (poison_write_queued_reg | memory_read_queued_reg);
  wire [N-1:0] b_check_wanted = valid_reg & followup_on_b & ~response_queued_reg & writes_settled & ~posted_writes_clear_reg;

  // CHECK PICK STAGE
  // The entry and its line address are picked one cycle ahead, so the
  // arbiter and the record read end in flops and the address compare, the
  // source pick and the action run in the next cycle. The check itself uses
  // only that cycle's state, so an entry that stopped wanting its check in
  // between is dropped. The staged entry is kept out of the next pick.
  // A read check that loses its cycle to an L4 read stays staged and wins
  // the next cycle, when the L4 read is queued for a check of its own
  // instead. A check therefore decides at most two cycles after its pick.
  wire check_pick_valid;
  wire check_pick_take;
  wire check_lost;
  wire [N-1:0] check_pick_grant;
  reg check_staged_reg;
  reg check_lost_reg;  // staged read check lost its cycle, held for the next
  reg [TW-1:0] check_index_reg;
  reg [N-1:0] check_grant_reg;
  reg [`MHN_LINE_W-1:0] check_addr_reg;
  reg [`MHN_NID_W-1:0] check_target_nid_reg;  // data target, used only when the read cuts through
  reg [`MHN_TXN_W-1:0] check_target_txn_reg;
  reg [`MHN_REQ_OP_W-1:0] check_opcode_reg;  // request fields, for the memory read's fault record
  reg [`MHN_TXN_W-1:0] check_txn_reg;
  wire [N-1:0] check_staged = check_staged_reg ? check_grant_reg : {N{1'b0}};

  mhn_rr_arbiter #(
      .N(N),
      .W(TW)
  ) u_pick_check (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    ((read_check_wanted | b_check_wanted) & ~check_staged),
      .take       (check_pick_take),
      .grant_valid(check_pick_valid),
      .grant      (check_pick_grant),
      .grant_index(check_pick_index)
  );
  assign check_pick_take = check_pick_valid & ~check_lost;

  always @(posedge clk) begin
    if (!rst_n) begin
      check_staged_reg <= 1'b0;
      check_lost_reg   <= 1'b0;
    end else begin
      check_staged_reg <= check_pick_take | check_lost;
      check_lost_reg   <= check_lost;
    end
  end

  always @(posedge clk) begin
    if (check_pick_take) begin
      check_index_reg <= check_pick_index;
      check_grant_reg <= check_pick_grant;
      check_addr_reg  <= check_record_addr;
      check_target_nid_reg <= check_record_target_nid;
      check_target_txn_reg <= check_record_target_txn;
      check_opcode_reg <= check_record_opcode;
      check_txn_reg <= check_record_txn;
    end
  end

  // POSTED-WRITE CHECK OF THE STAGED ENTRY
  // A poison rewrite waits only for issued writes, a read also for queued
  // poison rewrites. The entry's own write held behind its poison rewrite
  // does not count.
  assign check_index = check_index_reg;
  assign check_grant = check_grant_reg;
  assign check_addr  = check_addr_reg;
  wire check_wanted = check_staged_reg & (read_check_wanted[check_index] | b_check_wanted[check_index]);
  wire check_poison = poison_write_queued_reg[check_index];
  wire check_sweep_line = sweep_alloc & (check_addr == sf_pz_addr);
  assign check_clear = ~|(check_match & (check_poison ? (write_in_flight & ~check_grant) : read_blocker)) & ~check_sweep_line;
  assign check_is_read = read_check_wanted[check_index];
  assign check_fire = check_wanted & (~check_is_read | ~l4_memory_read);
  assign check_lost = check_wanted & check_is_read & l4_memory_read;
  wire check_memory_read = check_fire & check_is_read & check_clear;

  // FORWARDING FROM A POSTED LINE
  // A read blocked only by issued writes takes the newest of them when it is
  // whole, instead of waiting for the B. A poisoned post, or a line waiting
  // for its poisoned rewrite, is never a source, because its buffer line
  // carries no poison bits. A source whose B arrives
  // in this cycle is retiring, so the read waits and then goes to memory.
  // A source whose failing B is on AXI in this cycle is not flagged as a
  // rewrite until the next cycle, so that B is compared here directly.
  // An atomic posts only a whole old line with its result, so its line is
  // whole once loaded. After a failed read it posts only its snoop bytes.
  reg [N-1:0] response_ok;
  always @(*) begin : comb_response_ok
    integer k;
    for (k = 0; k < N; k = k + 1) begin
      response_ok[k] = response_error_of[k] == `MHN_ERR_OK;
    end
  end
  wire [N-1:0] posted_whole = line_whole | (is_atomic_reg & atomic_line_loaded_reg & response_ok);

  // A line filled by a copy holds the old bytes of an older posted write. When
  // a write of the line fails, memory holds poison under those bytes, so the
  // filled line stops being a source. The failing B reaches write_error_match
  // one cycle late, and that cycle is compared directly.
  reg [N-1:0] copy_filled_reg;
  reg [N-1:0] copy_stale_reg;
  wire [N-1:0] copy_failing = {N{write_error_valid_reg}} & write_error_match & copy_filled_reg;
  wire [N-1:0] copy_start = {N{check_copy}} & check_grant;

  always @(posedge clk) begin
    if (!rst_n) begin
      copy_filled_reg <= {N{1'b0}};
      copy_stale_reg  <= {N{1'b0}};
    end else begin
      copy_filled_reg <= valid_reg & (copy_filled_reg | copy_start);
      copy_stale_reg  <= valid_reg & (copy_stale_reg | copy_failing);
    end
  end

  wire [N-1:0] forward_candidate = valid_reg & memory_write_outstanding_reg & newest_post_reg & posted_whole & ~memory_write_poisoned_reg
      & ~mi_mw_rewrite & ~copy_stale_reg & ~copy_failing;
  wire [N-1:0] write_preparing = valid_reg & (memory_write_queued_reg | poison_write_queued_reg | (memory_read_outstanding_reg & memory_read_for_poison_reg));
  wire [N-1:0] forward_source_match = check_match & forward_candidate;
  always @(*) begin : comb_3
    integer i3;
    forward_source = {TW{1'b0}};
    for (i3 = N - 1; i3 >= 0; i3 = i3 - 1) begin
      if (forward_source_match[i3]) begin
        forward_source = i3[TW-1:0];
      end
    end
  end
  wire forward_ok = check_fire & check_is_read & ~check_poison & ~check_clear & ~check_sweep_line & ~|(check_match & write_preparing) &
      |forward_source_match & ~(mi_mw_done_valid & (mi_mw_done_trk == forward_source)) &
      ~(mi_mw_error_valid & (mi_mw_error_trk == forward_source));
  wire check_needs_copy = is_atomic_reg[check_index] | forward_blocked_reg[check_index];
  assign check_forward = forward_ok & ~check_needs_copy;

  // An atomic, a pulled write and a read holding partial snoop data need the
  // line in their own buffer line. The data buffer fills its invalid bytes
  // from the posted line, as a memory read would. A copy that finds the copy
  // unit busy leaves the entry waiting for its next check.
  assign check_copy = forward_ok & check_needs_copy & db_cp_ready;
  assign trk_cp_valid = check_copy;
  assign trk_cp_src = forward_source;
  assign trk_cp_dst = check_index;

  // An atomic took its old line before the B and posts its whole result, so
  // only the other copy-filled lines lose the copied bytes to poison.
  assign trk_cp_stale_lines = copy_failing & ~is_atomic_reg;

  // MEMORY READ OUTPUT
  // A pulled WriteUnique*Stash whose line is already whole reads nothing.
  wire l4_read_wanted = pe_l4_valid & pe_l4_rd & ~pe_l4_pz & ~l4_read_blocked_reg & ~l4_owner_quarantined &
      ~(pulled_write_reg[l4_trk_reg] & (line_whole[l4_trk_reg] | pull_filled_reg[l4_trk_reg]));
  // The L4 read yields to a held check and is queued like a blocked read.
  assign l4_memory_read = l4_go & l4_read_wanted & ~check_lost_reg;
  wire [TW-1:0] memory_read_index = l4_memory_read ? l4_trk_reg : check_index;
  wire memory_read_poison = ~l4_memory_read & poison_write_queued_reg[check_index];
  assign trk_mr_valid = l4_memory_read | check_memory_read;
  assign trk_mr_trk = memory_read_index;
  // The L4 record or the staged check fields give the line and data target.
  assign trk_mr_addr = l4_memory_read ? l4_record[`MHN_TR_ADDR] : check_addr_reg;
  // Memory only fills a pulled write's line, or a line holding partial snoop
  // data, so nothing cuts through. The merged line is sent from the buffer.
  assign trk_mr_ct    = ~memory_read_poison & ~is_atomic_reg[memory_read_index] & ~pulled_write_reg[memory_read_index] & ~forward_blocked_reg[memory_read_index];
  assign trk_mr_tgt = l4_memory_read ? l4_record[`MHN_TR_TARGET_NID] : check_target_nid_reg;
  assign trk_mr_txn = l4_memory_read ? l4_record[`MHN_TR_TARGET_TXN] : check_target_txn_reg;
  assign trk_mr_resp = l4_memory_read ? pe_l4_grant : granted_state_of[memory_read_index];
  assign trk_mr_opcode = l4_memory_read ? l4_record[`MHN_TR_OPCODE] : check_opcode_reg;
  assign trk_mr_req_txn = l4_memory_read ? l4_record[`MHN_TR_TXN] : check_txn_reg;

  // MEMORY WRITE OUTPUT
  wire [N-1:0] memory_write_request = valid_reg & memory_write_queued_reg & ~memory_write_outstanding_reg & ~memory_write_held_reg;
  mhn_rr_arbiter #(
      .N(N),
      .W(TW)
  ) u_pick_memory_write (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (memory_write_request),
      .take       (memory_write_fire),
      .grant_valid(memory_write_fire),
      .grant      (memory_write_grant),
      .grant_index(memory_write_index)
  );
  assign trk_mw_valid = memory_write_fire;
  assign trk_mw_trk = memory_write_index;
  assign trk_mw_addr = memory_write_record_addr;
  assign trk_mw_poison_all = memory_write_poisoned_reg[memory_write_index];
  assign trk_mw_owes_resp  = followup_waiting_reg[memory_write_index] & (followup_condition_of[memory_write_index] == `MHN_FU_B);

  // DATA SEND OUTPUT
  wire [N-1:0] data_send_request = valid_reg & data_send_queued_reg & ~data_send_outstanding_reg;
  mhn_rr_arbiter #(
      .N(N),
      .W(TW)
  ) u_pick_data_send (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (data_send_request),
      .take       (data_send_fire),
      .grant_valid(data_send_fire),
      .grant      (data_send_grant),
      .grant_index(data_send_index)
  );
  assign trk_ds_valid = data_send_fire;
  assign trk_ds_trk = data_send_index;
  assign trk_ds_line     = send_other_line_reg[data_send_index] ? send_line_index_of[data_send_index] : data_send_index;
  assign trk_ds_beats = data_send_beats_of[data_send_index];
  assign trk_ds_tgt = data_send_record_target_nid;
  assign trk_ds_txn = data_send_record_target_txn;
  assign trk_ds_opcode = `MHN_DAT_COMP_DATA;
  assign trk_ds_resp = granted_state_of[data_send_index];
  // Each beat carries the entry's RespErr, capped by the beat's own limit.
  wire [1:0] data_send_error = response_error_of[data_send_index];
  wire [3:0] data_send_limit = beat_error_limit_of[data_send_index];
  wire data_send_cap_high = data_send_error > data_send_limit[3:2];
  wire data_send_cap_low = data_send_error > data_send_limit[1:0];
  assign trk_ds_resp_err[3:2] = data_send_cap_high ? data_send_limit[3:2] : data_send_error;
  assign trk_ds_resp_err[1:0] = data_send_cap_low ? data_send_limit[1:0] : data_send_error;

  // RSP OUTPUT
  wire [N-1:0] response_request = valid_reg & response_queued_reg & ~response_paced;
  wire response_pick_valid;
  mhn_rr_arbiter #(
      .N(N),
      .W(TW)
  ) u_pick_response (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (response_request),
      .take       (response_take),
      .grant_valid(response_pick_valid),
      .grant      (response_grant),
      .grant_index(response_index)
  );
  // A quarantined stashee's Comp goes to the data target of the pull. A
  // RetryAck carries no DBID and no group.
  reg [`MHN_RSP_W-1:0] response_flit;
  wire response_stashee = response_stashee_reg[response_index];
  assign response_retry = (response_opcode_of[response_index] == `MHN_RSP_RETRY_ACK);
  always @(*) begin : comb_2
    response_flit                   = {`MHN_RSP_W{1'b0}};
    response_flit[`MHN_RSP_TGT]     = response_stashee ? response_record_target_nid :
        response_record_nid;
    response_flit[`MHN_RSP_SRC]     = home_nid;
    response_flit[`MHN_RSP_TXN]     = response_stashee ? response_record_target_txn :
        response_record_txn;
    response_flit[`MHN_RSP_OPCODE]  = response_opcode_of[response_index];
    response_flit[`MHN_RSP_RESPERR] = response_stashee ? `MHN_ERR_NDERR : response_error_of[response_index];
    response_flit[`MHN_RSP_RESP]    = response_state_of[response_index];
    response_flit[`MHN_RSP_DBID]    = response_retry ? {`MHN_TXN_W{1'b0}} :
        {{(`MHN_TXN_W - TW) {1'b0}}, response_index};
    response_flit[`MHN_RSP_GRP]     = response_retry ? {`MHN_GRP_W{1'b0}} : response_record_stash_group;
  end

  mhn_tracker_rsp_arb u_rsp_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .trk_valid  (response_pick_valid),
      .trk_flit   (response_flit),
      .trk_ready  (response_take),
      .ing_valid  (ing_rsp_valid),
      .ing_flit   (ing_rsp_flit),
      .ing_ready  (trk_ing_rsp_ready),
      .ing_sent   (trk_ing_rsp_sent),
      .m_rsp_flitv(m_rsp_flitv),
      .m_rsp_flit (m_rsp_flit),
      .m_rsp_lcrdv(m_rsp_lcrdv)
  );

  // ATOMICS
  // The old line is settled when no snoop, read or poison rewrite is left.
  wire [N-1:0] atomic_line_settled = valid_reg & atomic_line_loaded_reg & ~atomic_slot_wanted_reg & ~write_data_expected_reg & ~snoop_outstanding_reg & ~memory_read_queued_reg &
      ~memory_read_outstanding_reg & ~poison_write_queued_reg & ~response_queued_reg & ~data_send_queued_reg & ~data_send_outstanding_reg;
  // The CompData of the old line waits for the ALU's poison check of the
  // target, so that it carries DERR when the target chunk is poisoned.
  wire [N-1:0] atomic_check_request = atomic_line_settled & atomic_check_wanted_reg;
  assign atomic_compdata_go = atomic_line_settled & atomic_compdata_wanted_reg &
      ~atomic_check_wanted_reg & ~atomic_check_running_reg;
  wire [N-1:0] atomic_exec_request = atomic_line_settled & atomic_exec_wanted_reg & ~atomic_compdata_wanted_reg;

  wire atomic_slot_pick_valid;
  assign atomic_slot_fire = atomic_slot_pick_valid & at_slot_avail;
  mhn_rr_arbiter #(
      .N(N),
      .W(TW)
  ) u_pick_atomic_slot (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (valid_reg & atomic_slot_wanted_reg),
      .take       (atomic_slot_fire),
      .grant_valid(atomic_slot_pick_valid),
      .grant      (atomic_slot_grant),
      .grant_index(atomic_slot_index)
  );
  assign trk_at_alloc_valid = atomic_slot_fire;
  assign trk_at_alloc_trk   = atomic_slot_index;
  assign trk_at_opcode      = atomic_record_opcode;
  assign trk_at_offset      = atomic_record_offset;
  assign trk_at_size        = atomic_record_size;

  mhn_rr_arbiter #(
      .N(N),
      .W(TW)
  ) u_pick_atomic_exec (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (atomic_exec_request),
      .take       (atomic_exec_fire),
      .grant_valid(atomic_exec_fire),
      .grant      (atomic_exec_grant),
      .grant_index(atomic_exec_index)
  );
  assign trk_at_exec_valid = atomic_exec_fire;
  assign trk_at_exec_trk   = atomic_exec_index;
  assign trk_at_exec_skip  = response_error_of[atomic_exec_index] != `MHN_ERR_OK;

  wire [TW-1:0] atomic_check_index;
  mhn_rr_arbiter #(
      .N(N),
      .W(TW)
  ) u_pick_atomic_check (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (atomic_check_request),
      .take       (atomic_check_fire),
      .grant_valid(atomic_check_fire),
      .grant      (atomic_check_grant),
      .grant_index(atomic_check_index)
  );
  assign trk_at_check_valid = atomic_check_fire;
  assign trk_at_check_trk   = atomic_check_index;

endmodule
