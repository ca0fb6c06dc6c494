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
    input logic                        sf_res_victim_owner_valid,
    input logic                        sf_res_victim_owner_quar,
    input logic [    `MHN_CSLOT_W-1:0] sf_res_victim_owner,
    input logic                        trk_upd_valid,
    input logic                        trk_upd_line_valid,
    input logic                        er_rel_valid,
    input logic                        sf_rel_busy,
    input logic                        sf_rel_done,
    input logic                        sf_pz_valid,
    input logic [     `MHN_LINE_W-1:0] sf_pz_addr,
    input logic [    `MHN_CSLOT_W-1:0] sf_pz_slot,
    input logic                        trk_pz_ready,
    input logic                        sf_flt_valid,
    input logic [      `MHN_FLT_W-1:0] sf_flt,
    // internal state
    input logic                        lk_fire,
    input logic [   `MHN_SF_SET_W-1:0] lk_set,
    input logic [   `MHN_SF_BANKS-1:0] lk_read,
    input logic                        sweep_hold,
    input logic [   `MHN_SF_SET_W-1:0] sweep_set,
    input logic                        ahead_hold,
    input logic [   `MHN_SF_SET_W-1:0] ahead_set,
    input logic [   `MHN_SF_BANKS-1:0] sweep_bank,
    input logic [    `MHN_CSLOT_W-1:0] sweep_slot,
    input logic                        sweep_read,
    input logic                        sweep_write,
    input logic                        wq_sweep_hit,
    input logic [   `MHN_SF_BANKS-1:0] wq_drain_bank_we,
    input logic                        l2_valid_reg,
    input logic                        l3_valid_reg,
    input logic                        l4_valid_reg,
    input logic [   `MHN_SF_SET_W-1:0] l2_set,
    input logic [   `MHN_SF_SET_W-1:0] l3_set,
    input logic [   `MHN_SF_SET_W-1:0] l4_set,
    input logic [    `MHN_SF_WAYS-1:0] l3_pinned_reg,
    input logic                        l3_held_valid_reg,
    input logic [   `MHN_SF_WAY_W-1:0] l3_held_way_reg,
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
  assert property (@(posedge clk) disable iff (!rst_n) lk_fire || sweep_read || sweep_write |->
      sf_init_done);

  // LOOKUP HANDSHAKE AND RESULT TIMING
  a_res_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_lk_valid && sf_lk_ready |-> ##3 sf_res_valid && sf_res_trk == $past(
      trk_lk_trk, 3
  ) && sf_res_addr == $past(
      trk_lk_addr, 3
  ));
  // A reset drops the lookups in flight, so no result comes in the three
  // cycles after it.
  logic [2:0] rst_history;
  always_ff @(posedge clk) rst_history <= {rst_history[1:0], rst_n};

  a_res_has_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) sf_res_valid |-> &rst_history && $past(
      trk_lk_valid && sf_lk_ready, 3
  ));

  // SAME-SET RULE
  a_same_set :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(l2_valid_reg && l3_valid_reg && l2_set == l3_set) &&
      !(l2_valid_reg && l4_valid_reg && l2_set == l4_set) &&
      !(l3_valid_reg && l4_valid_reg && l3_set == l4_set));

  // RELEASE SWEEP AGAINST LOOKUPS
  // The sweep uses a bank only in a cycle that no lookup read or queued
  // write uses, reads its set with no lookup to it in flight and no row for
  // it queued, and no lookup enters L1 for the set it holds.
  a_sweep_read_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      sweep_read |-> (sweep_bank & (lk_read | wq_drain_bank_we)) == '0);
  a_sweep_write_bus :
  assert property (@(posedge clk) disable iff (!rst_n)
      sweep_write |-> (sweep_bank & lk_read) == '0 && wq_drain_bank_we == '0);
  a_sweep_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(sweep_read && sweep_write));
  a_sweep_read_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      sweep_read |-> !wq_sweep_hit && !(l2_valid_reg && l2_set == sweep_set) &&
      !(l3_valid_reg && l3_set == sweep_set) && !(l4_valid_reg && l4_set == sweep_set));
  a_sweep_set_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      lk_fire |-> !(sweep_hold && lk_set == sweep_set) && !(ahead_hold && lk_set == ahead_set));
  a_sweep_set_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_hold |-> $onehot(
      sweep_bank
  ) &&
      sweep_bank == (8'b1 << (sweep_set[2:0] ^ sweep_set[5:3] ^ sweep_set[8:6] ^ sweep_set[11:9])));

  // WRITE QUEUE ROOM FOR EVERY LOOKUP IN FLIGHT
  a_wq_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(wq_count) + 32'(l2_valid_reg) + 32'(l3_valid_reg) + 32'(l4_valid_reg) <= `MHN_SF_WQ_N);

  // UPDATE RULES (tracker side of the contract)
  a_upd_with_res :
  assert property (@(posedge clk) disable iff (!rst_n) trk_upd_valid |-> sf_res_valid);
  // A miss writes a new line, or frees the victim's way a stash takes.
  a_upd_miss_alloc :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_upd_valid && !sf_res_hit |-> sf_res_alloc_ok && (trk_upd_line_valid || sf_res_victim_valid));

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

  // A quarantined victim owner is flagged, so its line gets poisoned
  logic [`MHN_CSLOT_N-1:0] quarantined_l3;
  always_ff @(posedge clk) quarantined_l3 <= er_quarantined;

  a_victim_owner_quar :
  assert property (@(posedge clk) disable iff (!rst_n)
      sf_res_valid |-> sf_res_victim_owner_quar == (sf_res_victim_valid &&
      sf_res_victim_owner_valid && quarantined_l3[sf_res_victim_owner]));

  logic [`MHN_SF_WAYS-1:0] pinned_l4;
  always_ff @(posedge clk) pinned_l4 <= l3_pinned_reg;

  a_victim_unpinned :
  assert property (@(posedge clk) disable iff (!rst_n)
      sf_res_valid && !sf_res_hit && sf_res_alloc_ok |-> !pinned_l4[sf_res_way]);
  logic                     held_l4;
  logic [`MHN_SF_WAY_W-1:0] held_way_l4;
  always_ff @(posedge clk) begin
    held_l4     <= l3_held_valid_reg;
    held_way_l4 <= l3_held_way_reg;
  end

  // The way a lookup's entry holds is its way on a miss, and it is invalid.
  a_held_way :
  assert property (@(posedge clk) disable iff (!rst_n)
      sf_res_valid && !sf_res_hit && held_l4 |-> sf_res_alloc_ok && sf_res_way == held_way_l4 &&
      !sf_res_victim_valid);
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
  // A reset ends a sweep with no done pulse.
  a_rel_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) sf_rel_done |-> !sf_rel_busy && $past(
      rst_n
  ) && $past(
      sf_rel_busy
  ));
  a_rel_done_at_end :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $fell(
      sf_rel_busy
  ) |-> sf_rel_done);
  a_pz_busy :
  assert property (@(posedge clk) disable iff (!rst_n) sf_pz_valid |-> sf_rel_busy);
  a_pz_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      sf_pz_valid && !trk_pz_ready |=> sf_pz_valid && $stable(
      sf_pz_addr
  ) && $stable(
      sf_pz_slot
  ));
  a_pz_slot :
  assert property (@(posedge clk) disable iff (!rst_n) sf_pz_valid |-> sf_pz_slot == sweep_slot);

  // OWNER_LOST RECORD FOR EVERY HAND-OFF
  a_flt_after_take :
  assert property (@(posedge clk) disable iff (!rst_n) sf_flt_valid == ($past(
      rst_n
  ) && $past(
      sf_pz_valid && trk_pz_ready
  )));
  a_flt_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      sf_flt_valid |-> sf_flt[`MHN_FLT_CLASS] == `MHN_FC_OWNER_LOST &&
      sf_flt[`MHN_FLT_ADDR] == {$past(
      sf_pz_addr
  ), 6'd0} && !sf_flt[`MHN_FLT_TRKV] && sf_flt[`MHN_FLT_TRK] == '0 && sf_flt[`MHN_FLT_TXN] == '0 &&
      sf_flt[`MHN_FLT_OPCODE] == '0);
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
    input logic                                  drain_hold,
    input logic [             `MHN_SF_BANKS-1:0] drain_bank_we,
    input logic [`MHN_SF_WQ_N*`MHN_SF_BANKS-1:0] bank_reg
);

  // ENQUEUE ALWAYS FINDS A SLOT
  a_enq_slot :
  assert property (@(posedge clk) disable iff (!rst_n) enq_valid |-> $onehot(enq_sel));

  // ONE DRAIN A CYCLE, NEVER TO THE BANK READ IN L1
  a_drain_bank :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      drain_bank_we
  ) && (drain_bank_we & bank_read) == '0);
  a_drain_hold :
  assert property (@(posedge clk) disable iff (!rst_n) drain_hold |-> drain_bank_we == '0);

  // A DRAIN IS LOST ONLY WHEN EVERY QUEUED ROW SITS IN THE BANK READ
  logic [`MHN_SF_BANKS-1:0] queued_banks;
  always_comb begin
    queued_banks = '0;
    for (int entry = 0; entry < `MHN_SF_WQ_N; entry++) begin
      if (valid_reg[entry]) queued_banks |= bank_reg[entry*`MHN_SF_BANKS+:`MHN_SF_BANKS];
    end
  end

  a_drain_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      !drain_hold && (queued_banks & ~bank_read) != '0 |-> drain_bank_we != '0);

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
    input logic                     clk,
    input logic                     rst_n,
    input logic [              2:0] state_reg,
    input logic [`MHN_SF_SET_W-1:0] set_reg,
    input logic                     sweep_read,
    input logic                     sweep_write,
    input logic                     handoff_load,
    input logic                     handoff_empty,
    input logic                     set_ready,
    input logic                     er_rel_valid
);

  // HAND-OFF LOADS ONLY INTO AN EMPTY BUFFER
  a_load_empty :
  assert property (@(posedge clk) disable iff (!rst_n) handoff_load |-> handoff_empty);

  // EVERY SET IS VISITED IN ORDER
  a_set_step :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && state_reg != 3'd0 && $past(
      state_reg
  ) != 3'd0 && set_reg != $past(
      set_reg
  ) |-> set_reg == $past(
      set_reg
  ) + 1'b1);
  a_start_at_zero :
  assert property (@(posedge clk) disable iff (!rst_n) er_rel_valid && state_reg == 3'd0 |=>
      set_reg == '0);

  // PROGRESS
  // A set that is not waiting for the hand-off buffer or for the tracker's
  // kept entries is done within a bound set by the urgency wait, the
  // same-set wait and queued rows of its bank.
  int unsigned on_set;
  always_ff @(posedge clk) begin
    if (!rst_n || state_reg == 3'd0 || set_reg != $past(
            set_reg
        ) || (state_reg == 3'd1 && !set_ready))
      on_set <= 0;
    else on_set <= on_set + 1;
  end

  a_set_progress :
  assert property (@(posedge clk) disable iff (!rst_n) on_set < 128);

endmodule

module mhn_sf_handoff_sva (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    load_valid,
    input logic                    empty,
    input logic [`MHN_SF_WAYS-1:0] mask_reg,
    input logic                    take
);

  // THE HEAD LEAVES ONLY WHEN TAKEN
  a_load_empty :
  assert property (@(posedge clk) disable iff (!rst_n) load_valid |-> empty);
  a_take_one :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && !$past(
      load_valid
  ) && !$past(
      take
  ) |-> mask_reg == $past(
      mask_reg
  ));
  a_take_removes :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $past(
      take
  ) |-> $countones(
      mask_reg
  ) + 1 == $countones(
      $past(mask_reg)
  ));

endmodule

bind mhn_snoop_filter mhn_snoop_filter_sva u_sva (.*);
bind mhn_sf_release mhn_sf_release_sva u_sva (.*);
bind mhn_sf_wq mhn_sf_wq_sva u_sva (.*);
bind mhn_sf_handoff mhn_sf_handoff_sva u_sva (.*);
