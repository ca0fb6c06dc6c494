// Bound checkers for the snoop filter and its write queue.

`include "mhn_defs.vh"
`include "mhn_sf_row.vh"

module mhn_snoop_filter_sva (
    input logic                        clk,
    input logic                        rst_n,
    input logic [                 2:0] slice_id,
    input logic [    `MHN_CSLOT_N-1:0] er_quarantined,
    input logic                        sf_init_done,
    input logic                        trk_lk_valid,
    input logic                        sf_lk_ready,
    input logic [      `MHN_TRK_W-1:0] trk_lk_trk,
    input logic [     `MHN_LINE_W-1:0] trk_lk_addr,
    input logic                        sf_res_valid,
    input logic [      `MHN_TRK_W-1:0] sf_res_trk,
    input logic [     `MHN_LINE_W-1:0] sf_res_addr,
    input logic                        sf_res_hit,
    input logic [   `MHN_SF_WAY_W-1:0] sf_res_way,
    input logic [    `MHN_CSLOT_N-1:0] sf_res_presence,
    input logic                        sf_res_owner_valid,
    input logic                        sf_res_owner_quar,
    input logic                        sf_res_alloc_ok,
    input logic                        sf_res_victim_valid,
    input logic [     `MHN_LINE_W-1:0] sf_res_victim_addr,
    input logic [    `MHN_CSLOT_N-1:0] sf_res_victim_presence,
    input logic                        trk_upd_valid,
    input logic                        trk_upd_line_valid,
    input logic                        er_rel_valid,
    input logic                        sf_rel_busy,
    input logic                        sf_rel_done,
    input logic                        sf_pz_valid,
    input logic [     `MHN_LINE_W-1:0] sf_pz_addr,
    input logic                        trk_pz_ready,
    // internal state
    input logic                        l1_fire,
    input logic                        sweep_fire,
    input logic                        l2_valid_reg,
    input logic                        l3_valid_reg,
    input logic                        l4_valid_reg,
    input logic [   `MHN_SF_SET_W-1:0] l2_set,
    input logic [   `MHN_SF_SET_W-1:0] l3_set,
    input logic [   `MHN_SF_SET_W-1:0] l4_set,
    input logic [    `MHN_SF_WAYS-1:0] l3_pinned_reg,
    input logic [`MHN_SF_WQ_CNT_W-1:0] wq_count
);

  function automatic logic [2:0] slice_of(input logic [`MHN_LINE_W-1:0] line);
    logic [2:0] fold;
    fold = 3'b000;
    for (int group = 0; group < `MHN_LINE_W / 3; group++) begin
      fold = fold ^ line[group*3+:3];
    end
    return fold;
  endfunction

  // INIT SWEEP LENGTH
  int unsigned since_reset;
  always_ff @(posedge clk) begin
    if (!rst_n) since_reset <= 0;
    else if (since_reset < 1000) since_reset <= since_reset + 1;
  end

  a_init_len :
  assert property (@(posedge clk) disable iff (!rst_n)
      sf_init_done == (since_reset >= (1 << `MHN_SF_ROW_W)));
  a_init_stays :
  assert property (@(posedge clk) disable iff (!rst_n) sf_init_done |=> sf_init_done);
  a_ready_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) sf_lk_ready |-> sf_init_done);
  a_no_read_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) l1_fire |-> sf_init_done);

  // LOOKUP HANDSHAKE AND RESULT TIMING
  a_res_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_lk_valid && sf_lk_ready |-> ##3 sf_res_valid && sf_res_trk == $past(
      trk_lk_trk, 3
  ) && sf_res_addr == $past(
      trk_lk_addr, 3
  ));
  a_res_has_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) sf_res_valid |-> $past(
      trk_lk_valid && sf_lk_ready, 3
  ));
  a_sweep_lowest :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_fire |-> !trk_lk_valid);

  // SAME-SET RULE
  a_same_set :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(l2_valid_reg && l3_valid_reg && l2_set == l3_set) &&
      !(l2_valid_reg && l4_valid_reg && l2_set == l4_set) &&
      !(l3_valid_reg && l4_valid_reg && l3_set == l4_set));

  // WRITE QUEUE ROOM FOR EVERY LOOKUP IN FLIGHT
  a_wq_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(wq_count) + 32'(l2_valid_reg) + 32'(l3_valid_reg) + 32'(l4_valid_reg) <= `MHN_SF_WQ_N);

  // UPDATE RULES (tracker side of the contract)
  a_upd_with_res :
  assert property (@(posedge clk) disable iff (!rst_n) trk_upd_valid |-> sf_res_valid);
  a_upd_miss_alloc :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_upd_valid && !sf_res_hit |-> sf_res_alloc_ok && trk_upd_line_valid);

  // RESULT CONSISTENCY
  a_way_range :
  assert property (@(posedge clk) disable iff (!rst_n) sf_res_valid |-> sf_res_way < `MHN_SF_WAYS);
  a_hit_no_victim :
  assert property (@(posedge clk) disable iff (!rst_n)
      sf_res_valid && sf_res_hit |-> !sf_res_victim_valid && sf_res_alloc_ok);
  a_owner_quar_excl :
  assert property (@(posedge clk) disable iff (!rst_n)
      sf_res_valid |-> !(sf_res_owner_valid && sf_res_owner_quar));
  a_presence_masked :
  assert property (@(posedge clk) disable iff (!rst_n) sf_res_valid |-> (sf_res_presence & $past(
      er_quarantined
  )) == '0 && (sf_res_victim_presence & $past(
      er_quarantined
  )) == '0);
  logic [`MHN_SF_WAYS-1:0] pinned_l4;
  always_ff @(posedge clk) pinned_l4 <= l3_pinned_reg;

  a_victim_unpinned :
  assert property (@(posedge clk) disable iff (!rst_n)
      sf_res_valid && !sf_res_hit && sf_res_alloc_ok |-> !pinned_l4[sf_res_way]);
  a_no_alloc_all_pinned :
  assert property (@(posedge clk) disable iff (!rst_n)
      sf_res_valid && !sf_res_hit |-> sf_res_alloc_ok == (pinned_l4 != '1));
  a_victim_addr :
  assert property (@(posedge clk) disable iff (!rst_n)
      sf_res_valid && sf_res_victim_valid |-> slice_of(
      sf_res_victim_addr
  ) == slice_id && sf_res_victim_addr[`MHN_SF_LINE_SET] == sf_res_addr[`MHN_SF_LINE_SET] &&
      sf_res_victim_addr[`MHN_SF_LINE_TAG] != sf_res_addr[`MHN_SF_LINE_TAG]);

  // RELEASE SWEEP AND POISON HAND-OFF
  a_rel_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n) er_rel_valid |-> !sf_rel_busy);
  a_rel_starts :
  assert property (@(posedge clk) disable iff (!rst_n) er_rel_valid |=> sf_rel_busy);
  a_rel_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) sf_rel_done |-> !sf_rel_busy && $past(
      sf_rel_busy
  ));
  a_rel_done_at_end :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(sf_rel_busy) |-> sf_rel_done);
  a_pz_busy :
  assert property (@(posedge clk) disable iff (!rst_n) sf_pz_valid |-> sf_rel_busy);
  a_pz_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      sf_pz_valid && !trk_pz_ready |=> sf_pz_valid && $stable(
      sf_pz_addr
  ));
  a_pz_slice :
  assert property (@(posedge clk) disable iff (!rst_n) sf_pz_valid |-> slice_of(
      sf_pz_addr
  ) == slice_id);

endmodule

module mhn_sf_wq_sva (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  enq_valid,
    input logic [              `MHN_SF_WQ_N-1:0] enq_sel,
    input logic [              `MHN_SF_WQ_N-1:0] valid_reg,
    input logic [`MHN_SF_WQ_N*`MHN_SF_SET_W-1:0] set_reg,
    input logic [             `MHN_SF_BANKS-1:0] bank_read,
    input logic                                  drain_valid,
    input logic [            `MHN_SF_BANK_W-1:0] drain_bank
);

  // ENQUEUE ALWAYS FINDS A SLOT
  a_enq_slot :
  assert property (@(posedge clk) disable iff (!rst_n) enq_valid |-> $onehot(enq_sel));

  // DRAIN NEVER TAKES THE BANK READ IN L1
  a_drain_bank :
  assert property (@(posedge clk) disable iff (!rst_n) drain_valid |-> !bank_read[drain_bank]);

  // AT MOST ONE QUEUED ROW PER SET
  logic duplicate;
  always_comb begin
    duplicate = 1'b0;
    for (int first = 0; first < `MHN_SF_WQ_N; first++) begin
      for (int second = first + 1; second < `MHN_SF_WQ_N; second++) begin
        if (valid_reg[first] && valid_reg[second] &&
            set_reg[first*`MHN_SF_SET_W+:`MHN_SF_SET_W] ==
            set_reg[second*`MHN_SF_SET_W+:`MHN_SF_SET_W]) begin
          duplicate = 1'b1;
        end
      end
    end
  end

  a_one_row_per_set :
  assert property (@(posedge clk) disable iff (!rst_n) !duplicate);

endmodule

module mhn_sf_release_sva (
    input logic clk,
    input logic rst_n,
    input logic pz_load,
    input logic pz_empty,
    input logic sweep_fire,
    input logic active_reg,
    input logic issued_reg
);

  // ONE SWEEP STEP WITH OWNED LINES AT A TIME
  a_pz_load_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pz_load |-> pz_empty);

  // SWEEP STEPS ONLY WHILE A RELEASE IS RUNNING
  a_sweep_active :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_fire |-> active_reg && !issued_reg);

endmodule

bind mhn_snoop_filter mhn_snoop_filter_sva u_sva (.*);
bind mhn_sf_release mhn_sf_release_sva u_sva (.*);
bind mhn_sf_wq mhn_sf_wq_sva u_sva (.*);
