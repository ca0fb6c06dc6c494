  // TIMERS
  localparam int STASH_WAIT = 256;

  function automatic void stash_lost(rm_txn t, bit timed_out);
    int s = t.stash_slot;
    t.st_ans = 1;
    t.declined = 1;
    t.lost[s] = 1;
    if (timed_out) begin
      void'(entry_fault(`MHN_FC_SNP_TIMEOUT, nt_nid[s], 1, t, $sformatf("stash snoop to slot %0d not answered", s)));
      snoop_quarantine(s, "stash snoop timeout");
    end
    progress(t);
  endfunction

  // Every wait on a quarantined node ends at once
  function automatic void end_waits_on(int s);
    rm_txn list[$];
    foreach (active[i]) list.push_back(active[i]);
    foreach (list[i]) begin
      rm_txn t = list[i];
      if (t.st != TS_ACCEPT || !t.planned) continue;
      waive(t, s);
      progress(t);
    end
  endfunction

  // Waits of t on quarantined slot s end: a pending snoop counts as Resp I,
  // awaited write data as a write data timeout, an awaited CompAck as received
  function automatic void waive(rm_txn t, int s);
    if (s < 16) begin
      if (t.sent[s] && !(t.ans[s] && t.sbeats[s] == 2'b11) && !fwd_sent(t, s)) settle_lost(t, s, 0);
      if (t.st_sent && !t.st_ans && t.stash_slot == s) stash_lost(t, 0);
    end
    if (t.slot == s) begin
      if (t.exp_wd && !(t.wd_done || t.wd_cancel)) begin
        if (c_snp_dat_held[s] == int'(cyc)) wd_held.push_back(t);
        else end_wdata_wait(t);
      end
      if (t.exp_ack && !t.ack_got) begin
        t.exp_ack = 0;
        t.ack_waived = 1;
      end
    end
  endfunction

  // A write data wait ended by its node's quarantine, as a write data timeout
  function automatic void end_wdata_wait(rm_txn t);
    t.wd_cancel = 1;
    t.wd_timeout = 1;
    t.c_ended = int'(cyc);
    if (!t.w_applied && rm_op_atomic(t.r.op)) t.exp_err = `MHN_ERR_NDERR;
  endfunction

  // Write data waits whose end a DAT flit at a snoop's deadline held back
  rm_txn wd_held[$];

  function automatic void end_held_wdata();
    rm_txn list[$] = wd_held;
    wd_held.delete();
    foreach (list[i]) begin
      rm_txn t = list[i];
      if (t.st != TS_ACCEPT || !t.exp_wd || t.wd_done || t.wd_cancel) continue;
      end_wdata_wait(t);
      progress(t);
    end
  endfunction

  function automatic void wdata_timeout(rm_txn t);
    void'(entry_fault(`MHN_FC_WDATA_TIMEOUT, t.r.src, 1, t, $sformatf("write data of %s", tname(t))));
    t.wd_cancel = 1;
    t.wd_timeout = 1;
    t.c_ended = int'(cyc);
    if (t.slot >= 0) quarantine(t.slot, 0, "write data timeout");
    progress(t);
  endfunction

  function automatic void ack_timeout(rm_txn t);
    void'(entry_fault(t.pull ? `MHN_FC_PULL_TIMEOUT : `MHN_FC_COMPACK_TIMEOUT, t.r.src, 1, t,
                      $sformatf("CompAck of %s", tname(t))));
    t.ack_got = 1;
    t.ack_timeout = 1;
    if (t.slot >= 0) quarantine(t.slot, 0, "CompAck timeout");
    progress(t);
  endfunction

  // PINNED-WAY LIMIT
  // The ports do not show pins, so an upper bound stands in for them: every
  // other line of the set with an outstanding transaction, and every line
  // released recently. A request with AllowRetry 1 that has seen ten of
  // them since its REQ may be retried at its lookup.
  function automatic void pin_watch();
    int per_set[bit [11:0]];
    rm_line_t lines_of[bit [11:0]][$];
    while (pin_rel_until.size() != 0 && pin_rel_until[0] < cyc) begin
      void'(pin_rel_line.pop_front());
      void'(pin_rel_until.pop_front());
    end
    if (active.num() + pin_rel_line.size() <= PIN_LIMIT) return;
    foreach (active[i]) begin
      bit [11:0] s = rm_set_of(active[i].line);
      per_set[s] = per_set.exists(s) ? per_set[s] + 1 : 1;
    end
    foreach (pin_rel_line[i]) begin
      bit [11:0] s = rm_set_of(pin_rel_line[i]);
      per_set[s] = per_set.exists(s) ? per_set[s] + 1 : 1;
    end
    foreach (per_set[s])
      if (per_set[s] > PIN_LIMIT) lines_of[s] = {};
    if (lines_of.num() == 0) return;
    foreach (active[i]) begin
      bit [11:0] s = rm_set_of(active[i].line);
      if (lines_of.exists(s) && !(active[i].line inside {lines_of[s]})) lines_of[s].push_back(active[i].line);
    end
    foreach (pin_rel_line[i]) begin
      bit [11:0] s = rm_set_of(pin_rel_line[i]);
      if (lines_of.exists(s) && !(pin_rel_line[i] inside {lines_of[s]})) lines_of[s].push_back(pin_rel_line[i]);
    end
    foreach (active[i]) begin
      rm_txn t = active[i];
      bit [11:0] s = rm_set_of(t.line);
      int n;
      if (t.st != TS_PEND || t.planned || t.pin_full || !lines_of.exists(s)) continue;
      n = lines_of[s].size() - ((t.line inside {lines_of[s]}) ? 1 : 0);
      if (n >= PIN_LIMIT) t.pin_full = 1;
    end
  endfunction

  // QUIET SNOOP EXPIRY
  // The expiry is at the deadline plus one when nothing named by the
  // timeout rules holds it back. The model takes that as certain only when
  // the snoop-response and DAT input slots are all free (every credit is
  // back with the partner), every fault it knows of is past its log window,
  // and every snoop expiring in this cycle targets the one node.
  function automatic bit inputs_empty();
    if (crd_in[IN_SNPRSP] != IN_SLOTS[IN_SNPRSP] || crd_in[IN_DAT] != IN_SLOTS[IN_DAT]) return 0;
    return !first_in[IN_RSP] || crd_in[IN_RSP] == IN_SLOTS[IN_RSP];
  endfunction

  function automatic bit faults_written();
    foreach (faults[i]) if (faults[i].c_fault + faults[i].window >= cyc) return 0;
    return 1;
  endfunction

  function automatic bit snoop_expiry_quiet();
    int target = -1;
    foreach (active[i]) begin
      rm_txn t = active[i];
      if (t.st != TS_ACCEPT || !t.planned) continue;
      for (int s = 0; s < 16; s++)
        if (t.sent[s] && !(t.ans[s] && t.sbeats[s] == 2'b11) && cyc > t.c_snp[s] + to_snp) begin
          if (target >= 0 && target != s) return 0;
          target = s;
        end
      if (t.st_sent && !t.st_ans && cyc > t.c_st + to_snp) begin
        if (target >= 0 && target != t.stash_slot) return 0;
        target = t.stash_slot;
      end
    end
    return target >= 0 && inputs_empty() && faults_written();
  endfunction

  function automatic void timers();
    rm_txn list[$];
    pin_watch();
    foreach (active[i]) list.push_back(active[i]);
    snp_expiry_quiet = snoop_expiry_quiet();
    end_held_wdata();
    foreach (list[i]) begin
      rm_txn t = list[i];
      if (t.st == TS_ACCEPT && t.planned) begin
        for (int s = 0; s < 16; s++)
          if (t.sent[s] && !(t.ans[s] && t.sbeats[s] == 2'b11) && cyc > t.c_snp[s] + to_snp) begin
            settle_lost(t, s, 1);
            t.timed_out = 1;
          end
        if (t.st_sent && !t.st_ans && cyc > t.c_st + to_snp) stash_lost(t, 1);
        // no wait of a timeout expires in the first cycle its new value holds
        if (t.exp_wd && (t.dbid_sent || t.cdbid_sent) && !(t.wd_done || t.wd_cancel) && cyc > t.c_dbid + to_wdata &&
            int'(cyc) != c_wdata_set + 1)
          wdata_timeout(t);
        if (t.exp_ack && !t.ack_got && t.ack_armed && cyc > t.c_ack_start + (t.pull ? to_pull : to_compack) &&
            int'(cyc) != (t.pull ? c_pull_set : c_compack_set) + 1)
          ack_timeout(t);
        // a stash snoop follows its Comp at once unless no way was held
        if (t.ck == CK_STASH && t.comp_sent && !t.st_sent && !t.plain_stash && cyc > t.c_last_out + STASH_WAIT)
          served_plain(t);
        progress(t);
      end
      if (!t.life_flagged && t.st != TS_DONE && t.st != TS_RETRIED && !t.bi && cyc > t.c_req + LIFE_MAX) begin
        t.life_flagged = 1;
        fail("PROGRESS", $sformatf("%s is still outstanding %0d cycles after its REQ", tname(t), cyc - t.c_req));
      end
    end
    for (int s = 0; s < 32; s++)
      if (quar[s] && quar_fz[s] && cyc == c_quar[s] + LOG_WINDOW + 1) begin
        end_waits_on(s);
        drop_credits(s);
      end
    // An expired grant quarantines its node at once, which ends the node's
    // other credits. A credit of a node whose threshold quarantine may
    // already have landed may end without a fault.
    foreach (grant_c[n])
      while (grant_c[n].size() != 0 && cyc > grant_c[n][0] + to_credit) begin
        rm_fault f;
        int s = slot_of(n);
        void'(grant_c[n].pop_front());
        f = predict(`MHN_FC_CREDIT_UNUSED, 0, n, 1, "granted credit not used");
        fault_entry(f, null, 0);
        if (s >= 0 && quar[s]) f.optional = 1;
        else if (s >= 0) quarantine(s, 0, "credit timeout");
      end
  endfunction

  // LINK CREDITS
  int          crd_out   [3];  // RSP, SNP, DAT credits the slice holds
  int          crd_in    [5];  // input credits the partner holds
  bit          first_in  [5];
  localparam int IN_SLOTS[5] = '{`MHN_REQ_IN_CRD, `MHN_RSP_IN_CRD, `MHN_DAT_IN_CRD, `MHN_ACK_IN_CRD,
                                 `MHN_SNPRSP_IN_CRD};

  function automatic void link_reset();
    for (int i = 0; i < 3; i++) crd_out[i] = 0;
    for (int i = 0; i < 5; i++) begin
      crd_in[i] = 0;
      first_in[i] = 0;
    end
    c_dat_in = -1;
    wd_held.delete();
  endfunction

  function automatic void link_out(int ch, bit flitv, bit lcrdv, string name);
    if (flitv) begin
      if (crd_out[ch] == 0) fail("LINK", $sformatf("slice sent a %s flit without a link credit", name));
      else crd_out[ch]--;
    end
    if (lcrdv) begin
      crd_out[ch]++;
      if (crd_out[ch] > `MHN_OUT_CRD_MAX)
        fail("STIMULUS", $sformatf("partner gave the slice %0d %s credits, limit %0d", crd_out[ch], name,
                                   `MHN_OUT_CRD_MAX));
    end
  endfunction

  // Returns 0 when the flit must be ignored because it had no credit
  function automatic bit link_in(int ch, bit flitv, bit lcrdv, string name);
    bit ok = 1;
    if (flitv) begin
      if (crd_in[ch] == 0) begin
        fail("STIMULUS", $sformatf("partner sent a %s flit without a link credit", name));
        ok = 0;
      end else begin
        crd_in[ch]--;
        if (ch == IN_DAT) c_dat_in = int'(cyc);
      end
    end
    if (lcrdv) begin
      if (!first_in[ch]) begin
        first_in[ch] = 1;
        if (cyc < 512 || cyc > 520)
          fail("LINK", $sformatf("first %s input credit in cycle %0d, expected 512 to 520", name, cyc));
        init_done = 1;
      end
      crd_in[ch]++;
      if (crd_in[ch] > IN_SLOTS[ch])
        fail("LINK", $sformatf("slice granted %0d %s credits for %0d input slots", crd_in[ch], name, IN_SLOTS[ch]));
    end
    return ok;
  endfunction

  // STEP
  rm_nid_t     home_nid_q;
  bit [2:0]    slice_id_q;
  int unsigned c_last_fault;
  bit          reported;

  bit          trace;        // +MHN_REF_TRACE prints every message seen
  int          reset_run;    // consecutive cycles in reset

  function new();
    trace = $test$plusargs("MHN_REF_TRACE");
    in_reset = 1;
    n_err = 0;
    next_id = 1;
    axw_tag = 0;
    model_reset();
    link_reset();
  endfunction

  function automatic void trace_rsp_in(string lane, rm_rsp_s r);
    $display("mhn_ref %0d %s op %0h src %0h txn %0h resp %s fwd %0d dbid %0h", cyc, lane, r.op, r.src, r.txn,
             rm_st_name(r.resp), r.fwdstate, r.dbid);
  endfunction

  function automatic void trace_step(rm_ports_s p);
    if (p.s_req_flitv) begin
      rm_req_s r = rm_dec_req(p.s_req_flit);
      $display("mhn_ref %0d REQ %s src %0h txn %0h addr %h eca %0d ar %0d", cyc, rm_req_name(r.op), r.src, r.txn,
               r.addr, r.expcompack, r.allowretry);
    end
    if (p.s_rsp_flitv) trace_rsp_in("RSP in", rm_dec_rsp(p.s_rsp_flit));
    if (p.s_rsp_ack_flitv) trace_rsp_in("RSP ack lane", rm_dec_rsp(p.s_rsp_ack_flit));
    if (p.s_rsp_snp_flitv) trace_rsp_in("RSP snoop lane", rm_dec_rsp(p.s_rsp_snp_flit));
    if (p.s_dat_flitv) begin
      rm_dat_s d = rm_dec_dat(p.s_dat_flit);
      $display("mhn_ref %0d DAT in op %0h src %0h txn %0h resp %s beat %0d be %h data %h", cyc, d.op, d.src, d.txn,
               rm_st_name(d.resp), d.dataid, d.be, d.data[63:0]);
    end
    if (p.m_snp_flitv) begin
      rm_snp_s s = rm_dec_snp(p.m_snp_flit);
      $display("mhn_ref %0d SNP %s tgt %0h txn %0h line %h fwd %0h/%0h", cyc, rm_snp_name(s.op), s.tgt, s.txn, s.line,
               s.fwdnid, s.fwdtxn);
    end
    if (p.m_rsp_flitv) begin
      rm_rsp_s r = rm_dec_rsp(p.m_rsp_flit);
      $display("mhn_ref %0d RSP out op %0h tgt %0h txn %0h resp %s err %0d dbid %0h", cyc, r.op, r.tgt, r.txn,
               rm_st_name(r.resp), r.resperr, r.dbid);
    end
    if (p.m_dat_flitv) begin
      rm_dat_s d = rm_dec_dat(p.m_dat_flit);
      $display("mhn_ref %0d DAT out op %0h tgt %0h txn %0h resp %s err %0d dbid %0h beat %0d data %h", cyc, d.op, d.tgt,
               d.txn, rm_st_name(d.resp), d.resperr, d.dbid, d.dataid, d.data[63:0]);
    end
    if (p.m_axi_arvalid && p.m_axi_arready) $display("mhn_ref %0d AR id %0d addr %h", cyc, p.m_axi_arid, p.m_axi_araddr);
    if (p.m_axi_rvalid && p.m_axi_rready)
      $display("mhn_ref %0d R id %0d resp %0d data %h", cyc, p.m_axi_rid, p.m_axi_rresp, p.m_axi_rdata[63:0]);
    if (p.m_axi_awvalid && p.m_axi_awready) $display("mhn_ref %0d AW id %0d addr %h", cyc, p.m_axi_awid, p.m_axi_awaddr);
    if (p.m_axi_wvalid && p.m_axi_wready)
      $display("mhn_ref %0d W strb %h user %h data %h", cyc, p.m_axi_wstrb, p.m_axi_wuser, p.m_axi_wdata[63:0]);
    if (p.m_axi_bvalid && p.m_axi_bready) $display("mhn_ref %0d B id %0d resp %0d", cyc, p.m_axi_bid, p.m_axi_bresp);
  endfunction

  function automatic void check_reset_outputs(rm_ports_s p);
    string hi = "";
    if (p.m_rsp_flitv || p.m_snp_flitv || p.m_dat_flitv) hi = {hi, " flit valid"};
    if (p.s_req_lcrdv || p.s_rsp_lcrdv || p.s_dat_lcrdv || p.s_rsp_ack_lcrdv || p.s_rsp_snp_lcrdv)
      hi = {hi, " credit"};
    if (p.m_axi_awvalid || p.m_axi_wvalid || p.m_axi_arvalid) hi = {hi, " AXI valid"};
    if (p.m_axi_rready || p.m_axi_bready) hi = {hi, " RREADY/BREADY"};
    if (p.s_apb_pready) hi = {hi, " PREADY"};
    if (p.irq) hi = {hi, " irq"};
    if (hi != "") fail("RESET", {"high while rst_n is low:", hi});
  endfunction

  function automatic void check_irq(rm_ports_s p);
    if (irq_en == 0) begin
      if (p.irq && cyc > c_irq_en + 2) fail("IRQ", "irq high with every enable clear");
      return;
    end
    if (irq_en[`MHN_IRQ_FAULT] && !p.irq && c_last_fault > c_fault_clear && c_last_fault > c_irq_en &&
        cyc > c_last_fault + LOG_WINDOW + 2)
      fail("IRQ", $sformatf("irq low although a fault was found in cycle %0d and FAULT is enabled", c_last_fault));
  endfunction

  // One clock edge, with every port value sampled just before it
  function automatic void step(rm_ports_s p);
    rm_req_s rq;
    if (!p.rst_n) begin
      if (!in_reset) begin
        // memory keeps its contents, except lines that had data in flight
        foreach (lines[l]) begin
          rm_line L = lines[l];
          if (posted_open(L) || L.aw_open != 0 || L.newer || L.wq.size() != 0) begin
            L.memk = '0;
            L.memp = '0;
          end
        end
        model_reset();
        link_reset();
      end
      // synchronous reset: flops are reset by the first edge
      if (reset_run != 0) check_reset_outputs(p);
      reset_run++;
      in_reset = 1;
      return;
    end
    reset_run = 0;
    if (in_reset) begin
      in_reset = 0;
      cyc = 0;
    end else cyc++;
    home_nid_q = p.home_nid;
    slice_id_q = p.slice_id;
    if (cyc != 0 && (!p.m_axi_rready || !p.m_axi_bready)) fail("AXI", "RREADY or BREADY low outside reset");
    if (cyc != 0 && !p.s_apb_pready) fail("REGISTER", "PREADY low outside reset");

    timers();
    apb_step(p.s_apb_psel, p.s_apb_penable, p.s_apb_pwrite, p.s_apb_paddr, p.s_apb_pwdata, p.s_apb_pstrb,
             p.s_apb_pready, p.s_apb_prdata, p.s_apb_pslverr);
    if (p.m_axi_rvalid && p.m_axi_rready)
      axi_r(p.m_axi_rid, p.m_axi_rdata, p.m_axi_rresp, p.m_axi_rlast, p.m_axi_ruser);

    // slice outputs
    link_out(0, p.m_rsp_flitv, p.m_rsp_lcrdv, "RSP");
    link_out(1, p.m_snp_flitv, p.m_snp_lcrdv, "SNP");
    link_out(2, p.m_dat_flitv, p.m_dat_lcrdv, "DAT");
    if (trace) trace_step(p);
    if (p.m_snp_flitv) out_snp(rm_dec_snp(p.m_snp_flit));
    if (p.m_rsp_flitv) out_rsp(rm_dec_rsp(p.m_rsp_flit));
    if (p.m_dat_flitv) out_dat(rm_dec_dat(p.m_dat_flit));
    if (p.m_axi_arvalid && !arv_prev) c_arv_rise = cyc;
    arv_prev = p.m_axi_arvalid && !p.m_axi_arready;
    if (p.m_axi_arvalid && p.m_axi_arready)
      axi_ar(p.m_axi_arid, p.m_axi_araddr, p.m_axi_arlen, p.m_axi_arsize, p.m_axi_arburst, p.m_axi_arlock,
             p.m_axi_arcache, p.m_axi_arprot, p.m_axi_arqos);
    if (p.m_axi_awvalid && p.m_axi_awready)
      axi_aw(p.m_axi_awid, p.m_axi_awaddr, p.m_axi_awlen, p.m_axi_awsize, p.m_axi_awburst, p.m_axi_awlock,
             p.m_axi_awcache, p.m_axi_awprot, p.m_axi_awqos);
    if (p.m_axi_wvalid && p.m_axi_wready) axi_w(p.m_axi_wdata, p.m_axi_wstrb, p.m_axi_wlast, p.m_axi_wuser);

    // slice inputs
    if (link_in(IN_REQ, p.s_req_flitv, p.s_req_lcrdv, "REQ") && p.s_req_flitv) in_req(rm_dec_req(p.s_req_flit));
    if (link_in(IN_RSP, p.s_rsp_flitv, p.s_rsp_lcrdv, "RSP")) begin
      if (p.s_rsp_flitv) in_rsp(rm_dec_rsp(p.s_rsp_flit), IN_RSP);
    end else uncredited_rsp(rm_dec_rsp(p.s_rsp_flit));
    if (link_in(IN_SNPRSP, p.s_rsp_snp_flitv, p.s_rsp_snp_lcrdv, "snoop-response lane")) begin
      if (p.s_rsp_snp_flitv) in_rsp(rm_dec_rsp(p.s_rsp_snp_flit), IN_SNPRSP);
    end else uncredited_rsp(rm_dec_rsp(p.s_rsp_snp_flit));
    if (link_in(IN_ACK, p.s_rsp_ack_flitv, p.s_rsp_ack_lcrdv, "acknowledgement lane") && p.s_rsp_ack_flitv)
      in_rsp(rm_dec_rsp(p.s_rsp_ack_flit), IN_ACK);
    if (link_in(IN_DAT, p.s_dat_flitv, p.s_dat_lcrdv, "DAT")) begin
      if (p.s_dat_flitv) in_dat(rm_dec_dat(p.s_dat_flit));
    end else uncredited_dat(rm_dec_dat(p.s_dat_flit));
    if (p.m_axi_bvalid && p.m_axi_bready) axi_b(p.m_axi_bid, p.m_axi_bresp);

    // statistics
    if (active.num() != 0 || !axi_idle() || n_ver_open != 0) c_busy = cyc;
    if (win_on) begin
      win_cycles++;
      if (p.m_dat_flitv) win_beats++;
    end
    check_irq(p);
  endfunction


  // HOOKS

  function automatic int errors();
    return n_err;
  endfunction

  function automatic int errors_of(string kind);
    return err_kind.exists(kind) ? err_kind[kind] : 0;
  endfunction

  function automatic void window_begin();
    win_on = 1;
    win_beats = 0;
    win_cycles = 0;
  endfunction

  function automatic void window_end();
    win_on = 0;
  endfunction

  function automatic real dat_out_rate();
    return win_cycles == 0 ? 0.0 : real'(win_beats) / real'(win_cycles);
  endfunction

  function automatic int latency_unloaded_count();
    return lat_n;
  endfunction

  function automatic int latency_unloaded_max();
    return lat_max;
  endfunction

  function automatic int latency_unloaded_min();
    return lat_min;
  endfunction

  // End-of-test checks: nothing outstanding, every owed write in memory
  function automatic void end_checks();
    int shown = 0;
    foreach (active[i]) begin
      rm_txn t = active[i];
      if (t.st == TS_DONE || t.st == TS_RETRIED) continue;
      if (shown++ < 16) fail("PROGRESS", $sformatf("%s still outstanding at the end of the test", tname(t)));
      else n_err++;
    end
    foreach (lines[l]) begin
      rm_line L = lines[l];
      foreach (L.wq[i])
        if (!L.wq[i].covered) begin
          fail("LOST_WRITE", $sformatf("line %h: a value posted in cycle %0d never reached memory", L.line,
                                       L.wq[i].c_made));
          break;
        end
      if (!posted_open(L) && L.aw_open == 0) begin
        rm_mask_t dm = rm_diff(L.mem, L.ms, L.memk & L.msk);
        if (dm != 0)
          fail("LOST_WRITE", $sformatf("line %h: memory differs from the model at bytes %016h", L.line, dm));
      end
    end
    if (!axi_idle()) fail("AXI", "AXI transactions outstanding at the end of the test");
    void'(missing_faults(1));
    early_victims_unmet();
  endfunction

  // End-of-test checks and summary; returns the error count
  function automatic int report();
    int n;
    if (reported) return n_err;
    reported = 1;
    end_checks();
    n = missing_faults(0);
    $display("mhn_ref_checker: %0d requests (%0d retired, %0d retried, %0d rejected), %0d CompData, %0d AXI reads, %0d AXI writes",
             n_req, n_done, n_retry, n_reject, n_cdata, n_axi_r, n_axi_w);
    $display("mhn_ref_checker: %0d faults predicted, %0d log records checked, %0d unpredicted, %0d predicted but missing after drain, %0d records popped unread%s",
             faults.size(), log_seen, log_unpredicted, n, n_log_unread_pop, drained ? "" : " (log never read empty)");
    if (lat_n != 0)
      $display("mhn_ref_checker: unloaded REQ-to-ARVALID latency min %0d max %0d mean %0.2f over %0d reads", lat_min,
               lat_max, real'(lat_sum) / real'(lat_n), lat_n);
    foreach (err_kind[k]) $display("mhn_ref_checker: %0d errors of kind %s", err_kind[k], k);
    $display("mhn_ref_checker: %0d errors", n_err);
    return n_err;
  endfunction
