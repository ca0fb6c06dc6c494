// Rebuilds a full line address from a filter tag, its set and the slice hash.

`include "mhn_defs.vh"
`include "mhn_sf_row.vh"

module mhn_sf_line_addr (
    input  wire [              2:0] slice_id,
    input  wire [`MHN_SF_TAG_W-1:0] tag,
    input  wire [`MHN_SF_SET_W-1:0] set,
    output wire [  `MHN_LINE_W-1:0] line
);

  localparam integer LowW = `MHN_SF_LOW_W;
  localparam integer Groups = `MHN_LINE_W / LowW;

  wire    [`MHN_LINE_W-1:0] upper;
  reg     [       LowW-1:0] fold;
  integer                   group;

  assign upper = {tag, set, {LowW{1'b0}}};

  // HASH FOLD OF PA[47:9]
  // The slice select folds PA[47:6] to slice_id, so PA[8:6] is slice_id
  // folded with every other group.
  always @* begin
    fold = slice_id;
    for (group = 1; group < Groups; group = group + 1) begin
      fold = fold ^ upper[group*LowW+:LowW];
    end
  end

  assign line = {tag, set, fold};

endmodule
