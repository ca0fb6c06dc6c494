// Allowed-answer rules for one snoop response against its target's answer class.

`include "mhn_defs.vh"
`include "mhn_se_job.vh"

module mhn_se_check (
    input  wire [`MHN_SC_W-1:0] plain_class,
    input  wire [`MHN_SC_W-1:0] stash_class,
    input  wire                 stash_here,
    input  wire                 unique_here,
    input  wire [          2:0] kind,
    input  wire [`MHN_ST_W-1:0] resp,
    input  wire [`MHN_ST_W-1:0] fwd_state,
    input  wire                 pull_bit,
    input  wire                 is_owner,
    input  wire                 in_presence,
    input  wire                 dndp,
    output wire                 allowed,
    output wire                 pull_ok,
    output wire                 pull_bad
);

  // ANSWER KINDS
  localparam [2:0] KIND_RESP = 3'd0;
  localparam [2:0] KIND_RESP_FWDED = 3'd1;
  localparam [2:0] KIND_DATA = 3'd2;
  localparam [2:0] KIND_DATA_PTL = 3'd3;
  localparam [2:0] KIND_DATA_FWDED = 3'd4;

  // The answer's own fields arrive before the job's class, so every class is
  // judged in parallel and the class only picks the result at the end.
  wire kind_resp = (kind == KIND_RESP);
  wire kind_fwded = (kind == KIND_RESP_FWDED);
  wire kind_data = (kind == KIND_DATA);
  wire kind_ptl = (kind == KIND_DATA_PTL);
  wire kind_data_fwded = (kind == KIND_DATA_FWDED);

  // RESP DECODE
  // One bit per Resp encoding (bit 0 is I, bit 4 is I_PD).
  wire [7:0] resp_bit = 8'b0000_0001 << resp;

  // OWNER ANSWER SETS
  wire once_ok = (kind_resp && |(resp_bit & 8'b0000_0111)) ||
      (kind_data && |(resp_bit & 8'b0011_1111)) || (kind_ptl && resp_bit[4]) ||
      (kind_fwded && |(resp_bit & 8'b0000_1111) && (fwd_state == `MHN_ST_I)) ||
      (kind_data_fwded && |(resp_bit & 8'b0011_0000) && (fwd_state == `MHN_ST_I));
  wire shared_ok = (kind_resp && |(resp_bit & 8'b0000_0011)) ||
      (kind_data && |(resp_bit & 8'b0011_1011)) || (kind_ptl && resp_bit[4]) ||
      (kind_fwded && |(resp_bit & 8'b0000_1011) && (fwd_state == `MHN_ST_SC)) ||
      (kind_data_fwded && |(resp_bit & 8'b0011_0000) && (fwd_state == `MHN_ST_SC));
  wire unique_fwd_state = (fwd_state == `MHN_ST_UC) || (fwd_state == `MHN_ST_UC_PD);
  wire unique_ok = (kind_resp && resp_bit[0]) || (kind_data && |(resp_bit & 8'b0001_0001)) ||
      (kind_ptl && resp_bit[4]) || (kind_fwded && resp_bit[0] && unique_fwd_state);
  wire clean_shared_ok = (kind_resp && |(resp_bit & 8'b0000_0111)) ||
      (kind_data && |(resp_bit & 8'b0111_0111)) || (kind_ptl && resp_bit[4]);
  wire invalid_ok = kind_resp && resp_bit[0];

  wire [`MHN_SC_W-1:0] owner_fits;

  assign owner_fits[`MHN_SC_ONCE]         = once_ok;
  assign owner_fits[`MHN_SC_SHARED]       = shared_ok;
  assign owner_fits[`MHN_SC_UNIQUE]       = unique_ok;
  assign owner_fits[`MHN_SC_MAKE_INV]     = invalid_ok;
  assign owner_fits[`MHN_SC_CLEAN_SHARED] = clean_shared_ok;
  assign owner_fits[`MHN_SC_STASH]        = invalid_ok;
  assign owner_fits[`MHN_SC_STASH_INV]    = invalid_ok;
  assign owner_fits[`MHN_SC_FWD]          = 1'b0;
  wire fwded_kind = kind_fwded || kind_data_fwded;

  // CANDIDATE CLASSES
  // The target's class is the stash class for the stash target, SnpUnique's
  // for the owner under ReadOnceMakeInvalid and the job's class otherwise.
  // Each candidate is judged before the slot compares pick one. A forwarded
  // answer fits only a forwarding snoop.
  wire plain_owner_ok = (!fwded_kind || plain_class[`MHN_SC_FWD]) && |(plain_class & owner_fits);
  wire stash_owner_ok = (!fwded_kind || stash_class[`MHN_SC_FWD]) && |(stash_class & owner_fits);
  wire unique_owner_ok = !fwded_kind && unique_ok;

  // NON-OWNER ANSWERS
  // A present node other than the owner holds the line clean or not at all.
  wire other_invalid = kind_resp && resp_bit[`MHN_ST_I];
  wire other_clean = kind_resp && resp_bit[`MHN_ST_SC] && in_presence;
  wire plain_other_ok = |plain_class[`MHN_SC_STASH_INV:`MHN_SC_ONCE] &&
      (other_invalid || (other_clean && plain_class[`MHN_SC_CLEAN_SHARED]));
  wire stash_other_ok = |stash_class[`MHN_SC_STASH_INV:`MHN_SC_ONCE] &&
      (other_invalid || (other_clean && stash_class[`MHN_SC_CLEAN_SHARED]));

  wire plain_ok = is_owner ? plain_owner_ok : plain_other_ok;
  wire stash_ok = is_owner ? stash_owner_ok : stash_other_ok;
  wire unique_target_ok = is_owner ? unique_owner_ok : other_invalid;

  assign allowed = stash_here ? stash_ok : (unique_here ? unique_target_ok : plain_ok);

  // DATAPULL
  wire plain_stash = plain_class[`MHN_SC_STASH] || plain_class[`MHN_SC_STASH_INV];
  wire stash_stash = stash_class[`MHN_SC_STASH] || stash_class[`MHN_SC_STASH_INV];
  wire stash_kind = stash_here ? stash_stash : (!unique_here && plain_stash);
  wire pull_field = pull_bit && !fwded_kind;
  assign pull_ok  = pull_field && stash_kind && !dndp && !in_presence && kind_resp;
  assign pull_bad = pull_field && !pull_ok;

endmodule
