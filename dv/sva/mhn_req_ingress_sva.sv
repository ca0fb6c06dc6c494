// Bound checkers for the request ingress and its protocol credit bookkeeping.

`include "mhn_defs.vh"

module mhn_req_ingress_sva (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  s_req_flitv,
    input logic                  s_req_lcrdv,
    input logic                  sf_init_done,
    input logic                  ing_req_valid,
    input logic [ `MHN_RQ_W-1:0] ing_req,
    input logic [           1:0] ing_pcrd_reserve,
    input logic                  trk_req_accept,
    input logic                  trk_req_retry,
    input logic [  `MHN_TRK_W:0] trk_free_count,
    input logic                  ing_rsp_valid,
    input logic [`MHN_RSP_W-1:0] ing_rsp_flit,
    input logic                  trk_ing_rsp_ready,
    input logic                  ing_flt_valid,
    input logic [`MHN_FLT_W-1:0] ing_flt,
    // internal state
    input logic [`MHN_CRD_W-1:0] crd_held_reg,
    input logic                  l0_valid_reg,
    input logic                  l0_take,
    input logic [           2:0] tail_count_reg,
    input logic [           2:0] rspq_count_reg,
    input logic                  l1_fail,
    input logic                  reject_go
);

  localparam int SLOTS = `MHN_REQ_IN_CRD;

  wire [3:0] occupancy = {3'd0, l0_valid_reg} + {1'b0, tail_count_reg};

  // LINK CREDITS
  a_no_credit_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_req_lcrdv);

  a_no_credit_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) s_req_lcrdv |-> $past(rst_n) && $past(sf_init_done));

  a_held_bound :
  assert property (@(posedge clk) disable iff (!rst_n) crd_held_reg <= SLOTS);

  a_occupancy_within_held :
  assert property (@(posedge clk) disable iff (!rst_n) occupancy <= crd_held_reg);

  // The link partner sends only against a credit, so an arriving flit always finds a slot.
  a_flit_has_slot :
  assert property (@(posedge clk) disable iff (!rst_n) s_req_flitv |-> occupancy < crd_held_reg);

  a_tail_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) tail_count_reg <= SLOTS - 1);

  a_tail_implies_l0 :
  assert property (@(posedge clk) disable iff (!rst_n) tail_count_reg != 0 |-> l0_valid_reg);

  // Back-to-back requests leave L0 with no bubble.
  a_no_bubble :
  assert property (@(posedge clk) disable iff (!rst_n)
      l0_take && tail_count_reg != 0 |=> l0_valid_reg);

  // TRACKER HANDSHAKE
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_req_valid && !trk_req_accept && !trk_req_retry |=> ing_req_valid && $stable(
      ing_req
  ));

  a_req_valid_from_l0 :
  assert property (@(posedge clk) disable iff (!rst_n) ing_req_valid |-> l0_valid_reg && !l1_fail);

  a_answer_single :
  assert property (@(posedge clk) disable iff (!rst_n) !(trk_req_accept && trk_req_retry));

  a_credited_not_retried :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_req_valid && ing_req[`MHN_RQ_CREDITED] |-> !trk_req_retry);

  a_reserve_bound :
  assert property (@(posedge clk) disable iff (!rst_n) ing_pcrd_reserve <= `MHN_PCRD_MAX + 1);

  // The tracker admits a request with AllowRetry 1 only beyond every reserve, the entry kept for the
  // next grant included, so such requests never take the entry a grant waits for.
  a_plain_beyond_reserve :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_req_valid && trk_req_accept && !ing_req[`MHN_RQ_CREDITED] |->
      trk_free_count > `MHN_TRK_BI_RESERVE + ing_pcrd_reserve);

  // RSP OUTPUT
  a_rsp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_rsp_valid && !trk_ing_rsp_ready |=> ing_rsp_valid && $stable(
      ing_rsp_flit
  ));

  a_rsp_opcode :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_rsp_valid |-> ing_rsp_flit[`MHN_RSP_OPCODE] inside {`MHN_RSP_COMP, `MHN_RSP_RETRY_ACK,
      `MHN_RSP_PCRD_GRANT});

  a_comp_nderr :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_rsp_valid && ing_rsp_flit[`MHN_RSP_OPCODE] ==
  `MHN_RSP_COMP
  |-> ing_rsp_flit[`MHN_RSP_RESPERR] == `MHN_ERR_NDERR);

  a_retry_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_rsp_valid && ing_rsp_flit[`MHN_RSP_OPCODE] !=
  `MHN_RSP_COMP
  |-> ing_rsp_flit[`MHN_RSP_RESPERR] == `MHN_ERR_OK && ing_rsp_flit[`MHN_RSP_PCRDTYPE] == 4'd0);

  a_rspq_bound :
  assert property (@(posedge clk) disable iff (!rst_n) rspq_count_reg <= 4);

  // FAULTS
  a_reject_logged :
  assert property (@(posedge clk) disable iff (!rst_n) reject_go |=> ing_flt_valid);

  a_fault_class :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_flt_valid |-> ing_flt[`MHN_FLT_CLASS] inside {`MHN_FC_BAD_OPCODE, `MHN_FC_BAD_ATTR,
      `MHN_FC_BAD_STASH, `MHN_FC_UNKNOWN_SRC, `MHN_FC_BAD_ADDR, `MHN_FC_NO_CREDIT,
      `MHN_FC_CREDIT_UNUSED, `MHN_FC_QUARANTINED, `MHN_FC_BAD_TGT});

  a_fault_no_tracker :
  assert property (@(posedge clk) disable iff (!rst_n) ing_flt_valid |-> !ing_flt[`MHN_FLT_TRKV]);

endmodule

module mhn_req_credit_sva (
    input logic                     clk,
    input logic                     rst_n,
    input logic [              2:0] state_reg       [0:`MHN_PCRD_MAX-1],
    input logic [  `MHN_SLOT_W-1:0] src_reg         [0:`MHN_PCRD_MAX-1],
    input logic [  `MHN_SLOT_N-1:0] slot_off,
    input logic [`MHN_PCRD_MAX-1:0] src_off,
    input logic                     hold_valid,
    input logic                     hold_idx,
    input logic                     cand_valid_reg,
    input logic [  `MHN_SLOT_W-1:0] cand_slot_reg,
    input logic [              1:0] pcrd_reserve,
    input logic                     expired_valid,
    input logic                     expired_idx,
    input logic [  `MHN_SLOT_N-1:0] timed_out_set,
    input logic [  `MHN_SLOT_N-1:0] timed_out_reg,
    input logic [              1:0] busy_count,
    input logic [              1:0] arrived_reg,
    input logic [              1:0] reserve_count,
    input logic                     grant_issue,
    input logic                     grant_valid,
    input logic                     use_valid,
    input logic                     use_arrived,
    input logic                     trk_pcrd_release,
    input logic                     rsp_taken,
    input logic                     rsp_at_port,
    input logic [              3:0] inflight_reg
);

  // At most two grants count at once, from issue until the credited request releases its line.
  a_grant_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      {1'b0, busy_count} + {1'b0, arrived_reg} <= `MHN_PCRD_MAX);

  a_reserve_within_busy :
  assert property (@(posedge clk) disable iff (!rst_n) reserve_count <= busy_count);

  a_issue_only_valid :
  assert property (@(posedge clk) disable iff (!rst_n) grant_issue |-> grant_valid);

  a_issue_spaced :
  assert property (@(posedge clk) disable iff (!rst_n) grant_issue |=> !grant_issue);

  // Every flit reported at m_rsp was taken earlier, and the count of flits between never wraps.
  a_at_port_was_taken :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_at_port |-> inflight_reg != 4'd0);

  a_inflight_bound :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_taken |-> inflight_reg != 4'hF);

  a_release_has_arrival :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_pcrd_release |-> arrived_reg != 2'd0 || (use_valid && use_arrived));

  // While any slot is owed a credit one entry more than the grants hold is kept.
  a_owed_keeps_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      pcrd_reserve == reserve_count + {1'b0, cand_valid_reg});

  // No grant goes to an invalid or quarantined slot.
  a_grant_slot_live :
  assert property (@(posedge clk) disable iff (!rst_n) grant_issue |-> !slot_off[cand_slot_reg]);

  // An unused credit of such a slot ends in the next cycle, unless L1 holds its request.
  for (genvar g = 0; g < `MHN_PCRD_MAX; g++) begin : g_slot
    a_off_credit_ends :
    assert property (@(posedge clk) disable iff (!rst_n)
        state_reg[g] == 3'd3 && src_off[g] && !(hold_valid && hold_idx == g) |=>
        state_reg[g] == 3'd0);

    a_src_off_decode :
    assert property (@(posedge clk) disable iff (!rst_n) src_off[g] == slot_off[src_reg[g]]);
  end

  // An expired grant takes its source out of service from the next cycle.
  a_expiry_quarantines :
  assert property (@(posedge clk) disable iff (!rst_n)
      expired_valid |-> timed_out_set == ({{(`MHN_SLOT_N - 1) {1'b0}}, 1'b1} << src_reg[expired_idx]));

  a_expiry_kept :
  assert property (@(posedge clk) disable iff (!rst_n) expired_valid |=> (timed_out_reg & $past(
      timed_out_set
  )) == $past(
      timed_out_set
  ));

endmodule

bind mhn_req_ingress mhn_req_ingress_sva u_sva (.*);
bind mhn_req_credit mhn_req_credit_sva u_sva (.*);
