// Snoop filter L4 row update for a tracker write or a release sweep step.

`include "mhn_defs.vh"
`include "mhn_sf_row.vh"

module mhn_sf_row_update (
    input  wire [`MHN_SF_RAM_W-1:0] row,
    // tracker update
    input  wire [`MHN_SF_WAY_W-1:0] way,
    input  wire [`MHN_SF_TAG_W-1:0] tag,
    input  wire                     line_valid,
    input  wire [ `MHN_CSLOT_N-1:0] presence,
    input  wire                     owner_valid,
    input  wire [ `MHN_CSLOT_W-1:0] owner,
    // release sweep
    input  wire                     sweep,
    input  wire [ `MHN_CSLOT_W-1:0] sweep_slot,
    output reg  [`MHN_SF_RAM_W-1:0] new_row,
    output reg                      sweep_changed,
    output reg  [ `MHN_SF_WAYS-1:0] sweep_owned
);

  localparam integer Ways = `MHN_SF_WAYS;
  localparam integer EntryW = `MHN_SF_E_W;

  reg     [      EntryW-1:0] entry;
  reg     [      EntryW-1:0] written;
  reg     [`MHN_CSLOT_N-1:0] slot_bit;
  reg     [        Ways-1:0] nru;
  reg     [        Ways-1:0] nru_touched;
  reg     [        Ways-1:0] way_bit;
  reg                        held;
  reg                        owned;
  integer                    index;

  always @* begin
    new_row              = row;
    sweep_changed        = 1'b0;
    sweep_owned          = {Ways{1'b0}};
    slot_bit             = {`MHN_CSLOT_N{1'b0}};
    slot_bit[sweep_slot] = 1'b1;
    way_bit              = {Ways{1'b0}};
    way_bit[way]         = 1'b1;
    nru                  = row[`MHN_SF_NRU_LSB+:Ways];
    nru_touched          = nru | way_bit;
    entry                = {EntryW{1'b0}};
    written              = {EntryW{1'b0}};
    held                 = 1'b0;
    owned                = 1'b0;

    if (sweep) begin
      // RELEASE SWEEP STEP
      // Drop the slot's presence and ownership. A line left with no holder
      // is freed, and a line the slot owned goes to the tracker for poisoning.
      for (index = 0; index < Ways; index = index + 1) begin
        entry = row[index*EntryW+:EntryW];
        owned = entry[`MHN_SF_E_VALID] && entry[`MHN_SF_E_OWNV] &&
            entry[`MHN_SF_E_OWNER] == sweep_slot;
        held = entry[`MHN_SF_E_VALID] && |(entry[`MHN_SF_E_PRES] & slot_bit);
        if (owned || held) begin
          sweep_changed = 1'b1;
          entry[`MHN_SF_E_PRES] = entry[`MHN_SF_E_PRES] & ~slot_bit;
          if (owned) begin
            entry[`MHN_SF_E_OWNV] = 1'b0;
          end
          if (entry[`MHN_SF_E_PRES] == {`MHN_CSLOT_N{1'b0}} && !entry[`MHN_SF_E_OWNV]) begin
            entry[`MHN_SF_E_VALID] = 1'b0;
          end
        end
        sweep_owned[index] = owned;
        new_row[index*EntryW+:EntryW] = entry;
      end
    end else begin
      // TRACKER UPDATE
      // The written way becomes recently used, and when that would mark every
      // way, the others are cleared. A freed way is marked not recently used.
      written[`MHN_SF_E_TAG] = tag;
      written[`MHN_SF_E_VALID] = line_valid;
      written[`MHN_SF_E_PRES] = presence;
      written[`MHN_SF_E_OWNV] = owner_valid;
      written[`MHN_SF_E_OWNER] = owner;
      new_row[way*EntryW+:EntryW] = written;
      if (!line_valid) begin
        new_row[`MHN_SF_NRU_LSB+:Ways] = nru & ~way_bit;
      end else if (&nru_touched) begin
        new_row[`MHN_SF_NRU_LSB+:Ways] = way_bit;
      end else begin
        new_row[`MHN_SF_NRU_LSB+:Ways] = nru_touched;
      end
    end
  end

endmodule
