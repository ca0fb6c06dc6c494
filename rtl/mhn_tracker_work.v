// Tracker per-entry waits, queued actions, responses, atomics state and timers.

`include "mhn_defs.vh"

module mhn_tracker_work (
    input  wire                                clk,
    input  wire                                rst_n,
    // entry allocation
    input  wire                                req_accept,
    input  wire [              `MHN_TRK_W-1:0] al_idx,
    input  wire                                bi_go,
    input  wire                                pz_alloc,
    input  wire [              `MHN_TRK_W-1:0] bi_idx,
    input  wire [            `MHN_CSLOT_N-1:0] sf_res_victim_presence,
    input  wire                                sf_res_victim_owner_valid,
    input  wire [            `MHN_CSLOT_W-1:0] sf_res_victim_owner,
    // L4 decision
    input  wire                                l4,
    input  wire                                l4_go,
    input  wire [              `MHN_TRK_W-1:0] lk4_trk,
    input  wire                                l4_rq,
    input  wire                                l4_redo,
    input  wire                                l4_pe,
    input  wire                                l4_oq,
    input  wire                                l4_snp,
    input  wire                                l4_mr,
    input  wire                                r4_expack,
    input  wire                                st_path,
    input  wire                                sf_res_hit,
    input  wire                                sf_res_owner_valid,
    input  wire [            `MHN_CSLOT_W-1:0] sf_res_owner,
    input  wire                                sf_res_owner_quar,
    input  wire                                pe_wd_valid,
    input  wire [                         1:0] pe_wd_mode,
    input  wire                                pe_r_owner,
    input  wire                                pe_rsp_valid,
    input  wire [           `MHN_RSP_OP_W-1:0] pe_rsp_opcode,
    input  wire [               `MHN_ST_W-1:0] pe_rsp_resp,
    input  wire                                st_rsp_valid,
    input  wire                                st_fu_valid,
    input  wire                                pe_l4_valid,
    input  wire                                pe_l4_ds,
    input  wire                                pe_l4_rd,
    input  wire                                pe_l4_mw,
    input  wire                                pe_l4_pz,
    input  wire [               `MHN_ST_W-1:0] pe_l4_grant,
    input  wire                                pe_l4_rsp_valid,
    input  wire [           `MHN_RSP_OP_W-1:0] pe_l4_rsp_opcode,
    input  wire [               `MHN_ST_W-1:0] pe_l4_rsp_resp,
    input  wire                                pe_l4_fu_valid,
    input  wire [           `MHN_RSP_OP_W-1:0] pe_l4_fu_opcode,
    input  wire [                         1:0] pe_l4_fu_cond,
    // completion after snoops
    input  wire                                pe_cmp_valid,
    input  wire [              `MHN_TRK_W-1:0] pe_cmp_trk,
    input  wire                                pe_cmp_ds,
    input  wire                                pe_cmp_rd,
    input  wire                                pe_cmp_mw,
    input  wire                                pe_cmp_pz,
    input  wire [               `MHN_ST_W-1:0] pe_cmp_grant,
    input  wire                                pe_cmp_rsp_valid,
    input  wire [           `MHN_RSP_OP_W-1:0] pe_cmp_rsp_opcode,
    input  wire [               `MHN_ST_W-1:0] pe_cmp_rsp_resp,
    input  wire                                pe_cmp_fu_valid,
    input  wire [           `MHN_RSP_OP_W-1:0] pe_cmp_fu_opcode,
    input  wire [                         1:0] pe_cmp_fu_cond,
    input  wire                                se_done_valid,
    input  wire [              `MHN_TRK_W-1:0] se_done_trk,
    input  wire                                se_done_data,
    input  wire                                se_done_dirty,
    input  wire                                se_done_owner_lost,
    input  wire                                se_done_pull,
    input  wire                                pe_stash,
    input  wire                                wp_go,
    input  wire [              `MHN_TRK_N-1:0] wp_grant,
    input  wire                                st_cmp_valid,
    input  wire [              `MHN_TRK_W-1:0] st_cmp_trk,
    input  wire                                st_cmp_fu_valid,
    input  wire [                         1:0] st_cmp_fu_cond,
    // scheduler events
    input  wire                                bs_fire,
    input  wire [              `MHN_TRK_N-1:0] bs_grant,
    input  wire                                ap_fire,
    input  wire [              `MHN_TRK_N-1:0] ap_grant,
    input  wire                                ca_take,
    input  wire [              `MHN_TRK_W-1:0] ca_idx,
    input  wire                                wdi_take,
    input  wire [              `MHN_TRK_W-1:0] wdi_idx,
    input  wire [                         1:0] wdi_bit,
    input  wire                                wdi_last,
    input  wire                                wdi_write,
    input  wire                                wdi_claim,
    input  wire                                wdi_opz,
    input  wire                                aq_fire,
    input  wire [              `MHN_TRK_N-1:0] aq_grant,
    input  wire [              `MHN_TRK_N-1:0] at_cd_go,
    input  wire                                ax_valid,
    input  wire [              `MHN_TRK_N-1:0] ax_grant,
    input  wire                                at_done_valid,
    input  wire [              `MHN_TRK_W-1:0] at_done_trk,
    input  wire                                at_done_poison,
    input  wire [              `MHN_TRK_N-1:0] wq_end,
    input  wire                                mi_mr_done_valid,
    input  wire [              `MHN_TRK_W-1:0] mi_mr_done_trk,
    input  wire [                         1:0] mi_mr_done_err,
    input  wire [                         1:0] mi_mr_done_sent,
    input  wire                                chk_fire,
    input  wire [              `MHN_TRK_N-1:0] chk_grant,
    input  wire                                chk_is_rd,
    input  wire                                chk_clear,
    input  wire                                chk_fwd,
    input  wire [              `MHN_TRK_W-1:0] chk_src,
    input  wire [              `MHN_TRK_N-1:0] post_match,
    input  wire                                wdi_full,
    input  wire                                ds_valid,
    input  wire [              `MHN_TRK_N-1:0] ds_grant,
    input  wire                                db_ds_done_valid,
    input  wire [              `MHN_TRK_W-1:0] db_ds_done_trk,
    input  wire                                mw_valid,
    input  wire [              `MHN_TRK_N-1:0] mw_grant,
    input  wire                                mi_mw_done_valid,
    input  wire [              `MHN_TRK_W-1:0] mi_mw_done_trk,
    input  wire                                rs_take,
    input  wire [              `MHN_TRK_N-1:0] rs_grant,
    input  wire [              `MHN_TRK_N-1:0] fu_ready,
    input  wire [              `MHN_TRK_N-1:0] tmr_run,
    input  wire [              `MHN_TRK_N-1:0] tmr_exp,
    input  wire [              `MHN_TRK_N-1:0] tmr_wd,
    input  wire [              `MHN_TRK_N-1:0] tmr_pull,
    input  wire                                fl_fire,
    input  wire [              `MHN_TRK_N-1:0] fl_grant,
    // record
    input  wire [              `MHN_TRK_N-1:0] isat_reg,
    input  wire [`MHN_TRK_N*`MHN_REQ_OP_W-1:0] op_flat,
    // state
    output reg  [              `MHN_TRK_N-1:0] ack_reg,
    output reg  [              `MHN_TRK_N-1:0] ackgot_reg,
    output reg  [              `MHN_TRK_N-1:0] snp_reg,
    output reg  [              `MHN_TRK_N-1:0] bisnp_reg,
    output reg  [              `MHN_TRK_N-1:0] allocp_reg,
    output reg  [              `MHN_TRK_N-1:0] wd_reg,
    output wire [            `MHN_TRK_N*2-1:0] wbeat_flat,
    output wire [            `MHN_TRK_N*2-1:0] wmode_flat,
    output reg  [              `MHN_TRK_N-1:0] rowner_reg,
    output reg  [              `MHN_TRK_N-1:0] wpend_reg,
    output reg  [              `MHN_TRK_N-1:0] rdq_reg,
    output reg  [              `MHN_TRK_N-1:0] pzq_reg,
    output reg  [              `MHN_TRK_N-1:0] mro_reg,
    output reg  [              `MHN_TRK_N-1:0] mrpz_reg,
    output reg  [              `MHN_TRK_N-1:0] dsp_reg,
    output wire [            `MHN_TRK_N*2-1:0] dsbeats_flat,
    output reg  [              `MHN_TRK_N-1:0] dso_reg,
    output reg  [              `MHN_TRK_N-1:0] mwp_reg,
    output reg  [              `MHN_TRK_N-1:0] mwpz_reg,
    output reg  [              `MHN_TRK_N-1:0] mwo_reg,
    output wire [    `MHN_TRK_N*`MHN_ST_W-1:0] grant_flat,
    output wire [            `MHN_TRK_N*2-1:0] err_flat,
    output reg  [              `MHN_TRK_N-1:0] rsp_reg,
    output wire [`MHN_TRK_N*`MHN_RSP_OP_W-1:0] rspop_flat,
    output wire [    `MHN_TRK_N*`MHN_ST_W-1:0] rspres_flat,
    output reg  [              `MHN_TRK_N-1:0] fu_reg,
    output wire [            `MHN_TRK_N*2-1:0] fucond_flat,
    output reg  [              `MHN_TRK_N-1:0] bclr_reg,
    output wire [    `MHN_TRK_N*`MHN_TO_W-1:0] tmr_flat,
    output reg  [              `MHN_TRK_N-1:0] fltp_reg,
    output wire [    `MHN_TRK_N*`MHN_FC_W-1:0] fltcls_flat,
    output reg  [              `MHN_TRK_N-1:0] fltol_reg,
    output wire [ `MHN_TRK_N*`MHN_CSLOT_W-1:0] own_flat,
    output reg  [              `MHN_TRK_N-1:0] atq_reg,
    output reg  [              `MHN_TRK_N-1:0] atcd_reg,
    output reg  [              `MHN_TRK_N-1:0] atx_reg,
    output reg  [              `MHN_TRK_N-1:0] atw_reg,
    output reg  [              `MHN_TRK_N-1:0] ld_reg,
    // forwarding from posted lines
    output reg  [              `MHN_TRK_N-1:0] newest_reg,
    output wire [              `MHN_TRK_N-1:0] whole,
    output reg  [              `MHN_TRK_N-1:0] nofwd_reg,
    output reg  [              `MHN_TRK_N-1:0] wpl_reg,
    output reg  [              `MHN_TRK_N-1:0] wup_reg,
    output reg  [              `MHN_TRK_N-1:0] keep_reg,
    output reg  [              `MHN_TRK_N-1:0] dslv_reg,
    output wire [   `MHN_TRK_N*`MHN_TRK_W-1:0] dsl_flat
);

  localparam integer N = `MHN_TRK_N;
  localparam integer TW = `MHN_TRK_W;

  // WRITE DATA MODES AND FOLLOW-UP CONDITIONS (shared with the protocol engine)
  localparam [1:0] WD_COPYBACK = 2'd0;
  localparam [1:0] WD_ALWAYS = 2'd2;
  localparam [1:0] FU_NOW = 2'd0;
  localparam [1:0] FU_POSTED = 2'd1;

  // The stronger of two RespErr values: NDERR over DERR over OK.
  function [1:0] err_max;
    input [1:0] a;
    input [1:0] b;
    begin
      err_max = (a > b) ? a : b;
    end
  endfunction

  // STATE
  reg [N-1:0] ack_next;  // CompAck expected
  reg [N-1:0] ackgot_next;
  reg [N-1:0] snp_next;  // snoop job outstanding
  reg [N-1:0] bisnp_next;  // back-invalidation job not yet issued
  reg [N-1:0] allocp_next;  // buffer line clear not yet issued
  reg [N-1:0] wd_next;  // write data expected
  reg [1:0] wbeat_reg[0:N-1];
  reg [1:0] wbeat_next[0:N-1];
  reg [1:0] wmode_reg[0:N-1];
  reg [1:0] wmode_next[0:N-1];
  reg [N-1:0] rowner_next;
  reg [N-1:0] wpend_next;  // write waits for the snoop outcome
  reg [N-1:0] wskip_reg;  // pending write has no bytes from R
  reg [N-1:0] wskip_next;
  reg [N-1:0] wsd_reg;  // dirty snoop data is in the line
  reg [N-1:0] wsd_next;
  reg [N-1:0] rdq_next;  // memory read for the data target queued
  reg [N-1:0] pzq_next;  // poison rewrite queued (read, then write all poisoned)
  reg [N-1:0] mro_next;  // memory read outstanding
  reg [N-1:0] mrpz_next;  // outstanding read belongs to the poison rewrite
  reg [N-1:0] dsp_next;  // data send queued
  reg [1:0] dsbeats_reg[0:N-1];
  reg [1:0] dsbeats_next[0:N-1];
  reg [N-1:0] dso_next;  // data send outstanding
  reg [N-1:0] mwp_next;  // memory write queued
  reg [N-1:0] mwpz_next;
  reg [N-1:0] mwo_next;  // memory write outstanding until B
  reg [`MHN_ST_W-1:0] grant_reg[0:N-1];
  reg [`MHN_ST_W-1:0] grant_next[0:N-1];
  reg [1:0] err_reg[0:N-1];
  reg [1:0] err_next[0:N-1];
  reg [N-1:0] rsp_next;  // response queued
  reg [`MHN_RSP_OP_W-1:0] rspop_reg[0:N-1];
  reg [`MHN_RSP_OP_W-1:0] rspop_next[0:N-1];
  reg [`MHN_ST_W-1:0] rspres_reg[0:N-1];
  reg [`MHN_ST_W-1:0] rspres_next[0:N-1];
  reg [N-1:0] fu_next;  // follow-up response waiting for its condition
  reg [`MHN_RSP_OP_W-1:0] fuop_reg[0:N-1];
  reg [`MHN_RSP_OP_W-1:0] fuop_next[0:N-1];
  reg [1:0] fucond_reg[0:N-1];
  reg [1:0] fucond_next[0:N-1];
  reg [N-1:0] bclr_next;  // no posted write to the line is left
  reg [`MHN_TO_W-1:0] tmr_reg[0:N-1];
  reg [`MHN_TO_W-1:0] tmr_next[0:N-1];
  reg [N-1:0] fltp_next;
  reg [`MHN_FC_W-1:0] fltcls_reg[0:N-1];
  reg [`MHN_FC_W-1:0] fltcls_next[0:N-1];
  reg [N-1:0] fltol_next;  // OWNER_LOST record pending
  reg [N-1:0] ownv_reg;
  reg [N-1:0] ownv_next;
  reg [`MHN_CSLOT_W-1:0] own_reg[0:N-1];  // owner recorded at L4
  reg [`MHN_CSLOT_W-1:0] own_next[0:N-1];
  reg [N-1:0] atq_next;  // operand slot wanted
  reg [N-1:0] atcd_next;  // CompData of the old line not yet queued
  reg [N-1:0] atx_next;  // execution not yet started
  reg [N-1:0] atw_next;  // execution running
  reg [N-1:0] ld_next;  // old line whole in the buffer
  reg [N-1:0] atdirty_reg;  // old line came with dirty snoop data
  reg [N-1:0] atdirty_next;
  reg [N-1:0] newest_next;  // newest posted line of its address
  reg [N-1:0] swhole_reg;  // a whole line of snoop data is in the line
  reg [N-1:0] swhole_next;
  reg [1:0] wfull_reg[0:N-1];  // R beats written with every byte enabled
  reg [1:0] wfull_next[0:N-1];
  reg [N-1:0] nofwd_next;  // partial snoop data in the line, so memory must merge
  reg [N-1:0] keep_next;  // a send from this posted line is in progress
  reg [N-1:0] wus_reg;  // WriteUnique*Stash offer outstanding
  reg [N-1:0] wus_next;
  reg [N-1:0] wpl_next;  // pulled, second lookup not yet launched
  reg [N-1:0] wup_next;  // pulled: the line goes to the stashee, never to memory
  reg [N-1:0] dslv_next;  // queued or running send reads another entry's line
  reg [TW-1:0] dsl_reg[0:N-1];
  reg [TW-1:0] dsl_next[0:N-1];

  // FLAT OUTPUTS
  genvar g;
  generate
    for (g = 0; g < N; g = g + 1) begin : g_flat
      assign wbeat_flat[g*2+:2] = wbeat_reg[g];
      assign wmode_flat[g*2+:2] = wmode_reg[g];
      assign dsbeats_flat[g*2+:2] = dsbeats_reg[g];
      assign grant_flat[g*`MHN_ST_W+:`MHN_ST_W] = grant_reg[g];
      assign err_flat[g*2+:2] = err_reg[g];
      assign rspop_flat[g*`MHN_RSP_OP_W+:`MHN_RSP_OP_W] = rspop_reg[g];
      assign rspres_flat[g*`MHN_ST_W+:`MHN_ST_W] = rspres_reg[g];
      assign fucond_flat[g*2+:2] = fucond_reg[g];
      assign tmr_flat[g*`MHN_TO_W+:`MHN_TO_W] = tmr_reg[g];
      assign fltcls_flat[g*`MHN_FC_W+:`MHN_FC_W] = fltcls_reg[g];
      assign own_flat[g*`MHN_CSLOT_W+:`MHN_CSLOT_W] = own_reg[g];
      assign dsl_flat[g*TW+:TW] = dsl_reg[g];
      assign whole[g] = swhole_reg[g] | (wfull_reg[g] == 2'b11);
    end
  endgenerate

  // ACTIONS FROM THE REQUEST TABLE (NO SNOOP) OR THE COMPLETION TABLE
  wire a_l4 = l4_go & pe_l4_valid;
  reg a_here;
  reg a_sel;
  reg a_ds;
  reg a_rd;
  reg a_mw;
  reg a_pz;
  reg [`MHN_ST_W-1:0] a_grant;
  reg a_rsp_v;
  reg [`MHN_RSP_OP_W-1:0] a_rsp_op;
  reg [`MHN_ST_W-1:0] a_rsp_resp;
  reg a_fu_v;
  reg [`MHN_RSP_OP_W-1:0] a_fu_op;
  reg [1:0] a_fu_cond;

  // WRITES ENDING WITHOUT R'S DATA
  // A cancelled, timed-out or abandoned non-copy-back write still waits for
  // its snoops, and then posts the line when an owner passed dirty data.
  reg [N-1:0] wd_keep;
  always @(*) begin : comb_0
    integer k;
    for (k = 0; k < N; k = k + 1) begin
      wd_keep[k] = (wmode_reg[k] == WD_ALWAYS) & ~isat_reg[k];
    end
  end

  // NEXT STATE
  always @(*) begin : comb_1
    integer i;
    ack_next     = ack_reg;
    ackgot_next  = ackgot_reg;
    snp_next     = snp_reg;
    bisnp_next   = bisnp_reg;
    allocp_next  = allocp_reg;
    wd_next      = wd_reg;
    rowner_next  = rowner_reg;
    wpend_next   = wpend_reg;
    wskip_next   = wskip_reg;
    wsd_next     = wsd_reg;
    rdq_next     = rdq_reg;
    pzq_next     = pzq_reg;
    mro_next     = mro_reg;
    mrpz_next    = mrpz_reg;
    dsp_next     = dsp_reg;
    dso_next     = dso_reg;
    mwp_next     = mwp_reg;
    mwpz_next    = mwpz_reg;
    mwo_next     = mwo_reg;
    rsp_next     = rsp_reg;
    fu_next      = fu_reg;
    bclr_next    = bclr_reg;
    fltp_next    = fltp_reg;
    fltol_next   = fltol_reg;
    ownv_next    = ownv_reg;
    atq_next     = atq_reg;
    atcd_next    = atcd_reg;
    atx_next     = atx_reg;
    atw_next     = atw_reg;
    ld_next      = ld_reg;
    atdirty_next = atdirty_reg;
    newest_next  = newest_reg;
    swhole_next  = swhole_reg;
    nofwd_next   = nofwd_reg;
    keep_next    = keep_reg;
    wus_next     = wus_reg;
    wpl_next     = wpl_reg;
    wup_next     = wup_reg;
    dslv_next    = dslv_reg;
    a_sel        = 1'b0;
    a_here       = 1'b0;
    a_ds         = 1'b0;
    a_rd         = 1'b0;
    a_mw         = 1'b0;
    a_pz         = 1'b0;
    a_grant      = `MHN_ST_I;
    a_rsp_v      = 1'b0;
    a_rsp_op     = `MHN_RSP_COMP;
    a_rsp_resp   = `MHN_ST_I;
    a_fu_v       = 1'b0;
    a_fu_op      = `MHN_RSP_COMP;
    a_fu_cond    = FU_NOW;

    for (i = 0; i < N; i = i + 1) begin
      wbeat_next[i] = wbeat_reg[i];
      wmode_next[i] = wmode_reg[i];
      dsbeats_next[i] = dsbeats_reg[i];
      grant_next[i] = grant_reg[i];
      err_next[i] = err_reg[i];
      rspop_next[i] = rspop_reg[i];
      rspres_next[i] = rspres_reg[i];
      fuop_next[i] = fuop_reg[i];
      fucond_next[i] = fucond_reg[i];
      fltcls_next[i] = fltcls_reg[i];
      own_next[i] = own_reg[i];
      wfull_next[i] = wfull_reg[i];
      dsl_next[i] = dsl_reg[i];
      tmr_next[i]     = tmr_run[i] ? ((&tmr_reg[i]) ? tmr_reg[i] : tmr_reg[i] + 1'b1) :
          {`MHN_TO_W{1'b0}};

      // a new entry starts with nothing outstanding
      if ((req_accept && (al_idx == i[TW-1:0])) ||
          ((bi_go || pz_alloc) && (bi_idx == i[TW-1:0]))) begin
        ack_next[i]     = 1'b0;
        ackgot_next[i]  = 1'b0;
        snp_next[i]     = 1'b0;
        bisnp_next[i]   = 1'b0;
        allocp_next[i]  = 1'b0;
        wd_next[i]      = 1'b0;
        wbeat_next[i]   = 2'b00;
        wpend_next[i]   = 1'b0;
        wskip_next[i]   = 1'b0;
        wsd_next[i]     = 1'b0;
        rdq_next[i]     = 1'b0;
        pzq_next[i]     = 1'b0;
        mro_next[i]     = 1'b0;
        dsp_next[i]     = 1'b0;
        dso_next[i]     = 1'b0;
        mwp_next[i]     = 1'b0;
        mwpz_next[i]    = 1'b0;
        mwo_next[i]     = 1'b0;
        rsp_next[i]     = 1'b0;
        fu_next[i]      = 1'b0;
        bclr_next[i]    = 1'b0;
        fltp_next[i]    = 1'b0;
        fltol_next[i]   = 1'b0;
        ownv_next[i]    = 1'b0;
        atq_next[i]     = 1'b0;
        atcd_next[i]    = 1'b0;
        atx_next[i]     = 1'b0;
        atw_next[i]     = 1'b0;
        ld_next[i]      = 1'b0;
        atdirty_next[i] = 1'b0;
        newest_next[i]  = 1'b0;
        swhole_next[i]  = 1'b0;
        wfull_next[i]   = 2'b00;
        nofwd_next[i]   = 1'b0;
        keep_next[i]    = 1'b0;
        dslv_next[i]    = 1'b0;
        wus_next[i]     = 1'b0;
        wpl_next[i]     = 1'b0;
        wup_next[i]     = 1'b0;
        err_next[i]     = `MHN_ERR_OK;
        grant_next[i]   = `MHN_ST_I;
      end
      if (bi_go && (bi_idx == i[TW-1:0])) begin
        bisnp_next[i]  = |sf_res_victim_presence;
        allocp_next[i] = 1'b1;
        ownv_next[i]   = sf_res_victim_owner_valid;
        own_next[i]    = sf_res_victim_owner;
      end
      if (pz_alloc && !bi_go && (bi_idx == i[TW-1:0])) begin
        allocp_next[i] = 1'b1;
        pzq_next[i]    = 1'b1;
      end

      // L4 outcome
      if (l4 && (lk4_trk == i[TW-1:0])) begin
        if (l4_rq) begin
          rsp_next[i]    = 1'b1;
          rspop_next[i]  = `MHN_RSP_COMP;
          rspres_next[i] = `MHN_ST_I;
          err_next[i]    = `MHN_ERR_NDERR;
        end else if (!l4_redo) begin
          own_next[i]  = sf_res_owner;
          ownv_next[i] = sf_res_hit & (sf_res_owner_valid | sf_res_owner_quar);
          if (l4_oq) begin
            pzq_next[i]   = 1'b1;
            fltol_next[i] = 1'b1;
          end
          if (l4_pe && isat_reg[i]) begin
            atq_next[i]     = 1'b1;
            atx_next[i]     = 1'b1;
            atcd_next[i]    = (op_flat[i*`MHN_REQ_OP_W+:`MHN_REQ_OP_W] >= `MHN_OP_ATOMIC_LOAD);
            ld_next[i]      = 1'b0;
            atdirty_next[i] = 1'b0;
          end
          if (l4_snp) begin
            snp_next[i] = 1'b1;
          end
          if (l4_pe && pe_stash) begin
            wus_next[i] = 1'b1;
          end
          if (r4_expack && !st_path) begin
            ack_next[i] = 1'b1;
          end
          if (pe_wd_valid) begin
            wd_next[i]     = 1'b1;
            wbeat_next[i]  = 2'b00;
            wmode_next[i]  = pe_wd_mode;
            rowner_next[i] = pe_r_owner;
          end
          if (pe_rsp_valid || st_rsp_valid) begin
            rsp_next[i]    = 1'b1;
            rspop_next[i]  = st_path ? `MHN_RSP_COMP : pe_rsp_opcode;
            rspres_next[i] = st_path ? `MHN_ST_I : pe_rsp_resp;
          end
          if (st_fu_valid) begin
            fu_next[i]     = 1'b1;
            fuop_next[i]   = `MHN_RSP_STASH_DONE;
            fucond_next[i] = FU_NOW;
          end
          if (l4_mr) begin
            mro_next[i]  = 1'b1;
            mrpz_next[i] = 1'b0;
          end
        end
      end

      // request or completion table actions
      a_sel      = a_l4 && (lk4_trk == i[TW-1:0]);
      a_here     = a_sel || (pe_cmp_valid && (pe_cmp_trk == i[TW-1:0]));
      a_ds       = a_sel ? pe_l4_ds : pe_cmp_ds;
      a_rd       = a_sel ? (pe_l4_rd & ~l4_mr) : pe_cmp_rd;
      a_mw       = a_sel ? pe_l4_mw : pe_cmp_mw;
      a_pz       = a_sel ? pe_l4_pz : pe_cmp_pz;
      a_grant    = a_sel ? pe_l4_grant : pe_cmp_grant;
      a_rsp_v    = a_sel ? pe_l4_rsp_valid : pe_cmp_rsp_valid;
      a_rsp_op   = a_sel ? pe_l4_rsp_opcode : pe_cmp_rsp_opcode;
      a_rsp_resp = a_sel ? pe_l4_rsp_resp : pe_cmp_rsp_resp;
      a_fu_v     = a_sel ? pe_l4_fu_valid : pe_cmp_fu_valid;
      a_fu_op    = a_sel ? pe_l4_fu_opcode : pe_cmp_fu_opcode;
      a_fu_cond  = a_sel ? pe_l4_fu_cond : pe_cmp_fu_cond;
      if (a_here) begin
        grant_next[i] = a_grant;
        if (a_ds) begin
          dsp_next[i]     = 1'b1;
          dsbeats_next[i] = 2'b11;
        end
        if (a_rd && a_sel && wup_reg[i] && whole[i]) begin
          dsp_next[i]     = 1'b1;
          dsbeats_next[i] = 2'b11;
        end else if (a_rd) begin
          rdq_next[i] = 1'b1;
        end
        if (a_mw) begin
          mwp_next[i]  = 1'b1;
          mwpz_next[i] = 1'b0;
        end
        if (a_pz) begin
          pzq_next[i]   = 1'b1;
          fltol_next[i] = ownv_reg[i];
        end
        if (a_rsp_v) begin
          rsp_next[i]    = 1'b1;
          rspop_next[i]  = a_rsp_op;
          rspres_next[i] = a_rsp_resp;
        end
        if (a_fu_v) begin
          fu_next[i]     = 1'b1;
          fuop_next[i]   = a_fu_op;
          fucond_next[i] = a_fu_cond;
          bclr_next[i]   = 1'b0;
        end
      end

      // snoop outcome
      if (se_done_valid && (se_done_trk == i[TW-1:0])) begin
        snp_next[i] = 1'b0;
        wsd_next[i] = se_done_dirty & ~se_done_owner_lost;
        if (se_done_data && !se_done_owner_lost) begin
          swhole_next[i] = 1'b1;
        end
        if (se_done_dirty && !se_done_data) begin
          nofwd_next[i] = 1'b1;
        end
        if (isat_reg[i] && se_done_data && !se_done_owner_lost) begin
          ld_next[i]      = 1'b1;
          atdirty_next[i] = se_done_dirty;
        end
        // The offer ends with the job. A pull keeps the write in the line,
        // which memory may only fill, and holds it for the stashee.
        if (wus_reg[i]) begin
          wus_next[i] = 1'b0;
          if (se_done_pull) begin
            wpl_next[i]   = 1'b1;
            wup_next[i]   = 1'b1;
            nofwd_next[i] = 1'b1;
          end
        end
      end
      if (wp_go && wp_grant[i]) begin
        wpl_next[i] = 1'b0;
      end
      if (st_cmp_valid && st_cmp_fu_valid && (st_cmp_trk == i[TW-1:0])) begin
        fu_next[i]     = 1'b1;
        fuop_next[i]   = `MHN_RSP_STASH_DONE;
        fucond_next[i] = st_cmp_fu_cond;
      end
      if (wpend_reg[i] && !snp_reg[i]) begin
        wpend_next[i] = 1'b0;
        wskip_next[i] = 1'b0;
        if (!wskip_reg[i] || wsd_reg[i]) begin
          mwp_next[i]  = 1'b1;
          mwpz_next[i] = 1'b0;
        end
      end

      // back-invalidation job issued, buffer line cleared
      if (bs_fire && bs_grant[i]) begin
        bisnp_next[i] = 1'b0;
        snp_next[i]   = 1'b1;
      end
      if (ap_fire && ap_grant[i]) begin
        allocp_next[i] = 1'b0;
      end

      // CompAck
      if (ca_take && (ca_idx == i[TW-1:0])) begin
        ack_next[i]    = 1'b0;
        ackgot_next[i] = 1'b1;
      end

      // write data
      if (wdi_take && (wdi_idx == i[TW-1:0])) begin
        wbeat_next[i] = wbeat_reg[i] | wdi_bit;
        if (wdi_write && wdi_full) begin
          wfull_next[i] = wfull_reg[i] | wdi_bit;
        end
        if (wdi_last) begin
          wd_next[i] = 1'b0;
          if (wdi_write) begin
            if (snp_reg[i] || (l4_snp && (lk4_trk == i[TW-1:0]))) begin
              wpend_next[i] = 1'b1;
              wskip_next[i] = 1'b0;
            end else if (!wup_reg[i]) begin
              mwp_next[i]  = 1'b1;
              mwpz_next[i] = 1'b0;
            end
          end else if (wd_keep[i]) begin
            // cancelled: the snooped dirty line must still reach memory
            wpend_next[i] = 1'b1;
            wskip_next[i] = 1'b1;
          end
          if (wdi_claim) begin
            fltp_next[i]   = 1'b1;
            fltcls_next[i] = `MHN_FC_DIRTY_CLAIM;
          end
          if (isat_reg[i] && wdi_opz) begin
            err_next[i] = err_max(err_reg[i], `MHN_ERR_DERR);
          end
        end
      end

      // atomic slot, CompData of the old line, execution and result
      if (aq_fire && aq_grant[i]) begin
        atq_next[i]    = 1'b0;
        rsp_next[i]    = 1'b1;
        rspop_next[i]  = `MHN_RSP_DBID_RESP;
        rspres_next[i] = `MHN_ST_I;
      end
      if (at_cd_go[i]) begin
        atcd_next[i]    = 1'b0;
        dsp_next[i]     = 1'b1;
        dsbeats_next[i] = 2'b11;
        grant_next[i]   = `MHN_ST_I;
      end
      if (ax_valid && ax_grant[i]) begin
        atx_next[i] = 1'b0;
        atw_next[i] = 1'b1;
      end
      if (at_done_valid && (at_done_trk == i[TW-1:0])) begin
        atw_next[i] = 1'b0;
        if (atdirty_reg[i] || (!at_done_poison && (err_reg[i] == `MHN_ERR_OK))) begin
          mwp_next[i]  = 1'b1;
          mwpz_next[i] = 1'b0;
        end
        if (at_done_poison) begin
          err_next[i] = err_max(err_reg[i], `MHN_ERR_DERR);
        end
        if (op_flat[i*`MHN_REQ_OP_W+:`MHN_REQ_OP_W] < `MHN_OP_ATOMIC_LOAD) begin
          fu_next[i]     = 1'b1;
          fuop_next[i]   = `MHN_RSP_COMP;
          fucond_next[i] = FU_POSTED;
          bclr_next[i]   = 1'b0;
        end
      end

      // waits on a quarantined node
      if (wq_end[i] && wd_reg[i] && !atq_reg[i]) begin
        wd_next[i] = 1'b0;
        if (wmode_reg[i] == WD_COPYBACK) begin
          if (rowner_reg[i]) begin
            pzq_next[i]   = 1'b1;
            fltol_next[i] = 1'b1;
          end
        end else begin
          err_next[i] = `MHN_ERR_NDERR;
          if (wd_keep[i]) begin
            wpend_next[i] = 1'b1;
            wskip_next[i] = 1'b1;
          end
        end
      end
      if (wq_end[i] && ack_reg[i]) begin
        ack_next[i] = 1'b0;
      end

      // memory read done
      if (mi_mr_done_valid && (mi_mr_done_trk == i[TW-1:0])) begin
        mro_next[i] = 1'b0;
        if (mrpz_reg[i]) begin
          mwp_next[i]  = 1'b1;
          mwpz_next[i] = 1'b1;
        end else if (isat_reg[i]) begin
          ld_next[i]  = 1'b1;
          err_next[i] = err_max(err_reg[i], mi_mr_done_err);
        end else begin
          err_next[i] = mi_mr_done_err;
          if (mi_mr_done_sent != 2'b11) begin
            dsp_next[i]     = 1'b1;
            dsbeats_next[i] = ~mi_mr_done_sent;
          end
        end
      end

      // posted-write check and memory read issue
      if (chk_fire && chk_grant[i]) begin
        if (!chk_is_rd) begin
          bclr_next[i] = chk_clear;
        end else if (chk_clear) begin
          mro_next[i] = 1'b1;
          if (pzq_reg[i]) begin
            pzq_next[i]  = 1'b0;
            mrpz_next[i] = 1'b1;
          end else begin
            rdq_next[i]  = 1'b0;
            mrpz_next[i] = 1'b0;
          end
        end
      end

      // read served from the newest whole posted line of the address
      if (chk_fwd && chk_grant[i]) begin
        rdq_next[i]     = 1'b0;
        dsp_next[i]     = 1'b1;
        dsbeats_next[i] = 2'b11;
        dslv_next[i]    = 1'b1;
        dsl_next[i]     = chk_src;
      end
      if (chk_fwd && (chk_src == i[TW-1:0])) begin
        keep_next[i] = 1'b1;
      end
      if (db_ds_done_valid && dslv_reg[db_ds_done_trk] &&
          (dsl_reg[db_ds_done_trk] == i[TW-1:0])) begin
        keep_next[i] = 1'b0;
      end

      // data send
      if (ds_valid && ds_grant[i]) begin
        dsp_next[i] = 1'b0;
        dso_next[i] = 1'b1;
      end
      if (db_ds_done_valid && (db_ds_done_trk == i[TW-1:0])) begin
        dso_next[i]  = 1'b0;
        dslv_next[i] = 1'b0;
        // R's Comp follows the CompData to the stashee
        if (wup_reg[i]) begin
          fu_next[i]     = 1'b1;
          fuop_next[i]   = `MHN_RSP_COMP;
          fucond_next[i] = FU_NOW;
          bclr_next[i]   = 1'b0;
        end
      end

      // memory write; the newest post of an address hides the older ones
      if (mw_valid && mw_grant[i]) begin
        mwp_next[i]    = 1'b0;
        mwo_next[i]    = 1'b1;
        newest_next[i] = 1'b1;
      end else if (mw_valid && post_match[i]) begin
        newest_next[i] = 1'b0;
      end
      if (mi_mw_done_valid && (mi_mw_done_trk == i[TW-1:0])) begin
        mwo_next[i] = 1'b0;
      end

      // responses
      if (rs_take && rs_grant[i]) begin
        rsp_next[i] = 1'b0;
      end
      if (fu_reg[i] && fu_ready[i] && (!rsp_reg[i] || (rs_take && rs_grant[i]))) begin
        fu_next[i]     = 1'b0;
        rsp_next[i]    = 1'b1;
        rspop_next[i]  = fuop_reg[i];
        rspres_next[i] = `MHN_ST_I;
      end

      // timer expiry
      if (tmr_exp[i]) begin
        fltp_next[i] = 1'b1;
        if (tmr_wd[i]) begin
          fltcls_next[i] = `MHN_FC_WDATA_TIMEOUT;
          wd_next[i]     = 1'b0;
          err_next[i]    = `MHN_ERR_NDERR;
          if ((wmode_reg[i] == WD_COPYBACK) && rowner_reg[i]) begin
            pzq_next[i]   = 1'b1;
            fltol_next[i] = 1'b1;
          end
          if (wd_keep[i]) begin
            wpend_next[i] = 1'b1;
            wskip_next[i] = 1'b1;
          end
        end else begin
          fltcls_next[i] = tmr_pull[i] ? `MHN_FC_PULL_TIMEOUT : `MHN_FC_COMPACK_TIMEOUT;
          ack_next[i]    = 1'b0;
        end
      end
      if (fl_fire && fl_grant[i]) begin
        if (fltp_reg[i]) begin
          fltp_next[i] = 1'b0;
        end else begin
          fltol_next[i] = 1'b0;
        end
      end

      // a pulled write is never posted
      if (wup_next[i]) begin
        wpend_next[i] = 1'b0;
        wskip_next[i] = 1'b0;
      end
    end
  end

  // REGISTERS
  always @(posedge clk) begin : seq_2
    integer i2;
    if (!rst_n) begin
      ack_reg     <= {N{1'b0}};
      ackgot_reg  <= {N{1'b0}};
      snp_reg     <= {N{1'b0}};
      bisnp_reg   <= {N{1'b0}};
      allocp_reg  <= {N{1'b0}};
      wd_reg      <= {N{1'b0}};
      rowner_reg  <= {N{1'b0}};
      wpend_reg   <= {N{1'b0}};
      wskip_reg   <= {N{1'b0}};
      wsd_reg     <= {N{1'b0}};
      rdq_reg     <= {N{1'b0}};
      pzq_reg     <= {N{1'b0}};
      mro_reg     <= {N{1'b0}};
      mrpz_reg    <= {N{1'b0}};
      dsp_reg     <= {N{1'b0}};
      dso_reg     <= {N{1'b0}};
      mwp_reg     <= {N{1'b0}};
      mwpz_reg    <= {N{1'b0}};
      mwo_reg     <= {N{1'b0}};
      rsp_reg     <= {N{1'b0}};
      fu_reg      <= {N{1'b0}};
      bclr_reg    <= {N{1'b0}};
      fltp_reg    <= {N{1'b0}};
      fltol_reg   <= {N{1'b0}};
      ownv_reg    <= {N{1'b0}};
      atq_reg     <= {N{1'b0}};
      atcd_reg    <= {N{1'b0}};
      atx_reg     <= {N{1'b0}};
      atw_reg     <= {N{1'b0}};
      ld_reg      <= {N{1'b0}};
      atdirty_reg <= {N{1'b0}};
      newest_reg  <= {N{1'b0}};
      swhole_reg  <= {N{1'b0}};
      nofwd_reg   <= {N{1'b0}};
      wus_reg     <= {N{1'b0}};
      wpl_reg     <= {N{1'b0}};
      wup_reg     <= {N{1'b0}};
      keep_reg    <= {N{1'b0}};
      dslv_reg    <= {N{1'b0}};
      for (i2 = 0; i2 < N; i2 = i2 + 1) begin
        wbeat_reg[i2] <= 2'b00;
        wfull_reg[i2] <= 2'b00;
        tmr_reg[i2]   <= {`MHN_TO_W{1'b0}};
      end
    end else begin
      ack_reg     <= ack_next;
      ackgot_reg  <= ackgot_next;
      snp_reg     <= snp_next;
      bisnp_reg   <= bisnp_next;
      allocp_reg  <= allocp_next;
      wd_reg      <= wd_next;
      rowner_reg  <= rowner_next;
      wpend_reg   <= wpend_next;
      wskip_reg   <= wskip_next;
      wsd_reg     <= wsd_next;
      rdq_reg     <= rdq_next;
      pzq_reg     <= pzq_next;
      mro_reg     <= mro_next;
      mrpz_reg    <= mrpz_next;
      dsp_reg     <= dsp_next;
      dso_reg     <= dso_next;
      mwp_reg     <= mwp_next;
      mwpz_reg    <= mwpz_next;
      mwo_reg     <= mwo_next;
      rsp_reg     <= rsp_next;
      fu_reg      <= fu_next;
      bclr_reg    <= bclr_next;
      fltp_reg    <= fltp_next;
      fltol_reg   <= fltol_next;
      ownv_reg    <= ownv_next;
      atq_reg     <= atq_next;
      atcd_reg    <= atcd_next;
      atx_reg     <= atx_next;
      atw_reg     <= atw_next;
      ld_reg      <= ld_next;
      atdirty_reg <= atdirty_next;
      newest_reg  <= newest_next;
      swhole_reg  <= swhole_next;
      nofwd_reg   <= nofwd_next;
      wus_reg     <= wus_next;
      wpl_reg     <= wpl_next;
      wup_reg     <= wup_next;
      keep_reg    <= keep_next;
      dslv_reg    <= dslv_next;
      for (i2 = 0; i2 < N; i2 = i2 + 1) begin
        wbeat_reg[i2] <= wbeat_next[i2];
        wfull_reg[i2] <= wfull_next[i2];
        tmr_reg[i2]   <= tmr_next[i2];
      end
    end
  end

  // Fields below are qualified by the state above and need no reset.
  always @(posedge clk) begin : seq_3
    integer i3;
    for (i3 = 0; i3 < N; i3 = i3 + 1) begin
      wmode_reg[i3]   <= wmode_next[i3];
      dsbeats_reg[i3] <= dsbeats_next[i3];
      grant_reg[i3]   <= grant_next[i3];
      err_reg[i3]     <= err_next[i3];
      rspop_reg[i3]   <= rspop_next[i3];
      rspres_reg[i3]  <= rspres_next[i3];
      fuop_reg[i3]    <= fuop_next[i3];
      fucond_reg[i3]  <= fucond_next[i3];
      fltcls_reg[i3]  <= fltcls_next[i3];
      own_reg[i3]     <= own_next[i3];
      dsl_reg[i3]     <= dsl_next[i3];
    end
  end

endmodule
