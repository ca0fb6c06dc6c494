`include "mhn_defs.vh"

module mhn_ref_checker_selftest;

  // NODES
  localparam bit [10:0] HOME = 11'h100;
  localparam bit [10:0] NA = 11'h010;  // slot 0, caching, trusted
  localparam bit [10:0] NB = 11'h011;  // slot 1, caching, trusted
  localparam bit [10:0] NC = 11'h012;  // slot 2, caching, untrusted
  localparam bit [10:0] ND = 11'h013;  // slot 3, caching, trusted
  localparam bit [10:0] NX = 11'h040;  // slot 16, I/O
  localparam bit [3:0] MA_SNP = 4'b0100;  // Cacheable

  bit clk;
  bit [31:0] cycle;

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  mhn_ref_selftest_if v (.clk(clk));

  mhn_ref_checker chk (
      .clk          (clk),
      .rst_n        (v.rst_n),
      .home_nid     (HOME),
      .slice_id     (3'd0),
      .s_req_flitv  (v.s_req_flitv),
      .s_req_flit   (v.s_req_flit),
      .s_req_lcrdv  (v.s_req_lcrdv),
      .s_rsp_flitv  (v.s_rsp_flitv),
      .s_rsp_flit   (v.s_rsp_flit),
      .s_rsp_lcrdv  (v.s_rsp_lcrdv),
      .s_rsp_ack_flitv(v.s_rsp_ack_flitv),
      .s_rsp_ack_flit (v.s_rsp_ack_flit),
      .s_rsp_ack_lcrdv(v.s_rsp_ack_lcrdv),
      .s_rsp_snp_flitv(v.s_rsp_snp_flitv),
      .s_rsp_snp_flit (v.s_rsp_snp_flit),
      .s_rsp_snp_lcrdv(v.s_rsp_snp_lcrdv),
      .s_dat_flitv  (v.s_dat_flitv),
      .s_dat_flit   (v.s_dat_flit),
      .s_dat_lcrdv  (v.s_dat_lcrdv),
      .m_rsp_flitv  (v.m_rsp_flitv),
      .m_rsp_flit   (v.m_rsp_flit),
      .m_rsp_lcrdv  (v.m_rsp_lcrdv),
      .m_snp_flitv  (v.m_snp_flitv),
      .m_snp_flit   (v.m_snp_flit),
      .m_snp_lcrdv  (v.m_snp_lcrdv),
      .m_dat_flitv  (v.m_dat_flitv),
      .m_dat_flit   (v.m_dat_flit),
      .m_dat_lcrdv  (v.m_dat_lcrdv),
      .m_axi_awvalid(v.awvalid),
      .m_axi_awready(v.awvalid),
      .m_axi_awid   (v.awid),
      .m_axi_awaddr (v.awaddr),
      .m_axi_awlen  (8'd1),
      .m_axi_awsize (3'd5),
      .m_axi_awburst(2'b01),
      .m_axi_awlock (1'b0),
      .m_axi_awcache(4'b0010),
      .m_axi_awprot (3'd0),
      .m_axi_awqos  (4'd0),
      .m_axi_wvalid (v.wvalid),
      .m_axi_wready (v.wvalid),
      .m_axi_wdata  (v.wdata),
      .m_axi_wstrb  (v.wstrb),
      .m_axi_wlast  (v.wlast),
      .m_axi_wuser  (v.wuser),
      .m_axi_bvalid (v.bvalid),
      .m_axi_bready (v.rst_n),
      .m_axi_bid    (v.bid),
      .m_axi_bresp  (v.bresp),
      .m_axi_arvalid(v.arvalid),
      .m_axi_arready(v.arvalid),
      .m_axi_arid   (v.arid),
      .m_axi_araddr (v.araddr),
      .m_axi_arlen  (8'd1),
      .m_axi_arsize (3'd5),
      .m_axi_arburst(2'b01),
      .m_axi_arlock (1'b0),
      .m_axi_arcache(4'b0010),
      .m_axi_arprot (3'd0),
      .m_axi_arqos  (4'd0),
      .m_axi_rvalid (v.rvalid),
      .m_axi_rready (v.rst_n),
      .m_axi_rid    (v.rid),
      .m_axi_rdata  (v.rdata),
      .m_axi_rresp  (v.rresp),
      .m_axi_rlast  (v.rlast),
      .m_axi_ruser  (v.ruser),
      .s_apb_psel   (v.psel),
      .s_apb_penable(v.penable),
      .s_apb_pwrite (v.pwrite),
      .s_apb_paddr  (v.paddr),
      .s_apb_pwdata (v.pwdata),
      .s_apb_pstrb  (4'hF),
      .s_apb_pprot  (3'd0),
      .s_apb_pready (v.rst_n),
      .s_apb_prdata (v.prdata),
      .s_apb_pslverr(v.pslverr),
      .irq          (1'b0),
      .cycle        (cycle)
  );

  // The test plays the slice and every partner through this driver
  class driver;
    virtual mhn_ref_selftest_if v;
    mhn_ref_pkg::mhn_ref_model mdl;

    // LINK CREDIT PLAY
    // The test returns every credit one cycle after the flit that used it.
    // Input links: REQ, RSP as one link, DAT, acknowledgement lane,
    // snoop-response lane.
    int in_ret[5];
    bit lanes = 1;  // RSP input on the two lanes, else on one link
    int force_lane = -1;  // RSP input link chosen by the case
    bit [10:0] req_tgt = HOME;
    int out_ret[3];
    bit give_out_credits = 1;
    int snp_lane_credits = 8;  // granted after the init sweep
    bit drop_snp = 0;  // the flit on the snoop-response lane had no credit
    int t_cyc;  // cycles since reset, as the checker counts them

    task automatic tick(int n = 1);
      repeat (n) begin
        @(posedge v.clk);
        #1;
        if (v.s_req_flitv) in_ret[0]++;
        if (v.s_rsp_flitv) in_ret[1]++;
        if (v.s_dat_flitv) in_ret[2]++;
        if (v.s_rsp_ack_flitv) in_ret[3]++;
        if (v.s_rsp_snp_flitv && !drop_snp) in_ret[4]++;
        if (v.m_rsp_flitv) out_ret[0]++;
        if (v.m_snp_flitv) out_ret[1]++;
        if (v.m_dat_flitv) out_ret[2]++;
        {v.s_req_flitv, v.s_rsp_flitv, v.s_dat_flitv, v.m_rsp_flitv, v.m_snp_flitv, v.m_dat_flitv} = '0;
        {v.s_rsp_ack_flitv, v.s_rsp_snp_flitv} = '0;
        {v.awvalid, v.wvalid, v.bvalid, v.arvalid, v.rvalid, v.psel, v.penable, v.pwrite, v.pslverr} = '0;
        v.prdata = 0;
        if (v.rst_n) t_cyc++;
        v.s_req_lcrdv = in_ret[0] > 0;
        v.s_rsp_lcrdv = in_ret[1] > 0;
        v.s_dat_lcrdv = in_ret[2] > 0;
        if (v.s_req_lcrdv) in_ret[0]--;
        if (v.s_rsp_lcrdv) in_ret[1]--;
        if (v.s_dat_lcrdv) in_ret[2]--;
        v.s_rsp_ack_lcrdv = in_ret[3] > 0;
        v.s_rsp_snp_lcrdv = in_ret[4] > 0;
        if (v.s_rsp_ack_lcrdv) in_ret[3]--;
        if (v.s_rsp_snp_lcrdv) in_ret[4]--;
        v.m_rsp_lcrdv = give_out_credits && out_ret[0] > 0;
        v.m_snp_lcrdv = give_out_credits && out_ret[1] > 0;
        v.m_dat_lcrdv = give_out_credits && out_ret[2] > 0;
        if (v.m_rsp_lcrdv) out_ret[0]--;
        if (v.m_snp_lcrdv) out_ret[1]--;
        if (v.m_dat_lcrdv) out_ret[2]--;
      end
    endtask

    // FLITS
    function automatic bit [`MHN_REQ_W-1:0] req_flit(bit [10:0] src, bit [11:0] txn, bit [6:0] op, bit [47:0] addr,
                                                     bit eca, bit ar = 1, bit [2:0] size = 6, bit [3:0] ma = MA_SNP,
                                                     bit snp = 1, bit [10:0] snid = 0, bit snv = 0,
                                                     bit [4:0] lpid = 0, bit lpv = 0, bit [7:0] grp = 0);
      bit [`MHN_REQ_W-1:0] f = '0;
      f[`MHN_REQ_TGT] = req_tgt;
      f[`MHN_REQ_SRC] = src;
      f[`MHN_REQ_TXN] = txn;
      f[`MHN_REQ_OPCODE] = op;
      f[`MHN_REQ_ADDR] = addr;
      f[`MHN_REQ_SIZE] = size;
      f[`MHN_REQ_MEMATTR] = ma;
      f[`MHN_REQ_SNPATTR] = snp;
      f[`MHN_REQ_EXPCOMPACK] = eca;
      f[`MHN_REQ_ALLOWRETRY] = ar;
      f[`MHN_REQ_STASHNID] = snid;
      f[`MHN_REQ_STASHNIDV] = snv;
      f[`MHN_REQ_STASHLPID] = lpid;
      f[`MHN_REQ_STASHLPIDV] = lpv;
      f[`MHN_REQ_STASHGRP] = grp;
      return f;
    endfunction

    function automatic bit [`MHN_RSP_W-1:0] rsp_flit(bit [10:0] tgt, bit [10:0] src, bit [11:0] txn, bit [4:0] op,
                                                     bit [2:0] resp = 0, bit [11:0] dbid = 0, bit [1:0] err = 0,
                                                     bit [2:0] fwd = 0, bit [7:0] grp = 0);
      bit [`MHN_RSP_W-1:0] f = '0;
      f[`MHN_RSP_TGT] = tgt;
      f[`MHN_RSP_SRC] = src;
      f[`MHN_RSP_TXN] = txn;
      f[`MHN_RSP_OPCODE] = op;
      f[`MHN_RSP_RESPERR] = err;
      f[`MHN_RSP_RESP] = resp;
      f[`MHN_RSP_FWDSTATE] = fwd;
      f[`MHN_RSP_DBID] = dbid;
      f[`MHN_RSP_GRP] = grp;
      return f;
    endfunction

    function automatic bit allows_sd(bit [4:0] op);
      return op inside {`MHN_SNP_ONCE, `MHN_SNP_ONCE_FWD, `MHN_SNP_CLEAN, `MHN_SNP_CLEAN_FWD, `MHN_SNP_SHARED,
                        `MHN_SNP_SHARED_FWD, `MHN_SNP_NOT_SHARED_DIRTY, `MHN_SNP_NOT_SHARED_DIRTY_FWD};
    endfunction

    function automatic bit is_stash_snp(bit [4:0] op);
      return op inside {`MHN_SNP_STASH_SHARED, `MHN_SNP_STASH_UNIQUE, `MHN_SNP_UNIQUE_STASH,
                        `MHN_SNP_MAKE_INVALID_STASH};
    endfunction

    // DAT flit of one beat of a line
    function automatic bit [`MHN_DAT_W-1:0] dat_flit(bit [10:0] tgt, bit [10:0] src, bit [11:0] txn, bit [3:0] op,
                                                     bit beat, bit [511:0] line, bit [2:0] resp = 0,
                                                     bit [11:0] dbid = 0, bit [63:0] be = '1, bit [7:0] pois = 0,
                                                     bit [1:0] err = 0, bit [2:0] fwd = 0, bit [10:0] home = 0);
      bit [`MHN_DAT_W-1:0] f = '0;
      f[`MHN_DAT_TGT] = tgt;
      f[`MHN_DAT_SRC] = src;
      f[`MHN_DAT_TXN] = txn;
      f[`MHN_DAT_OPCODE] = op;
      f[`MHN_DAT_RESPERR] = err;
      f[`MHN_DAT_RESP] = resp;
      f[`MHN_DAT_FWDSTATE] = fwd;
      f[`MHN_DAT_HOMENID] = home;
      f[`MHN_DAT_DBID] = dbid;
      f[`MHN_DAT_DATAID] = beat;
      f[`MHN_DAT_BE] = be[beat*32+:32];
      f[`MHN_DAT_DATA] = line[beat*256+:256];
      f[`MHN_DAT_POISON] = pois[beat*4+:4];
      return f;
    endfunction

    // PARTNER AND SLICE ACTIONS (one cycle each)
    task automatic req(bit [10:0] src, bit [11:0] txn, bit [6:0] op, bit [47:0] addr, bit eca, bit ar = 1,
                       bit [2:0] size = 6, bit [3:0] ma = MA_SNP, bit snp = 1, bit [10:0] snid = 0, bit snv = 0,
                       bit [4:0] lpid = 0, bit lpv = 0, bit [7:0] grp = 0);
      v.s_req_flitv = 1;
      v.s_req_flit = req_flit(src, txn, op, addr, eca, ar, size, ma, snp, snid, snv, lpid, lpv, grp);
      tick();
    endtask

    // requester to slice RSP
    task automatic rsp_in(bit [10:0] src, bit [11:0] txn, bit [4:0] op, bit [2:0] resp = 0, bit [2:0] fwd = 0,
                          bit [11:0] dbid = 0);
      int lane = force_lane >= 0 ? force_lane : !lanes ? 1 : op == `MHN_RSP_COMP_ACK ? 3 : 4;
      case (lane)
        1: begin
          v.s_rsp_flitv = 1;
          v.s_rsp_flit  = rsp_flit(HOME, src, txn, op, resp, dbid, 0, fwd);
        end
        3: begin
          v.s_rsp_ack_flitv = 1;
          v.s_rsp_ack_flit  = rsp_flit(HOME, src, txn, op, resp, dbid, 0, fwd);
        end
        default: begin
          v.s_rsp_snp_flitv = 1;
          v.s_rsp_snp_flit  = rsp_flit(HOME, src, txn, op, resp, dbid, 0, fwd);
        end
      endcase
      tick();
    endtask

    // slice to requester RSP
    task automatic rsp_out(bit [10:0] tgt, bit [11:0] txn, bit [4:0] op, bit [2:0] resp = 0, bit [11:0] dbid = 0,
                           bit [1:0] err = 0, bit [7:0] grp = 0);
      v.m_rsp_flitv = 1;
      v.m_rsp_flit = rsp_flit(tgt, HOME, txn, op, resp, dbid, err, 0, grp);
      tick();
    endtask

    task automatic snp_out(bit [10:0] tgt, bit [6:0] trk, bit [4:0] op, bit [47:0] addr, bit [10:0] fnid = 0,
                           bit [11:0] ftxn = 0, bit [4:0] lpid = 0, bit lpv = 0);
      bit [`MHN_SNP_W-1:0] f = '0;
      f[`MHN_SNP_TGT] = tgt;
      f[`MHN_SNP_SRC] = HOME;
      f[`MHN_SNP_TXN] = trk;
      f[`MHN_SNP_OPCODE] = op;
      f[`MHN_SNP_ADDR] = addr[47:6];
      f[`MHN_SNP_FWDNID] = fnid;
      f[`MHN_SNP_FWDTXN] = ftxn;
      f[`MHN_SNP_DNGTSD] = !allows_sd(op);
      f[`MHN_SNP_DNDP] = !is_stash_snp(op);
      f[`MHN_SNP_STASHLPID] = lpid;
      f[`MHN_SNP_STASHLPIDV] = lpv;
      v.m_snp_flitv = 1;
      v.m_snp_flit = f;
      tick();
    endtask

    // slice CompData, both beats (err1 >= 0 gives beat 1 its own RespErr)
    task automatic cdata(bit [10:0] tgt, bit [11:0] txn, bit [6:0] trk, bit [2:0] resp, bit [511:0] line,
                         bit [7:0] pois = 0, bit [1:0] err = 0, int err1 = -1);
      for (int b = 0; b < 2; b++) begin
        bit [1:0] e = (b == 1 && err1 >= 0) ? 2'(err1) : err;
        v.m_dat_flitv = 1;
        v.m_dat_flit = dat_flit(tgt, HOME, txn, `MHN_DAT_COMP_DATA, b[0], line, resp, trk, '1, pois, e, 0, HOME);
        tick();
      end
    endtask

    // requester data to the slice, both beats (or one for an atomic operand)
    task automatic dat_in(bit [10:0] src, bit [6:0] trk, bit [3:0] op, bit [511:0] line, bit [2:0] resp = 0,
                          bit [63:0] be = '1, bit [7:0] pois = 0, bit [2:0] fwd = 0, int only_beat = -1);
      for (int b = 0; b < 2; b++) begin
        if (only_beat >= 0 && b != only_beat) continue;
        v.s_dat_flitv = 1;
        v.s_dat_flit = dat_flit(HOME, src, trk, op, b[0], line, resp, 0, be, pois, 0, fwd);
        tick();
      end
    endtask

    task automatic ar(bit [5:0] id, bit [47:0] addr);
      v.arvalid = 1;
      v.arid = id;
      v.araddr = {addr[47:6], 6'd0};
      tick();
    endtask

    // R beats of a line (resp1 >= 0 gives beat 1 its own RRESP)
    task automatic rdat(bit [5:0] id, bit [511:0] line, bit [7:0] pois = 0, bit [1:0] resp = 0, int resp1 = -1);
      for (int b = 0; b < 2; b++) begin
        v.rvalid = 1;
        v.rid = id;
        v.rdata = line[b*256+:256];
        v.ruser = pois[b*4+:4];
        v.rresp = (b == 1 && resp1 >= 0) ? 2'(resp1) : resp;
        v.rlast = b == 1;
        tick();
      end
    endtask

    task automatic axw(bit [5:0] id, bit [47:0] addr, bit [511:0] line, bit [63:0] strb = '1, bit [7:0] pois = 0);
      v.awvalid = 1;
      v.awid = id;
      v.awaddr = {addr[47:6], 6'd0};
      tick();
      for (int b = 0; b < 2; b++) begin
        v.wvalid = 1;
        v.wdata = line[b*256+:256];
        v.wstrb = strb[b*32+:32];
        v.wuser = pois[b*4+:4];
        v.wlast = b == 1;
        tick();
      end
    endtask

    task automatic bresp_in(bit [5:0] id, bit [1:0] resp = 0);
      v.bvalid = 1;
      v.bid = id;
      v.bresp = resp;
      tick();
    endtask

    task automatic apb_wr(bit [11:0] a, bit [31:0] d);
      v.psel = 1;
      v.paddr = a;
      v.pwrite = 1;
      v.pwdata = d;
      tick();
      v.psel = 1;
      v.penable = 1;
      v.paddr = a;
      v.pwrite = 1;
      v.pwdata = d;
      tick();
    endtask

    // the test supplies the value the slice would return
    task automatic apb_rd(bit [11:0] a, bit [31:0] d);
      v.psel = 1;
      v.paddr = a;
      tick();
      v.psel = 1;
      v.penable = 1;
      v.paddr = a;
      v.prdata = d;
      tick();
    endtask

    // ADDRESSES
    // The n-th line homed on slice 0, away from the lines of other cases
    function automatic bit [47:0] line_addr(int n);
      int found = 0;
      for (bit [41:0] l = 42'h100; ; l++) begin
        bit [2:0] h = '0;
        for (int i = 0; i < 14; i++) h ^= l[i*3+:3];
        if (h == 0) begin
          if (found == n) return {l, 6'd0};
          found++;
        end
      end
    endfunction

    function automatic bit [511:0] pattern(int seed);
      bit [511:0] v;
      for (int i = 0; i < 16; i++) v[i*32+:32] = 32'h9E37_79B9 * (seed * 16 + i + 1);
      return v;
    endfunction

    // CASE BOOKKEEPING
    int n_cases;
    int n_bad;
    int err0;
    int kind0;
    string case_name;
    string case_kind;
    bit only_kind = 0;  // the case's kind is the one error the checker may flag

    task automatic reset_slice();
      v.rst_n = 0;
      tick(3);
      v.rst_n = 1;
      t_cyc = 0;
      in_ret = '{0, 0, 0, 0, 0};
      out_ret = '{15, 15, 15};
      // node table at cycle 0
      apb_wr(`MHN_REG_NODE + 0, {14'd0, 1'b1, 1'b1, 5'd0, NA});
      apb_wr(`MHN_REG_NODE + 4, {14'd0, 1'b1, 1'b1, 5'd0, NB});
      apb_wr(`MHN_REG_NODE + 8, {14'd0, 1'b0, 1'b1, 5'd0, NC});
      apb_wr(`MHN_REG_NODE + 12, {14'd0, 1'b1, 1'b1, 5'd0, ND});
      apb_wr(`MHN_REG_NODE + 64, {14'd0, 1'b1, 1'b1, 5'd0, NX});
      // input credits after the init sweep
      while (t_cyc < 511) tick();
      in_ret = lanes ? '{4, 0, 8, 8, snp_lane_credits} : '{4, 8, 8, 0, 0};
      tick(12);
    endtask

    // A case expects the checker to stay silent (kind "") or to flag kind
    task automatic begin_case(string name, string kind = "");
      reset_slice();
      n_cases++;
      case_name = name;
      case_kind = kind;
      err0 = mdl.n_err;
      kind0 = kind == "" ? 0 : mdl.errors_of(kind);
      if (kind != "") $display("selftest: case %s, the checker must flag %s (its errors below are expected)", name, kind);
      else $display("selftest: case %s, legal", name);
    endtask

    task automatic end_case(bit run_end_checks = 1);
      tick(4);
      if (case_kind == "") begin
        if (run_end_checks) chk.end_checks();
        if (mdl.n_err != err0) begin
          n_bad++;
          $display("selftest: FAIL %s: legal sequence flagged %0d times", case_name, mdl.n_err - err0);
        end else $display("selftest: pass %s", case_name);
      end else begin
        if (run_end_checks && only_kind) chk.end_checks();
        if (mdl.errors_of(case_kind) <= kind0) begin
          n_bad++;
          $display("selftest: FAIL %s: %s not flagged", case_name, case_kind);
        end else if (only_kind && mdl.n_err - err0 != mdl.errors_of(case_kind) - kind0) begin
          n_bad++;
          $display("selftest: FAIL %s: %0d errors other than %s", case_name,
                   mdl.n_err - err0 - (mdl.errors_of(case_kind) - kind0), case_kind);
        end else $display("selftest: pass %s (%s flagged)", case_name, case_kind);
      end
      only_kind = 0;
      snp_lane_credits = 8;
    endtask

    // FLOWS

    // A read served from memory: REQ, AR, R, CompData, CompAck
    task automatic read_miss(bit [10:0] src, bit [11:0] txn, bit [6:0] op, bit [47:0] a, bit [6:0] trk, bit [5:0] id,
                             bit [511:0] mem, bit [2:0] grant, bit eca = 1, bit [7:0] pois = 0);
      if (op == `MHN_OP_READ_NO_SNP) req(src, txn, op, a, eca, 1, 6, 4'b0000, 0);
      else req(src, txn, op, a, eca);
      tick(3);
      ar(id, a);
      tick(4);
      rdat(id, mem, pois);
      cdata(src, txn, trk, grant, mem, pois);
      tick(2);
      if (eca) rsp_in(src, {5'd0, trk}, `MHN_RSP_COMP_ACK);
    endtask

    // A full copy-back posted and written
    task automatic write_back(bit [10:0] src, bit [11:0] txn, bit [47:0] a, bit [6:0] trk, bit [5:0] id,
                              bit [511:0] d, bit [2:0] resp = `MHN_ST_UC_PD);
      req(src, txn, `MHN_OP_WRITE_BACK_FULL, a, 0);
      tick(3);
      rsp_out(src, txn, `MHN_RSP_COMP_DBID_RESP, `MHN_ST_I, trk);
      tick(2);
      dat_in(src, trk, `MHN_DAT_COPY_BACK_WR_DATA, d, resp);
      tick(3);
      axw(id, a, d);
      tick(5);
      bresp_in(id);
    endtask

    // LEGAL SEQUENCES

    task automatic case_coherent_sequence();
      bit [47:0] a = line_addr(0);
      bit [511:0] d1 = pattern(1);
      bit [511:0] d4 = pattern(4);
      bit [511:0] d6;
      bit [511:0] d7;
      bit [63:0] old_v;
      begin_case("ReadShared, forwarded ReadShared, ReadUnique, WriteBack, ReadOnce, WriteUniquePtl, AtomicLoad");
      // A alone and trusted: UC
      read_miss(NA, 12'h1, `MHN_OP_READ_SHARED, a, 7'd5, 6'd3, d1, `MHN_ST_UC);
      // B: forwarded from the trusted owner A, CompAck before SnpRespFwded
      req(NB, 12'h2, `MHN_OP_READ_SHARED, a, 1);
      tick(3);
      snp_out(NA, 7'd9, `MHN_SNP_SHARED_FWD, a, NB, 12'h2);
      tick(3);
      rsp_in(NB, 12'd9, `MHN_RSP_COMP_ACK);
      rsp_in(NA, 12'd9, `MHN_RSP_SNP_RESP_FWDED, `MHN_ST_SC, `MHN_ST_SC);
      tick(3);
      // C untrusted ReadUnique: A is the owner but B is a sharer, so no forwarding
      req(NC, 12'h3, `MHN_OP_READ_UNIQUE, a, 1);
      tick(3);
      snp_out(NB, 7'd10, `MHN_SNP_UNIQUE, a);
      snp_out(NA, 7'd10, `MHN_SNP_UNIQUE, a);
      tick(2);
      rsp_in(NB, 12'd10, `MHN_RSP_SNP_RESP, `MHN_ST_I);
      rsp_in(NA, 12'd10, `MHN_RSP_SNP_RESP, `MHN_ST_I);
      tick(1);
      ar(6'd4, a);
      tick(3);
      rdat(6'd4, d1);
      cdata(NC, 12'h3, 7'd10, `MHN_ST_UC, d1);
      rsp_in(NC, 12'd10, `MHN_RSP_COMP_ACK);
      tick(2);
      // C wrote the line and writes it back
      write_back(NC, 12'h4, a, 7'd11, 6'd1, d4);
      tick(2);
      // X reads it once from memory
      read_miss(NX, 12'h5, `MHN_OP_READ_ONCE, a, 7'd12, 6'd5, d4, `MHN_ST_I, 0);
      // X writes bytes 0 to 7
      req(NX, 12'h6, `MHN_OP_WRITE_UNIQUE_PTL, a, 0);
      tick(3);
      rsp_out(NX, 12'h6, `MHN_RSP_DBID_RESP, 0, 7'd13);
      d6 = d4;
      d6[63:0] = 64'hAAAA_5555_1234_5678;
      dat_in(NX, 7'd13, `MHN_DAT_NON_COPY_BACK_WR_DATA, d6, 0, 64'hFF);
      tick(2);
      axw(6'd2, a, d6, 64'hFF);
      rsp_out(NX, 12'h6, `MHN_RSP_COMP, `MHN_ST_I, 7'd13);
      tick(3);
      bresp_in(6'd2);
      tick(2);
      // AtomicLoad ADD of 8 bytes at offset 8
      req(NX, 12'h7, `MHN_OP_ATOMIC_LOAD | `MHN_AOP_ADD, a + 8, 0, 1, 3'd3);
      tick(3);
      rsp_out(NX, 12'h7, `MHN_RSP_DBID_RESP, 0, 7'd14);
      dat_in(NX, 7'd14, `MHN_DAT_NON_COPY_BACK_WR_DATA, {448'd0, 64'd5, 64'd0}, 0, 64'hFF00, 0, 0, 0);
      ar(6'd6, a);
      tick(3);
      rdat(6'd6, d6);
      cdata(NX, 12'h7, 7'd14, `MHN_ST_I, d6);
      d7 = d6;
      old_v = d6[127:64];
      d7[127:64] = old_v + 64'd5;
      axw(6'd7, a, d7);
      tick(2);
      bresp_in(6'd7);
      // ReadNoSnp sees the atomic's result
      read_miss(NX, 12'h8, `MHN_OP_READ_NO_SNP, a, 7'd15, 6'd8, d7, `MHN_ST_I, 0);
      end_case();
    endtask

    task automatic case_posted_forward();
      bit [47:0] a = line_addr(1);
      bit [511:0] d1 = pattern(11);
      bit [511:0] d2 = pattern(12);
      begin_case("read takes the newest whole posted line before its B");
      read_miss(NA, 12'h1, `MHN_OP_READ_UNIQUE, a, 7'd1, 6'd1, d1, `MHN_ST_UC);
      req(NA, 12'h2, `MHN_OP_WRITE_BACK_FULL, a, 0);
      tick(2);
      rsp_out(NA, 12'h2, `MHN_RSP_COMP_DBID_RESP, `MHN_ST_I, 7'd2);
      dat_in(NA, 7'd2, `MHN_DAT_COPY_BACK_WR_DATA, d2, `MHN_ST_UC_PD);
      req(NX, 12'h3, `MHN_OP_READ_ONCE, a, 0);
      tick(2);
      v.awvalid = 1;
      v.awid = 6'd9;
      v.awaddr = a;
      tick();
      cdata(NX, 12'h3, 7'd3, `MHN_ST_I, d2);
      for (int b = 0; b < 2; b++) begin
        v.wvalid = 1;
        v.wdata = d2[b*256+:256];
        v.wstrb = '1;
        v.wuser = 0;
        v.wlast = b == 1;
        tick();
      end
      tick(3);
      bresp_in(6'd9);
      end_case();
    endtask

    task automatic case_persist_and_clean();
      bit [47:0] a = line_addr(2);
      bit [511:0] d1 = pattern(21);
      bit [511:0] d2 = pattern(22);
      begin_case("CleanSharedPersistSep over a dirty owner, then MakeInvalid");
      read_miss(NA, 12'h1, `MHN_OP_READ_UNIQUE, a, 7'd1, 6'd1, d1, `MHN_ST_UC);
      req(NX, 12'h2, `MHN_OP_CLEAN_SHARED_PERSIST_SEP, a, 0, 1, 6, MA_SNP, 1, 0, 0, 0, 0, 8'h5A);
      tick(2);
      snp_out(NA, 7'd2, `MHN_SNP_CLEAN_SHARED, a);
      tick(2);
      dat_in(NA, 7'd2, `MHN_DAT_SNP_RESP_DATA, d2, `MHN_ST_SC_PD);
      tick(1);
      axw(6'd2, a, d2);
      rsp_out(NX, 12'h2, `MHN_RSP_COMP, `MHN_ST_I, 7'd2);
      tick(4);
      bresp_in(6'd2);
      tick(1);
      rsp_out(NX, 12'h2, `MHN_RSP_PERSIST, 0, 0, 0, 8'h5A);
      tick(2);
      // MakeInvalid from X: A (SC, still recorded owner) is invalidated
      req(NX, 12'h3, `MHN_OP_MAKE_INVALID, a, 0);
      tick(2);
      snp_out(NA, 7'd3, `MHN_SNP_MAKE_INVALID, a);
      tick(2);
      rsp_in(NA, 12'd3, `MHN_RSP_SNP_RESP, `MHN_ST_I);
      rsp_out(NX, 12'h3, `MHN_RSP_COMP, `MHN_ST_I, 7'd3);
      // memory still holds d2
      read_miss(NB, 12'h4, `MHN_OP_READ_SHARED, a, 7'd4, 6'd4, d2, `MHN_ST_UC);
      end_case();
    endtask

    task automatic case_stash_pull();
      bit [47:0] a = line_addr(3);
      bit [511:0] d1 = pattern(31);
      begin_case("StashOnceSepUnique to B, pulled");
      req(NX, 12'h1, `MHN_OP_STASH_ONCE_SEP_UNIQUE, a, 0, 1, 6, MA_SNP, 1, NB, 1, 5'd3, 1, 8'h21);
      tick(2);
      rsp_out(NX, 12'h1, `MHN_RSP_COMP, `MHN_ST_I, 7'd8);
      snp_out(NB, 7'd8, `MHN_SNP_STASH_UNIQUE, a, 0, 0, 5'd3, 1);
      tick(2);
      rsp_in(NB, 12'd8, `MHN_RSP_SNP_RESP, `MHN_ST_I, 3'b001, 12'h77);
      tick(2);
      ar(6'd1, a);
      tick(3);
      rdat(6'd1, d1);
      cdata(NB, 12'h77, 7'd8, `MHN_ST_UC, d1);
      rsp_in(NB, 12'd8, `MHN_RSP_COMP_ACK);
      tick(1);
      rsp_out(NX, 12'h1, `MHN_RSP_STASH_DONE, 0, 0, 0, 8'h21);
      // B is now the owner: a ReadShared from A is forwarded to it
      req(NA, 12'h2, `MHN_OP_READ_SHARED, a, 1);
      tick(2);
      snp_out(NB, 7'd9, `MHN_SNP_SHARED_FWD, a, NA, 12'h2);
      tick(2);
      rsp_in(NB, 12'd9, `MHN_RSP_SNP_RESP_FWDED, `MHN_ST_SC, `MHN_ST_SC);
      rsp_in(NA, 12'd9, `MHN_RSP_COMP_ACK);
      end_case();
    endtask

    // X's StashOnceUnique is pulled by B, and the pull's read gets SLVERR on
    // beat 0 alone. The pull is an implicit ReadUnique, so CompData beat 0
    // carries DERR and beat 1 carries memory's data with OK. With whole set
    // the slice gives beat 1 DERR as well, which is flagged.
    task automatic stash_once_beat_err(bit whole);
      bit [47:0] a = line_addr(64);
      bit [511:0] d1 = pattern(641);
      bit [511:0] junk = pattern(649);
      bit [511:0] r_line = {d1[511:256], junk[255:0]};
      int c_err;
      if (whole) begin_case("StashOnceUnique pull with SLVERR on beat 0 gives beat 1 DERR as well", "RESPERR");
      else begin_case("StashOnceUnique pull with SLVERR on beat 0: DERR on beat 0, beat 1 OK");
      req(NX, 12'h1, `MHN_OP_STASH_ONCE_UNIQUE, a, 0, 1, 6, MA_SNP, 1, NB, 1);
      tick(2);
      rsp_out(NX, 12'h1, `MHN_RSP_COMP, `MHN_ST_I, 7'd6);
      snp_out(NB, 7'd6, `MHN_SNP_STASH_UNIQUE, a);
      tick(2);
      rsp_in(NB, 12'd6, `MHN_RSP_SNP_RESP, `MHN_ST_I, 3'b001, 12'h45);
      tick(2);
      ar(6'd1, a);
      tick(3);
      c_err = t_cyc + 1;
      rdat(6'd1, r_line, 0, 2'b10, 2'b00);
      cdata(NB, 12'h45, 7'd6, `MHN_ST_UC, r_line, 0, `MHN_ERR_DERR, whole ? `MHN_ERR_DERR : `MHN_ERR_OK);
      rsp_in(NB, 12'd6, `MHN_RSP_COMP_ACK);
      tick(4);
      // AXI_RD_ERR names the stash's entry with X's opcode and TxnID
      apb_rd(`MHN_REG_LOG_W0, {a[47:38], `MHN_OP_STASH_ONCE_UNIQUE, 7'd6, 1'b1, 2'd0, `MHN_FC_AXI_RD_ERR});
      apb_rd(`MHN_REG_LOG_W1, {8'd0, 1'b0, 11'd0, 12'h1});
      apb_rd(`MHN_REG_LOG_W2, a[37:6]);
      apb_rd(`MHN_REG_LOG_W3, c_err + 2);
      apb_wr(`MHN_REG_LOG_POP, 0);
      apb_rd(`MHN_REG_LOG_STATUS, 0);
      end_case();
    endtask

    task automatic case_retry_credit();
      bit [47:0] a = line_addr(4);
      bit [511:0] d1 = pattern(41);
      begin_case("retry at the chain cap, PCrdGrant, credited request");
      for (int i = 0; i < 5; i++) req(NX, 12'(16 + i), `MHN_OP_READ_ONCE, a, 0);
      tick(1);
      rsp_out(NX, 12'd20, `MHN_RSP_RETRY_ACK);
      tick(2);
      for (int i = 0; i < 4; i++) begin
        ar(6'(i), a);
        tick(2);
        rdat(6'(i), d1);
        cdata(NX, 12'(16 + i), 7'(30 + i), `MHN_ST_I, d1);
        tick(1);
      end
      rsp_out(NX, 12'd0, `MHN_RSP_PCRD_GRANT);
      tick(2);
      req(NX, 12'd21, `MHN_OP_READ_ONCE, a, 0, 0);
      tick(2);
      ar(6'd9, a);
      tick(2);
      rdat(6'd9, d1);
      cdata(NX, 12'd21, 7'd40, `MHN_ST_I, d1);
      end_case();
    endtask

    // The SnpCleanInvalid may be the ReadOnceCleanInvalid's or a
    // back-invalidation's until the WriteUniqueFull ahead of it is answered,
    // so four entries may be ahead of the retried ReadOnce
    task automatic case_retry_maybe_bi();
      bit [47:0] a = line_addr(54);
      bit [511:0] d1 = pattern(541);
      bit [511:0] d2 = pattern(542);
      begin_case("RetryAck while a SnpCleanInvalid may be a back-invalidation's");
      read_miss(NA, 12'h1, `MHN_OP_READ_SHARED, a, 7'd1, 6'd1, d1, `MHN_ST_UC);
      tick(30);
      req(NX, 12'h2, `MHN_OP_WRITE_UNIQUE_FULL, a, 0);
      tick(1);
      req(NX, 12'h3, `MHN_OP_READ_ONCE_CLEAN_INV, a, 0);
      tick(1);
      req(NX, 12'h4, `MHN_OP_READ_ONCE, a, 0);
      tick(3);
      snp_out(NA, 7'd124, `MHN_SNP_CLEAN_INVALID, a);
      tick(2);
      req(NX, 12'h5, `MHN_OP_READ_ONCE, a, 0);
      tick(3);
      rsp_out(NX, 12'h5, `MHN_RSP_RETRY_ACK);
      tick(2);
      rsp_in(NA, 12'd124, `MHN_RSP_SNP_RESP, `MHN_ST_I);
      tick(3);
      rsp_out(NX, 12'h2, `MHN_RSP_DBID_RESP, 0, 7'd2);
      dat_in(NX, 7'd2, `MHN_DAT_NON_COPY_BACK_WR_DATA, d2);
      tick(2);
      axw(6'd2, a, d2);
      rsp_out(NX, 12'h2, `MHN_RSP_COMP, `MHN_ST_I, 7'd2);
      tick(3);
      bresp_in(6'd2);
      tick(2);
      ar(6'd3, a);
      tick(3);
      rdat(6'd3, d2);
      cdata(NX, 12'h3, 7'd3, `MHN_ST_I, d2);
      tick(2);
      ar(6'd4, a);
      tick(3);
      rdat(6'd4, d2);
      cdata(NX, 12'h4, 7'd4, `MHN_ST_I, d2);
      end_case();
    endtask

    task automatic case_reject_log();
      bit [47:0] a = line_addr(5);
      bit [31:0] w0;
      bit [31:0] w1;
      int c;
      begin_case("rejected ReadShared from an I/O node, log record read back");
      req(NX, 12'h33, `MHN_OP_READ_SHARED, a, 1);
      c = t_cyc - 1;
      tick(2);
      rsp_out(NX, 12'h33, `MHN_RSP_COMP, `MHN_ST_I, 0, `MHN_ERR_NDERR);
      tick(5);
      apb_rd(`MHN_REG_LOG_STATUS, 32'd1);
      w0 = {a[47:38], `MHN_OP_READ_SHARED, 7'd0, 1'b0, 2'd0, `MHN_FC_BAD_ATTR};
      w1 = {8'd0, 1'b1, NX, 12'h33};
      apb_rd(`MHN_REG_LOG_W0, w0);
      apb_rd(`MHN_REG_LOG_W1, w1);
      apb_rd(`MHN_REG_LOG_W2, a[37:6]);
      apb_rd(`MHN_REG_LOG_W3, c + 3);
      apb_wr(`MHN_REG_LOG_POP, 0);
      apb_rd(`MHN_REG_LOG_STATUS, 32'd0);
      apb_rd(`MHN_REG_CLASS_COUNT + 4 * `MHN_FC_BAD_ATTR, 32'd1);
      apb_rd(`MHN_REG_NODE_FAULTS + 4 * 16, 32'd1);
      end_case();
    endtask

    task automatic case_snoop_timeout();
      bit [47:0] a = line_addr(6);
      bit [511:0] d1 = pattern(61);
      int c_snp;
      begin_case("owner never answers: timeout, poisoned line, quarantine, log");
      read_miss(NA, 12'h1, `MHN_OP_READ_UNIQUE, a, 7'd1, 6'd1, d1, `MHN_ST_UC);
      req(NB, 12'h2, `MHN_OP_READ_SHARED, a, 1);
      tick(2);
      c_snp = t_cyc;
      snp_out(NA, 7'd2, `MHN_SNP_SHARED_FWD, a, NB, 12'h2);
      while (t_cyc < c_snp + 96 + 3) tick();
      // poisoned line posted and sent to B
      axw(6'd3, a, '0, '1, 8'hFF);
      cdata(NB, 12'h2, 7'd2, `MHN_ST_SC, pattern(99), 8'hFF);
      rsp_in(NB, 12'd2, `MHN_RSP_COMP_ACK);
      tick(2);
      bresp_in(6'd3);
      tick(2);
      // records: snoop timeout, owner lost, quarantine
      apb_rd(`MHN_REG_LOG_W0, {a[47:38], `MHN_OP_READ_SHARED, 7'd2, 1'b1, 2'd0, `MHN_FC_SNP_TIMEOUT});
      apb_rd(`MHN_REG_LOG_W1, {8'd0, 1'b1, NA, 12'h2});
      apb_rd(`MHN_REG_LOG_W2, a[37:6]);
      apb_rd(`MHN_REG_LOG_W3, c_snp + 97 + 2);
      apb_wr(`MHN_REG_LOG_POP, 0);
      apb_rd(`MHN_REG_LOG_W0, {a[47:38], `MHN_OP_READ_SHARED, 7'd2, 1'b1, 2'd0, `MHN_FC_OWNER_LOST});
      apb_rd(`MHN_REG_LOG_W1, {8'd0, 1'b1, NA, 12'h2});
      apb_rd(`MHN_REG_LOG_W2, a[37:6]);
      apb_rd(`MHN_REG_LOG_W3, c_snp + 97 + 3);
      apb_wr(`MHN_REG_LOG_POP, 0);
      apb_rd(`MHN_REG_LOG_W0, {10'd0, 7'd0, 7'd0, 1'b0, 2'd0, `MHN_FC_QUARANTINE});
      apb_rd(`MHN_REG_LOG_W1, {8'd0, 1'b1, NA, 12'h0});
      apb_rd(`MHN_REG_LOG_W2, 0);
      apb_rd(`MHN_REG_LOG_W3, c_snp + 97 + 3);
      apb_wr(`MHN_REG_LOG_POP, 0);
      apb_rd(`MHN_REG_LOG_STATUS, 0);
      apb_rd(`MHN_REG_QUAR_STATUS, 32'h1);
      // A's late request is rejected
      req(NA, 12'h9, `MHN_OP_READ_SHARED, a, 1);
      tick(2);
      rsp_out(NA, 12'h9, `MHN_RSP_COMP, `MHN_ST_I, 0, `MHN_ERR_NDERR);
      end_case();
    endtask

    // A's ReadShared and a CompAck of no transaction are valid at the ports
    // in the cycle A's snoop expires, with nothing to hold the expiry back.
    // Both are refused and merge into one QUARANTINED record. With taken
    // set the played slice logs the CompAck as taken instead.
    task automatic quiet_expiry_flits(bit taken);
      bit [47:0] a = line_addr(57 + taken);
      int c_snp;
      if (taken) begin_case("CompAck valid in a quiet snoop expiry cycle logged as UNEXP_RSP", "LOG");
      else begin_case("ReadShared and CompAck valid in a quiet snoop expiry cycle: one QUARANTINED record");
      read_miss(NA, 12'h1, `MHN_OP_READ_UNIQUE, a, 7'd1, 6'd1, pattern(71), `MHN_ST_UC);
      req(NB, 12'h2, `MHN_OP_READ_SHARED, a, 1);
      tick(2);
      c_snp = t_cyc;
      snp_out(NA, 7'd2, `MHN_SNP_SHARED_FWD, a, NB, 12'h2);
      while (t_cyc < c_snp + 97) tick();
      v.s_req_flitv = 1;
      v.s_req_flit = req_flit(NA, 12'h9, `MHN_OP_READ_SHARED, a, 1);
      rsp_in(NA, 12'hE41, `MHN_RSP_COMP_ACK);
      tick(1);
      axw(6'd3, a, '0, '1, 8'hFF);
      cdata(NB, 12'h2, 7'd2, `MHN_ST_SC, pattern(99), 8'hFF);
      rsp_in(NB, 12'd2, `MHN_RSP_COMP_ACK);
      rsp_out(NA, 12'h9, `MHN_RSP_COMP, `MHN_ST_I, 0, `MHN_ERR_NDERR);
      tick(2);
      bresp_in(6'd3);
      tick(2);
      if (taken) begin
        apb_rd(`MHN_REG_LOG_W0, {10'd0, 2'd0, `MHN_RSP_COMP_ACK, 7'd0, 1'b0, 2'd0, `MHN_FC_UNEXP_RSP});
        apb_rd(`MHN_REG_LOG_W1, {8'd0, 1'b1, NA, 12'hE41});
        apb_rd(`MHN_REG_LOG_W2, 0);
      end else begin
        apb_rd(`MHN_REG_LOG_W0, {a[47:38], `MHN_OP_READ_SHARED, 7'd0, 1'b0, 2'd0, `MHN_FC_QUARANTINED});
        apb_rd(`MHN_REG_LOG_W1, {8'd1, 1'b1, NA, 12'h9});
        apb_rd(`MHN_REG_LOG_W2, a[37:6]);
      end
      apb_rd(`MHN_REG_LOG_W3, c_snp + 97 + 4);
      apb_wr(`MHN_REG_LOG_POP, 0);
      end_case();
    endtask

    // QUARANTINED OWNER SET-UP
    // A owns lines a = line_addr(n) and b = line_addr(n + 1). B's ReadShared
    // of a sends A a SnpSharedFwd that A never answers, and X's CleanShared
    // of b arrives x_at cycles after that snoop. The next cycle carries D's
    // ReadOnce of b (read_once set) or nothing. A's snoop timeout posts line
    // a poisoned, and X's lookup then loses A's copy of b and posts it
    // poisoned, ahead of X's Comp when post_first is set.
    task automatic quarantined_owner_setup(int n, int x_at, bit read_once, bit post_first, output bit [47:0] a,
                                           output bit [47:0] b, output int c_snp, output int c_lost);
      a = line_addr(n);
      b = line_addr(n + 1);
      read_miss(NA, 12'h1, `MHN_OP_READ_UNIQUE, a, 7'd1, 6'd1, pattern(n * 10 + 1), `MHN_ST_UC);
      read_miss(NA, 12'h2, `MHN_OP_READ_UNIQUE, b, 7'd2, 6'd2, pattern(n * 10 + 11), `MHN_ST_UC);
      req(NB, 12'h3, `MHN_OP_READ_SHARED, a, 1);
      tick(2);
      c_snp = t_cyc;
      snp_out(NA, 7'd3, `MHN_SNP_SHARED_FWD, a, NB, 12'h3);
      while (t_cyc < c_snp + x_at) tick();
      req(NX, 12'h4, `MHN_OP_CLEAN_SHARED, b, 0);
      if (read_once) req(ND, 12'h5, `MHN_OP_READ_ONCE, b, 0);
      else tick(1);

      // A's timeout on line a
      axw(6'd3, a, '0, '1, 8'hFF);
      cdata(NB, 12'h3, 7'd3, `MHN_ST_SC, pattern(99), 8'hFF);
      rsp_in(NB, 12'd3, `MHN_RSP_COMP_ACK);

      // X's lookup loses A's copy of line b
      c_lost = t_cyc;
      if (post_first) axw(6'd4, b, '0, '1, 8'hFF);
      rsp_out(NX, 12'h4, `MHN_RSP_COMP, `MHN_ST_I, 7'd4);
      if (!post_first) axw(6'd4, b, '0, '1, 8'hFF);
      tick(2);
      bresp_in(6'd3);
      bresp_in(6'd4);
      tick(2);
    endtask

    // Records of the set-up: snoop timeout, owner lost, quarantine, owner lost
    task automatic quarantined_owner_records(bit [47:0] a, bit [47:0] b, int c_snp, int c_lost);
      apb_rd(`MHN_REG_LOG_W0, {a[47:38], `MHN_OP_READ_SHARED, 7'd3, 1'b1, 2'd0, `MHN_FC_SNP_TIMEOUT});
      apb_rd(`MHN_REG_LOG_W1, {8'd0, 1'b1, NA, 12'h3});
      apb_rd(`MHN_REG_LOG_W2, a[37:6]);
      apb_rd(`MHN_REG_LOG_W3, c_snp + 97 + 2);
      apb_wr(`MHN_REG_LOG_POP, 0);
      apb_rd(`MHN_REG_LOG_W0, {a[47:38], `MHN_OP_READ_SHARED, 7'd3, 1'b1, 2'd0, `MHN_FC_OWNER_LOST});
      apb_rd(`MHN_REG_LOG_W1, {8'd0, 1'b1, NA, 12'h3});
      apb_rd(`MHN_REG_LOG_W2, a[37:6]);
      apb_rd(`MHN_REG_LOG_W3, c_snp + 97 + 3);
      apb_wr(`MHN_REG_LOG_POP, 0);
      apb_rd(`MHN_REG_LOG_W0, {10'd0, 7'd0, 7'd0, 1'b0, 2'd0, `MHN_FC_QUARANTINE});
      apb_rd(`MHN_REG_LOG_W1, {8'd0, 1'b1, NA, 12'h0});
      apb_rd(`MHN_REG_LOG_W2, 0);
      apb_rd(`MHN_REG_LOG_W3, c_snp + 97 + 3);
      apb_wr(`MHN_REG_LOG_POP, 0);
      apb_rd(`MHN_REG_LOG_W0, {b[47:38], `MHN_OP_CLEAN_SHARED, 7'd4, 1'b1, 2'd0, `MHN_FC_OWNER_LOST});
      apb_rd(`MHN_REG_LOG_W1, {8'd0, 1'b1, NA, 12'h4});
      apb_rd(`MHN_REG_LOG_W2, b[37:6]);
      apb_rd(`MHN_REG_LOG_W3, c_lost);
      apb_wr(`MHN_REG_LOG_POP, 0);
      apb_rd(`MHN_REG_LOG_STATUS, 0);
    endtask

    // X's CleanShared arrives just before A's quarantine. Its lookup finds A
    // quarantined and clears A's owner record, or it comes just before the
    // quarantine lands and A's snoop is dropped unsent, which keeps the
    // record (kept set). Either way line b is posted poisoned once, and the
    // kept case posts it ahead of X's Comp.
    task automatic case_owner_quarantined_before_lookup(bit kept);
      bit [47:0] a;
      bit [47:0] b;
      int c_snp;
      int c_lost;
      if (kept)
        begin_case("CleanShared looked up as its owner is quarantined, record kept: the next lookup finds the owner");
      else begin_case("CleanShared arrives as its owner is quarantined: one OWNER_LOST, owner cleared");
      quarantined_owner_setup(55, 96, 0, kept, a, b, c_snp, c_lost);
      quarantined_owner_records(a, b, c_snp, c_lost);

      if (!kept) begin
        // B reads line b from memory with no snoop, write or further record
        read_miss(NB, 12'h5, `MHN_OP_READ_SHARED, b, 7'd5, 6'd5, '0, `MHN_ST_UC, 1, 8'hFF);
        tick(4);
        apb_rd(`MHN_REG_LOG_STATUS, 0);
        end_case();
        return;
      end

      // B's lookup finds A again: b is read, posted poisoned once more and
      // read back for B after its B response
      req(NB, 12'h5, `MHN_OP_READ_SHARED, b, 1);
      tick(3);
      c_lost = t_cyc;
      ar(6'd5, b);
      tick(4);
      rdat(6'd5, '0, 8'hFF);
      tick(1);
      axw(6'd6, b, '0, '1, 8'hFF);
      tick(2);
      bresp_in(6'd6);
      tick(1);
      ar(6'd5, b);
      tick(4);
      rdat(6'd5, '0, 8'hFF);
      cdata(NB, 12'h5, 7'd5, `MHN_ST_UC, '0, 8'hFF);
      tick(2);
      rsp_in(NB, {5'd0, 7'd5}, `MHN_RSP_COMP_ACK);
      tick(4);
      apb_rd(`MHN_REG_LOG_W0, {b[47:38], `MHN_OP_READ_SHARED, 7'd5, 1'b1, 2'd0, `MHN_FC_OWNER_LOST});
      apb_rd(`MHN_REG_LOG_W1, {8'd0, 1'b1, NA, 12'h5});
      apb_rd(`MHN_REG_LOG_W2, b[37:6]);
      apb_rd(`MHN_REG_LOG_W3, c_lost);
      apb_wr(`MHN_REG_LOG_POP, 0);
      apb_rd(`MHN_REG_LOG_STATUS, 0);
      end_case();
    endtask

    // X's CleanShared and then D's ReadOnce of line b arrive just before
    // A's quarantine. X's lookup finds A quarantined and clears the record,
    // which the model holds as unsure. D's lookup follows X's release, so it
    // sees the quarantine and sends A no snoop, and D reads b from memory
    // once the poisoned write has its B response. With chased set, the
    // slice sends A a SnpOnceFwd for D first, which is flagged.
    task automatic case_owner_quarantined_chain(bit chased);
      bit [47:0] a;
      bit [47:0] b;
      int c_snp;
      int c_lost;
      if (chased)
        begin_case("ReadOnce behind a lookup that found its owner quarantined snoops that owner", "SNOOP_TARGET");
      else begin_case("ReadOnce behind a lookup that found its owner quarantined reads memory");
      quarantined_owner_setup(57, 95, 1, 0, a, b, c_snp, c_lost);

      // D's lookup: memory read with no owner snoop
      if (chased) begin
        snp_out(NA, 7'd5, `MHN_SNP_ONCE_FWD, b, ND, 12'h5);
        tick(2);
      end
      ar(6'd5, b);
      tick(4);
      rdat(6'd5, '0, 8'hFF);
      cdata(ND, 12'h5, 7'd5, `MHN_ST_I, '0, 8'hFF);
      tick(4);
      quarantined_owner_records(a, b, c_snp, c_lost);
      end_case();
    endtask

    // A owns lines a and b and is quarantined by its snoop timeout on a. B's
    // ReadShared of b then finds A quarantined, and the slice reads b from
    // memory for the poisoned write. The OWNER_LOST record of B's lookup,
    // naming TxnID rec_txn, is read from the log before that write shows.
    task automatic lookup_record_setup(bit [11:0] rec_txn, output bit [47:0] b, output bit [511:0] mem_b);
      bit [47:0] a = line_addr(74);
      int c_snp;
      int c_lost;
      b = line_addr(75);
      mem_b = pattern(751);
      read_miss(NA, 12'h1, `MHN_OP_READ_UNIQUE, a, 7'd1, 6'd1, pattern(741), `MHN_ST_UC);
      read_miss(NA, 12'h2, `MHN_OP_READ_UNIQUE, b, 7'd2, 6'd2, mem_b, `MHN_ST_UC);

      // A never answers its snoop of line a
      req(NB, 12'h3, `MHN_OP_READ_SHARED, a, 1);
      tick(2);
      c_snp = t_cyc;
      snp_out(NA, 7'd3, `MHN_SNP_SHARED_FWD, a, NB, 12'h3);
      while (t_cyc < c_snp + 96 + 3) tick();
      axw(6'd3, a, '0, '1, 8'hFF);
      cdata(NB, 12'h3, 7'd3, `MHN_ST_SC, pattern(99), 8'hFF);
      rsp_in(NB, 12'd3, `MHN_RSP_COMP_ACK);
      tick(2);
      bresp_in(6'd3);
      tick(2);
      apb_rd(`MHN_REG_LOG_W0, {a[47:38], `MHN_OP_READ_SHARED, 7'd3, 1'b1, 2'd0, `MHN_FC_SNP_TIMEOUT});
      apb_rd(`MHN_REG_LOG_W1, {8'd0, 1'b1, NA, 12'h3});
      apb_rd(`MHN_REG_LOG_W2, a[37:6]);
      apb_rd(`MHN_REG_LOG_W3, c_snp + 97 + 2);
      apb_wr(`MHN_REG_LOG_POP, 0);
      apb_rd(`MHN_REG_LOG_W0, {a[47:38], `MHN_OP_READ_SHARED, 7'd3, 1'b1, 2'd0, `MHN_FC_OWNER_LOST});
      apb_rd(`MHN_REG_LOG_W1, {8'd0, 1'b1, NA, 12'h3});
      apb_rd(`MHN_REG_LOG_W2, a[37:6]);
      apb_rd(`MHN_REG_LOG_W3, c_snp + 97 + 3);
      apb_wr(`MHN_REG_LOG_POP, 0);
      apb_rd(`MHN_REG_LOG_W0, {10'd0, 7'd0, 7'd0, 1'b0, 2'd0, `MHN_FC_QUARANTINE});
      apb_rd(`MHN_REG_LOG_W1, {8'd0, 1'b1, NA, 12'h0});
      apb_rd(`MHN_REG_LOG_W2, 0);
      apb_rd(`MHN_REG_LOG_W3, c_snp + 97 + 3);
      apb_wr(`MHN_REG_LOG_POP, 0);
      apb_rd(`MHN_REG_LOG_STATUS, 0);

      // B's lookup of b: the read for the poisoned write, then its record
      req(NB, 12'h4, `MHN_OP_READ_SHARED, b, 1);
      c_lost = t_cyc + 3;
      tick(2);
      ar(6'd4, b);
      tick(6);
      apb_rd(`MHN_REG_LOG_W0, {b[47:38], `MHN_OP_READ_SHARED, 7'd4, 1'b1, 2'd0, `MHN_FC_OWNER_LOST});
      apb_rd(`MHN_REG_LOG_W1, {8'd0, 1'b1, NA, rec_txn});
      apb_rd(`MHN_REG_LOG_W2, b[37:6]);
      apb_rd(`MHN_REG_LOG_W3, c_lost);
      apb_wr(`MHN_REG_LOG_POP, 0);
      apb_rd(`MHN_REG_LOG_STATUS, 0);
    endtask

    // The set-up above, then the poisoned write of b and B's CompData. With
    // wrong_txn set the record names a TxnID that B's request does not have,
    // so neither the lookup nor a victim write accounts for it, which the end
    // checks flag.
    task automatic lookup_record_before_write(bit wrong_txn);
      bit [47:0] b;
      bit [511:0] mem_b;
      if (wrong_txn) begin_case("OWNER_LOST read before the poisoned write names another TxnID", "LOG");
      else begin_case("OWNER_LOST of a lookup read from the log before its poisoned write");
      lookup_record_setup(wrong_txn ? 12'h9 : 12'h4, b, mem_b);
      tick(10);
      rdat(6'd4, mem_b);
      tick(2);
      axw(6'd5, b, mem_b, '1, 8'hFF);
      tick(3);
      bresp_in(6'd5);
      tick(1);
      cdata(NB, 12'h4, 7'd4, `MHN_ST_UC, mem_b, 8'hFF);
      tick(2);
      rsp_in(NB, {5'd0, 7'd4}, `MHN_RSP_COMP_ACK);
      tick(4);
      apb_rd(`MHN_REG_LOG_STATUS, 0);
      if (wrong_txn) chk.end_checks();
      end_case();
    endtask

    // A reset in place of the poisoned write: the held record goes with the
    // slice state, and a read after the reset finds nothing owed
    task automatic case_lookup_record_reset();
      bit [47:0] b;
      bit [511:0] mem_b;
      begin_case("OWNER_LOST read before its poisoned write, then a reset");
      lookup_record_setup(12'h4, b, mem_b);
      tick(10);
      reset_slice();
      read_miss(NB, 12'h5, `MHN_OP_READ_SHARED, b, 7'd5, 6'd5, mem_b, `MHN_ST_UC);
      end_case();
    endtask

    task automatic case_romi_discard();
      bit [47:0] a = line_addr(7);
      bit [511:0] d1 = pattern(71);
      bit [511:0] d9 = pattern(79);
      begin_case("ReadOnceMakeInvalid takes dirty data, a later read gets memory");
      read_miss(NA, 12'h1, `MHN_OP_READ_UNIQUE, a, 7'd1, 6'd1, d1, `MHN_ST_UC);
      req(NX, 12'h2, `MHN_OP_READ_ONCE_MAKE_INV, a, 0);
      tick(2);
      snp_out(NA, 7'd2, `MHN_SNP_UNIQUE, a);
      dat_in(NA, 7'd2, `MHN_DAT_SNP_RESP_DATA, d9, `MHN_ST_I_PD);
      cdata(NX, 12'h2, 7'd2, `MHN_ST_I, d9);
      read_miss(NX, 12'h3, `MHN_OP_READ_ONCE, a, 7'd3, 6'd3, d1, `MHN_ST_I, 0);
      end_case();
    endtask

    task automatic case_dirty_claim_copyback();
      bit [47:0] a = line_addr(8);
      bit [511:0] d1 = pattern(81);
      int c;
      begin_case("copy-back PD data from a non-owner is dropped");
      read_miss(NA, 12'h1, `MHN_OP_READ_UNIQUE, a, 7'd1, 6'd1, d1, `MHN_ST_UC);
      req(NB, 12'h2, `MHN_OP_WRITE_BACK_FULL, a, 0);
      tick(2);
      rsp_out(NB, 12'h2, `MHN_RSP_COMP_DBID_RESP, `MHN_ST_I, 7'd2);
      dat_in(NB, 7'd2, `MHN_DAT_COPY_BACK_WR_DATA, pattern(82), `MHN_ST_UC_PD);
      c = t_cyc;
      tick(3);
      // A still owns the line: ReadShared by D is forwarded to A
      req(ND, 12'h3, `MHN_OP_READ_SHARED, a, 1);
      tick(2);
      snp_out(NA, 7'd3, `MHN_SNP_SHARED_FWD, a, ND, 12'h3);
      rsp_in(NA, 12'd3, `MHN_RSP_SNP_RESP_FWDED, `MHN_ST_SC, `MHN_ST_SC);
      rsp_in(ND, 12'd3, `MHN_RSP_COMP_ACK);
      // the one record, DIRTY_CLAIM against B on DAT
      apb_rd(`MHN_REG_LOG_W0, {a[47:38], 3'd0, `MHN_DAT_COPY_BACK_WR_DATA, 7'd2, 1'b1, 2'd0, `MHN_FC_DIRTY_CLAIM});
      apb_rd(`MHN_REG_LOG_W1, {8'd0, 1'b1, NB, 12'h2});
      apb_rd(`MHN_REG_LOG_W2, a[37:6]);
      apb_rd(`MHN_REG_LOG_W3, c + 5);
      apb_wr(`MHN_REG_LOG_POP, 0);
      apb_rd(`MHN_REG_LOG_STATUS, 0);
      end_case();
    endtask

    task automatic case_wu_full_stash_pull();
      bit [47:0] a = line_addr(9);
      bit [511:0] d1 = pattern(91);
      begin_case("WriteUniqueFullStash offered to D and pulled: no memory write");
      req(NX, 12'h1, `MHN_OP_WRITE_UNIQUE_FULL_STASH, a, 0, 1, 6, MA_SNP, 1, ND, 1);
      tick(2);
      rsp_out(NX, 12'h1, `MHN_RSP_DBID_RESP, 0, 7'd4);
      snp_out(ND, 7'd4, `MHN_SNP_MAKE_INVALID_STASH, a);
      rsp_in(ND, 12'd4, `MHN_RSP_SNP_RESP, `MHN_ST_I, 3'b001, 12'h44);
      dat_in(NX, 7'd4, `MHN_DAT_NON_COPY_BACK_WR_DATA, d1);
      tick(2);
      cdata(ND, 12'h44, 7'd4, `MHN_ST_UC_PD, d1);
      rsp_out(NX, 12'h1, `MHN_RSP_COMP, `MHN_ST_I, 7'd4);
      rsp_in(ND, 12'd4, `MHN_RSP_COMP_ACK);
      tick(2);
      // D owns it dirty and answers a ReadOnce with the data it holds
      req(NX, 12'h2, `MHN_OP_READ_ONCE, a, 0);
      tick(2);
      snp_out(ND, 7'd5, `MHN_SNP_ONCE_FWD, a, NX, 12'h2);
      rsp_in(ND, 12'd5, `MHN_RSP_SNP_RESP_FWDED, `MHN_ST_UC, `MHN_ST_I);
      end_case();
    endtask

    // D's quarantine lands after R's data made the line whole, the pull's
    // lookup finds it, and R's Comp leaves before D's Comp NDERR
    task automatic case_pull_quarantine_race();
      bit [47:0] a = line_addr(52);
      bit [511:0] d1 = pattern(521);
      begin_case("WriteUniqueFullStash pulled by D as D's quarantine lands: R's Comp, then D's Comp NDERR");
      apb_wr(`MHN_REG_QUAR_THRESHOLD, 1);
      req(NX, 12'h1, `MHN_OP_WRITE_UNIQUE_FULL_STASH, a, 0, 1, 6, MA_SNP, 1, ND, 1);
      tick(2);
      rsp_out(NX, 12'h1, `MHN_RSP_DBID_RESP, 0, 7'd4);
      snp_out(ND, 7'd4, `MHN_SNP_MAKE_INVALID_STASH, a);
      rsp_in(ND, 12'd4, `MHN_RSP_SNP_RESP, `MHN_ST_I, 3'b001, 12'h44);
      dat_in(NX, 7'd4, `MHN_DAT_NON_COPY_BACK_WR_DATA, d1);
      rsp_in(ND, 12'hF30, `MHN_RSP_COMP_ACK);
      tick(4);
      rsp_out(NX, 12'h1, `MHN_RSP_COMP, `MHN_ST_I, 7'd4);
      rsp_out(ND, 12'h44, `MHN_RSP_COMP, `MHN_ST_I, 7'd4, `MHN_ERR_NDERR);
      axw(6'd0, a, d1);
      tick(3);
      bresp_in(6'd0);
      end_case();
    endtask

    // X's WriteUniqueFullStash to D arrives while D's release runs, and the
    // QUAR_STATUS read that shows the release done comes before the slice's
    // first message. The lookup may have found D still quarantined, so the
    // plain WriteUnique is legal. With late set the read comes before the
    // request, and the plain service is flagged.
    task automatic stash_target_release_edge(bit late);
      bit [47:0] a = line_addr(53);
      bit [511:0] d1 = pattern(531);
      if (late) begin_case("WriteUniqueFullStash to D served plain after D's release was seen done", "STASH");
      else begin_case("WriteUniqueFullStash to D served plain as D's release ends");
      apb_wr(`MHN_REG_QUAR_THRESHOLD, 1);
      rsp_in(ND, 12'hF30, `MHN_RSP_COMP_ACK);
      tick(8);
      apb_wr(`MHN_REG_QUAR_RELEASE, 3);
      tick(4);
      if (late) apb_rd(`MHN_REG_QUAR_STATUS, 0);
      req(NX, 12'h1, `MHN_OP_WRITE_UNIQUE_FULL_STASH, a, 0, 1, 6, MA_SNP, 1, ND, 1);
      if (!late) apb_rd(`MHN_REG_QUAR_STATUS, 0);
      tick(2);
      rsp_out(NX, 12'h1, `MHN_RSP_DBID_RESP, 0, 7'd4);
      dat_in(NX, 7'd4, `MHN_DAT_NON_COPY_BACK_WR_DATA, d1);
      tick(4);
      rsp_out(NX, 12'h1, `MHN_RSP_COMP, `MHN_ST_I, 7'd4);
      axw(6'd0, a, d1);
      tick(3);
      bresp_in(6'd0);
      end_case();
    endtask

    // A's StashOnceShared to D, served plain as D's release ends, and its
    // tracker entry taken by X's ReadOnce four cycles after the Comp
    task automatic stash_once_release_edge();
      bit [47:0] a = line_addr(54);
      bit [47:0] b = line_addr(55);
      begin_case("StashOnceShared to D served plain as D's release ends, its entry taken again at once");
      apb_wr(`MHN_REG_QUAR_THRESHOLD, 1);
      rsp_in(ND, 12'hF30, `MHN_RSP_COMP_ACK);
      tick(8);
      apb_wr(`MHN_REG_QUAR_RELEASE, 3);
      tick(4);
      req(NA, 12'h1, `MHN_OP_STASH_ONCE_SHARED, a, 0, 1, 6, MA_SNP, 1, ND, 1);
      apb_rd(`MHN_REG_QUAR_STATUS, 0);
      tick(2);
      rsp_out(NA, 12'h1, `MHN_RSP_COMP, `MHN_ST_I, 7'd4);
      tick(4);
      read_miss(NX, 12'h2, `MHN_OP_READ_ONCE, b, 7'd4, 6'd1, pattern(551), `MHN_ST_I, 0);
      end_case();
    endtask

    // C's ReadShared has its data when a stray CompAck quarantines C at
    // threshold 1. The quarantine lands within the log window and ends the
    // CompAck wait, so X's ReadOnce of the line may read memory before the
    // model's window has passed.
    task automatic compack_wait_ended_by_quarantine();
      bit [47:0] a = line_addr(56);
      bit [511:0] mem = pattern(561);
      begin_case("ReadOnce reads the line while the requester of the read before it is being quarantined");
      apb_wr(`MHN_REG_QUAR_THRESHOLD, 1);
      req(NC, 12'h1, `MHN_OP_READ_SHARED, a, 1);
      tick(3);
      ar(6'd1, a);
      tick(4);
      rdat(6'd1, mem);
      cdata(NC, 12'h1, 7'd4, `MHN_ST_SC, mem);
      rsp_in(NC, 12'hF30, `MHN_RSP_COMP_ACK);
      tick(8);
      req(NX, 12'h2, `MHN_OP_READ_ONCE, a, 0);
      tick(3);
      ar(6'd2, a);
      tick(4);
      rdat(6'd2, mem);
      cdata(NX, 12'h2, 7'd5, `MHN_ST_I, mem);
      end_case(0);
    endtask

    // D pulls X's WriteUniquePtlStash of bytes 0 to 7 and 16 to 31, and a
    // stray CompAck quarantines D while the make-whole read is out. The read
    // fails on beat 0 and the pull's second lookup refuses the pull, so the
    // line is posted as the plain WriteUniquePtl, with X's bytes strobed. With
    // whole set the slice writes the whole line instead, every chunk X did
    // not write poisoned, which is flagged.
    task automatic pull_refused_post(bit whole);
      bit [47:0] a = line_addr(72);
      bit [511:0] d1 = pattern(721);
      bit [511:0] junk = pattern(729);
      bit [63:0] be = 64'h0000_0000_FFFF_00FF;
      bit [511:0] merged;
      for (int i = 0; i < 64; i++) merged[i*8+:8] = be[i] ? d1[i*8+:8] : junk[i*8+:8];
      if (whole) begin_case("refused pull after a failed make-whole read writes the whole line", "MEMORY_WRITE");
      else begin_case("refused pull after a failed make-whole read posts X's bytes as the plain WriteUniquePtl");
      apb_wr(`MHN_REG_QUAR_THRESHOLD, 1);
      req(NX, 12'h1, `MHN_OP_WRITE_UNIQUE_PTL_STASH, a, 0, 1, 6, MA_SNP, 1, ND, 1);
      tick(2);
      rsp_out(NX, 12'h1, `MHN_RSP_DBID_RESP, 0, 7'd4);
      snp_out(ND, 7'd4, `MHN_SNP_UNIQUE_STASH, a);
      rsp_in(ND, 12'd4, `MHN_RSP_SNP_RESP, `MHN_ST_I, 3'b001, 12'h44);
      dat_in(NX, 7'd4, `MHN_DAT_NON_COPY_BACK_WR_DATA, d1, 0, be);
      ar(6'd1, a);
      rsp_in(ND, 12'hF30, `MHN_RSP_COMP_ACK);
      tick(70);
      rdat(6'd1, junk, 0, 2'b10, 2'b00);
      tick(3);
      rsp_out(NX, 12'h1, `MHN_RSP_COMP, `MHN_ST_I, 7'd4);
      rsp_out(ND, 12'h44, `MHN_RSP_COMP, `MHN_ST_I, 7'd4, `MHN_ERR_NDERR);
      if (whole) axw(6'd0, a, merged, '1, 8'hF2);
      else axw(6'd0, a, d1, be);
      tick(3);
      bresp_in(6'd0);
      end_case();
    endtask

    // D's WriteNoSnpFull has its DBIDResp when a stray CompAck quarantines D
    // at threshold 1, and D's beats come two and three cycles later. The
    // quarantine lands within the log window, so the slice may take both
    // beats (Comp OK, line written) or refuse the last one (QUARANTINED,
    // Comp NDERR, nothing written). Mode 0 reads the refusal and its record,
    // mode 1 the taken beats. Mode 2 writes the line after Comp NDERR, and
    // mode 3 logs the last beat as QUARANTINED after Comp OK, which are both
    // flagged.
    task automatic write_beats_as_quarantine_lands(int mode);
      bit [47:0] a = line_addr(57);
      bit [511:0] d1 = pattern(571);
      int c;
      int c_beat;
      case (mode)
        0: begin_case("WriteNoSnpFull beats as D's quarantine lands: last beat refused, Comp NDERR");
        1: begin_case("WriteNoSnpFull beats as D's quarantine lands: beats taken, Comp OK");
        2: begin_case("WriteNoSnpFull beats as D's quarantine lands: Comp NDERR, line written", "MEMORY_WRITE");
        default: begin_case("WriteNoSnpFull beats as D's quarantine lands: Comp OK, last beat logged", "LOG");
      endcase
      apb_wr(`MHN_REG_QUAR_THRESHOLD, 1);
      req(ND, 12'h1, `MHN_OP_WRITE_NO_SNP_FULL, a, 0, 1, 6, 4'b0000, 0);
      tick(2);
      rsp_out(ND, 12'h1, `MHN_RSP_DBID_RESP, 0, 7'd6);
      rsp_in(ND, 12'hF30, `MHN_RSP_COMP_ACK);
      c = t_cyc - 1;
      tick();
      dat_in(ND, 7'd6, `MHN_DAT_NON_COPY_BACK_WR_DATA, d1);
      c_beat = t_cyc - 1;
      tick(3);
      if (mode == 0 || mode == 2) rsp_out(ND, 12'h1, `MHN_RSP_COMP, `MHN_ST_I, 7'd6, `MHN_ERR_NDERR);
      else rsp_out(ND, 12'h1, `MHN_RSP_COMP, `MHN_ST_I, 7'd6);
      if (mode != 0) begin
        axw(6'd0, a, d1);
        tick(3);
        bresp_in(6'd0);
      end
      tick(20);
      apb_rd(`MHN_REG_LOG_W0, {10'd0, 7'd2, 7'd0, 1'b0, 2'd0, `MHN_FC_UNEXP_RSP});
      apb_rd(`MHN_REG_LOG_W1, {8'd0, 1'b1, ND, 12'hF30});
      apb_rd(`MHN_REG_LOG_W2, 0);
      apb_rd(`MHN_REG_LOG_W3, c + 3);
      apb_wr(`MHN_REG_LOG_POP, 0);
      apb_rd(`MHN_REG_LOG_W0, {10'd0, 7'd0, 7'd0, 1'b0, 2'd0, `MHN_FC_QUARANTINE});
      apb_rd(`MHN_REG_LOG_W1, {8'd0, 1'b1, ND, 12'h0});
      apb_rd(`MHN_REG_LOG_W2, 0);
      apb_rd(`MHN_REG_LOG_W3, c + 5);
      apb_wr(`MHN_REG_LOG_POP, 0);
      if (mode == 0 || mode == 3) begin
        apb_rd(`MHN_REG_LOG_W0, {10'd0, 7'(`MHN_DAT_NON_COPY_BACK_WR_DATA), 7'd0, 1'b0, 2'd0, `MHN_FC_QUARANTINED});
        apb_rd(`MHN_REG_LOG_W1, {8'd0, 1'b1, ND, 12'd6});
        apb_rd(`MHN_REG_LOG_W2, 0);
        apb_rd(`MHN_REG_LOG_W3, c_beat + 5);
        apb_wr(`MHN_REG_LOG_POP, 0);
      end
      end_case();
    endtask

    task automatic case_write_data_timeout();
      bit [47:0] a = line_addr(10);
      int c;
      begin_case("WriteNoSnpFull data never arrives: Comp NDERR, node quarantined");
      req(NX, 12'h1, `MHN_OP_WRITE_NO_SNP_FULL, a, 0, 1, 6, 4'b0000, 0);
      tick(2);
      c = t_cyc;
      rsp_out(NX, 12'h1, `MHN_RSP_DBID_RESP, 0, 7'd6);
      while (t_cyc < c + 64 + 3) tick();
      rsp_out(NX, 12'h1, `MHN_RSP_COMP, `MHN_ST_I, 7'd6, `MHN_ERR_NDERR);
      tick(70);
      apb_rd(`MHN_REG_QUAR_STATUS, 32'h1_0000);
      apb_rd(`MHN_REG_CLASS_COUNT + 4 * `MHN_FC_WDATA_TIMEOUT, 1);
      end_case();
    endtask

    // ILLEGAL SEQUENCES

    task automatic bad_data();
      bit [47:0] a = line_addr(20);
      bit [511:0] d1 = pattern(201);
      begin_case("CompData with a wrong byte", "DATA");
      req(NA, 12'h1, `MHN_OP_READ_SHARED, a, 1);
      tick(3);
      ar(6'd3, a);
      tick(3);
      rdat(6'd3, d1);
      cdata(NA, 12'h1, 7'd5, `MHN_ST_UC, d1 ^ 512'h100);
      end_case();
    endtask

    task automatic bad_grant();
      bit [47:0] a = line_addr(21);
      begin_case("UC granted to an untrusted node on ReadShared", "GRANT");
      read_miss(NC, 12'h1, `MHN_OP_READ_SHARED, a, 7'd5, 6'd3, pattern(211), `MHN_ST_UC);
      end_case();
    endtask

    task automatic bad_missing_snoop();
      bit [47:0] a = line_addr(22);
      begin_case("ReadUnique completes without snooping the owner", "ORDER");
      read_miss(NA, 12'h1, `MHN_OP_READ_UNIQUE, a, 7'd1, 6'd1, pattern(221), `MHN_ST_UC);
      req(NB, 12'h2, `MHN_OP_READ_UNIQUE, a, 1);
      tick(3);
      cdata(NB, 12'h2, 7'd2, `MHN_ST_UC, pattern(221));
      end_case();
    endtask

    task automatic bad_snoop_target();
      bit [47:0] a = line_addr(23);
      begin_case("snoop to a node not in the filter", "SNOOP_TARGET");
      read_miss(NA, 12'h1, `MHN_OP_READ_UNIQUE, a, 7'd1, 6'd1, pattern(231), `MHN_ST_UC);
      req(NB, 12'h2, `MHN_OP_READ_UNIQUE, a, 1);
      tick(3);
      snp_out(NA, 7'd2, `MHN_SNP_UNIQUE_FWD, a, NB, 12'h2);
      snp_out(ND, 7'd2, `MHN_SNP_UNIQUE, a);
      end_case();
    endtask

    task automatic bad_fwd_untrusted();
      bit [47:0] a = line_addr(24);
      begin_case("forwarding snoop to an untrusted owner", "SNOOP_OP");
      read_miss(NC, 12'h1, `MHN_OP_READ_UNIQUE, a, 7'd1, 6'd1, pattern(241), `MHN_ST_UC);
      req(NA, 12'h2, `MHN_OP_READ_SHARED, a, 1);
      tick(3);
      snp_out(NC, 7'd2, `MHN_SNP_SHARED_FWD, a, NA, 12'h2);
      end_case();
    endtask

    task automatic bad_not_outstanding();
      begin_case("Comp for a request never sent", "NOT_OUTSTANDING");
      rsp_out(NA, 12'h77, `MHN_RSP_COMP, `MHN_ST_I, 7'd3);
      end_case();
    endtask

    task automatic bad_second_completion();
      bit [47:0] a = line_addr(25);
      begin_case("Evict completed twice", "NOT_OUTSTANDING");
      req(NA, 12'h1, `MHN_OP_EVICT, a, 0);
      tick(2);
      rsp_out(NA, 12'h1, `MHN_RSP_COMP, `MHN_ST_I, 7'd3);
      rsp_out(NA, 12'h1, `MHN_RSP_COMP, `MHN_ST_I, 7'd3);
      end_case();
    endtask

    task automatic bad_dup_beat();
      bit [47:0] a = line_addr(26);
      bit [511:0] d1 = pattern(261);
      begin_case("CompData beat 0 sent twice", "DUPLICATE");
      req(NX, 12'h1, `MHN_OP_READ_NO_SNP, a, 0, 1, 6, 4'b0000, 0);
      tick(3);
      ar(6'd3, a);
      tick(3);
      rdat(6'd3, d1);
      v.m_dat_flitv = 1;
      v.m_dat_flit = dat_flit(NX, HOME, 12'h1, `MHN_DAT_COMP_DATA, 0, d1, 0, 7'd4, '1, 0, 0, 0, HOME);
      tick();
      v.m_dat_flitv = 1;
      v.m_dat_flit = dat_flit(NX, HOME, 12'h1, `MHN_DAT_COMP_DATA, 0, d1, 0, 7'd4, '1, 0, 0, 0, HOME);
      tick();
      end_case();
    endtask

    task automatic bad_reject_response();
      bit [47:0] a = line_addr(27);
      begin_case("reserved opcode answered with DBIDResp", "REJECT");
      req(NA, 12'h1, 7'h7F, a, 0);
      tick(2);
      rsp_out(NA, 12'h1, `MHN_RSP_DBID_RESP, 0, 7'd3);
      end_case();
    endtask

    task automatic bad_memory_write();
      bit [47:0] a = line_addr(28);
      bit [511:0] d1 = pattern(281);
      bit [511:0] d2 = pattern(282);
      begin_case("written-back data corrupted on AXI", "MEMORY_WRITE");
      read_miss(NA, 12'h1, `MHN_OP_READ_UNIQUE, a, 7'd1, 6'd1, d1, `MHN_ST_UC);
      req(NA, 12'h2, `MHN_OP_WRITE_BACK_FULL, a, 0);
      tick(2);
      rsp_out(NA, 12'h2, `MHN_RSP_COMP_DBID_RESP, `MHN_ST_I, 7'd2);
      dat_in(NA, 7'd2, `MHN_DAT_COPY_BACK_WR_DATA, d2, `MHN_ST_UC_PD);
      axw(6'd2, a, d2 ^ (512'h1 << 300));
      bresp_in(6'd2);
      end_case();
    endtask

    task automatic bad_read_passes_write();
      bit [47:0] a = line_addr(29);
      bit [511:0] d1 = pattern(291);
      bit [511:0] d2 = pattern(292);
      begin_case("memory read of a line whose posted write has no B", "MEMORY_ORDER");
      read_miss(NA, 12'h1, `MHN_OP_READ_UNIQUE, a, 7'd1, 6'd1, d1, `MHN_ST_UC);
      req(NA, 12'h2, `MHN_OP_WRITE_BACK_FULL, a, 0);
      tick(2);
      rsp_out(NA, 12'h2, `MHN_RSP_COMP_DBID_RESP, `MHN_ST_I, 7'd2);
      dat_in(NA, 7'd2, `MHN_DAT_COPY_BACK_WR_DATA, d2, `MHN_ST_UC_PD);
      req(NX, 12'h3, `MHN_OP_READ_ONCE, a, 0);
      tick(2);
      ar(6'd5, a);
      end_case();
    endtask

    task automatic bad_order();
      bit [47:0] a = line_addr(30);
      bit [511:0] d1 = pattern(301);
      begin_case("younger request to a line served before the older one released", "ORDER");
      req(NA, 12'h1, `MHN_OP_READ_SHARED, a, 1);
      req(NB, 12'h2, `MHN_OP_READ_SHARED, a, 1);
      tick(2);
      ar(6'd1, a);
      tick(2);
      rdat(6'd1, d1);
      cdata(NB, 12'h2, 7'd2, `MHN_ST_SC, d1);
      end_case();
    endtask

    task automatic bad_log_record();
      bit [47:0] a = line_addr(31);
      int c;
      begin_case("log record with the wrong class", "LOG");
      req(NX, 12'h33, `MHN_OP_READ_SHARED, a, 1);
      c = t_cyc - 1;
      tick(2);
      rsp_out(NX, 12'h33, `MHN_RSP_COMP, `MHN_ST_I, 0, `MHN_ERR_NDERR);
      apb_rd(`MHN_REG_LOG_W0, {a[47:38], `MHN_OP_READ_SHARED, 7'd0, 1'b0, 2'd0, `MHN_FC_BAD_OPCODE});
      apb_rd(`MHN_REG_LOG_W1, {8'd0, 1'b1, NX, 12'h33});
      apb_rd(`MHN_REG_LOG_W2, a[37:6]);
      apb_rd(`MHN_REG_LOG_W3, c + 3);
      apb_wr(`MHN_REG_LOG_POP, 0);
      end_case();
    endtask

    task automatic bad_log_late();
      bit [47:0] a = line_addr(32);
      int c;
      begin_case("log record written 70 cycles after the fault", "LOG");
      req(NX, 12'h33, `MHN_OP_READ_SHARED, a, 1);
      c = t_cyc - 1;
      tick(2);
      rsp_out(NX, 12'h33, `MHN_RSP_COMP, `MHN_ST_I, 0, `MHN_ERR_NDERR);
      tick(80);
      apb_rd(`MHN_REG_LOG_W0, {a[47:38], `MHN_OP_READ_SHARED, 7'd0, 1'b0, 2'd0, `MHN_FC_BAD_ATTR});
      apb_rd(`MHN_REG_LOG_W1, {8'd0, 1'b1, NX, 12'h33});
      apb_rd(`MHN_REG_LOG_W2, a[37:6]);
      apb_rd(`MHN_REG_LOG_W3, c + 70);
      apb_wr(`MHN_REG_LOG_POP, 0);
      end_case();
    endtask

    task automatic bad_log_missing();
      bit [47:0] a = line_addr(33);
      begin_case("fault never logged", "LOG_MISSING");
      req(NX, 12'h33, `MHN_OP_READ_SHARED, a, 1);
      tick(2);
      rsp_out(NX, 12'h33, `MHN_RSP_COMP, `MHN_ST_I, 0, `MHN_ERR_NDERR);
      tick(80);
      apb_rd(`MHN_REG_LOG_STATUS, 0);
      mdl.end_checks();
      end_case();
    endtask

    task automatic bad_progress();
      bit [47:0] a = line_addr(34);
      begin_case("request never completed", "PROGRESS");
      req(NX, 12'h1, `MHN_OP_READ_ONCE, a, 0);
      tick(4100);
      end_case();
    endtask

    task automatic bad_retry();
      bit [47:0] a = line_addr(35);
      begin_case("RetryAck with no resource shortage", "RETRY");
      req(NX, 12'h1, `MHN_OP_READ_ONCE, a, 0);
      tick(2);
      rsp_out(NX, 12'h1, `MHN_RSP_RETRY_ACK);
      end_case();
    endtask

    // Three requests ahead and a read released 20 cycles earlier: below the
    // cap, and no atomic in the window
    task automatic bad_retry_after_release();
      bit [47:0] a = line_addr(36);
      begin_case("RetryAck below the chain cap after a read has released", "RETRY");
      read_miss(NX, 12'h1, `MHN_OP_READ_ONCE, a, 7'd1, 6'd1, pattern(361), `MHN_ST_I, 0);
      tick(20);
      for (int i = 0; i < 4; i++) req(NX, 12'(2 + i), `MHN_OP_READ_ONCE, a, 0);
      tick(1);
      rsp_out(NX, 12'h5, `MHN_RSP_RETRY_ACK);
      end_case();
    endtask

    // With 81 requests open a RetryAck for entries is allowed while a
    // release sweep may run, and flagged without one
    task automatic retry_entries_sweep(bit sweep);
      if (sweep) begin_case("RetryAck for entries with 81 requests open while a release sweep may run");
      else begin_case("RetryAck for entries with 81 requests open and no release sweep", "RETRY");
      if (sweep) begin
        apb_wr(`MHN_REG_QUAR_THRESHOLD, 1);
        rsp_in(NA, 12'hE41, `MHN_RSP_COMP_ACK);
        tick(8);
        apb_wr(`MHN_REG_QUAR_RELEASE, 0);
      end
      for (int i = 0; i < 81; i++) req(NX, 12'(16 + i), `MHN_OP_READ_ONCE, line_addr(100 + i), 0);
      tick(2);
      rsp_out(NX, 12'd96, `MHN_RSP_RETRY_ACK);
      end_case(0);
    endtask

    task automatic bad_atomic_result();
      bit [47:0] a = line_addr(36);
      bit [511:0] d1 = pattern(361);
      bit [511:0] d2;
      begin_case("AtomicStore SMAX stores the smaller value", "MEMORY_WRITE");
      d1[31:0] = 32'h7FFF_FFF0;
      req(NX, 12'h1, `MHN_OP_ATOMIC_STORE | `MHN_AOP_SMAX, a, 0, 1, 3'd2);
      tick(2);
      rsp_out(NX, 12'h1, `MHN_RSP_DBID_RESP, 0, 7'd3);
      dat_in(NX, 7'd3, `MHN_DAT_NON_COPY_BACK_WR_DATA, {480'd0, 32'h8000_0001}, 0, 64'hF, 0, 0, 0);
      ar(6'd3, a);
      tick(2);
      rdat(6'd3, d1);
      d2 = d1;
      d2[31:0] = 32'h8000_0001;
      axw(6'd4, a, d2);
      rsp_out(NX, 12'h1, `MHN_RSP_COMP, `MHN_ST_I, 7'd3);
      bresp_in(6'd4);
      end_case();
    endtask

    task automatic bad_link();
      begin_case("RSP flit with no link credit", "LINK");
      give_out_credits = 0;
      out_ret = '{0, 0, 0};
      for (int i = 0; i < 16; i++) rsp_out(NX, 12'd0, `MHN_RSP_PCRD_GRANT);
      give_out_credits = 1;
      end_case();
    endtask

    task automatic bad_romi_data();
      bit [47:0] a = line_addr(37);
      bit [511:0] d1 = pattern(371);
      bit [511:0] d9 = pattern(379);
      begin_case("discarded dirty data returned to a later reader", "DATA");
      read_miss(NA, 12'h1, `MHN_OP_READ_UNIQUE, a, 7'd1, 6'd1, d1, `MHN_ST_UC);
      req(NX, 12'h2, `MHN_OP_READ_ONCE_MAKE_INV, a, 0);
      tick(2);
      snp_out(NA, 7'd2, `MHN_SNP_UNIQUE, a);
      dat_in(NA, 7'd2, `MHN_DAT_SNP_RESP_DATA, d9, `MHN_ST_I_PD);
      cdata(NX, 12'h2, 7'd2, `MHN_ST_I, d9);
      req(NX, 12'h3, `MHN_OP_READ_ONCE, a, 0);
      tick(2);
      cdata(NX, 12'h3, 7'd3, `MHN_ST_I, d9);
      end_case();
    endtask

    task automatic bad_dirty_claim_written();
      bit [47:0] a = line_addr(38);
      bit [511:0] d1 = pattern(381);
      bit [511:0] d2 = pattern(382);
      begin_case("non-owner's copy-back data written to memory", "MEMORY_WRITE");
      read_miss(NA, 12'h1, `MHN_OP_READ_UNIQUE, a, 7'd1, 6'd1, d1, `MHN_ST_UC);
      req(NB, 12'h2, `MHN_OP_WRITE_BACK_FULL, a, 0);
      tick(2);
      rsp_out(NB, 12'h2, `MHN_RSP_COMP_DBID_RESP, `MHN_ST_I, 7'd2);
      dat_in(NB, 7'd2, `MHN_DAT_COPY_BACK_WR_DATA, d2, `MHN_ST_UC_PD);
      axw(6'd2, a, d2);
      bresp_in(6'd2);
      end_case();
    endtask

    task automatic bad_grant_unowed();
      begin_case("PCrdGrant to a source owed nothing", "CREDIT");
      rsp_out(NA, 12'd0, `MHN_RSP_PCRD_GRANT);
      end_case();
    endtask

    task automatic bad_unclassified_read();
      bit [47:0] a = line_addr(39);
      begin_case("memory read nobody asked for", "UNCLASSIFIED");
      ar(6'd1, a);
      rdat(6'd1, pattern(391));
      end_case();
    endtask

    task automatic bad_owner_answer_forwarded();
      bit [47:0] a = line_addr(40);
      bit [511:0] d1 = pattern(401);
      bit [511:0] d2 = pattern(402);
      begin_case("owner's answer outside its set, its data forwarded anyway", "POISON");
      read_miss(NA, 12'h1, `MHN_OP_READ_UNIQUE, a, 7'd1, 6'd1, d1, `MHN_ST_UC);
      req(NB, 12'h2, `MHN_OP_READ_SHARED, a, 1);
      tick(2);
      snp_out(NA, 7'd2, `MHN_SNP_SHARED_FWD, a, NB, 12'h2);
      // UC is not a final state SnpShared allows
      dat_in(NA, 7'd2, `MHN_DAT_SNP_RESP_DATA, d2, `MHN_ST_UC);
      cdata(NB, 12'h2, 7'd2, `MHN_ST_SC, d2);
      end_case();
    endtask

    task automatic bad_completion_kind();
      bit [47:0] a = line_addr(41);
      begin_case("dataless Comp for a read", "COMPLETION");
      req(NX, 12'h1, `MHN_OP_READ_ONCE, a, 0);
      tick(2);
      rsp_out(NX, 12'h1, `MHN_RSP_COMP, `MHN_ST_I, 7'd3);
      end_case();
    endtask

    task automatic bad_wdata_timeout_ok();
      bit [47:0] a = line_addr(42);
      int c;
      begin_case("write data timeout answered with RespErr OK", "RESPERR");
      req(NX, 12'h1, `MHN_OP_WRITE_NO_SNP_FULL, a, 0, 1, 6, 4'b0000, 0);
      tick(2);
      c = t_cyc;
      rsp_out(NX, 12'h1, `MHN_RSP_DBID_RESP, 0, 7'd6);
      while (t_cyc < c + 64 + 3) tick();
      rsp_out(NX, 12'h1, `MHN_RSP_COMP, `MHN_ST_I, 7'd6, `MHN_ERR_OK);
      end_case();
    endtask

    task automatic bad_stash_wrong_target();
      bit [47:0] a = line_addr(43);
      begin_case("stash snoop to a node other than the stash target", "SNOOP_TARGET");
      req(NX, 12'h1, `MHN_OP_STASH_ONCE_SHARED, a, 0, 1, 6, MA_SNP, 1, NB, 1);
      tick(2);
      rsp_out(NX, 12'h1, `MHN_RSP_COMP, `MHN_ST_I, 7'd8);
      snp_out(ND, 7'd8, `MHN_SNP_STASH_SHARED, a);
      end_case();
    endtask

    task automatic bad_persist_early();
      bit [47:0] a = line_addr(44);
      bit [511:0] d1 = pattern(441);
      bit [511:0] d2 = pattern(442);
      begin_case("Persist before the B of the write it waits for", "ORDER");
      read_miss(NA, 12'h1, `MHN_OP_READ_UNIQUE, a, 7'd1, 6'd1, d1, `MHN_ST_UC);
      req(NX, 12'h2, `MHN_OP_CLEAN_SHARED_PERSIST_SEP, a, 0);
      tick(2);
      snp_out(NA, 7'd2, `MHN_SNP_CLEAN_SHARED, a);
      dat_in(NA, 7'd2, `MHN_DAT_SNP_RESP_DATA, d2, `MHN_ST_SC_PD);
      rsp_out(NX, 12'h2, `MHN_RSP_COMP, `MHN_ST_I, 7'd2);
      rsp_out(NX, 12'h2, `MHN_RSP_PERSIST);
      end_case();
    endtask

    // The error B comes after the persist's snoop, so it must count
    task automatic bad_persist_err_ok();
      bit [47:0] a = line_addr(46);
      bit [511:0] d1 = pattern(461);
      bit [511:0] d2 = pattern(462);
      begin_case("CleanSharedPersist answers OK after an error B that came after its snoop", "RESPERR");
      read_miss(NA, 12'h1, `MHN_OP_READ_SHARED, a, 7'd1, 6'd1, d1, `MHN_ST_UC);
      req(NX, 12'h2, `MHN_OP_WRITE_NO_SNP_FULL, a, 0, 1, 6, 4'b0000, 0);
      tick(2);
      rsp_out(NX, 12'h2, `MHN_RSP_DBID_RESP, 0, 7'd6);
      dat_in(NX, 7'd6, `MHN_DAT_NON_COPY_BACK_WR_DATA, d2);
      tick(1);
      axw(6'd6, a, d2);
      rsp_out(NX, 12'h2, `MHN_RSP_COMP, `MHN_ST_I, 7'd6);
      req(NX, 12'h3, `MHN_OP_CLEAN_SHARED_PERSIST, a, 0);
      tick(2);
      snp_out(NA, 7'd7, `MHN_SNP_CLEAN_SHARED, a);
      tick(2);
      rsp_in(NA, 12'd7, `MHN_RSP_SNP_RESP, `MHN_ST_SC);
      tick(2);
      bresp_in(6'd6, 2'b10);
      tick(2);
      rsp_out(NX, 12'h3, `MHN_RSP_COMP, `MHN_ST_I, 7'd7, `MHN_ERR_OK);
      end_case();
    endtask

    // D is quarantined by its own write data timeout after its DataPull and
    // before R's data makes the offered line whole
    task automatic bad_pull_to_quarantined();
      bit [47:0] a = line_addr(47);
      bit [511:0] d1 = pattern(471);
      int c;
      begin_case("CompData to a stashee quarantined before its pull's second lookup", "COMPLETION");
      req(ND, 12'h5, `MHN_OP_WRITE_NO_SNP_FULL, line_addr(48), 0, 1, 6, 4'b0000, 0);
      tick(2);
      c = t_cyc;
      rsp_out(ND, 12'h5, `MHN_RSP_DBID_RESP, 0, 7'd5);
      tick(6);
      req(NX, 12'h1, `MHN_OP_WRITE_UNIQUE_FULL_STASH, a, 0, 1, 6, MA_SNP, 1, ND, 1);
      tick(2);
      rsp_out(NX, 12'h1, `MHN_RSP_DBID_RESP, 0, 7'd4);
      snp_out(ND, 7'd4, `MHN_SNP_MAKE_INVALID_STASH, a);
      rsp_in(ND, 12'd4, `MHN_RSP_SNP_RESP, `MHN_ST_I, 3'b001, 12'h44);
      while (t_cyc < c + 64 + 3) tick();
      dat_in(NX, 7'd4, `MHN_DAT_NON_COPY_BACK_WR_DATA, d1);
      tick(2);
      cdata(ND, 12'h44, 7'd4, `MHN_ST_UC_PD, d1);
      end_case();
    endtask

    // R's Comp before any CompData shows the pull was refused, so a later
    // CompData to the quarantined stashee is illegal
    task automatic bad_pull_after_refusal();
      bit [47:0] a = line_addr(53);
      bit [511:0] d1 = pattern(531);
      begin_case("CompData to a quarantined stashee after R's Comp of its WriteUniqueFullStash", "COMPLETION");
      apb_wr(`MHN_REG_QUAR_THRESHOLD, 1);
      req(NX, 12'h1, `MHN_OP_WRITE_UNIQUE_FULL_STASH, a, 0, 1, 6, MA_SNP, 1, ND, 1);
      tick(2);
      rsp_out(NX, 12'h1, `MHN_RSP_DBID_RESP, 0, 7'd4);
      snp_out(ND, 7'd4, `MHN_SNP_MAKE_INVALID_STASH, a);
      rsp_in(ND, 12'd4, `MHN_RSP_SNP_RESP, `MHN_ST_I, 3'b001, 12'h44);
      dat_in(NX, 7'd4, `MHN_DAT_NON_COPY_BACK_WR_DATA, d1);
      rsp_in(ND, 12'hF30, `MHN_RSP_COMP_ACK);
      tick(4);
      rsp_out(NX, 12'h1, `MHN_RSP_COMP, `MHN_ST_I, 7'd4);
      cdata(ND, 12'h44, 7'd4, `MHN_ST_UC_PD, d1);
      end_case();
    endtask

    task automatic bad_lost_write();
      bit [47:0] a = line_addr(45);
      bit [511:0] d1 = pattern(451);
      begin_case("posted write never reaches memory", "LOST_WRITE");
      read_miss(NA, 12'h1, `MHN_OP_READ_UNIQUE, a, 7'd1, 6'd1, d1, `MHN_ST_UC);
      req(NA, 12'h2, `MHN_OP_WRITE_BACK_FULL, a, 0);
      tick(2);
      rsp_out(NA, 12'h2, `MHN_RSP_COMP_DBID_RESP, `MHN_ST_I, 7'd2);
      dat_in(NA, 7'd2, `MHN_DAT_COPY_BACK_WR_DATA, pattern(452), `MHN_ST_UC_PD);
      tick(10);
      mdl.end_checks();
      end_case();
    endtask

    task automatic case_back_invalidation();
      bit [47:0] a = line_addr(11);
      bit [511:0] d1 = pattern(111);
      bit [511:0] d2 = pattern(112);
      begin_case("back-invalidation of an owned line, then a miss");
      read_miss(NA, 12'h1, `MHN_OP_READ_UNIQUE, a, 7'd1, 6'd1, d1, `MHN_ST_UC);
      snp_out(NA, 7'd40, `MHN_SNP_CLEAN_INVALID, a);
      tick(2);
      dat_in(NA, 7'd40, `MHN_DAT_SNP_RESP_DATA, d2, `MHN_ST_I_PD);
      axw(6'd2, a, d2);
      tick(2);
      bresp_in(6'd2);
      read_miss(NA, 12'h2, `MHN_OP_READ_SHARED, a, 7'd3, 6'd3, d2, `MHN_ST_UC);
      end_case();
    endtask

    task automatic case_bi_before_cmo();
      bit [47:0] a = line_addr(12);
      bit [511:0] d1 = pattern(121);
      bit [511:0] d2 = pattern(122);
      begin_case("back-invalidation enters ahead of a waiting CleanInvalid");
      read_miss(NA, 12'h1, `MHN_OP_READ_UNIQUE, a, 7'd1, 6'd1, d1, `MHN_ST_UC);
      req(NX, 12'h2, `MHN_OP_CLEAN_INVALID, a, 0);
      // the victim's snoop looks like the CleanInvalid's own
      snp_out(NA, 7'd41, `MHN_SNP_CLEAN_INVALID, a);
      tick(2);
      dat_in(NA, 7'd41, `MHN_DAT_SNP_RESP_DATA, d2, `MHN_ST_I_PD);
      axw(6'd2, a, d2);
      tick(2);
      // the CleanInvalid finds the line absent and completes on its own tracker
      rsp_out(NX, 12'h2, `MHN_RSP_COMP, `MHN_ST_I, 7'd2);
      bresp_in(6'd2);
      end_case();
    endtask

    task automatic case_copyback_crosses_snoop();
      bit [47:0] a = line_addr(13);
      bit [511:0] d1 = pattern(131);
      bit [511:0] d2 = pattern(132);
      begin_case("WriteBack behind a ReadUnique that takes the dirty data");
      read_miss(NA, 12'h1, `MHN_OP_READ_UNIQUE, a, 7'd1, 6'd1, d1, `MHN_ST_UC);
      req(NB, 12'h2, `MHN_OP_READ_UNIQUE, a, 1);
      req(NA, 12'h3, `MHN_OP_WRITE_BACK_FULL, a, 0);
      tick(1);
      snp_out(NA, 7'd2, `MHN_SNP_UNIQUE_FWD, a, NB, 12'h2);
      dat_in(NA, 7'd2, `MHN_DAT_SNP_RESP_DATA, d2, `MHN_ST_I_PD);
      cdata(NB, 12'h2, 7'd2, `MHN_ST_UC_PD, d2);
      rsp_in(NB, 12'd2, `MHN_RSP_COMP_ACK);
      tick(2);
      rsp_out(NA, 12'h3, `MHN_RSP_COMP_DBID_RESP, `MHN_ST_I, 7'd3);
      dat_in(NA, 7'd3, `MHN_DAT_COPY_BACK_WR_DATA, pattern(133), `MHN_ST_I);
      tick(4);
      // B owns the line dirty; a ReadOnce is forwarded to B
      req(NX, 12'h4, `MHN_OP_READ_ONCE, a, 0);
      tick(2);
      snp_out(NB, 7'd4, `MHN_SNP_ONCE_FWD, a, NX, 12'h4);
      rsp_in(NB, 12'd4, `MHN_RSP_SNP_RESP_FWDED, `MHN_ST_UC, `MHN_ST_I);
      end_case();
    endtask

    task automatic case_atomic_compare();
      bit [47:0] a = line_addr(14);
      bit [511:0] d1 = pattern(141);
      bit [511:0] d2;
      bit [511:0] op;
      begin_case("AtomicCompare of 8 bytes: equal, then not equal");
      read_miss(NX, 12'h1, `MHN_OP_READ_ONCE, a, 7'd1, 6'd1, d1, `MHN_ST_I, 0);
      // N = 16 at PA 32: compare value at 32 to 39, swap value at 40 to 47
      op = '0;
      op[32*8+:64] = d1[32*8+:64];
      op[40*8+:64] = 64'h0123_4567_89AB_CDEF;
      req(NX, 12'h2, `MHN_OP_ATOMIC_COMPARE, a + 32, 0, 1, 3'd4);
      tick(2);
      rsp_out(NX, 12'h2, `MHN_RSP_DBID_RESP, 0, 7'd2);
      dat_in(NX, 7'd2, `MHN_DAT_NON_COPY_BACK_WR_DATA, op, 0, 64'hFFFF << 32, 0, 0, 1);
      ar(6'd2, a);
      tick(2);
      rdat(6'd2, d1);
      cdata(NX, 12'h2, 7'd2, `MHN_ST_I, d1);
      d2 = d1;
      d2[32*8+:64] = 64'h0123_4567_89AB_CDEF;
      axw(6'd3, a, d2);
      bresp_in(6'd3);
      op[32*8+:64] = 64'd7;
      req(NX, 12'h3, `MHN_OP_ATOMIC_COMPARE, a + 32, 0, 1, 3'd4);
      tick(2);
      rsp_out(NX, 12'h3, `MHN_RSP_DBID_RESP, 0, 7'd3);
      ar(6'd4, a);
      tick(2);
      rdat(6'd4, d2);
      cdata(NX, 12'h3, 7'd3, `MHN_ST_I, d2);
      dat_in(NX, 7'd3, `MHN_DAT_NON_COPY_BACK_WR_DATA, op, 0, 64'hFFFF << 32, 0, 0, 1);
      tick(2);
      axw(6'd5, a, d2);
      bresp_in(6'd5);
      end_case();
    endtask

    task automatic case_rejections();
      bit [47:0] a = line_addr(15);
      bit [47:0] other;
      bit [31:0] w;
      int c[4];
      begin_case("rejections: unknown source, reserved stash bits, foreign address, no credit");
      // a line homed on another slice
      other = a ^ 48'h40;
      c[0] = t_cyc;
      req(11'h7FE, 12'h1, `MHN_OP_READ_ONCE, a, 0);
      c[1] = t_cyc;
      req(NX, 12'h2, `MHN_OP_STASH_ONCE_SHARED, a, 0, 1, 6, MA_SNP, 1, 0, 0, 0, 1);
      c[2] = t_cyc;
      req(NX, 12'h3, `MHN_OP_READ_ONCE, other, 0);
      c[3] = t_cyc;
      req(NA, 12'h4, `MHN_OP_READ_SHARED, a, 1, 0);
      rsp_out(11'h7FE, 12'h1, `MHN_RSP_COMP, `MHN_ST_I, 0, `MHN_ERR_NDERR);
      rsp_out(NX, 12'h2, `MHN_RSP_COMP, `MHN_ST_I, 0, `MHN_ERR_NDERR);
      rsp_out(NX, 12'h3, `MHN_RSP_COMP, `MHN_ST_I, 0, `MHN_ERR_NDERR);
      rsp_out(NA, 12'h4, `MHN_RSP_COMP, `MHN_ST_I, 0, `MHN_ERR_NDERR);
      apb_rd(`MHN_REG_LOG_STATUS, 4);
      w = {a[47:38], `MHN_OP_READ_ONCE, 7'd0, 1'b0, 2'd0, `MHN_FC_UNKNOWN_SRC};
      log_rec(w, {8'd0, 1'b1, 11'h7FE, 12'h1}, a[37:6], c[0] + 2);
      w = {a[47:38], `MHN_OP_STASH_ONCE_SHARED, 7'd0, 1'b0, 2'd0, `MHN_FC_BAD_STASH};
      log_rec(w, {8'd0, 1'b1, NX, 12'h2}, a[37:6], c[1] + 2);
      w = {other[47:38], `MHN_OP_READ_ONCE, 7'd0, 1'b0, 2'd0, `MHN_FC_BAD_ADDR};
      log_rec(w, {8'd0, 1'b1, NX, 12'h3}, other[37:6], c[2] + 2);
      w = {a[47:38], `MHN_OP_READ_SHARED, 7'd0, 1'b0, 2'd0, `MHN_FC_NO_CREDIT};
      log_rec(w, {8'd0, 1'b1, NA, 12'h4}, a[37:6], c[3] + 2);
      apb_rd(`MHN_REG_LOG_STATUS, 0);
      apb_rd(`MHN_REG_NODE_FAULTS + 4 * 16, 2);
      apb_rd(`MHN_REG_NODE_FAULTS + 0, 1);
      end_case();
    endtask

    task automatic log_rec(bit [31:0] w0, bit [31:0] w1, bit [31:0] w2, bit [31:0] w3);
      apb_rd(`MHN_REG_LOG_W0, w0);
      apb_rd(`MHN_REG_LOG_W1, w1);
      apb_rd(`MHN_REG_LOG_W2, w2);
      apb_rd(`MHN_REG_LOG_W3, w3);
      apb_wr(`MHN_REG_LOG_POP, 0);
    endtask

    task automatic bad_unique_fwd_with_sharers();
      bit [47:0] a = line_addr(46);
      bit [511:0] d1 = pattern(461);
      begin_case("SnpUniqueFwd to the owner while a sharer exists", "SNOOP_OP");
      read_miss(NA, 12'h1, `MHN_OP_READ_SHARED, a, 7'd1, 6'd1, d1, `MHN_ST_UC);
      req(NB, 12'h2, `MHN_OP_READ_SHARED, a, 1);
      tick(2);
      snp_out(NA, 7'd2, `MHN_SNP_SHARED_FWD, a, NB, 12'h2);
      rsp_in(NA, 12'd2, `MHN_RSP_SNP_RESP_FWDED, `MHN_ST_SC, `MHN_ST_SC);
      rsp_in(NB, 12'd2, `MHN_RSP_COMP_ACK);
      req(ND, 12'h3, `MHN_OP_READ_UNIQUE, a, 1);
      tick(2);
      snp_out(NA, 7'd3, `MHN_SNP_UNIQUE_FWD, a, ND, 12'h3);
      end_case();
    endtask

    task automatic bad_compare_result();
      bit [47:0] a = line_addr(47);
      bit [511:0] d1 = pattern(471);
      bit [511:0] op;
      begin_case("AtomicCompare swaps although the values differ", "MEMORY_WRITE");
      op = '0;
      op[0+:32] = ~d1[0+:32];
      op[32+:32] = 32'h1111_2222;
      req(NX, 12'h2, `MHN_OP_ATOMIC_COMPARE, a, 0, 1, 3'd3);
      tick(2);
      rsp_out(NX, 12'h2, `MHN_RSP_DBID_RESP, 0, 7'd2);
      dat_in(NX, 7'd2, `MHN_DAT_NON_COPY_BACK_WR_DATA, op, 0, 64'hFF, 0, 0, 0);
      ar(6'd2, a);
      tick(2);
      rdat(6'd2, d1);
      cdata(NX, 12'h2, 7'd2, `MHN_ST_I, d1);
      op = d1;
      op[0+:32] = 32'h1111_2222;
      axw(6'd3, a, op);
      end_case();
    endtask

    task automatic bad_early_credit();
      begin_case("input credit granted during the init sweep", "LINK");
      v.rst_n = 0;
      tick(3);
      v.rst_n = 1;
      t_cyc = 0;
      in_ret = '{1, 0, 0, 0, 0};
      tick(3);
      end_case();
    endtask

    task automatic bad_stash_to_holder();
      bit [47:0] a = line_addr(48);
      begin_case("stash snoop to a target already in the filter", "UNCLASSIFIED");
      read_miss(NB, 12'h1, `MHN_OP_READ_SHARED, a, 7'd1, 6'd1, pattern(481), `MHN_ST_UC);
      req(NX, 12'h2, `MHN_OP_STASH_ONCE_SHARED, a, 0, 1, 6, MA_SNP, 1, NB, 1);
      tick(2);
      rsp_out(NX, 12'h2, `MHN_RSP_COMP, `MHN_ST_I, 7'd2);
      snp_out(NB, 7'd2, `MHN_SNP_STASH_SHARED, a);
      end_case();
    endtask

    // RSP LANES, TGTID AND MERGED RECORDS

    task automatic case_single_rsp_link();
      bit [47:0] a = line_addr(49);
      lanes = 0;
      begin_case("read and forwarded read with RSP input on one link");
      read_miss(NA, 12'h1, `MHN_OP_READ_SHARED, a, 7'd1, 6'd1, pattern(491), `MHN_ST_UC);
      req(NB, 12'h2, `MHN_OP_READ_SHARED, a, 1);
      tick(3);
      snp_out(NA, 7'd2, `MHN_SNP_SHARED_FWD, a, NB, 12'h2);
      tick(3);
      rsp_in(NA, 12'd2, `MHN_RSP_SNP_RESP_FWDED, `MHN_ST_SC, `MHN_ST_SC);
      rsp_in(NB, 12'd2, `MHN_RSP_COMP_ACK);
      end_case();
      lanes = 1;
    endtask

    task automatic case_wrong_lane();
      int c1;
      int c2;
      begin_case("snoop answer on the acknowledgement lane and CompAck on the other lane, records read back");
      force_lane = 3;
      rsp_in(NA, 12'h5, `MHN_RSP_SNP_RESP, `MHN_ST_I);
      c1 = t_cyc - 1;
      force_lane = 4;
      rsp_in(NB, 12'h6, `MHN_RSP_COMP_ACK);
      c2 = t_cyc - 1;
      force_lane = -1;
      tick(3);
      apb_rd(`MHN_REG_LOG_W0, {10'd0, 7'(`MHN_RSP_SNP_RESP), 7'd0, 1'b0, 2'd0, `MHN_FC_WRONG_LANE});
      apb_rd(`MHN_REG_LOG_W1, {8'd0, 1'b1, NA, 12'h5});
      apb_rd(`MHN_REG_LOG_W2, 0);
      apb_rd(`MHN_REG_LOG_W3, c1 + 3);
      apb_wr(`MHN_REG_LOG_POP, 0);
      apb_rd(`MHN_REG_LOG_W0, {10'd0, 7'(`MHN_RSP_COMP_ACK), 7'd0, 1'b0, 2'd0, `MHN_FC_WRONG_LANE});
      apb_rd(`MHN_REG_LOG_W1, {8'd0, 1'b1, NB, 12'h6});
      apb_rd(`MHN_REG_LOG_W2, 0);
      apb_rd(`MHN_REG_LOG_W3, c2 + 3);
      apb_wr(`MHN_REG_LOG_POP, 0);
      apb_rd(`MHN_REG_LOG_STATUS, 0);
      apb_rd(`MHN_REG_CLASS_COUNT + 4 * `MHN_FC_WRONG_LANE, 32'd2);
      apb_rd(`MHN_REG_NODE_FAULTS + 4 * 1, 32'd1);
      end_case();
    endtask

    task automatic case_bad_tgt();
      bit [47:0] a = line_addr(50);
      int c;
      begin_case("REQ with a reserved opcode to another TgtID: rejected as BAD_TGT");
      req_tgt = HOME + 11'd1;
      req(NA, 12'h7, 7'h5F, a, 1);
      c = t_cyc - 1;
      req_tgt = HOME;
      tick(2);
      rsp_out(NA, 12'h7, `MHN_RSP_COMP, `MHN_ST_I, 0, `MHN_ERR_NDERR);
      apb_rd(`MHN_REG_LOG_W0, {a[47:38], 7'h5F, 7'd0, 1'b0, 2'd0, `MHN_FC_BAD_TGT});
      apb_rd(`MHN_REG_LOG_W1, {8'd0, 1'b1, NA, 12'h7});
      apb_rd(`MHN_REG_LOG_W2, a[37:6]);
      apb_rd(`MHN_REG_LOG_W3, c + 3);
      apb_wr(`MHN_REG_LOG_POP, 0);
      apb_rd(`MHN_REG_LOG_STATUS, 0);
      apb_rd(`MHN_REG_CLASS_COUNT + 4 * `MHN_FC_BAD_TGT, 32'd1);
      end_case();
    endtask

    // Two CompAcks to no tracker from one node, in one record
    task automatic merged_record(bit [7:0] repeat_n);
      int c;
      rsp_in(NA, 12'h70, `MHN_RSP_COMP_ACK);
      c = t_cyc - 1;
      rsp_in(NA, 12'h71, `MHN_RSP_COMP_ACK);
      tick(3);
      apb_rd(`MHN_REG_LOG_W0, {10'd0, 7'(`MHN_RSP_COMP_ACK), 7'd0, 1'b0, 2'd0, `MHN_FC_UNEXP_RSP});
      apb_rd(`MHN_REG_LOG_W1, {repeat_n, 1'b1, NA, 12'h70});
      apb_rd(`MHN_REG_LOG_W2, 0);
      apb_rd(`MHN_REG_LOG_W3, c + 4);
      apb_wr(`MHN_REG_LOG_POP, 0);
      apb_rd(`MHN_REG_LOG_STATUS, 0);
      apb_rd(`MHN_REG_CLASS_COUNT + 4 * `MHN_FC_UNEXP_RSP, 32'd2);
      apb_rd(`MHN_REG_NODE_FAULTS + 4 * 0, 32'd2);
    endtask

    task automatic case_merged_record();
      begin_case("two faults of one class and node in one record with REPEAT 1");
      merged_record(8'd1);
      tick(80);
      mdl.end_checks();
      end_case(0);
    endtask

    task automatic bad_merged_repeat();
      begin_case("record with REPEAT 2 for two faults", "LOG");
      merged_record(8'd2);
      end_case();
    endtask

    task automatic bad_merged_missing();
      begin_case("two faults, one record with REPEAT 0", "LOG_MISSING");
      merged_record(8'd0);
      tick(80);
      apb_rd(`MHN_REG_LOG_STATUS, 0);
      mdl.end_checks();
      end_case();
    endtask

    task automatic bad_wrong_lane_answer();
      bit [47:0] a = line_addr(51);
      begin_case("snoop answer on the acknowledgement lane taken as the answer", "ORDER");
      read_miss(NC, 12'h1, `MHN_OP_READ_UNIQUE, a, 7'd1, 6'd1, pattern(511), `MHN_ST_UC);
      req(NA, 12'h2, `MHN_OP_READ_SHARED, a, 1);
      tick(3);
      snp_out(NC, 7'd2, `MHN_SNP_SHARED, a);
      tick(2);
      force_lane = 3;
      rsp_in(NC, 12'd2, `MHN_RSP_SNP_RESP, `MHN_ST_SC);
      force_lane = -1;
      tick(1);
      ar(6'd2, a);
      tick(3);
      rdat(6'd2, pattern(511));
      cdata(NA, 12'h2, 7'd2, `MHN_ST_SC, pattern(511));
      end_case();
    endtask

    `include "mhn_ref_selftest_compack.svh"
    `include "mhn_ref_selftest_quar_take.svh"

    // RUN
    task automatic run();
      v.rst_n = 0;
      tick(2);
      case_coherent_sequence();
      case_posted_forward();
      case_persist_and_clean();
      case_stash_pull();
      stash_once_beat_err(0);
      stash_once_beat_err(1);
      case_retry_credit();
      case_retry_maybe_bi();
      case_reject_log();
      case_snoop_timeout();
      quiet_expiry_flits(0);
      quiet_expiry_flits(1);
      case_owner_quarantined_before_lookup(0);
      case_owner_quarantined_before_lookup(1);
      case_owner_quarantined_chain(0);
      case_owner_quarantined_chain(1);
      lookup_record_before_write(0);
      lookup_record_before_write(1);
      case_lookup_record_reset();
      case_romi_discard();
      case_dirty_claim_copyback();
      case_wu_full_stash_pull();
      case_pull_quarantine_race();
      stash_target_release_edge(0);
      stash_target_release_edge(1);
      stash_once_release_edge();
      compack_wait_ended_by_quarantine();
      pull_refused_post(0);
      pull_refused_post(1);
      case_write_data_timeout();
      for (int mode = 0; mode < 4; mode++) write_beats_as_quarantine_lands(mode);
      case_back_invalidation();
      case_bi_before_cmo();
      case_copyback_crosses_snoop();
      case_atomic_compare();
      case_rejections();
      bad_data();
      bad_grant();
      bad_missing_snoop();
      bad_snoop_target();
      bad_fwd_untrusted();
      bad_not_outstanding();
      bad_second_completion();
      bad_dup_beat();
      bad_reject_response();
      bad_memory_write();
      bad_read_passes_write();
      bad_order();
      bad_log_record();
      bad_log_late();
      bad_log_missing();
      bad_progress();
      bad_retry();
      bad_retry_after_release();
      retry_entries_sweep(1);
      retry_entries_sweep(0);
      bad_atomic_result();
      bad_link();
      bad_romi_data();
      bad_dirty_claim_written();
      bad_grant_unowed();
      bad_unclassified_read();
      bad_owner_answer_forwarded();
      bad_completion_kind();
      bad_wdata_timeout_ok();
      bad_stash_wrong_target();
      bad_persist_early();
      bad_persist_err_ok();
      bad_pull_to_quarantined();
      bad_pull_after_refusal();
      bad_lost_write();
      bad_unique_fwd_with_sharers();
      bad_compare_result();
      bad_early_credit();
      bad_stash_to_holder();
      case_single_rsp_link();
      case_wrong_lane();
      case_bad_tgt();
      case_merged_record();
      bad_merged_repeat();
      bad_merged_missing();
      bad_wrong_lane_answer();
      compack_phase_cases();
      quar_take_cases();
      void'(mdl.report());
      v.rst_n = 0;
      tick(3);
      $display("selftest: %0d cases, %0d failed", n_cases, n_bad);
      if (n_bad != 0) $fatal(1, "selftest: FAILED");
      $display("selftest: PASSED");
      $finish;
    endtask
  endclass

  initial begin
    driver d = new;
    d.v = v;
    #1;
    d.mdl = chk.m;
    d.run();
  end

endmodule
