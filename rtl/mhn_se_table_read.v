// Read port of a table held in flops: a binary multiplexer tree on the index.

module mhn_se_table_read #(
    parameter integer WIDTH   = 8,
    parameter integer INDEX_W = 7
) (
    input  wire [(WIDTH<<INDEX_W)-1:0] table_flat,
    input  wire [         INDEX_W-1:0] index,
    output wire [           WIDTH-1:0] word
);

  localparam integer ENTRY_N = 1 << INDEX_W;

  // Level k holds ENTRY_N >> k nodes and starts at node 2 * ENTRY_N - 2 * (ENTRY_N >> k).
  wire [WIDTH-1:0] node[0:2*ENTRY_N-2];

  genvar level;
  genvar pair;
  generate
    for (pair = 0; pair < ENTRY_N; pair = pair + 1) begin : g_leaf
      assign node[pair] = table_flat[pair*WIDTH+:WIDTH];
    end
    for (level = 0; level < INDEX_W; level = level + 1) begin : g_level
      localparam integer IN_BASE = 2 * ENTRY_N - 2 * (ENTRY_N >> level);
      localparam integer OUT_BASE = 2 * ENTRY_N - (ENTRY_N >> level);
      for (pair = 0; pair < (ENTRY_N >> (level + 1)); pair = pair + 1) begin : g_pair
        assign node[OUT_BASE+pair] = index[level] ? node[IN_BASE+2*pair+1] : node[IN_BASE+2*pair];
      end
    end
  endgenerate

  assign word = node[2*ENTRY_N-2];

endmodule
