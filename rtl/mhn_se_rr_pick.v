// Round-robin pick of one request, starting after the last winner.

module mhn_se_rr_pick #(
    parameter integer N = 128,
    parameter integer W = 7
) (
    input  wire [N-1:0] request,
    input  wire [W-1:0] last,
    output wire         any,
    output reg  [W-1:0] pick
);

  reg     [N-1:0] upper;
  reg             upper_any;
  reg     [W-1:0] upper_pick;
  reg     [W-1:0] lower_pick;
  integer         idx1;
  integer         idx2;

  // REQUESTS ABOVE THE LAST WINNER
  always @* begin
    for (idx1 = 0; idx1 < N; idx1 = idx1 + 1) begin
      upper[idx1] = request[idx1] && (idx1 > last);
    end
  end

  // LOWEST SET BIT OF EACH HALF
  always @* begin
    upper_any  = |upper;
    upper_pick = {W{1'b0}};
    lower_pick = {W{1'b0}};
    for (idx2 = N - 1; idx2 >= 0; idx2 = idx2 - 1) begin
      if (upper[idx2]) begin
        upper_pick = idx2[W-1:0];
      end
      if (request[idx2]) begin
        lower_pick = idx2[W-1:0];
      end
    end
    pick = upper_any ? upper_pick : lower_pick;
  end

  assign any = |request;

endmodule
