[options]
mode cover
depth 30

[engines]
smtbmc yices

[script]
read -formal mhn_fifo_control.v mhn_ack_lane.v mhn_ack_lane_credit_proof.sv
prep -top mhn_ack_lane_credit_proof

[files]
rtl/mhn_defs.vh
rtl/mhn_fifo_control.v
rtl/mhn_ack_lane.v
dv/formal/mhn_ack_lane_credit_proof.sv
