// Snoop filter write queue of whole set rows, with forwarding and bank drain.

`include "mhn_defs.vh"
`include "mhn_sf_row.vh"

module mhn_sf_wq (
    input  wire                        clk,
    input  wire                        rst_n,
    // enqueue from L4
    input  wire                        enq_valid,
    input  wire [   `MHN_SF_SET_W-1:0] enq_set,
    input  wire [   `MHN_SF_RAM_W-1:0] enq_row,
    // set compare in L1
    input  wire [   `MHN_SF_SET_W-1:0] cmp_set,
    output reg                         cmp_hit,
    output reg  [`MHN_SF_WQ_IDX_W-1:0] cmp_idx,
    // forwarded row in L2
    input  wire [`MHN_SF_WQ_IDX_W-1:0] fwd_idx,
    output wire [   `MHN_SF_RAM_W-1:0] fwd_row,
    // drain to a bank not read this cycle
    input  wire [   `MHN_SF_BANKS-1:0] bank_read,
    output reg                         drain_valid,
    output wire [  `MHN_SF_BANK_W-1:0] drain_bank,
    output wire [   `MHN_SF_ROW_W-1:0] drain_row,
    output wire [   `MHN_SF_RAM_W-1:0] drain_data,
    // occupancy
    output reg  [`MHN_SF_WQ_CNT_W-1:0] count
);

  localparam integer Entries = `MHN_SF_WQ_N;
  localparam integer IdxW = `MHN_SF_WQ_IDX_W;
  localparam integer SetW = `MHN_SF_SET_W;
  localparam integer BankW = `MHN_SF_BANK_W;
  localparam integer RamW = `MHN_SF_RAM_W;
  localparam integer RowLsb = SetW - `MHN_SF_ROW_W;  // row is set[11:3]

  // ENTRY STATE
  reg     [      Entries-1:0] valid_reg;
  reg     [      Entries-1:0] valid_next;
  reg     [ Entries*SetW-1:0] set_reg;
  reg     [ Entries*SetW-1:0] set_next;
  reg     [Entries*BankW-1:0] bank_reg;
  reg     [Entries*BankW-1:0] bank_next;
  reg     [ Entries*RamW-1:0] data_reg;
  reg     [ Entries*RamW-1:0] data_next;
  reg     [         IdxW-1:0] rr_reg;
  reg     [         IdxW-1:0] rr_next;

  reg     [      Entries-1:0] enq_match;
  reg     [      Entries-1:0] enq_sel;
  reg                         enq_found;
  reg     [      Entries-1:0] drain_sel;
  reg     [         IdxW-1:0] drain_idx;
  reg     [         IdxW-1:0] probe;
  wire    [        BankW-1:0] enq_bank;
  integer                     cmp_entry;
  integer                     enq_entry;
  integer                     upd_entry;
  integer                     cnt_entry;
  integer                     step;

  // BANK OF THE ENQUEUED SET
  assign enq_bank = enq_set[2:0] ^ enq_set[5:3] ^ enq_set[8:6] ^ enq_set[11:9];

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

  // ENQUEUE SLOT
  // A row for a set already queued replaces that enq_entry, so the queue holds at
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

  // DRAIN PICK
  // One row drains a cycle, round robin from rr_reg over entries whose bank
  // is not read by L1 in this cycle.
  always @* begin
    drain_valid = 1'b0;
    drain_idx   = {IdxW{1'b0}};
    drain_sel   = {Entries{1'b0}};
    for (step = 0; step < Entries; step = step + 1) begin
      probe = rr_reg + step[IdxW-1:0];
      if (!drain_valid && valid_reg[probe] && !bank_read[bank_reg[probe*BankW+:BankW]]) begin
        drain_valid      = 1'b1;
        drain_idx        = probe;
        drain_sel[probe] = 1'b1;
      end
    end
  end

  assign drain_bank = bank_reg[drain_idx*BankW+:BankW];
  assign drain_row  = set_reg[drain_idx*SetW+RowLsb+:`MHN_SF_ROW_W];
  assign drain_data = data_reg[drain_idx*RamW+:RamW];

  // NEXT STATE
  always @* begin
    valid_next = (valid_reg & ~drain_sel) | enq_sel;
    set_next   = set_reg;
    bank_next  = bank_reg;
    data_next  = data_reg;
    for (upd_entry = 0; upd_entry < Entries; upd_entry = upd_entry + 1) begin
      if (enq_sel[upd_entry]) begin
        set_next[upd_entry*SetW+:SetW] = enq_set;
        bank_next[upd_entry*BankW+:BankW] = enq_bank;
        data_next[upd_entry*RamW+:RamW] = enq_row;
      end
    end
    rr_next = drain_valid ? drain_idx + 1'b1 : rr_reg;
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
      bank_reg  <= {(Entries * BankW) {1'b0}};
      rr_reg    <= {IdxW{1'b0}};
    end else begin
      valid_reg <= valid_next;
      set_reg   <= set_next;
      bank_reg  <= bank_next;
      rr_reg    <= rr_next;
    end
  end

  // Row data is only read under valid_reg, so it has no reset.
  always @(posedge clk) begin
    data_reg <= data_next;
  end

endmodule
