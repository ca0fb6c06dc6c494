module mhn_fifo_control_proof #(
    parameter integer DEPTH  = 8,
    parameter integer PTR_W  = 3,
    parameter integer PUSH_W = 2
) (
    input wire              clk,
    input wire              rst_n,
    input wire [PUSH_W-1:0] push_count,
    input wire              pop,
    input wire              watch,       // follow one of this cycle's pushes
    input wire [PUSH_W-1:0] watch_lane
);

  wire [PTR_W-1:0] write_ptr;
  wire [PTR_W-1:0] read_ptr;
  wire [  PTR_W:0] count;
  wire             empty;
  wire             full;

  mhn_fifo_control #(
      .DEPTH (DEPTH),
      .PTR_W (PTR_W),
      .PUSH_W(PUSH_W)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_count(push_count),
      .pop       (pop),
      .write_ptr (write_ptr),
      .read_ptr  (read_ptr),
      .count     (count),
      .empty     (empty),
      .full      (full)
  );

  localparam integer WIDE_W = PTR_W + 4;

  // RESET FIRST
  reg started_reg = 1'b0;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  // USER RULES
  wire [WIDE_W-1:0] count_wide = {{(WIDE_W - PTR_W - 1) {1'b0}}, count};
  wire [WIDE_W-1:0] push_wide = {{(WIDE_W - PUSH_W) {1'b0}}, push_count};
  wire [WIDE_W-1:0] pop_wide = {{(WIDE_W - 1) {1'b0}}, pop};
  wire [WIDE_W-1:0] lane_wide = {{(WIDE_W - PUSH_W) {1'b0}}, watch_lane};

  always @(*) begin
    if (!started_reg) begin
      assume (!rst_n);
    end
    if (rst_n) begin
      assume (!(pop && empty));
      assume (count_wide + push_wide - pop_wide <= DEPTH);
    end
  end

  // OCCUPANCY FROM THE PUSHES AND POPS ALONE
  reg [WIDE_W-1:0] held_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      held_reg <= {WIDE_W{1'b0}};
    end else begin
      held_reg <= held_reg + push_wide - pop_wide;
    end
  end

  // ONE FOLLOWED ELEMENT
  // The element keeps the slot it was pushed into and counts the elements ahead
  // of it. It must leave from that slot on the pop that finds nothing ahead.
  reg               followed_reg;
  reg  [ PTR_W-1:0] slot_reg;
  reg  [WIDE_W-1:0] ahead_reg;
  wire              start_follow = rst_n && !followed_reg && watch && watch_lane < push_count;
  wire              leaves = followed_reg && pop && ahead_reg == {WIDE_W{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      followed_reg <= 1'b0;
      slot_reg     <= {PTR_W{1'b0}};
      ahead_reg    <= {WIDE_W{1'b0}};
    end else if (start_follow) begin
      followed_reg <= 1'b1;
      slot_reg     <= write_ptr + lane_wide[PTR_W-1:0];
      ahead_reg    <= count_wide + lane_wide - pop_wide;
    end else if (leaves) begin
      followed_reg <= 1'b0;
    end else if (followed_reg && pop) begin
      ahead_reg <= ahead_reg - 1'b1;
    end
  end

  // PUSH SLOTS THIS CYCLE
  reg     overwrites;
  integer lane;

  always @(*) begin
    overwrites = 1'b0;
    for (lane = 0; lane < (1 << PUSH_W); lane = lane + 1) begin
      if (lane < push_count && write_ptr + lane[PTR_W-1:0] == slot_reg && !leaves) begin
        overwrites = 1'b1;
      end
    end
  end

  // PROPERTIES
  always @(*) begin
    if (started_reg && rst_n) begin
      assert (count_wide == held_reg);
      assert (count_wide <= DEPTH);
      assert (write_ptr - read_ptr == count[PTR_W-1:0]);
      assert (empty == (count == {(PTR_W + 1) {1'b0}}));
      assert (full == (count_wide == DEPTH));
      if (followed_reg) begin
        assert (ahead_reg < count_wide);
        assert (!overwrites);
        assert (!leaves || read_ptr == slot_reg);
      end
    end
  end

  // REACHABILITY
  always @(*) begin
    if (started_reg && rst_n) begin
      cover (leaves && ahead_reg == {WIDE_W{1'b0}} && full);
      cover (followed_reg && ahead_reg == DEPTH - 1 && pop);
    end
  end

endmodule
