// Tracker reservations for credited requests and the release sweep, and atomic operand slots.

`include "mhn_defs.vh"

module mhn_tracker_reserve (
    input  wire                  clk,
    input  wire                  rst_n,
    // entry state
    input  wire [`MHN_TRK_N-1:0] valid_reg,
    input  wire [`MHN_TRK_N-1:0] credited_reg,
    input  wire [`MHN_TRK_N-1:0] lookup_done_reg,
    input  wire [`MHN_TRK_N-1:0] pull_reg,
    input  wire [`MHN_TRK_N-1:0] is_atomic_reg,
    // ingress
    input  wire                  ing_req_valid,
    input  wire                  ing_req_credited,
    input  wire [           1:0] ing_pcrd_reserve,
    input  wire                  ing_pcrd_next,
    input  wire [  `MHN_TRK_W:0] free_count,
    // release sweep
    input  wire                  sweep_busy,
    input  wire                  sweep_alloc,
    input  wire [`MHN_TRK_W-1:0] spare_index,
    // lookup pipeline
    input  wire [`MHN_TRK_W-1:0] l3_trk_reg,
    input  wire                  l4_engine_go,
    input  wire                  at_done_valid,
    input  wire                  atomic_slot_fire,
    input  wire [           4:0] data_held,
    // decisions
    output wire                  plain_room,
    output wire                  bi_room,
    output wire                  sweep_room,
    output wire                  batch_room,
    output wire                  grant_room,
    output reg  [  `MHN_TRK_W:0] sweep_count_reg,
    output wire                  slot_short,
    output wire                  pace_short,
    output reg  [           3:0] slot_claims_reg,
    output wire [           3:0] credit_owed,
    output wire [           3:0] credit_reserve
);

  localparam integer N = `MHN_TRK_N;
  localparam integer TW = `MHN_TRK_W;

  // CREDITED ENTRIES BEFORE THEIR LOOKUP
  // At most two credited requests are in the tracker, so the count needs
  // only the first and the second set bit.
  wire [N-1:0] credit_lookup = valid_reg & credited_reg & ~lookup_done_reg & ~pull_reg;
  wire [N-1:0] below[0:TW];

  assign below[0] = credit_lookup << 1;

  genvar level;
  generate
    for (level = 0; level < TW; level = level + 1) begin : g_below
      assign below[level+1] = below[level] | (below[level] << (1 << level));
    end
  endgenerate

  wire credit_lookup_one = |credit_lookup;
  wire credit_lookup_two = |(credit_lookup & below[TW]);
  wire [1:0] credit_lookup_count = credit_lookup_two ? 2'd2 : {1'b0, credit_lookup_one};

  // RESERVED ENTRIES
  // A grant is owed two entries, one for its request and one for that
  // request's back-invalidation, from the grant until the request is
  // accepted, and then one until its lookup is done. The ingress stops
  // counting a grant when its request leaves the input register, so a
  // credited request at the tracker's port is counted here. The reserve adds
  // two entries for the next grant while a slot is owed a credit. Requests
  // with AllowRetry 1, their back-invalidations and sweep lines leave the
  // whole reserve free, so the next grant finds its entries once the slice
  // frees them and no new request can take them first.
  wire [1:0] granted = ing_pcrd_reserve - {1'b0, ing_pcrd_next};
  wire [2:0] waiting_credit = {1'b0, granted} + {2'd0, ing_req_valid & ing_req_credited};
  assign credit_owed = {waiting_credit, 1'b0} + {2'd0, credit_lookup_count};
  assign credit_reserve = credit_owed + {1'b0, ing_pcrd_next, 1'b0};

  wire [TW:0] reserve_wide = {{(TW - 3) {1'b0}}, credit_reserve};

  // SWEEP ENTRIES
  // Counted like the free entries, from the registered valid bits plus this
  // cycle's allocation, so the sum of the two moves only with other entries.
  reg [N-1:0] sweep_entry_reg;
  reg [TW:0] sweep_total;

  always @(*) begin : count_sweep
    integer count_index;
    sweep_total = {(TW + 1) {1'b0}};
    for (count_index = 0; count_index < N; count_index = count_index + 1) begin
      sweep_total = sweep_total + {{TW{1'b0}}, valid_reg[count_index] & sweep_entry_reg[count_index]};
    end
  end

  always @(posedge clk) begin : mark_sweep
    integer index;
    if (!rst_n) begin
      sweep_entry_reg <= {N{1'b0}};
      sweep_count_reg <= {(TW + 1) {1'b0}};
    end else begin
      for (index = 0; index < N; index = index + 1) begin
        if (sweep_alloc && spare_index == index[TW-1:0]) begin
          sweep_entry_reg[index] <= 1'b1;
        end else if (!valid_reg[index]) begin
          sweep_entry_reg[index] <= 1'b0;
        end
      end
      sweep_count_reg <= sweep_total + {{TW{1'b0}}, sweep_alloc};
    end
  end

  // SWEEP KEEP
  // While a release sweep runs, every consumer other than the sweep and the
  // credited requests leaves free, beyond the owed entries, the next grant's
  // two, one spare and an entry for every line of a set that the sweep does
  // not yet hold. The sweep reads a set only once it holds no entry and the
  // keep is in place, so every owned line of the set finds an entry. A
  // credited request at the port counts twice in the owed entries, by its
  // grant and as waiting, so the keep adds two for it.
  localparam [TW+1:0] KeepBase = 5 + `MHN_SF_WAYS;
  localparam [TW+1:0] PlainMargin = 4;
  localparam [TW+1:0] GrantMargin = 2;
  wire [TW+1:0] sweep_free = {1'b0, free_count} + {1'b0, sweep_count_reg};
  wire [TW+1:0] sweep_keep = {{(TW - 2) {1'b0}}, credit_owed} + KeepBase;
  wire          keep_plain = !sweep_busy || sweep_free > sweep_keep + PlainMargin;
  wire          keep_bi = !sweep_busy || sweep_free > sweep_keep;

  // A grant adds two owed entries, and a back-invalidation may take one in
  // the same cycle.
  assign grant_room = !sweep_busy || sweep_free > sweep_keep + GrantMargin;

  // The set read is registered off the filter's bank enables. A line taken
  // in this cycle clears it at once, before the count shows the line.
  wire batch_free = sweep_count_reg == {(TW + 1) {1'b0}} && {1'b0, free_count} >= sweep_keep;
  reg  batch_room_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      batch_room_reg <= 1'b0;
    end else begin
      batch_room_reg <= batch_free && !sweep_alloc && sweep_busy;
    end
  end
  assign batch_room = batch_room_reg;

  assign plain_room = free_count > reserve_wide + `MHN_TRK_BI_RESERVE && keep_plain;
  assign bi_room    = free_count > reserve_wide && keep_bi;
  assign sweep_room = free_count > reserve_wide + 1'b1;

  // OPERAND SLOT CLAIMS
  // An atomic claims a slot when it passes L4 and gives it back with the
  // ALU's done pulse. Claims by requests with AllowRetry 1 stop at six, so
  // the two credited atomics always find a slot.
  reg l4_atomic_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      l4_atomic_reg   <= 1'b0;
      slot_claims_reg <= 4'd0;
    end else begin
      l4_atomic_reg <= is_atomic_reg[l3_trk_reg];
      slot_claims_reg <= slot_claims_reg + {3'd0, l4_engine_go & l4_atomic_reg} - {3'd0, at_done_valid};
    end
  end

  assign slot_short = l4_atomic_reg & (slot_claims_reg >= `MHN_ALU_SLOT_PLAIN);

  // HELD DATA RESPONSES
  // An atomic between its claim and its slot will queue a DBIDResp, so it
  // counts with the responses the pacing holds. A write, copy-back or atomic
  // with AllowRetry 1 is retried at L4 while four are held, which keeps the
  // order queue at six with the two credited requests.
  reg [3:0] slot_waiting_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      slot_waiting_reg <= 4'd0;
    end else begin
      slot_waiting_reg <= slot_waiting_reg + {3'd0, l4_engine_go & l4_atomic_reg} - {3'd0, atomic_slot_fire};
    end
  end
  assign pace_short = ({1'b0, data_held} + {2'd0, slot_waiting_reg}) >= `MHN_WD_HELD_PLAIN;

endmodule
