// Bound checker of mhn_tracker_pace.

`include "mhn_defs.vh"

module mhn_tracker_pace_sva (
    input wire                     clk,
    input wire                     rst_n,
    input wire [   `MHN_TRK_N-1:0] valid_reg,
    input wire [   `MHN_TRK_N-1:0] write_data_expected_reg,
    input wire [   `MHN_TRK_N-1:0] response_queued_reg,
    input wire [   `MHN_TRK_N-1:0] response_paced,
    input wire [   `MHN_TRK_N-1:0] wait_running,
    input wire                     response_take,
    input wire [   `MHN_TRK_W-1:0] response_index,
    input wire [`MHN_WD_OWED_W-1:0] owed_sum_reg,
    input wire [`MHN_WD_OWED_W-1:0] owed_total,
    input wire [                4:0] count_reg,
    input wire [                1:0] push_count,
    input wire [   `MHN_TRK_N-1:0] data_rising,
    input wire [   `MHN_TRK_N-1:0] rising_lowest,
    input wire [   `MHN_TRK_N-1:0] rising_highest,
    input wire [   `MHN_TRK_N-1:0] data_waiting,
    input wire [   `MHN_TRK_N-1:0] head_bit
);

  // BUDGET
  a_owed_within_budget :
  assert property (@(posedge clk) disable iff (!rst_n) owed_sum_reg <= `MHN_WD_BUDGET);
  a_owed_total_within_budget :
  assert property (@(posedge clk) disable iff (!rst_n) owed_total <= `MHN_WD_BUDGET);
  a_paced_not_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      response_take |-> !response_paced[response_index]);

  // ORDER QUEUE
  // At most two responses are queued in a cycle, so none misses the queue.
  // Four held responses retry the requests with AllowRetry 1, so with the
  // two credited requests at most six wait, far from the queue's depth.
  a_two_pushes :
  assert property (@(posedge clk) disable iff (!rst_n) (data_rising & ~rising_lowest & ~rising_highest) == '0);
  a_order_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count_reg + push_count <= 5'd6);
  a_only_head_sent :
  assert property (@(posedge clk) disable iff (!rst_n)
      response_take && data_waiting[response_index] |-> head_bit[response_index]);

  // WAIT NEVER RESTARTED
  // Once a write data wait runs, no response is queued for its entry until
  // the wait has ended, so its timer never starts again.
  reg [`MHN_TRK_N-1:0] wait_running_prev;
  always @(posedge clk) begin
    if (!rst_n) begin
      wait_running_prev <= {`MHN_TRK_N{1'b0}};
    end else begin
      wait_running_prev <= wait_running;
    end
  end

  a_wait_not_restarted :
  assert property (@(posedge clk) disable iff (!rst_n)
      (wait_running_prev & valid_reg & write_data_expected_reg & response_queued_reg) == {`MHN_TRK_N{1'b0}});

endmodule

bind mhn_tracker_pace mhn_tracker_pace_sva u_sva (.*);
