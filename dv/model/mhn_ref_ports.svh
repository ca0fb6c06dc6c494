  // REQUEST INGRESS

  function automatic bit op_has_stash(bit [6:0] op);
    return rm_op_stash_once(op) || rm_op_wu_stash(op);
  endfunction

  function automatic bit op_nosnp(bit [6:0] op);
    return op == `MHN_OP_READ_NO_SNP || rm_op_write_nosnp(op);
  endfunction

  // Checks 3 to 8 of the ingress, in order; 0 when the request passes
  function automatic int field_class(rm_req_s r, int s);
    bit [6:0] op = r.op;
    int rule;
    if (r.tgt != home_nid_q) return `MHN_FC_BAD_TGT;
    if (!rm_op_served(op)) return `MHN_FC_BAD_OPCODE;
    if (s >= 16 && !rm_op_io_ok(op)) return `MHN_FC_BAD_ATTR;
    if (op_has_stash(op)) begin
      if (!r.stashnidv && r.stashlpidv) return `MHN_FC_BAD_STASH;
    end else if (r.stashnidv || r.stashlpidv) return `MHN_FC_BAD_STASH;
    if (r.memattr[`MHN_MA_DEVICE] || rm_slice_of(r.addr[47:6]) != slice_id_q) return `MHN_FC_BAD_ADDR;
    if (rm_op_atomic(op)) begin
      if (op == `MHN_OP_ATOMIC_COMPARE) begin
        if (r.size < 1 || r.size > 5) return `MHN_FC_BAD_ATTR;
      end else if (r.size > 3) return `MHN_FC_BAD_ATTR;
      if ((r.addr[5:0] & ((6'd1 << r.size) - 6'd1)) != 0) return `MHN_FC_BAD_ATTR;
    end else if (r.size != 3'd6) return `MHN_FC_BAD_ATTR;
    if (op_nosnp(op)) begin
      if (r.snpattr) return `MHN_FC_BAD_ATTR;
    end else if (!r.snpattr || !r.memattr[`MHN_MA_CACHEABLE]) return `MHN_FC_BAD_ATTR;
    rule = rm_op_ack_rule(op);
    if (rule == 2 && !r.expcompack) return `MHN_FC_BAD_ATTR;
    if (rule == 0 && r.expcompack) return `MHN_FC_BAD_ATTR;
    if (r.pcrdtype != 0) return `MHN_FC_BAD_ATTR;
    return 0;
  endfunction

  function automatic int unused_grants(rm_nid_t nid);
    if (!grant_c.exists(nid)) return 0;
    return grant_c[nid].size();
  endfunction

  function automatic rm_fault req_fault(rm_txn t, int fc, bit [31:0] alt, string why);
    rm_fault f = flit_fault(fc, 1, t.r.src, t.r.txn, t.r.op, why);
    f.alt = alt;
    f.addr = {t.r.addr[47:6], 6'd0};
    f.line_known = 1;
    f.trk_known = 1;
    f.trk = -1;
    return f;
  endfunction

  function automatic void reject(rm_txn t, int fc, bit [31:0] alt, string why);
    t.st = TS_REJECT;
    t.rej_fc = fc;
    t.rej_alt = alt;
    n_reject++;
    void'(req_fault(t, fc, alt, why));
  endfunction

  function automatic void in_req(rm_req_s r);
    rm_txn t = new;
    int s = slot_of(r.src);
    bit [22:0] k = {r.src, r.txn};
    int fc;
    rm_line L;
    t.id = next_id++;
    t.c_req = cyc;
    t.r = r;
    t.line = r.addr[47:6];
    t.slot = s;
    t.caching = s >= 0 && s < 16;
    t.trusted = s >= 0 && nt_trusted[s];
    t.unloaded = active.num() == 0 && axi_idle() && n_ver_open == 0 && cyc >= c_busy + 100;
    n_req++;
    if (by_key.exists(k) && by_key[k].st != TS_DONE)
      fail("STIMULUS", $sformatf("source %0h reused TxnID %0h while %s is outstanding", r.src, r.txn,
                                 tname(by_key[k])));
    by_key[k] = t;
    active[t.id] = t;

    if (s < 0) begin
      reject(t, `MHN_FC_UNKNOWN_SRC, 0, "unknown source");
      return;
    end
    fc = field_class(r, s);
    if (quar[s] && !quar_fuzzy(s)) begin
      reject(t, `MHN_FC_QUARANTINED, 0, "quarantined source");
      if (!r.allowretry && unused_grants(r.src) > 0) void'(grant_c[r.src].pop_front());
      return;
    end
    if (fc != 0) begin
      reject(t, fc, quar_fuzzy(s) ? (32'd1 << `MHN_FC_QUARANTINED) : 0, "request fields");
      if (!r.allowretry && unused_grants(r.src) > 0) void'(grant_c[r.src].pop_front());
      return;
    end
    if (!r.allowretry) begin
      if (unused_grants(r.src) == 0) begin
        reject(t, `MHN_FC_NO_CREDIT, quar_fuzzy(s) ? (32'd1 << `MHN_FC_QUARANTINED) : 0,
               "AllowRetry 0 without a granted credit");
        return;
      end
      void'(grant_c[r.src].pop_front());
      t.credited = 1;
      t.st = TS_ACCEPT;
    end else t.st = TS_PEND;
    if (quar_fuzzy(s)) begin
      t.maybe_rej = 1;
      t.maybe_fc = `MHN_FC_QUARANTINED;
    end
    L = get_line(t.line);
    L.q.push_back(t);
  endfunction

  // RSP OUT

  // Trackers that may be in use: outstanding transactions and posted
  // writes without B
  function automatic int occupancy_bound();
    int n = 0;
    foreach (active[i])
      if (active[i].st == TS_ACCEPT || active[i].st == TS_PEND)
        if (!active[i].pull) n++;
    return n + n_ver_open;
  endfunction

  function automatic int chain_ahead(rm_txn t, output string why);
    rm_line L = get_line(t.line);
    int n = 0;
    int owners[$];
    why = "";
    foreach (L.q[i]) begin
      if (L.q[i] == t) break;
      if (L.q[i].st == TS_ACCEPT || L.q[i].st == TS_PEND) begin
        n++;
        why = {why, "\n    in the chain: ", tname(L.q[i])};
        // Until its request answers, a SnpCleanInvalid group may be a
        // back-invalidation's, which is one more entry ahead.
        if (!L.q[i].bi && bi_convertible(L.q[i])) begin
          n++;
          why = {why, " (its SnpCleanInvalid may be a back-invalidation's)"};
        end
      end
    end
    // the slice frees an entry a few cycles after the port event that releases it
    foreach (L.rel_c[i])
      if (L.rel_c[i] >= t.c_req) begin
        n++;
        why = {why, $sformatf("\n    released, counted until cycle %0d", L.rel_c[i])};
      end
    // A request releases only once its write is handed to the memory
    // interface, which the ports show no earlier than the AW. Until then
    // its entry may still count.
    foreach (L.wq[i]) begin
      rm_wver v = L.wq[i];
      bit seen = 0;
      if (v.covered || v.owner_id <= 0 || v.c_made > t.c_req) continue;
      foreach (L.q[j]) if (L.q[j].id == v.owner_id) seen = 1;
      foreach (owners[j]) if (owners[j] == v.owner_id) seen = 1;
      if (!seen) begin
        owners.push_back(v.owner_id);
        why = {why, $sformatf("\n    request #%0d, its write posted in cycle %0d without AW", v.owner_id, v.c_made)};
      end
    end
    return n + owners.size();
  endfunction

  function automatic void drop_from_chain(rm_txn t);
    rm_line L = get_line(t.line);
    foreach (L.q[i])
      if (L.q[i] == t) begin
        L.q.delete(i);
        break;
      end
  endfunction

  function automatic void forget(rm_txn t);
    bit [22:0] k = {t.r.src, t.r.txn};
    if (rm_op_atomic(t.r.op) && t.planned && t.st != TS_RETRIED) slot_rel_until.push_back(cyc + SLOT_KEEP);
    if (by_key.exists(k) && by_key[k] == t) by_key.delete(k);
    if (active.exists(t.id)) active.delete(t.id);
  endfunction

  // No way of the set can be held: every way pinned by an active entry, or
  // no tracker entry left for a back-invalidation
  function automatic bit way_short(rm_txn t);
    rm_line_t held[$];
    foreach (active[i]) begin
      rm_txn a = active[i];
      if (a != t && a.planned && !a.released && rm_set_of(a.line) == rm_set_of(t.line) && a.line != t.line)
        if (!(a.line inside {held})) held.push_back(a.line);
    end
    if (held.size() >= `MHN_SF_WAYS) return 1;
    return occupancy_bound() + RETRY_SLACK >= `MHN_TRK_N - `MHN_TRK_BI_RESERVE - `MHN_PCRD_MAX;
  endfunction

  // Upper bound of the operand slots claimed by atomics other than t: every
  // other atomic outstanding and every one that ended recently
  function automatic int slot_claims_bound(rm_txn t);
    int n = 0;
    while (slot_rel_until.size() != 0 && slot_rel_until[0] < cyc) void'(slot_rel_until.pop_front());
    foreach (active[i])
      if (active[i] != t && rm_op_atomic(active[i].r.op) && active[i].st != TS_RETRIED) n++;
    return n + slot_rel_until.size();
  endfunction

  // Upper bound of the DBIDResps and CompDBIDResps waiting to be sent when t
  // looked up: every other write, copy-back or atomic outstanding whose
  // response is not out, or went out recently
  function automatic bit op_writes_data(bit [6:0] op);
    return rm_op_atomic(op) || rm_op_write_unique(op) || rm_op_write_nosnp(op) || rm_op_copyback(op);
  endfunction

  function automatic int held_bound(rm_txn t);
    int n = 0;
    foreach (active[i]) begin
      rm_txn a = active[i];
      if (a == t || a.st == TS_RETRIED || !op_writes_data(a.r.op)) continue;
      if (!(a.dbid_sent || a.cdbid_sent) || a.c_dbid + HELD_KEEP >= cyc) n++;
    end
    return n;
  endfunction

  // Entries in use from which a request with AllowRetry 1 may be retried
  // for entries. While a release sweep may run the tracker keeps entries
  // for it and admits only while F > C + 21, with C up to two entries for
  // each grant. The ports show only the release write and its end, so the
  // sweep's rule holds from the write until the end is seen.
  function automatic int retry_entry_limit();
    for (int s = 0; s < 16; s++)
      if (releasing[s]) return `MHN_TRK_N - SWEEP_ADMIT - 2 * `MHN_PCRD_MAX;
    return `MHN_TRK_N - `MHN_TRK_BI_RESERVE - `MHN_PCRD_MAX;
  endfunction

  function automatic void out_retry(rm_rsp_s r);
    bit [22:0] k = {r.tgt, r.txn};
    rm_txn t;
    int total;
    int ahead;
    string why;
    if (!by_key.exists(k)) begin
      fail("NOT_OUTSTANDING", $sformatf("RetryAck to %0h TxnID %0h, no such request outstanding", r.tgt, r.txn));
      return;
    end
    t = by_key[k];
    // A request retried at L1 may have taken the snoops of a
    // back-invalidation of its line as its own decision.
    if (t.planned && !t.credited && t.st == TS_ACCEPT && convert_to_bi(t)) t.st = TS_PEND;
    if (t.st != TS_PEND || t.planned) begin
      fail("RETRY", $sformatf("RetryAck for %s, which is %s", tname(t),
                              t.credited ? "credited" : (t.planned ? "already served" : "not retryable")));
      return;
    end
    if (r.pcrdtype != 0 || r.dbid != 0 || r.resperr != 0)
      fail("FIELD", $sformatf("RetryAck for %s has PCrdType %0d DBID %0d RespErr %0d", tname(t), r.pcrdtype,
                              r.dbid, r.resperr));
    // The ingress retries for entries and the chain cap, and a lookup for
    // the pinned-way limit, for an entry for its victim's back-invalidation,
    // which only a nearly full tracker lacks, or for an atomic's operand
    // slot while six are claimed.
    total = occupancy_bound();
    ahead = chain_ahead(t, why);
    if (ahead < `MHN_CHAIN_CAP && total + RETRY_SLACK < retry_entry_limit() &&
        !t.pin_full && !(rm_op_atomic(t.r.op) && slot_claims_bound(t) >= SLOT_PLAIN) &&
        !(op_writes_data(t.r.op) && held_bound(t) >= HELD_PLAIN))
      fail("RETRY", $sformatf("RetryAck for %s with %0d older requests to the line, at most %0d trackers in use, at most %0d operand slot claims and %0d data responses held, and fewer than %0d other lines of its set held:%s",
                              tname(t), ahead, total, slot_claims_bound(t), held_bound(t), PIN_LIMIT, why));
    t.st = TS_RETRIED;
    n_retry++;
    drop_from_chain(t);
    forget(t);
    if (!owed.exists(r.tgt)) owed[r.tgt] = 0;
    owed[r.tgt]++;
  endfunction

  function automatic void out_grant(rm_rsp_s r);
    int total = 0;
    int s;
    if (r.txn != 0 || r.pcrdtype != 0)
      fail("FIELD", $sformatf("PCrdGrant to %0h has TxnID %0h PCrdType %0d", r.tgt, r.txn, r.pcrdtype));
    // A grant picked before its node's quarantine landed may still reach
    // the port. The slice ends it there, so it is not counted.
    s = slot_of(r.tgt);
    if (s >= 0 && quar[s] && cyc <= c_quar[s] + LOG_WINDOW && !quar_fz[s]) return;
    if (s >= 0 && quar_sure(s)) begin
      fail("CREDIT", $sformatf("PCrdGrant to %0h, which is quarantined", r.tgt));
      return;
    end
    if (!owed.exists(r.tgt) || owed[r.tgt] == 0) begin
      fail("CREDIT", $sformatf("PCrdGrant to %0h, which is owed no credit", r.tgt));
      return;
    end
    owed[r.tgt]--;
    grant_c[r.tgt].push_back(cyc);
    foreach (grant_c[n]) total += grant_c[n].size();
    if (total > `MHN_PCRD_MAX)
      fail("CREDIT", $sformatf("%0d protocol credits granted and unused, limit %0d", total, `MHN_PCRD_MAX));
    // A grant counts until its credited request releases its line. The
    // slice releases no earlier than the ports show, so this count is a
    // lower bound of its own.
    foreach (active[i])
      if (active[i].credited && active[i].st == TS_ACCEPT && !active[i].released && !active[i].maybe_rej &&
          !active[i].bi && !active[i].pull)
        total++;
    if (total > `MHN_PCRD_MAX)
      fail("CREDIT", $sformatf("PCrdGrant to %0h with %0d grants counting (unused, or credited requests not released), limit %0d",
                               r.tgt, total, `MHN_PCRD_MAX));
  endfunction

  // A rejection Comp
  function automatic void out_reject_comp(rm_txn t, rm_rsp_s r);
    if (r.op != `MHN_RSP_COMP || r.resperr != `MHN_ERR_NDERR || r.resp != `MHN_ST_I || r.dbid != 0) begin
      fail("REJECT", $sformatf("%s must be rejected (%s): expected Comp NDERR Resp I DBID 0, seen op %0h RespErr %0d Resp %0d DBID %0d",
                               tname(t), rm_fc_name(t.rej_fc), r.op, r.resperr, r.resp, r.dbid));
    end
    t.st = TS_DONE;
    forget(t);
  endfunction

  function automatic bit [2:0] grant_of(rm_txn t);
    if (t.g_pd_ok && t.spd) return `MHN_ST_UC_PD;
    return t.g_state;
  endfunction

  // Grant effects on the requester
  function automatic void granted(rm_txn t, bit [2:0] g);
    rm_line L = get_line(t.line);
    rm_cst_e c = rm_resp_cst(g);
    if (!t.caching) return;
    L.cst[t.slot] = c;
    if (rm_cst_unique(c)) L.newer = 1;
  endfunction

  function automatic bit persist_ok(rm_txn t);
    rm_line L = get_line(t.line);
    if (t.persist_seq < 0) return 0;
    foreach (L.wq[i]) if (L.wq[i].seq <= t.persist_seq && !L.wq[i].b_done) return 0;
    return 1;
  endfunction

  // Writes a persist response still waits for, for failure messages
  function automatic string persist_open(rm_txn t);
    rm_line L = get_line(t.line);
    string s = "";
    foreach (L.wq[i]) begin
      rm_wver v = L.wq[i];
      string axi = "no AW yet";
      if (v.seq > t.persist_seq || v.b_done) continue;
      if (v.covered) axi = "AW sent, no B yet";
      s = {s, $sformatf("\n    write seq %0d need %016h posted in cycle %0d by request #%0d (REQ at %0d), %s", v.seq,
                        v.need, v.c_made, v.owner_id, v.c_req, axi)};
    end
    return {s, "; history:", L.history()};
  endfunction

  // RespErr of a persist response. An error B that came before the request
  // never counts, and one that came after the first message sent for it
  // always does. One in between may count. The B of a poisoned rewrite
  // never counts.
  function automatic bit persist_resperr_ok(rm_txn t, bit [1:0] seen, output string expected);
    rm_line L = get_line(t.line);
    bit [1:0] must = `MHN_ERR_OK;
    bit [1:0] may = `MHN_ERR_OK;
    foreach (L.wq[i]) begin
      rm_wver v = L.wq[i];
      if (v.seq > t.persist_seq || !v.b_err || v.rewrite || v.c_b < t.c_req) continue;
      if (v.c_b >= t.c_plan && (must == `MHN_ERR_OK || v.b_code == `MHN_ERR_NDERR)) must = v.b_code;
      if (may == `MHN_ERR_OK || v.b_code == `MHN_ERR_NDERR) may = v.b_code;
    end
    expected = must == may ? $sformatf("%0d", must) : $sformatf("%0d or %0d", must, may);
    return seen == must || seen == may;
  endfunction

  function automatic void out_comp(rm_txn t, rm_rsp_s r);
    bit [2:0] g;
    string what = $sformatf("Comp for %s", tname(t));
    if (t.comp_sent) begin
      fail("DUPLICATE", {what, ": second Comp"});
      return;
    end
    if (!(t.ck inside {CK_COMP, CK_DBID_COMP, CK_STASH})) begin
      fail("COMPLETION", {what, ": this request completes with another message"});
      return;
    end
    if (t.q_reject) begin
      if (r.resperr != `MHN_ERR_NDERR || r.resp != `MHN_ST_I)
        fail("REJECT", $sformatf("%s: its source was quarantined before L4, expected Comp NDERR Resp I, seen RespErr %0d Resp %0d",
                                 what, r.resperr, r.resp));
      t.comp_sent = 1;
      t.c_last_out = cyc;
      return;
    end
    void'(bind_trk(t, r.dbid, "Comp"));
    case (t.ck)
      CK_COMP: begin
        if (!snp_settled(t, 1)) fail("ORDER", {what, " before every snoop was answered"});
        if (t.r.op == `MHN_OP_CLEAN_SHARED_PERSIST) begin
          string exp_s;
          if (t.persist_seq < 0) t.persist_seq = get_line(t.line).wseq;
          if (!persist_ok(t))
            fail("ORDER", {what, " before every write of the line had its B response:", persist_open(t)});
          if (!persist_resperr_ok(t, r.resperr, exp_s))
            fail("RESPERR", $sformatf("%s: RespErr %0d, expected %s", what, r.resperr, exp_s));
          t.exp_err = r.resperr;
        end
      end
      CK_DBID_COMP: begin
        if (t.stash_slot >= 0 && !t.st_sent) served_plain(t);
        if (!t.dbid_sent) fail("ORDER", {what, " before DBIDResp"});
        if (t.wd_fuzzy) settle_fuzzy_wdata(t, r.resperr);
        else if (landed_before_data(t, r.resperr)) waive(t, t.slot);
        if (!(t.wd_done || t.wd_cancel)) fail("ORDER", {what, " before the slice had the write data"});
        else if (!snp_settled(t, 1)) fail("ORDER", {what, " before every snoop was answered"});
        else if (!t.w_applied) apply_write(t);
        // R's Comp before any CompData to a quarantined stashee shows that
        // the pull's lookup found the quarantine and the offer was posted
        if (t.stash_slot >= 0 && t.child != null && t.child.st == TS_ACCEPT && !t.child.refused &&
            pull_refusable(t.child)) begin
          undo_pull(t.child);
          wu_stash_step(t);
        end
        if (t.stash_slot >= 0 && !(t.wu_posted && (t.declined || (t.child != null && t.child.cd_done))))
          fail("ORDER", {what, " before the line was posted or sent to the stashee"});
      end
      default: ;
    endcase
    g = grant_of(t);
    if (r.resp != g && t.g_alt_v && r.resp == t.g_alt) g = t.g_alt;
    if (r.resp != g)
      fail("GRANT", $sformatf("%s: Resp %s, expected %s", what, rm_st_name(r.resp), rm_st_name(g)));
    if (r.resperr != t.exp_err)
      fail("RESPERR", $sformatf("%s: RespErr %0d, expected %0d", what, r.resperr, t.exp_err));
    t.comp_sent = 1;
    t.c_last_out = cyc;
    if (t.exp_ack && t.ck == CK_COMP) begin
      t.ack_armed = 1;
      t.c_ack_start = cyc;
    end
    if (t.ck == CK_COMP && t.r.op != `MHN_OP_EVICT && g != `MHN_ST_I) granted(t, g);
    if (t.r.op == `MHN_OP_EVICT && t.caching) get_line(t.line).cst[t.slot] = RM_I;
  endfunction

  // WRITE DATA PACING
  // Beats owed at the ports: two per write and one per atomic whose DBIDResp
  // or CompDBIDResp is out and whose wait has not ended. A node counts as
  // quarantined here from the cycle the model predicts it, which is no later
  // than the slice's own view, so this count never exceeds the slice's.
  function automatic int owed_write_beats();
    int n = 0;
    foreach (active[i]) begin
      rm_txn t = active[i];
      if (t.st != TS_ACCEPT || !t.exp_wd || !(t.dbid_sent || t.cdbid_sent) || t.wd_done || t.wd_cancel) continue;
      if (t.slot >= 0 && quar[t.slot]) continue;
      n += (rm_op_atomic(t.r.op) ? 1 : 2) - int'(t.wd_beats[0]) - int'(t.wd_beats[1]);
    end
    return n;
  endfunction

  function automatic void check_pacing(rm_txn t, string what);
    int own = rm_op_atomic(t.r.op) ? 1 : 2;
    int owed;
    if (!t.exp_wd || (t.slot >= 0 && quar[t.slot])) return;
    owed = owed_write_beats();
    if (owed + own > WD_BUDGET)
      fail("PACING", $sformatf("%s for %s while %0d write beats are owed", what, tname(t), owed));
  endfunction

  function automatic void out_rsp(rm_rsp_s r);
    bit [22:0] k = {r.tgt, r.txn};
    rm_txn t;
    if (r.src != home_nid_q) fail("FIELD", $sformatf("RSP opcode %0h with SrcID %0h", r.op, r.src));
    case (r.op)
      `MHN_RSP_PCRD_GRANT: begin
        out_grant(r);
        return;
      end
      `MHN_RSP_RETRY_ACK: begin
        out_retry(r);
        return;
      end
      `MHN_RSP_COMP, `MHN_RSP_COMP_DBID_RESP, `MHN_RSP_DBID_RESP, `MHN_RSP_STASH_DONE, `MHN_RSP_PERSIST: ;
      default: begin
        fail("OPCODE", $sformatf("slice sent RSP opcode %0h to %0h", r.op, r.tgt));
        return;
      end
    endcase
    if (r.op == `MHN_RSP_COMP && pull_key.exists(k) && pull_key[k].st == TS_ACCEPT && pull_refusable(pull_key[k])) begin
      out_pull_refused(pull_key[k], r);
      return;
    end
    if (!by_key.exists(k) || by_key[k].st == TS_DONE) begin
      fail("NOT_OUTSTANDING", $sformatf("RSP opcode %0h to %0h TxnID %0h, no such request outstanding", r.op,
                                        r.tgt, r.txn));
      return;
    end
    t = by_key[k];
    if (t.st == TS_REJECT) begin
      out_reject_comp(t, r);
      return;
    end
    if (t.st == TS_RETRIED) begin
      fail("NOT_OUTSTANDING", $sformatf("RSP opcode %0h for retried %s", r.op, tname(t)));
      return;
    end
    // A rejection the slice may make as the quarantine lands. A request
    // taken at the ingress and ended at L4 gets the same Comp, with no
    // record, so the fault is optional and DBID is not checked.
    if (!t.planned && t.maybe_rej && r.op == `MHN_RSP_COMP && r.resperr == `MHN_ERR_NDERR) begin
      rm_fault f;
      if (r.resp != `MHN_ST_I) fail("REJECT", $sformatf("Comp NDERR for %s with Resp %0d", tname(t), r.resp));
      drop_from_chain(t);
      t.rej_fc = t.maybe_fc;
      f = req_fault(t, t.maybe_fc, 0, "rejection as the quarantine lands");
      f.optional = 1;
      t.st = TS_DONE;
      forget(t);
      return;
    end
    // an accepted request of a quarantined node that reached L4 after the
    // quarantine: one Comp NDERR and nothing else
    if (!t.planned && t.slot >= 0 && quar[t.slot] && r.op == `MHN_RSP_COMP && r.resperr == `MHN_ERR_NDERR &&
        t.st != TS_REJECT) begin
      if (r.resp != `MHN_ST_I) fail("REJECT", $sformatf("Comp NDERR for %s with Resp %0d", tname(t), r.resp));
      drop_from_chain(t);
      t.st = TS_DONE;
      forget(t);
      return;
    end
    if (r.op inside {`MHN_RSP_COMP, `MHN_RSP_COMP_DBID_RESP, `MHN_RSP_DBID_RESP} && t.trk >= 0 && r.dbid != t.trk &&
        !t.q_reject)
      void'(convert_to_bi(t));
    start_service(t, $sformatf("RSP opcode %0h", r.op));
    if (t.q_reject && !(r.op == `MHN_RSP_COMP && r.resperr == `MHN_ERR_NDERR)) requalify(t);
    case (r.op)
      `MHN_RSP_COMP: out_comp(t, r);
      `MHN_RSP_COMP_DBID_RESP: begin
        if (t.ck != CK_COMPDBID) fail("COMPLETION", $sformatf("CompDBIDResp for %s", tname(t)));
        else if (t.cdbid_sent) fail("DUPLICATE", $sformatf("second CompDBIDResp for %s", tname(t)));
        else begin
          void'(bind_trk(t, r.dbid, "CompDBIDResp"));
          if (r.resp != `MHN_ST_I || r.resperr != 0)
            fail("FIELD", $sformatf("CompDBIDResp for %s with Resp %0d RespErr %0d", tname(t), r.resp, r.resperr));
          check_pacing(t, "CompDBIDResp");
          t.cdbid_sent = 1;
          t.c_dbid = cyc;
        end
      end
      `MHN_RSP_DBID_RESP: begin
        if (!(t.ck inside {CK_DBID_COMP, CK_DBID_COMPDATA}))
          fail("COMPLETION", $sformatf("DBIDResp for %s", tname(t)));
        else if (t.dbid_sent) fail("DUPLICATE", $sformatf("second DBIDResp for %s", tname(t)));
        else begin
          void'(bind_trk(t, r.dbid, "DBIDResp"));
          if (r.resp != `MHN_ST_I || r.resperr != 0)
            fail("FIELD", $sformatf("DBIDResp for %s with Resp %0d RespErr %0d", tname(t), r.resp, r.resperr));
          check_pacing(t, "DBIDResp");
          t.dbid_sent = 1;
          t.c_dbid = cyc;
        end
      end
      `MHN_RSP_STASH_DONE: begin
        if (!rm_op_stash_sep(t.r.op)) fail("COMPLETION", $sformatf("StashDone for %s", tname(t)));
        else if (t.stashdone_sent) fail("DUPLICATE", $sformatf("second StashDone for %s", tname(t)));
        else begin
          if (!t.comp_sent) fail("ORDER", $sformatf("StashDone before Comp for %s", tname(t)));
          if (t.stash_slot >= 0 && !t.st_sent) served_plain(t);
          // A threshold quarantine of the stashee lands within the log
          // window and ends the pull's CompAck wait, so a StashDone while
          // only that CompAck is missing shows the wait has ended.
          if (t.child != null && t.child.pull && t.child.st == TS_ACCEPT && t.child.cd_done && t.child.exp_ack &&
              !t.child.ack_got && quar_fuzzy(t.child.slot) && quar_fz[t.child.slot]) begin
            waive(t.child, t.child.slot);
            progress(t.child);
          end
          if (!stash_settled(t)) fail("ORDER", $sformatf("StashDone for %s before the stash ended", tname(t)));
          if (r.grp != t.r.grp)
            fail("FIELD", $sformatf("StashDone for %s carries group %0h, expected %0h", tname(t), r.grp, t.r.grp));
          t.stashdone_sent = 1;
        end
      end
      `MHN_RSP_PERSIST: begin
        if (t.r.op != `MHN_OP_CLEAN_SHARED_PERSIST_SEP) fail("COMPLETION", $sformatf("Persist for %s", tname(t)));
        else if (t.persist_sent) fail("DUPLICATE", $sformatf("second Persist for %s", tname(t)));
        else begin
          string exp_s;
          if (!t.comp_sent) fail("ORDER", $sformatf("Persist before Comp for %s", tname(t)));
          if (t.persist_seq < 0) t.persist_seq = get_line(t.line).wseq;
          if (!persist_ok(t))
            fail("ORDER", $sformatf("Persist for %s before every write of the line had its B response:%s", tname(t),
                                    persist_open(t)));
          if (r.grp != t.r.grp)
            fail("FIELD", $sformatf("Persist for %s carries PGroupID %0h, expected %0h", tname(t), r.grp, t.r.grp));
          if (!persist_resperr_ok(t, r.resperr, exp_s))
            fail("RESPERR", $sformatf("Persist for %s RespErr %0d, expected %s", tname(t), r.resperr, exp_s));
          t.persist_sent = 1;
        end
      end
      default: ;
    endcase
    progress(t);
  endfunction

  // A request whose source was quarantined within a few cycles of its first
  // message may have passed L4 before the quarantine

  function automatic void requalify(rm_txn t);
    if (t.slot < 0 || cyc > c_quar[t.slot] + Q_RACE) return;
    t.served_anyway = 1;
    t.planned = 0;
    plan(t);
  endfunction

  // A stash whose way could not be held is served as the plain request
  // A release ends with its sweep, which the model sees only at the next
  // register read. A lookup after the request and before that read may
  // still have found the stash target quarantined.
  function automatic bit target_released_since(rm_txn t);
    int ss = t.r.stashnidv ? slot_of(t.r.stashnid) : -1;
    return ss >= 0 && ss < 16 && rel_done_v[ss] && c_rel_done[ss] >= t.c_req;
  endfunction

  function automatic void served_plain(rm_txn t);
    if (!way_short(t) && !t.plain_stash && !target_released_since(t))
      fail("STASH", $sformatf("%s served without its stash to %0h although the set had a way to hold", tname(t),
                              t.r.stashnid));
    t.plain_stash = 1;
    t.declined = 1;
    t.st_ans = 1;
    if (t.w_applied) wu_stash_step(t);
  endfunction

  // SNP OUT

  function automatic bit snp_allows_sd(bit [4:0] op);
    return op inside {`MHN_SNP_ONCE, `MHN_SNP_ONCE_FWD, `MHN_SNP_CLEAN, `MHN_SNP_CLEAN_FWD, `MHN_SNP_SHARED,
                      `MHN_SNP_SHARED_FWD, `MHN_SNP_NOT_SHARED_DIRTY, `MHN_SNP_NOT_SHARED_DIRTY_FWD};
  endfunction

  function automatic bit snp_is_stash(bit [4:0] op);
    return op inside {`MHN_SNP_STASH_SHARED, `MHN_SNP_STASH_UNIQUE, `MHN_SNP_UNIQUE_STASH,
                      `MHN_SNP_MAKE_INVALID_STASH};
  endfunction

  function automatic bit [4:0] stash_snp_op(rm_txn t);
    if (t.r.op == `MHN_OP_WRITE_UNIQUE_FULL_STASH) return `MHN_SNP_MAKE_INVALID_STASH;
    if (t.r.op == `MHN_OP_WRITE_UNIQUE_PTL_STASH) return `MHN_SNP_UNIQUE_STASH;
    if (rm_op_stash_unique(t.r.op)) return `MHN_SNP_STASH_UNIQUE;
    return `MHN_SNP_STASH_SHARED;
  endfunction

  function automatic void out_stash_snp(rm_txn t, int ts, rm_snp_s s);
    string what = $sformatf("%s to slot %0d for %s", rm_snp_name(s.op), ts, tname(t));
    if (t.stash_slot < 0) begin
      fail("SNOOP", {what, ": this request has no usable stash target"});
      return;
    end
    if (ts != t.stash_slot) fail("SNOOP_TARGET", $sformatf("%s: stash target is slot %0d", what, t.stash_slot));
    if (s.op != stash_snp_op(t))
      fail("SNOOP_OP", $sformatf("%s: expected %s", what, rm_snp_name(stash_snp_op(t))));
    if (t.st_sent) fail("DUPLICATE", {what, ": second stash snoop"});
    if (s.dndp || s.rettosrc || s.dngtsd != 1'b1)
      fail("FIELD", $sformatf("%s: DoNotDataPull %0d RetToSrc %0d DoNotGoToSD %0d", what, s.dndp, s.rettosrc,
                              s.dngtsd));
    if (s.lpidv != t.r.stashlpidv || (t.r.stashlpidv && s.lpid != t.r.stashlpid))
      fail("FIELD", $sformatf("%s: StashLPID %0h/%0d, request has %0h/%0d", what, s.lpid, s.lpidv,
                              t.r.stashlpid, t.r.stashlpidv));
    t.st_sent = 1;
    t.c_st = cyc;
  endfunction

  function automatic void out_snp(rm_snp_s s);
    int ts = slot_of(s.tgt);
    rm_line L = get_line(s.line);
    rm_txn t = null;
    string what = $sformatf("%s to %0h line %h TxnID %0h", rm_snp_name(s.op), s.tgt, s.line, s.txn);
    if (s.src != home_nid_q) fail("FIELD", {what, ": SrcID is not home_nid"});
    if (ts < 0 || ts >= 16) begin
      fail("SNOOP_TARGET", {what, ": target is not a valid caching slot"});
      return;
    end
    if (s.txn >= `MHN_TRK_N) begin
      fail("TRACKER", {what, ": TxnID is not a tracker index"});
      return;
    end
    if (trk[s.txn] != null && trk[s.txn].st == TS_ACCEPT && trk[s.txn].line == s.line) begin
      t = trk[s.txn];
      if (t.child != null && t.child.st == TS_ACCEPT && !snp_is_stash(s.op)) t = t.child;
    end
    if (t == null) begin
      bit matched;
      t = line_candidate(L, 1, s.op, ts, matched);
      if (t != null && t.planned && t.trk >= 0 && t.trk != s.txn) begin
        // the entry in service has its own tracker: only a back-invalidation
        // can snoop with another, and it must wait for that entry
        if (s.op == `MHN_SNP_CLEAN_INVALID) t = start_bi(L, what);
        else if (convert_to_bi(t)) begin
          // The SnpCleanInvalid group taken for t was a back-invalidation's
          // that entered the chain ahead of it, and this is t's own lookup.
          start_service(t, what);
          if (t.q_reject) requalify(t);
        end else begin
          fail("TRACKER", $sformatf("%s: the line's entry in service, %s, uses tracker %0d", what, tname(t), t.trk));
          return;
        end
      end else if (!matched && s.op == `MHN_SNP_CLEAN_INVALID && (L.pres & ~qmask()) != 0) t = start_bi(L, what);
      else if (t != null && !t.planned) begin
        start_service(t, what);
        if (t.q_reject) requalify(t);
      end
      if (t == null) begin
        fail("UNCLASSIFIED", {what, ": no request to the line and no back-invalidation explains it"});
        return;
      end
      void'(bind_trk(t, s.txn, what));
    end
    if (t.line != s.line) begin
      fail("SNOOP", $sformatf("%s: tracker %0d belongs to %s", what, s.txn, tname(t)));
      return;
    end
    if (snp_is_stash(s.op)) begin
      out_stash_snp(t, ts, s);
      return;
    end
    if (!t.tgt[ts] && s.op == `MHN_SNP_CLEAN_INVALID && t.trk == s.txn && convert_to_bi(t)) t = trk[s.txn];
    if (!t.tgt[ts]) begin
      fail("SNOOP_TARGET", $sformatf("%s for %s: slot %0d is not a target (filter presence %04h owner %0s); line history:%s",
                                     what, tname(t), ts, t.pre_pres, t.pre_own_v ? $sformatf("%0d", t.pre_own) : "none",
                                     L.history()));
      return;
    end
    if (t.sent[ts]) begin
      fail("DUPLICATE", {what, ": second snoop to the node"});
      return;
    end
    if (s.op != t.sop[ts])
      fail("SNOOP_OP", $sformatf("%s for %s: expected %s", what, tname(t), rm_snp_name(t.sop[ts])));
    if (rm_snp_is_fwd(s.op)) begin
      rm_nid_t fn = t.r.src;
      rm_txn_t ft = t.pull ? t.pull_txn : t.r.txn;
      if (s.fwdnid != fn || s.fwdtxn != ft)
        fail("FIELD", $sformatf("%s: FwdNID %0h FwdTxnID %0h, expected %0h %0h", what, s.fwdnid, s.fwdtxn, fn, ft));
    end else if (s.fwdnid != 0 || s.fwdtxn != 0)
      fail("FIELD", {what, ": FwdNID or FwdTxnID set on a non-forwarding snoop"});
    if (s.rettosrc || !s.dndp || s.dngtsd != !snp_allows_sd(s.op) || s.lpidv)
      fail("FIELD", $sformatf("%s: RetToSrc %0d DoNotDataPull %0d DoNotGoToSD %0d StashLPIDValid %0d", what,
                              s.rettosrc, s.dndp, s.dngtsd, s.lpidv));
    t.sent[ts] = 1;
    t.c_snp[ts] = cyc;
    // A snoop planned before its target's quarantine may leave after it.
    // It is then a wait on a quarantined node and ends at once, unless it
    // forwards.
    if (quar_sure(ts) && !fwd_sent(t, ts)) begin
      settle_lost(t, ts, 0);
      progress(t);
    end
  endfunction

  // A back-invalidation of a filter victim: SnpCleanInvalid to the holders
  function automatic rm_txn start_bi(rm_line L, string what);
    rm_txn t;
    foreach (L.q[i])
      if (L.q[i].planned && !L.q[i].released) begin
        fail("ORDER", $sformatf("%s looks like a back-invalidation while %s holds the line", what,
                                tname(L.q[i])));
        return null;
      end
    if ((L.pres & ~qmask()) == 0) return null;
    t = new;
    t.id = next_id++;
    t.bi = 1;
    t.c_req = cyc;
    t.line = L.line;
    t.st = TS_ACCEPT;
    t.r.op = 0;
    active[t.id] = t;
    L.q.push_front(t);
    plan(t);
    return t;
  endfunction

  // DAT OUT

  function automatic void fix_expect(rm_txn t);
    rm_line L = get_line(t.line);
    t.exp_fixed = 1;
    if (rm_op_atomic(t.r.op) && !t.pull) begin
      if (!t.old_fixed) begin
        line_data(t, L, t.old_d, t.old_k, t.old_p);
        t.old_fixed = 1;
      end
      t.exp_d = t.old_d;
      t.exp_k = t.old_k;
      t.exp_p = t.old_p;
      if ((t.old_p[7:0] & rm_chunks(rm_atomic_target(t.r.op, t.r.addr, t.r.size))) != 0) t.exp_err = `MHN_ERR_DERR;
    end else if (t.pull && rm_op_wu_stash(t.r.op)) begin
      t.exp_d = t.parent.wu_d;
      t.exp_k = t.parent.wu_k;
      t.exp_p = t.parent.wu_p;
    end else if (t.got_sdata) begin
      t.exp_d = t.sdata;
      t.exp_k = t.sdk;
      t.exp_p = t.sdp;
    end else if (t.coherent) begin
      t.exp_d = L.val;
      t.exp_k = L.vk;
      t.exp_p = L.vp;
    end else begin
      t.exp_d = L.ms;
      t.exp_k = L.msk;
      t.exp_p = L.msp;
    end
    // A line read from memory alone takes RespErr beat by beat (see
    // out_compdata), and so does a StashOnce pull, whose read is an implicit
    // ReadShared or ReadUnique. A line merged over partial snoop data holds
    // memory bytes too, so a failed fill read gives both beats the RespErr
    // of the whole read, and so does an atomic's read. A WriteUnique*Stash
    // pull takes its RespErr from the make-whole read (wu_stash_step).
    if (t.mem_err && (t.ptl_fill || !t.got_sdata && rm_op_atomic(t.r.op))) t.exp_err = t.mem_err_code;
  endfunction

  // A read that arrived before a write error's B may have been forwarded
  // the posted line before the B came back
  function automatic bit write_error_alt(rm_txn t);
    rm_line L = get_line(t.line);
    return L.err_v && t.c_req < L.err_c && L.wseq == L.err_seq && !t.got_sdata && !t.pull &&
        !rm_op_atomic(t.r.op);
  endfunction

  function automatic bit before_write_error(rm_txn t, rm_dat_s d, rm_mask_t bm, bit [1:0] be_err);
    rm_line L = get_line(t.line);
    rm_data_t dv = d.dataid ? {d.data, 256'h0} : {256'h0, d.data};
    rm_data_t ed = t.coherent ? L.err_val : L.err_ms;
    rm_mask_t ek = t.coherent ? L.err_vk : L.err_msk;
    rm_pois_t ep = t.coherent ? L.err_vp : L.err_msp;
    if (!write_error_alt(t)) return 0;
    if (be_err == `MHN_ERR_OK && rm_diff(dv, ed, bm & ek) != 0) return 0;
    return ((d.poison ^ ep[d.dataid*4+:4]) & ep[8+d.dataid*4+:4]) == 0;
  endfunction

  function automatic void out_compdata(rm_txn t, rm_dat_s d);
    string what = $sformatf("CompData beat %0d for %s", d.dataid, tname(t));
    bit [2:0] g;
    rm_mask_t bm;
    rm_mask_t dm;
    rm_data_t dv;
    bit [1:0] be_err;
    bit main_ok;
    if (!(t.ck inside {CK_COMPDATA, CK_DBID_COMPDATA})) begin
      fail("COMPLETION", {what, ": this request completes with another message"});
      return;
    end
    if (t.fwded) begin
      fail("DUPLICATE", {what, ": the owner already forwarded the data"});
      return;
    end
    if (t.fwd_nomore) begin
      fail("DUPLICATE", {what, ": R's CompAck was taken while the forwarding snoop was open, so R gets nothing more"});
      return;
    end
    if (t.cd_beats[d.dataid]) begin
      fail("DUPLICATE", {what, ": beat sent twice"});
      return;
    end
    if (!snp_settled(t, 1)) fail("ORDER", {what, " before every snoop was answered"});
    if (t.ck == CK_DBID_COMPDATA && !t.dbid_sent) fail("ORDER", {what, " before DBIDResp"});
    void'(bind_trk(t, d.dbid, "CompData"));
    if (d.homenid != home_nid_q || d.src != home_nid_q)
      fail("FIELD", $sformatf("%s: HomeNID %0h SrcID %0h", what, d.homenid, d.src));
    if (d.be != '1) fail("FIELD", $sformatf("%s: BE %08h, expected all set", what, d.be));
    if (!t.exp_fixed) fix_expect(t);
    g = grant_of(t);
    if (d.resp != g && t.g_alt_v && d.resp == t.g_alt) g = t.g_alt;
    if (d.resp != g) fail("GRANT", $sformatf("%s: Resp %s, expected %s", what, rm_st_name(d.resp), rm_st_name(g)));
    be_err = t.exp_err;
    if (be_err == `MHN_ERR_OK && !t.got_sdata && !rm_op_atomic(t.r.op)) be_err = t.mem_beat_err[d.dataid];
    if (d.resperr != be_err) fail("RESPERR", $sformatf("%s: RespErr %0d, expected %0d", what, d.resperr, be_err));
    bm = d.dataid ? {32'hFFFF_FFFF, 32'h0} : {32'h0, 32'hFFFF_FFFF};
    dv = d.dataid ? {d.data, 256'h0} : {256'h0, d.data};
    dm = rm_diff(dv, t.exp_d, bm & t.exp_k);
    main_ok = !(be_err == `MHN_ERR_OK && dm != 0) &&
        ((d.poison ^ t.exp_p[d.dataid*4+:4]) & t.exp_p[8+d.dataid*4+:4]) == 0;
    // both beats of one read come from the same side of the error
    if (t.err_pick != 1 && before_write_error(t, d, bm, be_err)) begin
      if (!main_ok) t.err_pick = 2;
    end else if (t.err_pick == 2) begin
      fail("DATA", $sformatf("%s: the other beat was the line from before a write error's B, this one is not", what));
    end else if (write_error_alt(t)) t.err_pick = 1;
    if (t.err_pick == 2) ;
    else if (be_err == `MHN_ERR_OK && dm != 0)
      fail("DATA", $sformatf("%s: data differs at bytes %016h; expected%s; seen%s", what, dm,
                             rm_hex_bytes(t.exp_d, dm), rm_hex_bytes(dv, dm)));
    if (t.err_pick != 2 && ((d.poison ^ t.exp_p[d.dataid*4+:4]) & t.exp_p[8+d.dataid*4+:4]) != 0)
      fail("POISON", $sformatf("%s: poison %h, expected %h (known %h)", what, d.poison, t.exp_p[d.dataid*4+:4],
                               t.exp_p[8+d.dataid*4+:4]));
    t.cd_beats[d.dataid] = 1;
    t.c_last_out = cyc;
    if (t.cd_beats == 2'b11) begin
      t.cd_done = 1;
      t.ack_armed = 1;
      t.c_ack_start = cyc;
      n_cdata++;
      granted(t, g);
    end
    progress(t);
  endfunction

  function automatic void out_dat(rm_dat_s d);
    rm_txn t = null;
    bit [22:0] k = {d.tgt, d.txn};
    if (d.op != `MHN_DAT_COMP_DATA) begin
      fail("OPCODE", $sformatf("slice sent DAT opcode %0h to %0h", d.op, d.tgt));
      return;
    end
    if (pull_key.exists(k) && pull_key[k].st == TS_ACCEPT) t = pull_key[k];
    else if (by_key.exists(k) && by_key[k].st != TS_DONE) t = by_key[k];
    if (t == null) begin
      fail("NOT_OUTSTANDING", $sformatf("CompData to %0h TxnID %0h, no such request outstanding", d.tgt, d.txn));
      return;
    end
    if (t.st == TS_REJECT || t.st == TS_RETRIED) begin
      fail("NOT_OUTSTANDING", $sformatf("CompData for %s, which was %s", tname(t),
                                        t.st == TS_REJECT ? "rejected" : "retried"));
      return;
    end
    if (t.trk >= 0 && d.dbid != t.trk) void'(convert_to_bi(t));
    start_service(t, "CompData");
    if (t.q_reject) requalify(t);
    out_compdata(t, d);
  endfunction

  // RSP AND DAT IN

  // Fault of the RSP or DAT flit being handled
  int          cur_chan;
  bit [6:0]    cur_op;
  rm_txn       wd_fz_txn;  // write whose beat was taken while its node's quarantine may have landed

  function automatic void in_fault(int fc, bit [31:0] alt, rm_nid_t nid, rm_txn_t txn, bit [6:0] op, string why);
    rm_fault f = flit_fault(fc, cur_chan, nid, txn, cur_op, why);
    f.alt = alt;
  endfunction

  // Same, for a flit that belongs to entry t
  function automatic void in_fault_t(int fc, rm_txn t, rm_nid_t nid, rm_txn_t txn, string why);
    rm_fault f = flit_fault(fc, cur_chan, nid, txn, cur_op, why);
    fault_entry(f, t, 1);
  endfunction

  // Same, for a flit that names no entry (TRK_VALID 0, address 0)
  function automatic void in_fault_none(int fc, bit [31:0] alt, rm_nid_t nid, rm_txn_t txn, string why);
    rm_fault f = flit_fault(fc, cur_chan, nid, txn, cur_op, why);
    f.alt = alt;
    fault_entry(f, null, 1);
  endfunction

  // The entry a CompAck's TxnID gives, when the model has it active
  function automatic rm_txn active_entry(rm_txn_t txn);
    rm_txn c[2];
    if (txn >= `MHN_TRK_N || trk[txn] == null) return null;
    c[0] = trk[txn].child;
    c[1] = trk[txn];
    foreach (c[i]) if (c[i] != null && c[i].st == TS_ACCEPT) return c[i];
    return null;
  endfunction

  // Which snoop of tracker idx the answer of slot s belongs to
  function automatic rm_txn snp_owner(int idx, int s, output bit stash, output bit dup, output bit late);
    rm_txn c[2];
    stash = 0;
    dup = 0;
    late = 0;
    if (idx >= `MHN_TRK_N || trk[idx] == null) return null;
    c[0] = trk[idx].child;
    c[1] = trk[idx];
    foreach (c[i]) begin
      if (c[i] == null || c[i].st != TS_ACCEPT) continue;
      if (c[i].sent[s] && !c[i].ans[s]) return c[i];
      if (c[i].st_sent && c[i].stash_slot == s && !c[i].st_ans) begin
        stash = 1;
        return c[i];
      end
    end
    foreach (c[i]) begin
      if (c[i] == null) continue;
      if (c[i].lost[s]) late = 1;
      else if (c[i].ans[s] || (c[i].st_ans && c[i].stash_slot == s)) dup = 1;
    end
    return null;
  endfunction

  // Answer kinds
  localparam int AK_RESP = 0;
  localparam int AK_DATA = 1;
  localparam int AK_PTL = 2;
  localparam int AK_FWDED = 3;
  localparam int AK_DATAFWDED = 4;

  function automatic bit in_set(bit [2:0] v, bit [7:0] set);
    return set[v];
  endfunction

  // Allowed owner answers per snoop, as sets of Resp values (bit n = Resp n)
  // for each answer kind; forwarded kinds also need the FwdState set
  function automatic bit owner_answer_ok(bit [4:0] op, int kind, bit [2:0] x, bit [2:0] f);
    localparam bit [7:0] I = 8'b1 << `MHN_ST_I;
    localparam bit [7:0] SC = 8'b1 << `MHN_ST_SC;
    localparam bit [7:0] UC = 8'b1 << `MHN_ST_UC;
    localparam bit [7:0] SD = 8'b1 << `MHN_ST_SD;
    localparam bit [7:0] IPD = 8'b1 << `MHN_ST_I_PD;
    localparam bit [7:0] SCPD = 8'b1 << `MHN_ST_SC_PD;
    localparam bit [7:0] UCPD = 8'b1 << `MHN_ST_UC_PD;
    bit fwd_op = rm_snp_is_fwd(op);
    bit [4:0] base = fwd_op ? (op == `MHN_SNP_SHARED_FWD ? `MHN_SNP_SHARED :
                               op == `MHN_SNP_CLEAN_FWD ? `MHN_SNP_CLEAN :
                               op == `MHN_SNP_ONCE_FWD ? `MHN_SNP_ONCE :
                               op == `MHN_SNP_NOT_SHARED_DIRTY_FWD ? `MHN_SNP_NOT_SHARED_DIRTY :
                               op == `MHN_SNP_PREFER_UNIQUE_FWD ? `MHN_SNP_PREFER_UNIQUE : `MHN_SNP_UNIQUE) : op;
    if (kind == AK_FWDED || kind == AK_DATAFWDED) begin
      if (!fwd_op) return 0;
      case (base)
        `MHN_SNP_ONCE:
        return f == `MHN_ST_I && (kind == AK_FWDED ? in_set(x, I | SC | UC | SD) : in_set(x, IPD | SCPD));
        `MHN_SNP_CLEAN, `MHN_SNP_SHARED, `MHN_SNP_NOT_SHARED_DIRTY:
        return f == `MHN_ST_SC && (kind == AK_FWDED ? in_set(x, I | SC | SD) : in_set(x, IPD | SCPD));
        default: return kind == AK_FWDED && x == `MHN_ST_I && (f == `MHN_ST_UC || f == `MHN_ST_UC_PD);
      endcase
    end
    if (kind == AK_PTL) return x == `MHN_ST_I_PD && base != `MHN_SNP_MAKE_INVALID;
    case (base)
      `MHN_SNP_ONCE: return kind == AK_RESP ? in_set(x, I | SC | UC) : in_set(x, I | SC | UC | SD | IPD | SCPD);
      `MHN_SNP_CLEAN, `MHN_SNP_SHARED, `MHN_SNP_NOT_SHARED_DIRTY:
      return kind == AK_RESP ? in_set(x, I | SC) : in_set(x, I | SC | SD | IPD | SCPD);
      `MHN_SNP_UNIQUE, `MHN_SNP_PREFER_UNIQUE, `MHN_SNP_CLEAN_INVALID:
      return kind == AK_RESP ? x == `MHN_ST_I : in_set(x, I | IPD);
      `MHN_SNP_MAKE_INVALID: return kind == AK_RESP && x == `MHN_ST_I;
      `MHN_SNP_CLEAN_SHARED:
      return kind == AK_RESP ? in_set(x, I | SC | UC) : in_set(x, I | SC | UC | IPD | SCPD | UCPD);
      default: return 0;
    endcase
  endfunction

  function automatic bit answer_ok(rm_txn t, int s, int kind, bit [2:0] x, bit [2:0] f);
    if (t.pre_own_v && t.pre_own == s) return owner_answer_ok(t.sop[s], kind, x, f);
    if (kind != AK_RESP) return 0;
    return x == `MHN_ST_I || (x == `MHN_ST_SC && t.sop[s] == `MHN_SNP_CLEAN_SHARED);
  endfunction

  // Final state of a snoopee from its answer
  function automatic rm_cst_e answer_cst(bit [2:0] x);
    case (x)
      `MHN_ST_SC, `MHN_ST_SC_PD: return RM_SC;
      `MHN_ST_UC, `MHN_ST_UC_PD: return RM_UC;
      `MHN_ST_SD: return RM_SD;
      default: return RM_I;
    endcase
  endfunction

  // Data of a completed snoop answer
  function automatic void take_snoop_data(rm_txn t, int s, bit pd, bit fwded, rm_data_t d, rm_mask_t k,
                                          rm_pois_t p, rm_mask_t need);
    rm_line L = get_line(t.line);
    t.got_sdata = !fwded;
    t.sdata = d;
    t.sdk = k;
    t.sdp = p;
    t.sneed = need;
    t.spd |= pd;
    if (pd) begin
      L.val = d;
      L.vk = k;
      L.vp = p;
      if (fwded || (!t.pd_to_r && !t.discard && !rm_op_atomic(t.r.op) && !rm_op_write_unique(t.r.op))) begin
        rm_wver v = post_version(L, d, k, p, need, 1);
        // a back-invalidation counts toward the chain cap until its write is posted
        if (t.bi) v.owner_id = t.id;
        v.owner = t;
        t.posted_pd = 1;
      end else if (t.discard) begin
        // sent to R at most, never written: memory keeps its value
        L.val = L.ms;
        L.vk = L.msk;
        L.vp = L.msp;
      end
    end else begin
      rm_mask_t dm = rm_diff(d, L.val, L.vk & k);
      if (!L.newer && dm != 0)
        fail("STIMULUS", $sformatf("clean snoop data from slot %0d for %s differs from the line at bytes %016h",
                                   s, tname(t), dm));
      L.val = rm_merge(L.val, d, k);
      L.vk |= k;
      L.vp = p;
    end
  endfunction

  // Apply an allowed answer (the first beat of a data answer)
  function automatic void take_answer(rm_txn t, int s, int kind, bit [2:0] x, bit [2:0] f);
    rm_line L = get_line(t.line);
    rm_cst_e fin = answer_cst(x);
    bit owner = t.pre_own_v && t.pre_own == s;
    bit data = kind == AK_DATA || kind == AK_PTL || kind == AK_DATAFWDED;
    t.ans[s] = 1;
    if (!data) t.sbeats[s] = 2'b11;
    L.cst[s] = fin;
    if (kind == AK_FWDED || kind == AK_DATAFWDED) begin
      t.fwded = 1;
      t.fwd_state = f;
      if (!t.ack_armed) begin
        t.ack_armed = 1;
        t.c_ack_start = cyc;
      end
      if (t.caching) L.cst[t.slot] = rm_resp_cst(f);
    end
    if (t.fwd_nomore && fwd_answered(t) && s == t.fwd_slot) ack_unbacked(t);
    if (owner && t.discard && !data) begin
      // the owner's copy is discarded: memory holds the line again
      L.val = L.ms;
      L.vk  = L.msk;
      L.vp  = L.msp;
    end
    if (owner) begin
      if (data) L.newer = fin == RM_UC;
      else L.newer = (fin inside {RM_UC, RM_SD}) || (t.fwded && rm_cst_unique(rm_resp_cst(f)));
    end
  endfunction

  // An answer outside its set counts as Resp I without data
  function automatic void bad_answer(rm_txn t, int s, string why, rm_nid_t nid, rm_txn_t txn, bit is_dat);
    rm_line L = get_line(t.line);
    in_fault_t(`MHN_FC_DIRTY_CLAIM, t, nid, txn, $sformatf("answer of slot %0d to %s: %s", s,
                                                           rm_snp_name(t.sop[s]), why));
    t.ans[s] = 1;
    t.bad_ans[s] = 1;
    t.sbeats[s] = is_dat ? 2'b00 : 2'b11;
    L.cst[s] = RM_I;
    if (t.pre_own_v && t.pre_own == s) owner_lost(t, s, "owner answer outside its set");
  endfunction

  function automatic void owner_lost(rm_txn t, int s, string why);
    rm_line L = get_line(t.line);
    // MakeUnique and MakeInvalid discard the owner's data, so nothing is
    // lost: memory holds the line again
    if (t.r.op inside {`MHN_OP_MAKE_UNIQUE, `MHN_OP_MAKE_INVALID}) begin
      L.val = L.ms;
      L.vk  = L.msk;
      L.vp  = L.msp;
      L.newer = 0;
      return;
    end
    void'(entry_fault(`MHN_FC_OWNER_LOST, nt_nid[s], 1, t, why));
    // the filter keeps its owner record until a lookup or the release sweep
    lose_line(L, why);
    t.lost_data = 1;
  endfunction

  function automatic void stash_answer(rm_txn t, int s, int kind, bit [2:0] x, bit pull, rm_txn_t pull_txn,
                                       rm_nid_t nid, rm_txn_t txn);
    t.st_ans = 1;
    if (kind != AK_RESP || x != `MHN_ST_I) begin
      in_fault_t(`MHN_FC_DIRTY_CLAIM, t, nid, txn, "stash target answers with a state or data it cannot hold");
      pull = 0;
    end
    if (!pull) begin
      t.declined = 1;
      progress(t);
      return;
    end
    t.pulled = 1;
    t.pull_txn = pull_txn;
    if (rm_op_stash_once(t.r.op)) start_pull(t);
    else progress(t);  // a WriteUnique offer is pulled once its line is whole
  endfunction

  // Implicit read of a DataPull, served under the stash's tracker
  function automatic void start_pull(rm_txn t);
    plan(new_pull(t));
  endfunction

  // A pull whose second lookup finds the stashee quarantined: the stashee
  // gets one Comp NDERR and nothing else
  function automatic void refuse_pull(rm_txn t);
    rm_txn c = new_pull(t);
    c.refused = 1;
    c.ck = CK_COMP;
    c.exp_ack = 0;
    c.exp_err = `MHN_ERR_NDERR;
    c.planned = 1;
    c.c_plan = cyc;
  endfunction

  // The ports do not show when the second lookup ran. A stashee quarantined
  // before the pull sent anything may have been found by it.
  function automatic bit pull_refusable(rm_txn c);
    return c.refused || (quar[c.slot] && c.sent == 0 && c.cd_beats == 0 && !c.ar_seen);
  endfunction

  function automatic void out_pull_refused(rm_txn c, rm_rsp_s r);
    if (r.resperr != `MHN_ERR_NDERR || r.resp != `MHN_ST_I)
      fail("REJECT", $sformatf("Comp for %s, whose stashee is quarantined: RespErr %0d Resp %0d, expected NDERR I",
                               tname(c), r.resperr, r.resp));
    if (!c.refused) undo_pull(c);
    c.comp_sent = 1;
    c.c_last_out = cyc;
    retire(c);
  endfunction

  // The lookup came after the quarantine, so the plan made at the DataPull
  // or when the line was whole is undone
  function automatic void undo_pull(rm_txn c);
    rm_txn t = c.parent;
    rm_line L = get_line(c.line);
    L.pres = c.pre_pres;
    L.own_v = c.pre_own_v;
    L.own = c.pre_own;
    c.refused = 1;
    c.ck = CK_COMP;
    c.exp_err = `MHN_ERR_NDERR;
    c.tgt = '0;
    c.exp_ack = 0;
    t.declined = 1;
    if (rm_op_wu_stash(t.r.op)) t.wu_posted = 0;
  endfunction

  function automatic rm_txn new_pull(rm_txn t);
    rm_txn c = new;
    int s = t.stash_slot;
    c.id = next_id++;
    c.pull = 1;
    c.parent = t;
    c.r = t.r;
    c.r.src = nt_nid[s];
    c.r.txn = t.pull_txn;
    c.pull_txn = t.pull_txn;
    c.r.expcompack = 1;
    if (rm_op_stash_once(t.r.op))
      c.r.op = rm_op_stash_unique(t.r.op) ? `MHN_OP_READ_UNIQUE : `MHN_OP_READ_SHARED;
    c.c_req = cyc;
    c.line = t.line;
    c.slot = s;
    c.caching = 1;
    c.trusted = nt_trusted[s];
    c.st = TS_ACCEPT;
    c.trk = t.trk;
    c.c_first = cyc;
    t.child = c;
    active[c.id] = c;
    pull_key[{c.r.src, c.pull_txn}] = c;
    return c;
  endfunction

  // First (or only) flit of a snoop answer. Returns the transaction whose
  // snoop it answers when more data beats are to follow.
  function automatic rm_txn in_snpresp(rm_nid_t src, int s, rm_txn_t txn, int kind, bit [2:0] x, bit [2:0] f,
                                       bit pull, rm_txn_t dbid);
    bit stash;
    bit dup;
    bit late;
    rm_txn t;
    bit is_dat = kind inside {AK_DATA, AK_PTL, AK_DATAFWDED};
    int ufc = is_dat ? `MHN_FC_UNEXP_DAT : `MHN_FC_UNEXP_RSP;
    if (s < 0 || s >= 16) begin
      in_fault_none(ufc, 0, src, txn, "snoop answer from a node that is not a caching slot");
      return null;
    end
    t = snp_owner(txn, s, stash, dup, late);
    if (t == null) begin
      if (late) begin
        late_fwd_answer(txn, s, kind);
        return null;  // settled by timeout or quarantine, dropped
      end
      if (pull && !is_dat) in_fault_none(`MHN_FC_BAD_DATAPULL, 0, src, txn, "DataPull with no stash snoop to answer");
      else if (dup) in_fault(`MHN_FC_DUP_SNPRESP, 0, src, txn, 0, "second answer to one snoop");
      else in_fault_none(ufc, 0, src, txn, "answer to no outstanding snoop");
      return null;
    end
    if (stash) begin
      stash_answer(t, s, kind, x, pull, dbid, src, txn);
      return null;
    end
    if (pull) begin
      in_fault_t(`MHN_FC_BAD_DATAPULL, t, src, txn, "DataPull in the answer to a snoop that is not a stash snoop");
    end
    if (!answer_ok(t, s, kind, x, f)) begin
      bad_answer(t, s, $sformatf("answer kind %0d Resp %s FwdState %s is not in the set", kind, rm_st_name(x),
                                 rm_st_name(f)), src, txn, is_dat);
      if (is_dat) t.c_fwd_beat = cyc;
      else fwd_answer_in(t, s, kind == AK_FWDED);
      progress(t);
      return is_dat ? t : null;
    end
    if (!is_dat) begin
      fwd_answer_in(t, s, kind == AK_FWDED);
      take_answer(t, s, kind, x, f);
      progress(t);
      return null;
    end
    t.ans[s] = 1;
    t.sbeats[s] = 2'b00;
    t.c_fwd_beat = cyc;
    return t;
  endfunction

  function automatic void in_compack(rm_rsp_s r, int s);
    rm_txn c[2];
    rm_txn t = null;
    if (r.txn >= `MHN_TRK_N || trk[r.txn] == null) begin
      in_fault(`MHN_FC_UNEXP_RSP, (32'd1 << `MHN_FC_DUP_COMPACK), r.src, r.txn, 0, "CompAck to no tracker");
      return;
    end
    c[0] = trk[r.txn].child;
    c[1] = trk[r.txn];
    foreach (c[i])
      if (t == null && c[i] != null && c[i].exp_ack && c[i].r.src == r.src && c[i].st == TS_ACCEPT) t = c[i];
    // a CompAck the slice stopped waiting for while the node was quarantined
    foreach (c[i]) if (t == null && c[i] != null && c[i].ack_waived && c[i].r.src == r.src) return;
    if (t == null) begin
      bit was = 0;
      rm_txn active = active_entry(r.txn);
      rm_fault f;
      foreach (c[i]) if (c[i] != null && c[i].exp_ack && c[i].r.src == r.src && c[i].ack_got) was = 1;
      if (was) begin
        f = flit_fault(`MHN_FC_DUP_COMPACK, cur_chan, r.src, r.txn, cur_op, "second CompAck");
        f.alt = 32'd1 << `MHN_FC_UNEXP_RSP;
      end else f = flit_fault(`MHN_FC_UNEXP_RSP, cur_chan, r.src, r.txn, cur_op, "CompAck the tracker does not expect");
      // an entry the model has active is named; a retired one may already
      // have been given to a request whose DBID the ports have not shown
      if (active != null) fault_entry(f, active, 1);
      return;
    end
    if (t.ack_got) begin
      in_fault_t(`MHN_FC_DUP_COMPACK, t, r.src, r.txn, "second CompAck");
      return;
    end

    // grant sent, or the owner's forwarded answer in. A forwarded answer
    // outside its set, late or dropped for want of a link credit starts the
    // wait too, and R then gets nothing more once its CompAck is in.
    if (t.cd_done || t.comp_sent || t.ack_armed) begin
      t.ack_got = 1;
      if (!t.cd_done && !t.comp_sent && !t.fwded && t.cd_beats == 2'b00) t.fwd_nomore = 1;
      progress(t);
      return;
    end

    // forwarding snoop open, up to the cycle its answer is in
    if (fwd_phase(t)) begin
      t.ack_got = 1;
      t.fwd_nomore = 1;
      if (fwd_answered(t)) ack_unbacked(t);
      progress(t);
      return;
    end
    in_fault_t(`MHN_FC_UNEXP_RSP, t, r.src, r.txn, "CompAck before the grant");
  endfunction

  function automatic bit fwd_open(rm_txn t);
    int s = t.fwd_slot;
    if (s < 0 || !fwd_sent(t, s)) return 0;
    return !(t.ans[s] && t.sbeats[s] == 2'b11);
  endfunction

  // The CompAck phase of a forwarding snoop ends in the cycle its answer is
  // in, or in the cycle before its expiry
  function automatic bit fwd_phase(rm_txn t);
    if (t.fwd_slot < 0 || !fwd_sent(t, t.fwd_slot)) return 0;
    if (t.fwd_ans_in) return t.c_fwd_ans == cyc;
    if (t.lost[t.fwd_slot]) return int'(cyc) <= t.c_fwd_end;
    return fwd_open(t);
  endfunction

  // answered in full, within its set and without forwarding, and taken
  function automatic bit fwd_answered(rm_txn t);
    int s = t.fwd_slot;
    if (s < 0 || !fwd_sent(t, s)) return 0;
    return t.fwd_ans_in && t.ans[s] && t.sbeats[s] == 2'b11 && !t.lost[s] && !t.bad_ans[s] && !t.fwded;
  endfunction

  // The first answer of the forwarding snoop's target is in. Whether it is
  // late, outside its set or without a link credit, it ends the phase, and
  // a forwarded one starts the CompAck wait.
  function automatic void fwd_answer_in(rm_txn t, int s, bit forwarded);
    if (!fwd_sent(t, s) || t.fwd_ans_in) return;
    t.fwd_ans_in = 1;
    t.c_fwd_ans = cyc;
    if (forwarded && t.exp_ack && !t.ack_armed) begin
      t.ack_armed = 1;
      t.c_ack_start = cyc;
    end
  endfunction

  // The forward of entry idx to slot s that timed out with its phase still
  // running: a data answer whose other beat was valid at the deadline
  function automatic rm_txn late_fwd(rm_txn_t idx, int s);
    rm_txn c[2];
    if (s < 0 || s >= 16 || idx >= `MHN_TRK_N || trk[idx] == null) return null;
    c[0] = trk[idx].child;
    c[1] = trk[idx];
    foreach (c[i])
      if (c[i] != null && c[i].st inside {TS_ACCEPT, TS_DONE} && fwd_sent(c[i], s) && c[i].lost[s] &&
          !c[i].fwd_ans_in && int'(cyc) <= c[i].c_fwd_end)
        return c[i];
    return null;
  endfunction

  function automatic void late_fwd_answer(rm_txn_t idx, int s, int kind);
    rm_txn t = late_fwd(idx, s);
    if (t != null) fwd_answer_in(t, s, kind == AK_FWDED || kind == AK_DATAFWDED);
  endfunction

  // The open forward of entry idx to slot s, whose answer is not in yet
  function automatic rm_txn open_fwd(rm_txn_t idx, int s);
    rm_txn c[2];
    if (s < 0 || s >= 16 || idx >= `MHN_TRK_N || trk[idx] == null) return null;
    c[0] = trk[idx].child;
    c[1] = trk[idx];
    foreach (c[i])
      if (c[i] != null && c[i].st == TS_ACCEPT && fwd_sent(c[i], s) && !c[i].fwd_ans_in &&
          !(c[i].ans[s] && c[i].sbeats[s] == 2'b11))
        return c[i];
    return null;
  endfunction

  // SNOOP ANSWERS WITHOUT A LINK CREDIT
  // The slice drops the flit, so the snoop stays open until its timeout,
  // but the owner's answer is in all the same.
  function automatic void uncredited_rsp(rm_rsp_s r);
    int s = slot_of(r.src);
    rm_txn t;
    if (!(r.op inside {`MHN_RSP_SNP_RESP, `MHN_RSP_SNP_RESP_FWDED})) return;
    t = open_fwd(r.txn, s);
    if (t == null) t = late_fwd(r.txn, s);
    if (t != null) fwd_answer_in(t, s, r.op == `MHN_RSP_SNP_RESP_FWDED);
  endfunction

  function automatic void uncredited_dat(rm_dat_s d);
    int s = slot_of(d.src);
    rm_txn t;
    if (!(d.op inside {`MHN_DAT_SNP_RESP_DATA, `MHN_DAT_SNP_RESP_DATA_PTL, `MHN_DAT_SNP_RESP_DATA_FWDED})) return;
    t = open_fwd(d.txn, s);
    if (t == null) t = late_fwd(d.txn, s);
    if (t == null) return;
    t.fwd_nc_beats[d.dataid] = 1;
    if (((t.ans[s] ? t.sbeats[s] : 2'b00) | t.fwd_nc_beats) == 2'b11)
      fwd_answer_in(t, s, d.op == `MHN_DAT_SNP_RESP_DATA_FWDED);
  endfunction

  // A CompAck taken while the forward was open acknowledged data that the
  // owner then did not send
  function automatic void ack_unbacked(rm_txn t);
    rm_fault f = flit_fault(`MHN_FC_UNEXP_RSP, 2, t.r.src, rm_txn_t'(t.trk), `MHN_RSP_COMP_ACK,
                            $sformatf("CompAck of %s taken while the forward was open, owner answered without it",
                                      tname(t)));
    fault_entry(f, t, 1);
  endfunction

  // An answer to a forwarding snoop sent before its target's quarantine is
  // checked and merged like any other
  function automatic bit answers_open_fwd(rm_txn_t txn, int s);
    rm_txn c[2];
    if (s < 0 || s >= 16 || txn >= `MHN_TRK_N || trk[txn] == null) return 0;
    c[0] = trk[txn].child;
    c[1] = trk[txn];
    foreach (c[i])
      if (c[i] != null && c[i].st == TS_ACCEPT && fwd_sent(c[i], s) && !(c[i].ans[s] && c[i].sbeats[s] == 2'b11))
        return 1;
    return 0;
  endfunction

  // In a quarantine cycle the ports leave uncertain, the model has already
  // ended the node's waits and follows the refused outcome for them. A flit
  // that would have answered one of them is then refused as well, so its
  // QUARANTINED record is owed where taking it would have changed the
  // outcome: write data other than a non-owner's copy-back, and an owner's
  // snoop answer other than to MakeUnique or MakeInvalid. Elsewhere both
  // outcomes agree and either record stands.
  function automatic bit answers_ended_wait(int s, rm_nid_t src, rm_txn_t txn, bit wdata);
    rm_txn c[2];
    if (txn >= `MHN_TRK_N || trk[txn] == null) return 0;
    c[0] = trk[txn].child;
    c[1] = trk[txn];
    foreach (c[i]) begin
      bit owner;
      if (c[i] == null || c[i].c_ended != int'(cyc)) continue;
      owner = c[i].pre_own_v && c[i].pre_own == s;
      if (wdata && c[i].r.src == src && c[i].exp_wd && c[i].wd_timeout &&
          (c[i].ck != CK_COMPDBID || (owner && !(c[i].r.op inside {`MHN_OP_WRITE_EVICT_FULL,
                                                                  `MHN_OP_WRITE_EVICT_OR_EVICT}))))
        return 1;
      if (!wdata && s < 16 && c[i].sent[s] && c[i].lost[s] && !fwd_sent(c[i], s) && owner &&
          !(c[i].r.op inside {`MHN_OP_MAKE_UNIQUE, `MHN_OP_MAKE_INVALID}))
        return 1;
    end
    return 0;
  endfunction

  // Opcodes each RSP lane carries; the single RSP link carries both sets
  function automatic bit lane_carries(int lane, bit [4:0] op);
    if (lane == IN_ACK) return op == `MHN_RSP_COMP_ACK;
    return op == `MHN_RSP_SNP_RESP || op == `MHN_RSP_SNP_RESP_FWDED;
  endfunction

  function automatic void in_rsp(rm_rsp_s r, int lane);
    int s = slot_of(r.src);
    int n_before = -1;
    bit at_edge = 0;
    bit lately = 0;
    cur_chan = 2;
    cur_op = r.op;
    // the lane check comes before the source checks
    if (lane != IN_RSP && !lane_carries(lane, r.op)) begin
      in_fault(`MHN_FC_WRONG_LANE, 0, r.src, r.txn, 0, $sformatf("RSP opcode %0h on the %s", r.op,
                                                                  lane == IN_ACK ? "acknowledgement lane" :
                                                                  "snoop-response lane"));
      return;
    end
    if (s < 0) begin
      in_fault(`MHN_FC_UNKNOWN_SRC, 0, r.src, r.txn, 0, "RSP from an unknown source");
      return;
    end
    if (quar[s] && !(r.op != `MHN_RSP_COMP_ACK && answers_open_fwd(r.txn, s))) begin
      if (!quar_fuzzy(s) || (r.op != `MHN_RSP_COMP_ACK && answers_ended_wait(s, r.src, r.txn, 0))) begin
        in_fault(`MHN_FC_QUARANTINED, 0, r.src, r.txn, 0, "RSP from a quarantined node");
        return;
      end
      n_before = faults.size();
      at_edge = releasing[s];
    end else if (released_lately(s)) begin
      n_before = faults.size();
      at_edge = 1;
      lately = 1;
    end
    case (r.op)
      `MHN_RSP_COMP_ACK: in_compack(r, s);
      `MHN_RSP_SNP_RESP: void'(in_snpresp(r.src, s, r.txn, AK_RESP, r.resp, `MHN_ST_I, r.fwdstate[0], r.dbid));
      `MHN_RSP_SNP_RESP_FWDED: void'(in_snpresp(r.src, s, r.txn, AK_FWDED, r.resp, r.fwdstate, 0, r.dbid));
      default: in_fault(`MHN_FC_UNEXP_RSP, 0, r.src, r.txn, 0, $sformatf("RSP opcode %0h from a requester", r.op));
    endcase
    if (n_before >= 0) refused_instead(n_before, r.src, r.txn, "RSP from a quarantined node", at_edge);
    if (lately) edge_after(n_before, r.src, c_rel_done[s]);
  endfunction

  // A flit whose node's quarantine may not have landed is taken as
  // accepted, and the slice may refuse it instead. A fault of the taken
  // flit may then be logged as QUARANTINED, and a flit that gives no fault
  // when taken may still give one QUARANTINED record.
  function automatic void refused_instead(int n_before, rm_nid_t src, rm_txn_t txn, string why, bit at_edge = 0);
    bit any = 0;
    for (int i = n_before; i < faults.size(); i++)
      if (faults[i].nid == src && faults[i].fc != `MHN_FC_QUARANTINE) begin
        faults[i].alt[`MHN_FC_QUARANTINED] = 1;
        faults[i].rel_edge = at_edge;
        any = 1;
      end
    if (!any) begin
      in_fault(`MHN_FC_QUARANTINED, 0, src, txn, 0, why);
      faults[$].optional = 1;
      faults[$].rel_edge = at_edge;
    end
  endfunction

  // WRITE DATA AS A THRESHOLD QUARANTINE LANDS
  // The landing refuses the node's later beats and ends the write's wait
  // as a write data timeout. A write with a Comp of its own shows the
  // outcome there, so its data is held back until that Comp. Stash writes
  // offer the line before R's Comp and are not held.
  function automatic bit fuzzy_wdata_ok(rm_txn t, int s);
    return s >= 0 && t.slot == s && quar[s] && quar_fz[s] && cyc <= c_quar[s] + LOG_WINDOW &&
        t.ck == CK_DBID_COMP && !rm_op_wu_stash(t.r.op);
  endfunction

  // Comp of such a write. NDERR says the last beat was refused, which logs
  // it as QUARANTINED, and RespErr OK says every beat was taken, which logs
  // none of them. An atomic whose memory read ended with DECERR answers
  // NDERR either way, and its records stay open.
  function automatic void settle_fuzzy_wdata(rm_txn t, bit [1:0] resperr);
    bit refused = resperr == `MHN_ERR_NDERR;
    bit unsure = rm_op_atomic(t.r.op) && t.mem_err && t.mem_err_code == `MHN_ERR_NDERR;
    t.wd_fuzzy = 0;
    if (refused && !unsure) begin
      t.wd_done = 0;
      t.wd_cancel = 1;
      t.wd_timeout = 1;
      if (t.wd_fz_rec.size() != 0) t.wd_fz_rec[$].optional = 0;
    end else if (!unsure)
      foreach (t.wd_fz_rec[i]) begin
        rm_fault f = t.wd_fz_rec[i];
        if (f.matched && !f.merged)
          fail("LOG", $sformatf("write beat of %s logged as QUARANTINED, but its Comp says the beats were taken",
                                tname(t)));
        f.matched = 1;
      end
    t.wd_fz_rec.delete();
  endfunction

  // A Comp NDERR before the last beat: the landing ended the wait
  function automatic bit landed_before_data(rm_txn t, bit [1:0] resperr);
    return resperr == `MHN_ERR_NDERR && !(t.wd_done || t.wd_cancel) && t.slot >= 0 && quar[t.slot] &&
        quar_fz[t.slot] && cyc <= c_quar[t.slot] + LOG_WINDOW && t.ck == CK_DBID_COMP && !rm_op_wu_stash(t.r.op);
  endfunction

  // The faults of a flit taken just after a release end belong to that
  // release, which the flit itself may quarantine the node again after
  function automatic void edge_after(int n_before, rm_nid_t src, int unsigned c_rel);
    for (int i = n_before; i < faults.size(); i++)
      if (faults[i].rel_edge && faults[i].nid == src) begin
        faults[i].edge_rel_v = 1;
        faults[i].c_edge_rel = c_rel;
      end
  endfunction

  // write data beat
  function automatic void in_wdata(rm_dat_s d, int s);
    rm_txn t = (d.txn < `MHN_TRK_N) ? trk[d.txn] : null;
    bit atomic;
    rm_mask_t bm;
    rm_mask_t be;
    rm_data_t dv;
    if (t == null || t.st != TS_ACCEPT || !t.exp_wd || t.r.src != d.src || t.wd_done || t.wd_cancel) begin
      in_fault_none(`MHN_FC_UNEXP_DAT, 0, d.src, d.txn, "write data no tracker expects");
      return;
    end
    if (!(t.dbid_sent || t.cdbid_sent)) begin
      in_fault_none(`MHN_FC_UNEXP_DAT, 0, d.src, d.txn, "write data before DBIDResp");
      return;
    end
    atomic = rm_op_atomic(t.r.op);
    if (!(d.op == t.wd_op || (d.op == `MHN_DAT_WRITE_DATA_CANCEL && rm_op_ptl(t.r.op) &&
                              t.r.op != `MHN_OP_WRITE_BACK_PTL))) begin
      in_fault_none(`MHN_FC_UNEXP_DAT, 0, d.src, d.txn, "write data opcode does not match the request");
      return;
    end
    if (t.wd_beats[d.dataid] || (atomic && d.dataid != t.r.addr[5])) begin
      in_fault_none(`MHN_FC_UNEXP_DAT, 0, d.src, d.txn, "write data beat repeated or misplaced");
      return;
    end
    if (t.wd_beats != 0 && (d.op != t.wd_first_op || (d.op == `MHN_DAT_COPY_BACK_WR_DATA && d.resp != t.wresp))) begin
      in_fault_none(`MHN_FC_UNEXP_DAT, 0, d.src, d.txn, "write data beats disagree");
      t.wd_cancel = 1;
      t.wresp = `MHN_ST_I;
      progress(t);
      return;
    end
    t.wd_first_op = d.op;
    if (t.wd_beats == 0) t.wresp = d.resp;
    t.wd_beats[d.dataid] = 1;
    bm = d.dataid ? {32'hFFFF_FFFF, 32'h0} : {32'h0, 32'hFFFF_FFFF};
    be = d.dataid ? {d.be, 32'h0} : {32'h0, d.be};
    dv = d.dataid ? {d.data, 256'h0} : {256'h0, d.data};
    t.wdata = rm_merge(t.wdata, dv, bm);
    t.wbe = (t.wbe & ~bm) | be;
    t.wpois[d.dataid*4+:4] = d.poison;
    if (fuzzy_wdata_ok(t, s)) wd_fz_txn = t;
    if (atomic || t.wd_beats == 2'b11) begin
      if (d.op == `MHN_DAT_WRITE_DATA_CANCEL) t.wd_cancel = 1;
      else t.wd_done = 1;
      if (wd_fz_txn == t) t.wd_fuzzy = 1;
    end
    progress(t);
  endfunction

  function automatic void in_dat(rm_dat_s d);
    int s = slot_of(d.src);
    int n_before = -1;
    bit at_edge = 0;
    bit lately = 0;
    cur_chan = 3;
    cur_op = d.op;
    if (s < 0) begin
      in_fault(`MHN_FC_UNKNOWN_SRC, 0, d.src, d.txn, 0, "DAT from an unknown source");
      return;
    end
    // The last beat of an answer to a forward, valid after the deadline and
    // before an expiry that its first beat held back. It is late, so it is
    // logged as QUARANTINED and its data is dropped, but it still ends the
    // CompAck phase. The entry may have retired already.
    if (d.op inside {`MHN_DAT_SNP_RESP_DATA, `MHN_DAT_SNP_RESP_DATA_PTL, `MHN_DAT_SNP_RESP_DATA_FWDED} &&
        late_fwd(d.txn, s) != null) begin
      late_fwd_answer(d.txn, s, d.op == `MHN_DAT_SNP_RESP_DATA_FWDED ? AK_DATAFWDED : AK_DATA);
      in_fault(`MHN_FC_QUARANTINED, 0, d.src, d.txn, 0, "late beat of a snoop answer");
      return;
    end
    // write data of a node whose snoop expiry a DAT flit at the deadline
    // held back is still taken (see snoop_quarantine)
    if (quar[s] && !(d.op inside {`MHN_DAT_SNP_RESP_DATA, `MHN_DAT_SNP_RESP_DATA_PTL, `MHN_DAT_SNP_RESP_DATA_FWDED} &&
                     answers_open_fwd(d.txn, s)) &&
        !(d.op inside {`MHN_DAT_COPY_BACK_WR_DATA, `MHN_DAT_NON_COPY_BACK_WR_DATA, `MHN_DAT_WRITE_DATA_CANCEL} &&
          c_snp_dat_held[s] == int'(cyc))) begin
      if (!quar_fuzzy(s) || answers_ended_wait(s, d.src, d.txn, d.op inside {`MHN_DAT_COPY_BACK_WR_DATA,
                                                  `MHN_DAT_NON_COPY_BACK_WR_DATA, `MHN_DAT_WRITE_DATA_CANCEL})) begin
        in_fault(`MHN_FC_QUARANTINED, 0, d.src, d.txn, 0, "DAT from a quarantined node");
        return;
      end
      n_before = faults.size();
      at_edge = releasing[s];
    end else if (released_lately(s)) begin
      n_before = faults.size();
      at_edge = 1;
      lately = 1;
    end
    wd_fz_txn = null;
    case (d.op)
      `MHN_DAT_COPY_BACK_WR_DATA, `MHN_DAT_NON_COPY_BACK_WR_DATA, `MHN_DAT_WRITE_DATA_CANCEL: in_wdata(d, s);
      `MHN_DAT_SNP_RESP_DATA, `MHN_DAT_SNP_RESP_DATA_PTL, `MHN_DAT_SNP_RESP_DATA_FWDED: in_snpdata(d, s);
      default: in_fault(`MHN_FC_UNEXP_DAT, 0, d.src, d.txn, 0, $sformatf("DAT opcode %0h from a requester", d.op));
    endcase
    if (n_before >= 0) refused_instead(n_before, d.src, d.txn, "DAT from a quarantined node", at_edge);
    if (n_before >= 0 && wd_fz_txn != null)
      for (int i = n_before; i < faults.size(); i++)
        if (faults[i].nid == d.src && faults[i].fc == `MHN_FC_QUARANTINED && faults[i].optional)
          wd_fz_txn.wd_fz_rec.push_back(faults[i]);
    wd_fz_txn = null;
    if (lately) edge_after(n_before, d.src, c_rel_done[s]);
  endfunction

  // One beat of a snoop answer with data
  function automatic void in_snpdata(rm_dat_s d, int s);
    rm_txn t = null;
    int kind = (d.op == `MHN_DAT_SNP_RESP_DATA_FWDED) ? AK_DATAFWDED :
        (d.op == `MHN_DAT_SNP_RESP_DATA_PTL) ? AK_PTL : AK_DATA;
    bit [2:0] f = (kind == AK_DATAFWDED) ? d.fwdstate : `MHN_ST_I;
    bit pull = (kind != AK_DATAFWDED) && d.fwdstate[0];
    rm_mask_t bm = d.dataid ? {32'hFFFF_FFFF, 32'h0} : {32'h0, 32'hFFFF_FFFF};
    // a later beat of an answer in progress
    if (d.txn < `MHN_TRK_N && trk[d.txn] != null && s >= 0 && s < 16) begin
      rm_txn c[2];
      c[0] = trk[d.txn].child;
      c[1] = trk[d.txn];
      foreach (c[i])
        if (t == null && c[i] != null && c[i].st == TS_ACCEPT && c[i].sent[s] && c[i].ans[s] &&
            c[i].sbeats[s] != 2'b11 && c[i].sbeats[s] != 2'b00)
          t = c[i];
    end
    if (t != null) begin
      if (t.sbeats[s][d.dataid]) begin
        begin
          rm_fault g = flit_fault(`MHN_FC_UNEXP_DAT, cur_chan, d.src, d.txn, cur_op, "snoop data beat repeated");
          g.alt = 32'd1 << `MHN_FC_DIRTY_CLAIM;
          fault_entry(g, t, 1);
        end
        return;
      end
      t.sbeats[s][d.dataid] = 1;
      if (!t.bad_ans[s] && (kind != t.sb_kind[s] || d.resp != t.sb_resp[s] || f != t.sb_f[s])) begin
        bad_answer(t, s, "the two data beats disagree", d.src, d.txn, 1);
        t.sbeats[s] = 2'b11;
        fwd_answer_in(t, s, kind == AK_DATAFWDED);
        progress(t);
        return;
      end
    end else begin
      t = in_snpresp(d.src, s, d.txn, kind, d.resp, f, pull, 0);
      if (t == null) return;
      t.sbeats[s][d.dataid] = 1;
      t.sb_kind[s] = kind;
      t.sb_resp[s] = d.resp;
      t.sb_f[s] = f;
      t.sbe[s] = '0;
    end
    t.sbuf[s] = rm_merge(t.sbuf[s], d.dataid ? {d.data, 256'h0} : {256'h0, d.data}, bm);
    t.sbe[s] |= d.dataid ? {d.be, 32'h0} : {32'h0, d.be};
    t.spois[s][d.dataid*4+:4] = d.poison;
    if (fwd_sent(t, s) && (t.sbeats[s] | t.fwd_nc_beats) == 2'b11) fwd_answer_in(t, s, kind == AK_DATAFWDED);
    if (t.sbeats[s] != 2'b11) return;
    fwd_answer_in(t, s, kind == AK_DATAFWDED);
    if (!t.bad_ans[s]) begin
      rm_line L = get_line(t.line);
      rm_data_t full = t.sbuf[s];
      rm_mask_t k = '1;
      rm_mask_t need = '1;
      rm_pois_t p = rm_known(t.spois[s]);
      if (kind == AK_PTL) begin
        // Merged under memory data. The slice may write the valid bytes
        // alone and read memory after their B, so only they are owed.
        full = rm_merge(L.ms, t.sbuf[s], t.sbe[s]);
        k = L.msk | t.sbe[s];
        need = t.sbe[s];
        t.ptl_fill = 1;
      end
      // the data is judged against the state before the answer
      take_snoop_data(t, s, d.resp[2], kind == AK_DATAFWDED, full, k, p, need);
      take_answer(t, s, kind, d.resp, f);
    end
    progress(t);
  endfunction
