// Snoop filter L3 resolution: hit, owner, replacement way and victim.

`include "mhn_defs.vh"
`include "mhn_sf_row.vh"

module mhn_sf_resolve (
    input  wire [              2:0] slice_id,
    input  wire [ `MHN_CSLOT_N-1:0] quarantined,
    input  wire [`MHN_SF_SET_W-1:0] set,
    input  wire [`MHN_SF_RAM_W-1:0] row,
    input  wire [ `MHN_SF_WAYS-1:0] hit_ways,
    input  wire [ `MHN_SF_WAYS-1:0] pinned_ways,
    input  wire                     held_valid,
    input  wire [`MHN_SF_WAY_W-1:0] held_way,
    output wire                     hit,
    output reg  [`MHN_SF_WAY_W-1:0] way,
    output wire [ `MHN_CSLOT_N-1:0] presence,
    output wire                     owner_valid,
    output wire [ `MHN_CSLOT_W-1:0] owner,
    output wire                     owner_quar,
    output wire                     alloc_ok,
    output wire                     victim_valid,
    output wire [  `MHN_LINE_W-1:0] victim_addr,
    output wire [ `MHN_CSLOT_N-1:0] victim_presence,
    output wire                     victim_owner_valid,
    output wire                     victim_owner_quar,
    output wire [ `MHN_CSLOT_W-1:0] victim_owner
);

  localparam integer Ways = `MHN_SF_WAYS;
  localparam integer WayW = `MHN_SF_WAY_W;
  localparam integer EntryW = `MHN_SF_E_W;

  reg     [  Ways-1:0] way_valid;
  wire    [  Ways-1:0] nru;
  wire    [  Ways-1:0] free_ways;
  wire    [  Ways-1:0] invalid_ways;
  wire    [  Ways-1:0] cold_ways;
  reg     [  WayW-1:0] hit_way;
  reg     [  WayW-1:0] invalid_way;
  reg     [  WayW-1:0] cold_way;
  reg     [  WayW-1:0] free_way;
  reg     [  WayW-1:0] victim_way;
  reg     [EntryW-1:0] entry;
  wire                 entry_owner_quar;
  integer              valid_index;
  integer              pick_index;

  // WAY VECTORS
  always @* begin
    for (valid_index = 0; valid_index < Ways; valid_index = valid_index + 1) begin
      way_valid[valid_index] = row[valid_index*EntryW+`MHN_SF_E_VALID];
    end
  end

  assign nru          = row[`MHN_SF_NRU_LSB+:Ways];
  assign free_ways    = ~pinned_ways;
  assign invalid_ways = ~way_valid & free_ways;
  assign cold_ways    = ~nru & free_ways;

  // PRIORITY PICKS (lowest way first)
  always @* begin
    hit_way     = {WayW{1'b0}};
    invalid_way = {WayW{1'b0}};
    cold_way    = {WayW{1'b0}};
    free_way    = {WayW{1'b0}};
    for (pick_index = Ways - 1; pick_index >= 0; pick_index = pick_index - 1) begin
      if (hit_ways[pick_index]) begin
        hit_way = pick_index[WayW-1:0];
      end
      if (invalid_ways[pick_index]) begin
        invalid_way = pick_index[WayW-1:0];
      end
      if (cold_ways[pick_index]) begin
        cold_way = pick_index[WayW-1:0];
      end
      if (free_ways[pick_index]) begin
        free_way = pick_index[WayW-1:0];
      end
    end
  end

  // REPLACEMENT
  // An invalid way first, then a way not recently used, then any way that is
  // not pinned. Pinned ways are never chosen, even when invalid. A lookup
  // whose entry already holds a way of the set (the second lookup of a
  // stash pull) takes that way, which it left invalid.
  always @* begin
    if (held_valid) begin
      victim_way = held_way;
    end else if (|invalid_ways) begin
      victim_way = invalid_way;
    end else if (|cold_ways) begin
      victim_way = cold_way;
    end else begin
      victim_way = free_way;
    end
    way   = hit ? hit_way : victim_way;
    entry = row[way*EntryW+:EntryW];
  end

  assign hit = |hit_ways;
  assign alloc_ok = hit | held_valid | (|free_ways);

  // HIT RESULT
  // Quarantined slots are masked out of presence, and a quarantined owner is
  // named with owner_valid low so that the tracker can poison its line.
  assign entry_owner_quar = entry[`MHN_SF_E_OWNV] && quarantined[entry[`MHN_SF_E_OWNER]];
  assign presence = hit ? entry[`MHN_SF_E_PRES] & ~quarantined : {`MHN_CSLOT_N{1'b0}};
  assign owner_valid = hit && entry[`MHN_SF_E_OWNV] && !entry_owner_quar;
  assign owner_quar = hit && entry_owner_quar;
  assign owner = (hit && entry[`MHN_SF_E_OWNV]) ? entry[`MHN_SF_E_OWNER] : {`MHN_CSLOT_W{1'b0}};

  // VICTIM
  // The victim owner is reported even when quarantined, and flagged then,
  // because the back-invalidation must poison the line it owned.
  assign victim_valid = !hit && alloc_ok && entry[`MHN_SF_E_VALID];
  assign victim_presence = victim_valid ? entry[`MHN_SF_E_PRES] & ~quarantined : {`MHN_CSLOT_N{1'b0}};
  assign victim_owner_valid = victim_valid && entry[`MHN_SF_E_OWNV];
  assign victim_owner_quar = victim_valid && entry_owner_quar;
  assign victim_owner = victim_owner_valid ? entry[`MHN_SF_E_OWNER] : {`MHN_CSLOT_W{1'b0}};

  mhn_sf_line_addr u_victim_addr (
      .slice_id(slice_id),
      .tag     (entry[`MHN_SF_E_TAG]),
      .set     (set),
      .line    (victim_addr)
  );

endmodule
