// Tracker entry flags, hazard chain and lookup state.

`include "mhn_defs.vh"

module mhn_tracker_chain (
    input  wire                                clk,
    input  wire                                rst_n,
    // new request
    input  wire                                req_accept,
    input  wire [              `MHN_TRK_W-1:0] alloc_index,
    /* verilator lint_off UNUSEDSIGNAL */  // the request's fields are kept in the record
    input  wire [               `MHN_RQ_W-1:0] ing_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                                chained,
    input  wire                                tail_release,
    input  wire [              `MHN_TRK_N-1:0] tail_match,
    input  wire [                         2:0] tail_position,
    input  wire                                victim_is_new,
    // lookups
    input  wire                                lookup_fire,
    input  wire                                replay_any,
    input  wire [              `MHN_TRK_N-1:0] replay_grant,
    input  wire                                l4,
    input  wire [              `MHN_TRK_W-1:0] l4_trk,
    input  wire                                l4_requester_quarantined,
    input  wire                                l4_redo,
    input  wire [           `MHN_SF_WAY_W-1:0] sf_res_way,
    input  wire                                sf_res_hit,
    input  wire                                pe_upd_valid,
    input  wire                                pe_upd_line_valid,
    input  wire                                l4_hold_way,
    // back-invalidation and sweep entries
    input  wire                                victim_alloc,
    input  wire [              `MHN_TRK_W-1:0] spare_index,
    input  wire [            `MHN_CSLOT_N-1:0] sf_res_victim_presence,
    input  wire                                sf_res_victim_owner_valid,
    input  wire [            `MHN_CSLOT_W-1:0] sf_res_victim_owner,
    input  wire                                victim_chained,
    input  wire [              `MHN_TRK_W-1:0] victim_head_index,
    input  wire [                         2:0] victim_head_position,
    input  wire [              `MHN_TRK_N-1:0] victim_head,
    input  wire                                sweep_alloc,
    // stash pull, release, retirement, credit report
    input  wire                                st_cmp_valid,
    input  wire [              `MHN_TRK_W-1:0] st_cmp_trk,
    input  wire                                st_cmp_pull,
    input  wire                                pull_lookup_fire,
    input  wire [              `MHN_TRK_N-1:0] pull_lookup_grant,
    input  wire [              `MHN_TRK_N-1:0] head_release,
    input  wire [              `MHN_TRK_N-1:0] memory_write_outstanding_reg,
    input  wire [              `MHN_TRK_N-1:0] forward_source_busy,
    input  wire                                mi_mw_done_valid,
    input  wire [              `MHN_TRK_W-1:0] mi_mw_done_trk,
    input  wire                                credit_release_fire,
    input  wire [              `MHN_TRK_N-1:0] credit_release_grant,
    // chain and lookup state
    output reg  [              `MHN_TRK_N-1:0] valid_reg,
    output reg  [              `MHN_TRK_N-1:0] active_reg,
    output reg  [              `MHN_TRK_N-1:0] head_reg,
    output reg  [              `MHN_TRK_N-1:0] successor_valid_reg,
    output wire [   `MHN_TRK_N*`MHN_TRK_W-1:0] successor_flat,
    output wire [            `MHN_TRK_N*3-1:0] chain_position_flat,
    output reg  [              `MHN_TRK_N-1:0] lookup_pending_reg,
    output reg  [              `MHN_TRK_N-1:0] lookup_busy_reg,
    output reg  [              `MHN_TRK_N-1:0] lookup_done_reg,
    output reg  [              `MHN_TRK_N-1:0] way_valid_reg,
    output wire [`MHN_TRK_N*`MHN_SF_WAY_W-1:0] way_flat,
    output reg  [              `MHN_TRK_N-1:0] home_entry_reg,
    output wire [ `MHN_TRK_N*`MHN_CSLOT_N-1:0] victim_presence_flat,
    output reg  [              `MHN_TRK_N-1:0] victim_owner_valid_reg,
    output wire [ `MHN_TRK_N*`MHN_CSLOT_W-1:0] victim_owner_flat,
    output reg  [              `MHN_TRK_N-1:0] pull_reg,
    output reg  [              `MHN_TRK_N-1:0] credited_reg,
    output reg  [              `MHN_TRK_N-1:0] credit_release_pending_reg,
    // request flags
    output reg  [              `MHN_TRK_N-1:0] expect_compack_reg,
    output reg  [              `MHN_TRK_N-1:0] trusted_reg,
    output reg  [              `MHN_TRK_N-1:0] stash_ok_reg,
    output reg  [              `MHN_TRK_N-1:0] stash_lpid_valid_reg
);

  localparam integer N = `MHN_TRK_N;
  localparam integer TW = `MHN_TRK_W;

  // REQUEST FLAGS
  reg [N-1:0] expect_compack_next;
  reg [N-1:0] credited_next;
  reg [N-1:0] trusted_next;
  reg [N-1:0] stash_ok_next;
  reg [N-1:0] stash_lpid_valid_next;

  // CHAIN AND LOOKUP STATE
  reg [N-1:0] valid_next;
  reg [N-1:0] active_next;
  reg [N-1:0] head_next;
  reg [N-1:0] successor_valid_next;
  reg [TW-1:0] successor_reg[0:N-1];
  reg [TW-1:0] successor_next[0:N-1];
  reg [2:0] chain_position_reg[0:N-1];  // position in chain, modulo 8
  reg [2:0] chain_position_next[0:N-1];
  reg [N-1:0] lookup_pending_next;
  reg [N-1:0] lookup_busy_next;
  reg [N-1:0] lookup_done_next;
  reg [N-1:0] way_valid_next;
  reg [`MHN_SF_WAY_W-1:0] way_reg[0:N-1];
  reg [`MHN_SF_WAY_W-1:0] way_next[0:N-1];
  reg [N-1:0] home_entry_next;
  reg [`MHN_CSLOT_N-1:0] victim_presence_reg[0:N-1];
  reg [`MHN_CSLOT_N-1:0] victim_presence_next[0:N-1];
  reg [N-1:0] victim_owner_valid_next;
  reg [`MHN_CSLOT_W-1:0] victim_owner_reg[0:N-1];
  reg [`MHN_CSLOT_W-1:0] victim_owner_next[0:N-1];
  reg [N-1:0] pull_next;
  reg [N-1:0] credit_release_pending_next;  // credited entry released, not yet reported
  reg [N-1:0] forward_source_last_reg;  // forward_source_busy of the last cycle

  // REQUEST FIELDS
  wire request_credited = ing_req[`MHN_RQ_CREDITED];

  // FLAT OUTPUTS
  genvar g;
  generate
    for (g = 0; g < N; g = g + 1) begin : g_flat
      assign successor_flat[g*TW+:TW] = successor_reg[g];
      assign chain_position_flat[g*3+:3] = chain_position_reg[g];
      assign way_flat[g*`MHN_SF_WAY_W+:`MHN_SF_WAY_W] = way_reg[g];
      assign victim_presence_flat[g*`MHN_CSLOT_N+:`MHN_CSLOT_N] = victim_presence_reg[g];
      assign victim_owner_flat[g*`MHN_CSLOT_W+:`MHN_CSLOT_W] = victim_owner_reg[g];
    end
  endgenerate

  // SUCCESSOR DECODE
  // Every released head decodes its successor index in two groups of bits,
  // and entry j becomes head when any row selects column j.
  localparam integer HIGH_N = N / 16;
  wire [N*N-1:0] handoff_matrix;  // column-major, bit j*N+i set when i hands over to j
  wire [  N-1:0] handoff;
  genvar h;
  genvar l;
  generate
    for (g = 0; g < N; g = g + 1) begin : g_successor
      wire pass = head_release[g] & successor_valid_reg[g];
      wire [HIGH_N-1:0] high_select = {{(HIGH_N - 1) {1'b0}}, pass} << successor_reg[g][TW-1:4];
      wire [15:0] low_select = 16'd1 << successor_reg[g][3:0];
      for (h = 0; h < HIGH_N; h = h + 1) begin : g_high
        for (l = 0; l < 16; l = l + 1) begin : g_low
          assign handoff_matrix[(h*16+l)*N+g] = high_select[h] & low_select[l];
        end
      end
    end
    for (g = 0; g < N; g = g + 1) begin : g_handoff
      assign handoff[g] = |handoff_matrix[g*N+:N];
    end
  endgenerate

  // NEXT STATE
  always @(*) begin : comb_1
    integer i;
    valid_next                  = valid_reg;
    active_next                 = active_reg;
    head_next                   = head_reg;
    successor_valid_next        = successor_valid_reg;
    lookup_pending_next         = lookup_pending_reg;
    lookup_busy_next            = lookup_busy_reg;
    lookup_done_next            = lookup_done_reg;
    way_valid_next              = way_valid_reg;
    home_entry_next             = home_entry_reg;
    victim_owner_valid_next     = victim_owner_valid_reg;
    pull_next                   = pull_reg;
    credit_release_pending_next = credit_release_pending_reg;
    expect_compack_next         = expect_compack_reg;
    credited_next               = credited_reg;
    trusted_next                = trusted_reg;
    stash_ok_next               = stash_ok_reg;
    stash_lpid_valid_next       = stash_lpid_valid_reg;

    for (i = 0; i < N; i = i + 1) begin
      successor_next[i]       = successor_reg[i];
      chain_position_next[i]  = chain_position_reg[i];
      way_next[i]             = way_reg[i];
      victim_presence_next[i] = victim_presence_reg[i];
      victim_owner_next[i]    = victim_owner_reg[i];

      // release of a head; its successor becomes head and replays
      if (head_release[i]) begin
        active_next[i] = 1'b0;
        head_next[i] = 1'b0;
        successor_valid_next[i] = 1'b0;
        lookup_done_next[i] = 1'b0;
        way_valid_next[i] = 1'b0;
        valid_next[i] = memory_write_outstanding_reg[i] | forward_source_busy[i];
      end

      // A posted line being forwarded outlives its B and retires when the send ends.
      if (forward_source_last_reg[i] && !forward_source_busy[i] && valid_reg[i] && !active_reg[i] && !memory_write_outstanding_reg[i]) begin
        valid_next[i] = 1'b0;
      end

      // L1 replay launch
      if (lookup_fire && replay_any && replay_grant[i]) begin
        lookup_pending_next[i] = 1'b0;
        lookup_busy_next[i] = 1'b1;
      end

      // L1 allocation of a new request
      if (req_accept && (alloc_index == i[TW-1:0])) begin
        valid_next[i]            = 1'b1;
        active_next[i]           = 1'b1;
        expect_compack_next[i]   = ing_req[`MHN_RQ_EXPCOMPACK];
        credited_next[i]         = request_credited;
        trusted_next[i]          = ing_req[`MHN_RQ_TRUSTED];
        stash_ok_next[i]         = ing_req[`MHN_RQ_STASHOK];
        stash_lpid_valid_next[i] = ing_req[`MHN_RQ_STASHLPIDV];
        home_entry_next[i]       = 1'b0;
        pull_next[i]             = 1'b0;
        successor_valid_next[i]  = 1'b0;
        lookup_done_next[i]      = 1'b0;
        way_valid_next[i]        = 1'b0;
        if (chained && !tail_release) begin
          head_next[i]   = 1'b0;
          lookup_pending_next[i] = 1'b1;
          lookup_busy_next[i] = 1'b0;
          chain_position_next[i]    = tail_position + 3'd1;
        end else if (victim_is_new) begin
          head_next[i]   = 1'b0;
          lookup_pending_next[i] = 1'b1;
          lookup_busy_next[i] = 1'b0;
          chain_position_next[i]    = 3'd1;
        end else begin
          head_next[i]   = 1'b1;
          lookup_pending_next[i] = ~lookup_fire | replay_any | chained;
          lookup_busy_next[i] = lookup_fire & ~replay_any & ~chained;
          chain_position_next[i]    = 3'd0;
        end
      end

      // link behind the tail
      if (req_accept && chained && !tail_release && tail_match[i]) begin
        successor_valid_next[i] = 1'b1;
        successor_next[i] = alloc_index;
      end

      // L4 outcome
      if (l4 && (l4_trk == i[TW-1:0])) begin
        lookup_busy_next[i] = 1'b0;
        if (l4_requester_quarantined) begin
          lookup_done_next[i] = 1'b1;
          way_valid_next[i]   = 1'b0;
        end else if (l4_redo) begin
          lookup_pending_next[i] = 1'b1;
        end else begin
          // A stash offer holds its way from this lookup to its end, also
          // when its line is absent or a WriteUnique*Stash takes it out.
          lookup_done_next[i] = 1'b1;
          way_next[i]    = sf_res_way;
          way_valid_next[i]   = (pe_upd_valid ? pe_upd_line_valid : sf_res_hit) | l4_hold_way;
        end
      end

      // back-invalidation entry, ahead of the victim line's waiting head
      if (victim_alloc && (spare_index == i[TW-1:0])) begin
        valid_next[i]              = 1'b1;
        active_next[i]             = 1'b1;
        head_next[i]               = 1'b1;
        home_entry_next[i]         = 1'b1;
        expect_compack_next[i]     = 1'b0;
        credited_next[i]           = 1'b0;
        stash_ok_next[i]           = 1'b0;
        pull_next[i]               = 1'b0;
        lookup_pending_next[i]     = 1'b0;
        lookup_busy_next[i]        = 1'b0;
        lookup_done_next[i]        = 1'b1;
        way_valid_next[i]          = 1'b0;
        victim_presence_next[i]    = sf_res_victim_presence;
        victim_owner_valid_next[i] = sf_res_victim_owner_valid;
        victim_owner_next[i]       = sf_res_victim_owner;
        if (victim_chained) begin
          successor_valid_next[i] = 1'b1;
          successor_next[i] = victim_head_index;
          chain_position_next[i] = victim_head_position - 3'd1;
        end else if (victim_is_new) begin
          successor_valid_next[i] = 1'b1;
          successor_next[i] = alloc_index;
          chain_position_next[i] = 3'd0;
        end else begin
          successor_valid_next[i] = 1'b0;
          chain_position_next[i]  = 3'd0;
        end
      end
      if (victim_alloc && victim_head[i]) begin
        head_next[i] = 1'b0;
      end

      // release sweep entry, outside every chain
      if (sweep_alloc && !victim_alloc && (spare_index == i[TW-1:0])) begin
        valid_next[i]              = 1'b1;
        active_next[i]             = 1'b0;
        head_next[i]               = 1'b0;
        home_entry_next[i]         = 1'b1;
        expect_compack_next[i]     = 1'b0;
        credited_next[i]           = 1'b0;
        stash_ok_next[i]           = 1'b0;
        pull_next[i]               = 1'b0;
        successor_valid_next[i]    = 1'b0;
        chain_position_next[i]     = 3'd0;
        lookup_pending_next[i]     = 1'b0;
        lookup_busy_next[i]        = 1'b0;
        lookup_done_next[i]        = 1'b1;
        way_valid_next[i]          = 1'b0;
        victim_owner_valid_next[i] = 1'b0;
      end

      // stash pull: a second lookup with the stashee as requester. The way
      // of the first lookup stays held (pinned) through it.
      if (st_cmp_valid && st_cmp_pull && (st_cmp_trk == i[TW-1:0])) begin
        pull_next[i] = 1'b1;
        lookup_pending_next[i] = 1'b1;
        lookup_done_next[i] = 1'b0;
      end

      // pulled WriteUnique*Stash: the second lookup records the stashee
      if (pull_lookup_fire && pull_lookup_grant[i]) begin
        pull_next[i] = 1'b1;
        lookup_pending_next[i] = 1'b1;
        lookup_done_next[i] = 1'b0;
      end

      // retirement of a posted entry on its B
      if (mi_mw_done_valid && (mi_mw_done_trk == i[TW-1:0])) begin
        if ((!active_reg[i] || head_release[i]) && !forward_source_busy[i]) begin
          valid_next[i] = 1'b0;
        end
      end

      // credit report, which outlives the entry
      if (credit_release_fire && credit_release_grant[i]) begin
        credit_release_pending_next[i] = 1'b0;
      end
      if (head_release[i] && credited_reg[i]) begin
        credit_release_pending_next[i] = 1'b1;
        credited_next[i] = 1'b0;
      end
    end

    // successors of released heads
    head_next           = head_next | handoff;
    lookup_pending_next = lookup_pending_next | handoff;
  end

  // REGISTERS
  always @(posedge clk) begin : seq_2
    integer i2;
    if (!rst_n) begin
      valid_reg                  <= {N{1'b0}};
      active_reg                 <= {N{1'b0}};
      head_reg                   <= {N{1'b0}};
      successor_valid_reg        <= {N{1'b0}};
      lookup_pending_reg         <= {N{1'b0}};
      lookup_busy_reg            <= {N{1'b0}};
      lookup_done_reg            <= {N{1'b0}};
      way_valid_reg              <= {N{1'b0}};
      home_entry_reg             <= {N{1'b0}};
      victim_owner_valid_reg     <= {N{1'b0}};
      pull_reg                   <= {N{1'b0}};
      credit_release_pending_reg <= {N{1'b0}};
      forward_source_last_reg    <= {N{1'b0}};
      expect_compack_reg         <= {N{1'b0}};
      credited_reg               <= {N{1'b0}};
      trusted_reg                <= {N{1'b0}};
      stash_ok_reg               <= {N{1'b0}};
      stash_lpid_valid_reg       <= {N{1'b0}};
      for (i2 = 0; i2 < N; i2 = i2 + 1) begin
        successor_reg[i2] <= {TW{1'b0}};
        chain_position_reg[i2] <= 3'd0;
      end
    end else begin
      valid_reg                  <= valid_next;
      active_reg                 <= active_next;
      head_reg                   <= head_next;
      successor_valid_reg        <= successor_valid_next;
      lookup_pending_reg         <= lookup_pending_next;
      lookup_busy_reg            <= lookup_busy_next;
      lookup_done_reg            <= lookup_done_next;
      way_valid_reg              <= way_valid_next;
      home_entry_reg             <= home_entry_next;
      victim_owner_valid_reg     <= victim_owner_valid_next;
      pull_reg                   <= pull_next;
      credit_release_pending_reg <= credit_release_pending_next;
      forward_source_last_reg    <= forward_source_busy;
      expect_compack_reg         <= expect_compack_next;
      credited_reg               <= credited_next;
      trusted_reg                <= trusted_next;
      stash_ok_reg               <= stash_ok_next;
      stash_lpid_valid_reg       <= stash_lpid_valid_next;
      for (i2 = 0; i2 < N; i2 = i2 + 1) begin
        successor_reg[i2] <= successor_next[i2];
        chain_position_reg[i2] <= chain_position_next[i2];
      end
    end
  end

  // Ways and victim fields are qualified by the state above and need no reset.
  always @(posedge clk) begin : seq_3
    integer i3;
    for (i3 = 0; i3 < N; i3 = i3 + 1) begin
      way_reg[i3]             <= way_next[i3];
      victim_presence_reg[i3] <= victim_presence_next[i3];
      victim_owner_reg[i3]    <= victim_owner_next[i3];
    end
  end

endmodule
