// Bound checker of mhn_ack_lane.

`include "mhn_defs.vh"

module mhn_ack_lane_sva (
    input wire                  clk,
    input wire                  rst_n,
    input wire                  sf_init_done,
    input wire                  s_rsp_ack_flitv,
    input wire                  s_rsp_ack_lcrdv,
    input wire                  ack_rin_valid,
    input wire [`MHN_RSP_W-1:0] ack_rin_flit,
    input wire                  trk_rin_take,
    input wire                  trk_ack_flt_valid,
    input wire                  flt_valid_reg,
    input wire                  ack_flt_valid,
    input wire [`MHN_FLT_W-1:0] ack_flt,
    input wire                  head_valid,
    input wire                  wrong_lane,
    input wire [           3:0] count,
    input wire [           3:0] granted_reg
);

  localparam integer DEPTH = `MHN_ACK_IN_CRD;

  // CREDITS
  // The checker counts the credits held by the partner from the port pulses.
  // The lane counts a credit one cycle earlier, when it decides the pulse.
  integer held;
  always @(posedge clk) begin
    if (!rst_n) begin
      held <= 0;
    end else begin
      held <= held + (s_rsp_ack_lcrdv ? 1 : 0) - (s_rsp_ack_flitv ? 1 : 0);
    end
  end

  a_credit_not_in_reset :
  assert property (@(posedge clk) !rst_n |=> !s_rsp_ack_lcrdv);
  a_credit_after_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_rsp_ack_lcrdv |-> $past(rst_n) && $past(sf_init_done));
  a_flit_with_credit :
  assert property (@(posedge clk) disable iff (!rst_n) s_rsp_ack_flitv |-> held > 0);
  // The slice's count leads the port pulse by the one cycle of the credit
  // register.
  a_credit_counter :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(granted_reg) == held + (s_rsp_ack_lcrdv ? 1 : 0));
  a_partner_credit_max :
  assert property (@(posedge clk) disable iff (!rst_n) held <= DEPTH);
  // The queue drains every cycle, so a flit never takes the last credit
  // (proved by dv/formal/ack_lane_credit_floor.sby).
  a_partner_keeps_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_rsp_ack_flitv |-> held + (s_rsp_ack_lcrdv ? 1 : 0) >= 2);

  // QUEUE
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(count) + int'(granted_reg) <= DEPTH);
  a_queue_drains :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_valid && !s_rsp_ack_flitv |=> !head_valid);

  // Once the lane has been idle for longer than it has slots, every slot is
  // granted.
  integer idle_run;
  always @(posedge clk) begin
    if (!rst_n) begin
      idle_run <= 0;
    end else begin
      idle_run <= (sf_init_done && !head_valid && !s_rsp_ack_flitv) ? idle_run + 1 : 0;
    end
  end

  a_every_slot_granted :
  assert property (@(posedge clk) disable iff (!rst_n) idle_run > DEPTH |-> held == DEPTH);

  // TRACKER HAND-OFF
  a_rin_compack :
  assert property (@(posedge clk) disable iff (!rst_n)
      ack_rin_valid |-> ack_rin_flit[`MHN_RSP_OPCODE] == `MHN_RSP_COMP_ACK);
  a_take_shown :
  assert property (@(posedge clk) disable iff (!rst_n) trk_rin_take |-> ack_rin_valid);

  // FAULTS
  a_wrong_lane_logged :
  assert property (@(posedge clk) disable iff (!rst_n) wrong_lane |=> flt_valid_reg);
  a_fault_from_lane :
  assert property (@(posedge clk) disable iff (!rst_n) flt_valid_reg |-> $past(rst_n) && $past(wrong_lane));
  a_fault_class :
  assert property (@(posedge clk) disable iff (!rst_n)
      flt_valid_reg |-> ack_flt[`MHN_FLT_CLASS] == `MHN_FC_WRONG_LANE &&
      ack_flt[`MHN_FLT_OPCODE] != {2'b00, `MHN_RSP_COMP_ACK});
  // A record of the tracker follows a CompAck shown here, so it never meets
  // a wrong-lane record.
  a_tracker_record_after_compack :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_ack_flt_valid |-> $past(rst_n) && $past(ack_rin_valid));
  a_port_records_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(trk_ack_flt_valid && flt_valid_reg));
  a_port_carries_both :
  assert property (@(posedge clk) disable iff (!rst_n)
      ack_flt_valid == (trk_ack_flt_valid || flt_valid_reg));

endmodule

bind mhn_ack_lane mhn_ack_lane_sva u_sva (.*);
