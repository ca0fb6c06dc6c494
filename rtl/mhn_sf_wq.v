// Snoop filter write queue of whole set rows, with forwarding and bank drain.

`include "mhn_defs.vh"
`include "mhn_sf_row.vh"

module mhn_sf_wq (
    input  wire                                   clk,
    input  wire                                   rst_n,
    // enqueue from L4
    input  wire                                   enq_valid,
    input  wire [              `MHN_SF_SET_W-1:0] enq_set,
    input  wire [              `MHN_SF_BANKS-1:0] enq_bank,
    input  wire [              `MHN_SF_RAM_W-1:0] enq_row,
    // set compare in L1
    input  wire [              `MHN_SF_SET_W-1:0] cmp_set,
    output reg                                    cmp_hit,
    output reg  [           `MHN_SF_WQ_IDX_W-1:0] cmp_idx,
    // forwarded row in L2
    input  wire [           `MHN_SF_WQ_IDX_W-1:0] fwd_idx,
    output wire [              `MHN_SF_RAM_W-1:0] fwd_row,
    // held sweep set
    input  wire [              `MHN_SF_SET_W-1:0] sweep_set,
    output reg                                    sweep_hit,
    input  wire [              `MHN_SF_SET_W-1:0] ahead_set,
    output reg                                    ahead_hit,
    // drain to a bank not read this cycle
    input  wire [              `MHN_SF_BANKS-1:0] bank_read,
    input  wire                                   drain_hold,
    output wire                                   drain_ready,
    output wire [              `MHN_SF_BANKS-1:0] drain_bank_we,
    output wire [`MHN_SF_BANKS*`MHN_SF_ROW_W-1:0] drain_bank_row,
    output wire [              `MHN_SF_RAM_W-1:0] drain_data,
    output wire [              `MHN_SF_BANKS-1:0] cand_banks,
    // occupancy
    output reg  [           `MHN_SF_WQ_CNT_W-1:0] count
);

  localparam integer Entries = `MHN_SF_WQ_N;
  localparam integer IdxW = `MHN_SF_WQ_IDX_W;
  localparam integer SetW = `MHN_SF_SET_W;
  localparam integer Banks = `MHN_SF_BANKS;
  localparam integer RowW = `MHN_SF_ROW_W;
  localparam integer RamW = `MHN_SF_RAM_W;
  localparam integer RowLsb = SetW - RowW;  // row is set[11:3]

  // ENTRY STATE
  reg     [      Entries-1:0] valid_reg;
  reg     [      Entries-1:0] valid_next;
  reg     [ Entries*SetW-1:0] set_reg;
  reg     [ Entries*SetW-1:0] set_next;
  reg     [Entries*Banks-1:0] bank_reg;  // one-hot bank per entry
  reg     [Entries*Banks-1:0] bank_next;
  reg     [ Entries*RamW-1:0] data_reg;
  reg     [ Entries*RamW-1:0] data_next;

  reg     [      Entries-1:0] enq_match;
  reg     [      Entries-1:0] enq_sel;
  reg                         enq_found;
  integer                     cmp_entry;
  integer                     sweep_entry;
  integer                     enq_entry;
  integer                     upd_entry;
  integer                     cnt_entry;

  // L1 SET COMPARE
  always @* begin
    cmp_hit = 1'b0;
    cmp_idx = {IdxW{1'b0}};
    for (cmp_entry = 0; cmp_entry < Entries; cmp_entry = cmp_entry + 1) begin
      if (valid_reg[cmp_entry] && set_reg[cmp_entry*SetW+:SetW] == cmp_set) begin
        cmp_hit = 1'b1;
        cmp_idx = cmp_entry[IdxW-1:0];
      end
    end
  end

  assign fwd_row = data_reg[fwd_idx*RamW+:RamW];

  // SWEEP SET COMPARES
  always @* begin
    sweep_hit = 1'b0;
    ahead_hit = 1'b0;
    for (sweep_entry = 0; sweep_entry < Entries; sweep_entry = sweep_entry + 1) begin
      if (valid_reg[sweep_entry] && set_reg[sweep_entry*SetW+:SetW] == sweep_set) begin
        sweep_hit = 1'b1;
      end
      if (valid_reg[sweep_entry] && set_reg[sweep_entry*SetW+:SetW] == ahead_set) begin
        ahead_hit = 1'b1;
      end
    end
  end

  // ENQUEUE SLOT
  // A row for a set already queued replaces that entry, so the queue holds at
  // most one row per set and drain order within a set never matters.
  always @* begin
    enq_match = {Entries{1'b0}};
    for (enq_entry = 0; enq_entry < Entries; enq_entry = enq_entry + 1) begin
      enq_match[enq_entry] = valid_reg[enq_entry] && set_reg[enq_entry*SetW+:SetW] == enq_set;
    end
    enq_sel   = {Entries{1'b0}};
    enq_found = 1'b0;
    if (enq_valid) begin
      if (|enq_match) begin
        enq_sel = enq_match;
      end else begin
        for (enq_entry = 0; enq_entry < Entries; enq_entry = enq_entry + 1) begin
          if (!enq_found && !valid_reg[enq_entry]) begin
            enq_sel[enq_entry] = 1'b1;
            enq_found          = 1'b1;
          end
        end
      end
    end
  end

  // DRAIN CANDIDATES
  // Two candidates in different banks are picked from registered state. The
  // first drains unless L1 reads its bank, and then the second drains, since
  // L1 reads one bank at most. The L1 decision thus only steers the final
  // write enable and data select.
  wire    [Entries-1:0] first_grant;
  wire                  first_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // the one-hot grants select rows, so the indices go unused
  wire    [   IdxW-1:0] first_index;
  wire    [Entries-1:0] second_grant;
  wire                  second_valid;
  wire    [   IdxW-1:0] second_index;
  /* verilator lint_on UNUSEDSIGNAL */
  reg     [  Banks-1:0] first_bank;
  reg     [  Banks-1:0] second_bank;
  reg     [Entries-1:0] other_bank;
  reg     [   RamW-1:0] first_data;
  reg     [   RamW-1:0] second_data;
  reg     [   RowW-1:0] first_row;
  reg     [   RowW-1:0] second_row;
  integer               pick_entry;
  wire                  first_blocked;
  wire                  first_fire;
  wire                  second_fire;

  mhn_rr_arbiter #(
      .N(Entries),
      .W(IdxW)
  ) u_first (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (valid_reg),
      .take       (first_fire),
      .grant_valid(first_valid),
      .grant      (first_grant),
      .grant_index(first_index)
  );

  always @* begin
    first_bank = {Banks{1'b0}};
    for (pick_entry = 0; pick_entry < Entries; pick_entry = pick_entry + 1) begin
      if (first_grant[pick_entry]) begin
        first_bank = first_bank | bank_reg[pick_entry*Banks+:Banks];
      end
    end
    for (pick_entry = 0; pick_entry < Entries; pick_entry = pick_entry + 1) begin
      other_bank[pick_entry] = valid_reg[pick_entry] &&
          !(|(bank_reg[pick_entry*Banks+:Banks] & first_bank));
    end
  end

  mhn_rr_arbiter #(
      .N(Entries),
      .W(IdxW)
  ) u_second (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (other_bank),
      .take       (second_fire),
      .grant_valid(second_valid),
      .grant      (second_grant),
      .grant_index(second_index)
  );

  // Candidate data by one-hot AND-OR, so no select depends on L1
  always @* begin
    second_bank = {Banks{1'b0}};
    first_data  = {RamW{1'b0}};
    second_data = {RamW{1'b0}};
    first_row   = {RowW{1'b0}};
    second_row  = {RowW{1'b0}};
    for (pick_entry = 0; pick_entry < Entries; pick_entry = pick_entry + 1) begin
      if (first_grant[pick_entry]) begin
        first_data = first_data | data_reg[pick_entry*RamW+:RamW];
        first_row  = first_row | set_reg[pick_entry*SetW+RowLsb+:RowW];
      end
      if (second_grant[pick_entry]) begin
        second_bank = second_bank | bank_reg[pick_entry*Banks+:Banks];
        second_data = second_data | data_reg[pick_entry*RamW+:RamW];
        second_row  = second_row | set_reg[pick_entry*SetW+RowLsb+:RowW];
      end
    end
  end

  // DRAIN DECISION
  assign first_blocked = |(first_bank & bank_read);
  assign first_fire = first_valid && !first_blocked && !drain_hold;
  assign second_fire = second_valid && first_blocked && !drain_hold;
  assign drain_ready = first_valid && (!first_blocked || second_valid);
  assign drain_data = first_blocked ? second_data : first_data;
  assign cand_banks = (first_valid ? first_bank : {Banks{1'b0}}) |
      (second_valid ? second_bank : {Banks{1'b0}});

  genvar bank;
  generate
    for (bank = 0; bank < Banks; bank = bank + 1) begin : g_bank_drain
      assign drain_bank_we[bank] = (first_fire && first_bank[bank]) ||
          (second_fire && second_bank[bank]);
      assign drain_bank_row[bank*RowW+:RowW] = first_bank[bank] ? first_row : second_row;
    end
  endgenerate

  // NEXT STATE
  always @* begin
    valid_next = valid_reg & ~((first_fire ? first_grant : {Entries{1'b0}}) |
        (second_fire ? second_grant : {Entries{1'b0}}));
    valid_next = valid_next | enq_sel;
    set_next = set_reg;
    bank_next = bank_reg;
    data_next = data_reg;
    for (upd_entry = 0; upd_entry < Entries; upd_entry = upd_entry + 1) begin
      if (enq_sel[upd_entry]) begin
        set_next[upd_entry*SetW+:SetW]    = enq_set;
        bank_next[upd_entry*Banks+:Banks] = enq_bank;
        data_next[upd_entry*RamW+:RamW]   = enq_row;
      end
    end
  end

  // OCCUPANCY
  always @* begin
    count = {`MHN_SF_WQ_CNT_W{1'b0}};
    for (cnt_entry = 0; cnt_entry < Entries; cnt_entry = cnt_entry + 1) begin
      count = count + {{(`MHN_SF_WQ_CNT_W - 1) {1'b0}}, valid_reg[cnt_entry]};
    end
  end

  // REGISTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {Entries{1'b0}};
      set_reg   <= {(Entries * SetW) {1'b0}};
      bank_reg  <= {(Entries * Banks) {1'b0}};
    end else begin
      valid_reg <= valid_next;
      set_reg   <= set_next;
      bank_reg  <= bank_next;
    end
  end

  // Row data is only read under valid_reg, so it has no reset.
  always @(posedge clk) begin
    data_reg <= data_next;
  end

endmodule
