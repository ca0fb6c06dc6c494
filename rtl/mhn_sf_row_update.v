// Snoop filter L4 row update for a tracker write.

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
    output reg  [`MHN_SF_RAM_W-1:0] new_row
);

  localparam integer Ways = `MHN_SF_WAYS;
  localparam integer EntryW = `MHN_SF_E_W;

  reg [EntryW-1:0] written;
  reg [  Ways-1:0] nru;
  reg [  Ways-1:0] nru_touched;
  reg [  Ways-1:0] way_bit;

  // The written way becomes recently used, and when that would mark every
  // way, the others are cleared. A freed way is marked not recently used.
  always @* begin
    new_row                     = row;
    way_bit                     = {Ways{1'b0}};
    way_bit[way]                = 1'b1;
    nru                         = row[`MHN_SF_NRU_LSB+:Ways];
    nru_touched                 = nru | way_bit;
    written                     = {EntryW{1'b0}};
    written[`MHN_SF_E_TAG]      = tag;
    written[`MHN_SF_E_VALID]    = line_valid;
    written[`MHN_SF_E_PRES]     = presence;
    written[`MHN_SF_E_OWNV]     = owner_valid;
    written[`MHN_SF_E_OWNER]    = owner;
    new_row[way*EntryW+:EntryW] = written;
    if (!line_valid) begin
      new_row[`MHN_SF_NRU_LSB+:Ways] = nru & ~way_bit;
    end else if (&nru_touched) begin
      new_row[`MHN_SF_NRU_LSB+:Ways] = way_bit;
    end else begin
      new_row[`MHN_SF_NRU_LSB+:Ways] = nru_touched;
    end
  end

endmodule
