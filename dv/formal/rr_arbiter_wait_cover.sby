[options]
mode cover
depth 40

[engines]
smtbmc yices

[script]
read -formal mhn_rr_arbiter.v mhn_rr_arbiter_proof.sv
chparam -set N 16 -set W 4 mhn_rr_arbiter_proof
prep -top mhn_rr_arbiter_proof

[files]
rtl/mhn_rr_arbiter.v
dv/formal/mhn_rr_arbiter_proof.sv
