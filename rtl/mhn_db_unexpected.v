// Data buffer fault record for a DAT flit that nobody takes.

`include "mhn_defs.vh"

module mhn_db_unexpected (
    input  wire                              clk,
    input  wire                              rst_n,
    // node table and quarantine vector
    input  wire [`MHN_SLOT_N*`MHN_NID_W-1:0] er_node_nid,
    input  wire [           `MHN_SLOT_N-1:0] er_node_valid,
    input  wire [           `MHN_SLOT_N-1:0] quarantine_view,
    // DAT head
    input  wire                              din_unexp,
    input  wire [            `MHN_NID_W-1:0] dh_src,
    input  wire [            `MHN_TXN_W-1:0] dh_txn,
    input  wire [         `MHN_DAT_OP_W-1:0] dh_opcode,
    // faults
    output wire                              db_flt_valid,
    output wire [            `MHN_FLT_W-1:0] db_flt
);

  // SOURCE OF THE DAT HEAD
  // The lowest valid slot whose NID matches names the source, as at the ingress.
  reg [`MHN_SLOT_N-1:0] dh_src_match;
  integer n;

  always @(*) begin
    for (n = 0; n < `MHN_SLOT_N; n = n + 1) begin
      dh_src_match[n] = er_node_valid[n] && (er_node_nid[n*`MHN_NID_W+:`MHN_NID_W] == dh_src);
    end
  end

  wire [`MHN_SLOT_N-1:0] dh_src_lowest = dh_src_match & (~dh_src_match + 1'b1);
  wire                   dh_src_known = |dh_src_match;
  wire                   dh_src_quarantined = |(dh_src_lowest & quarantine_view);

  // UNEXPECTED DATA FAULT
  // Data from an unknown or quarantined source is logged as such, whatever its TxnID.
  reg                    flt_valid_reg;
  reg  [ `MHN_FLT_W-1:0] flt_reg;
  reg  [  `MHN_FC_W-1:0] unexp_class;

  always @(*) begin
    if (!dh_src_known) begin
      unexp_class = `MHN_FC_UNKNOWN_SRC;
    end else if (dh_src_quarantined) begin
      unexp_class = `MHN_FC_QUARANTINED;
    end else begin
      unexp_class = `MHN_FC_UNEXP_DAT;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      flt_valid_reg <= 1'b0;
    end else begin
      flt_valid_reg <= din_unexp;
    end
  end

  always @(posedge clk) begin
    if (din_unexp) begin
      flt_reg <= {`MHN_FLT_W{1'b0}};
      flt_reg[`MHN_FLT_CLASS] <= unexp_class;
      flt_reg[`MHN_FLT_NID] <= dh_src;
      flt_reg[`MHN_FLT_TXN] <= dh_txn;
      flt_reg[`MHN_FLT_OPCODE] <= {{(`MHN_REQ_OP_W - `MHN_DAT_OP_W) {1'b0}}, dh_opcode};
    end
  end

  assign db_flt_valid = flt_valid_reg;
  assign db_flt       = flt_reg;

endmodule
