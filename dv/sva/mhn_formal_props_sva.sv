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
    input logic [`MHN_AXI_ID_W-1:0] m_axi_rid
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

endmodule

bind mhn_rr_arbiter mhn_rr_arbiter_props_sva #(
    .N(N),
    .W(W)
) u_formal_props (.*);

bind mhn_proto_engine mhn_proto_engine_props_sva u_formal_props (.*);
bind mhn_mi_read mhn_mi_read_props_sva u_formal_props (.*);
