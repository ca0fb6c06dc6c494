// Concurrent forms of the properties proved under dv/formal, bound into the units.

`include "mhn_defs.vh"

// ROUND-ROBIN ARBITER
module mhn_rr_arbiter_props_sva #(
    parameter int N = 128,
    parameter int W = 7
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] request,
    input logic         take,
    input logic         grant_valid,
    input logic [N-1:0] grant,
    input logic [W-1:0] grant_index
);

  // Other grants taken while each request has been held
  logic [W:0] waited[N];

  always_ff @(posedge clk) begin
    for (int i = 0; i < N; i++) begin
      if (!rst_n || !request[i] || (take && grant[i])) begin
        waited[i] <= '0;
      end else if (take && grant_valid && waited[i] != N) begin
        waited[i] <= waited[i] + 1'b1;
      end
    end
  end

  a_grant_shape :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      grant
  ) && (grant & ~request) == '0 && grant_valid == (request != '0));
  a_grant_index :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |-> grant[grant_index]);

  for (genvar i = 0; i < N; i++) begin : g_wait
    a_wait_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        request[i] && take && grant_valid && !grant[i] |-> int'(waited[i]) < N - 1);
  end

endmodule

// HAZARD CHAIN OF THE TRACKER
module mhn_tracker_chain_props_sva (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            trk_req_accept,
    input logic [          `MHN_TRK_W-1:0] alloc_index,
    input logic                            chained,
    input logic [          `MHN_TRK_N-1:0] request_match,
    input logic [          `MHN_TRK_N-1:0] victim_match,
    input logic                            victim_is_new,
    input logic                            victim_alloc,
    input logic                            sweep_alloc,
    input logic [          `MHN_TRK_W-1:0] spare_index,
    input logic [          `MHN_TRK_N-1:0] victim_head,
    input logic                            replay_any,
    input logic [          `MHN_TRK_N-1:0] replay_grant,
    input logic                            l4,
    input logic [          `MHN_TRK_W-1:0] l4_trk_reg,
    input logic [          `MHN_TRK_N-1:0] valid_reg,
    input logic [          `MHN_TRK_N-1:0] active_reg,
    input logic [          `MHN_TRK_N-1:0] head_reg,
    input logic [          `MHN_TRK_N-1:0] successor_valid_reg,
    input logic [`MHN_TRK_N*`MHN_TRK_W-1:0] successor_flat,
    input logic [          `MHN_TRK_N-1:0] lookup_pending_reg,
    input logic [          `MHN_TRK_N-1:0] lookup_busy_reg,
    input logic [          `MHN_TRK_N-1:0] lookup_done_reg,
    input logic [          `MHN_TRK_N-1:0] pull_reg,
    input logic [          `MHN_TRK_N-1:0] head_release,
    input logic [          `MHN_TRK_N-1:0] memory_write_outstanding_reg,
    input logic [          `MHN_TRK_N-1:0] forward_source_busy_reg,
    input logic                            mi_mw_done_valid,
    input logic [          `MHN_TRK_W-1:0] mi_mw_done_trk,
    input logic                            credit_release_fire,
    input logic [          `MHN_TRK_N-1:0] credit_release_grant,
    input logic [          `MHN_TRK_N-1:0] credit_release_pending_reg,
    input logic [`MHN_TRK_N*`MHN_LINE_W-1:0] addr_flat
);

  localparam int N = `MHN_TRK_N;
  localparam int TW = `MHN_TRK_W;

  function automatic logic [TW-1:0] successor_of(int i);
    return successor_flat[i*TW+:TW];
  endfunction

  function automatic logic [`MHN_LINE_W-1:0] line_of(int i);
    return addr_flat[i*`MHN_LINE_W+:`MHN_LINE_W];
  endfunction

  // Entry life from the allocation and retirement events, entries ahead on a line
  logic [N-1:0] alive;
  logic [N-1:0] older[N];
  logic [N-1:0] forward_last;
  logic [N-1:0] retire;
  logic [N-1:0] in_chain;
  logic back_entry;

  assign back_entry = victim_alloc || sweep_alloc;
  assign in_chain   = valid_reg & active_reg;

  always_comb begin
    for (int i = 0; i < N; i++) begin
      retire[i] = alive[i] && (
          (head_release[i] && !memory_write_outstanding_reg[i] && !forward_source_busy_reg[i]) ||
          (mi_mw_done_valid && mi_mw_done_trk == TW'(i) && (!active_reg[i] || head_release[i]) &&
           !forward_source_busy_reg[i]) ||
          (forward_last[i] && !forward_source_busy_reg[i] && !active_reg[i] &&
           !memory_write_outstanding_reg[i]));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alive <= '0;
      forward_last <= '0;
      for (int i = 0; i < N; i++) begin
        older[i] <= '0;
      end
    end else begin
      forward_last <= forward_source_busy_reg;
      for (int i = 0; i < N; i++) begin
        if (retire[i]) begin
          alive[i] <= 1'b0;
        end
        if (!active_reg[i] || head_release[i]) begin
          older[i] <= '0;
        end
      end
      if (trk_req_accept) begin
        alive[alloc_index] <= 1'b1;
        older[alloc_index] <= '0;
        for (int j = 0; j < N; j++) begin
          if (request_match[j] && in_chain[j] && !head_release[j]) begin
            older[j][alloc_index] <= 1'b1;
          end else if (!(!active_reg[j] || head_release[j])) begin
            older[j][alloc_index] <= 1'b0;
          end
        end
      end
      if (back_entry) begin
        alive[spare_index] <= 1'b1;
        for (int j = 0; j < N; j++) begin
          older[spare_index][j] <= victim_alloc && ((victim_match[j] && in_chain[j]) ||
                                                    (victim_is_new && alloc_index == TW'(j)));
          if (!(!active_reg[j] || head_release[j])) begin
            older[j][spare_index] <= 1'b0;
          end
        end
      end
    end
  end

  // Ordering, single head and links, per entry
  logic [N-1:0] order_broken;
  logic [N-1:0] second_head;
  logic [N-1:0] link_broken;

  always_comb begin
    for (int j = 0; j < N; j++) begin
      int predecessors;
      predecessors = 0;
      order_broken[j] = 1'b0;
      second_head[j] = 1'b0;
      for (int i = 0; i < N; i++) begin
        if (older[i][j] && (head_reg[j] || !in_chain[i])) begin
          order_broken[j] = 1'b1;
        end
        if (i != j && in_chain[i] && head_reg[i] && in_chain[j] && head_reg[j] && line_of(i) == line_of(j)) begin
          second_head[j] = 1'b1;
        end
        if (in_chain[i] && successor_valid_reg[i] && successor_of(i) == TW'(j)) begin
          predecessors++;
        end
      end
      link_broken[j] = in_chain[j] && (head_reg[j] ? predecessors != 0 : predecessors != 1);
    end
  end

  a_entry_life :
  assert property (@(posedge clk) disable iff (!rst_n) valid_reg == alive);
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(trk_req_accept && alive[alloc_index]) && !(back_entry && alive[spare_index]));
  a_arrival_order :
  assert property (@(posedge clk) disable iff (!rst_n) order_broken == '0);
  a_one_head_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) second_head == '0);
  a_chain_linked :
  assert property (@(posedge clk) disable iff (!rst_n) link_broken == '0);

  // Successors handed the line in the last cycle
  logic [N-1:0] handed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      handed <= '0;
    end else begin
      handed <= '0;
      for (int i = 0; i < N; i++) begin
        if (head_release[i] && successor_valid_reg[i]) begin
          handed[successor_of(i)] <= 1'b1;
        end
      end
    end
  end

  for (genvar i = 0; i < N; i++) begin : g_release
    a_release_at_once :
    assert property (@(posedge clk) disable iff (!rst_n) head_release[i] |=> !active_reg[i] && !head_reg[i]);
  end
  a_successor_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      (handed & ~(in_chain & head_reg & (lookup_pending_reg | lookup_busy_reg))) == '0);

  // Rules the proof assumes of the front end, the filter and the entry work
  a_alloc_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(trk_req_accept && back_entry && alloc_index == spare_index));
  a_accept_slot :
  assert property (@(posedge clk) disable iff (!rst_n) trk_req_accept |-> chained || !replay_any);
  a_replay_asks :
  assert property (@(posedge clk) disable iff (!rst_n)
      replay_any |-> (replay_grant & valid_reg & head_reg & lookup_pending_reg & ~lookup_busy_reg) != '0);
  a_l4_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) l4 |-> lookup_busy_reg[l4_trk_reg]);
  a_victim_head_unlooked :
  assert property (@(posedge clk) disable iff (!rst_n)
      victim_alloc |-> (victim_head & (lookup_busy_reg | lookup_done_reg | pull_reg)) == '0);
  a_work_of_live_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((memory_write_outstanding_reg | forward_source_busy_reg) & ~valid_reg) == '0);
  a_b_for_posted_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      mi_mw_done_valid |-> memory_write_outstanding_reg[mi_mw_done_trk]);
  a_credit_release_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      credit_release_fire |-> $onehot(credit_release_grant) && (credit_release_grant & ~credit_release_pending_reg) == '0);

endmodule

// LINK AND PROTOCOL CREDITS OF THE REQUEST INGRESS
module mhn_req_ingress_props_sva (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  s_req_flitv,
    input logic                  s_req_lcrdv,
    input logic [`MHN_CRD_W-1:0] crd_held_reg,
    input logic                  l0_valid_reg,
    input logic [           2:0] tail_count_reg,
    input logic                  l0_take,
    input logic                  sf_init_done,
    input logic                  ing_req_valid,
    input logic [ `MHN_RQ_W-1:0] ing_req,
    input logic                  trk_req_accept,
    input logic                  trk_pcrd_release
);

  localparam int SLOTS = `MHN_REQ_IN_CRD;

  // Credits at the sender, cycles idle since a take, credited requests not yet released
  int sender;
  int settled;
  int heads_due;
  logic initialized;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sender <= 0;
      settled <= 0;
      heads_due <= 0;
      initialized <= 1'b0;
    end else begin
      sender <= sender + int'(s_req_lcrdv) - int'(s_req_flitv);
      heads_due <= heads_due + int'(ing_req_valid && trk_req_accept && ing_req[`MHN_RQ_CREDITED]) -
          int'(trk_pcrd_release);
      initialized <= sf_init_done;
      if (l0_take) begin
        settled <= 0;
      end else if (initialized && settled != SLOTS) begin
        settled <= settled + 1;
      end
    end
  end

  a_credits_conserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(crd_held_reg) == sender + int'(s_req_lcrdv) + int'(l0_valid_reg) + int'(tail_count_reg));
  a_take_returns :
  assert property (@(posedge clk) disable iff (!rst_n) l0_take |=> s_req_lcrdv);
  a_idle_holds_all :
  assert property (@(posedge clk) disable iff (!rst_n) settled == SLOTS |-> int'(crd_held_reg) == SLOTS);
  a_release_of_credited :
  assert property (@(posedge clk) disable iff (!rst_n) trk_pcrd_release |-> heads_due > 0);

endmodule

module mhn_req_credit_props_sva (
    input logic                   clk,
    input logic                   rst_n,
    input logic [`MHN_SLOT_N-1:0] er_node_valid,
    input logic [`MHN_SLOT_N-1:0] er_quarantined,
    input logic                   grant_issue,
    input logic                   free_idx,
    input logic                   use_valid,
    input logic                   use_idx,
    input logic                   expired_take,
    input logic                   expired_idx,
    input logic [`MHN_SLOT_N-1:0] slot_off,
    input logic [`MHN_PCRD_MAX-1:0] src_off,
    input logic                   hold_valid,
    input logic                   hold_idx,
    input logic [            2:0] state_reg       [`MHN_PCRD_MAX],
    input logic [           12:0] owed_reg        [ `MHN_SLOT_N],
    input logic [`MHN_SLOT_W-1:0] cand_slot_reg,
    input logic [            1:0] busy_count
);

  localparam logic [2:0] GS_FREE = 3'd0;
  localparam logic [2:0] GS_WAIT = 3'd3;

  // Grant slots issued and neither spent, reclaimed nor ended with their slot
  logic [`MHN_PCRD_MAX-1:0] out;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out <= '0;
    end else begin
      for (int i = 0; i < `MHN_PCRD_MAX; i++) begin
        if ((use_valid && use_idx == i[0] && state_reg[i] == GS_WAIT) || (expired_take && expired_idx == i[0]) ||
            (state_reg[i] == GS_WAIT && src_off[i] && !(hold_valid && hold_idx == i[0]))) begin
          out[i] <= 1'b0;
        end
        if (grant_issue && free_idx == i[0]) begin
          out[i] <= 1'b1;
        end
      end
    end
  end

  for (genvar i = 0; i < `MHN_PCRD_MAX; i++) begin : g_slot
    a_slot_accounted :
    assert property (@(posedge clk) disable iff (!rst_n) out[i] == (state_reg[i] != GS_FREE));
  end
  a_busy_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(busy_count) == $countones(out));
  a_use_of_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) use_valid |-> state_reg[use_idx] == GS_WAIT);
  a_issue_to_free :
  assert property (@(posedge clk) disable iff (!rst_n) grant_issue |-> !out[free_idx]);
  a_issue_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_issue |-> owed_reg[cand_slot_reg] != 0 && er_node_valid[cand_slot_reg] && !er_quarantined[cand_slot_reg] &&
      !slot_off[cand_slot_reg]);

endmodule

// UNIQUE GRANTS OF THE PROTOCOL ENGINE
module mhn_proto_engine_props_sva (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     sf_res_hit,
    input logic [ `MHN_CSLOT_N-1:0] sf_res_presence,
    input logic                     sf_res_owner_valid,
    input logic [ `MHN_CSLOT_W-1:0] sf_res_owner,
    input logic                     trk_pe_valid,
    input logic [   `MHN_TRK_W-1:0] trk_pe_trk,
    input logic [`MHN_REQ_OP_W-1:0] trk_pe_opcode,
    input logic [  `MHN_SLOT_W-1:0] trk_pe_slot,
    input logic                     trk_pe_pull,
    input logic                     trk_pe_bi_valid,
    input logic [   `MHN_TRK_W-1:0] trk_pe_bi_trk,
    input logic                     pe_redo,
    input logic                     pe_upd_valid,
    input logic [ `MHN_CSLOT_N-1:0] pe_upd_presence,
    input logic                     pe_upd_owner_valid,
    input logic [ `MHN_CSLOT_W-1:0] pe_upd_owner,
    input logic                     pe_snp_valid,
    input logic [ `MHN_CSLOT_N-1:0] pe_snp_targets,
    input logic                     pe_l4_valid,
    input logic [    `MHN_ST_W-1:0] pe_l4_grant,
    input logic                     pe_cmp_valid,
    input logic [    `MHN_ST_W-1:0] pe_cmp_grant,
    input logic                     se_done_valid,
    input logic [   `MHN_TRK_W-1:0] se_done_trk
);

  localparam int CN = `MHN_CSLOT_N;

  // L4 decision terms
  logic          requester_caching;
  logic [CN-1:0] requester_bit;
  logic [CN-1:0] others;
  logic          update_sole;
  logic          others_snooped;
  logic          sole_at_l4;
  logic          stash_pull;

  assign requester_caching = trk_pe_slot < CN;
  assign requester_bit = requester_caching ? CN'(1) << trk_pe_slot[`MHN_CSLOT_W-1:0] : '0;
  assign others = sf_res_presence & ~requester_bit;
  assign update_sole = pe_upd_valid && pe_upd_presence == requester_bit && pe_upd_owner_valid &&
      pe_upd_owner == trk_pe_slot[`MHN_CSLOT_W-1:0];
  assign others_snooped = (others & ~(pe_snp_valid ? pe_snp_targets : '0)) == '0;
  assign sole_at_l4 = (!requester_caching || update_sole) && others_snooped;
  assign stash_pull = trk_pe_pull && (trk_pe_opcode == `MHN_OP_WRITE_UNIQUE_FULL_STASH ||
      trk_pe_opcode == `MHN_OP_WRITE_UNIQUE_PTL_STASH);

  // L4 decision of each entry with a snoop job
  logic [`MHN_TRK_N-1:0] sole;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sole <= '0;
    end else begin
      if (trk_pe_valid && !pe_redo && pe_snp_valid) begin
        sole[trk_pe_trk] <= sole_at_l4;
      end
      if (trk_pe_bi_valid) begin
        sole[trk_pe_bi_trk] <= 1'b0;
      end
    end
  end

  a_owner_present :
  assert property (@(posedge clk) disable iff (!rst_n)
      sf_res_hit && sf_res_owner_valid |-> sf_res_presence[sf_res_owner]);
  a_pull_finds_line_invalid :
  assert property (@(posedge clk) disable iff (!rst_n) trk_pe_valid && stash_pull |-> !sf_res_hit);
  a_unique_at_l4_sole :
  assert property (@(posedge clk) disable iff (!rst_n)
      pe_l4_valid && (pe_l4_grant == `MHN_ST_UC || pe_l4_grant == `MHN_ST_UC_PD) |-> sole_at_l4);
  a_unique_after_snoop_sole :
  assert property (@(posedge clk) disable iff (!rst_n)
      pe_cmp_valid && (pe_cmp_grant == `MHN_ST_UC || pe_cmp_grant == `MHN_ST_UC_PD) |-> sole[se_done_trk]);

endmodule

// READ IDS OF THE MEMORY INTERFACE
module mhn_mi_read_props_sva (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     trk_mr_valid,
    input logic [   `MHN_TRK_W-1:0] trk_mr_trk,
    input logic                     mi_mr_done_valid,
    input logic [   `MHN_TRK_W-1:0] mi_mr_done_trk,
    input logic                     m_axi_arvalid,
    input logic                     m_axi_arready,
    input logic [`MHN_AXI_ID_W-1:0] m_axi_arid,
    input logic                     m_axi_rvalid,
    input logic                     m_axi_rready,
    input logic [`MHN_AXI_ID_W-1:0] m_axi_rid,
    input logic [     `MHN_TRK_W:0] read_queue_count,
    input logic [              3:0] head_count,
    input logic                     table_read_reg,
    input logic [`MHN_AXI_ID_N-1:0] id_busy_reg,
    input logic [   `MHN_TRK_W-1:0] id_trk_reg      [`MHN_AXI_ID_N],
    input logic                     r_valid_reg,
    input logic [`MHN_AXI_ID_W-1:0] r_id_reg,
    input logic [   `MHN_TRK_W-1:0] read_queue_trk_reg [`MHN_TRK_N],
    input logic [   `MHN_TRK_W-1:0] read_queue_read_ptr,
    input logic [   `MHN_TRK_W-1:0] head_trk_reg       [8],
    input logic [              2:0] head_read_ptr,
    input logic [   `MHN_TRK_W-1:0] table_read_trk_reg,
    input logic [`MHN_AXI_ID_N-1:0] id_beat_reg
);

  // Reads of each tracker entry, and issued IDs with their beats
  logic [`MHN_TRK_N-1:0] requested;
  logic [`MHN_AXI_ID_N-1:0] issued;
  logic [`MHN_AXI_ID_N-1:0] second_beat;
  logic ar_handshake;
  logic r_handshake;

  assign ar_handshake = m_axi_arvalid && m_axi_arready;
  assign r_handshake  = m_axi_rvalid && m_axi_rready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      requested   <= '0;
      issued      <= '0;
      second_beat <= '0;
    end else begin
      if (mi_mr_done_valid) begin
        requested[mi_mr_done_trk] <= 1'b0;
      end
      if (trk_mr_valid) begin
        requested[trk_mr_trk] <= 1'b1;
      end
      if (r_handshake) begin
        second_beat[m_axi_rid] <= 1'b1;
        if (second_beat[m_axi_rid]) begin
          issued[m_axi_rid] <= 1'b0;
        end
      end
      if (ar_handshake) begin
        issued[m_axi_arid]      <= 1'b1;
        second_beat[m_axi_arid] <= 1'b0;
      end
    end
  end

  a_read_once_per_entry :
  assert property (@(posedge clk) disable iff (!rst_n) trk_mr_valid |-> !requested[trk_mr_trk]);
  a_beat_for_issued_id :
  assert property (@(posedge clk) disable iff (!rst_n) r_handshake |-> issued[m_axi_rid]);
  a_ar_id_free :
  assert property (@(posedge clk) disable iff (!rst_n) ar_handshake |-> !issued[m_axi_arid]);
  a_done_requested :
  assert property (@(posedge clk) disable iff (!rst_n) mi_mr_done_valid |-> requested[mi_mr_done_trk]);
  a_ids_within_reads :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(issued) <= $countones(requested));

  // Every read is queued, in a table read, holding an ID or reported done, and only once
  int placed;
  logic [`MHN_TRK_N-1:0] id_holder;
  logic twice;

  always_comb begin
    placed = int'(read_queue_count) + int'(head_count) + int'(table_read_reg) + int'(mi_mr_done_valid);
    id_holder = '0;
    twice = 1'b0;
    for (int i = 0; i < `MHN_AXI_ID_N; i++) begin
      if (id_busy_reg[i]) begin
        placed++;
        twice = twice || id_holder[id_trk_reg[i]];
        id_holder[id_trk_reg[i]] = 1'b1;
      end
    end
  end

  a_reads_placed :
  assert property (@(posedge clk) disable iff (!rst_n) placed == $countones(requested));
  a_id_per_read :
  assert property (@(posedge clk) disable iff (!rst_n) !twice && (id_holder & ~requested) == '0);
  a_ar_holds_id :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> id_busy_reg[m_axi_arid]);
  a_beat_finds_id :
  assert property (@(posedge clk) disable iff (!rst_n) r_valid_reg |-> id_busy_reg[r_id_reg]);
  a_issued_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (issued & ~id_busy_reg) == '0);

  // Each read in one place, which names a requested entry
  logic place_unrequested;
  logic place_shared;

  logic [`MHN_TRK_N-1:0] seen;

  always_comb begin
    seen = '0;
    place_unrequested = 1'b0;
    place_shared = 1'b0;
    for (int i = 0; i < `MHN_TRK_N + 8 + `MHN_AXI_ID_N + 2; i++) begin
      logic held;
      logic [`MHN_TRK_W-1:0] entry;
      if (i < `MHN_TRK_N) begin
        held  = ((i - int'(read_queue_read_ptr)) & (`MHN_TRK_N - 1)) < int'(read_queue_count);
        entry = read_queue_trk_reg[i];
      end else if (i < `MHN_TRK_N + 8) begin
        held  = ((i - `MHN_TRK_N - int'(head_read_ptr)) & 7) < int'(head_count);
        entry = head_trk_reg[i-`MHN_TRK_N];
      end else if (i < `MHN_TRK_N + 8 + `MHN_AXI_ID_N) begin
        held  = id_busy_reg[i-`MHN_TRK_N-8];
        entry = id_trk_reg[i-`MHN_TRK_N-8];
      end else if (i == `MHN_TRK_N + 8 + `MHN_AXI_ID_N) begin
        held  = table_read_reg;
        entry = table_read_trk_reg;
      end else begin
        held  = mi_mr_done_valid;
        entry = mi_mr_done_trk;
      end
      if (held) begin
        place_unrequested |= !requested[entry];
        place_shared |= seen[entry];
        seen[entry] = 1'b1;
      end
    end
  end

  a_read_placed_once :
  assert property (@(posedge clk) disable iff (!rst_n) !place_unrequested && !place_shared);
  a_queue_bounds :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(read_queue_count) <= `MHN_TRK_N && int'(head_count) + int'(table_read_reg) <= 8);

  // Beats of each busy ID: its AR waits, or the memory owes beats, or a beat
  // sits in the R stage
  logic [`MHN_AXI_ID_N-1:0] beats_agree;

  always_comb begin
    for (int i = 0; i < `MHN_AXI_ID_N; i++) begin
      logic ar_waits;
      logic in_r;
      ar_waits = m_axi_arvalid && int'(m_axi_arid) == i;
      in_r = r_valid_reg && int'(r_id_reg) == i;
      if (!id_busy_reg[i]) begin
        beats_agree[i] = !issued[i] && !in_r;
      end else if (ar_waits) begin
        beats_agree[i] = !issued[i] && !in_r && !id_beat_reg[i];
      end else if (!issued[i]) begin
        beats_agree[i] = in_r && id_beat_reg[i];
      end else if (!second_beat[i]) begin
        beats_agree[i] = !in_r && !id_beat_reg[i];
      end else begin
        beats_agree[i] = in_r != id_beat_reg[i];
      end
    end
  end

  a_id_beats_agree :
  assert property (@(posedge clk) disable iff (!rst_n) beats_agree == '1);

endmodule

// LINE OWNERS IN THE DATA BUFFER FILL PATH
module mhn_db_fill_props_sva (
    input logic                    clk,
    input logic                    rst_n,
    input logic [  `MHN_TRK_N-1:0] line_clear,
    input logic                    mi_fill_valid,
    input logic [  `MHN_TRK_W-1:0] mi_fill_line,
    input logic                    fs_valid_reg,
    input logic                    fs_live_reg,
    input logic [    `MHN_TRK_W:0] fs_row,
    input logic                    fill_to_store,
    input logic [2*`MHN_TRK_N-1:0] parked_reg,
    input logic                    store_merge,
    input logic [    `MHN_TRK_W:0] store_pick_row
);

  localparam int N = `MHN_TRK_N;

  // Owner of each line, counted by its clears, and the owner each fill and
  // parked row came for
  logic [N-1:0] owner;
  logic fs_owner;
  logic [2*N-1:0] park_owner;
  logic [2*N-1:0] parked_stale;
  logic [`MHN_TRK_W-1:0] fs_line;

  assign fs_line = fs_row[`MHN_TRK_W:1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owner <= '0;
    end else begin
      owner <= owner ^ line_clear;
    end
    if (mi_fill_valid) begin
      fs_owner <= owner[mi_fill_line];
    end
    if (fill_to_store) begin
      park_owner[fs_row] <= owner[fs_line];
    end
  end

  always_comb begin
    for (int r = 0; r < 2 * N; r++) begin
      parked_stale[r] = parked_reg[r] && park_owner[r] != owner[r/2];
    end
  end

  a_fill_current_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      fs_valid_reg && fs_live_reg |-> fs_owner == owner[fs_line]);
  a_parked_current_owner :
  assert property (@(posedge clk) disable iff (!rst_n) parked_stale == '0);
  a_park_free_row :
  assert property (@(posedge clk) disable iff (!rst_n) fill_to_store |-> !parked_reg[fs_row]);
  a_merge_parked_row :
  assert property (@(posedge clk) disable iff (!rst_n) store_merge |-> parked_reg[store_pick_row]);

endmodule

// LINE OWNERS IN THE DATA BUFFER BEAT HOLD
module mhn_db_hold_props_sva (
    input logic                  clk,
    input logic                  rst_n,
    input logic [`MHN_TRK_N-1:0] line_clear,
    input logic [`MHN_TRK_W-1:0] head_line,
    input logic                  hold,
    input logic                  release_start,
    input logic [`MHN_TRK_N-1:0] held_reg,
    input logic                  landing_valid_reg,
    input logic [`MHN_TRK_W-1:0] landing_line_reg,
    input logic                  release_valid_reg,
    input logic [`MHN_TRK_W-1:0] release_line_reg,
    input logic                  release_valid,
    input logic                  release_go
);

  localparam int N = `MHN_TRK_N;

  // Owner of each line, and the owner each held beat, landing row and
  // release came for
  logic [N-1:0] owner;
  logic [N-1:0] held_owner;
  logic landing_owner;
  logic release_owner;
  logic [N-1:0] held_stale;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owner <= '0;
    end else begin
      owner <= owner ^ line_clear;
    end
    if (hold) begin
      held_owner[head_line] <= owner[head_line];
    end
    if (release_start) begin
      landing_owner <= held_owner[head_line];
    end
    if (landing_valid_reg) begin
      release_owner <= landing_owner;
    end
  end

  always_comb begin
    for (int l = 0; l < N; l++) begin
      held_stale[l] = held_reg[l] && held_owner[l] != owner[l];
    end
  end

  a_held_current_owner :
  assert property (@(posedge clk) disable iff (!rst_n) held_stale == '0);
  a_landing_current_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      landing_valid_reg |-> landing_owner == owner[landing_line_reg]);
  a_release_current_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_valid_reg |-> release_owner == owner[release_line_reg]);
  a_release_of_held :
  assert property (@(posedge clk) disable iff (!rst_n) release_start |-> held_reg[head_line]);
  a_go_with_release :
  assert property (@(posedge clk) disable iff (!rst_n) release_go |-> release_valid);

endmodule

bind mhn_rr_arbiter mhn_rr_arbiter_props_sva #(
    .N(N),
    .W(W)
) u_formal_props (.*);

bind mhn_tracker mhn_tracker_chain_props_sva u_chain_props (.*);
bind mhn_proto_engine mhn_proto_engine_props_sva u_formal_props (.*);
bind mhn_mi_read mhn_mi_read_props_sva u_formal_props (.*);
bind mhn_req_ingress mhn_req_ingress_props_sva u_formal_props (.*);
bind mhn_req_credit mhn_req_credit_props_sva u_formal_props (.*);
bind mhn_db_fill mhn_db_fill_props_sva u_formal_props (.*);
bind mhn_db_hold mhn_db_hold_props_sva u_formal_props (.*);
