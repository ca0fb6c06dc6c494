// Request decode, field checks and node lookup for the ingress L1 stage.

`include "mhn_defs.vh"

module mhn_req_decode (
    input  wire [            `MHN_REQ_W-1:0] flit,
    input  wire [            `MHN_NID_W-1:0] home_nid,
    input  wire [                       2:0] slice_id,
    input  wire [`MHN_SLOT_N*`MHN_NID_W-1:0] er_node_nid,
    input  wire [           `MHN_SLOT_N-1:0] er_node_valid,
    input  wire [           `MHN_SLOT_N-1:0] er_node_trusted,
    input  wire [           `MHN_SLOT_N-1:0] er_quarantined,
    output reg                               src_known,
    output reg  [           `MHN_SLOT_W-1:0] src_slot,
    output reg                               fail,
    output reg  [             `MHN_FC_W-1:0] fail_class,
    output wire                              credit_wanted,
    input  wire                              credited,
    output wire [             `MHN_RQ_W-1:0] rec
);

  localparam integer FOLD_GROUPS = `MHN_LINE_W / 3;
  localparam [2:0] SIZE_LINE = 3'd6;
  localparam [2:0] SIZE_ATOMIC_MAX = 3'd3;
  localparam [2:0] SIZE_COMPARE_MIN = 3'd1;
  localparam [2:0] SIZE_COMPARE_MAX = 3'd5;
  localparam [`MHN_REQ_OP_W-1:0] OP_STORE = `MHN_OP_ATOMIC_STORE;
  localparam [`MHN_REQ_OP_W-1:0] OP_LOAD = `MHN_OP_ATOMIC_LOAD;

  // FLIT FIELDS
  wire [   `MHN_NID_W-1:0] tgt_nid = flit[`MHN_REQ_TGT];
  wire [   `MHN_NID_W-1:0] src_nid = flit[`MHN_REQ_SRC];
  wire [   `MHN_TXN_W-1:0] txn = flit[`MHN_REQ_TXN];
  wire [`MHN_REQ_OP_W-1:0] opcode = flit[`MHN_REQ_OPCODE];
  wire [    `MHN_PA_W-1:0] addr = flit[`MHN_REQ_ADDR];
  wire [              2:0] size = flit[`MHN_REQ_SIZE];
  wire [              3:0] memattr = flit[`MHN_REQ_MEMATTR];
  wire                     snpattr = flit[`MHN_REQ_SNPATTR];
  wire                     expcompack = flit[`MHN_REQ_EXPCOMPACK];
  wire [   `MHN_NID_W-1:0] stash_nid = flit[`MHN_REQ_STASHNID];
  wire                     stash_nid_valid = flit[`MHN_REQ_STASHNIDV];
  wire [  `MHN_LPID_W-1:0] stash_lpid = flit[`MHN_REQ_STASHLPID];
  wire                     stash_lpid_valid = flit[`MHN_REQ_STASHLPIDV];
  wire [   `MHN_GRP_W-1:0] stash_grp = flit[`MHN_REQ_STASHGRP];

  // PROTOCOL CREDIT FIELDS
  assign credit_wanted = !flit[`MHN_REQ_ALLOWRETRY];
  wire credit_type_ok = flit[`MHN_REQ_PCRDTYPE] == 4'd0;

  // OPCODE PROPERTIES
  reg  op_supported;
  reg  op_compack_required;
  reg  op_compack_optional;
  reg  op_io_allowed;
  reg  op_stash;
  reg  op_no_snoop;
  reg  op_atomic;
  reg  op_compare;

  always @(*) begin
    op_supported        = 1'b1;
    op_compack_required = 1'b0;
    op_compack_optional = 1'b0;
    op_io_allowed       = 1'b0;
    op_stash            = 1'b0;
    op_no_snoop         = 1'b0;
    op_atomic           = 1'b0;
    op_compare          = 1'b0;
    case (opcode)
      `MHN_OP_READ_NO_SNP: begin
        op_compack_optional = 1'b1;
        op_io_allowed       = 1'b1;
        op_no_snoop         = 1'b1;
      end
      `MHN_OP_READ_ONCE, `MHN_OP_READ_ONCE_CLEAN_INV, `MHN_OP_READ_ONCE_MAKE_INV: begin
        op_compack_optional = 1'b1;
        op_io_allowed       = 1'b1;
      end
      `MHN_OP_READ_CLEAN, `MHN_OP_READ_NOT_SHARED_DIRTY, `MHN_OP_READ_SHARED,
      `MHN_OP_READ_UNIQUE, `MHN_OP_READ_PREFER_UNIQUE, `MHN_OP_MAKE_READ_UNIQUE,
      `MHN_OP_CLEAN_UNIQUE, `MHN_OP_MAKE_UNIQUE: begin
        op_compack_required = 1'b1;
      end
      `MHN_OP_EVICT, `MHN_OP_WRITE_BACK_PTL, `MHN_OP_WRITE_BACK_FULL, `MHN_OP_WRITE_CLEAN_FULL,
      `MHN_OP_WRITE_EVICT_FULL, `MHN_OP_WRITE_EVICT_OR_EVICT: begin
      end
      `MHN_OP_CLEAN_SHARED, `MHN_OP_CLEAN_SHARED_PERSIST, `MHN_OP_CLEAN_SHARED_PERSIST_SEP,
      `MHN_OP_CLEAN_INVALID, `MHN_OP_MAKE_INVALID, `MHN_OP_WRITE_UNIQUE_PTL,
      `MHN_OP_WRITE_UNIQUE_FULL: begin
        op_io_allowed = 1'b1;
      end
      `MHN_OP_STASH_ONCE_SHARED, `MHN_OP_STASH_ONCE_UNIQUE, `MHN_OP_STASH_ONCE_SEP_SHARED,
      `MHN_OP_STASH_ONCE_SEP_UNIQUE, `MHN_OP_WRITE_UNIQUE_PTL_STASH,
      `MHN_OP_WRITE_UNIQUE_FULL_STASH: begin
        op_io_allowed = 1'b1;
        op_stash      = 1'b1;
      end
      `MHN_OP_WRITE_NO_SNP_PTL, `MHN_OP_WRITE_NO_SNP_FULL: begin
        op_io_allowed = 1'b1;
        op_no_snoop   = 1'b1;
      end
      `MHN_OP_ATOMIC_SWAP: begin
        op_io_allowed = 1'b1;
        op_atomic     = 1'b1;
      end
      `MHN_OP_ATOMIC_COMPARE: begin
        op_io_allowed = 1'b1;
        op_atomic     = 1'b1;
        op_compare    = 1'b1;
      end
      default: begin
        // AtomicStore and AtomicLoad each take eight opcodes
        if (opcode[`MHN_REQ_OP_W-1:3] == OP_STORE[`MHN_REQ_OP_W-1:3] ||
            opcode[`MHN_REQ_OP_W-1:3] == OP_LOAD[`MHN_REQ_OP_W-1:3]) begin
          op_io_allowed = 1'b1;
          op_atomic     = 1'b1;
        end else begin
          op_supported = 1'b0;
        end
      end
    endcase
  end

  // SOURCE AND STASH TARGET LOOKUP
  reg                        stash_known;
  reg     [`MHN_CSLOT_W-1:0] stash_slot;
  integer                    i;

  always @(*) begin
    src_known   = 1'b0;
    src_slot    = {`MHN_SLOT_W{1'b0}};
    stash_known = 1'b0;
    stash_slot  = {`MHN_CSLOT_W{1'b0}};
    for (i = `MHN_SLOT_N - 1; i >= 0; i = i - 1) begin
      if (er_node_valid[i] && er_node_nid[i*`MHN_NID_W+:`MHN_NID_W] == src_nid) begin
        src_known = 1'b1;
        src_slot  = i[`MHN_SLOT_W-1:0];
      end
    end
    for (i = `MHN_CSLOT_N - 1; i >= 0; i = i - 1) begin
      if (er_node_valid[i] && er_node_nid[i*`MHN_NID_W+:`MHN_NID_W] == stash_nid) begin
        stash_known = 1'b1;
        stash_slot  = i[`MHN_CSLOT_W-1:0];
      end
    end
  end

  wire src_caching = (src_slot < `MHN_CSLOT_N);
  wire src_quarantined = er_quarantined[src_slot];
  wire src_trusted = er_node_trusted[src_slot];

  wire stash_usable = op_stash && stash_nid_valid && stash_known &&
      !er_quarantined[{1'b0, stash_slot}] && !(src_caching && src_slot[`MHN_CSLOT_W-1:0] == stash_slot);

  // ADDRESS OWNERSHIP
  reg [2:0] fold;
  integer g;

  always @(*) begin
    fold = 3'd0;
    for (g = 0; g < FOLD_GROUPS; g = g + 1) begin
      fold = fold ^ addr[6+3*g+:3];
    end
  end

  // SIZE AND ALIGNMENT
  wire [5:0] align_mask = ~(6'h3f << size);
  wire       aligned = (addr[5:0] & align_mask) == 6'd0;
  reg        size_ok;

  always @(*) begin
    if (!op_atomic) begin
      size_ok = (size == SIZE_LINE);
    end else if (op_compare) begin
      size_ok = size >= SIZE_COMPARE_MIN && size <= SIZE_COMPARE_MAX && aligned;
    end else begin
      size_ok = size <= SIZE_ATOMIC_MAX && aligned;
    end
  end

  // ATTRIBUTE CHECKS
  wire compack_ok = op_compack_required ? expcompack : (op_compack_optional || !expcompack);
  wire memattr_ok = op_no_snoop ? !snpattr : (snpattr && memattr[`MHN_MA_CACHEABLE]);
  wire source_kind_ok = src_caching || op_io_allowed;
  wire fields_ok = compack_ok && memattr_ok && size_ok && credit_type_ok;
  wire addr_ok = !memattr[`MHN_MA_DEVICE] && fold == slice_id;
  wire stash_ok = !(!stash_nid_valid && stash_lpid_valid) &&
      (op_stash || !(stash_nid_valid || stash_lpid_valid));

  // VERDICT
  always @(*) begin
    fail       = 1'b1;
    fail_class = `MHN_FC_NONE;
    if (!src_known) begin
      fail_class = `MHN_FC_UNKNOWN_SRC;
    end else if (src_quarantined) begin
      fail_class = `MHN_FC_QUARANTINED;
    end else if (tgt_nid != home_nid) begin
      fail_class = `MHN_FC_BAD_TGT;
    end else if (!op_supported) begin
      fail_class = `MHN_FC_BAD_OPCODE;
    end else if (!source_kind_ok) begin
      fail_class = `MHN_FC_BAD_ATTR;
    end else if (!stash_ok) begin
      fail_class = `MHN_FC_BAD_STASH;
    end else if (!addr_ok) begin
      fail_class = `MHN_FC_BAD_ADDR;
    end else if (!fields_ok) begin
      fail_class = `MHN_FC_BAD_ATTR;
    end else begin
      fail = 1'b0;
    end
  end

  // CHECKED REQUEST RECORD
  assign rec[`MHN_RQ_OPCODE]     = opcode;
  assign rec[`MHN_RQ_ADDR]       = addr;
  assign rec[`MHN_RQ_SIZE]       = size;
  assign rec[`MHN_RQ_SRCNID]     = src_nid;
  assign rec[`MHN_RQ_TXN]        = txn;
  assign rec[`MHN_RQ_SRCSLOT]    = src_slot;
  assign rec[`MHN_RQ_EXPCOMPACK] = expcompack;
  assign rec[`MHN_RQ_CREDITED]   = credited;
  assign rec[`MHN_RQ_MEMATTR]    = memattr;
  assign rec[`MHN_RQ_TRUSTED]    = src_trusted;
  assign rec[`MHN_RQ_CACHING]    = src_caching;
  assign rec[`MHN_RQ_STASHOK]    = stash_usable;
  assign rec[`MHN_RQ_STASHSLOT]  = stash_slot;
  assign rec[`MHN_RQ_STASHNID]   = stash_nid;
  assign rec[`MHN_RQ_STASHLPID]  = stash_lpid;
  assign rec[`MHN_RQ_STASHLPIDV] = stash_lpid_valid;
  assign rec[`MHN_RQ_STASHGRP]   = stash_grp;

endmodule
