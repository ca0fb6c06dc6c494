// Tracker front end: allocation and chain check in L1, lookup launch, L2 to L4 and the L4 hand-off.

`include "mhn_defs.vh"

module mhn_tracker_front (
    input  wire                                clk,
    input  wire                                rst_n,
    input  wire [             `MHN_SLOT_N-1:0] er_node_trusted,
    input  wire [             `MHN_SLOT_N-1:0] er_quarantined,
    // ingress
    input  wire                                ing_req_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the address and the credited flag are used here.
    input  wire [               `MHN_RQ_W-1:0] ing_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                         1:0] ing_pcrd_reserve,
    output wire                                trk_req_accept,
    output wire                                trk_req_retry,
    output wire [                `MHN_TRK_W:0] trk_free_count,
    output wire                                trk_pcrd_head,
    output wire [             `MHN_LINE_W-1:0] rq_line,
    // lookup pipeline
    output wire                                trk_lk_valid,
    input  wire                                sf_lk_ready,
    output wire [              `MHN_TRK_W-1:0] trk_lk_trk,
    output wire [             `MHN_LINE_W-1:0] trk_lk_addr,
    output wire [            `MHN_SF_WAYS-1:0] trk_pin_ways,
    input  wire                                sf_res_valid,
    input  wire                                sf_res_hit,
    input  wire [            `MHN_CSLOT_N-1:0] sf_res_presence,
    input  wire [             `MHN_LINE_W-1:0] sf_res_victim_addr,
    input  wire                                sf_pz_valid,
    input  wire [             `MHN_LINE_W-1:0] sf_pz_addr,
    output wire                                trk_pz_ready,
    // protocol engine and stash unit
    output wire                                trk_pe_valid,
    output wire [              `MHN_TRK_W-1:0] trk_pe_trk,
    output wire [           `MHN_REQ_OP_W-1:0] trk_pe_opcode,
    output wire [             `MHN_SLOT_W-1:0] trk_pe_slot,
    output wire                                trk_pe_trusted,
    output wire                                trk_pe_stash,
    output wire                                trk_pe_pull,
    output wire                                trk_pe_bi_free,
    output wire                                trk_pe_bi_valid,
    output wire [              `MHN_TRK_W-1:0] trk_pe_bi_trk,
    input  wire                                pe_redo,
    input  wire                                pe_bi_valid,
    output wire                                trk_st_valid,
    output wire [              `MHN_TRK_W-1:0] trk_st_trk,
    output wire [           `MHN_REQ_OP_W-1:0] trk_st_opcode,
    output wire                                trk_st_ok,
    output wire [            `MHN_CSLOT_W-1:0] trk_st_slot,
    // buffer line clear
    output wire                                trk_alloc_valid,
    output wire [              `MHN_TRK_W-1:0] trk_alloc_trk,
    // address compares
    output wire [             `MHN_LINE_W-1:0] look_addr,
    input  wire [              `MHN_TRK_N-1:0] cam_req,
    input  wire [              `MHN_TRK_N-1:0] cam_vic,
    input  wire [              `MHN_TRK_N-1:0] cam_look,
    input  wire [              `MHN_TRK_N-1:0] cam_set,
    // entry state
    input  wire [              `MHN_TRK_N-1:0] valid_reg,
    input  wire [              `MHN_TRK_N-1:0] active_reg,
    input  wire [              `MHN_TRK_N-1:0] head_reg,
    input  wire [              `MHN_TRK_N-1:0] nextv_reg,
    input  wire [            `MHN_TRK_N*3-1:0] seq_flat,
    input  wire [              `MHN_TRK_N-1:0] lkpend_reg,
    input  wire [              `MHN_TRK_N-1:0] lkbusy_reg,
    input  wire [              `MHN_TRK_N-1:0] lkdone_reg,
    input  wire [              `MHN_TRK_N-1:0] wayv_reg,
    input  wire [`MHN_TRK_N*`MHN_SF_WAY_W-1:0] way_flat,
    input  wire [              `MHN_TRK_N-1:0] pull_reg,
    input  wire [              `MHN_TRK_N-1:0] pcrdp_reg,
    input  wire [              `MHN_TRK_N-1:0] allocp_reg,
    input  wire [              `MHN_TRK_N-1:0] trusted_reg,
    input  wire [              `MHN_TRK_N-1:0] expack_reg,
    input  wire [              `MHN_TRK_N-1:0] stok_reg,
    input  wire [  `MHN_TRK_N*`MHN_LINE_W-1:0] addr_flat,
    input  wire [`MHN_TRK_N*`MHN_REQ_OP_W-1:0] op_flat,
    input  wire [`MHN_TRK_N*`MHN_REQ_OP_W-1:0] pullop_flat,
    input  wire [  `MHN_TRK_N*`MHN_SLOT_W-1:0] slot_flat,
    input  wire [ `MHN_TRK_N*`MHN_CSLOT_W-1:0] stslot_flat,
    input  wire [              `MHN_TRK_N-1:0] rd_block,
    input  wire [              `MHN_TRK_N-1:0] rel,
    // events for the entry state
    output wire [              `MHN_TRK_W-1:0] al_idx,
    output wire                                chained,
    output wire                                tail_rel,
    output wire [              `MHN_TRK_N-1:0] tail_vec,
    output reg  [                         2:0] tail_seq,
    output wire                                vic_new,
    output wire                                lk_fire,
    output wire                                replay_any,
    output wire [              `MHN_TRK_N-1:0] rp_grant,
    output reg                                 lk4_v_reg,
    output reg  [              `MHN_TRK_W-1:0] lk4_trk_reg,
    output wire                                l4,
    output wire                                l4_rq,
    output wire                                l4_redo,
    output wire                                l4_go,
    output wire                                l4_pe,
    output wire                                st_path,
    output reg                                 r4_block_reg,
    output reg                                 r4_expack_reg,
    output wire                                bi_go,
    output reg  [              `MHN_TRK_W-1:0] bi_idx,
    output wire [              `MHN_TRK_N-1:0] vic_head,
    output wire                                vic_chain,
    output reg  [              `MHN_TRK_W-1:0] vic_idx,
    output reg  [                         2:0] vic_seq,
    output wire                                pz_alloc,
    output wire                                ap_fire,
    output wire [              `MHN_TRK_N-1:0] ap_grant,
    output wire                                pc_valid,
    output wire [              `MHN_TRK_N-1:0] pc_grant
);

  localparam integer N = `MHN_TRK_N;
  localparam integer TW = `MHN_TRK_W;
  wire [TW-1:0] rp_idx;
  wire [TW-1:0] ap_idx;
  wire [TW-1:0] pc_idx;
  localparam integer LW = `MHN_LINE_W;

  // ENTRY FIELDS
  wire [LW-1:0] addr_of[0:N-1];
  wire [`MHN_REQ_OP_W-1:0] op_of[0:N-1];
  wire [`MHN_REQ_OP_W-1:0] pullop_of[0:N-1];
  wire [`MHN_SLOT_W-1:0] slot_of[0:N-1];
  wire [`MHN_CSLOT_W-1:0] stslot_of[0:N-1];
  wire [2:0] seq_of[0:N-1];
  wire [`MHN_SF_WAY_W-1:0] way_of[0:N-1];
  genvar g;
  generate
    for (g = 0; g < N; g = g + 1) begin : g_unflat
      assign addr_of[g]   = addr_flat[g*LW+:LW];
      assign op_of[g]     = op_flat[g*`MHN_REQ_OP_W+:`MHN_REQ_OP_W];
      assign pullop_of[g] = pullop_flat[g*`MHN_REQ_OP_W+:`MHN_REQ_OP_W];
      assign slot_of[g]   = slot_flat[g*`MHN_SLOT_W+:`MHN_SLOT_W];
      assign stslot_of[g] = stslot_flat[g*`MHN_CSLOT_W+:`MHN_CSLOT_W];
      assign seq_of[g]    = seq_flat[g*3+:3];
      assign way_of[g]    = way_flat[g*`MHN_SF_WAY_W+:`MHN_SF_WAY_W];
    end
  endgenerate

  // REQUEST FIELDS
  wire [`MHN_PA_W-1:0] rq_pa = ing_req[`MHN_RQ_ADDR];
  wire rq_credited = ing_req[`MHN_RQ_CREDITED];
  assign rq_line = rq_pa[`MHN_PA_W-1:6];

  // FREE ENTRIES
  reg [TW:0] free_count_reg;
  reg [TW:0] free_pop;
  always @(*) begin : comb_1
    integer i1;
    free_pop = {(TW + 1) {1'b0}};
    for (i1 = 0; i1 < N; i1 = i1 + 1) begin
      free_pop = free_pop + {{TW{1'b0}}, ~valid_reg[i1]};
    end
  end

  reg [TW-1:0] free_lo;
  always @(*) begin : comb_2
    integer i2;
    free_lo = {TW{1'b0}};
    for (i2 = N - 1; i2 >= 0; i2 = i2 - 1) begin
      if (!valid_reg[i2]) begin
        free_lo = i2[TW-1:0];
      end
    end
  end

  // L1: CHAIN CHECK FOR A NEW REQUEST
  wire [N-1:0] req_chain = cam_req & valid_reg & active_reg;
  wire [N-1:0] hd_vec = req_chain & head_reg;
  reg  [  2:0] head_seq;
  assign chained  = |req_chain;
  assign tail_vec = req_chain & ~nextv_reg;
  always @(*) begin : comb_3
    integer i3;
    tail_seq = 3'd0;
    head_seq = 3'd0;
    for (i3 = 0; i3 < N; i3 = i3 + 1) begin
      if (tail_vec[i3]) begin
        tail_seq = tail_seq | seq_of[i3];
      end
      if (hd_vec[i3]) begin
        head_seq = head_seq | seq_of[i3];
      end
    end
  end
  wire [  2:0] chain_len = tail_seq - head_seq + 3'd1;
  wire         cap_hit = chained & (chain_len >= `MHN_CHAIN_CAP);
  wire [ TW:0] reserve_plain = `MHN_TRK_BI_RESERVE + {{(TW - 1) {1'b0}}, ing_pcrd_reserve};
  wire         room_plain = (free_count_reg > reserve_plain);
  wire         room_credit = (free_count_reg > `MHN_TRK_BI_RESERVE);
  wire [N-1:0] replay_req = valid_reg & head_reg & lkpend_reg & ~lkbusy_reg;
  wire         l1_slot = chained | ~replay_any;
  assign replay_any = |replay_req;

  assign trk_req_retry = ing_req_valid & ~rq_credited & (~room_plain | cap_hit);
  assign trk_req_accept = ing_req_valid & ~trk_req_retry &
      (rq_credited ? room_credit : room_plain) & l1_slot;
  assign al_idx = free_lo;
  assign tail_rel = |(tail_vec & rel);  // the tail is a lone head releasing now

  // L4 BACK-INVALIDATION PLACEMENT (needed at L1 for a same-line new request)
  assign l4 = lk4_v_reg & sf_res_valid;
  assign bi_go = l4 & pe_bi_valid & trk_pe_valid;
  assign vic_new = bi_go & trk_req_accept & ~chained & (rq_line == sf_res_victim_addr);

  // L1: LOOKUP LAUNCH
  wire rp_valid;
  wire new_lk = trk_req_accept & ~chained & ~vic_new;
  assign trk_lk_valid = replay_any | new_lk;
  assign trk_lk_trk   = replay_any ? rp_idx : al_idx;
  assign trk_lk_addr  = replay_any ? addr_of[rp_idx] : rq_line;
  assign lk_fire      = trk_lk_valid & sf_lk_ready;

  mhn_rr_arbiter #(
      .N(N),
      .W(TW)
  ) u_pick_replay (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (replay_req),
      .take       (lk_fire),
      .grant_valid(rp_valid),
      .grant      (rp_grant),
      .grant_index(rp_idx)
  );

  // L2 AND L3
  reg lk2_v_reg;
  reg [TW-1:0] lk2_trk_reg;
  reg lk3_v_reg;
  reg [TW-1:0] lk3_trk_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      lk2_v_reg   <= 1'b0;
      lk2_trk_reg <= {TW{1'b0}};
      lk3_v_reg   <= 1'b0;
      lk3_trk_reg <= {TW{1'b0}};
      lk4_v_reg   <= 1'b0;
      lk4_trk_reg <= {TW{1'b0}};
    end else begin
      lk2_v_reg   <= lk_fire;
      lk2_trk_reg <= trk_lk_trk;
      lk3_v_reg   <= lk2_v_reg;
      lk3_trk_reg <= lk2_trk_reg;
      lk4_v_reg   <= lk3_v_reg;
      lk4_trk_reg <= lk3_trk_reg;
    end
  end
  assign look_addr = addr_of[lk3_trk_reg];

  // L3 record read for L4
  reg [`MHN_REQ_OP_W-1:0] r4_op_reg;
  reg [`MHN_SLOT_W-1:0] r4_slot_reg;
  reg r4_trusted_reg;
  reg r4_pull_reg;
  wire l3_block = |(cam_look & rd_block) | (pz_alloc & (look_addr == sf_pz_addr));
  always @(posedge clk) begin
    if (!rst_n) begin
      r4_op_reg      <= {`MHN_REQ_OP_W{1'b0}};
      r4_slot_reg    <= {`MHN_SLOT_W{1'b0}};
      r4_trusted_reg <= 1'b0;
      r4_expack_reg  <= 1'b0;
      r4_pull_reg    <= 1'b0;
      r4_block_reg   <= 1'b0;
    end else begin
      r4_pull_reg <= pull_reg[lk3_trk_reg];
      r4_op_reg <= pull_reg[lk3_trk_reg] ? pullop_of[lk3_trk_reg] : op_of[lk3_trk_reg];
      r4_slot_reg <= pull_reg[lk3_trk_reg] ? {1'b0, stslot_of[lk3_trk_reg]} : slot_of[lk3_trk_reg];
      r4_trusted_reg <= pull_reg[lk3_trk_reg] ? er_node_trusted[{1'b0, stslot_of[lk3_trk_reg]}] :
          trusted_reg[lk3_trk_reg];
      r4_expack_reg <= pull_reg[lk3_trk_reg] | expack_reg[lk3_trk_reg];
      r4_block_reg <= l3_block;
    end
  end

  // L4: PROTOCOL ENGINE OR STASH UNIT
  wire is_stash = (r4_op_reg == `MHN_OP_STASH_ONCE_SHARED) ||
      (r4_op_reg == `MHN_OP_STASH_ONCE_UNIQUE) || (r4_op_reg == `MHN_OP_STASH_ONCE_SEP_SHARED) ||
      (r4_op_reg == `MHN_OP_STASH_ONCE_SEP_UNIQUE);
  wire [N-1:0] al_vec = trk_req_accept ? ({{(N - 1) {1'b0}}, 1'b1} << al_idx) : {N{1'b0}};
  wire [N-1:0] bi_free_vec = ~valid_reg & ~al_vec;
  assign st_path = is_stash & ~r4_pull_reg;
  always @(*) begin : comb_4
    integer i4;
    bi_idx = {TW{1'b0}};
    for (i4 = 0; i4 < N; i4 = i4 + 1) begin
      if (bi_free_vec[i4]) begin
        bi_idx = i4[TW-1:0];
      end
    end
  end

  // A request whose own node is quarantined ends at L4 with Comp NDERR.
  assign l4_rq           = l4 & ~r4_pull_reg & er_quarantined[r4_slot_reg];

  assign trk_pe_valid    = l4 & ~st_path & ~l4_rq;
  assign trk_pe_trk      = lk4_trk_reg;
  assign trk_pe_opcode   = r4_op_reg;
  assign trk_pe_slot     = r4_slot_reg;
  assign trk_pe_trusted  = r4_trusted_reg;
  assign trk_pe_bi_free  = |bi_free_vec;
  assign trk_pe_bi_valid = bi_go;
  assign trk_pe_bi_trk   = bi_idx;

  assign trk_st_valid    = l4 & st_path & ~l4_rq;
  assign trk_st_trk      = lk4_trk_reg;
  assign trk_st_opcode   = r4_op_reg;
  assign trk_st_ok       = stok_reg[lk4_trk_reg];
  assign trk_st_slot     = stslot_of[lk4_trk_reg];

  // WriteUnique*Stash offer: usable target that the lookup does not find in P
  wire is_wu_stash = (r4_op_reg == `MHN_OP_WRITE_UNIQUE_FULL_STASH) ||
      (r4_op_reg == `MHN_OP_WRITE_UNIQUE_PTL_STASH);
  wire [`MHN_CSLOT_W-1:0] l4_stslot = stslot_of[lk4_trk_reg];
  wire [`MHN_CSLOT_N-1:0] l4_stbit = {{(`MHN_CSLOT_N - 1) {1'b0}}, 1'b1} << l4_stslot;
  wire l4_st_held = sf_res_hit & (|(sf_res_presence & l4_stbit));
  assign trk_pe_stash = is_wu_stash & ~r4_pull_reg & stok_reg[lk4_trk_reg] &
      ~er_quarantined[{1'b0, l4_stslot}] & ~l4_st_held;
  assign trk_pe_pull = r4_pull_reg;

  assign l4_redo = trk_pe_valid & pe_redo;
  assign l4_go = l4 & ~l4_redo;
  assign l4_pe = trk_pe_valid & ~pe_redo;

  // victim chain: the back-invalidation goes ahead of the line's head
  assign vic_head = cam_vic & valid_reg & active_reg & head_reg;
  assign vic_chain = |vic_head;
  always @(*) begin : comb_5
    integer i5;
    vic_idx = {TW{1'b0}};
    vic_seq = 3'd0;
    for (i5 = 0; i5 < N; i5 = i5 + 1) begin
      if (vic_head[i5]) begin
        vic_idx = vic_idx | i5[TW-1:0];
        vic_seq = vic_seq | seq_of[i5];
      end
    end
  end

  // RELEASE SWEEP POISON ENTRIES
  // A sweep line takes an entry outside every chain. Reads of the line wait
  // for its poisoned write like for any posted write.
  assign trk_pz_ready = ~lk4_v_reg & (free_count_reg > 1);
  assign pz_alloc = sf_pz_valid & trk_pz_ready;

  // BUFFER LINE CLEAR
  // Request entries clear their line in L2; back-invalidation and sweep
  // entries take a later cycle.
  reg alloc_v_reg;
  reg [TW-1:0] alloc_trk_reg;
  wire ap_valid;
  assign ap_fire = ap_valid & ~trk_req_accept;
  mhn_rr_arbiter #(
      .N(N),
      .W(TW)
  ) u_pick_alloc (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (valid_reg & allocp_reg),
      .take       (ap_fire),
      .grant_valid(ap_valid),
      .grant      (ap_grant),
      .grant_index(ap_idx)
  );
  always @(posedge clk) begin
    if (!rst_n) begin
      alloc_v_reg   <= 1'b0;
      alloc_trk_reg <= {TW{1'b0}};
    end else begin
      alloc_v_reg   <= trk_req_accept | ap_fire;
      alloc_trk_reg <= trk_req_accept ? al_idx : ap_idx;
    end
  end
  assign trk_alloc_valid = alloc_v_reg;
  assign trk_alloc_trk   = alloc_trk_reg;

  // PROTOCOL CREDIT HEAD REPORT
  mhn_rr_arbiter #(
      .N(N),
      .W(TW)
  ) u_pick_pcrd (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (valid_reg & pcrdp_reg),
      .take       (pc_valid),
      .grant_valid(pc_valid),
      .grant      (pc_grant),
      .grant_index(pc_idx)
  );
  reg pcrd_head_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      pcrd_head_reg <= 1'b0;
    end else begin
      pcrd_head_reg <= pc_valid;
    end
  end
  assign trk_pcrd_head = pcrd_head_reg;

  // PINNED WAYS
  reg [`MHN_SF_WAYS-1:0] pin_ways;
  always @(*) begin : comb_6
    integer i6;
    pin_ways = {`MHN_SF_WAYS{1'b0}};
    for (i6 = 0; i6 < N; i6 = i6 + 1) begin
      if (cam_set[i6] & valid_reg[i6] & active_reg[i6] & head_reg[i6] & lkdone_reg[i6] &
          wayv_reg[i6]) begin
        pin_ways = pin_ways | ({{(`MHN_SF_WAYS - 1) {1'b0}}, 1'b1} << way_of[i6]);
      end
    end
  end
  assign trk_pin_ways = pin_ways;

  // FREE COUNT
  wire [1:0] alloc_n = {1'b0, trk_req_accept} + {1'b0, bi_go | pz_alloc};
  always @(posedge clk) begin
    if (!rst_n) begin
      free_count_reg <= {(TW + 1) {1'b0}};
    end else begin
      free_count_reg <= free_pop - {{(TW - 1) {1'b0}}, alloc_n};
    end
  end
  assign trk_free_count = free_count_reg;

  /* verilator lint_off UNUSEDSIGNAL */
  // The replay pick is qualified by replay_any, lookups use line addresses,
  // and entries take the credit-head pick by its one-hot grant.
  wire unused_ok = &{1'b0, rp_valid, pc_idx, rq_pa[5:0]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
