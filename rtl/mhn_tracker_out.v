// Tracker outputs: snoop jobs, memory reads and writes, data sends, RSP flits and the atomics ALU.

`include "mhn_defs.vh"

module mhn_tracker_out (
    input  wire                                clk,
    input  wire                                rst_n,
    input  wire [              `MHN_NID_W-1:0] home_nid,
    // L4 decision
    input  wire                                l4_go,
    input  wire [              `MHN_TRK_W-1:0] lk4_trk_reg,
    input  wire                                l4_oq,
    input  wire                                st_path,
    input  wire                                r4_block_reg,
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
    output wire [                         1:0] trk_ds_resp_err,
    // memory interface
    output wire                                trk_mr_valid,
    output wire [              `MHN_TRK_W-1:0] trk_mr_trk,
    output wire [             `MHN_LINE_W-1:0] trk_mr_addr,
    output wire                                trk_mr_ct,
    output wire [              `MHN_NID_W-1:0] trk_mr_tgt,
    output wire [              `MHN_TXN_W-1:0] trk_mr_txn,
    output wire [               `MHN_ST_W-1:0] trk_mr_resp,
    output wire                                trk_mw_valid,
    output wire [              `MHN_TRK_W-1:0] trk_mw_trk,
    output wire [             `MHN_LINE_W-1:0] trk_mw_addr,
    output wire                                trk_mw_poison_all,
    output wire                                trk_mw_owes_resp,
    // atomics
    input  wire                                at_slot_avail,
    output wire                                trk_at_alloc_valid,
    output wire [              `MHN_TRK_W-1:0] trk_at_alloc_trk,
    output wire [           `MHN_REQ_OP_W-1:0] trk_at_opcode,
    output wire [                         5:0] trk_at_offset,
    output wire [                         2:0] trk_at_size,
    output wire                                trk_at_exec_valid,
    output wire [              `MHN_TRK_W-1:0] trk_at_exec_trk,
    // RSP out
    input  wire                                ing_rsp_valid,
    input  wire [              `MHN_RSP_W-1:0] ing_rsp_flit,
    output wire                                trk_ing_rsp_ready,
    output wire                                m_rsp_flitv,
    output wire [              `MHN_RSP_W-1:0] m_rsp_flit,
    input  wire                                m_rsp_lcrdv,
    // posted-write check
    output wire [             `MHN_LINE_W-1:0] check_addr,
    input  wire [              `MHN_TRK_N-1:0] cam_chk,
    input  wire [              `MHN_TRK_N-1:0] wr_any,
    input  wire [              `MHN_TRK_N-1:0] rd_block,
    input  wire                                pz_alloc,
    input  wire [             `MHN_LINE_W-1:0] sf_pz_addr,
    input  wire [              `MHN_TRK_N-1:0] wr_settled,
    input  wire                                mi_mw_done_valid,
    input  wire [              `MHN_TRK_W-1:0] mi_mw_done_trk,
    input  wire [              `MHN_TRK_N-1:0] mi_mw_rewrite,
    // forwarding from posted lines
    input  wire [              `MHN_TRK_N-1:0] newest_reg,
    input  wire [              `MHN_TRK_N-1:0] whole,
    input  wire [              `MHN_TRK_N-1:0] nofwd_reg,
    input  wire [              `MHN_TRK_N-1:0] wup_reg,
    input  wire [              `MHN_TRK_N-1:0] dslv_reg,
    input  wire [   `MHN_TRK_N*`MHN_TRK_W-1:0] dsl_flat,
    // entry state
    input  wire [              `MHN_TRK_N-1:0] valid_reg,
    input  wire [              `MHN_TRK_N-1:0] bownv_reg,
    input  wire [              `MHN_TRK_N-1:0] lpidv_reg,
    input  wire [              `MHN_TRK_N-1:0] isat_reg,
    input  wire [  `MHN_TRK_N*`MHN_LINE_W-1:0] addr_flat,
    input  wire [`MHN_TRK_N*`MHN_REQ_OP_W-1:0] op_flat,
    input  wire [   `MHN_TRK_N*`MHN_NID_W-1:0] nid_flat,
    input  wire [   `MHN_TRK_N*`MHN_TXN_W-1:0] txn_flat,
    input  wire [  `MHN_TRK_N*`MHN_LPID_W-1:0] lpid_flat,
    input  wire [   `MHN_TRK_N*`MHN_GRP_W-1:0] grp_flat,
    input  wire [            `MHN_TRK_N*6-1:0] atoff_flat,
    input  wire [            `MHN_TRK_N*3-1:0] atsize_flat,
    input  wire [ `MHN_TRK_N*`MHN_CSLOT_N-1:0] bpres_flat,
    input  wire [ `MHN_TRK_N*`MHN_CSLOT_W-1:0] bown_flat,
    input  wire [   `MHN_TRK_N*`MHN_NID_W-1:0] dt_nid_flat,
    input  wire [   `MHN_TRK_N*`MHN_TXN_W-1:0] dt_txn_flat,
    input  wire [              `MHN_TRK_N-1:0] snp_reg,
    input  wire [              `MHN_TRK_N-1:0] bisnp_reg,
    input  wire [              `MHN_TRK_N-1:0] allocp_reg,
    input  wire [              `MHN_TRK_N-1:0] wd_reg,
    input  wire [              `MHN_TRK_N-1:0] rdq_reg,
    input  wire [              `MHN_TRK_N-1:0] pzq_reg,
    input  wire [              `MHN_TRK_N-1:0] mro_reg,
    input  wire [              `MHN_TRK_N-1:0] mrpz_reg,
    input  wire [              `MHN_TRK_N-1:0] dsp_reg,
    input  wire [            `MHN_TRK_N*2-1:0] dsbeats_flat,
    input  wire [              `MHN_TRK_N-1:0] dso_reg,
    input  wire [              `MHN_TRK_N-1:0] mwp_reg,
    input  wire [              `MHN_TRK_N-1:0] mwpz_reg,
    input  wire [              `MHN_TRK_N-1:0] mwo_reg,
    input  wire [    `MHN_TRK_N*`MHN_ST_W-1:0] grant_flat,
    input  wire [            `MHN_TRK_N*2-1:0] err_flat,
    input  wire [              `MHN_TRK_N-1:0] rsp_reg,
    input  wire [`MHN_TRK_N*`MHN_RSP_OP_W-1:0] rspop_flat,
    input  wire [    `MHN_TRK_N*`MHN_ST_W-1:0] rspres_flat,
    input  wire [              `MHN_TRK_N-1:0] fu_reg,
    input  wire [            `MHN_TRK_N*2-1:0] fucond_flat,
    input  wire [              `MHN_TRK_N-1:0] bclr_reg,
    input  wire [              `MHN_TRK_N-1:0] atq_reg,
    input  wire [              `MHN_TRK_N-1:0] atcd_reg,
    input  wire [              `MHN_TRK_N-1:0] atx_reg,
    input  wire [              `MHN_TRK_N-1:0] ld_reg,
    // events for the entry state
    output wire                                l4_snp,
    output wire                                l4_mr,
    output wire                                bs_fire,
    output wire [              `MHN_TRK_W-1:0] bs_idx,
    output wire                                chk_fire,
    output wire [              `MHN_TRK_W-1:0] chk_idx,
    output wire                                chk_is_rd,
    output wire                                chk_clear,
    output wire                                chk_fwd,
    output reg  [              `MHN_TRK_W-1:0] chk_src,
    output wire                                mw_valid,
    output wire [              `MHN_TRK_W-1:0] mw_idx,
    output wire                                ds_valid,
    output wire [              `MHN_TRK_W-1:0] ds_idx,
    output wire                                rs_take,
    output wire [              `MHN_TRK_W-1:0] rs_idx,
    output wire                                aq_fire,
    output wire [              `MHN_TRK_W-1:0] aq_idx,
    output wire [              `MHN_TRK_N-1:0] at_cd_go,
    output wire                                ax_valid,
    output wire [              `MHN_TRK_W-1:0] ax_idx
);

  localparam integer N = `MHN_TRK_N;
  localparam integer TW = `MHN_TRK_W;

  // FOLLOW-UP CONDITION (shared with the protocol engine)
  localparam [1:0] FU_B = 2'd2;

  // ENTRY FIELDS
  wire [`MHN_LINE_W-1:0] addr_of[0:N-1];
  wire [`MHN_REQ_OP_W-1:0] op_of[0:N-1];
  wire [`MHN_NID_W-1:0] nid_of[0:N-1];
  wire [`MHN_TXN_W-1:0] txn_of[0:N-1];
  wire [`MHN_LPID_W-1:0] lpid_of[0:N-1];
  wire [`MHN_GRP_W-1:0] grp_of[0:N-1];
  wire [6-1:0] atoff_of[0:N-1];
  wire [3-1:0] atsize_of[0:N-1];
  wire [`MHN_CSLOT_N-1:0] bpres_of[0:N-1];
  wire [`MHN_CSLOT_W-1:0] bown_of[0:N-1];
  wire [`MHN_NID_W-1:0] dt_nid_of[0:N-1];
  wire [`MHN_TXN_W-1:0] dt_txn_of[0:N-1];
  wire [2-1:0] dsbeats_of[0:N-1];
  wire [`MHN_ST_W-1:0] grant_of[0:N-1];
  wire [2-1:0] err_of[0:N-1];
  wire [`MHN_RSP_OP_W-1:0] rspop_of[0:N-1];
  wire [`MHN_ST_W-1:0] rspres_of[0:N-1];
  wire [2-1:0] fucond_of[0:N-1];
  wire [TW-1:0] dsl_of[0:N-1];
  genvar g;
  generate
    for (g = 0; g < N; g = g + 1) begin : g_unflat
      assign addr_of[g] = addr_flat[g*`MHN_LINE_W+:`MHN_LINE_W];
      assign op_of[g] = op_flat[g*`MHN_REQ_OP_W+:`MHN_REQ_OP_W];
      assign nid_of[g] = nid_flat[g*`MHN_NID_W+:`MHN_NID_W];
      assign txn_of[g] = txn_flat[g*`MHN_TXN_W+:`MHN_TXN_W];
      assign lpid_of[g] = lpid_flat[g*`MHN_LPID_W+:`MHN_LPID_W];
      assign grp_of[g] = grp_flat[g*`MHN_GRP_W+:`MHN_GRP_W];
      assign atoff_of[g] = atoff_flat[g*6+:6];
      assign atsize_of[g] = atsize_flat[g*3+:3];
      assign bpres_of[g] = bpres_flat[g*`MHN_CSLOT_N+:`MHN_CSLOT_N];
      assign bown_of[g] = bown_flat[g*`MHN_CSLOT_W+:`MHN_CSLOT_W];
      assign dt_nid_of[g] = dt_nid_flat[g*`MHN_NID_W+:`MHN_NID_W];
      assign dt_txn_of[g] = dt_txn_flat[g*`MHN_TXN_W+:`MHN_TXN_W];
      assign dsbeats_of[g] = dsbeats_flat[g*2+:2];
      assign grant_of[g] = grant_flat[g*`MHN_ST_W+:`MHN_ST_W];
      assign err_of[g] = err_flat[g*2+:2];
      assign rspop_of[g] = rspop_flat[g*`MHN_RSP_OP_W+:`MHN_RSP_OP_W];
      assign rspres_of[g] = rspres_flat[g*`MHN_ST_W+:`MHN_ST_W];
      assign fucond_of[g] = fucond_flat[g*2+:2];
      assign dsl_of[g] = dsl_flat[g*TW+:TW];
    end
  endgenerate

  // SNOOP JOB OUTPUT
  // L4 jobs go out at once; back-invalidation jobs wait for a free cycle.
  assign l4_snp = l4_go & (pe_snp_valid | st_snp_valid);
  wire [N-1:0] bisnp_req = valid_reg & bisnp_reg & ~allocp_reg;
  wire bs_valid;
  assign bs_fire = bs_valid & ~l4_snp;
  mhn_tracker_pick #(
      .N(N),
      .W(TW)
  ) u_pick_bisnp (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (bisnp_req),
      .take      (bs_fire),
      .pick_valid(bs_valid),
      .pick_idx  (bs_idx)
  );

  assign trk_snp_valid = l4_snp | bs_fire;
  assign trk_snp_trk = l4_snp ? lk4_trk_reg : bs_idx;
  assign trk_snp_opcode      = l4_snp ? (st_path ? st_snp_opcode : pe_snp_opcode) :
      `MHN_SNP_CLEAN_INVALID;
  // A WriteUnique*Stash offer joins the stashee to the invalidating job.
  wire l4_wu_stash = l4_snp & ~st_path & pe_stash;
  wire [`MHN_CSLOT_N-1:0] pe_stash_bit = {{(`MHN_CSLOT_N - 1) {1'b0}}, 1'b1} << pe_stash_slot;
  assign trk_snp_targets = l4_snp ? (st_path ? st_snp_targets :
      (pe_snp_targets | (pe_stash ? pe_stash_bit : {`MHN_CSLOT_N{1'b0}}))) : bpres_of[bs_idx];
  assign trk_snp_stash = l4_wu_stash;
  assign trk_snp_stash_slot = pe_stash_slot;
  assign trk_snp_stash_opcode = (op_of[lk4_trk_reg] == `MHN_OP_WRITE_UNIQUE_FULL_STASH) ?
      `MHN_SNP_MAKE_INVALID_STASH : `MHN_SNP_UNIQUE_STASH;
  assign trk_snp_req_opcode = op_of[trk_snp_trk];
  assign trk_snp_req_txn = txn_of[trk_snp_trk];
  assign trk_snp_addr = addr_of[trk_snp_trk];
  assign trk_snp_fwd = l4_snp & ~st_path & pe_snp_fwd;
  assign trk_snp_fwd_nid = dt_nid_of[lk4_trk_reg];
  assign trk_snp_fwd_txn = dt_txn_of[lk4_trk_reg];
  assign trk_snp_ret_to_src = 1'b0;
  // SD is a permitted final state only after SnpOnce, SnpClean, SnpShared and SnpNotSharedDirty.
  reg snp_sd_ok;

  always @(*) begin
    case (trk_snp_opcode)
      `MHN_SNP_ONCE, `MHN_SNP_ONCE_FWD, `MHN_SNP_CLEAN, `MHN_SNP_CLEAN_FWD, `MHN_SNP_SHARED,
      `MHN_SNP_SHARED_FWD, `MHN_SNP_NOT_SHARED_DIRTY, `MHN_SNP_NOT_SHARED_DIRTY_FWD:
      snp_sd_ok = 1'b1;
      default: snp_sd_ok = 1'b0;
    endcase
  end

  assign trk_snp_dngtsd = ~snp_sd_ok;
  // Only stash snoops may be answered with a DataPull.
  assign trk_snp_dndp = ~(l4_snp & st_path);
  assign trk_snp_lpid = lpid_of[lk4_trk_reg];
  assign trk_snp_lpid_valid = l4_snp & (st_path | pe_stash) & lpidv_reg[lk4_trk_reg];
  assign trk_snp_presence    = l4_snp ? (sf_res_hit ? sf_res_presence : {`MHN_CSLOT_N{1'b0}}) :
      bpres_of[bs_idx];
  assign trk_snp_owner_valid = l4_snp ? (sf_res_hit & sf_res_owner_valid) : bownv_reg[bs_idx];
  assign trk_snp_owner = l4_snp ? sf_res_owner : bown_of[bs_idx];

  // POSTED-WRITE CHECK
  // One waiting entry a cycle compares its line against every queued or
  // outstanding memory write; reads and persist responses go ahead only when
  // none is left.
  reg [N-1:0] fu_b;
  always @(*) begin : comb_1
    integer i1;
    for (i1 = 0; i1 < N; i1 = i1 + 1) begin
      fu_b[i1] = fu_reg[i1] & (fucond_of[i1] == FU_B);
    end
  end
  wire [N-1:0] rd_want = valid_reg & ~allocp_reg & ~mro_reg & ~mwo_reg & ~mwp_reg &
      (pzq_reg | rdq_reg);
  wire [N-1:0] b_want = valid_reg & fu_b & ~rsp_reg & wr_settled & ~bclr_reg;
  wire chk_valid;
  // A poison rewrite waits only for issued writes, a read also for queued
  // poison rewrites.
  wire chk_pz = pzq_reg[chk_idx];
  wire chk_pz_new = pz_alloc & (check_addr == sf_pz_addr);
  assign chk_clear = ~|(cam_chk & (chk_pz ? wr_any : rd_block)) & ~chk_pz_new;
  assign chk_is_rd = rd_want[chk_idx];
  assign chk_fire  = chk_valid & (~chk_is_rd | ~l4_mr);
  mhn_tracker_pick #(
      .N(N),
      .W(TW)
  ) u_pick_check (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (rd_want | b_want),
      .take      (chk_fire),
      .pick_valid(chk_valid),
      .pick_idx  (chk_idx)
  );
  assign check_addr = addr_of[chk_idx];
  wire chk_mr = chk_fire & chk_is_rd & chk_clear;

  // FORWARDING FROM A POSTED LINE
  // A read blocked only by issued writes takes the newest of them when it is
  // whole, instead of waiting for the B. A poisoned post, or a line waiting
  // for its poisoned rewrite, is never a source, because its buffer line
  // carries no poison bits. A source whose B arrives
  // in this cycle is retiring, so the read waits and then goes to memory.
  wire [N-1:0] fwd_src = valid_reg & mwo_reg & newest_reg & whole & ~mwpz_reg & ~mi_mw_rewrite;
  wire [N-1:0] wr_prep = valid_reg & (mwp_reg | pzq_reg | (mro_reg & mrpz_reg));
  wire [N-1:0] chk_src_vec = cam_chk & fwd_src;
  always @(*) begin : comb_3
    integer i3;
    chk_src = {TW{1'b0}};
    for (i3 = N - 1; i3 >= 0; i3 = i3 - 1) begin
      if (chk_src_vec[i3]) begin
        chk_src = i3[TW-1:0];
      end
    end
  end
  wire chk_fwd_rd = chk_is_rd & ~chk_pz & ~isat_reg[chk_idx] & ~nofwd_reg[chk_idx];
  assign chk_fwd = chk_fire & chk_fwd_rd & ~chk_clear & ~chk_pz_new & ~|(cam_chk & wr_prep) &
      |chk_src_vec & ~(mi_mw_done_valid & (mi_mw_done_trk == chk_src));

  // MEMORY READ OUTPUT
  // A pulled WriteUnique*Stash whose line is already whole reads nothing.
  wire l4_act_rd = pe_l4_valid & pe_l4_rd & ~pe_l4_pz & ~r4_block_reg & ~l4_oq &
      ~(wup_reg[lk4_trk_reg] & whole[lk4_trk_reg]);
  assign l4_mr = l4_go & l4_act_rd;
  wire [TW-1:0] mr_idx = l4_mr ? lk4_trk_reg : chk_idx;
  wire mr_pz = ~l4_mr & pzq_reg[chk_idx];
  assign trk_mr_valid = l4_mr | chk_mr;
  assign trk_mr_trk   = mr_idx;
  assign trk_mr_addr  = addr_of[mr_idx];
  // Memory only fills a pulled write's line, or a line holding partial snoop
  // data, so nothing cuts through. The merged line is sent from the buffer.
  assign trk_mr_ct    = ~mr_pz & ~isat_reg[mr_idx] & ~wup_reg[mr_idx] & ~nofwd_reg[mr_idx];
  assign trk_mr_tgt   = dt_nid_of[mr_idx];
  assign trk_mr_txn   = dt_txn_of[mr_idx];
  assign trk_mr_resp  = l4_mr ? pe_l4_grant : grant_of[mr_idx];

  // MEMORY WRITE OUTPUT
  wire [N-1:0] mw_req = valid_reg & mwp_reg & ~mwo_reg;
  mhn_tracker_pick #(
      .N(N),
      .W(TW)
  ) u_pick_mw (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (mw_req),
      .take      (mw_valid),
      .pick_valid(mw_valid),
      .pick_idx  (mw_idx)
  );
  assign trk_mw_valid      = mw_valid;
  assign trk_mw_trk        = mw_idx;
  assign trk_mw_addr       = addr_of[mw_idx];
  assign trk_mw_poison_all = mwpz_reg[mw_idx];
  assign trk_mw_owes_resp  = fu_reg[mw_idx] & (fucond_of[mw_idx] == FU_B);

  // DATA SEND OUTPUT
  wire [N-1:0] ds_req = valid_reg & dsp_reg & ~dso_reg;
  mhn_tracker_pick #(
      .N(N),
      .W(TW)
  ) u_pick_ds (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (ds_req),
      .take      (ds_valid),
      .pick_valid(ds_valid),
      .pick_idx  (ds_idx)
  );
  assign trk_ds_valid    = ds_valid;
  assign trk_ds_trk      = ds_idx;
  assign trk_ds_line     = dslv_reg[ds_idx] ? dsl_of[ds_idx] : ds_idx;
  assign trk_ds_beats    = dsbeats_of[ds_idx];
  assign trk_ds_tgt      = dt_nid_of[ds_idx];
  assign trk_ds_txn      = dt_txn_of[ds_idx];
  assign trk_ds_opcode   = `MHN_DAT_COMP_DATA;
  assign trk_ds_resp     = grant_of[ds_idx];
  assign trk_ds_resp_err = err_of[ds_idx];

  // RSP OUTPUT
  wire [N-1:0] rsp_req = valid_reg & rsp_reg;
  wire rs_valid;
  mhn_tracker_pick #(
      .N(N),
      .W(TW)
  ) u_pick_rsp (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (rsp_req),
      .take      (rs_take),
      .pick_valid(rs_valid),
      .pick_idx  (rs_idx)
  );
  reg [`MHN_RSP_W-1:0] rs_flit;
  always @(*) begin : comb_2
    rs_flit                   = {`MHN_RSP_W{1'b0}};
    rs_flit[`MHN_RSP_TGT]     = nid_of[rs_idx];
    rs_flit[`MHN_RSP_SRC]     = home_nid;
    rs_flit[`MHN_RSP_TXN]     = txn_of[rs_idx];
    rs_flit[`MHN_RSP_OPCODE]  = rspop_of[rs_idx];
    rs_flit[`MHN_RSP_RESPERR] = err_of[rs_idx];
    rs_flit[`MHN_RSP_RESP]    = rspres_of[rs_idx];
    rs_flit[`MHN_RSP_DBID]    = {{(`MHN_TXN_W - TW) {1'b0}}, rs_idx};
    rs_flit[`MHN_RSP_GRP]     = grp_of[rs_idx];
  end

  mhn_tracker_rsp_arb u_rsp_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .trk_valid  (rs_valid),
      .trk_flit   (rs_flit),
      .trk_ready  (rs_take),
      .ing_valid  (ing_rsp_valid),
      .ing_flit   (ing_rsp_flit),
      .ing_ready  (trk_ing_rsp_ready),
      .m_rsp_flitv(m_rsp_flitv),
      .m_rsp_flit (m_rsp_flit),
      .m_rsp_lcrdv(m_rsp_lcrdv)
  );

  // ATOMICS
  // The old line is settled when no snoop, read or poison rewrite is left.
  wire [N-1:0] at_settled = valid_reg & ld_reg & ~atq_reg & ~wd_reg & ~snp_reg & ~rdq_reg &
      ~mro_reg & ~pzq_reg & ~rsp_reg & ~dsp_reg & ~dso_reg;
  assign at_cd_go = at_settled & atcd_reg;
  wire [N-1:0] at_ex_req = at_settled & atx_reg & ~atcd_reg;

  wire aq_valid;
  assign aq_fire = aq_valid & at_slot_avail;
  mhn_tracker_pick #(
      .N(N),
      .W(TW)
  ) u_pick_atslot (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (valid_reg & atq_reg),
      .take      (aq_fire),
      .pick_valid(aq_valid),
      .pick_idx  (aq_idx)
  );
  assign trk_at_alloc_valid = aq_fire;
  assign trk_at_alloc_trk   = aq_idx;
  assign trk_at_opcode      = op_of[aq_idx];
  assign trk_at_offset      = atoff_of[aq_idx];
  assign trk_at_size        = atsize_of[aq_idx];

  mhn_tracker_pick #(
      .N(N),
      .W(TW)
  ) u_pick_atexec (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (at_ex_req),
      .take      (ax_valid),
      .pick_valid(ax_valid),
      .pick_idx  (ax_idx)
  );
  assign trk_at_exec_valid = ax_valid;
  assign trk_at_exec_trk   = ax_idx;

endmodule
