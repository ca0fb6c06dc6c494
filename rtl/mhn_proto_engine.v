// Request table at L4 and completion table after snoop responses.

`include "mhn_defs.vh"

module mhn_proto_engine (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire [  `MHN_SLOT_N-1:0] er_node_trusted,
    // filter result (L4)
    input  wire                     sf_res_hit,
    input  wire [ `MHN_CSLOT_N-1:0] sf_res_presence,
    input  wire                     sf_res_owner_valid,
    input  wire [ `MHN_CSLOT_W-1:0] sf_res_owner,
    input  wire                     sf_res_owner_quar,
    input  wire                     sf_res_alloc_ok,
    input  wire                     sf_res_victim_valid,
    // request at L4
    input  wire                     trk_pe_valid,
    input  wire [   `MHN_TRK_W-1:0] trk_pe_trk,
    input  wire [`MHN_REQ_OP_W-1:0] trk_pe_opcode,
    input  wire [  `MHN_SLOT_W-1:0] trk_pe_slot,
    input  wire                     trk_pe_trusted,
    input  wire                     trk_pe_stash,
    input  wire                     trk_pe_pull,
    input  wire                     trk_pe_bi_free,
    input  wire                     trk_pe_bi_valid,
    input  wire [   `MHN_TRK_W-1:0] trk_pe_bi_trk,
    input  wire                     trk_pe_retry_ok,
    input  wire                     trk_pe_plain,
    input  wire                     trk_pe_slot_short,
    input  wire                     trk_pe_pace_short,
    // decision at L4
    output wire                     pe_redo,
    output wire                     pe_retry,
    output wire                     pe_upd_valid,
    output wire                     pe_upd_line_valid,
    output wire [ `MHN_CSLOT_N-1:0] pe_upd_presence,
    output wire                     pe_upd_owner_valid,
    output wire [ `MHN_CSLOT_W-1:0] pe_upd_owner,
    output wire                     pe_bi_valid,
    output wire                     pe_snp_valid,
    output wire [`MHN_SNP_OP_W-1:0] pe_snp_opcode,
    output wire [ `MHN_CSLOT_N-1:0] pe_snp_targets,
    output wire                     pe_snp_fwd,
    output wire                     pe_wd_valid,
    output wire [              1:0] pe_wd_mode,
    output wire                     pe_r_owner,
    output wire                     pe_rsp_valid,
    output wire [`MHN_RSP_OP_W-1:0] pe_rsp_opcode,
    output wire [    `MHN_ST_W-1:0] pe_rsp_resp,
    // actions at L4 when no snoop is needed
    output wire                     pe_l4_valid,
    output wire                     pe_l4_ds,
    output wire                     pe_l4_rd,
    output wire                     pe_l4_mw,
    output wire                     pe_l4_pz,
    output wire [    `MHN_ST_W-1:0] pe_l4_grant,
    output wire                     pe_l4_rsp_valid,
    output wire [`MHN_RSP_OP_W-1:0] pe_l4_rsp_opcode,
    output wire [    `MHN_ST_W-1:0] pe_l4_rsp_resp,
    output wire                     pe_l4_fu_valid,
    output wire [`MHN_RSP_OP_W-1:0] pe_l4_fu_opcode,
    output wire [              1:0] pe_l4_fu_cond,
    // actions after the snoop outcome
    output wire                     pe_cmp_valid,
    output wire [   `MHN_TRK_W-1:0] pe_cmp_trk,
    output wire                     pe_cmp_ds,
    output wire                     pe_cmp_rd,
    output wire                     pe_cmp_mw,
    output wire                     pe_cmp_pz,
    output wire [    `MHN_ST_W-1:0] pe_cmp_grant,
    output wire                     pe_cmp_rsp_valid,
    output wire [`MHN_RSP_OP_W-1:0] pe_cmp_rsp_opcode,
    output wire [    `MHN_ST_W-1:0] pe_cmp_rsp_resp,
    output wire                     pe_cmp_fu_valid,
    output wire [`MHN_RSP_OP_W-1:0] pe_cmp_fu_opcode,
    output wire [              1:0] pe_cmp_fu_cond,
    // snoop outcome
    input  wire                     se_done_valid,
    input  wire [   `MHN_TRK_W-1:0] se_done_trk,
    input  wire                     se_done_data,
    input  wire                     se_done_dirty,
    input  wire                     se_done_fwded,
    input  wire                     se_done_pull,
    input  wire                     se_done_owner_lost
);

  // COMPLETION CLASSES
  `include "mhn_proto_classes.vh"

  // REQUESTER AND FILTER TERMS
  wire requester_caching = (trk_pe_slot < `MHN_CSLOT_N);
  wire [`MHN_CSLOT_N-1:0] requester_bit = requester_caching ? ({{(`MHN_CSLOT_N - 1) {1'b0}}, 1'b1} << trk_pe_slot[`MHN_CSLOT_W-1:0]) : {`MHN_CSLOT_N{1'b0}};
  wire [`MHN_CSLOT_N-1:0] owner_bit = sf_res_owner_valid ? ({{(`MHN_CSLOT_N - 1) {1'b0}}, 1'b1} << sf_res_owner) : {`MHN_CSLOT_N{1'b0}};
  wire [`MHN_CSLOT_N-1:0] presence = sf_res_hit ? sf_res_presence : {`MHN_CSLOT_N{1'b0}};
  wire owner_valid = sf_res_hit & sf_res_owner_valid;
  wire [`MHN_CSLOT_N-1:0] others = presence & ~requester_bit;
  wire requester_present = |(presence & requester_bit);
  wire owner_is_requester = owner_valid & requester_caching & (sf_res_owner == trk_pe_slot[`MHN_CSLOT_W-1:0]);
  wire owner_other = owner_valid & ~owner_is_requester;
  wire owner_trusted = er_node_trusted[{1'b0, sf_res_owner}];
  wire no_other_sharer = ~|(others & ~owner_bit);
  wire owner_sole = owner_other & no_other_sharer;
  wire any_others = |others;
  wire owner_quarantined = sf_res_hit & sf_res_owner_quar;

  // REQUEST TABLE
  reg snoop_valid;
  reg [`MHN_SNP_OP_W-1:0] snoop_opcode;
  reg [`MHN_CSLOT_N-1:0] snoop_targets;
  reg snoop_forward;
  reg new_line;  // request adds R to a line it did not hit
  reg update_valid;
  reg [`MHN_CSLOT_N-1:0] update_presence;
  reg update_owner_valid;
  reg [`MHN_CSLOT_W-1:0] update_owner;
  reg [`MHN_ST_W-1:0] grant;
  reg [CL_W-1:0] completion_class;
  reg write_data_valid;
  reg [1:0] write_data_mode;
  reg response_valid;
  reg [`MHN_RSP_OP_W-1:0] response_opcode;
  reg [`MHN_ST_W-1:0] response_state;
  reg unique_path;

  always @(*) begin
    snoop_valid        = 1'b0;
    snoop_opcode       = `MHN_SNP_ONCE;
    snoop_targets      = {`MHN_CSLOT_N{1'b0}};
    snoop_forward      = 1'b0;
    new_line           = 1'b0;
    update_valid       = 1'b0;
    update_presence    = presence;
    update_owner_valid = owner_valid;
    update_owner       = sf_res_owner;
    grant              = `MHN_ST_I;
    completion_class   = CL_NONE;
    write_data_valid   = 1'b0;
    write_data_mode    = `MHN_WD_ALWAYS;
    response_valid     = 1'b0;
    response_opcode    = `MHN_RSP_COMP;
    response_state     = `MHN_ST_I;
    unique_path        = 1'b0;
    case (trk_pe_opcode)
      `MHN_OP_READ_NO_SNP: begin
        completion_class = CL_READ_ONCE;
      end

      `MHN_OP_READ_ONCE: begin
        completion_class = CL_READ_ONCE;
        if (owner_other) begin
          snoop_valid   = 1'b1;
          snoop_targets = owner_bit;
          snoop_forward = owner_trusted;
          snoop_opcode  = owner_trusted ? `MHN_SNP_ONCE_FWD : `MHN_SNP_ONCE;
        end
      end

      `MHN_OP_READ_ONCE_CLEAN_INV: begin
        completion_class    = CL_READ_ONCE;
        snoop_valid  = any_others;
        snoop_targets = others;
        snoop_opcode = `MHN_SNP_CLEAN_INVALID;
        update_valid  = any_others;
        update_presence  = presence & requester_bit;
        update_owner_valid = owner_is_requester;
      end

      `MHN_OP_READ_ONCE_MAKE_INV: begin
        // the snoop engine turns the owner's snoop into SnpUnique
        completion_class    = CL_READ_OMI;
        snoop_valid  = any_others;
        snoop_targets = others;
        snoop_opcode = `MHN_SNP_MAKE_INVALID;
        update_valid  = any_others;
        update_presence  = presence & requester_bit;
        update_owner_valid = owner_is_requester;
      end

      `MHN_OP_READ_CLEAN, `MHN_OP_READ_NOT_SHARED_DIRTY, `MHN_OP_READ_SHARED: begin
        unique_path = 1'b0;
      end

      `MHN_OP_READ_PREFER_UNIQUE: begin
        unique_path = no_other_sharer;
      end

      `MHN_OP_READ_UNIQUE: begin
        unique_path = 1'b1;
      end

      `MHN_OP_MAKE_READ_UNIQUE: begin
        unique_path = 1'b1;
      end

      `MHN_OP_CLEAN_UNIQUE, `MHN_OP_MAKE_UNIQUE: begin
        completion_class = (trk_pe_opcode == `MHN_OP_CLEAN_UNIQUE) ? CL_CU : CL_MU;
        snoop_valid = any_others;
        snoop_targets = others;
        snoop_opcode = (trk_pe_opcode == `MHN_OP_CLEAN_UNIQUE) ? `MHN_SNP_CLEAN_INVALID : `MHN_SNP_MAKE_INVALID;
        update_valid = requester_caching;
        update_presence = requester_bit;
        update_owner_valid = requester_caching;
        update_owner = trk_pe_slot[`MHN_CSLOT_W-1:0];
        new_line = ~sf_res_hit & requester_caching;
      end

      `MHN_OP_EVICT: begin
        completion_class    = CL_EVICT;
        update_valid  = sf_res_hit & (requester_present | owner_is_requester);
        update_presence  = presence & ~requester_bit;
        update_owner_valid = owner_valid & ~owner_is_requester;
      end

      `MHN_OP_CLEAN_SHARED, `MHN_OP_CLEAN_SHARED_PERSIST, `MHN_OP_CLEAN_SHARED_PERSIST_SEP: begin
        completion_class = (trk_pe_opcode == `MHN_OP_CLEAN_SHARED) ? CL_CS :
            (trk_pe_opcode == `MHN_OP_CLEAN_SHARED_PERSIST) ? CL_CSP : CL_CSPS;
        snoop_valid = any_others;
        snoop_targets = others;
        snoop_opcode = `MHN_SNP_CLEAN_SHARED;
      end

      `MHN_OP_CLEAN_INVALID, `MHN_OP_MAKE_INVALID: begin
        completion_class = (trk_pe_opcode == `MHN_OP_CLEAN_INVALID) ? CL_CS : CL_MI;
        snoop_valid = any_others;
        snoop_targets = others;
        snoop_opcode = (trk_pe_opcode == `MHN_OP_CLEAN_INVALID) ? `MHN_SNP_CLEAN_INVALID : `MHN_SNP_MAKE_INVALID;
        update_valid = sf_res_hit;
        update_presence = {`MHN_CSLOT_N{1'b0}};
        update_owner_valid = 1'b0;
      end

      `MHN_OP_WRITE_BACK_FULL, `MHN_OP_WRITE_BACK_PTL, `MHN_OP_WRITE_EVICT_FULL,
          `MHN_OP_WRITE_EVICT_OR_EVICT: begin
        write_data_valid = 1'b1;
        write_data_mode = ((trk_pe_opcode == `MHN_OP_WRITE_EVICT_FULL) ||
                   (trk_pe_opcode == `MHN_OP_WRITE_EVICT_OR_EVICT)) ? `MHN_WD_EVICT : `MHN_WD_COPYBACK;
        response_valid = 1'b1;
        response_opcode = `MHN_RSP_COMP_DBID_RESP;
        update_valid = sf_res_hit & (requester_present | owner_is_requester);
        update_presence = presence & ~requester_bit;
        update_owner_valid = owner_valid & ~owner_is_requester;
      end

      `MHN_OP_WRITE_CLEAN_FULL: begin
        write_data_valid = 1'b1;
        write_data_mode  = `MHN_WD_COPYBACK;
        response_valid   = 1'b1;
        response_opcode  = `MHN_RSP_COMP_DBID_RESP;
      end

      `MHN_OP_WRITE_NO_SNP_FULL, `MHN_OP_WRITE_NO_SNP_PTL: begin
        completion_class = CL_WU;
        write_data_valid = 1'b1;
        write_data_mode  = `MHN_WD_ALWAYS;
        response_valid   = 1'b1;
        response_opcode  = `MHN_RSP_DBID_RESP;
      end

      // A WriteUnique*Stash with an offer always has a job, since the
      // tracker adds the stashee to it.
      `MHN_OP_WRITE_UNIQUE_FULL, `MHN_OP_WRITE_UNIQUE_PTL, `MHN_OP_WRITE_UNIQUE_FULL_STASH,
          `MHN_OP_WRITE_UNIQUE_PTL_STASH: begin
        completion_class = trk_pe_stash ? CL_WU_STASH : CL_WU;
        write_data_valid = 1'b1;
        write_data_mode = `MHN_WD_ALWAYS;
        response_valid = 1'b1;
        response_opcode = `MHN_RSP_DBID_RESP;
        snoop_valid = any_others | trk_pe_stash;
        snoop_targets = others;
        snoop_opcode  = ((trk_pe_opcode == `MHN_OP_WRITE_UNIQUE_FULL) ||
                   (trk_pe_opcode == `MHN_OP_WRITE_UNIQUE_FULL_STASH)) ?
            `MHN_SNP_MAKE_INVALID : `MHN_SNP_CLEAN_INVALID;
        update_valid = sf_res_hit;
        update_presence = {`MHN_CSLOT_N{1'b0}};
        update_owner_valid = 1'b0;
      end

      default: begin
        // Atomics snoop every holder, the requester included, and take the
        // line out of the filter. DBIDResp waits for the operand slot.
        completion_class   = CL_ATOMIC;
        write_data_valid   = 1'b1;
        write_data_mode    = `MHN_WD_DISCARD;
        snoop_valid        = |presence;
        snoop_targets      = presence;
        snoop_opcode       = `MHN_SNP_UNIQUE;
        update_valid       = sf_res_hit;
        update_presence    = {`MHN_CSLOT_N{1'b0}};
        update_owner_valid = 1'b0;
      end
    endcase

    // shared and unique read paths
    case (trk_pe_opcode)
      `MHN_OP_READ_CLEAN, `MHN_OP_READ_NOT_SHARED_DIRTY, `MHN_OP_READ_SHARED,
          `MHN_OP_READ_PREFER_UNIQUE, `MHN_OP_READ_UNIQUE, `MHN_OP_MAKE_READ_UNIQUE: begin
        new_line = ~sf_res_hit & requester_caching;
        update_valid    = requester_caching;
        if (unique_path) begin
          completion_class = ((trk_pe_opcode == `MHN_OP_MAKE_READ_UNIQUE) && requester_present) ? CL_MRU_DL : CL_READ_UQ;
          grant = `MHN_ST_UC;
          snoop_valid = any_others;
          snoop_targets = others;
          snoop_forward = owner_sole & owner_trusted & (completion_class == CL_READ_UQ);
          if (trk_pe_opcode == `MHN_OP_READ_PREFER_UNIQUE) begin
            snoop_opcode = snoop_forward ? `MHN_SNP_PREFER_UNIQUE_FWD : `MHN_SNP_PREFER_UNIQUE;
          end else begin
            snoop_opcode = snoop_forward ? `MHN_SNP_UNIQUE_FWD : `MHN_SNP_UNIQUE;
          end
          update_presence = requester_bit;
          update_owner_valid = requester_caching;
          update_owner = trk_pe_slot[`MHN_CSLOT_W-1:0];
        end else begin
          completion_class = CL_READ_SH;
          snoop_valid      = owner_other;
          snoop_targets    = owner_bit;
          snoop_forward    = owner_other & owner_trusted;
          case (trk_pe_opcode)
            `MHN_OP_READ_CLEAN: snoop_opcode = snoop_forward ? `MHN_SNP_CLEAN_FWD : `MHN_SNP_CLEAN;
            `MHN_OP_READ_NOT_SHARED_DIRTY:
            snoop_opcode = snoop_forward ? `MHN_SNP_NOT_SHARED_DIRTY_FWD : `MHN_SNP_NOT_SHARED_DIRTY;
            default: snoop_opcode = snoop_forward ? `MHN_SNP_SHARED_FWD : `MHN_SNP_SHARED;
          endcase
          update_presence = presence | requester_bit;
          if (~any_others & trk_pe_trusted & requester_caching) begin
            grant = `MHN_ST_UC;
            update_owner_valid = 1'b1;
            update_owner = trk_pe_slot[`MHN_CSLOT_W-1:0];
          end else begin
            // an owner equal to R is taken as having dropped its copy clean
            grant = `MHN_ST_SC;
            update_owner_valid = owner_valid & ~owner_is_requester;
          end
        end
      end
      default: begin
      end
    endcase

    // second lookup of a pulled WriteUnique*Stash: the stashee takes the
    // line unique and dirty
    if (trk_pe_pull && ((trk_pe_opcode == `MHN_OP_WRITE_UNIQUE_FULL_STASH) ||
                        (trk_pe_opcode == `MHN_OP_WRITE_UNIQUE_PTL_STASH))) begin
      completion_class   = CL_WU_PULL;
      snoop_valid        = 1'b0;
      write_data_valid   = 1'b0;
      response_valid     = 1'b0;
      grant              = `MHN_ST_UC_PD;
      new_line           = ~sf_res_hit & requester_caching;
      update_valid       = requester_caching;
      update_presence    = requester_bit;
      update_owner_valid = requester_caching;
      update_owner       = trk_pe_slot[`MHN_CSLOT_W-1:0];
    end

    // a quarantined owner is dropped from the record
    if (owner_quarantined) begin
      update_valid = 1'b1;
    end
  end

  // ALLOCATION, RETRY AND REDO
  // A lookup pins its way when it leaves its line in the filter, which is
  // what the tracker records as the entry's way at L4.
  wire need_way = new_line & update_valid & (|update_presence);
  wire need_back_invalidation = need_way & sf_res_victim_valid;
  wire keep_line = update_valid ? (|update_presence) : sf_res_hit;
  // A request with AllowRetry 1 is also retried when its victim finds no
  // entry outside the credited reserve, when it is an atomic and six operand
  // slots are claimed, or when it would queue a DBIDResp or CompDBIDResp
  // behind four held ones.
  wire short_of_entry = need_back_invalidation & ~trk_pe_bi_free;
  wire short_of_pace = write_data_valid & trk_pe_pace_short;
  assign pe_retry = trk_pe_valid & ((trk_pe_retry_ok & keep_line) |
      (trk_pe_plain & (short_of_entry | trk_pe_slot_short | short_of_pace)));
  assign pe_redo = trk_pe_valid & ~pe_retry & need_way &
      (~sf_res_alloc_ok | (need_back_invalidation & ~trk_pe_bi_free));
  wire go = trk_pe_valid & ~pe_redo & ~pe_retry;

  assign pe_bi_valid        = go & need_back_invalidation;
  assign pe_upd_valid       = go & update_valid & (sf_res_hit | (|update_presence));
  assign pe_upd_line_valid  = |update_presence;
  assign pe_upd_presence    = update_presence;
  assign pe_upd_owner_valid = update_owner_valid & (|update_presence);
  assign pe_upd_owner       = update_owner;
  assign pe_snp_valid       = go & snoop_valid;
  assign pe_snp_opcode      = snoop_opcode;
  assign pe_snp_targets     = snoop_targets;
  assign pe_snp_fwd         = snoop_forward;
  assign pe_wd_valid        = go & write_data_valid;
  assign pe_wd_mode         = write_data_mode;
  assign pe_r_owner         = owner_is_requester;
  assign pe_rsp_valid       = go & response_valid;
  assign pe_rsp_opcode      = response_opcode;
  assign pe_rsp_resp        = response_state;

  // PER-ENTRY COMPLETION RECORD
  reg [CL_W-1:0] completion_class_reg[0:`MHN_TRK_N-1];
  reg [CL_W-1:0] completion_class_next[0:`MHN_TRK_N-1];
  reg [`MHN_ST_W-1:0] grant_reg[0:`MHN_TRK_N-1];
  reg [`MHN_ST_W-1:0] grant_next[0:`MHN_TRK_N-1];
  reg [`MHN_TRK_N-1:0] job_reg;  // snoop job owned by this engine
  reg [`MHN_TRK_N-1:0] job_next;

  always @(*) begin : comb_1
    integer i;
    job_next = job_reg;
    if (se_done_valid) begin
      job_next[se_done_trk] = 1'b0;
    end
    for (i = 0; i < `MHN_TRK_N; i = i + 1) begin
      completion_class_next[i] = completion_class_reg[i];
      grant_next[i] = grant_reg[i];
      if (go && (trk_pe_trk == i[`MHN_TRK_W-1:0])) begin
        completion_class_next[i] = completion_class;
        grant_next[i] = grant;
        job_next[i] = snoop_valid;
      end
      if (trk_pe_bi_valid && (trk_pe_bi_trk == i[`MHN_TRK_W-1:0])) begin
        completion_class_next[i] = CL_BI;
        grant_next[i] = `MHN_ST_I;
        job_next[i] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin : seq_2
    integer i2;
    if (!rst_n) begin
      job_reg <= {`MHN_TRK_N{1'b0}};
      for (i2 = 0; i2 < `MHN_TRK_N; i2 = i2 + 1) begin
        completion_class_reg[i2] <= CL_NONE;
        grant_reg[i2] <= `MHN_ST_I;
      end
    end else begin
      job_reg <= job_next;
      for (i2 = 0; i2 < `MHN_TRK_N; i2 = i2 + 1) begin
        completion_class_reg[i2] <= completion_class_next[i2];
        grant_reg[i2] <= grant_next[i2];
      end
    end
  end

  // COMPLETION TABLE
  // Applied at L4 for a request that needs no snoop, and on se_done otherwise.
  localparam integer ACTIONS_W = `MHN_PE_ACTIONS_W;
  wire [ACTIONS_W-1:0] l4_actions;
  wire [ACTIONS_W-1:0] completion_actions;

  mhn_proto_actions u_l4_actions (
      .completion_class(completion_class),
      .grant           (grant),
      .data            (1'b0),
      .dirty           (1'b0),
      .forwarded       (1'b0),
      .lost            (1'b0),
      .partial         (1'b0),
      .pull            (1'b0),
      .actions         (l4_actions)
  );

  mhn_proto_actions u_completion_actions (
      .completion_class(completion_class_reg[se_done_trk]),
      .grant           (grant_reg[se_done_trk]),
      .data            (se_done_data),
      .dirty           (se_done_data & se_done_dirty),
      .forwarded       (se_done_fwded),
      .lost            (se_done_owner_lost),
      .partial         (se_done_dirty & ~se_done_data & ~se_done_owner_lost),
      .pull            (se_done_pull),
      .actions         (completion_actions)
  );

  assign pe_l4_valid = go & ~snoop_valid;
  assign {pe_l4_ds, pe_l4_rd, pe_l4_mw, pe_l4_pz, pe_l4_grant, pe_l4_rsp_valid,
          pe_l4_rsp_opcode, pe_l4_rsp_resp, pe_l4_fu_valid, pe_l4_fu_opcode, pe_l4_fu_cond} = l4_actions;

  assign pe_cmp_valid = se_done_valid & job_reg[se_done_trk];
  assign pe_cmp_trk = se_done_trk;
  assign {pe_cmp_ds, pe_cmp_rd, pe_cmp_mw, pe_cmp_pz, pe_cmp_grant, pe_cmp_rsp_valid,
          pe_cmp_rsp_opcode, pe_cmp_rsp_resp, pe_cmp_fu_valid, pe_cmp_fu_opcode, pe_cmp_fu_cond} =
      completion_actions;

endmodule
