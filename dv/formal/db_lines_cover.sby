[options]
mode cover
depth 12

[engines]
smtbmc yices

[script]
read_slang -DMHN_TRK_N=16 -DMHN_TRK_W=4 mhn_rr_arbiter.v mhn_db_rams_free.v mhn_db_fill.v mhn_db_hold.v mhn_db_lines_proof.sv --top mhn_db_lines_proof
prep -top mhn_db_lines_proof
flatten
memory_map
opt -fast
setundef -anyseq

[files]
rtl/mhn_defs.vh
rtl/mhn_rr_arbiter.v
rtl/mhn_db_fill.v
rtl/mhn_db_hold.v
dv/formal/mhn_db_lines_proof.sv

# The fill store and the hold store keep only data and byte enables, which
# no property reads, so their read data is left free.
[file mhn_db_rams_free.v]
module mhn_ram_256x256 (
    input  wire         clk,
    input  wire         en,
    input  wire         we,
    input  wire [  7:0] addr,
    input  wire [255:0] wdata,
    output wire [255:0] rdata
);
endmodule

module mhn_ram_64x256 (
    input  wire         clk,
    input  wire         en,
    input  wire         we,
    input  wire [  5:0] addr,
    input  wire [255:0] wdata,
    output wire [255:0] rdata
);
endmodule

module mhn_ram_128x64 (
    input  wire        clk,
    input  wire        en,
    input  wire        we,
    input  wire [ 6:0] addr,
    input  wire [63:0] wdata,
    output wire [63:0] rdata
);
endmodule
