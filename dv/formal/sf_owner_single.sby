[options]
mode prove

[engines]
abc pdr

[script]
read -formal -DMHN_TRK_N=4 -DMHN_TRK_W=2 mhn_proto_actions.v mhn_proto_engine.v mhn_sf_resolve.v mhn_sf_line_addr.v mhn_sf_row_update.v mhn_sf_owner_proof.sv
prep -top mhn_sf_owner_proof
flatten
# Out-of-range part selects give undefined bits, which are left free.
techmap t:$shiftx
opt -fast
setundef -anyseq

[files]
rtl/mhn_defs.vh
rtl/mhn_sf_row.vh
rtl/mhn_proto_classes.vh
rtl/mhn_proto_actions.v
rtl/mhn_proto_engine.v
rtl/mhn_sf_resolve.v
rtl/mhn_sf_line_addr.v
rtl/mhn_sf_row_update.v
dv/formal/mhn_sf_owner_proof.sv
