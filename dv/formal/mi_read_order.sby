[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -DMHN_PROVE_ORDER -DMHN_TRK_N=16 -DMHN_TRK_W=4 -DMHN_AXI_ID_N=2 -DMHN_AXI_ID_W=1 mhn_fifo_control.v mhn_ram_128x64_free.v mhn_mi_read.v mhn_mi_read_proof.sv --top mhn_mi_read_proof
prep -top mhn_mi_read_proof
flatten
memory_map
techmap t:$shiftx
opt -fast
setundef -anyseq

[files]
rtl/mhn_defs.vh
rtl/mhn_fifo_control.v
rtl/mhn_mi_read.v
dv/formal/mhn_mi_read_proof.sv

# The read table holds only the parameters of a read, so its data is left free.
[file mhn_ram_128x64_free.v]
module mhn_ram_128x64 (
    input  wire        clk,
    input  wire        en,
    input  wire        we,
    input  wire [ 6:0] addr,
    input  wire [63:0] wdata,
    output wire [63:0] rdata
);
endmodule
