// Release sweep hand-off buffer of owned lines, with their OWNER_LOST records.

`include "mhn_defs.vh"
`include "mhn_sf_row.vh"

module mhn_sf_handoff (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire [                       2:0] slice_id,
    input  wire [`MHN_SLOT_N*`MHN_NID_W-1:0] er_node_nid,
    // owned lines of one swept set
    input  wire                              load_valid,
    input  wire [          `MHN_SF_WAYS-1:0] load_owned,
    input  wire [         `MHN_SF_SET_W-1:0] load_set,
    input  wire [         `MHN_SF_RAM_W-1:0] load_row,
    input  wire [          `MHN_CSLOT_W-1:0] load_slot,
    output wire                              empty,
    // lookup hold in L1
    input  wire [         `MHN_SF_SET_W-1:0] lk_set,
    input  wire [         `MHN_SF_TAG_W-1:0] lk_tag,
    output wire                              lk_hold,
    // hand-off to the tracker
    output wire                              sf_pz_valid,
    output wire [           `MHN_LINE_W-1:0] sf_pz_addr,
    output wire [          `MHN_CSLOT_W-1:0] sf_pz_slot,
    input  wire                              trk_pz_ready,
    input  wire                              trk_pz_room,
    // fault port
    output wire                              sf_flt_valid,
    output wire [            `MHN_FLT_W-1:0] sf_flt
);

  localparam integer Ways = `MHN_SF_WAYS;
  localparam integer WayW = `MHN_SF_WAY_W;
  localparam integer TagW = `MHN_SF_TAG_W;
  localparam integer SetW = `MHN_SF_SET_W;
  localparam integer EntryW = `MHN_SF_E_W;
  localparam integer NidW = `MHN_NID_W;

  // BUFFER STATE
  reg     [        Ways-1:0] mask_reg;
  reg     [        Ways-1:0] mask_next;
  reg     [        SetW-1:0] set_reg;
  reg     [        SetW-1:0] set_next;
  reg     [   Ways*TagW-1:0] tags_reg;
  reg     [   Ways*TagW-1:0] tags_next;
  reg     [`MHN_CSLOT_W-1:0] slot_reg;
  reg     [`MHN_CSLOT_W-1:0] slot_next;
  reg     [        WayW-1:0] head_way;
  reg     [        Ways-1:0] head_bit;
  reg     [        Ways-1:0] tag_match;
  wire                       take;
  integer                    index;

  assign empty = ~|mask_reg;
  assign take  = !empty && trk_pz_ready;

  // HEAD PICK AND NEXT STATE
  always @* begin
    head_way = {WayW{1'b0}};
    head_bit = {Ways{1'b0}};
    for (index = Ways - 1; index >= 0; index = index - 1) begin
      if (mask_reg[index]) begin
        head_way = index[WayW-1:0];
      end
    end
    head_bit[head_way] = 1'b1;

    mask_next = mask_reg;
    set_next = set_reg;
    tags_next = tags_reg;
    slot_next = slot_reg;
    if (load_valid) begin
      mask_next = load_owned;
      set_next  = load_set;
      slot_next = load_slot;
      for (index = 0; index < Ways; index = index + 1) begin
        tags_next[index*TagW+:TagW] = load_row[index*EntryW+:TagW];
      end
    end else if (take) begin
      mask_next = mask_reg & ~head_bit;
    end
  end

  mhn_sf_line_addr u_pz_addr (
      .slice_id(slice_id),
      .tag     (tags_reg[head_way*TagW+:TagW]),
      .set     (set_reg),
      .line    (sf_pz_addr)
  );

  assign sf_pz_valid = !empty;
  assign sf_pz_slot  = slot_reg;

  // LOOKUP HOLD
  // A lookup of a waiting line would read memory ahead of the poisoned write,
  // so it waits until the tracker has taken the line into its CAM.
  always @* begin
    for (index = 0; index < Ways; index = index + 1) begin
      tag_match[index] = mask_reg[index] && tags_reg[index*TagW+:TagW] == lk_tag;
    end
  end

  // Once the set's lines have been refused for 31 cycles with entries free
  // for them, every lookup is held until the last line is taken, since the
  // tracker takes a line only in a cycle without a lookup in L4. Cycles
  // without those entries are not counted and hold nothing.
  reg [4:0] wait_reg;
  wire urgent = &wait_reg;
  assign lk_hold = ((|tag_match) && set_reg == lk_set) || (urgent && !empty && trk_pz_room);

  // OWNER_LOST RECORD
  reg                  flt_valid_reg;
  reg [`MHN_FLT_W-1:0] flt_reg;
  reg [`MHN_FLT_W-1:0] flt_next;

  always @* begin
    flt_next                 = {`MHN_FLT_W{1'b0}};
    flt_next[`MHN_FLT_CLASS] = `MHN_FC_OWNER_LOST;
    flt_next[`MHN_FLT_NID]   = er_node_nid[{1'b0, slot_reg}*NidW+:NidW];
    flt_next[`MHN_FLT_ADDR]  = {sf_pz_addr, 6'd0};
  end

  assign sf_flt_valid = flt_valid_reg;
  assign sf_flt       = flt_reg;

  // REGISTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      mask_reg      <= {Ways{1'b0}};
      set_reg       <= {SetW{1'b0}};
      tags_reg      <= {(Ways * TagW) {1'b0}};
      slot_reg      <= {`MHN_CSLOT_W{1'b0}};
      flt_valid_reg <= 1'b0;
      flt_reg       <= {`MHN_FLT_W{1'b0}};
      wait_reg      <= 5'd0;
    end else begin
      mask_reg      <= mask_next;
      set_reg       <= set_next;
      tags_reg      <= tags_next;
      slot_reg      <= slot_next;
      flt_valid_reg <= take;
      if (empty) begin
        wait_reg <= 5'd0;
      end else if (!urgent && trk_pz_room) begin
        wait_reg <= wait_reg + 5'd1;
      end
      if (take) begin
        flt_reg <= flt_next;
      end
    end
  end

endmodule
