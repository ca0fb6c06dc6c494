// Bound checker of the protocol engine: forwarding rules and decision shape.

`include "mhn_defs.vh"

module mhn_proto_engine_sva (
    input logic                     clk,
    input logic                     rst_n,
    input logic [  `MHN_SLOT_N-1:0] er_node_trusted,
    input logic                     trk_pe_valid,
    input logic                     trk_pe_stash,
    input logic [  `MHN_SLOT_W-1:0] trk_pe_slot,
    input logic [`MHN_REQ_OP_W-1:0] trk_pe_opcode,
    input logic                     sf_res_hit,
    input logic [ `MHN_CSLOT_N-1:0] sf_res_presence,
    input logic                     sf_res_owner_valid,
    input logic [ `MHN_CSLOT_W-1:0] sf_res_owner,
    input logic                     sf_res_victim_valid,
    input logic                     trk_pe_retry_ok,
    input logic                     trk_pe_plain,
    input logic                     trk_pe_bi_free,
    input logic                     trk_pe_slot_short,
    input logic                     trk_pe_pace_short,
    input logic                     pe_redo,
    input logic                     pe_retry,
    input logic                     pe_wd_valid,
    input logic                     pe_rsp_valid,
    input logic                     pe_upd_valid,
    input logic                     pe_upd_owner_valid,
    input logic [ `MHN_CSLOT_N-1:0] pe_upd_presence,
    input logic [ `MHN_CSLOT_W-1:0] pe_upd_owner,
    input logic                     pe_bi_valid,
    input logic                     pe_snp_valid,
    input logic [`MHN_SNP_OP_W-1:0] pe_snp_opcode,
    input logic [ `MHN_CSLOT_N-1:0] pe_snp_targets,
    input logic                     pe_snp_fwd,
    input logic                     pe_l4_valid,
    input logic                     pe_cmp_valid,
    input logic                     se_done_valid
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  wire [`MHN_CSLOT_N-1:0] r_bit = (trk_pe_slot < `MHN_CSLOT_N) ?
      (16'h1 << trk_pe_slot[`MHN_CSLOT_W-1:0]) : '0;
  wire [`MHN_CSLOT_N-1:0] others = sf_res_presence & ~r_bit;
  wire unique_fwd = (pe_snp_opcode == `MHN_SNP_UNIQUE_FWD) ||
      (pe_snp_opcode == `MHN_SNP_PREFER_UNIQUE_FWD);

  a_outputs_need_valid :
  assert property ((pe_upd_valid || pe_snp_valid || pe_bi_valid ||
                                           pe_l4_valid || pe_redo) |-> trk_pe_valid);
  a_redo_quiet :
  assert property (pe_redo |-> !pe_upd_valid && !pe_snp_valid && !pe_bi_valid && !pe_l4_valid);
  // RETRY CAUSES
  // A lookup is retried at the pinned-way limit, or, with AllowRetry 1, when
  // its victim finds no entry, when it is an atomic short of an operand slot,
  // or when it would queue a write data response behind the held ones.
  wire is_atomic_op = trk_pe_opcode >= `MHN_OP_ATOMIC_STORE;
  wire writes_data_op = is_atomic_op ||
      ((trk_pe_opcode >= `MHN_OP_WRITE_NO_SNP_PTL) && (trk_pe_opcode <= `MHN_OP_WRITE_EVICT_OR_EVICT));
  wire entry_cause = !trk_pe_bi_free && !sf_res_hit && sf_res_victim_valid;
  wire slot_cause = trk_pe_slot_short;
  wire pace_cause = trk_pe_pace_short && writes_data_op;
  a_retry_at_limit :
  assert property (pe_retry |-> trk_pe_valid && !pe_redo &&
                   (trk_pe_retry_ok || (trk_pe_plain && (entry_cause || slot_cause || pace_cause))));
  a_retry_slot_or_pace :
  assert property (trk_pe_valid && trk_pe_plain && (slot_cause || pace_cause) |-> pe_retry);
  a_slot_short_atomic :
  assert property (trk_pe_valid && trk_pe_slot_short |-> is_atomic_op);
  a_retry_ok_plain :
  assert property (trk_pe_valid && trk_pe_retry_ok |-> trk_pe_plain);
  // A retried lookup ends with its RetryAck alone.
  a_retry_quiet :
  assert property (pe_retry |-> !pe_upd_valid && !pe_snp_valid && !pe_bi_valid && !pe_l4_valid && !pe_wd_valid &&
                   !pe_rsp_valid);
  // A WriteUnique*Stash offer may have no target here; the tracker adds the stashee.
  a_snp_targets_nonzero :
  assert property (pe_snp_valid && !trk_pe_stash |-> pe_snp_targets != '0);
  // Only an atomic snoops its own requester.
  a_snp_not_requester :
  assert property (pe_snp_valid && (trk_pe_opcode < `MHN_OP_ATOMIC_STORE) |->
                   (pe_snp_targets & r_bit) == '0);
  a_atomic_snp_unique :
  assert property (pe_snp_valid && (trk_pe_opcode >= `MHN_OP_ATOMIC_STORE) |->
                   (pe_snp_opcode == `MHN_SNP_UNIQUE) && !pe_snp_fwd &&
                   (pe_snp_targets == sf_res_presence));
  a_snp_in_presence :
  assert property (pe_snp_valid |-> (sf_res_hit || trk_pe_stash) &&
                   ((pe_snp_targets & ~sf_res_presence) == '0));
  a_fwd_owner_only :
  assert property (pe_snp_valid && pe_snp_fwd |->
      sf_res_owner_valid && (pe_snp_targets == (16'h1 << sf_res_owner)));
  a_fwd_trusted :
  assert property (pe_snp_valid && pe_snp_fwd |-> er_node_trusted[{1'b0, sf_res_owner}]);
  a_fwd_unique_sole :
  assert property (pe_snp_valid && pe_snp_fwd && unique_fwd |-> others == (16'h1 << sf_res_owner));
  a_owner_in_presence :
  assert property (pe_upd_valid && pe_upd_owner_valid |-> pe_upd_presence[pe_upd_owner]);
  a_cmp_needs_done :
  assert property (pe_cmp_valid |-> se_done_valid);

endmodule

bind mhn_proto_engine mhn_proto_engine_sva u_sva (.*);
