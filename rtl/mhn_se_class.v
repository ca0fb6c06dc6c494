// Snoop opcode to answer class, taken once when a job is written.

`include "mhn_defs.vh"
`include "mhn_se_job.vh"

module mhn_se_class (
    input  wire [`MHN_SNP_OP_W-1:0] snp_opcode,
    output reg  [    `MHN_SC_W-1:0] snp_class
);

  always @* begin
    snp_class = {`MHN_SC_W{1'b0}};
    case (snp_opcode)
      `MHN_SNP_ONCE:               snp_class[`MHN_SC_ONCE] = 1'b1;
      `MHN_SNP_CLEAN:              snp_class[`MHN_SC_SHARED] = 1'b1;
      `MHN_SNP_SHARED:             snp_class[`MHN_SC_SHARED] = 1'b1;
      `MHN_SNP_NOT_SHARED_DIRTY:   snp_class[`MHN_SC_SHARED] = 1'b1;
      `MHN_SNP_UNIQUE:             snp_class[`MHN_SC_UNIQUE] = 1'b1;
      `MHN_SNP_PREFER_UNIQUE:      snp_class[`MHN_SC_UNIQUE] = 1'b1;
      `MHN_SNP_CLEAN_INVALID:      snp_class[`MHN_SC_UNIQUE] = 1'b1;
      `MHN_SNP_MAKE_INVALID:       snp_class[`MHN_SC_MAKE_INV] = 1'b1;
      `MHN_SNP_CLEAN_SHARED:       snp_class[`MHN_SC_CLEAN_SHARED] = 1'b1;
      `MHN_SNP_STASH_SHARED:       snp_class[`MHN_SC_STASH] = 1'b1;
      `MHN_SNP_STASH_UNIQUE:       snp_class[`MHN_SC_STASH] = 1'b1;
      `MHN_SNP_MAKE_INVALID_STASH: snp_class[`MHN_SC_STASH_INV] = 1'b1;
      `MHN_SNP_UNIQUE_STASH:       snp_class[`MHN_SC_STASH_INV] = 1'b1;
      `MHN_SNP_ONCE_FWD: begin
        snp_class[`MHN_SC_ONCE] = 1'b1;
        snp_class[`MHN_SC_FWD]  = 1'b1;
      end
      `MHN_SNP_CLEAN_FWD: begin
        snp_class[`MHN_SC_SHARED] = 1'b1;
        snp_class[`MHN_SC_FWD]    = 1'b1;
      end
      `MHN_SNP_SHARED_FWD: begin
        snp_class[`MHN_SC_SHARED] = 1'b1;
        snp_class[`MHN_SC_FWD]    = 1'b1;
      end
      `MHN_SNP_NOT_SHARED_DIRTY_FWD: begin
        snp_class[`MHN_SC_SHARED] = 1'b1;
        snp_class[`MHN_SC_FWD]    = 1'b1;
      end
      `MHN_SNP_UNIQUE_FWD: begin
        snp_class[`MHN_SC_UNIQUE] = 1'b1;
        snp_class[`MHN_SC_FWD]    = 1'b1;
      end
      `MHN_SNP_PREFER_UNIQUE_FWD: begin
        snp_class[`MHN_SC_UNIQUE] = 1'b1;
        snp_class[`MHN_SC_FWD]    = 1'b1;
      end
      default:                     snp_class = {`MHN_SC_W{1'b0}};
    endcase
  end

endmodule
