// PLAN AT L4

function automatic void snoop_set(rm_txn t, bit [15:0] m, bit [4:0] op);
  for (int i = 0; i < 16; i++)
  if (m[i]) begin
    t.tgt[i] = 1;
    t.sop[i] = op;
  end
endfunction

function automatic bit stash_target_ok(rm_txn t, output int ss);
  ss = -1;
  if (!t.r.stashnidv) return 0;
  ss = slot_of(t.r.stashnid);
  if (ss < 0 || ss >= 16 || quar_at_l4(ss) || ss == t.slot) begin
    ss = -1;
    return 0;
  end
  return 1;
endfunction

// Fill the decision of a request from the filter mirror, without changing
// the line. The caller commits it with plan_commit().
function automatic void plan_compute(rm_txn t, rm_line L);
  bit [15:0] p;
  bit [15:0] oth;
  bit [15:0] sh;
  bit ow_v;
  int ow;
  int rs;
  bit [6:0] op;
  bit ow_t;
  int ss;

  t.tgt = '0;
  foreach (t.sop[i]) t.sop[i] = '0;
  t.fwd = 0;
  t.fwd_slot = -1;
  t.gate_slot = -1;
  t.g_state = `MHN_ST_I;
  t.g_pd_ok = 0;
  t.coherent = 1;
  t.need_data = 0;
  t.mem_write = 0;
  t.discard = 0;
  t.pd_to_r = 0;
  t.exp_ack = t.r.expcompack;
  t.exp_wd = 0;
  t.stash_slot = -1;
  t.ow_snooped = 0;
  t.q_reject = 0;

  p = L.pres & ~qmask();
  rs = t.caching ? t.slot : -1;
  oth = p;
  if (rs >= 0) oth[rs] = 0;
  ow_v = L.own_v && !quar_at_l4(L.own) && L.own != rs;
  ow   = L.own;
  sh   = oth;
  if (ow_v) sh[ow] = 0;
  ow_t = ow_v && nt_trusted[ow];
  op   = t.r.op;

  if (t.bi) begin
    snoop_set(t, p, `MHN_SNP_CLEAN_INVALID);
    t.ck = CK_NONE;
    t.mem_write = 1;
    t.exp_ack = 0;
    if (L.own_v && p[L.own]) t.gate_slot = L.own;
    return;
  end

  // A request of a quarantined node is rejected with one Comp NDERR when
  // its L4 follows the quarantine. The ports do not show when a chained
  // request reaches L4, so that Comp is accepted as it comes (out_rsp)
  // and any other first message is taken as service from an earlier L4.

  if (t.pull && rm_op_wu_stash(op)) begin
    // the stashee takes the written line dirty
    t.ck = CK_COMPDATA;
    t.g_state = `MHN_ST_UC_PD;
    t.exp_ack = 1;
    return;
  end

  case (op)
    `MHN_OP_READ_NO_SNP: begin
      t.ck = CK_COMPDATA;
      t.coherent = 0;
      t.need_data = 1;
    end
    `MHN_OP_READ_ONCE: begin
      t.ck = CK_COMPDATA;
      t.need_data = 1;
      t.mem_write = 1;
      if (ow_v) snoop_ow(t, ow, ow_t, `MHN_SNP_ONCE, `MHN_SNP_ONCE_FWD);
    end
    `MHN_OP_READ_ONCE_CLEAN_INV: begin
      t.ck = CK_COMPDATA;
      t.need_data = 1;
      t.mem_write = 1;
      snoop_set(t, oth, `MHN_SNP_CLEAN_INVALID);
      if (ow_v) t.gate_slot = ow;
    end
    `MHN_OP_READ_ONCE_MAKE_INV: begin
      t.ck = CK_COMPDATA;
      t.need_data = 1;
      t.discard = 1;
      snoop_set(t, sh, `MHN_SNP_MAKE_INVALID);
      if (ow_v) begin
        snoop_set(t, 16'(1) << ow, `MHN_SNP_UNIQUE);
        t.gate_slot = ow;
      end
    end
    `MHN_OP_READ_CLEAN, `MHN_OP_READ_NOT_SHARED_DIRTY, `MHN_OP_READ_SHARED: begin
      bit [4:0] sn;
      bit [4:0] sf;
      sn = (op == `MHN_OP_READ_CLEAN) ? `MHN_SNP_CLEAN :
            (op == `MHN_OP_READ_SHARED) ? `MHN_SNP_SHARED : `MHN_SNP_NOT_SHARED_DIRTY;
      sf = (op == `MHN_OP_READ_CLEAN) ? `MHN_SNP_CLEAN_FWD :
            (op == `MHN_OP_READ_SHARED) ? `MHN_SNP_SHARED_FWD : `MHN_SNP_NOT_SHARED_DIRTY_FWD;
      plan_shared(t, oth, ow_v, ow, ow_t, sn, sf);
    end
    `MHN_OP_READ_UNIQUE:
    plan_unique(t, oth, sh, ow_v, ow, ow_t, `MHN_SNP_UNIQUE, `MHN_SNP_UNIQUE_FWD);
    `MHN_OP_READ_PREFER_UNIQUE: begin
      if (sh == 0)
        plan_unique(t, oth, sh, ow_v, ow, ow_t, `MHN_SNP_PREFER_UNIQUE, `MHN_SNP_PREFER_UNIQUE_FWD);
      else plan_shared(t, oth, ow_v, ow, ow_t, `MHN_SNP_SHARED, `MHN_SNP_SHARED_FWD);
    end
    `MHN_OP_MAKE_READ_UNIQUE: begin
      if (rs >= 0 && p[rs]) begin
        t.ck = CK_COMP;
        t.g_state = `MHN_ST_UC;
        t.g_pd_ok = 1;
        t.pd_to_r = 1;
        snoop_set(t, oth, `MHN_SNP_UNIQUE);
        if (ow_v) t.gate_slot = ow;
      end else plan_unique(t, oth, sh, ow_v, ow, ow_t, `MHN_SNP_UNIQUE, `MHN_SNP_UNIQUE_FWD);
    end
    `MHN_OP_CLEAN_UNIQUE: begin
      t.ck = CK_COMP;
      t.g_state = `MHN_ST_UC;
      t.mem_write = 1;
      snoop_set(t, oth, `MHN_SNP_CLEAN_INVALID);
    end
    `MHN_OP_MAKE_UNIQUE: begin
      t.ck = CK_COMP;
      t.g_state = `MHN_ST_UC;
      t.discard = 1;
      snoop_set(t, oth, `MHN_SNP_MAKE_INVALID);
    end
    `MHN_OP_EVICT: t.ck = CK_COMP;
    `MHN_OP_CLEAN_SHARED, `MHN_OP_CLEAN_SHARED_PERSIST, `MHN_OP_CLEAN_SHARED_PERSIST_SEP: begin
      t.ck = CK_COMP;
      t.mem_write = 1;
      snoop_set(t, oth, `MHN_SNP_CLEAN_SHARED);
    end
    `MHN_OP_CLEAN_INVALID: begin
      t.ck = CK_COMP;
      t.mem_write = 1;
      snoop_set(t, oth, `MHN_SNP_CLEAN_INVALID);
    end
    `MHN_OP_MAKE_INVALID: begin
      t.ck = CK_COMP;
      t.discard = 1;
      snoop_set(t, oth, `MHN_SNP_MAKE_INVALID);
    end
    `MHN_OP_STASH_ONCE_SHARED, `MHN_OP_STASH_ONCE_UNIQUE, `MHN_OP_STASH_ONCE_SEP_SHARED,
      `MHN_OP_STASH_ONCE_SEP_UNIQUE: begin
      t.ck = CK_COMP;
      if (stash_target_ok(t, ss) && !p[ss]) begin
        t.ck = CK_STASH;
        t.stash_slot = ss;
      end
    end
    `MHN_OP_WRITE_NO_SNP_PTL, `MHN_OP_WRITE_NO_SNP_FULL: begin
      t.ck = CK_DBID_COMP;
      t.coherent = 0;
      t.exp_wd = 1;
      t.wd_op = `MHN_DAT_NON_COPY_BACK_WR_DATA;
    end
    `MHN_OP_WRITE_UNIQUE_FULL, `MHN_OP_WRITE_UNIQUE_FULL_STASH: begin
      t.ck = CK_DBID_COMP;
      t.exp_wd = 1;
      t.wd_op = `MHN_DAT_NON_COPY_BACK_WR_DATA;
      t.discard = 1;
      t.ow_snooped = ow_v;
      snoop_set(t, oth, `MHN_SNP_MAKE_INVALID);
      if (op == `MHN_OP_WRITE_UNIQUE_FULL_STASH && stash_target_ok(t, ss) && !p[ss]) begin
        t.stash_slot = ss;
        t.need_data  = 1;
      end
    end
    `MHN_OP_WRITE_UNIQUE_PTL, `MHN_OP_WRITE_UNIQUE_PTL_STASH: begin
      t.ck = CK_DBID_COMP;
      t.exp_wd = 1;
      t.wd_op = `MHN_DAT_NON_COPY_BACK_WR_DATA;
      snoop_set(t, oth, `MHN_SNP_CLEAN_INVALID);
      if (ow_v) t.gate_slot = ow;
      if (op == `MHN_OP_WRITE_UNIQUE_PTL_STASH && stash_target_ok(t, ss) && !p[ss]) begin
        t.stash_slot = ss;
        t.need_data  = 1;
      end
    end
    `MHN_OP_WRITE_BACK_PTL, `MHN_OP_WRITE_BACK_FULL, `MHN_OP_WRITE_CLEAN_FULL,
      `MHN_OP_WRITE_EVICT_FULL, `MHN_OP_WRITE_EVICT_OR_EVICT: begin
      t.ck = CK_COMPDBID;
      t.exp_wd = 1;
      t.wd_op = `MHN_DAT_COPY_BACK_WR_DATA;
    end
    default: begin
      // atomics snoop R as well
      t.ck = (op < `MHN_OP_ATOMIC_LOAD) ? CK_DBID_COMP : CK_DBID_COMPDATA;
      t.exp_wd = 1;
      t.wd_op = `MHN_DAT_NON_COPY_BACK_WR_DATA;
      t.need_data = 1;
      snoop_set(t, p, `MHN_SNP_UNIQUE);
      if (L.own_v && p[L.own]) t.gate_slot = L.own;
    end
  endcase
endfunction

function automatic void snoop_ow(rm_txn t, int ow, bit ow_t, bit [4:0] sn, bit [4:0] sf);
  snoop_set(t, 16'(1) << ow, ow_t ? sf : sn);
  t.fwd = ow_t;
  t.fwd_slot = ow;
  t.gate_slot = ow;
endfunction

function automatic void plan_shared(rm_txn t, bit [15:0] oth, bit ow_v, int ow, bit ow_t,
                                    bit [4:0] sn, bit [4:0] sf);
  t.ck = CK_COMPDATA;
  t.need_data = 1;
  t.mem_write = 1;
  t.g_state = `MHN_ST_SC;
  if (ow_v) snoop_ow(t, ow, ow_t, sn, sf);
  else if (oth == 0 && t.trusted) t.g_state = `MHN_ST_UC;
endfunction

function automatic void plan_unique(rm_txn t, bit [15:0] oth, bit [15:0] sh, bit ow_v, int ow,
                                    bit ow_t, bit [4:0] sn, bit [4:0] sf);
  t.ck = CK_COMPDATA;
  t.need_data = 1;
  t.g_state = `MHN_ST_UC;
  t.g_pd_ok = 1;
  t.pd_to_r = 1;
  snoop_set(t, sh, sn);
  if (ow_v) snoop_ow(t, ow, ow_t && sh == 0, sn, sf);
endfunction

// Filter update at L4
function automatic void plan_commit(rm_txn t, rm_line L);
  bit [15:0] p = L.pres & ~qmask();
  int rs = t.caching ? t.slot : -1;
  bit [15:0] oth = p;
  bit [6:0] op = t.r.op;
  if (rs >= 0) oth[rs] = 0;
  t.pre_pres  = L.pres;
  t.pre_own_v = L.own_v;
  t.pre_own   = L.own;
  if (t.q_reject) return;
  L.own_unsure = 0;
  // The filter write keeps no presence bit of a quarantined slot. A slot
  // whose quarantine may have landed after this lookup keeps its bit.
  for (int s = 0; s < 16; s++) if (quar_sure(s) && !q_unseen[s]) L.pres[s] = 0;
  if (t.bi) begin
    L.pres  = '0;
    L.own_v = 0;
    return;
  end
  if (t.pull && rm_op_wu_stash(op)) begin
    L.pres  = 16'(1) << rs;
    L.own_v = 1;
    L.own   = rs;
    return;
  end
  // a read from the recorded owner: its copy is taken as dropped clean
  if (op inside {`MHN_OP_READ_CLEAN, `MHN_OP_READ_NOT_SHARED_DIRTY, `MHN_OP_READ_SHARED, `MHN_OP_READ_UNIQUE,
                   `MHN_OP_READ_PREFER_UNIQUE} && L.own_v && L.own == rs)
    L.own_v = 0;
  case (op)
    `MHN_OP_READ_ONCE_CLEAN_INV, `MHN_OP_READ_ONCE_MAKE_INV: begin
      L.pres &= ~oth;
      if (L.own_v && L.own != rs) L.own_v = 0;
    end
    `MHN_OP_READ_CLEAN, `MHN_OP_READ_NOT_SHARED_DIRTY, `MHN_OP_READ_SHARED, `MHN_OP_READ_UNIQUE,
      `MHN_OP_READ_PREFER_UNIQUE, `MHN_OP_MAKE_READ_UNIQUE, `MHN_OP_CLEAN_UNIQUE, `MHN_OP_MAKE_UNIQUE: begin
      if (t.g_state == `MHN_ST_UC) begin
        L.pres  = 16'(1) << rs;
        L.own_v = 1;
        L.own   = rs;
      end else if (oth == 0) begin
        L.pres  = 16'(1) << rs;
        L.own_v = 0;
      end else L.pres[rs] = 1;
    end
    `MHN_OP_EVICT, `MHN_OP_WRITE_BACK_PTL, `MHN_OP_WRITE_BACK_FULL, `MHN_OP_WRITE_EVICT_FULL,
      `MHN_OP_WRITE_EVICT_OR_EVICT: begin
      if (rs >= 0) begin
        L.pres[rs] = 0;
        if (L.own_v && L.own == rs) L.own_v = 0;
      end
    end
    `MHN_OP_CLEAN_INVALID, `MHN_OP_MAKE_INVALID, `MHN_OP_WRITE_UNIQUE_FULL, `MHN_OP_WRITE_UNIQUE_PTL,
      `MHN_OP_WRITE_UNIQUE_FULL_STASH, `MHN_OP_WRITE_UNIQUE_PTL_STASH: begin
      L.pres  = '0;
      L.own_v = 0;
    end
    default: begin
      if (rm_op_atomic(op)) begin
        L.pres  = '0;
        L.own_v = 0;
      end
    end
  endcase
endfunction

function automatic void plan(rm_txn t);
  rm_line L = get_line(t.line);
  bit [15:0] unseen = '0;
  // The ports do not show when the lookup ran, only that it came after the
  // REQ. A holder quarantined since then may still have been seen: the
  // decision is made as if it was, and the grant of the other case is
  // accepted too. An unsure owner record was left by an earlier lookup of
  // the line that ended with the owner's quarantine in force, and this
  // lookup follows that entry's release, so it sees the quarantine.
  for (int s = 0; s < 16; s++)
    unseen[s] = quar[s] && c_quar[s] > t.c_req && L.pres[s] && !t.bi &&
        !(L.own_v && L.own == s && L.own_unsure);
  if (unseen != 0) begin
    plan_compute(t, L);
    t.g_alt = t.g_state;
    t.g_alt_v = 1;
    q_unseen = unseen;
  end
  // a quarantined owner found by the lookup loses the line; for a node
  // waiting for its release the fault was predicted when it was asked
  if (L.own_v && quar_at_l4(L.own) && L.own_unsure) begin
    // The lookup that lost the line may have cleared the owner record or
    // kept it (see quarantined_owner_found). A kept record is found here:
    // OWNER_LOST, the line posted poisoned once more and read back after
    // that write. The line already holds that poisoned value, so only the
    // record, the write and the extra read are left open. The first loss
    // may have taken the fault predicted at a release ask, so this one is
    // predicted whether the owner waits for its release or not.
    begin
      rm_fault f = entry_fault(`MHN_FC_OWNER_LOST, nt_nid[L.own], 1, t, "lookup may find a kept quarantined owner");
      f.optional = 1;
      if (!t.bi && t.c_req < cyc) begin
        f.window = cyc - t.c_req + LOG_WINDOW;
        f.c_fault = t.c_req;
      end
      if (!t.bi) void'(take_early_lookup(f));
    end
    t.reread_ok = 1;
    L.own_v = 0;
    L.own_unsure = 0;
  end else if (L.own_v && quar_at_l4(L.own)) begin
    if (!releasing[L.own]) begin
      rm_fault f = entry_fault(`MHN_FC_OWNER_LOST, nt_nid[L.own], 1, t, "lookup found a quarantined owner");
      // the lookup ran at some cycle since the request arrived, and its
      // record may already have been read
      if (!t.bi && t.c_req < cyc) begin
        f.window = cyc - t.c_req + LOG_WINDOW;
        f.c_fault = t.c_req;
      end
      if (!t.bi) void'(take_early_lookup(f));
    end
    lose_line(L, "quarantined owner");
    if (t.bi) L.wq[$].owner_id = t.id;
    L.own_v = 0;
  end
  plan_compute(t, L);
  plan_commit(t, L);
  q_unseen = '0;
  t.q_ambig = unseen;
  L.note($sformatf(
         "cycle %0d %s: filter %04h owner %0s -> %04h owner %0s, snoops %04h",
         cyc,
         tname(
             t
         ),
         t.pre_pres,
         t.pre_own_v ? $sformatf(
             "%0d", t.pre_own
         ) : "none",
         L.pres,
         L.own_v ? $sformatf(
             "%0d", L.own
         ) : "none",
         t.tgt
         ));
  t.planned = 1;
  t.c_plan  = cyc;
  if (t.c_first == 0) t.c_first = cyc;
  // served although its source is quarantined: nothing waits on it
  if (quar_sure(t.slot)) waive(t, t.slot);
endfunction

// SERVICE ORDER

// First message of a request: it must be the oldest unreleased request
// to its line, apart from pending ones that the slice may have retried.
function automatic void start_service(rm_txn t, string what);
  rm_line L;
  if (t.planned) return;
  L = get_line(t.line);
  // The younger request may have taken a back-invalidation's snoops as
  // its own decision; those snoops then move to a back-invalidation entry.
  if (t.skipped)
    foreach (L.q[i])
      if (L.q[i].planned && !L.q[i].bi && !L.q[i].released) begin
        void'(convert_to_bi(L.q[i]));
        break;
      end
  if (t.skipped)
    fail("ORDER", $sformatf(
         "%s for %s, which a younger request to the line had passed", what, tname(t)));
  foreach (L.q[i]) begin
    if (L.q[i] == t) break;
    if (L.q[i].planned && L.q[i].ck == CK_STASH && L.q[i].comp_sent && !L.q[i].st_sent) begin
      served_plain(L.q[i]);
      progress(L.q[i]);
      if (L.q[i] == t) break;
    end
  end
  for (bit again = 1; again;) begin
    again = 0;
    foreach (L.q[i]) begin
      rm_txn h = L.q[i];
      if (h == t) break;
      if (!h.planned || h.released) continue;
      landing_seen(h);
      // a released entry leaves the queue
      if (h.released) begin
        again = 1;
        break;
      end
    end
  end
  foreach (L.q[i]) begin
    if (L.q[i] == t) break;
    if (L.q[i].planned || L.q[i].credited) begin
      fail("ORDER", $sformatf(
           "%s for %s before the older %s was released", what, tname(t), tname(L.q[i])));
      break;
    end
    L.q[i].skipped = 1;
  end
  t.st = TS_ACCEPT;
  plan(t);
endfunction

// The request a line-level slice message (snoop or memory read) can belong
// to: the entry in service, else the oldest pending entry whose decision
// would send it. With no match the oldest entry is returned, so the caller
// reports how the message differs from its decision.
function automatic rm_txn line_candidate(rm_line L, bit is_snoop, bit [4:0] sop, int ts,
                                         output bit matched);
  rm_txn first = null;
  matched = 0;
  foreach (L.q[i]) begin
    rm_txn c = L.q[i];
    if (c.st == TS_DONE || c.st == TS_RETRIED || c.st == TS_REJECT) continue;
    if (c.planned) begin
      matched = 1;
      return c;
    end
    if (first == null) first = c;
    plan_compute(c, L);
    if (is_snoop) begin
      if ((c.tgt[ts] && c.sop[ts] == sop) || (c.stash_slot == ts && ts >= 0)) begin
        matched = 1;
        return c;
      end
    end else if (c.need_data) begin
      matched = 1;
      return c;
    end
    if (c.credited) break;
  end
  return first;
endfunction

// BACK-INVALIDATION TAKEN FOR A REQUEST

// The SnpCleanInvalid group taken for request t may still turn out to be a
// back-invalidation's
function automatic bit bi_convertible(rm_txn t);
  // An AXI read names no tracker, so a read already taken for t stays its own
  if (t.bi || t.pull || !t.planned || t.dbid_sent || t.cdbid_sent || t.comp_sent || t.cd_beats != 0 ||
        t.fwded || t.st_sent)
    return 0;
  for (int i = 0; i < 16; i++) if (t.tgt[i] && t.sop[i] != `MHN_SNP_CLEAN_INVALID) return 0;
  if ((t.sent & ~(t.pre_pres & ~qmask())) != 0) return 0;
  return 1;
endfunction

// A SnpCleanInvalid group first taken for pending request t came from a
// back-invalidation that entered the chain ahead of it. The group moves to
// a new back-invalidation entry, and t looks the line up again later.
function automatic bit convert_to_bi(rm_txn t);
  rm_line L = get_line(t.line);
  rm_txn b;
  int pos = 0;
  if (!bi_convertible(t)) return 0;
  L.pres = t.pre_pres;
  L.own_v = t.pre_own_v;
  L.own = t.pre_own;
  b = new;
  b.id = next_id++;
  b.bi = 1;
  b.c_req = t.c_plan;
  b.line = t.line;
  b.st = TS_ACCEPT;
  b.r.op = 0;
  active[b.id] = b;
  // the back-invalidation goes ahead of every entry without a lookup
  foreach (L.q[i])
  if (L.q[i] == t || !L.q[i].planned) begin
    pos = i;
    break;
  end
  L.q.insert(pos, b);
  foreach (L.q[i]) L.q[i].skipped = 0;
  plan(b);
  b.trk = t.trk;
  if (t.trk >= 0) trk[t.trk] = b;
  t.trk = -1;
  for (int i = 0; i < 16; i++) begin
    b.sent[i] = t.sent[i];
    b.ans[i] = t.ans[i];
    b.lost[i] = t.lost[i];
    b.c_snp[i] = t.c_snp[i];
    b.sbeats[i] = t.sbeats[i];
    b.sbuf[i] = t.sbuf[i];
    b.spois[i] = t.spois[i];
    b.sbe[i] = t.sbe[i];
    b.sb_kind[i] = t.sb_kind[i];
    b.sb_resp[i] = t.sb_resp[i];
    b.sb_f[i] = t.sb_f[i];
    b.bad_ans[i] = t.bad_ans[i];
  end
  b.lost_data = t.lost_data;
  if (t.got_sdata && t.spd && !t.posted_pd) begin
    rm_wver v = post_version(L, t.sdata, t.sdk, t.sdp, t.sneed, 1);
    v.owner_id = b.id;
    v.owner = b;
    b.posted_pd = 1;
  end
  foreach (faults[i]) if (faults[i].tx == t) faults[i].tx = b;
  t.planned = 0;
  t.tgt = '0;
  t.sent = '0;
  t.ans = '0;
  t.lost = '0;
  foreach (t.sbeats[i]) t.sbeats[i] = '0;
  foreach (t.bad_ans[i]) t.bad_ans[i] = 0;
  t.got_sdata = 0;
  t.spd = 0;
  t.posted_pd = 0;
  t.lost_data = 0;
  progress(b);
  return 1;
endfunction

// TRACKER BINDING
// A threshold quarantine lands within the log window and ends every wait
// on its node at once. An entry the slice treats as ended while it still
// waits on such a node shows that the landing has come.
function automatic void landing_seen(rm_txn h);
  for (int s = 0; s < 32; s++)
    if (h.st == TS_ACCEPT && h.planned && quar[s] && quar_fz[s] && cyc <= c_quar[s] + LOG_WINDOW) begin
      waive(h, s);
      progress(h);
    end
endfunction

function automatic bit bind_trk(rm_txn t, int idx, string what);
  if (idx >= `MHN_TRK_N) begin
    fail("TRACKER", $sformatf(
         "%s for %s carries tracker %0d, past the last entry", what, tname(t), idx));
    return 0;
  end
  if (t.trk < 0) begin
    // the holder may have taken a back-invalidation's snoops as its own
    if (trk[idx] != null && trk[idx] != t && trk[idx].st != TS_DONE && !trk[idx].bi && trk[idx].trk == idx)
      void'(convert_to_bi(trk[idx]));
    // A stash whose Comp is out and whose stash snoop has not come yet was
    // served plain when its entry is taken again
    if (trk[idx] != null && trk[idx] != t && trk[idx].ck == CK_STASH && trk[idx].comp_sent && !trk[idx].st_sent &&
        !trk[idx].plain_stash) begin
      served_plain(trk[idx]);
      progress(trk[idx]);
    end
    if (trk[idx] != null && trk[idx] != t && trk[idx].st != TS_DONE) landing_seen(trk[idx]);
    if (trk[idx] != null && trk[idx] != t && trk[idx].st != TS_DONE) begin
      fail("TRACKER", $sformatf(
           "%s for %s uses tracker %0d, still held by %s", what, tname(t), idx, tname(trk[idx])));
    end
    t.trk = idx;
    trk[idx] = t;
    return 1;
  end
  if (t.trk != idx) begin
    fail("TRACKER", $sformatf(
         "%s for %s carries tracker %0d, expected %0d", what, tname(t), idx, t.trk));
    return 0;
  end
  return 1;
endfunction

// SNOOP SETTLEMENT

// Settle one snoop without an answer: timed out or quarantined target
function automatic void settle_lost(rm_txn t, int s, bit timed_out);
  rm_line L = get_line(t.line);
  // A data beat of the forward's target valid at the deadline still waits
  // at the input head in the cycle after it, which holds the slice's expiry
  // back a cycle at least, so the CompAck phase runs through this cycle.
  if (fwd_sent(t, s))
    t.c_fwd_end = int'(cyc) - ((t.ans[s] && t.c_fwd_beat + 1 == cyc) ? 0 : 1);
  t.ans[s] = 1;
  t.sbeats[s] = 2'b11;
  t.lost[s] = 1;
  t.c_ended = int'(cyc);
  L.cst[s] = RM_I;
  if (timed_out)
    void'(entry_fault(
        `MHN_FC_SNP_TIMEOUT,
        nt_nid[s],
        1,
        t,
        $sformatf(
            "%s to slot %0d not answered", rm_snp_name(t.sop[s]), s)
    ));
  if (t.pre_own_v && t.pre_own == s) begin
    if (!timed_out && !t.sent[s] && t.q_ambig[s]) quarantined_owner_found(t, L, s);
    else owner_lost(t, s, timed_out ? "owner snoop timeout" : "owner quarantined");
  end
  if (timed_out) snoop_quarantine(s, "snoop timeout");
endfunction

// An owner snoop planned for a lookup that may have missed the owner's
// quarantine and was never sent. Either the lookup came after the
// quarantine, found the owner and cleared its record, or it came just
// before and the snoop was dropped as the quarantine landed, which keeps
// the record. The line is lost once with one OWNER_LOST either way, and
// the record stays unsure until the next lookup or the release sweep. For
// a node waiting for its release one loss was predicted when the release
// was asked, and a kept record can log a second one.
function automatic void quarantined_owner_found(rm_txn t, rm_line L, int s);
  rm_fault f = entry_fault(`MHN_FC_OWNER_LOST, nt_nid[s], 1, t, "lookup after the quarantine found the owner");
  if (t.c_req < cyc) begin
    f.window = cyc - t.c_req + LOG_WINDOW;
    f.c_fault = t.c_req;
  end
  // the record may have been read before the snoop was settled
  if (!t.bi) void'(take_early_lookup(f));
  if (releasing[s]) begin
    f.optional = 1;
    foreach (faults[i])
      if (faults[i].at_release && !faults[i].matched && faults[i].nid == nt_nid[s] &&
          faults[i].addr[47:6] == L.line)
        faults[i].optional = 1;
  end
  lose_line(L, "quarantined owner");
  t.lost_data = 1;
  if (L.own_v && L.own == s) L.own_unsure = 1;
endfunction

// A forwarding snoop already sent to slot s. It stays open when s is
// quarantined, until its answer or its timeout.
function automatic bit fwd_sent(rm_txn t, int s);
  return t.fwd && t.fwd_slot == s && t.sent[s] && rm_snp_is_fwd(t.sop[s]);
endfunction

// True once every snoop of t is answered with all its data, or settled.
// With eager set the slice acts as if settled, so a snoop to a node whose
// quarantine may already have landed is settled now.
function automatic bit snp_settled(rm_txn t, bit eager);
  for (int i = 0; i < 16; i++) begin
    if (!t.tgt[i] || (t.ans[i] && t.sbeats[i] == 2'b11)) continue;
    if (eager && (t.sent[i] || t.q_ambig[i]) && quar[i] && !fwd_sent(t, i)) begin
      settle_lost(t, i, 0);
      continue;
    end
    return 0;
  end
  return 1;
endfunction

function automatic bit stash_settled(rm_txn t);
  if (t.stash_slot < 0) return 1;
  if (t.ck == CK_STASH || rm_op_wu_stash(t.r.op)) begin
    if (t.declined) return 1;
    if (t.pulled) return t.child != null && t.child.st == TS_DONE;
    return 0;
  end
  return 1;
endfunction

// PROGRESS, RELEASE AND RETIREMENT

function automatic bit finals_done(rm_txn t);
  case (t.ck)
    CK_COMPDATA: if (!(t.cd_done || t.fwded || t.fwd_nomore)) return 0;
    CK_COMP: if (!t.comp_sent) return 0;
    CK_COMPDBID: if (!t.cdbid_sent) return 0;
    CK_DBID_COMP: if (!(t.dbid_sent && t.comp_sent)) return 0;
    CK_DBID_COMPDATA: if (!(t.dbid_sent && t.cd_done)) return 0;
    CK_STASH: if (!t.comp_sent) return 0;
    default: ;
  endcase
  if (rm_op_stash_once(t.r.op) && !t.pull && rm_op_stash_sep(t.r.op) && !t.stashdone_sent) return 0;
  if (t.r.op == `MHN_OP_CLEAN_SHARED_PERSIST_SEP && !t.bi && !t.pull && !t.persist_sent) return 0;
  return 1;
endfunction

function automatic bit obligations_done(rm_txn t);
  if (!snp_settled(t, 0)) return 0;
  if (!stash_settled(t)) return 0;
  if (t.exp_ack && !t.ack_got) return 0;
  if (t.exp_wd && !(t.wd_done || t.wd_cancel)) return 0;
  return 1;
endfunction

// A copy-back releases the line once its data is in; every other request
// when its last response goes out, a write only after its Comp.
function automatic bit release_ready(rm_txn t);
  if (!obligations_done(t)) return 0;
  if (t.bi) return 1;
  if (t.ck == CK_COMPDBID) return t.cdbid_sent && (t.wd_done || t.wd_cancel);
  return finals_done(t);
endfunction

function automatic void release_line(rm_txn t);
  rm_line L = get_line(t.line);
  int unsigned count_end = cyc + RELEASE_LAG;
  // An atomic that sends CompData performs its operation afterwards and
  // counts toward the chain cap until the operation ends.
  if (rm_op_atomic(t.r.op) && t.ck == CK_DBID_COMPDATA && t.c_last_out + ATOMIC_LAG > count_end)
    count_end = t.c_last_out + ATOMIC_LAG;
  t.released = 1;
  t.c_rel = cyc;
  L.rel_c.push_back(count_end);
  pin_rel_line.push_back(t.line);
  pin_rel_until.push_back(count_end);
  while (L.rel_c.size() > RELEASE_KEEP) void'(L.rel_c.pop_front());
  foreach (L.q[i])
  if (L.q[i] == t) begin
    L.q.delete(i);
    break;
  end
endfunction

function automatic void retire(rm_txn t);
  bit [22:0] k = {t.r.src, t.r.txn};
  if (!t.released) release_line(t);
  // An atomic gives its operand slot claim back when its operation ends,
  // which is after its last CompData, so the claim may outlast the port.
  if (rm_op_atomic(t.r.op) && t.planned && t.ck == CK_DBID_COMPDATA) slot_rel_until.push_back(cyc + SLOT_KEEP);
  t.st = TS_DONE;
  if (!t.bi && !t.pull) n_done++;
  if (t.pull) begin
    bit [22:0] pk = {t.r.src, t.pull_txn};
    if (pull_key.exists(pk) && pull_key[pk] == t) pull_key.delete(pk);
  end else if (by_key.exists(k) && by_key[k] == t) by_key.delete(k);
  if (active.exists(t.id)) active.delete(t.id);
  if (cyc > t.c_req + LIFE_MAX && !t.bi && !t.pull)
    fail("PROGRESS", $sformatf("%s took %0d cycles from REQ to retirement", tname(t), cyc - t.c_req
         ));
  if (t.parent != null) progress(t.parent);
endfunction

function automatic void progress(rm_txn t);
  if (t == null || t.st != TS_ACCEPT || !t.planned) return;
  if (!t.w_applied) apply_write(t);
  else if (t.stash_slot >= 0 && rm_op_wu_stash(t.r.op)) wu_stash_step(t);  // offer ended after the data
  if (!t.released && release_ready(t)) release_line(t);
  if (t.released && obligations_done(t) && finals_done(t)) retire(t);
endfunction
