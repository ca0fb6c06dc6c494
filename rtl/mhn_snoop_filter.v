// Inclusive snoop filter: eight banked set RAMs behind an L1 to L4 lookup pipeline.

`include "mhn_defs.vh"
`include "mhn_sf_row.vh"

module mhn_snoop_filter (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire [                       2:0] slice_id,
    input  wire [          `MHN_CSLOT_N-1:0] er_quarantined,
    input  wire [`MHN_SLOT_N*`MHN_NID_W-1:0] er_node_nid,
    output wire                              sf_init_done,
    // lookup (L1)
    input  wire                              trk_lk_valid,
    output wire                              sf_lk_ready,
    input  wire [            `MHN_TRK_W-1:0] trk_lk_trk,
    input  wire [           `MHN_LINE_W-1:0] trk_lk_addr,
    // pinned ways (L2)
    output wire [         `MHN_SF_SET_W-1:0] sf_pin_set,
    input  wire [          `MHN_SF_WAYS-1:0] trk_pin_ways,
    input  wire                              trk_held_valid,
    input  wire [         `MHN_SF_WAY_W-1:0] trk_held_way,
    // result (L4)
    output wire                              sf_res_valid,
    output wire [            `MHN_TRK_W-1:0] sf_res_trk,
    output wire [           `MHN_LINE_W-1:0] sf_res_addr,
    output wire                              sf_res_hit,
    output wire [         `MHN_SF_WAY_W-1:0] sf_res_way,
    output wire [          `MHN_CSLOT_N-1:0] sf_res_presence,
    output wire                              sf_res_owner_valid,
    output wire [          `MHN_CSLOT_W-1:0] sf_res_owner,
    output wire                              sf_res_owner_quar,
    output wire                              sf_res_alloc_ok,
    output wire                              sf_res_victim_valid,
    output wire [           `MHN_LINE_W-1:0] sf_res_victim_addr,
    output wire [          `MHN_CSLOT_N-1:0] sf_res_victim_presence,
    output wire                              sf_res_victim_owner_valid,
    output wire                              sf_res_victim_owner_quar,
    output wire [          `MHN_CSLOT_W-1:0] sf_res_victim_owner,
    // update (L4)
    input  wire                              trk_upd_valid,
    input  wire                              trk_upd_line_valid,
    input  wire [          `MHN_CSLOT_N-1:0] trk_upd_presence,
    input  wire                              trk_upd_owner_valid,
    input  wire [          `MHN_CSLOT_W-1:0] trk_upd_owner,
    // release sweep
    input  wire                              er_rel_valid,
    input  wire [          `MHN_CSLOT_W-1:0] er_rel_slot,
    output wire                              sf_rel_busy,
    output wire                              sf_rel_done,
    output wire                              sf_pz_valid,
    output wire [           `MHN_LINE_W-1:0] sf_pz_addr,
    input  wire                              trk_pz_ready,
    input  wire                              trk_pz_room,
    input  wire                              trk_pz_batch_room,
    // fault port
    output wire                              sf_flt_valid,
    output wire [            `MHN_FLT_W-1:0] sf_flt
);

  localparam integer Banks = `MHN_SF_BANKS;
  localparam integer BankW = `MHN_SF_BANK_W;
  localparam integer RowW = `MHN_SF_ROW_W;
  localparam integer SetW = `MHN_SF_SET_W;
  localparam integer TagW = `MHN_SF_TAG_W;
  localparam integer Ways = `MHN_SF_WAYS;
  localparam integer WayW = `MHN_SF_WAY_W;
  localparam integer RamW = `MHN_SF_RAM_W;
  localparam integer EntryW = `MHN_SF_E_W;
  localparam integer LineW = `MHN_LINE_W;
  localparam integer CntW = `MHN_SF_WQ_CNT_W;
  localparam integer IdxW = `MHN_SF_WQ_IDX_W;
  localparam [CntW-1:0] WqEntries = `MHN_SF_WQ_N;

  // INIT SWEEP
  reg [RowW-1:0] init_row_reg;
  reg [RowW-1:0] init_row_next;
  reg            init_done_reg;
  reg            init_done_next;

  always @* begin
    init_row_next  = init_row_reg;
    init_done_next = init_done_reg;
    if (!init_done_reg) begin
      init_row_next = init_row_reg + 1'b1;
      if (init_row_reg == {RowW{1'b1}}) begin
        init_done_next = 1'b1;
      end
    end
  end

  assign sf_init_done = init_done_reg;

  // PIPELINE REGISTERS
  reg                     l2_valid_reg;
  reg  [  `MHN_TRK_W-1:0] l2_trk_reg;
  reg  [       LineW-1:0] l2_addr_reg;
  reg  [       BankW-1:0] l2_bank_reg;
  reg                     l2_fwd_reg;
  reg  [        IdxW-1:0] l2_fwd_idx_reg;

  reg                     l3_valid_reg;
  reg  [  `MHN_TRK_W-1:0] l3_trk_reg;
  reg  [       LineW-1:0] l3_addr_reg;
  reg  [        RamW-1:0] l3_row_reg;
  reg  [        Ways-1:0] l3_hit_ways_reg;
  reg  [        Ways-1:0] l3_pinned_reg;
  reg                     l3_held_valid_reg;
  reg  [        WayW-1:0] l3_held_way_reg;

  reg                     l4_valid_reg;
  reg  [  `MHN_TRK_W-1:0] l4_trk_reg;
  reg  [       LineW-1:0] l4_addr_reg;
  reg  [        RamW-1:0] l4_row_reg;
  reg                     res_hit_reg;
  reg  [        WayW-1:0] res_way_reg;
  reg  [`MHN_CSLOT_N-1:0] res_presence_reg;
  reg                     res_owner_valid_reg;
  reg  [`MHN_CSLOT_W-1:0] res_owner_reg;
  reg                     res_owner_quar_reg;
  reg                     res_alloc_ok_reg;
  reg                     res_victim_valid_reg;
  reg  [       LineW-1:0] res_victim_addr_reg;
  reg  [`MHN_CSLOT_N-1:0] res_victim_presence_reg;
  reg                     res_victim_owner_valid_reg;
  reg                     res_victim_owner_quar_reg;
  reg  [`MHN_CSLOT_W-1:0] res_victim_owner_reg;

  wire [        SetW-1:0] l2_set;
  wire [        SetW-1:0] l3_set;
  wire [        SetW-1:0] l4_set;

  assign l2_set = l2_addr_reg[`MHN_SF_LINE_SET];
  assign l3_set = l3_addr_reg[`MHN_SF_LINE_SET];
  assign l4_set = l4_addr_reg[`MHN_SF_LINE_SET];

  // WRITE QUEUE SIGNALS
  wire                    wq_cmp_hit;
  wire [        IdxW-1:0] wq_cmp_idx;
  wire [        RamW-1:0] wq_fwd_row;
  wire                    wq_sweep_hit;
  wire                    wq_drain_ready;
  wire [       Banks-1:0] wq_drain_bank_we;
  wire [  Banks*RowW-1:0] wq_drain_bank_row;
  wire [        RamW-1:0] wq_drain_data;
  wire [       Banks-1:0] wq_cand_banks;
  wire [        CntW-1:0] wq_count;
  wire                    wq_enq_valid;
  wire [        RamW-1:0] l4_new_row;

  // RELEASE SWEEP SIGNALS
  wire                    sweep_hold;
  wire [        SetW-1:0] sweep_set;
  wire [       Banks-1:0] sweep_bank;
  wire                    sweep_urgent;
  wire                    sweep_set_busy;
  wire                    ahead_hold;
  wire [        SetW-1:0] ahead_set;
  wire                    ahead_set_busy;
  wire                    wq_ahead_hit;
  wire                    sweep_read;
  wire                    sweep_write;
  wire                    sweep_bus;
  wire                    sweep_yield;
  wire [        RamW-1:0] sweep_read_row;
  wire [        RamW-1:0] sweep_write_row;
  wire [`MHN_CSLOT_W-1:0] sweep_slot;
  wire                    handoff_empty;
  wire                    handoff_load;
  wire [        Ways-1:0] handoff_owned;
  wire                    handoff_hold;

  // L1 ADMISSION
  // A lookup enters L1 only when no lookup to its set is in L2, L3 or L4, the
  // sweep holds neither its set nor the one after, its line is not waiting in the hand-off
  // buffer, and the write queue has room for the update of every lookup in
  // flight. The room term uses only registers, and the compares against
  // trk_lk_addr run in parallel, so sf_lk_ready is one AND behind them.
  wire [        SetW-1:0] lk_set;
  wire [       BankW-1:0] lk_bank;
  wire [       Banks-1:0] lk_bank_bit;
  wire                    lk_conflict;
  wire                    lk_sweep_block;
  wire [        CntW-1:0] in_flight;
  wire                    wq_room;
  wire                    wq_slack;
  wire                    lk_fire;
  wire [       Banks-1:0] lk_read;

  assign lk_set = trk_lk_addr[`MHN_SF_LINE_SET];
  assign lk_bank = lk_set[2:0] ^ lk_set[5:3] ^ lk_set[8:6] ^ lk_set[11:9];
  assign lk_bank_bit = {{(Banks - 1) {1'b0}}, 1'b1} << lk_bank;
  assign lk_conflict = (l2_valid_reg && l2_set == lk_set) ||
      (l3_valid_reg && l3_set == lk_set) || (l4_valid_reg && l4_set == lk_set);
  assign lk_sweep_block = (sweep_hold && sweep_set == lk_set) || (ahead_hold && ahead_set == lk_set) ||
      (sweep_urgent && |(sweep_bank & lk_bank_bit));
  assign in_flight = {{(CntW - 1) {1'b0}}, l2_valid_reg} +
      {{(CntW - 1) {1'b0}}, l3_valid_reg} + {{(CntW - 1) {1'b0}}, l4_valid_reg};
  assign wq_room = wq_count + in_flight < WqEntries;
  assign wq_slack = wq_count + in_flight < WqEntries - 1'b1;

  assign sf_lk_ready = init_done_reg && wq_room && !lk_conflict && !lk_sweep_block && !handoff_hold;
  assign lk_fire = trk_lk_valid && sf_lk_ready;
  assign lk_read = lk_fire ? lk_bank_bit : {Banks{1'b0}};

  // Same-set checks of the held sweep sets, registered by the sweep
  assign sweep_set_busy = wq_sweep_hit || (l2_valid_reg && l2_set == sweep_set) ||
      (l3_valid_reg && l3_set == sweep_set) || (l4_valid_reg && l4_set == sweep_set);
  assign ahead_set_busy = wq_ahead_hit || (l2_valid_reg && l2_set == ahead_set) ||
      (l3_valid_reg && l3_set == ahead_set) || (l4_valid_reg && l4_set == ahead_set);

  // BANK RAMS
  // During the init sweep every bank writes an invalid row each cycle.
  // Otherwise the L1 read takes its bank, the sweep reads a bank that no
  // drain candidate uses, and the queue drain or the sweep writes one bank.
  // A bank not read by L1 takes the drain row when a drain candidate sits in
  // it, unless the urgent sweep holds the drain. The sweep never uses such a
  // bank otherwise, so the address select waits only on the L1 decision.
  wire [Banks*RamW-1:0] bank_rdata;
  wire [      RamW-1:0] bank_wdata;
  wire [     Banks-1:0] drain_row_here;

  assign drain_row_here = sweep_yield ? {Banks{1'b0}} : wq_cand_banks;

  assign bank_wdata = !init_done_reg ? {RamW{1'b0}} : sweep_bus ? sweep_write_row : wq_drain_data;

  genvar bank;
  generate
    for (bank = 0; bank < Banks; bank = bank + 1) begin : g_bank
      wire            read_here;
      wire            write_here;
      wire [RowW-1:0] addr_here;

      assign read_here = lk_read[bank] || (sweep_read && sweep_bank[bank]);
      assign write_here = !init_done_reg || wq_drain_bank_we[bank] ||
          (sweep_write && sweep_bank[bank]);
      assign addr_here = !init_done_reg ? init_row_reg : lk_read[bank] ? lk_set[`MHN_SF_SET_ROW] :
          drain_row_here[bank] ? wq_drain_bank_row[bank*RowW+:RowW] : sweep_set[`MHN_SF_SET_ROW];

      mhn_sf_bank_ram u_bank (
          .clk  (clk),
          .en   (read_here || write_here),
          .we   (write_here),
          .addr (addr_here),
          .wdata(bank_wdata),
          .rdata(bank_rdata[bank*RamW+:RamW])
      );
    end
  endgenerate

  // WRITE QUEUE
  wire [BankW-1:0] l4_bank;

  assign l4_bank = l4_set[2:0] ^ l4_set[5:3] ^ l4_set[8:6] ^ l4_set[11:9];

  mhn_sf_wq u_wq (
      .clk           (clk),
      .rst_n         (rst_n),
      .enq_valid     (wq_enq_valid),
      .enq_set       (l4_set),
      .enq_bank      ({{(Banks - 1) {1'b0}}, 1'b1} << l4_bank),
      .enq_row       (l4_new_row),
      .cmp_set       (lk_set),
      .cmp_hit       (wq_cmp_hit),
      .cmp_idx       (wq_cmp_idx),
      .fwd_idx       (l2_fwd_idx_reg),
      .fwd_row       (wq_fwd_row),
      .sweep_set     (sweep_set),
      .sweep_hit     (wq_sweep_hit),
      .ahead_set     (ahead_set),
      .ahead_hit     (wq_ahead_hit),
      .bank_read     (lk_read),
      .drain_hold    (sweep_yield),
      .drain_ready   (wq_drain_ready),
      .drain_bank_we (wq_drain_bank_we),
      .drain_bank_row(wq_drain_bank_row),
      .drain_data    (wq_drain_data),
      .cand_banks    (wq_cand_banks),
      .count         (wq_count)
  );

  // L2 ROW AND TAG COMPARE
  // The queue compare ran in L1. The matching entry cannot drain in L1
  // because its bank is being read, and it cannot be rewritten in L2 because
  // of the same-set rule, so the index registered in L1 still names the row.
  wire    [RamW-1:0] l2_row;
  reg     [Ways-1:0] l2_hit_ways;
  integer            hit_way;

  assign l2_row = l2_fwd_reg ? wq_fwd_row : bank_rdata[l2_bank_reg*RamW+:RamW];

  always @* begin
    for (hit_way = 0; hit_way < Ways; hit_way = hit_way + 1) begin
      l2_hit_ways[hit_way] = l2_row[hit_way*EntryW+`MHN_SF_E_VALID] &&
          l2_row[hit_way*EntryW+:TagW] == l2_addr_reg[`MHN_SF_LINE_TAG];
    end
  end

  assign sf_pin_set = l2_set;

  // L3 RESOLUTION
  wire                    l3_hit;
  wire [        WayW-1:0] l3_way;
  wire [`MHN_CSLOT_N-1:0] l3_presence;
  wire                    l3_owner_valid;
  wire [`MHN_CSLOT_W-1:0] l3_owner;
  wire                    l3_owner_quar;
  wire                    l3_alloc_ok;
  wire                    l3_victim_valid;
  wire [       LineW-1:0] l3_victim_addr;
  wire [`MHN_CSLOT_N-1:0] l3_victim_presence;
  wire                    l3_victim_owner_valid;
  wire                    l3_victim_owner_quar;
  wire [`MHN_CSLOT_W-1:0] l3_victim_owner;

  mhn_sf_resolve u_resolve (
      .slice_id          (slice_id),
      .quarantined       (er_quarantined),
      .set               (l3_set),
      .row               (l3_row_reg),
      .hit_ways          (l3_hit_ways_reg),
      .pinned_ways       (l3_pinned_reg),
      .held_valid        (l3_held_valid_reg),
      .held_way          (l3_held_way_reg),
      .hit               (l3_hit),
      .way               (l3_way),
      .presence          (l3_presence),
      .owner_valid       (l3_owner_valid),
      .owner             (l3_owner),
      .owner_quar        (l3_owner_quar),
      .alloc_ok          (l3_alloc_ok),
      .victim_valid      (l3_victim_valid),
      .victim_addr       (l3_victim_addr),
      .victim_presence   (l3_victim_presence),
      .victim_owner_valid(l3_victim_owner_valid),
      .victim_owner_quar (l3_victim_owner_quar),
      .victim_owner      (l3_victim_owner)
  );

  // L4 UPDATE
  mhn_sf_row_update u_row_update (
      .row        (l4_row_reg),
      .way        (res_way_reg),
      .tag        (l4_addr_reg[`MHN_SF_LINE_TAG]),
      .line_valid (trk_upd_line_valid),
      .presence   (trk_upd_presence),
      .owner_valid(trk_upd_owner_valid),
      .owner      (trk_upd_owner),
      .new_row    (l4_new_row)
  );

  assign wq_enq_valid = l4_valid_reg && trk_upd_valid;

  // RELEASE SWEEP
  reg     [RamW-1:0] sweep_row_pick;
  integer            sweep_row_bank;

  always @* begin
    sweep_row_pick = {RamW{1'b0}};
    for (sweep_row_bank = 0; sweep_row_bank < Banks; sweep_row_bank = sweep_row_bank + 1) begin
      if (sweep_bank[sweep_row_bank]) begin
        sweep_row_pick = sweep_row_pick | bank_rdata[sweep_row_bank*RamW+:RamW];
      end
    end
  end

  assign sweep_read_row = sweep_row_pick;

  mhn_sf_release u_release (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_done    (init_done_reg),
      .er_rel_valid (er_rel_valid),
      .er_rel_slot  (er_rel_slot),
      .sf_rel_busy  (sf_rel_busy),
      .sf_rel_done  (sf_rel_done),
      .sweep_slot   (sweep_slot),
      .sweep_hold   (sweep_hold),
      .sweep_set    (sweep_set),
      .sweep_bank   (sweep_bank),
      .sweep_urgent (sweep_urgent),
      .ahead_hold   (ahead_hold),
      .ahead_set    (ahead_set),
      .set_busy     (sweep_set_busy),
      .set_queued   (wq_sweep_hit),
      .ahead_busy   (ahead_set_busy),
      .lk_read      (lk_read),
      .cand_banks   (wq_cand_banks),
      .drain_ready  (wq_drain_ready),
      .queue_slack  (wq_slack),
      .sweep_read   (sweep_read),
      .sweep_write  (sweep_write),
      .sweep_bus    (sweep_bus),
      .sweep_yield  (sweep_yield),
      .read_row     (sweep_read_row),
      .write_row    (sweep_write_row),
      .handoff_empty(handoff_empty),
      .batch_room   (trk_pz_batch_room),
      .handoff_load (handoff_load),
      .handoff_owned(handoff_owned)
  );

  // POISON HAND-OFF
  /* verilator lint_off UNUSEDSIGNAL */  // read only by the bound checker
  wire [`MHN_CSLOT_W-1:0] sf_pz_slot;
  /* verilator lint_on UNUSEDSIGNAL */

  mhn_sf_handoff u_handoff (
      .clk         (clk),
      .rst_n       (rst_n),
      .slice_id    (slice_id),
      .er_node_nid (er_node_nid),
      .load_valid  (handoff_load),
      .load_owned  (handoff_owned),
      .load_set    (sweep_set),
      .load_row    (sweep_read_row),
      .load_slot   (sweep_slot),
      .empty       (handoff_empty),
      .lk_set      (lk_set),
      .lk_tag      (trk_lk_addr[`MHN_SF_LINE_TAG]),
      .lk_hold     (handoff_hold),
      .sf_pz_valid (sf_pz_valid),
      .sf_pz_addr  (sf_pz_addr),
      .sf_pz_slot  (sf_pz_slot),
      .trk_pz_ready(trk_pz_ready),
      .trk_pz_room (trk_pz_room),
      .sf_flt_valid(sf_flt_valid),
      .sf_flt      (sf_flt)
  );

  // CONTROL REGISTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      init_row_reg               <= {RowW{1'b0}};
      init_done_reg              <= 1'b0;
      l2_valid_reg               <= 1'b0;
      l2_trk_reg                 <= {`MHN_TRK_W{1'b0}};
      l2_addr_reg                <= {LineW{1'b0}};
      l2_bank_reg                <= {BankW{1'b0}};
      l2_fwd_reg                 <= 1'b0;
      l2_fwd_idx_reg             <= {IdxW{1'b0}};
      l3_valid_reg               <= 1'b0;
      l3_trk_reg                 <= {`MHN_TRK_W{1'b0}};
      l3_addr_reg                <= {LineW{1'b0}};
      l3_hit_ways_reg            <= {Ways{1'b0}};
      l3_pinned_reg              <= {Ways{1'b0}};
      l3_held_valid_reg          <= 1'b0;
      l3_held_way_reg            <= {WayW{1'b0}};
      l4_valid_reg               <= 1'b0;
      l4_trk_reg                 <= {`MHN_TRK_W{1'b0}};
      l4_addr_reg                <= {LineW{1'b0}};
      res_hit_reg                <= 1'b0;
      res_way_reg                <= {WayW{1'b0}};
      res_presence_reg           <= {`MHN_CSLOT_N{1'b0}};
      res_owner_valid_reg        <= 1'b0;
      res_owner_reg              <= {`MHN_CSLOT_W{1'b0}};
      res_owner_quar_reg         <= 1'b0;
      res_alloc_ok_reg           <= 1'b0;
      res_victim_valid_reg       <= 1'b0;
      res_victim_addr_reg        <= {LineW{1'b0}};
      res_victim_presence_reg    <= {`MHN_CSLOT_N{1'b0}};
      res_victim_owner_valid_reg <= 1'b0;
      res_victim_owner_quar_reg  <= 1'b0;
      res_victim_owner_reg       <= {`MHN_CSLOT_W{1'b0}};
    end else begin
      init_row_reg               <= init_row_next;
      init_done_reg              <= init_done_next;
      l2_valid_reg               <= lk_fire;
      l2_trk_reg                 <= trk_lk_trk;
      l2_addr_reg                <= trk_lk_addr;
      l2_bank_reg                <= lk_bank;
      l2_fwd_reg                 <= wq_cmp_hit;
      l2_fwd_idx_reg             <= wq_cmp_idx;
      l3_valid_reg               <= l2_valid_reg;
      l3_trk_reg                 <= l2_trk_reg;
      l3_addr_reg                <= l2_addr_reg;
      l3_hit_ways_reg            <= l2_hit_ways;
      l3_pinned_reg              <= trk_pin_ways;
      l3_held_valid_reg          <= trk_held_valid;
      l3_held_way_reg            <= trk_held_way;
      l4_valid_reg               <= l3_valid_reg;
      l4_trk_reg                 <= l3_trk_reg;
      l4_addr_reg                <= l3_addr_reg;
      res_hit_reg                <= l3_hit;
      res_way_reg                <= l3_way;
      res_presence_reg           <= l3_presence;
      res_owner_valid_reg        <= l3_owner_valid;
      res_owner_reg              <= l3_owner;
      res_owner_quar_reg         <= l3_owner_quar;
      res_alloc_ok_reg           <= l3_alloc_ok;
      res_victim_valid_reg       <= l3_victim_valid;
      res_victim_addr_reg        <= l3_victim_addr;
      res_victim_presence_reg    <= l3_victim_presence;
      res_victim_owner_valid_reg <= l3_victim_owner_valid;
      res_victim_owner_quar_reg  <= l3_victim_owner_quar;
      res_victim_owner_reg       <= l3_victim_owner;
    end
  end

  // Set rows are only used under the stage valid bits, so they have no reset.
  always @(posedge clk) begin
    l3_row_reg <= l2_row;
    l4_row_reg <= l3_row_reg;
  end

  // RESULTS
  // A node quarantined after the L3 read is masked again at L4, so that the
  // lookup that finds a quarantined owner posts its line poisoned and clears
  // it. A node quarantined after L4 but before its snoop is sent keeps its
  // record, and the next lookup of the line finds it again.
  wire                    res_owner_now_quar = res_owner_valid_reg && er_quarantined[res_owner_reg];

  assign sf_res_valid              = l4_valid_reg;
  assign sf_res_trk                = l4_trk_reg;
  assign sf_res_addr               = l4_addr_reg;
  assign sf_res_hit                = res_hit_reg;
  assign sf_res_way                = res_way_reg;
  assign sf_res_presence           = res_presence_reg & ~er_quarantined;
  assign sf_res_owner_valid        = res_owner_valid_reg & ~res_owner_now_quar;
  assign sf_res_owner              = res_owner_reg;
  assign sf_res_owner_quar         = res_owner_quar_reg | res_owner_now_quar;
  assign sf_res_alloc_ok           = res_alloc_ok_reg;
  assign sf_res_victim_valid       = res_victim_valid_reg;
  assign sf_res_victim_addr        = res_victim_addr_reg;
  assign sf_res_victim_presence    = res_victim_presence_reg;
  assign sf_res_victim_owner_valid = res_victim_owner_valid_reg;
  assign sf_res_victim_owner_quar  = res_victim_owner_quar_reg;
  assign sf_res_victim_owner       = res_victim_owner_reg;

endmodule
