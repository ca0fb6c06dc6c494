// Bound checker of the stash unit.

`include "mhn_defs.vh"

module mhn_stash_unit_sva (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    trk_st_valid,
    input logic                    st_rsp_valid,
    input logic                    st_snp_valid,
    input logic [`MHN_CSLOT_N-1:0] st_snp_targets,
    input logic                    st_fu_valid,
    input logic                    st_cmp_valid,
    input logic                    se_done_valid
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_comp_first :
  assert property (trk_st_valid |-> st_rsp_valid);
  a_one_stashee :
  assert property (st_snp_valid |-> $onehot(st_snp_targets));
  a_offer_or_done :
  assert property (st_snp_valid |-> !st_fu_valid);
  a_cmp_needs_done :
  assert property (st_cmp_valid |-> se_done_valid);

endmodule

bind mhn_stash_unit mhn_stash_unit_sva u_sva (.*);
