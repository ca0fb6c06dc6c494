// Release sweep step on one set row: the slot's presence and ownership go.

`include "mhn_defs.vh"
`include "mhn_sf_row.vh"

module mhn_sf_sweep_row (
    input  wire [`MHN_SF_RAM_W-1:0] row,
    input  wire [ `MHN_CSLOT_W-1:0] slot,
    output reg  [`MHN_SF_RAM_W-1:0] new_row,
    output reg                      changed,
    output reg  [ `MHN_SF_WAYS-1:0] owned
);

  localparam integer Ways = `MHN_SF_WAYS;
  localparam integer EntryW = `MHN_SF_E_W;

  reg     [      EntryW-1:0] entry;
  reg     [`MHN_CSLOT_N-1:0] slot_bit;
  reg                        held;
  reg                        owns;
  integer                    index;

  // A line left with no holder is freed, and a line the slot owned goes to
  // the tracker for poisoning.
  always @* begin
    new_row        = row;
    changed        = 1'b0;
    owned          = {Ways{1'b0}};
    slot_bit       = {`MHN_CSLOT_N{1'b0}};
    slot_bit[slot] = 1'b1;
    entry          = {EntryW{1'b0}};
    held           = 1'b0;
    owns           = 1'b0;
    for (index = 0; index < Ways; index = index + 1) begin
      entry = row[index*EntryW+:EntryW];
      owns  = entry[`MHN_SF_E_VALID] && entry[`MHN_SF_E_OWNV] && entry[`MHN_SF_E_OWNER] == slot;
      held  = entry[`MHN_SF_E_VALID] && |(entry[`MHN_SF_E_PRES] & slot_bit);
      if (owns || held) begin
        changed = 1'b1;
        entry[`MHN_SF_E_PRES] = entry[`MHN_SF_E_PRES] & ~slot_bit;
        if (owns) begin
          entry[`MHN_SF_E_OWNV] = 1'b0;
        end
        if (entry[`MHN_SF_E_PRES] == {`MHN_CSLOT_N{1'b0}} && !entry[`MHN_SF_E_OWNV]) begin
          entry[`MHN_SF_E_VALID] = 1'b0;
        end
      end
      owned[index] = owns;
      new_row[index*EntryW+:EntryW] = entry;
    end
  end

endmodule
