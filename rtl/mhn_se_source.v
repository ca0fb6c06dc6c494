// Source lookup of a snoop answer: the lowest valid node slot whose NID matches.

`include "mhn_defs.vh"

module mhn_se_source (
    input  wire [`MHN_SLOT_N*`MHN_NID_W-1:0] er_node_nid,
    input  wire [           `MHN_SLOT_N-1:0] er_node_valid,
    input  wire [            `MHN_NID_W-1:0] src,
    output wire                              hit,
    output wire [           `MHN_SLOT_N-1:0] first,
    output wire [           `MHN_SLOT_W-1:0] slot
);

  localparam integer SLOT_N = `MHN_SLOT_N;
  localparam integer SLOT_W = `MHN_SLOT_W;
  localparam integer NID_W = `MHN_NID_W;

  // MATCH
  wire [SLOT_N-1:0] match;

  genvar entry;
  generate
    for (entry = 0; entry < SLOT_N; entry = entry + 1) begin : g_match
      assign match[entry] = er_node_valid[entry] && (er_node_nid[entry*NID_W+:NID_W] == src);
    end
  endgenerate

  // FIRST MATCH
  // Each slot checks the slots below it on its own, so the one-hot result is
  // an OR tree per slot and no chain through the slots.
  generate
    for (entry = 0; entry < SLOT_N; entry = entry + 1) begin : g_first
      if (entry == 0) begin : g_lowest
        assign first[entry] = match[entry];
      end else begin : g_upper
        assign first[entry] = match[entry] && !(|match[entry-1:0]);
      end
    end
  endgenerate

  // ENCODE
  // The one-hot word gives each slot bit as an OR of the slots that have it.
  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < SLOT_W; bit_index = bit_index + 1) begin : g_encode
      wire [SLOT_N-1:0] with_bit;
      for (entry = 0; entry < SLOT_N; entry = entry + 1) begin : g_term
        localparam [SLOT_W-1:0] ENTRY_SLOT = entry;
        assign with_bit[entry] = first[entry] && ENTRY_SLOT[bit_index];
      end
      assign slot[bit_index] = |with_bit;
    end
  endgenerate

  assign hit = |match;

endmodule
