[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DMHN_TRK_N=32 -DMHN_TRK_W=5 mhn_req_decode.v mhn_req_credit.v mhn_req_ingress.v mhn_req_ingress_proof.sv --top mhn_req_ingress_proof
prep -top mhn_req_ingress_proof
flatten
# The REQ queue has three slots behind two-bit pointers. A read past them
# and any other out-of-range select is left free.
memory_map
techmap t:$shiftx
opt -fast
setundef -anyseq

[files]
rtl/mhn_defs.vh
rtl/mhn_req_decode.v
rtl/mhn_req_credit.v
rtl/mhn_req_ingress.v
dv/formal/mhn_req_ingress_proof.sv
