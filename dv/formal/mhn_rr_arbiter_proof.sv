module mhn_rr_arbiter_proof #(
    parameter integer N = 4,
    parameter integer W = 2
) (
    input wire         clk,
    input wire         rst_n,
    input wire [N-1:0] request,
    input wire         take
);

  wire         grant_valid;
  wire [N-1:0] grant;
  wire [W-1:0] grant_index;

  mhn_rr_arbiter #(
      .N(N),
      .W(W)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (request),
      .take       (take),
      .grant_valid(grant_valid),
      .grant      (grant),
      .grant_index(grant_index)
  );

  // RESET FIRST
  reg started_reg = 1'b0;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  always @(*) begin
    if (!started_reg) begin
      assume (!rst_n);
    end
  end

  // OTHER GRANTS TAKEN WHILE A REQUEST WAITS
  // The count saturates at N, one past the bound, so the assertion sees any overrun.
  reg [W:0] waited_reg[0:N-1];
  integer i;

  always @(posedge clk) begin
    for (i = 0; i < N; i = i + 1) begin
      if (!rst_n || !request[i] || (take && grant[i])) begin
        waited_reg[i] <= {(W + 1) {1'b0}};
      end else if (take && grant_valid && waited_reg[i] != N) begin
        waited_reg[i] <= waited_reg[i] + 1'b1;
      end
    end
  end

  // GRANT SHAPE AND WAIT BOUND
  reg [W-1:0] index_of_grant;
  integer j;

  always @(*) begin
    index_of_grant = {W{1'b0}};
    for (j = 0; j < N; j = j + 1) begin
      if (grant[j]) begin
        index_of_grant = j[W-1:0];
      end
    end
  end

  always @(*) begin
    if (started_reg && rst_n) begin
      assert ((grant & (grant - 1'b1)) == {N{1'b0}});
      assert ((grant & ~request) == {N{1'b0}});
      assert (grant_valid == (request != {N{1'b0}}));
      assert (grant_valid == (grant != {N{1'b0}}));
      assert (!grant_valid || grant_index == index_of_grant);
      for (j = 0; j < N; j = j + 1) begin
        assert (waited_reg[j] <= N - 1);
      end
    end
  end

  // REACHABILITY
  // The last requester can wait the full bound, so the bound is tight.
  always @(*) begin
    if (started_reg && rst_n) begin
      cover (waited_reg[N-1] == N - 1 && take && grant[N-1]);
    end
  end

endmodule
