// Snoop filter release sweep control and poison hand-off buffer.

`include "mhn_defs.vh"
`include "mhn_sf_row.vh"

module mhn_sf_release (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire [              2:0] slice_id,
    // release request
    input  wire                     er_rel_valid,
    input  wire [ `MHN_CSLOT_W-1:0] er_rel_slot,
    output wire                     sf_rel_busy,
    output wire                     sf_rel_done,
    output wire [ `MHN_CSLOT_W-1:0] sweep_slot,
    // sweep lookups
    output wire                     sweep_req,
    output wire [`MHN_SF_SET_W-1:0] sweep_set,
    input  wire                     sweep_fire,
    input  wire                     l2_sweep,
    input  wire                     l3_sweep,
    input  wire                     l3_sweep_owned,
    input  wire                     l4_sweep,
    input  wire                     l4_sweep_owned,
    // owned lines of the L4 sweep step
    input  wire [ `MHN_SF_WAYS-1:0] l4_owned,
    input  wire [`MHN_SF_SET_W-1:0] l4_set,
    input  wire [`MHN_SF_RAM_W-1:0] l4_row,
    // poison hand-off
    output wire                     sf_pz_valid,
    output wire [  `MHN_LINE_W-1:0] sf_pz_addr,
    input  wire                     trk_pz_ready
);

  localparam integer Ways = `MHN_SF_WAYS;
  localparam integer WayW = `MHN_SF_WAY_W;
  localparam integer TagW = `MHN_SF_TAG_W;
  localparam integer SetW = `MHN_SF_SET_W;
  localparam integer EntryW = `MHN_SF_E_W;

  // SWEEP STATE
  reg                        active_reg;
  reg                        active_next;
  reg                        issued_reg;
  reg                        issued_next;
  reg                        done_reg;
  reg                        done_next;
  reg     [`MHN_CSLOT_W-1:0] slot_reg;
  reg     [`MHN_CSLOT_W-1:0] slot_next;
  reg     [        SetW-1:0] set_reg;
  reg     [        SetW-1:0] set_next;

  // POISON BUFFER
  reg     [        Ways-1:0] pz_mask_reg;
  reg     [        Ways-1:0] pz_mask_next;
  reg     [        SetW-1:0] pz_set_reg;
  reg     [        SetW-1:0] pz_set_next;
  reg     [   Ways*TagW-1:0] pz_tags_reg;
  reg     [   Ways*TagW-1:0] pz_tags_next;
  reg     [        WayW-1:0] pz_way;
  reg     [        Ways-1:0] pz_way_bit;
  wire                       pz_load;
  wire                       pz_empty;
  wire                       sweep_idle;
  integer                    index;

  assign pz_empty = ~|pz_mask_reg;
  assign pz_load = l4_sweep_owned;

  // ISSUE RULE
  // At most one sweep step with owned lines is between L2 and the poison
  // buffer. A step's owned lines are known from L3, so a new step waits while
  // the previous one is still in L2.
  assign sweep_req = active_reg && !issued_reg && !l2_sweep && !l3_sweep_owned &&
      !l4_sweep_owned && pz_empty;
  assign sweep_set = set_reg;
  assign sweep_idle = !l2_sweep && !l3_sweep && !l4_sweep && pz_empty;

  // SWEEP PROGRESS
  always @* begin
    active_next = active_reg;
    issued_next = issued_reg;
    slot_next   = slot_reg;
    set_next    = set_reg;
    done_next   = 1'b0;
    if (!active_reg) begin
      if (er_rel_valid) begin
        active_next = 1'b1;
        issued_next = 1'b0;
        slot_next   = er_rel_slot;
        set_next    = {SetW{1'b0}};
      end
    end else begin
      if (sweep_fire) begin
        set_next = set_reg + 1'b1;
        if (set_reg == {SetW{1'b1}}) begin
          issued_next = 1'b1;
        end
      end
      if (issued_reg && sweep_idle) begin
        active_next = 1'b0;
        done_next   = 1'b1;
      end
    end
  end

  // POISON BUFFER
  always @* begin
    pz_way     = {WayW{1'b0}};
    pz_way_bit = {Ways{1'b0}};
    for (index = Ways - 1; index >= 0; index = index - 1) begin
      if (pz_mask_reg[index]) begin
        pz_way = index[WayW-1:0];
      end
    end
    pz_way_bit[pz_way] = 1'b1;

    pz_mask_next = pz_mask_reg;
    pz_set_next = pz_set_reg;
    pz_tags_next = pz_tags_reg;
    if (pz_load) begin
      pz_mask_next = l4_owned;
      pz_set_next  = l4_set;
      for (index = 0; index < Ways; index = index + 1) begin
        pz_tags_next[index*TagW+:TagW] = l4_row[index*EntryW+:TagW];
      end
    end else if (!pz_empty && trk_pz_ready) begin
      pz_mask_next = pz_mask_reg & ~pz_way_bit;
    end
  end

  mhn_sf_line_addr u_pz_addr (
      .slice_id(slice_id),
      .tag     (pz_tags_reg[pz_way*TagW+:TagW]),
      .set     (pz_set_reg),
      .line    (sf_pz_addr)
  );

  assign sf_pz_valid = !pz_empty;
  assign sf_rel_busy = active_reg;
  assign sf_rel_done = done_reg;
  assign sweep_slot  = slot_reg;

  // REGISTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg  <= 1'b0;
      issued_reg  <= 1'b0;
      done_reg    <= 1'b0;
      slot_reg    <= {`MHN_CSLOT_W{1'b0}};
      set_reg     <= {SetW{1'b0}};
      pz_mask_reg <= {Ways{1'b0}};
      pz_set_reg  <= {SetW{1'b0}};
      pz_tags_reg <= {(Ways * TagW) {1'b0}};
    end else begin
      active_reg  <= active_next;
      issued_reg  <= issued_next;
      done_reg    <= done_next;
      slot_reg    <= slot_next;
      set_reg     <= set_next;
      pz_mask_reg <= pz_mask_next;
      pz_set_reg  <= pz_set_next;
      pz_tags_reg <= pz_tags_next;
    end
  end

endmodule
