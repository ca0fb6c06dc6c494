// SNP output: link credits, snoop flit build and output register.

`include "mhn_defs.vh"

module mhn_se_send (
    input  wire                               clk,
    input  wire                               rst_n,
    input  wire [             `MHN_NID_W-1:0] home_nid,
    input  wire [`MHN_CSLOT_N*`MHN_NID_W-1:0] er_node_nid,
    input  wire [           `MHN_CSLOT_N-1:0] quarantined,
    input  wire                               m_snp_lcrdv,
    output wire                               m_snp_flitv,
    output wire [             `MHN_SNP_W-1:0] m_snp_flit,
    // pick from the job table
    input  wire                               send_any,
    input  wire [             `MHN_TRK_W-1:0] send_trk,
    input  wire [           `MHN_CSLOT_W-1:0] send_slot,
    input  wire                               timer_room,
    output wire                               send_go,
    // flit build stage, read back from the job table
    output wire                               build_valid,
    output reg  [             `MHN_TRK_W-1:0] build_trk_reg,
    output reg  [           `MHN_CSLOT_W-1:0] build_slot_reg,
    input  wire [          `MHN_SNP_OP_W-1:0] build_opcode,
    input  wire [            `MHN_LINE_W-1:0] build_addr,
    input  wire [             `MHN_NID_W-1:0] build_fwd_nid,
    input  wire [             `MHN_TXN_W-1:0] build_fwd_txn,
    input  wire                               build_ret_to_src,
    input  wire                               build_dngtsd,
    input  wire                               build_dndp,
    input  wire [            `MHN_LPID_W-1:0] build_lpid,
    input  wire                               build_lpid_valid
);

  localparam integer TRK_W = `MHN_TRK_W;
  localparam integer CS_W = `MHN_CSLOT_W;
  localparam integer NID_W = `MHN_NID_W;
  localparam integer CRD_W = `MHN_CRD_W;

  // BUILD STAGE
  // The job table picks from targets that were unsent and not quarantined
  // in the cycle before, so a target quarantined in the pick cycle itself
  // can still win. Its snoop is dropped here and its credit given back.
  reg  build_valid_reg;
  reg  build_quarantined_reg;
  wire build_dropped = build_valid_reg && build_quarantined_reg;

  assign build_valid = build_valid_reg && !build_quarantined_reg;

  // CREDITS
  reg [CRD_W-1:0] credit_reg;
  reg [CRD_W-1:0] credit_next;

  assign send_go = send_any && (credit_reg != {CRD_W{1'b0}}) && timer_room;

  always @* begin
    credit_next = credit_reg;
    if (m_snp_lcrdv && (credit_reg != `MHN_OUT_CRD_MAX)) begin
      credit_next = credit_next + {{(CRD_W - 1) {1'b0}}, 1'b1};
    end
    if (build_dropped) begin
      credit_next = credit_next + {{(CRD_W - 1) {1'b0}}, 1'b1};
    end
    if (send_go) begin
      credit_next = credit_next - {{(CRD_W - 1) {1'b0}}, 1'b1};
    end
  end

  // SNP FLIT
  reg                  snp_valid_reg;
  reg [`MHN_SNP_W-1:0] snp_flit_reg;
  reg [`MHN_SNP_W-1:0] snp_flit_next;

  always @* begin
    snp_flit_next                      = {`MHN_SNP_W{1'b0}};
    snp_flit_next[`MHN_SNP_TGT]        = er_node_nid[build_slot_reg*NID_W+:NID_W];
    snp_flit_next[`MHN_SNP_SRC]        = home_nid;
    snp_flit_next[`MHN_SNP_TXN]        = {{(`MHN_TXN_W - TRK_W) {1'b0}}, build_trk_reg};
    snp_flit_next[`MHN_SNP_OPCODE]     = build_opcode;
    snp_flit_next[`MHN_SNP_ADDR]       = build_addr;
    snp_flit_next[`MHN_SNP_FWDNID]     = build_fwd_nid;
    snp_flit_next[`MHN_SNP_FWDTXN]     = build_fwd_txn;
    snp_flit_next[`MHN_SNP_RETTOSRC]   = build_ret_to_src;
    snp_flit_next[`MHN_SNP_DNGTSD]     = build_dngtsd;
    snp_flit_next[`MHN_SNP_DNDP]       = build_dndp;
    snp_flit_next[`MHN_SNP_STASHLPID]  = build_lpid;
    snp_flit_next[`MHN_SNP_STASHLPIDV] = build_lpid_valid;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      credit_reg            <= {CRD_W{1'b0}};
      build_valid_reg       <= 1'b0;
      build_quarantined_reg <= 1'b0;
      build_trk_reg         <= {TRK_W{1'b0}};
      build_slot_reg        <= {CS_W{1'b0}};
      snp_valid_reg         <= 1'b0;
      snp_flit_reg          <= {`MHN_SNP_W{1'b0}};
    end else begin
      credit_reg      <= credit_next;
      build_valid_reg <= send_go;
      snp_valid_reg   <= build_valid;
      if (send_go) begin
        build_quarantined_reg <= quarantined[send_slot];
        build_trk_reg         <= send_trk;
        build_slot_reg        <= send_slot;
      end
      if (build_valid) begin
        snp_flit_reg <= snp_flit_next;
      end
    end
  end

  assign m_snp_flitv = snp_valid_reg;
  assign m_snp_flit  = snp_flit_reg;

endmodule
