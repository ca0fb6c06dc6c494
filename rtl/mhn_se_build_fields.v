// Snoop flit fields of the job table, read for the send build stage.

`include "mhn_defs.vh"

module mhn_se_build_fields (
    input  wire                     clk,
    // new job
    input  wire                     trk_snp_valid,
    input  wire [   `MHN_TRK_W-1:0] trk_snp_trk,
    input  wire [`MHN_SNP_OP_W-1:0] trk_snp_opcode,
    input  wire [  `MHN_LINE_W-1:0] trk_snp_addr,
    input  wire                     trk_snp_fwd,
    input  wire [   `MHN_NID_W-1:0] trk_snp_fwd_nid,
    input  wire [   `MHN_TXN_W-1:0] trk_snp_fwd_txn,
    input  wire                     trk_snp_ret_to_src,
    input  wire                     trk_snp_dngtsd,
    input  wire                     trk_snp_dndp,
    input  wire [  `MHN_LPID_W-1:0] trk_snp_lpid,
    input  wire                     trk_snp_lpid_valid,
    input  wire [ `MHN_CSLOT_W-1:0] trk_snp_owner,
    input  wire                     trk_snp_stash,
    input  wire [ `MHN_CSLOT_W-1:0] trk_snp_stash_slot,
    input  wire [`MHN_SNP_OP_W-1:0] trk_snp_stash_opcode,
    input  wire                     issue_unique_owner,
    // pick
    input  wire                     send_go,
    input  wire [   `MHN_TRK_W-1:0] send_trk,
    // build stage
    input  wire [ `MHN_CSLOT_W-1:0] build_slot,
    output wire [`MHN_SNP_OP_W-1:0] build_opcode,
    output wire [  `MHN_LINE_W-1:0] build_addr,
    output wire [   `MHN_NID_W-1:0] build_fwd_nid,
    output wire [   `MHN_TXN_W-1:0] build_fwd_txn,
    output wire                     build_ret_to_src,
    output wire                     build_dngtsd,
    output wire                     build_dndp,
    output wire [  `MHN_LPID_W-1:0] build_lpid,
    output wire                     build_lpid_valid
);

  localparam integer CS_W = `MHN_CSLOT_W;
  localparam integer NID_W = `MHN_NID_W;
  localparam integer TXN_W = `MHN_TXN_W;
  localparam integer LPID_W = `MHN_LPID_W;
  localparam integer OP_W = `MHN_SNP_OP_W;
  localparam integer LINE_W = `MHN_LINE_W;
  localparam integer RAM_W = 64;

  // snoop flit fields, read from two RAMs in the pick cycle
  localparam integer FLIT_W = LINE_W + NID_W + LPID_W + 4;
  localparam integer FLIT_OP_W = TXN_W + 2 * OP_W + 2 * CS_W + 2;

  wire [NID_W-1:0] issue_fwd_nid = trk_snp_fwd ? trk_snp_fwd_nid : {NID_W{1'b0}};
  wire [TXN_W-1:0] issue_fwd_txn = trk_snp_fwd ? trk_snp_fwd_txn : {TXN_W{1'b0}};
  wire [FLIT_W-1:0] issue_flit = {
    trk_snp_addr,
    issue_fwd_nid,
    trk_snp_lpid,
    trk_snp_lpid_valid,
    trk_snp_ret_to_src,
    trk_snp_dngtsd,
    trk_snp_dndp
  };
  wire [FLIT_OP_W-1:0] issue_flit_op = {
    issue_fwd_txn,
    trk_snp_opcode,
    trk_snp_stash_opcode,
    trk_snp_stash_slot,
    trk_snp_owner,
    trk_snp_stash,
    issue_unique_owner
  };

  // RAMS
  // The fields are read in the pick cycle and used in the build stage. A
  // job is never picked in the cycle it is written, because it is not
  // active yet.
  /* verilator lint_off UNUSEDSIGNAL */  // the RAM words are wider than their records
  wire [RAM_W-1:0] flit_word;
  wire [RAM_W-1:0] flit_op_word;
  /* verilator lint_on UNUSEDSIGNAL */

  mhn_ram_128x64_1r1w u_build_flit (
      .clk    (clk),
      .rd_en  (send_go),
      .rd_addr(send_trk),
      .rd_data(flit_word),
      .wr_en  (trk_snp_valid),
      .wr_addr(trk_snp_trk),
      .wr_data({{(RAM_W - FLIT_W) {1'b0}}, issue_flit})
  );

  mhn_ram_128x64_1r1w u_build_op (
      .clk    (clk),
      .rd_en  (send_go),
      .rd_addr(send_trk),
      .rd_data(flit_op_word),
      .wr_en  (trk_snp_valid),
      .wr_addr(trk_snp_trk),
      .wr_data({{(RAM_W - FLIT_OP_W) {1'b0}}, issue_flit_op})
  );

  // READ FIELDS
  wire [FLIT_W-1:0] flit_read = flit_word[FLIT_W-1:0];
  wire [FLIT_OP_W-1:0] flit_op_read = flit_op_word[FLIT_OP_W-1:0];

  wire [OP_W-1:0] read_opcode = flit_op_read[FLIT_OP_W-TXN_W-1-:OP_W];
  wire [OP_W-1:0] read_stash_op = flit_op_read[2*CS_W+2+:OP_W];
  wire [CS_W-1:0] read_stash_slot = flit_op_read[CS_W+2+:CS_W];
  wire [CS_W-1:0] read_owner = flit_op_read[2+:CS_W];
  wire read_stash = flit_op_read[1];
  wire read_unique_owner = flit_op_read[0];
  wire read_dndp = flit_read[0];
  wire [LPID_W-1:0] read_lpid = flit_read[4+:LPID_W];
  wire read_lpid_valid = flit_read[3];

  // PER-TARGET OPCODE
  // A job may carry one stash target beside its other targets. That target
  // gets the stash opcode, DoNotDataPull 0 and the StashLPID fields.
  wire build_stash = read_stash && (read_stash_slot == build_slot);
  wire build_unique = read_unique_owner && (read_owner == build_slot);
  wire [OP_W-1:0] build_plain_op = build_unique ? `MHN_SNP_UNIQUE : read_opcode;

  assign build_opcode = build_stash ? read_stash_op : build_plain_op;
  assign build_addr = flit_read[FLIT_W-1-:LINE_W];
  assign build_fwd_nid = flit_read[LPID_W+4+:NID_W];
  assign build_fwd_txn = flit_op_read[FLIT_OP_W-1-:TXN_W];
  assign build_ret_to_src = flit_read[2];
  assign build_dngtsd = flit_read[1];
  assign build_dndp = read_dndp && !build_stash;
  assign build_lpid = build_dndp ? {LPID_W{1'b0}} : read_lpid;
  assign build_lpid_valid = !build_dndp && read_lpid_valid;

endmodule
