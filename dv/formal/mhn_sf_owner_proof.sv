`include "mhn_defs.vh"
`include "mhn_sf_row.vh"

module mhn_sf_owner_proof (
    input wire                     clk,
    input wire                     rst_n,
    input wire [  `MHN_SLOT_N-1:0] er_node_trusted,
    input wire [ `MHN_CSLOT_N-1:0] quarantined,
    input wire [`MHN_SF_SET_W-1:0] set,
    input wire                     sf_res_alloc_ok,
    input wire                     sf_res_victim_valid,
    input wire                     trk_pe_valid,
    input wire [   `MHN_TRK_W-1:0] trk_pe_trk,
    input wire [`MHN_REQ_OP_W-1:0] trk_pe_opcode,
    input wire [  `MHN_SLOT_W-1:0] trk_pe_slot,
    input wire                     trk_pe_trusted,
    input wire                     trk_pe_stash,
    input wire                     trk_pe_pull,
    input wire                     trk_pe_bi_free,
    input wire                     trk_pe_bi_valid,
    input wire [   `MHN_TRK_W-1:0] trk_pe_bi_trk,
    input wire                     se_done_valid,
    input wire [   `MHN_TRK_W-1:0] se_done_trk,
    input wire                     se_done_data,
    input wire                     se_done_dirty,
    input wire                     se_done_fwded,
    input wire                     se_done_pull,
    input wire                     se_done_owner_lost,
    // writes of other lines into the same row
    input wire                     other_write,
    input wire [`MHN_SF_WAY_W-1:0] other_way,
    input wire [  `MHN_SF_E_W-1:0] other_entry,
    input wire [`MHN_SF_TAG_W-1:0] tag
);

  localparam integer N = `MHN_TRK_N;
  localparam integer CN = `MHN_CSLOT_N;
  localparam integer EntryW = `MHN_SF_E_W;

  // RESET FIRST
  reg started_reg = 1'b0;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  // ONE ROW, ONE FOLLOWED WAY
  (* anyconst *) reg [`MHN_SF_WAY_W-1:0] line_way;
  reg [`MHN_SF_RAM_W-1:0] row_reg;
  wire [EntryW-1:0] line_entry = row_reg[line_way*EntryW+:EntryW];
  wire line_valid = line_entry[`MHN_SF_E_VALID];
  wire [CN-1:0] line_presence = line_entry[`MHN_SF_E_PRES];
  wire line_owner_valid = line_entry[`MHN_SF_E_OWNV];
  wire [`MHN_CSLOT_W-1:0] line_owner = line_entry[`MHN_SF_E_OWNER];

  // LOOKUP
  wire [`MHN_SF_WAYS-1:0] hit_ways = line_valid ? ({{(`MHN_SF_WAYS - 1) {1'b0}}, 1'b1} << line_way) : {`MHN_SF_WAYS{1'b0}};
  wire sf_res_hit;
  wire [`MHN_SF_WAY_W-1:0] sf_res_way;
  wire [CN-1:0] sf_res_presence;
  wire sf_res_owner_valid;
  wire [`MHN_CSLOT_W-1:0] sf_res_owner;
  wire sf_res_owner_quar;

  /* verilator lint_off PINCONNECTEMPTY */
  mhn_sf_resolve resolve (
      .slice_id          (3'd0),
      .quarantined       (quarantined),
      .set               (set),
      .row               (row_reg),
      .hit_ways          (hit_ways),
      .pinned_ways       ({`MHN_SF_WAYS{1'b0}}),
      .held_valid        (1'b0),
      .held_way          ({`MHN_SF_WAY_W{1'b0}}),
      .hit               (sf_res_hit),
      .way               (sf_res_way),
      .presence          (sf_res_presence),
      .owner_valid       (sf_res_owner_valid),
      .owner             (sf_res_owner),
      .owner_quar        (sf_res_owner_quar),
      .alloc_ok          (),
      .victim_valid      (),
      .victim_addr       (),
      .victim_presence   (),
      .victim_owner_valid(),
      .victim_owner_quar (),
      .victim_owner      ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // DECISION
  wire                    pe_redo;
  wire                    pe_upd_valid;
  wire                    pe_upd_line_valid;
  wire [          CN-1:0] pe_upd_presence;
  wire                    pe_upd_owner_valid;
  wire [`MHN_CSLOT_W-1:0] pe_upd_owner;
  wire                    pe_snp_valid;
  wire [          CN-1:0] pe_snp_targets;
  wire                    pe_l4_valid;
  wire [   `MHN_ST_W-1:0] pe_l4_grant;
  wire                    pe_cmp_valid;
  wire [   `MHN_ST_W-1:0] pe_cmp_grant;

  /* verilator lint_off PINCONNECTEMPTY */
  mhn_proto_engine engine (
      .clk                (clk),
      .rst_n              (rst_n),
      .er_node_trusted    (er_node_trusted),
      .sf_res_hit         (sf_res_hit),
      .sf_res_presence    (sf_res_presence),
      .sf_res_owner_valid (sf_res_owner_valid),
      .sf_res_owner       (sf_res_owner),
      .sf_res_owner_quar  (sf_res_owner_quar),
      .sf_res_alloc_ok    (sf_res_alloc_ok),
      .sf_res_victim_valid(sf_res_victim_valid),
      .trk_pe_valid       (trk_pe_valid),
      .trk_pe_trk         (trk_pe_trk),
      .trk_pe_opcode      (trk_pe_opcode),
      .trk_pe_slot        (trk_pe_slot),
      .trk_pe_trusted     (trk_pe_trusted),
      .trk_pe_stash       (trk_pe_stash),
      .trk_pe_pull        (trk_pe_pull),
      .trk_pe_bi_free     (trk_pe_bi_free),
      .trk_pe_bi_valid    (trk_pe_bi_valid),
      .trk_pe_bi_trk      (trk_pe_bi_trk),
      .pe_redo            (pe_redo),
      .pe_upd_valid       (pe_upd_valid),
      .pe_upd_line_valid  (pe_upd_line_valid),
      .pe_upd_presence    (pe_upd_presence),
      .pe_upd_owner_valid (pe_upd_owner_valid),
      .pe_upd_owner       (pe_upd_owner),
      .pe_bi_valid        (),
      .pe_snp_valid       (pe_snp_valid),
      .pe_snp_opcode      (),
      .pe_snp_targets     (pe_snp_targets),
      .pe_snp_fwd         (),
      .pe_wd_valid        (),
      .pe_wd_mode         (),
      .pe_r_owner         (),
      .pe_rsp_valid       (),
      .pe_rsp_opcode      (),
      .pe_rsp_resp        (),
      .pe_l4_valid        (pe_l4_valid),
      .pe_l4_ds           (),
      .pe_l4_rd           (),
      .pe_l4_mw           (),
      .pe_l4_pz           (),
      .pe_l4_grant        (pe_l4_grant),
      .pe_l4_rsp_valid    (),
      .pe_l4_rsp_opcode   (),
      .pe_l4_rsp_resp     (),
      .pe_l4_fu_valid     (),
      .pe_l4_fu_opcode    (),
      .pe_l4_fu_cond      (),
      .pe_cmp_valid       (pe_cmp_valid),
      .pe_cmp_trk         (),
      .pe_cmp_ds          (),
      .pe_cmp_rd          (),
      .pe_cmp_mw          (),
      .pe_cmp_pz          (),
      .pe_cmp_grant       (pe_cmp_grant),
      .pe_cmp_rsp_valid   (),
      .pe_cmp_rsp_opcode  (),
      .pe_cmp_rsp_resp    (),
      .pe_cmp_fu_valid    (),
      .pe_cmp_fu_opcode   (),
      .pe_cmp_fu_cond     (),
      .se_done_valid      (se_done_valid),
      .se_done_trk        (se_done_trk),
      .se_done_data       (se_done_data),
      .se_done_dirty      (se_done_dirty),
      .se_done_fwded      (se_done_fwded),
      .se_done_pull       (se_done_pull),
      .se_done_owner_lost (se_done_owner_lost)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ROW WRITE
  // The decision is written to the followed way, and any other way may take a
  // write of another line in a cycle without one.
  wire                     write_line = pe_upd_valid;
  wire                     write_other = !pe_upd_valid && other_write && other_way != line_way;
  wire [`MHN_SF_RAM_W-1:0] new_row;

  mhn_sf_row_update row_update (
      .row        (row_reg),
      .way        (write_line ? line_way : other_way),
      .tag        (write_line ? tag : other_entry[`MHN_SF_E_TAG]),
      .line_valid (write_line ? pe_upd_line_valid : other_entry[`MHN_SF_E_VALID]),
      .presence   (write_line ? pe_upd_presence : other_entry[`MHN_SF_E_PRES]),
      .owner_valid(write_line ? pe_upd_owner_valid : other_entry[`MHN_SF_E_OWNV]),
      .owner      (write_line ? pe_upd_owner : other_entry[`MHN_SF_E_OWNER]),
      .new_row    (new_row)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      row_reg <= {`MHN_SF_RAM_W{1'b0}};
    end else if (write_line || write_other) begin
      row_reg <= new_row;
    end
  end

  // SNOOP JOBS OUTSTANDING
  // The tracker sends an entry to L4 only while it has no job, and the snoop
  // engine answers only jobs that were started. The second lookup of a pulled
  // WriteUnique*Stash finds its line invalid, because the first lookup took
  // every copy out and the hazard chain keeps other requests off the line.
  reg [N-1:0] job_reg;
  reg [N-1:0] sole_reg;  // the L4 decision left R the only holder and owner
  wire go = trk_pe_valid && !pe_redo;
  wire        stash_pull = trk_pe_pull && (trk_pe_opcode == `MHN_OP_WRITE_UNIQUE_FULL_STASH ||
      trk_pe_opcode == `MHN_OP_WRITE_UNIQUE_PTL_STASH);

  wire requester_caching = trk_pe_slot < CN;
  wire [CN-1:0] requester_bit = requester_caching ? ({{(CN - 1) {1'b0}}, 1'b1} << trk_pe_slot[`MHN_CSLOT_W-1:0]) : {CN{1'b0}};
  wire [CN-1:0] others = sf_res_presence & ~requester_bit;
  wire          update_sole = pe_upd_valid && pe_upd_presence == requester_bit && pe_upd_owner_valid &&
      pe_upd_owner == trk_pe_slot[`MHN_CSLOT_W-1:0];
  wire others_snooped = (others & ~(pe_snp_valid ? pe_snp_targets : {CN{1'b0}})) == {CN{1'b0}};
  wire sole_at_l4 = (!requester_caching || update_sole) && others_snooped;

  always @(*) begin
    if (!started_reg) begin
      assume (!rst_n);
    end
    if (rst_n) begin
      assume (!(trk_pe_valid && job_reg[trk_pe_trk]));
      assume (!(trk_pe_bi_valid && job_reg[trk_pe_bi_trk]));
      assume (!(trk_pe_bi_valid && trk_pe_valid && trk_pe_bi_trk == trk_pe_trk));
      assume (!(se_done_valid && !job_reg[se_done_trk]));
      assume (other_way < `MHN_SF_WAYS);
      assume (!(trk_pe_valid && stash_pull) || !line_valid);
    end
  end

  always @(*) begin
    assume (line_way < `MHN_SF_WAYS);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      job_reg  <= {N{1'b0}};
      sole_reg <= {N{1'b0}};
    end else begin
      if (se_done_valid) begin
        job_reg[se_done_trk] <= 1'b0;
      end
      if (go && pe_snp_valid) begin
        job_reg[trk_pe_trk]  <= 1'b1;
        sole_reg[trk_pe_trk] <= sole_at_l4;
      end
      if (trk_pe_bi_valid) begin
        job_reg[trk_pe_bi_trk]  <= 1'b1;
        sole_reg[trk_pe_bi_trk] <= 1'b0;
      end
    end
  end

  // PROPERTIES
  wire l4_unique = pe_l4_grant == `MHN_ST_UC || pe_l4_grant == `MHN_ST_UC_PD;
  wire cmp_unique = pe_cmp_grant == `MHN_ST_UC || pe_cmp_grant == `MHN_ST_UC_PD;

  always @(*) begin
    if (started_reg && rst_n) begin
      assert (line_valid == (line_presence != {CN{1'b0}}));
      assert (!line_owner_valid || line_presence[line_owner]);
      assert (!(pe_l4_valid && l4_unique) || sole_at_l4);
      assert (!(pe_cmp_valid && cmp_unique) || sole_reg[se_done_trk]);
    end
  end

  // REACHABILITY
  always @(*) begin
    if (started_reg && rst_n) begin
      cover (pe_cmp_valid && cmp_unique && line_presence != {CN{1'b0}});
      cover (pe_l4_valid && l4_unique && sf_res_hit && requester_caching);
      cover (line_owner_valid && line_presence != ({{(CN - 1) {1'b0}}, 1'b1} << line_owner));
    end
  end

endmodule
