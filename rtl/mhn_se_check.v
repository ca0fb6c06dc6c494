// Allowed-answer rules for one snoop response against its snoop opcode.

`include "mhn_defs.vh"

module mhn_se_check (
    input  wire [`MHN_SNP_OP_W-1:0] snp_opcode,
    input  wire [              2:0] kind,
    input  wire [    `MHN_ST_W-1:0] resp,
    input  wire [    `MHN_ST_W-1:0] fwd_state,
    input  wire                     pull_bit,
    input  wire                     is_owner,
    input  wire                     in_presence,
    input  wire                     dndp,
    output reg                      allowed,
    output wire                     pull_ok,
    output wire                     pull_bad
);

  // ANSWER KINDS
  localparam [2:0] KIND_RESP = 3'd0;
  localparam [2:0] KIND_RESP_FWDED = 3'd1;
  localparam [2:0] KIND_DATA = 3'd2;
  localparam [2:0] KIND_DATA_PTL = 3'd3;
  localparam [2:0] KIND_DATA_FWDED = 3'd4;

  // SNOOP CLASSES
  localparam [3:0] CLASS_ONCE = 4'd0;
  localparam [3:0] CLASS_CLEAN = 4'd1;
  localparam [3:0] CLASS_SHARED = 4'd2;
  localparam [3:0] CLASS_UNIQUE = 4'd3;
  localparam [3:0] CLASS_MAKE_INV = 4'd4;
  localparam [3:0] CLASS_CLEAN_SHARED = 4'd5;
  localparam [3:0] CLASS_STASH = 4'd6;
  localparam [3:0] CLASS_STASH_INV = 4'd7;
  localparam [3:0] CLASS_BAD = 4'd8;


  reg  [3:0] snp_class;
  reg        fwd_op;

  wire       fwded = (kind == KIND_RESP_FWDED) || (kind == KIND_DATA_FWDED);

  // CLASS DECODE
  always @* begin
    fwd_op = 1'b0;
    case (snp_opcode)
      `MHN_SNP_ONCE:               snp_class = CLASS_ONCE;
      `MHN_SNP_CLEAN:              snp_class = CLASS_CLEAN;
      `MHN_SNP_SHARED:             snp_class = CLASS_SHARED;
      `MHN_SNP_NOT_SHARED_DIRTY:   snp_class = CLASS_SHARED;
      `MHN_SNP_UNIQUE:             snp_class = CLASS_UNIQUE;
      `MHN_SNP_PREFER_UNIQUE:      snp_class = CLASS_UNIQUE;
      `MHN_SNP_CLEAN_INVALID:      snp_class = CLASS_UNIQUE;
      `MHN_SNP_MAKE_INVALID:       snp_class = CLASS_MAKE_INV;
      `MHN_SNP_CLEAN_SHARED:       snp_class = CLASS_CLEAN_SHARED;
      `MHN_SNP_STASH_SHARED:       snp_class = CLASS_STASH;
      `MHN_SNP_STASH_UNIQUE:       snp_class = CLASS_STASH;
      `MHN_SNP_MAKE_INVALID_STASH: snp_class = CLASS_STASH_INV;
      `MHN_SNP_UNIQUE_STASH:       snp_class = CLASS_STASH_INV;
      `MHN_SNP_ONCE_FWD: begin
        snp_class = CLASS_ONCE;
        fwd_op    = 1'b1;
      end
      `MHN_SNP_CLEAN_FWD: begin
        snp_class = CLASS_CLEAN;
        fwd_op    = 1'b1;
      end
      `MHN_SNP_SHARED_FWD: begin
        snp_class = CLASS_SHARED;
        fwd_op    = 1'b1;
      end
      `MHN_SNP_NOT_SHARED_DIRTY_FWD: begin
        snp_class = CLASS_SHARED;
        fwd_op    = 1'b1;
      end
      `MHN_SNP_UNIQUE_FWD: begin
        snp_class = CLASS_UNIQUE;
        fwd_op    = 1'b1;
      end
      `MHN_SNP_PREFER_UNIQUE_FWD: begin
        snp_class = CLASS_UNIQUE;
        fwd_op    = 1'b1;
      end
      default:                     snp_class = CLASS_BAD;
    endcase
  end

  // OWNER ANSWER SETS
  // One bit per Resp encoding (bit 0 is I, bit 4 is I_PD) for each answer kind.
  reg [7:0] resp_set;
  reg [7:0] data_set;
  reg [7:0] ptl_set;
  reg [7:0] fwded_set;
  reg [7:0] data_fwded_set;
  reg       fwd_state_ok;
  always @* begin
    resp_set       = 8'b0000_0001;
    data_set       = 8'b0000_0000;
    ptl_set        = 8'b0000_0000;
    fwded_set      = 8'b0000_0000;
    data_fwded_set = 8'b0000_0000;
    fwd_state_ok   = 1'b0;
    case (snp_class)
      CLASS_ONCE: begin
        resp_set       = 8'b0000_0111;
        data_set       = 8'b0011_1111;
        ptl_set        = 8'b0001_0000;
        fwded_set      = 8'b0000_1111;
        data_fwded_set = 8'b0011_0000;
        fwd_state_ok   = (fwd_state == `MHN_ST_I);
      end
      CLASS_CLEAN, CLASS_SHARED: begin
        resp_set       = 8'b0000_0011;
        data_set       = 8'b0011_1011;
        ptl_set        = 8'b0001_0000;
        fwded_set      = 8'b0000_1011;
        data_fwded_set = 8'b0011_0000;
        fwd_state_ok   = (fwd_state == `MHN_ST_SC);
      end
      CLASS_UNIQUE: begin
        data_set     = 8'b0001_0001;
        ptl_set      = 8'b0001_0000;
        fwded_set    = 8'b0000_0001;
        fwd_state_ok = (fwd_state == `MHN_ST_UC) || (fwd_state == `MHN_ST_UC_PD);
      end
      CLASS_CLEAN_SHARED: begin
        resp_set = 8'b0000_0111;
        data_set = 8'b0111_0111;
        ptl_set  = 8'b0001_0000;
      end
      default: begin
        resp_set = 8'b0000_0001;
      end
    endcase
  end

  reg owner_ok;
  always @* begin
    case (kind)
      KIND_RESP:       owner_ok = resp_set[resp];
      KIND_DATA:       owner_ok = data_set[resp];
      KIND_DATA_PTL:   owner_ok = ptl_set[resp];
      KIND_RESP_FWDED: owner_ok = fwd_op && fwded_set[resp] && fwd_state_ok;
      KIND_DATA_FWDED: owner_ok = fwd_op && data_fwded_set[resp] && fwd_state_ok;
      default:         owner_ok = 1'b0;
    endcase
  end

  // NON-OWNER ANSWERS
  // A present node other than the owner holds the line clean or not at all.
  wire other_ok = (kind == KIND_RESP) && ((resp == `MHN_ST_I) ||
      ((resp == `MHN_ST_SC) && in_presence && (snp_class == CLASS_CLEAN_SHARED)));

  always @* begin
    if (snp_class == CLASS_BAD) begin
      allowed = 1'b0;
    end else if (!is_owner) begin
      allowed = other_ok;
    end else begin
      allowed = owner_ok;
    end
  end

  // DATAPULL
  wire stash_class = (snp_class == CLASS_STASH) || (snp_class == CLASS_STASH_INV);
  wire pull_field = pull_bit && !fwded;
  assign pull_ok  = pull_field && stash_class && !dndp && !in_presence && (kind == KIND_RESP);
  assign pull_bad = pull_field && !pull_ok;

endmodule
