// Round-robin pick of one requesting entry.

module mhn_tracker_pick #(
    parameter integer N = 128,
    parameter integer W = 7
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [N-1:0] req,
    input  wire         take,
    output wire         pick_valid,
    output reg  [W-1:0] pick_idx
);

  // Entries above the last taken one win first.
  reg  [N-1:0] mask_reg;
  reg  [N-1:0] mask_next;
  wire [N-1:0] req_masked = req & mask_reg;
  wire         use_masked = |req_masked;
  wire [N-1:0] cand = use_masked ? req_masked : req;

  always @(*) begin : comb_1
    integer i;
    pick_idx = {W{1'b0}};
    for (i = N - 1; i >= 0; i = i - 1) begin
      if (cand[i]) begin
        pick_idx = i[W-1:0];
      end
    end
  end

  assign pick_valid = |req;

  always @(*) begin : comb_2
    integer i2;
    mask_next = mask_reg;
    if (take && pick_valid) begin
      for (i2 = 0; i2 < N; i2 = i2 + 1) begin
        mask_next[i2] = (i2 > pick_idx);
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      mask_reg <= {N{1'b0}};
    end else begin
      mask_reg <= mask_next;
    end
  end

endmodule
