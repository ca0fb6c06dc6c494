[options]
mode prove

[engines]
abc pdr

[script]
read -formal -DMHN_TRK_N=32 -DMHN_TRK_W=5 mhn_rr_arbiter.v mhn_tracker_clear_pick.v mhn_tracker_front.v mhn_tracker_cam.v mhn_tracker_chain.v mhn_tracker_chain_proof.sv
prep -top mhn_tracker_chain_proof

[files]
rtl/mhn_defs.vh
rtl/mhn_tracker_record.vh
rtl/mhn_rr_arbiter.v
rtl/mhn_tracker_clear_pick.v
rtl/mhn_tracker_front.v
rtl/mhn_tracker_cam.v
rtl/mhn_tracker_chain.v
dv/formal/mhn_tracker_chain_proof.sv
