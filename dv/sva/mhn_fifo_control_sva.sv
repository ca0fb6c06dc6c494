// Bound checker of mhn_fifo_control.

module mhn_fifo_control_sva #(
    parameter int DEPTH  = 8,
    parameter int PTR_W  = 3,
    parameter int PUSH_W = 1
) (
    input logic              clk,
    input logic              rst_n,
    input logic [PUSH_W-1:0] push_count,
    input logic              pop,
    input logic [ PTR_W-1:0] write_ptr,
    input logic [ PTR_W-1:0] read_ptr,
    input logic [   PTR_W:0] count,
    input logic              empty,
    input logic              full
);

  // PARAMETERS
  initial begin
    assert (DEPTH == (1 << PTR_W))
    else $error("mhn_fifo_control: DEPTH %0d is not 2**PTR_W", DEPTH);
    assert (PUSH_W <= PTR_W + 1)
    else $error("mhn_fifo_control: PUSH_W %0d is wider than the count", PUSH_W);
  end

  // USER RULES
  a_no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !empty);
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count) + int'(push_count) - int'(pop) <= DEPTH);

  // COUNT AND POINTERS
  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count) <= DEPTH);
  a_count_is_distance :
  assert property (@(posedge clk) disable iff (!rst_n)
      PTR_W'(write_ptr - read_ptr) == PTR_W'(count));
  a_empty_flag :
  assert property (@(posedge clk) disable iff (!rst_n) empty == (count == 0));
  a_full_flag :
  assert property (@(posedge clk) disable iff (!rst_n) full == (int'(count) == DEPTH));
  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      1'b1 |=> int'(count) == int'($past(count)) + int'($past(push_count)) - int'($past(pop)));
  a_reset_empty :
  assert property (@(posedge clk) !rst_n |=> empty && write_ptr == read_ptr);

  // ORDER OF THE HELD SLOTS
  // Slots in push order, and the slots that hold an element
  int unsigned order[$];
  logic [DEPTH-1:0] held;
  logic [PTR_W-1:0] oldest;
  logic overwrite;

  always_comb begin
    oldest = order.size() != 0 ? PTR_W'(order[0]) : '0;
    overwrite = 1'b0;
    for (int lane = 0; lane < (1 << PUSH_W); lane++) begin
      if (lane < push_count && held[PTR_W'(write_ptr + lane)] &&
          !(pop && PTR_W'(write_ptr + lane) == oldest)) begin
        overwrite = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order.delete();
      held <= '0;
    end else begin
      logic [DEPTH-1:0] held_after;
      held_after = held;
      if (pop && order.size() != 0) begin
        held_after[oldest] = 1'b0;
        void'(order.pop_front());
      end
      for (int lane = 0; lane < (1 << PUSH_W); lane++) begin
        if (lane < push_count) begin
          held_after[PTR_W'(write_ptr+lane)] = 1'b1;
          order.push_back(int'(PTR_W'(write_ptr + lane)));
        end
      end
      held <= held_after;
    end
  end

  a_pop_oldest_slot :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> read_ptr == oldest);
  a_push_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n) !overwrite);
  a_count_is_held :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count) == order.size());

endmodule

bind mhn_fifo_control mhn_fifo_control_sva #(
    .DEPTH (DEPTH),
    .PTR_W (PTR_W),
    .PUSH_W(PUSH_W)
) u_sva (.*);
