// Tracker front end: allocation and chain check in L1, lookup launch, L2 to L4 and the L4 hand-off.

`include "mhn_defs.vh"
`include "mhn_tracker_record.vh"

module mhn_tracker_front (
    input  wire                                clk,
    input  wire                                rst_n,
    input  wire [             `MHN_SLOT_N-1:0] er_node_trusted,
    input  wire [             `MHN_SLOT_N-1:0] er_quarantined,
    // ingress
    input  wire                                ing_req_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // only the address and the credited flag are used here
    input  wire [               `MHN_RQ_W-1:0] ing_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                                plain_room,
    output wire                                trk_req_accept,
    output wire                                trk_req_retry,
    output wire [                `MHN_TRK_W:0] trk_free_count,
    output wire                                trk_pcrd_release,
    output wire [             `MHN_LINE_W-1:0] request_line,
    // lookup pipeline
    output wire                                trk_lk_valid,
    input  wire                                sf_lk_ready,
    output wire [              `MHN_TRK_W-1:0] trk_lk_trk,
    output wire [             `MHN_LINE_W-1:0] trk_lk_addr,
    output wire [            `MHN_SF_WAYS-1:0] trk_pin_ways,
    output wire                                trk_held_valid,
    output wire [           `MHN_SF_WAY_W-1:0] trk_held_way,
    input  wire                                sf_res_valid,
    input  wire                                sf_res_hit,
    input  wire [            `MHN_CSLOT_N-1:0] sf_res_presence,
    input  wire                                sf_res_alloc_ok,
    input  wire                                sf_res_victim_valid,
    input  wire [             `MHN_LINE_W-1:0] sf_res_victim_addr,
    input  wire                                sf_pz_valid,
    input  wire [             `MHN_LINE_W-1:0] sf_pz_addr,
    output wire                                trk_pz_ready,
    input  wire                                bi_room,
    input  wire                                sweep_room,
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
    output wire                                trk_pe_retry_ok,
    output wire                                trk_pe_plain,
    input  wire                                pe_redo,
    input  wire                                pe_retry,
    input  wire                                pe_bi_valid,
    output wire                                trk_st_valid,
    output wire [              `MHN_TRK_W-1:0] trk_st_trk,
    output wire [           `MHN_REQ_OP_W-1:0] trk_st_opcode,
    output wire                                trk_st_ok,
    output wire [            `MHN_CSLOT_W-1:0] trk_st_slot,
    // buffer line clear
    output wire                                trk_alloc_valid,
    output wire [              `MHN_TRK_W-1:0] trk_alloc_trk,
    output wire                                trk_clear_valid,
    output wire [              `MHN_TRK_W-1:0] trk_clear_trk,
    // address compares
    output wire [             `MHN_LINE_W-1:0] lookup_addr,
    input  wire [              `MHN_TRK_N-1:0] request_match,
    input  wire [              `MHN_TRK_N-1:0] victim_match,
    input  wire [              `MHN_TRK_N-1:0] lookup_match,
    input  wire [              `MHN_TRK_N-1:0] set_match,
    // entry state
    input  wire [              `MHN_TRK_N-1:0] valid_reg,
    input  wire [              `MHN_TRK_N-1:0] active_reg,
    input  wire [              `MHN_TRK_N-1:0] head_reg,
    input  wire [              `MHN_TRK_N-1:0] successor_valid_reg,
    input  wire [            `MHN_TRK_N*3-1:0] chain_position_flat,
    input  wire [              `MHN_TRK_N-1:0] lookup_pending_reg,
    input  wire [              `MHN_TRK_N-1:0] lookup_busy_reg,
    input  wire [              `MHN_TRK_N-1:0] lookup_done_reg,
    input  wire [              `MHN_TRK_N-1:0] way_valid_reg,
    input  wire [`MHN_TRK_N*`MHN_SF_WAY_W-1:0] way_flat,
    input  wire [              `MHN_TRK_N-1:0] pull_reg,
    input  wire [              `MHN_TRK_N-1:0] credited_reg,
    input  wire [              `MHN_TRK_N-1:0] credit_release_pending_reg,
    input  wire [              `MHN_TRK_N-1:0] line_clear_queued_reg,
    input  wire [              `MHN_TRK_N-1:0] trusted_reg,
    input  wire [              `MHN_TRK_N-1:0] expect_compack_reg,
    input  wire [              `MHN_TRK_N-1:0] stash_ok_reg,
    // record reads
    output wire [              `MHN_TRK_W-1:0] replay_index_next,
    output wire [              `MHN_TRK_W-1:0] l3_index_next,
    output reg  [              `MHN_TRK_W-1:0] l3_trk_reg,
    input  wire [             `MHN_LINE_W-1:0] replay_record_addr,
    input  wire [             `MHN_LINE_W-1:0] l3_record_addr,
    input  wire [           `MHN_REQ_OP_W-1:0] l3_record_opcode,
    input  wire [           `MHN_REQ_OP_W-1:0] l3_record_pull_opcode,
    input  wire [             `MHN_SLOT_W-1:0] l3_record_slot,
    input  wire [            `MHN_CSLOT_W-1:0] l3_record_stash_slot,
    /* verilator lint_off UNUSEDSIGNAL */  // the port word is read only in the fields used here
    input  wire [               `MHN_TR_W-1:0] l4_record,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [              `MHN_TRK_N-1:0] read_blocker,
    input  wire [              `MHN_TRK_N-1:0] head_release,
    // events for the entry state
    output wire [              `MHN_TRK_W-1:0] alloc_index,
    output wire                                chained,
    output wire                                tail_release,
    output wire [              `MHN_TRK_N-1:0] tail_match,
    output reg  [                         2:0] tail_position,
    output wire                                victim_is_new,
    output wire                                lookup_fire,
    output wire                                replay_any,
    output wire [              `MHN_TRK_N-1:0] replay_grant,
    output reg                                 l4_valid_reg,
    output reg  [              `MHN_TRK_W-1:0] l4_trk_reg,
    output wire                                l4,
    output wire                                l4_requester_quarantined,
    output wire                                l4_pull_quarantined,
    output wire                                l4_redo,
    output wire                                l4_retry,
    output wire                                l4_go,
    output wire                                l4_engine_go,
    output wire                                stash_path,
    output wire                                stash_hold_way,
    output wire                                stash_victim_clear,
    output reg                                 l4_read_blocked_reg,
    output reg                                 l4_expect_compack_reg,
    output wire                                victim_alloc,
    output reg  [              `MHN_TRK_W-1:0] spare_index,
    output wire [              `MHN_TRK_N-1:0] victim_head,
    output wire                                victim_chained,
    output reg  [              `MHN_TRK_W-1:0] victim_head_index,
    output reg  [                         2:0] victim_head_position,
    output wire                                sweep_alloc,
    output wire                                line_clear_fire,
    output wire [              `MHN_TRK_N-1:0] line_clear_grant,
    output wire                                credit_release_fire,
    output wire [              `MHN_TRK_N-1:0] credit_release_grant
);

  localparam integer N = `MHN_TRK_N;
  localparam integer TW = `MHN_TRK_W;

  // ENTRY FIELDS
  wire [2:0] chain_position_of[0:N-1];
  wire [`MHN_SF_WAY_W-1:0] way_of[0:N-1];
  genvar g;
  generate
    for (g = 0; g < N; g = g + 1) begin : g_unflat
      assign chain_position_of[g] = chain_position_flat[g*3+:3];
      assign way_of[g]            = way_flat[g*`MHN_SF_WAY_W+:`MHN_SF_WAY_W];
    end
  endgenerate

  // REQUEST FIELDS
  wire [`MHN_PA_W-1:0] request_addr = ing_req[`MHN_RQ_ADDR];
  wire request_credited = ing_req[`MHN_RQ_CREDITED];
  assign request_line = request_addr[`MHN_PA_W-1:6];

  // FREE ENTRIES
  reg [TW:0] free_count_reg;
  reg [TW:0] free_total;
  always @(*) begin : comb_1
    integer i1;
    free_total = {(TW + 1) {1'b0}};
    for (i1 = 0; i1 < N; i1 = i1 + 1) begin
      free_total = free_total + {{TW{1'b0}}, ~valid_reg[i1]};
    end
  end

  // LOWEST AND HIGHEST FREE ENTRY
  // Prefix ORs from both ends keep the two picks off a 128-long chain.
  wire [N-1:0] free_entry = ~valid_reg;
  wire [N-1:0] free_upward[0:TW];
  wire [N-1:0] free_downward[0:TW];

  assign free_upward[0]   = free_entry;
  assign free_downward[0] = free_entry;

  genvar level;
  generate
    for (level = 0; level < TW; level = level + 1) begin : g_free_prefix
      assign free_upward[level+1] = free_upward[level] | (free_upward[level] << (1 << level));
      assign free_downward[level+1] = free_downward[level] | (free_downward[level] >> (1 << level));
    end
  endgenerate

  wire [ N-1:0] lowest_free = free_entry & ~(free_upward[TW] << 1);
  wire [ N-1:0] highest_free = free_entry & ~(free_downward[TW] >> 1);
  reg  [TW-1:0] free_lowest;
  reg  [TW-1:0] free_highest;

  always @(*) begin : comb_2
    integer i2;
    free_lowest  = {TW{1'b0}};
    free_highest = {TW{1'b0}};
    for (i2 = 0; i2 < N; i2 = i2 + 1) begin
      free_lowest  = free_lowest | (i2[TW-1:0] & {TW{lowest_free[i2]}});
      free_highest = free_highest | (i2[TW-1:0] & {TW{highest_free[i2]}});
    end
  end

  // L1: CHAIN CHECK FOR A NEW REQUEST
  wire [N-1:0] request_chain = request_match & valid_reg & active_reg;
  wire [N-1:0] head_match = request_chain & head_reg;
  reg  [  2:0] head_position;
  assign chained = |request_chain;
  assign tail_match = request_chain & ~successor_valid_reg;
  always @(*) begin : comb_3
    integer i3;
    tail_position = 3'd0;
    head_position = 3'd0;
    for (i3 = 0; i3 < N; i3 = i3 + 1) begin
      if (tail_match[i3]) begin
        tail_position = tail_position | chain_position_of[i3];
      end
      if (head_match[i3]) begin
        head_position = head_position | chain_position_of[i3];
      end
    end
  end
  wire [  2:0] chain_len = tail_position - head_position + 3'd1;
  wire         cap_hit = chained & (chain_len >= `MHN_CHAIN_CAP);
  wire         room_plain = plain_room;
  // A credited request finds its reserved entry, because back-invalidations
  // of other requests and the sweep leave the reserved entries free.
  wire         room_credit = (free_count_reg > {{(TW - 1) {1'b0}}, 2'd1});
  wire [N-1:0] replay_request = valid_reg & head_reg & lookup_pending_reg & ~lookup_busy_reg;
  wire         l1_slot = chained | ~replay_any;

  assign trk_req_retry = ing_req_valid & ~request_credited & (~room_plain | cap_hit);
  assign trk_req_accept = ing_req_valid & ~trk_req_retry &
      (request_credited ? room_credit : room_plain) & l1_slot;
  assign alloc_index = free_lowest;
  assign tail_release = |(tail_match & head_release);  // the tail is a lone head releasing now

  // L4 BACK-INVALIDATION PLACEMENT (needed at L1 for a same-line new request)
  assign l4 = l4_valid_reg & sf_res_valid;
  assign victim_alloc = l4 & ((pe_bi_valid & trk_pe_valid) | stash_victim_clear);
  assign victim_is_new = victim_alloc & trk_req_accept & ~chained & (request_line == sf_res_victim_addr);

  // L1: LOOKUP LAUNCH
  // The replay pick is registered one cycle ahead of its launch, because the
  // 128-entry pick and the address read behind it leave the filter no time to
  // decide sf_lk_ready and address its RAM in the same cycle. A registered pick
  // launches only while its entry still asks for a replay, and the entry it
  // holds is kept out of the next pick.
  reg           replay_valid_reg;
  reg  [ N-1:0] replay_grant_reg;
  reg  [TW-1:0] replay_index_reg;
  wire          replay_pick_valid;
  wire [ N-1:0] replay_pick;
  wire [TW-1:0] replay_pick_index;

  assign replay_any   = replay_valid_reg & |(replay_grant_reg & replay_request);
  assign replay_grant = replay_grant_reg;
  wire [TW-1:0] replay_index = replay_index_reg;

  wire new_lookup = trk_req_accept & ~chained & ~victim_is_new;
  assign trk_lk_valid = replay_any | new_lookup;
  assign trk_lk_trk   = replay_any ? replay_index : alloc_index;
  assign trk_lk_addr  = replay_any ? replay_record_addr : request_line;
  assign lookup_fire  = trk_lk_valid & sf_lk_ready;

  wire replay_load = ~replay_any | lookup_fire;
  wire [N-1:0] replay_candidates = replay_request & ~(replay_valid_reg ? replay_grant_reg : {N{1'b0}});

  mhn_rr_arbiter #(
      .N(N),
      .W(TW)
  ) u_pick_replay (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (replay_candidates),
      .take       (replay_load),
      .grant_valid(replay_pick_valid),
      .grant      (replay_pick),
      .grant_index(replay_pick_index)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      replay_valid_reg <= 1'b0;
      replay_grant_reg <= {N{1'b0}};
      replay_index_reg <= {TW{1'b0}};
    end else if (replay_load) begin
      replay_valid_reg <= replay_pick_valid;
      replay_grant_reg <= replay_pick;
      replay_index_reg <= replay_pick_index;
    end
  end
  assign replay_index_next = !rst_n ? {TW{1'b0}} : (replay_load ? replay_pick_index : replay_index_reg);

  // L2 AND L3
  reg l2_valid_reg;
  reg [TW-1:0] l2_trk_reg;
  reg l3_valid_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      l2_valid_reg <= 1'b0;
      l2_trk_reg   <= {TW{1'b0}};
      l3_valid_reg <= 1'b0;
      l3_trk_reg   <= {TW{1'b0}};
      l4_valid_reg <= 1'b0;
      l4_trk_reg   <= {TW{1'b0}};
    end else begin
      l2_valid_reg <= lookup_fire;
      l2_trk_reg   <= trk_lk_trk;
      l3_valid_reg <= l2_valid_reg;
      l3_trk_reg   <= l2_trk_reg;
      l4_valid_reg <= l3_valid_reg;
      l4_trk_reg   <= l3_trk_reg;
    end
  end
  assign l3_index_next = !rst_n ? {TW{1'b0}} : l2_trk_reg;
  assign lookup_addr   = l3_record_addr;

  // L3 record read for L4
  reg [`MHN_REQ_OP_W-1:0] l4_opcode_reg;
  reg [`MHN_SLOT_W-1:0] l4_slot_reg;
  reg l4_trusted_reg;
  reg l4_pull_reg;
  reg l4_credited_reg;
  wire l3_read_blocked = |(lookup_match & read_blocker) | (sweep_alloc & (lookup_addr == sf_pz_addr));
  always @(posedge clk) begin
    if (!rst_n) begin
      l4_opcode_reg         <= {`MHN_REQ_OP_W{1'b0}};
      l4_slot_reg           <= {`MHN_SLOT_W{1'b0}};
      l4_trusted_reg        <= 1'b0;
      l4_expect_compack_reg <= 1'b0;
      l4_pull_reg           <= 1'b0;
      l4_credited_reg       <= 1'b0;
      l4_read_blocked_reg   <= 1'b0;
    end else begin
      l4_pull_reg <= pull_reg[l3_trk_reg];
      l4_credited_reg <= credited_reg[l3_trk_reg];
      l4_opcode_reg <= pull_reg[l3_trk_reg] ? l3_record_pull_opcode : l3_record_opcode;
      l4_slot_reg <= pull_reg[l3_trk_reg] ? {1'b0, l3_record_stash_slot} : l3_record_slot;
      l4_trusted_reg <= pull_reg[l3_trk_reg] ? er_node_trusted[{1'b0, l3_record_stash_slot}] :
          trusted_reg[l3_trk_reg];
      l4_expect_compack_reg <= pull_reg[l3_trk_reg] | expect_compack_reg[l3_trk_reg];
      l4_read_blocked_reg <= l3_read_blocked;
    end
  end

  // L4: PROTOCOL ENGINE OR STASH UNIT
  wire is_stash = (l4_opcode_reg == `MHN_OP_STASH_ONCE_SHARED) ||
      (l4_opcode_reg == `MHN_OP_STASH_ONCE_UNIQUE) || (l4_opcode_reg == `MHN_OP_STASH_ONCE_SEP_SHARED) ||
      (l4_opcode_reg == `MHN_OP_STASH_ONCE_SEP_UNIQUE);
  // The spare entry is the highest free one. A request is accepted only with
  // two or more entries free, so the spare never meets the lowest free entry
  // it takes, and the spare needs no wait on the accept.
  assign stash_path = is_stash & ~l4_pull_reg;
  always @(*) begin
    spare_index = free_highest;
  end

  // PINNED-WAY LIMIT
  // A lookup with AllowRetry 1 may not pin an eleventh way of its set, which
  // keeps two ways for the at most two credited requests in the tracker. The
  // pins are the ones sent to the filter with the lookup in L2, so a pin that
  // frees before L4 still counts.
  reg [`MHN_SF_WAYS-1:0] l3_pin_ways_reg;
  reg l4_pin_full_reg;
  reg [3:0] l3_pin_count;
  always @(*) begin : comb_pin_count
    integer w;
    l3_pin_count = 4'd0;
    for (w = 0; w < `MHN_SF_WAYS; w = w + 1) begin
      l3_pin_count = l3_pin_count + {3'd0, l3_pin_ways_reg[w]};
    end
  end
  always @(posedge clk) begin
    if (!rst_n) begin
      l3_pin_ways_reg <= {`MHN_SF_WAYS{1'b0}};
      l4_pin_full_reg <= 1'b0;
    end else begin
      l3_pin_ways_reg <= trk_pin_ways;
      l4_pin_full_reg <= (l3_pin_count >= `MHN_SF_PIN_LIMIT);
    end
  end
  wire l4_plain = ~l4_credited_reg & ~l4_pull_reg;
  wire l4_retry_ok = l4_pin_full_reg & l4_plain;
  assign trk_pe_retry_ok = l4_retry_ok;
  assign trk_pe_plain = l4_plain;

  // STASH OFFERS
  // A usable target that the lookup does not find in P gets an offer.
  wire is_wu_stash = (l4_opcode_reg == `MHN_OP_WRITE_UNIQUE_FULL_STASH) ||
      (l4_opcode_reg == `MHN_OP_WRITE_UNIQUE_PTL_STASH);
  wire [`MHN_CSLOT_W-1:0] l4_stash_slot = l4_record[`MHN_TR_STASH_SLOT];
  wire [`MHN_CSLOT_N-1:0] l4_stash_bit = {{(`MHN_CSLOT_N - 1) {1'b0}}, 1'b1} << l4_stash_slot;
  wire l4_stashee_holds = sf_res_hit & (|(sf_res_presence & l4_stash_bit));
  wire l4_stashee_quarantined = er_quarantined[{1'b0, l4_stash_slot}];
  wire l4_stash_offer = stash_ok_reg[l4_trk_reg] & ~l4_stashee_quarantined & ~l4_stashee_holds;
  assign trk_pe_stash = is_wu_stash & ~l4_pull_reg & l4_stash_offer;
  assign trk_pe_pull = l4_pull_reg;

  // STASH WAY RESERVATION
  // An offer holds a way of its set from its first lookup to its end. When
  // the line is absent the lookup takes the way a new line would take, and a
  // valid victim there gets its back-invalidation and its way freed now.
  // Without such a way the lookup is made again, as for a read.
  wire stash_offer_any = l4 & ~l4_requester_quarantined & (stash_path | trk_pe_stash) & l4_stash_offer;

  // Every offer holds a way, and a StashOnce that hits keeps its line's way,
  // so both are retried at the limit. An offer with AllowRetry 1 whose victim
  // finds no entry outside the credited reserve is retried as well. The
  // engine decides the other requests.
  wire stash_entry_short = ~sf_res_hit & sf_res_alloc_ok & sf_res_victim_valid & ~trk_pe_bi_free;
  wire l4_stash_retry = ~l4_requester_quarantined &
      ((l4_retry_ok & (stash_offer_any | (l4 & stash_path & sf_res_hit))) |
       (l4_plain & stash_offer_any & stash_entry_short));
  wire stash_offer = stash_offer_any & ~l4_stash_retry;
  wire stash_reserve = stash_offer & ~sf_res_hit;
  wire stash_reserve_redo = stash_reserve & (~sf_res_alloc_ok | (sf_res_victim_valid & ~trk_pe_bi_free));
  assign stash_victim_clear = stash_reserve & ~stash_reserve_redo & sf_res_victim_valid;
  assign stash_hold_way = stash_offer & ~stash_reserve_redo;

  // A request whose own node is quarantined ends at L4 with Comp NDERR.
  assign l4_requester_quarantined = l4 & ~l4_pull_reg & er_quarantined[l4_slot_reg];

  // A pull whose stashee is quarantined ends at its second lookup with the
  // stashee's Comp NDERR.
  assign l4_pull_quarantined = l4 & l4_pull_reg & er_quarantined[l4_slot_reg];

  assign trk_pe_valid             = l4 & ~stash_path & ~l4_requester_quarantined & ~l4_pull_quarantined &
      ~stash_reserve_redo & ~l4_stash_retry;
  assign trk_pe_trk               = l4_trk_reg;
  assign trk_pe_opcode            = l4_opcode_reg;
  assign trk_pe_slot              = l4_slot_reg;
  assign trk_pe_trusted           = l4_trusted_reg;
  assign trk_pe_bi_free           = l4_credited_reg ? |free_entry : bi_room;
  assign trk_pe_bi_valid          = victim_alloc;
  assign trk_pe_bi_trk            = spare_index;

  assign trk_st_valid             = l4 & stash_path & ~l4_requester_quarantined & ~stash_reserve_redo &
      ~l4_stash_retry;
  assign trk_st_trk               = l4_trk_reg;
  assign trk_st_opcode            = l4_opcode_reg;
  assign trk_st_ok                = stash_ok_reg[l4_trk_reg] & ~l4_stashee_quarantined;
  assign trk_st_slot              = l4_stash_slot;

  assign l4_redo = (trk_pe_valid & pe_redo) | stash_reserve_redo;
  assign l4_retry = l4_stash_retry | pe_retry;
  assign l4_go = l4 & ~l4_redo;
  assign l4_engine_go = trk_pe_valid & ~pe_redo & ~pe_retry;

  // victim chain: the back-invalidation goes ahead of the line's head
  assign victim_head = victim_match & valid_reg & active_reg & head_reg;
  assign victim_chained = |victim_head;
  always @(*) begin : comb_5
    integer i5;
    victim_head_index = {TW{1'b0}};
    victim_head_position = 3'd0;
    for (i5 = 0; i5 < N; i5 = i5 + 1) begin
      if (victim_head[i5]) begin
        victim_head_index = victim_head_index | i5[TW-1:0];
        victim_head_position = victim_head_position | chain_position_of[i5];
      end
    end
  end

  // RELEASE SWEEP POISON ENTRIES
  // A sweep line takes an entry outside every chain and outside the credited
  // reserve. Reads of the line wait for its poisoned write like for any
  // posted write.
  assign trk_pz_ready = ~l4_valid_reg & sweep_room;
  assign sweep_alloc  = sf_pz_valid & trk_pz_ready;

  // BUFFER LINE CLEAR AND CREDIT RELEASE PICKS
  mhn_tracker_clear_pick u_clear_pick (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .valid_reg                 (valid_reg),
      .line_clear_queued_reg     (line_clear_queued_reg),
      .credit_release_pending_reg(credit_release_pending_reg),
      .trk_req_accept            (trk_req_accept),
      .alloc_index               (alloc_index),
      .trk_alloc_valid           (trk_alloc_valid),
      .trk_alloc_trk             (trk_alloc_trk),
      .trk_clear_valid           (trk_clear_valid),
      .trk_clear_trk             (trk_clear_trk),
      .line_clear_fire           (line_clear_fire),
      .line_clear_grant          (line_clear_grant),
      .credit_release_fire       (credit_release_fire),
      .credit_release_grant      (credit_release_grant),
      .trk_pcrd_release          (trk_pcrd_release)
  );

  // PINNED WAYS
  // A head pins its way once its lookup is done, and a stash keeps its way
  // pinned through the second lookup of its pull. A lookup is never kept
  // from the way its own entry holds.
  function automatic [`MHN_SF_WAYS-1:0] way_bit;
    input [`MHN_SF_WAY_W-1:0] way;
    reg [3:0] high;
    reg [3:0] low;
    integer w;
    begin
      high = 4'd1 << way[3:2];
      low  = 4'd1 << way[1:0];
      for (w = 0; w < `MHN_SF_WAYS; w = w + 1) begin
        way_bit[w] = high[w/4] & low[w%4];
      end
    end
  endfunction

  reg [`MHN_SF_WAYS-1:0] pin_ways;
  always @(*) begin : comb_6
    integer i6;
    pin_ways = {`MHN_SF_WAYS{1'b0}};
    for (i6 = 0; i6 < N; i6 = i6 + 1) begin
      if (set_match[i6] & valid_reg[i6] & active_reg[i6] & head_reg[i6] &
          (lookup_done_reg[i6] | pull_reg[i6]) & way_valid_reg[i6] &
          ~(l2_valid_reg & (l2_trk_reg == i6[TW-1:0]))) begin
        pin_ways = pin_ways | way_bit(way_of[i6]);
      end
    end
  end
  assign trk_pin_ways = pin_ways;

  // The second lookup of a pull takes the way its stash holds.
  assign trk_held_valid = l2_valid_reg & valid_reg[l2_trk_reg] & pull_reg[l2_trk_reg] &
      way_valid_reg[l2_trk_reg];
  assign trk_held_way = way_of[l2_trk_reg];

  // FREE COUNT
  wire [1:0] alloc_count = {1'b0, trk_req_accept} + {1'b0, victim_alloc | sweep_alloc};
  always @(posedge clk) begin
    if (!rst_n) begin
      free_count_reg <= {(TW + 1) {1'b0}};
    end else begin
      free_count_reg <= free_total - {{(TW - 1) {1'b0}}, alloc_count};
    end
  end
  assign trk_free_count = free_count_reg;

  /* verilator lint_off UNUSEDSIGNAL */  // lookups use line addresses
  wire unused_offset = &{1'b0, request_addr[5:0]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
