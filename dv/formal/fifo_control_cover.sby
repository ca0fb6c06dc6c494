[options]
mode cover
depth 30

[engines]
smtbmc yices

[script]
read -formal mhn_fifo_control.v mhn_fifo_control_proof.sv
chparam -set DEPTH 8 -set PTR_W 3 -set PUSH_W 2 mhn_fifo_control_proof
prep -top mhn_fifo_control_proof

[files]
rtl/mhn_fifo_control.v
dv/formal/mhn_fifo_control_proof.sv
