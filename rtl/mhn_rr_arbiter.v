// Round-robin arbiter built as a masked priority pick.

module mhn_rr_arbiter #(
    parameter integer N = 128,
    parameter integer W = 7
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [N-1:0] request,
    input  wire         take,         // the current grant is used this cycle
    output wire         grant_valid,
    output wire [N-1:0] grant,        // one-hot
    output wire [W-1:0] grant_index
);

  // Requests above the last taken index win first. The mask holds one bit
  // per index, so no part of the pick indexes a vector by a variable.
  reg  [N-1:0] mask_reg;
  wire [N-1:0] masked_request = request & mask_reg;
  wire         use_masked = |masked_request;
  wire [N-1:0] candidates = use_masked ? masked_request : request;

  // LOWEST CANDIDATE
  // below_any[i] is set when a candidate sits below index i. A log-depth
  // prefix OR keeps the 128-wide pick off a ripple chain.
  wire [N-1:0] prefix_or[0:W];

  assign prefix_or[0] = candidates;

  genvar level;
  generate
    for (level = 0; level < W; level = level + 1) begin : g_prefix
      assign prefix_or[level+1] = prefix_or[level] | (prefix_or[level] << (1 << level));
    end
  endgenerate

  wire [N-1:0] below_any = prefix_or[W] << 1;

  assign grant       = candidates & ~below_any;
  assign grant_valid = |request;

  // INDEX ENCODE
  genvar bit_index;
  genvar entry;
  generate
    for (bit_index = 0; bit_index < W; bit_index = bit_index + 1) begin : g_encode
      wire [N-1:0] with_bit;
      for (entry = 0; entry < N; entry = entry + 1) begin : g_entry
        if (((entry >> bit_index) % 2) == 1) begin : g_set
          assign with_bit[entry] = grant[entry];
        end else begin : g_clear
          assign with_bit[entry] = 1'b0;
        end
      end
      assign grant_index[bit_index] = |with_bit;
    end
  endgenerate

  // MASK UPDATE
  // After a take, every index above the winner is eligible first.
  wire [N-1:0] grant_prefix[0:W];

  assign grant_prefix[0] = grant;

  generate
    for (level = 0; level < W; level = level + 1) begin : g_grant_prefix
      assign grant_prefix[level+1] = grant_prefix[level] | (grant_prefix[level] << (1 << level));
    end
  endgenerate

  wire [N-1:0] mask_next = grant_prefix[W] << 1;

  always @(posedge clk) begin
    if (!rst_n) begin
      mask_reg <= {N{1'b0}};
    end else if (take && grant_valid) begin
      mask_reg <= mask_next;
    end
  end

endmodule
