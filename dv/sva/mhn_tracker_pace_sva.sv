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
    input wire [`MHN_WD_OWED_W-1:0] owed_total
);

  // BUDGET
  a_owed_within_budget :
  assert property (@(posedge clk) disable iff (!rst_n) owed_sum_reg <= `MHN_WD_BUDGET);
  a_owed_total_within_budget :
  assert property (@(posedge clk) disable iff (!rst_n) owed_total <= `MHN_WD_BUDGET);
  a_paced_not_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      response_take |-> !response_paced[response_index]);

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
