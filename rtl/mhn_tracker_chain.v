// Tracker entry record, hazard chain and lookup state.

`include "mhn_defs.vh"

module mhn_tracker_chain (
    input  wire                                clk,
    input  wire                                rst_n,
    input  wire [              `MHN_NID_W-1:0] home_nid,
    // new request
    input  wire                                req_accept,
    input  wire [              `MHN_TRK_W-1:0] al_idx,
    /* verilator lint_off UNUSEDSIGNAL */
    // MemAttr and the caching flag are not kept.
    input  wire [               `MHN_RQ_W-1:0] ing_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                                chained,
    input  wire                                tail_rel,
    input  wire [              `MHN_TRK_N-1:0] tail_vec,
    input  wire [                         2:0] tail_seq,
    input  wire                                vic_new,
    // lookups
    input  wire                                lk_fire,
    input  wire                                replay_any,
    input  wire [              `MHN_TRK_N-1:0] rp_grant,
    input  wire                                l4,
    input  wire [              `MHN_TRK_W-1:0] lk4_trk,
    input  wire                                l4_rq,
    input  wire                                l4_redo,
    input  wire [           `MHN_SF_WAY_W-1:0] sf_res_way,
    input  wire                                sf_res_hit,
    input  wire                                pe_upd_valid,
    input  wire                                pe_upd_line_valid,
    // back-invalidation and sweep entries
    input  wire                                bi_go,
    input  wire [              `MHN_TRK_W-1:0] bi_idx,
    input  wire [             `MHN_LINE_W-1:0] sf_res_victim_addr,
    input  wire [            `MHN_CSLOT_N-1:0] sf_res_victim_presence,
    input  wire                                sf_res_victim_owner_valid,
    input  wire [            `MHN_CSLOT_W-1:0] sf_res_victim_owner,
    input  wire                                vic_chain,
    input  wire [              `MHN_TRK_W-1:0] vic_idx,
    input  wire [                         2:0] vic_seq,
    input  wire [              `MHN_TRK_N-1:0] vic_head,
    input  wire                                pz_alloc,
    input  wire [             `MHN_LINE_W-1:0] sf_pz_addr,
    // stash pull, release, retirement, credit report
    input  wire                                st_cmp_valid,
    input  wire [              `MHN_TRK_W-1:0] st_cmp_trk,
    input  wire                                st_cmp_pull,
    input  wire [           `MHN_REQ_OP_W-1:0] st_cmp_pull_opcode,
    input  wire                                wp_go,
    input  wire [              `MHN_TRK_N-1:0] wp_grant,
    input  wire [              `MHN_TRK_N-1:0] rel,
    input  wire [              `MHN_TRK_N-1:0] mwo_reg,
    input  wire [              `MHN_TRK_N-1:0] fwd_keep,
    input  wire                                mi_mw_done_valid,
    input  wire [              `MHN_TRK_W-1:0] mi_mw_done_trk,
    input  wire                                pc_valid,
    input  wire [              `MHN_TRK_N-1:0] pc_grant,
    // chain and lookup state
    output reg  [              `MHN_TRK_N-1:0] valid_reg,
    output reg  [              `MHN_TRK_N-1:0] active_reg,
    output reg  [              `MHN_TRK_N-1:0] head_reg,
    output reg  [              `MHN_TRK_N-1:0] nextv_reg,
    output wire [   `MHN_TRK_N*`MHN_TRK_W-1:0] next_flat,
    output wire [            `MHN_TRK_N*3-1:0] seq_flat,
    output reg  [              `MHN_TRK_N-1:0] lkpend_reg,
    output reg  [              `MHN_TRK_N-1:0] lkbusy_reg,
    output reg  [              `MHN_TRK_N-1:0] lkdone_reg,
    output reg  [              `MHN_TRK_N-1:0] wayv_reg,
    output wire [`MHN_TRK_N*`MHN_SF_WAY_W-1:0] way_flat,
    output reg  [              `MHN_TRK_N-1:0] bi_reg,
    output wire [ `MHN_TRK_N*`MHN_CSLOT_N-1:0] bpres_flat,
    output reg  [              `MHN_TRK_N-1:0] bownv_reg,
    output wire [ `MHN_TRK_N*`MHN_CSLOT_W-1:0] bown_flat,
    output reg  [              `MHN_TRK_N-1:0] pull_reg,
    output reg  [              `MHN_TRK_N-1:0] pcrdp_reg,
    // record
    output wire [  `MHN_TRK_N*`MHN_LINE_W-1:0] addr_flat,
    output wire [`MHN_TRK_N*`MHN_REQ_OP_W-1:0] op_flat,
    output wire [   `MHN_TRK_N*`MHN_NID_W-1:0] nid_flat,
    output wire [   `MHN_TRK_N*`MHN_TXN_W-1:0] txn_flat,
    output wire [  `MHN_TRK_N*`MHN_SLOT_W-1:0] slot_flat,
    output wire [ `MHN_TRK_N*`MHN_CSLOT_W-1:0] stslot_flat,
    output wire [   `MHN_TRK_N*`MHN_NID_W-1:0] stnid_flat,
    output wire [  `MHN_TRK_N*`MHN_LPID_W-1:0] lpid_flat,
    output wire [   `MHN_TRK_N*`MHN_GRP_W-1:0] grp_flat,
    output wire [`MHN_TRK_N*`MHN_REQ_OP_W-1:0] pullop_flat,
    output wire [            `MHN_TRK_N*6-1:0] atoff_flat,
    output wire [            `MHN_TRK_N*3-1:0] atsize_flat,
    output reg  [              `MHN_TRK_N-1:0] expack_reg,
    output reg  [              `MHN_TRK_N-1:0] trusted_reg,
    output reg  [              `MHN_TRK_N-1:0] stok_reg,
    output reg  [              `MHN_TRK_N-1:0] lpidv_reg,
    output reg  [              `MHN_TRK_N-1:0] isat_reg
);

  localparam integer N = `MHN_TRK_N;
  localparam integer TW = `MHN_TRK_W;
  localparam integer LW = `MHN_LINE_W;

  // RECORD
  reg [LW-1:0] addr_reg[0:N-1];
  reg [LW-1:0] addr_next[0:N-1];
  reg [`MHN_REQ_OP_W-1:0] op_reg[0:N-1];
  reg [`MHN_REQ_OP_W-1:0] op_next[0:N-1];
  reg [`MHN_NID_W-1:0] nid_reg[0:N-1];
  reg [`MHN_NID_W-1:0] nid_next[0:N-1];
  reg [`MHN_TXN_W-1:0] txn_reg[0:N-1];
  reg [`MHN_TXN_W-1:0] txn_next[0:N-1];
  reg [`MHN_SLOT_W-1:0] slot_reg[0:N-1];
  reg [`MHN_SLOT_W-1:0] slot_next[0:N-1];
  reg [`MHN_CSLOT_W-1:0] stslot_reg[0:N-1];
  reg [`MHN_CSLOT_W-1:0] stslot_next[0:N-1];
  reg [`MHN_NID_W-1:0] stnid_reg[0:N-1];
  reg [`MHN_NID_W-1:0] stnid_next[0:N-1];
  reg [`MHN_LPID_W-1:0] lpid_reg[0:N-1];
  reg [`MHN_LPID_W-1:0] lpid_next[0:N-1];
  reg [`MHN_GRP_W-1:0] grp_reg[0:N-1];
  reg [`MHN_GRP_W-1:0] grp_next[0:N-1];
  reg [`MHN_REQ_OP_W-1:0] pullop_reg[0:N-1];
  reg [`MHN_REQ_OP_W-1:0] pullop_next[0:N-1];
  reg [5:0] atoff_reg[0:N-1];
  reg [5:0] atoff_next[0:N-1];
  reg [2:0] atsize_reg[0:N-1];
  reg [2:0] atsize_next[0:N-1];
  reg [N-1:0] expack_next;
  reg [N-1:0] credited_reg;
  reg [N-1:0] credited_next;
  reg [N-1:0] trusted_next;
  reg [N-1:0] stok_next;
  reg [N-1:0] lpidv_next;
  reg [N-1:0] isat_next;

  // CHAIN AND LOOKUP STATE
  reg [N-1:0] valid_next;
  reg [N-1:0] active_next;
  reg [N-1:0] head_next;
  reg [N-1:0] nextv_next;
  reg [TW-1:0] next_reg[0:N-1];
  reg [TW-1:0] next_next[0:N-1];
  reg [2:0] seq_reg[0:N-1];  // position in chain, modulo 8
  reg [2:0] seq_next[0:N-1];
  reg [N-1:0] lkpend_next;
  reg [N-1:0] lkbusy_next;
  reg [N-1:0] lkdone_next;
  reg [N-1:0] wayv_next;
  reg [`MHN_SF_WAY_W-1:0] way_reg[0:N-1];
  reg [`MHN_SF_WAY_W-1:0] way_next[0:N-1];
  reg [N-1:0] bi_next;
  reg [`MHN_CSLOT_N-1:0] bpres_reg[0:N-1];
  reg [`MHN_CSLOT_N-1:0] bpres_next[0:N-1];
  reg [N-1:0] bownv_next;
  reg [`MHN_CSLOT_W-1:0] bown_reg[0:N-1];
  reg [`MHN_CSLOT_W-1:0] bown_next[0:N-1];
  reg [N-1:0] pull_next;
  reg [N-1:0] pcrdp_next;  // credited entry became head, not yet reported
  reg [N-1:0] keep_reg;  // fwd_keep of the last cycle

  // REQUEST FIELDS
  wire [`MHN_PA_W-1:0] rq_pa = ing_req[`MHN_RQ_ADDR];
  wire [`MHN_REQ_OP_W-1:0] rq_op = ing_req[`MHN_RQ_OPCODE];
  wire rq_credited = ing_req[`MHN_RQ_CREDITED];

  // FLAT OUTPUTS
  genvar g;
  generate
    for (g = 0; g < N; g = g + 1) begin : g_flat
      assign next_flat[g*TW+:TW] = next_reg[g];
      assign seq_flat[g*3+:3] = seq_reg[g];
      assign way_flat[g*`MHN_SF_WAY_W+:`MHN_SF_WAY_W] = way_reg[g];
      assign bpres_flat[g*`MHN_CSLOT_N+:`MHN_CSLOT_N] = bpres_reg[g];
      assign bown_flat[g*`MHN_CSLOT_W+:`MHN_CSLOT_W] = bown_reg[g];
      assign addr_flat[g*LW+:LW] = addr_reg[g];
      assign op_flat[g*`MHN_REQ_OP_W+:`MHN_REQ_OP_W] = op_reg[g];
      assign nid_flat[g*`MHN_NID_W+:`MHN_NID_W] = nid_reg[g];
      assign txn_flat[g*`MHN_TXN_W+:`MHN_TXN_W] = txn_reg[g];
      assign slot_flat[g*`MHN_SLOT_W+:`MHN_SLOT_W] = slot_reg[g];
      assign stslot_flat[g*`MHN_CSLOT_W+:`MHN_CSLOT_W] = stslot_reg[g];
      assign stnid_flat[g*`MHN_NID_W+:`MHN_NID_W] = stnid_reg[g];
      assign lpid_flat[g*`MHN_LPID_W+:`MHN_LPID_W] = lpid_reg[g];
      assign grp_flat[g*`MHN_GRP_W+:`MHN_GRP_W] = grp_reg[g];
      assign pullop_flat[g*`MHN_REQ_OP_W+:`MHN_REQ_OP_W] = pullop_reg[g];
      assign atoff_flat[g*6+:6] = atoff_reg[g];
      assign atsize_flat[g*3+:3] = atsize_reg[g];
    end
  endgenerate

  // NEXT STATE
  always @(*) begin : comb_1
    integer i;
    valid_next    = valid_reg;
    active_next   = active_reg;
    head_next     = head_reg;
    nextv_next    = nextv_reg;
    lkpend_next   = lkpend_reg;
    lkbusy_next   = lkbusy_reg;
    lkdone_next   = lkdone_reg;
    wayv_next     = wayv_reg;
    bi_next       = bi_reg;
    bownv_next    = bownv_reg;
    pull_next     = pull_reg;
    pcrdp_next    = pcrdp_reg;
    expack_next   = expack_reg;
    credited_next = credited_reg;
    trusted_next  = trusted_reg;
    stok_next     = stok_reg;
    lpidv_next    = lpidv_reg;
    isat_next     = isat_reg;

    for (i = 0; i < N; i = i + 1) begin
      addr_next[i]   = addr_reg[i];
      op_next[i]     = op_reg[i];
      nid_next[i]    = nid_reg[i];
      txn_next[i]    = txn_reg[i];
      slot_next[i]   = slot_reg[i];
      stslot_next[i] = stslot_reg[i];
      stnid_next[i]  = stnid_reg[i];
      lpid_next[i]   = lpid_reg[i];
      grp_next[i]    = grp_reg[i];
      pullop_next[i] = pullop_reg[i];
      atoff_next[i]  = atoff_reg[i];
      atsize_next[i] = atsize_reg[i];
      next_next[i]   = next_reg[i];
      seq_next[i]    = seq_reg[i];
      way_next[i]    = way_reg[i];
      bpres_next[i]  = bpres_reg[i];
      bown_next[i]   = bown_reg[i];

      // release of a head; its successor becomes head and replays
      if (rel[i]) begin
        active_next[i] = 1'b0;
        head_next[i]   = 1'b0;
        nextv_next[i]  = 1'b0;
        lkdone_next[i] = 1'b0;
        wayv_next[i]   = 1'b0;
        valid_next[i]  = mwo_reg[i] | fwd_keep[i];
      end

      // A posted line being forwarded outlives its B and retires when the send ends.
      if (keep_reg[i] && !fwd_keep[i] && valid_reg[i] && !active_reg[i] && !mwo_reg[i]) begin
        valid_next[i] = 1'b0;
      end

      // L1 replay launch
      if (lk_fire && replay_any && rp_grant[i]) begin
        lkpend_next[i] = 1'b0;
        lkbusy_next[i] = 1'b1;
      end

      // L1 allocation of a new request
      if (req_accept && (al_idx == i[TW-1:0])) begin
        valid_next[i]    = 1'b1;
        active_next[i]   = 1'b1;
        addr_next[i]     = rq_pa[`MHN_PA_W-1:6];
        op_next[i]       = rq_op;
        nid_next[i]      = ing_req[`MHN_RQ_SRCNID];
        txn_next[i]      = ing_req[`MHN_RQ_TXN];
        slot_next[i]     = ing_req[`MHN_RQ_SRCSLOT];
        expack_next[i]   = ing_req[`MHN_RQ_EXPCOMPACK];
        credited_next[i] = rq_credited;
        trusted_next[i]  = ing_req[`MHN_RQ_TRUSTED];
        stok_next[i]     = ing_req[`MHN_RQ_STASHOK];
        stslot_next[i]   = ing_req[`MHN_RQ_STASHSLOT];
        stnid_next[i]    = ing_req[`MHN_RQ_STASHNID];
        lpid_next[i]     = ing_req[`MHN_RQ_STASHLPID];
        lpidv_next[i]    = ing_req[`MHN_RQ_STASHLPIDV];
        grp_next[i]      = ing_req[`MHN_RQ_STASHGRP];
        isat_next[i]     = (rq_op >= `MHN_OP_ATOMIC_STORE);
        atoff_next[i]    = rq_pa[5:0];
        atsize_next[i]   = ing_req[`MHN_RQ_SIZE];
        bi_next[i]       = 1'b0;
        pull_next[i]     = 1'b0;
        nextv_next[i]    = 1'b0;
        lkdone_next[i]   = 1'b0;
        wayv_next[i]     = 1'b0;
        if (chained && !tail_rel) begin
          head_next[i]   = 1'b0;
          lkpend_next[i] = 1'b1;
          lkbusy_next[i] = 1'b0;
          seq_next[i]    = tail_seq + 3'd1;
          pcrdp_next[i]  = 1'b0;
        end else if (vic_new) begin
          head_next[i]   = 1'b0;
          lkpend_next[i] = 1'b1;
          lkbusy_next[i] = 1'b0;
          seq_next[i]    = 3'd1;
          pcrdp_next[i]  = 1'b0;
        end else begin
          head_next[i]   = 1'b1;
          lkpend_next[i] = ~lk_fire | replay_any | chained;
          lkbusy_next[i] = lk_fire & ~replay_any & ~chained;
          seq_next[i]    = 3'd0;
          pcrdp_next[i]  = rq_credited;
        end
      end

      // link behind the tail
      if (req_accept && chained && !tail_rel && tail_vec[i]) begin
        nextv_next[i] = 1'b1;
        next_next[i]  = al_idx;
      end

      // L4 outcome
      if (l4 && (lk4_trk == i[TW-1:0])) begin
        lkbusy_next[i] = 1'b0;
        if (l4_rq) begin
          lkdone_next[i] = 1'b1;
          wayv_next[i]   = 1'b0;
        end else if (l4_redo) begin
          lkpend_next[i] = 1'b1;
        end else begin
          lkdone_next[i] = 1'b1;
          way_next[i]    = sf_res_way;
          wayv_next[i]   = pe_upd_valid ? pe_upd_line_valid : sf_res_hit;
        end
      end

      // back-invalidation entry, ahead of the victim line's waiting head
      if (bi_go && (bi_idx == i[TW-1:0])) begin
        valid_next[i]    = 1'b1;
        active_next[i]   = 1'b1;
        head_next[i]     = 1'b1;
        bi_next[i]       = 1'b1;
        addr_next[i]     = sf_res_victim_addr;
        op_next[i]       = {`MHN_REQ_OP_W{1'b0}};
        nid_next[i]      = home_nid;
        txn_next[i]      = {`MHN_TXN_W{1'b0}};
        slot_next[i]     = {`MHN_SLOT_W{1'b0}};
        expack_next[i]   = 1'b0;
        credited_next[i] = 1'b0;
        stok_next[i]     = 1'b0;
        isat_next[i]     = 1'b0;
        pull_next[i]     = 1'b0;
        pcrdp_next[i]    = 1'b0;
        lkpend_next[i]   = 1'b0;
        lkbusy_next[i]   = 1'b0;
        lkdone_next[i]   = 1'b1;
        wayv_next[i]     = 1'b0;
        bpres_next[i]    = sf_res_victim_presence;
        bownv_next[i]    = sf_res_victim_owner_valid;
        bown_next[i]     = sf_res_victim_owner;
        if (vic_chain) begin
          nextv_next[i] = 1'b1;
          next_next[i]  = vic_idx;
          seq_next[i]   = vic_seq - 3'd1;
        end else if (vic_new) begin
          nextv_next[i] = 1'b1;
          next_next[i]  = al_idx;
          seq_next[i]   = 3'd0;
        end else begin
          nextv_next[i] = 1'b0;
          seq_next[i]   = 3'd0;
        end
      end
      if (bi_go && vic_head[i]) begin
        head_next[i]  = 1'b0;
        pcrdp_next[i] = 1'b0;
      end

      // release sweep entry, outside every chain
      if (pz_alloc && !bi_go && (bi_idx == i[TW-1:0])) begin
        valid_next[i]    = 1'b1;
        active_next[i]   = 1'b0;
        head_next[i]     = 1'b0;
        bi_next[i]       = 1'b1;
        addr_next[i]     = sf_pz_addr;
        op_next[i]       = {`MHN_REQ_OP_W{1'b0}};
        nid_next[i]      = home_nid;
        txn_next[i]      = {`MHN_TXN_W{1'b0}};
        slot_next[i]     = {`MHN_SLOT_W{1'b0}};
        expack_next[i]   = 1'b0;
        credited_next[i] = 1'b0;
        stok_next[i]     = 1'b0;
        isat_next[i]     = 1'b0;
        pull_next[i]     = 1'b0;
        pcrdp_next[i]    = 1'b0;
        nextv_next[i]    = 1'b0;
        seq_next[i]      = 3'd0;
        lkpend_next[i]   = 1'b0;
        lkbusy_next[i]   = 1'b0;
        lkdone_next[i]   = 1'b1;
        wayv_next[i]     = 1'b0;
        bownv_next[i]    = 1'b0;
      end

      // stash pull: a second lookup with the stashee as requester
      if (st_cmp_valid && st_cmp_pull && (st_cmp_trk == i[TW-1:0])) begin
        pull_next[i]   = 1'b1;
        pullop_next[i] = st_cmp_pull_opcode;
        lkpend_next[i] = 1'b1;
        lkdone_next[i] = 1'b0;
        wayv_next[i]   = 1'b0;
      end

      // pulled WriteUnique*Stash: the second lookup records the stashee
      if (wp_go && wp_grant[i]) begin
        pull_next[i]   = 1'b1;
        pullop_next[i] = op_reg[i];
        lkpend_next[i] = 1'b1;
        lkdone_next[i] = 1'b0;
        wayv_next[i]   = 1'b0;
      end

      // retirement of a posted entry on its B
      if (mi_mw_done_valid && (mi_mw_done_trk == i[TW-1:0])) begin
        if ((!active_reg[i] || rel[i]) && !fwd_keep[i]) begin
          valid_next[i] = 1'b0;
        end
      end

      if (pc_valid && pc_grant[i]) begin
        pcrdp_next[i] = 1'b0;
      end
    end

    // successors of released heads
    for (i = 0; i < N; i = i + 1) begin
      if (rel[i] && nextv_reg[i]) begin
        head_next[next_reg[i]]   = 1'b1;
        lkpend_next[next_reg[i]] = 1'b1;
        if (credited_reg[next_reg[i]]) begin
          pcrdp_next[next_reg[i]] = 1'b1;
        end
      end
    end
  end

  // REGISTERS
  always @(posedge clk) begin : seq_2
    integer i2;
    if (!rst_n) begin
      valid_reg    <= {N{1'b0}};
      active_reg   <= {N{1'b0}};
      head_reg     <= {N{1'b0}};
      nextv_reg    <= {N{1'b0}};
      lkpend_reg   <= {N{1'b0}};
      lkbusy_reg   <= {N{1'b0}};
      lkdone_reg   <= {N{1'b0}};
      wayv_reg     <= {N{1'b0}};
      bi_reg       <= {N{1'b0}};
      bownv_reg    <= {N{1'b0}};
      pull_reg     <= {N{1'b0}};
      pcrdp_reg    <= {N{1'b0}};
      keep_reg     <= {N{1'b0}};
      expack_reg   <= {N{1'b0}};
      credited_reg <= {N{1'b0}};
      trusted_reg  <= {N{1'b0}};
      stok_reg     <= {N{1'b0}};
      lpidv_reg    <= {N{1'b0}};
      isat_reg     <= {N{1'b0}};
      for (i2 = 0; i2 < N; i2 = i2 + 1) begin
        next_reg[i2] <= {TW{1'b0}};
        seq_reg[i2]  <= 3'd0;
      end
    end else begin
      valid_reg    <= valid_next;
      active_reg   <= active_next;
      head_reg     <= head_next;
      nextv_reg    <= nextv_next;
      lkpend_reg   <= lkpend_next;
      lkbusy_reg   <= lkbusy_next;
      lkdone_reg   <= lkdone_next;
      wayv_reg     <= wayv_next;
      bi_reg       <= bi_next;
      bownv_reg    <= bownv_next;
      pull_reg     <= pull_next;
      pcrdp_reg    <= pcrdp_next;
      keep_reg     <= fwd_keep;
      expack_reg   <= expack_next;
      credited_reg <= credited_next;
      trusted_reg  <= trusted_next;
      stok_reg     <= stok_next;
      lpidv_reg    <= lpidv_next;
      isat_reg     <= isat_next;
      for (i2 = 0; i2 < N; i2 = i2 + 1) begin
        next_reg[i2] <= next_next[i2];
        seq_reg[i2]  <= seq_next[i2];
      end
    end
  end

  // Record fields are qualified by the state above and need no reset.
  always @(posedge clk) begin : seq_3
    integer i3;
    for (i3 = 0; i3 < N; i3 = i3 + 1) begin
      addr_reg[i3]   <= addr_next[i3];
      op_reg[i3]     <= op_next[i3];
      nid_reg[i3]    <= nid_next[i3];
      txn_reg[i3]    <= txn_next[i3];
      slot_reg[i3]   <= slot_next[i3];
      stslot_reg[i3] <= stslot_next[i3];
      stnid_reg[i3]  <= stnid_next[i3];
      lpid_reg[i3]   <= lpid_next[i3];
      grp_reg[i3]    <= grp_next[i3];
      pullop_reg[i3] <= pullop_next[i3];
      atoff_reg[i3]  <= atoff_next[i3];
      atsize_reg[i3] <= atsize_next[i3];
      way_reg[i3]    <= way_next[i3];
      bpres_reg[i3]  <= bpres_next[i3];
      bown_reg[i3]   <= bown_next[i3];
    end
  end

endmodule
