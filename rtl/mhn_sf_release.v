// Snoop filter release sweep: reads and rewrites one set at a time in free bank cycles.

`include "mhn_defs.vh"
`include "mhn_sf_row.vh"

module mhn_sf_release (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     init_done,
    // release request
    input  wire                     er_rel_valid,
    input  wire [ `MHN_CSLOT_W-1:0] er_rel_slot,
    output wire                     sf_rel_busy,
    output wire                     sf_rel_done,
    output wire [ `MHN_CSLOT_W-1:0] sweep_slot,
    // held set and bank
    output wire                     sweep_hold,
    output wire [`MHN_SF_SET_W-1:0] sweep_set,
    output wire [`MHN_SF_BANKS-1:0] sweep_bank,
    output wire                     sweep_urgent,
    output wire                     ahead_hold,
    output wire [`MHN_SF_SET_W-1:0] ahead_set,
    input  wire                     set_busy,
    input  wire                     set_queued,
    input  wire                     ahead_busy,
    // bank access
    input  wire [`MHN_SF_BANKS-1:0] lk_read,
    input  wire [`MHN_SF_BANKS-1:0] cand_banks,
    input  wire                     drain_ready,
    input  wire                     queue_slack,
    output wire                     sweep_read,
    output wire                     sweep_write,
    output wire                     sweep_bus,
    output wire                     sweep_yield,
    input  wire [`MHN_SF_RAM_W-1:0] read_row,
    output wire [`MHN_SF_RAM_W-1:0] write_row,
    // hand-off buffer
    input  wire                     handoff_empty,
    input  wire                     batch_room,
    output wire                     handoff_load,
    output wire [ `MHN_SF_WAYS-1:0] handoff_owned
);

  localparam integer SetW = `MHN_SF_SET_W;
  localparam integer Banks = `MHN_SF_BANKS;
  localparam integer RamW = `MHN_SF_RAM_W;
  localparam integer WaitW = 5;

  // SWEEP STATES
  localparam [2:0] SweepIdle = 3'd0;
  localparam [2:0] SweepRead = 3'd1;  // set held, waiting for a free bank cycle
  localparam [2:0] SweepData = 3'd2;  // row out of the bank
  localparam [2:0] SweepWrite = 3'd3;  // changed row waiting for the bank and write bus
  localparam [2:0] SweepHandoff = 3'd4;  // last set done, owned lines still waiting

  reg  [             2:0] state_reg;
  reg  [             2:0] state_next;
  reg  [`MHN_CSLOT_W-1:0] slot_reg;
  reg  [`MHN_CSLOT_W-1:0] slot_next;
  reg  [        SetW-1:0] set_reg;
  reg  [        SetW-1:0] set_next;
  reg  [       Banks-1:0] bank_reg;
  reg  [       Banks-1:0] bank_next;
  reg  [        SetW-1:0] ahead_reg;
  reg  [        SetW-1:0] ahead_next;
  reg  [       Banks-1:0] ahead_bank_reg;
  reg  [       Banks-1:0] ahead_bank_next;
  reg                     clear_next;
  reg                     clear_reg;
  reg                     done_reg;
  reg  [       WaitW-1:0] wait_reg;
  reg  [       WaitW-1:0] wait_next;
  reg  [        RamW-1:0] row_reg;

  wire [        RamW-1:0] new_row;
  wire                    changed;
  wire [`MHN_SF_WAYS-1:0] owned;
  wire                    bank_free;
  wire                    read_want;
  wire                    read_ok;
  wire                    last_set;
  wire                    stalled;
  wire                    advance;
  wire [        SetW-1:0] following_set;
  wire [       Banks-1:0] following_bank;
  wire                    set_ready;

  // SET STEP
  mhn_sf_sweep_row u_sweep_row (
      .row    (read_row),
      .slot   (slot_reg),
      .new_row(new_row),
      .changed(changed),
      .owned  (owned)
  );

  // The set after the current one is held as well, so its same-set check
  // is done by the time the sweep moves on.
  assign last_set = set_reg == {SetW{1'b1}};
  assign following_set = ahead_reg + 1'b1;
  assign following_bank = {{(Banks - 1) {1'b0}}, 1'b1} << (following_set[2:0] ^
      following_set[5:3] ^ following_set[8:6] ^ following_set[11:9]);

  // BANK ACCESS
  // The sweep reads when no lookup is in flight to its set, no queued row
  // for it waits, and neither L1 nor a drain candidate uses its bank. It
  // writes when the queue does not drain in this cycle, or takes the write
  // bus from the queue while the queue has room for two more rows beyond
  // every lookup in flight, so the delayed drain cannot stall the next
  // lookup. After 31 cycles of waiting for one access it becomes urgent:
  // lookups to its bank are held and the queue yields the write bus, so it
  // progresses under any lookup stream. A cycle in which a queued row of
  // its set waits while L1 reads its bank counts as well, because that row
  // can drain only in a cycle in which L1 leaves the bank. A set is read
  // only once the hand-off buffer is empty and the tracker keeps an entry
  // for every line the set can hand off.
  assign set_ready = handoff_empty && batch_room;
  assign bank_free = init_done && !(|(lk_read & bank_reg));
  assign read_want = state_reg == SweepRead && clear_reg && set_ready;
  assign read_ok = read_want && !(|(cand_banks & bank_reg));
  assign sweep_read = read_ok && bank_free;
  assign sweep_yield = state_reg == SweepWrite && (sweep_urgent || queue_slack);
  assign sweep_bus = sweep_yield || (state_reg == SweepWrite && !drain_ready);
  assign sweep_write = sweep_bus && bank_free;
  assign stalled = (read_want && !sweep_read) ||
      (sweep_hold && state_reg == SweepRead && set_queued && !bank_free) ||
      (state_reg == SweepWrite && !sweep_write);

  // A set is held from the first cycle the sweep could read it, so a set
  // waiting for the hand-off buffer or for tracker entries does not hold up
  // lookups.
  assign sweep_hold   = (state_reg == SweepRead && set_ready) || state_reg == SweepData ||
      state_reg == SweepWrite;
  assign ahead_hold = sweep_hold && !last_set;
  assign ahead_set = ahead_reg;
  assign advance = !last_set && ((state_reg == SweepData && !changed) || sweep_write);
  assign sweep_set = set_reg;
  assign sweep_bank = bank_reg;
  assign sweep_urgent = &wait_reg;
  assign sweep_slot = slot_reg;
  assign write_row = row_reg;
  assign handoff_load = state_reg == SweepData && |owned;
  assign handoff_owned = owned;
  assign sf_rel_busy = state_reg != SweepIdle;
  assign sf_rel_done = done_reg;

  // SWEEP PROGRESS
  always @* begin
    state_next = state_reg;
    slot_next = slot_reg;
    set_next = set_reg;
    bank_next = bank_reg;
    ahead_next = ahead_reg;
    ahead_bank_next = ahead_bank_reg;
    wait_next = stalled && !sweep_urgent ? wait_reg + 1'b1 : wait_reg;
    case (state_reg)
      SweepIdle: begin
        if (er_rel_valid) begin
          state_next = SweepRead;
          slot_next = er_rel_slot;
          set_next = {SetW{1'b0}};
          bank_next = {{(Banks - 1) {1'b0}}, 1'b1};
          ahead_next = {{(SetW - 1) {1'b0}}, 1'b1};
          ahead_bank_next = {{(Banks - 2) {1'b0}}, 2'b10};
          wait_next = {WaitW{1'b0}};
        end
      end
      SweepRead: begin
        if (sweep_read) begin
          state_next = SweepData;
          wait_next  = {WaitW{1'b0}};
        end
      end
      SweepData: begin
        if (changed) begin
          state_next = SweepWrite;
        end else if (last_set) begin
          state_next = SweepHandoff;
        end else begin
          state_next = SweepRead;
          set_next = ahead_reg;
          bank_next = ahead_bank_reg;
          ahead_next = following_set;
          ahead_bank_next = following_bank;
        end
      end
      SweepWrite: begin
        if (sweep_write) begin
          wait_next = {WaitW{1'b0}};
          if (last_set) begin
            state_next = SweepHandoff;
          end else begin
            state_next = SweepRead;
            set_next = ahead_reg;
            bank_next = ahead_bank_reg;
            ahead_next = following_set;
            ahead_bank_next = following_bank;
          end
        end
      end
      SweepHandoff: begin
        if (handoff_empty) begin
          state_next = SweepIdle;
        end
      end
      default: state_next = SweepIdle;
    endcase
  end

  // SAME-SET CHECK
  // clear_reg says the held set had no lookup in L2 to L4 and no queued row
  // in the previous cycle. That still holds, because the set was already
  // held then. On a move the check of the set held ahead carries over.
  always @* begin
    if (advance) begin
      clear_next = ahead_hold && !ahead_busy;
    end else begin
      clear_next = sweep_hold && state_reg == SweepRead && !sweep_read && !set_busy;
    end
  end

  // REGISTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= SweepIdle;
      slot_reg <= {`MHN_CSLOT_W{1'b0}};
      set_reg <= {SetW{1'b0}};
      bank_reg <= {Banks{1'b0}};
      ahead_reg <= {SetW{1'b0}};
      ahead_bank_reg <= {Banks{1'b0}};
      clear_reg <= 1'b0;
      done_reg <= 1'b0;
      wait_reg <= {WaitW{1'b0}};
    end else begin
      state_reg <= state_next;
      slot_reg <= slot_next;
      set_reg <= set_next;
      bank_reg <= bank_next;
      ahead_reg <= ahead_next;
      ahead_bank_reg <= ahead_bank_next;
      clear_reg <= clear_next;
      done_reg <= state_reg == SweepHandoff && state_next == SweepIdle;
      wait_reg <= wait_next;
    end
  end

  // The changed row is only written under SweepWrite, so it has no reset.
  always @(posedge clk) begin
    if (state_reg == SweepData) begin
      row_reg <= new_row;
    end
  end

endmodule
