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
    // decision at L4
    output wire                     pe_redo,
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

  // WRITE DATA MODES
  localparam [1:0] WD_COPYBACK = 2'd0;  // written when passed dirty
  localparam [1:0] WD_EVICT = 2'd1;  // written unless the line was dropped
  localparam [1:0] WD_ALWAYS = 2'd2;  // non-copyback write data
  localparam [1:0] WD_DISCARD = 2'd3;  // taken and dropped

  // FOLLOW-UP RESPONSE CONDITIONS
  localparam [1:0] FU_NOW = 2'd0;
  localparam [1:0] FU_POSTED = 2'd1;
  localparam [1:0] FU_B = 2'd2;

  // COMPLETION CLASSES
  localparam CL_W = 5;
  localparam [CL_W-1:0] CL_NONE = 5'd0;
  localparam [CL_W-1:0] CL_READ_SH = 5'd1;
  localparam [CL_W-1:0] CL_READ_UQ = 5'd2;
  localparam [CL_W-1:0] CL_READ_ONCE = 5'd3;
  localparam [CL_W-1:0] CL_READ_OMI = 5'd4;
  localparam [CL_W-1:0] CL_MRU_DL = 5'd5;
  localparam [CL_W-1:0] CL_CU = 5'd6;
  localparam [CL_W-1:0] CL_MU = 5'd7;
  localparam [CL_W-1:0] CL_CS = 5'd8;
  localparam [CL_W-1:0] CL_CSP = 5'd9;
  localparam [CL_W-1:0] CL_CSPS = 5'd10;
  localparam [CL_W-1:0] CL_MI = 5'd11;
  localparam [CL_W-1:0] CL_WU = 5'd12;
  localparam [CL_W-1:0] CL_EVICT = 5'd13;
  localparam [CL_W-1:0] CL_ATOMIC = 5'd14;
  localparam [CL_W-1:0] CL_BI = 5'd15;
  localparam [CL_W-1:0] CL_WU_STASH = 5'd16;  // WriteUnique*Stash with an offer out
  localparam [CL_W-1:0] CL_WU_PULL = 5'd17;  // second lookup of a pulled offer

  // REQUESTER AND FILTER TERMS
  wire r_caching = (trk_pe_slot < `MHN_CSLOT_N);
  wire [`MHN_CSLOT_N-1:0] r_bit = r_caching ? ({{(`MHN_CSLOT_N - 1) {1'b0}}, 1'b1} << trk_pe_slot[`MHN_CSLOT_W-1:0]) : {`MHN_CSLOT_N{1'b0}};
  wire [`MHN_CSLOT_N-1:0] o_bit = sf_res_owner_valid ? ({{(`MHN_CSLOT_N - 1) {1'b0}}, 1'b1} << sf_res_owner) : {`MHN_CSLOT_N{1'b0}};
  wire [`MHN_CSLOT_N-1:0] presence = sf_res_hit ? sf_res_presence : {`MHN_CSLOT_N{1'b0}};
  wire owner_v = sf_res_hit & sf_res_owner_valid;
  wire [`MHN_CSLOT_N-1:0] others = presence & ~r_bit;
  wire r_in_p = |(presence & r_bit);
  wire owner_is_r = owner_v & r_caching & (sf_res_owner == trk_pe_slot[`MHN_CSLOT_W-1:0]);
  wire owner_other = owner_v & ~owner_is_r;
  wire owner_trusted = er_node_trusted[{1'b0, sf_res_owner}];
  wire others_no_o = ~|(others & ~o_bit);
  wire owner_sole = owner_other & others_no_o;
  wire any_others = |others;
  wire owner_quar = sf_res_hit & sf_res_owner_quar;

  // REQUEST TABLE
  reg snp_v;
  reg [`MHN_SNP_OP_W-1:0] snp_op;
  reg [`MHN_CSLOT_N-1:0] snp_tg;
  reg snp_fwd;
  reg new_line;  // request adds R to a line it did not hit
  reg upd_v;
  reg [`MHN_CSLOT_N-1:0] upd_p;
  reg upd_ov;
  reg [`MHN_CSLOT_W-1:0] upd_o;
  reg [`MHN_ST_W-1:0] grant;
  reg [CL_W-1:0] cls;
  reg wd_v;
  reg [1:0] wd_mode;
  reg rsp_v;
  reg [`MHN_RSP_OP_W-1:0] rsp_op;
  reg [`MHN_ST_W-1:0] rsp_resp;
  reg uq_path;

  always @(*) begin
    snp_v    = 1'b0;
    snp_op   = `MHN_SNP_ONCE;
    snp_tg   = {`MHN_CSLOT_N{1'b0}};
    snp_fwd  = 1'b0;
    new_line = 1'b0;
    upd_v    = 1'b0;
    upd_p    = presence;
    upd_ov   = owner_v;
    upd_o    = sf_res_owner;
    grant    = `MHN_ST_I;
    cls      = CL_NONE;
    wd_v     = 1'b0;
    wd_mode  = WD_ALWAYS;
    rsp_v    = 1'b0;
    rsp_op   = `MHN_RSP_COMP;
    rsp_resp = `MHN_ST_I;
    uq_path  = 1'b0;
    case (trk_pe_opcode)
      `MHN_OP_READ_NO_SNP: begin
        cls = CL_READ_ONCE;
      end

      `MHN_OP_READ_ONCE: begin
        cls = CL_READ_ONCE;
        if (owner_other) begin
          snp_v   = 1'b1;
          snp_tg  = o_bit;
          snp_fwd = owner_trusted;
          snp_op  = owner_trusted ? `MHN_SNP_ONCE_FWD : `MHN_SNP_ONCE;
        end
      end

      `MHN_OP_READ_ONCE_CLEAN_INV: begin
        cls    = CL_READ_ONCE;
        snp_v  = any_others;
        snp_tg = others;
        snp_op = `MHN_SNP_CLEAN_INVALID;
        upd_v  = any_others;
        upd_p  = presence & r_bit;
        upd_ov = owner_is_r;
      end

      `MHN_OP_READ_ONCE_MAKE_INV: begin
        // the snoop engine turns the owner's snoop into SnpUnique
        cls    = CL_READ_OMI;
        snp_v  = any_others;
        snp_tg = others;
        snp_op = `MHN_SNP_MAKE_INVALID;
        upd_v  = any_others;
        upd_p  = presence & r_bit;
        upd_ov = owner_is_r;
      end

      `MHN_OP_READ_CLEAN, `MHN_OP_READ_NOT_SHARED_DIRTY, `MHN_OP_READ_SHARED: begin
        uq_path = 1'b0;
      end

      `MHN_OP_READ_PREFER_UNIQUE: begin
        uq_path = others_no_o;
      end

      `MHN_OP_READ_UNIQUE: begin
        uq_path = 1'b1;
      end

      `MHN_OP_MAKE_READ_UNIQUE: begin
        uq_path = 1'b1;
      end

      `MHN_OP_CLEAN_UNIQUE, `MHN_OP_MAKE_UNIQUE: begin
        cls = (trk_pe_opcode == `MHN_OP_CLEAN_UNIQUE) ? CL_CU : CL_MU;
        snp_v = any_others;
        snp_tg = others;
        snp_op = (trk_pe_opcode == `MHN_OP_CLEAN_UNIQUE) ? `MHN_SNP_CLEAN_INVALID : `MHN_SNP_MAKE_INVALID;
        upd_v = r_caching;
        upd_p = r_bit;
        upd_ov = r_caching;
        upd_o = trk_pe_slot[`MHN_CSLOT_W-1:0];
        new_line = ~sf_res_hit & r_caching;
      end

      `MHN_OP_EVICT: begin
        cls    = CL_EVICT;
        upd_v  = sf_res_hit & (r_in_p | owner_is_r);
        upd_p  = presence & ~r_bit;
        upd_ov = owner_v & ~owner_is_r;
      end

      `MHN_OP_CLEAN_SHARED, `MHN_OP_CLEAN_SHARED_PERSIST, `MHN_OP_CLEAN_SHARED_PERSIST_SEP: begin
        cls = (trk_pe_opcode == `MHN_OP_CLEAN_SHARED) ? CL_CS :
            (trk_pe_opcode == `MHN_OP_CLEAN_SHARED_PERSIST) ? CL_CSP : CL_CSPS;
        snp_v = any_others;
        snp_tg = others;
        snp_op = `MHN_SNP_CLEAN_SHARED;
      end

      `MHN_OP_CLEAN_INVALID, `MHN_OP_MAKE_INVALID: begin
        cls = (trk_pe_opcode == `MHN_OP_CLEAN_INVALID) ? CL_CS : CL_MI;
        snp_v = any_others;
        snp_tg = others;
        snp_op = (trk_pe_opcode == `MHN_OP_CLEAN_INVALID) ? `MHN_SNP_CLEAN_INVALID : `MHN_SNP_MAKE_INVALID;
        upd_v = sf_res_hit;
        upd_p = {`MHN_CSLOT_N{1'b0}};
        upd_ov = 1'b0;
      end

      `MHN_OP_WRITE_BACK_FULL, `MHN_OP_WRITE_BACK_PTL, `MHN_OP_WRITE_EVICT_FULL,
          `MHN_OP_WRITE_EVICT_OR_EVICT: begin
        wd_v = 1'b1;
        wd_mode = ((trk_pe_opcode == `MHN_OP_WRITE_EVICT_FULL) ||
                   (trk_pe_opcode == `MHN_OP_WRITE_EVICT_OR_EVICT)) ? WD_EVICT : WD_COPYBACK;
        rsp_v = 1'b1;
        rsp_op = `MHN_RSP_COMP_DBID_RESP;
        upd_v = sf_res_hit & (r_in_p | owner_is_r);
        upd_p = presence & ~r_bit;
        upd_ov = owner_v & ~owner_is_r;
      end

      `MHN_OP_WRITE_CLEAN_FULL: begin
        wd_v    = 1'b1;
        wd_mode = WD_COPYBACK;
        rsp_v   = 1'b1;
        rsp_op  = `MHN_RSP_COMP_DBID_RESP;
      end

      `MHN_OP_WRITE_NO_SNP_FULL, `MHN_OP_WRITE_NO_SNP_PTL: begin
        cls     = CL_WU;
        wd_v    = 1'b1;
        wd_mode = WD_ALWAYS;
        rsp_v   = 1'b1;
        rsp_op  = `MHN_RSP_DBID_RESP;
      end

      // A WriteUnique*Stash with an offer always has a job, since the
      // tracker adds the stashee to it.
      `MHN_OP_WRITE_UNIQUE_FULL, `MHN_OP_WRITE_UNIQUE_PTL, `MHN_OP_WRITE_UNIQUE_FULL_STASH,
          `MHN_OP_WRITE_UNIQUE_PTL_STASH: begin
        cls = trk_pe_stash ? CL_WU_STASH : CL_WU;
        wd_v = 1'b1;
        wd_mode = WD_ALWAYS;
        rsp_v = 1'b1;
        rsp_op = `MHN_RSP_DBID_RESP;
        snp_v = any_others | trk_pe_stash;
        snp_tg = others;
        snp_op  = ((trk_pe_opcode == `MHN_OP_WRITE_UNIQUE_FULL) ||
                   (trk_pe_opcode == `MHN_OP_WRITE_UNIQUE_FULL_STASH)) ?
            `MHN_SNP_MAKE_INVALID : `MHN_SNP_CLEAN_INVALID;
        upd_v = sf_res_hit;
        upd_p = {`MHN_CSLOT_N{1'b0}};
        upd_ov = 1'b0;
      end

      default: begin
        // Atomics snoop every holder, the requester included, and take the
        // line out of the filter. DBIDResp waits for the operand slot.
        cls     = CL_ATOMIC;
        wd_v    = 1'b1;
        wd_mode = WD_DISCARD;
        snp_v   = |presence;
        snp_tg  = presence;
        snp_op  = `MHN_SNP_UNIQUE;
        upd_v   = sf_res_hit;
        upd_p   = {`MHN_CSLOT_N{1'b0}};
        upd_ov  = 1'b0;
      end
    endcase

    // shared and unique read paths
    case (trk_pe_opcode)
      `MHN_OP_READ_CLEAN, `MHN_OP_READ_NOT_SHARED_DIRTY, `MHN_OP_READ_SHARED,
          `MHN_OP_READ_PREFER_UNIQUE, `MHN_OP_READ_UNIQUE, `MHN_OP_MAKE_READ_UNIQUE: begin
        new_line = ~sf_res_hit & r_caching;
        upd_v    = r_caching;
        if (uq_path) begin
          cls = ((trk_pe_opcode == `MHN_OP_MAKE_READ_UNIQUE) && r_in_p) ? CL_MRU_DL : CL_READ_UQ;
          grant = `MHN_ST_UC;
          snp_v = any_others;
          snp_tg = others;
          snp_fwd = owner_sole & owner_trusted & (cls == CL_READ_UQ);
          if (trk_pe_opcode == `MHN_OP_READ_PREFER_UNIQUE) begin
            snp_op = snp_fwd ? `MHN_SNP_PREFER_UNIQUE_FWD : `MHN_SNP_PREFER_UNIQUE;
          end else begin
            snp_op = snp_fwd ? `MHN_SNP_UNIQUE_FWD : `MHN_SNP_UNIQUE;
          end
          upd_p  = r_bit;
          upd_ov = r_caching;
          upd_o  = trk_pe_slot[`MHN_CSLOT_W-1:0];
        end else begin
          cls     = CL_READ_SH;
          snp_v   = owner_other;
          snp_tg  = o_bit;
          snp_fwd = owner_other & owner_trusted;
          case (trk_pe_opcode)
            `MHN_OP_READ_CLEAN: snp_op = snp_fwd ? `MHN_SNP_CLEAN_FWD : `MHN_SNP_CLEAN;
            `MHN_OP_READ_NOT_SHARED_DIRTY:
            snp_op = snp_fwd ? `MHN_SNP_NOT_SHARED_DIRTY_FWD : `MHN_SNP_NOT_SHARED_DIRTY;
            default: snp_op = snp_fwd ? `MHN_SNP_SHARED_FWD : `MHN_SNP_SHARED;
          endcase
          upd_p = presence | r_bit;
          if (~any_others & trk_pe_trusted & r_caching) begin
            grant  = `MHN_ST_UC;
            upd_ov = 1'b1;
            upd_o  = trk_pe_slot[`MHN_CSLOT_W-1:0];
          end else begin
            // an owner equal to R is taken as having dropped its copy clean
            grant  = `MHN_ST_SC;
            upd_ov = owner_v & ~owner_is_r;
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
      cls      = CL_WU_PULL;
      snp_v    = 1'b0;
      wd_v     = 1'b0;
      rsp_v    = 1'b0;
      grant    = `MHN_ST_UC_PD;
      new_line = ~sf_res_hit & r_caching;
      upd_v    = r_caching;
      upd_p    = r_bit;
      upd_ov   = r_caching;
      upd_o    = trk_pe_slot[`MHN_CSLOT_W-1:0];
    end

    // a quarantined owner is dropped from the record
    if (owner_quar) begin
      upd_v = 1'b1;
    end
  end

  // ALLOCATION AND REDO
  wire need_way = new_line & upd_v & (|upd_p);
  wire need_bi = need_way & sf_res_victim_valid;
  assign pe_redo = trk_pe_valid & need_way & (~sf_res_alloc_ok | (need_bi & ~trk_pe_bi_free));
  wire go = trk_pe_valid & ~pe_redo;

  assign pe_bi_valid        = go & need_bi;
  assign pe_upd_valid       = go & upd_v & (sf_res_hit | (|upd_p));
  assign pe_upd_line_valid  = |upd_p;
  assign pe_upd_presence    = upd_p;
  assign pe_upd_owner_valid = upd_ov & (|upd_p);
  assign pe_upd_owner       = upd_o;
  assign pe_snp_valid       = go & snp_v;
  assign pe_snp_opcode      = snp_op;
  assign pe_snp_targets     = snp_tg;
  assign pe_snp_fwd         = snp_fwd;
  assign pe_wd_valid        = go & wd_v;
  assign pe_wd_mode         = wd_mode;
  assign pe_r_owner         = owner_is_r;
  assign pe_rsp_valid       = go & rsp_v;
  assign pe_rsp_opcode      = rsp_op;
  assign pe_rsp_resp        = rsp_resp;

  // PER-ENTRY COMPLETION RECORD
  reg [CL_W-1:0] cls_reg[0:`MHN_TRK_N-1];
  reg [CL_W-1:0] cls_next[0:`MHN_TRK_N-1];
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
      cls_next[i]   = cls_reg[i];
      grant_next[i] = grant_reg[i];
      if (go && (trk_pe_trk == i[`MHN_TRK_W-1:0])) begin
        cls_next[i]   = cls;
        grant_next[i] = grant;
        job_next[i]   = snp_v;
      end
      if (trk_pe_bi_valid && (trk_pe_bi_trk == i[`MHN_TRK_W-1:0])) begin
        cls_next[i]   = CL_BI;
        grant_next[i] = `MHN_ST_I;
        job_next[i]   = 1'b1;
      end
    end
  end

  always @(posedge clk) begin : seq_2
    integer i2;
    if (!rst_n) begin
      job_reg <= {`MHN_TRK_N{1'b0}};
      for (i2 = 0; i2 < `MHN_TRK_N; i2 = i2 + 1) begin
        cls_reg[i2]   <= CL_NONE;
        grant_reg[i2] <= `MHN_ST_I;
      end
    end else begin
      job_reg <= job_next;
      for (i2 = 0; i2 < `MHN_TRK_N; i2 = i2 + 1) begin
        cls_reg[i2]   <= cls_next[i2];
        grant_reg[i2] <= grant_next[i2];
      end
    end
  end

  // COMPLETION TABLE
  // Applied at L4 for a request that needs no snoop, and on se_done otherwise.
  localparam ACT_W = 24;

  function [ACT_W-1:0] act;
    input [CL_W-1:0] f_cls;
    input [`MHN_ST_W-1:0] f_grant;
    input f_data;
    input f_dirty;
    input f_fwded;
    input f_lost;
    input f_ptl;
    input f_pull;
    reg f_ds;
    reg f_rd;
    reg f_mw;
    reg f_pz;
    reg [`MHN_ST_W-1:0] f_gr;
    reg f_rsp_v;
    reg [`MHN_RSP_OP_W-1:0] f_rsp_op;
    reg [`MHN_ST_W-1:0] f_rsp_resp;
    reg f_fu_v;
    reg [`MHN_RSP_OP_W-1:0] f_fu_op;
    reg [1:0] f_fu_cond;
    begin
      f_ds       = 1'b0;
      f_rd       = 1'b0;
      f_mw       = 1'b0;
      f_pz       = f_lost;
      f_gr       = f_grant;
      f_rsp_v    = 1'b0;
      f_rsp_op   = `MHN_RSP_COMP;
      f_rsp_resp = `MHN_ST_I;
      f_fu_v     = 1'b0;
      f_fu_op    = `MHN_RSP_COMP;
      f_fu_cond  = FU_NOW;
      case (f_cls)
        CL_READ_SH, CL_READ_ONCE, CL_READ_OMI, CL_READ_UQ: begin
          if (f_fwded) begin
            // the owner sent clean data to the requester and its dirty copy home
            f_mw = f_dirty & (f_cls != CL_READ_UQ) & (f_cls != CL_READ_OMI);
          end else if (f_data & ~f_lost) begin
            f_ds = 1'b1;
            if (f_cls == CL_READ_UQ) begin
              f_gr = f_dirty ? `MHN_ST_UC_PD : `MHN_ST_UC;
            end else begin
              f_mw = f_dirty & (f_cls != CL_READ_OMI);
            end
          end else begin
            // partial dirty data is merged under memory data in the line and
            // posted now with its own byte strobes, so memory gets it first
            f_rd = 1'b1;
            if (f_cls == CL_READ_UQ) begin
              f_gr = f_ptl ? `MHN_ST_UC_PD : f_grant;
            end else begin
              f_mw = f_ptl & (f_cls != CL_READ_OMI);
            end
          end
        end
        CL_MRU_DL: begin
          f_rsp_v    = 1'b1;
          f_rsp_resp = f_dirty ? `MHN_ST_UC_PD : `MHN_ST_UC;
        end
        CL_CU: begin
          f_mw       = f_dirty | f_ptl;
          f_rsp_v    = 1'b1;
          f_rsp_resp = `MHN_ST_UC;
        end
        CL_MU: begin
          f_pz       = 1'b0;
          f_rsp_v    = 1'b1;
          f_rsp_resp = `MHN_ST_UC;
        end
        CL_CS: begin
          f_mw      = f_dirty | f_ptl;
          f_fu_v    = 1'b1;
          f_fu_cond = FU_POSTED;
        end
        CL_CSP: begin
          f_mw      = f_dirty | f_ptl;
          f_fu_v    = 1'b1;
          f_fu_cond = FU_B;
        end
        CL_CSPS: begin
          f_mw      = f_dirty | f_ptl;
          f_rsp_v   = 1'b1;
          f_fu_v    = 1'b1;
          f_fu_op   = `MHN_RSP_PERSIST;
          f_fu_cond = FU_B;
        end
        CL_MI: begin
          f_pz    = 1'b0;
          f_rsp_v = 1'b1;
        end
        CL_EVICT: begin
          f_rsp_v = 1'b1;
        end
        CL_WU: begin
          f_fu_v    = 1'b1;
          f_fu_cond = FU_POSTED;
        end
        CL_WU_STASH: begin
          // a pulled offer sends Comp with the stashee's data instead
          f_fu_v    = ~f_pull;
          f_fu_cond = FU_POSTED;
        end
        CL_WU_PULL: begin
          // the tracker sends the line itself when it is already whole
          f_rd = 1'b1;
        end
        CL_ATOMIC: begin
          f_rd = ~f_data | f_lost;
        end
        CL_BI: begin
          f_mw = f_dirty | f_ptl;
        end
        default: begin
        end
      endcase
      act = {
        f_ds, f_rd, f_mw, f_pz, f_gr, f_rsp_v, f_rsp_op, f_rsp_resp, f_fu_v, f_fu_op, f_fu_cond
      };
    end
  endfunction

  wire [ACT_W-1:0] l4_act = act(cls, grant, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0);
  wire [ACT_W-1:0] cmp_act = act(
      cls_reg[se_done_trk],
      grant_reg[se_done_trk],
      se_done_data,
      se_done_data & se_done_dirty,
      se_done_fwded,
      se_done_owner_lost,
      se_done_dirty & ~se_done_data & ~se_done_owner_lost,
      se_done_pull
  );

  assign pe_l4_valid = go & ~snp_v;
  assign {pe_l4_ds, pe_l4_rd, pe_l4_mw, pe_l4_pz, pe_l4_grant, pe_l4_rsp_valid,
          pe_l4_rsp_opcode, pe_l4_rsp_resp, pe_l4_fu_valid, pe_l4_fu_opcode, pe_l4_fu_cond} = l4_act;

  assign pe_cmp_valid = se_done_valid & job_reg[se_done_trk];
  assign pe_cmp_trk = se_done_trk;
  assign {pe_cmp_ds, pe_cmp_rd, pe_cmp_mw, pe_cmp_pz, pe_cmp_grant, pe_cmp_rsp_valid,
          pe_cmp_rsp_opcode, pe_cmp_rsp_resp, pe_cmp_fu_valid, pe_cmp_fu_opcode, pe_cmp_fu_cond} =
      cmp_act;

endmodule
