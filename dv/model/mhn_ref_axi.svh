// AXI STATE
rm_axr rd_q[int][$];
rm_axw aw_q[$];
rm_axw b_q[int][$];
int axw_tag;
bit arv_prev;
int unsigned c_arv_rise;

function automatic bit axi_idle();
  foreach (rd_q[i]) if (rd_q[i].size() != 0) return 0;
  foreach (b_q[i]) if (b_q[i].size() != 0) return 0;
  return aw_q.size() == 0;
endfunction

function automatic void axi_reset();
  rd_q.delete();
  aw_q.delete();
  b_q.delete();
  arv_prev = 0;
endfunction

function automatic string axi_shape(bit [47:0] addr, bit [7:0] len, bit [2:0] size, bit [1:0] burst,
                                    bit lock, bit [3:0] cache, bit [2:0] prot, bit [3:0] qos);
  if (addr[5:0] != 0) return $sformatf("address %h not line aligned", addr);
  if (len != 8'd1 || size != 3'd5 || burst != 2'b01)
    return $sformatf("burst LEN %0d SIZE %0d BURST %0d", len, size, burst);
  if (lock != 0 || cache != 4'b0010 || prot != 0 || qos != 0)
    return $sformatf("attributes LOCK %0d CACHE %b PROT %0d QOS %0d", lock, cache, prot, qos);
  return "";
endfunction

// A read that fills the bytes of a poisoned rewrite not yet issued: the
// slice may take them from memory, since every chunk is poisoned anyway
function automatic bit fill_read(rm_line L);
  foreach (L.wq[i]) if (L.wq[i].any_data && !L.wq[i].covered && !L.wq[i].rewrite) return 1;
  if (L.own_v && quar[L.own] && !L.own_unsure) return 1;
  return 0;
endfunction

// A request that took its line data from the newest whole posted line and
// has posted its own line may still read memory for that data once every
// older write of the line has its B response, since memory then holds the
// same bytes. The model computed it at once, so it has left the chain.
function automatic rm_txn late_reader(rm_line L);
  foreach (active[i]) begin
    rm_txn a = active[i];
    bit open = 0;
    if (a.line != L.line || a.st != TS_ACCEPT || !a.released || a.pull || !a.w_applied) continue;
    if (!a.need_data || a.ar_seen || a.got_sdata || a.fwded || posted_open(L, a.id)) continue;
    foreach (L.wq[j]) if (L.wq[j].owner_id == a.id && !L.wq[j].covered) open = 1;
    if (open) return a;
  end
  return null;
endfunction

// The request a memory read of line L belongs to
function automatic rm_txn mem_reader(rm_line L, string what);
  rm_txn late = late_reader(L);
  if (late != null) return late;
  // A threshold quarantine lands within the log window, and its landing
  // ends the CompAck wait of the requester's own read. A second read of the
  // line while that read waits shows the wait has ended.
  foreach (L.q[i]) begin
    rm_txn c = L.q[i];
    if (c.st == TS_DONE || c.st == TS_RETRIED || c.st == TS_REJECT) continue;
    if (c.planned && c.ar_seen && !c.reread_ok && c.slot >= 0 && quar[c.slot] && quar_fz[c.slot] &&
        c.exp_ack && !c.ack_got) begin
      waive(c, c.slot);
      progress(c);
    end
    break;
  end
  foreach (L.q[i]) begin
    rm_txn c = L.q[i];
    if (c.st == TS_DONE || c.st == TS_RETRIED || c.st == TS_REJECT) continue;
    if (c.planned) begin
      if (c.child != null && c.child.st == TS_ACCEPT && c.child.need_data && !c.child.ar_seen)
        return c.child;
      return c;
    end
    plan_compute(c, L);
    if (c.need_data || c.credited) begin
      start_service(c, what);
      if (c.q_reject) requalify(c);
      return c;
    end
  end
  return null;
endfunction

function automatic void axi_ar(int id, bit [47:0] addr, bit [7:0] len, bit [2:0] size,
                               bit [1:0] burst, bit lock, bit [3:0] cache, bit [2:0] prot,
                               bit [3:0] qos);
  rm_line L = get_line(addr[47:6]);
  rm_axr  a = new;
  rm_txn  t;
  string  shape = axi_shape(addr, len, size, burst, lock, cache, prot, qos);
  string  what = $sformatf("AXI read ID %0d of line %h", id, addr[47:6]);
  n_axi_r++;
  if (shape != "") fail("AXI", {what, ": ", shape});
  if (rd_q.exists(id) && rd_q[id].size() != 0) fail("AXI", {what, ": ID already outstanding"});
  if (L.ar_open != 0 || L.aw_open != 0)
    fail("AXI_ORDER", {what, ": another access to the line is outstanding"});
  a.id   = id;
  a.line = L.line;
  a.c_ar = cyc;
  L.ar_open++;
  rd_q[id].push_back(a);
  if (fill_read(L)) return;
  t = mem_reader(L, what);
  // The poisoned line of a lost owner may be written more than once (owner
  // timeout, then the lookup or the release sweep that finds the owner), and
  // the model cannot tell which write is which. A read that fills such a
  // write's bytes is accepted while that poisoned line is the newest.
  if (t == null && L.wq.size() != 0 && L.wq[$].any_data && !L.wq[$].rewrite) return;
  // a kept record of a lost owner, found by a lookup that needs no data
  if (t == null && L.own_v && quar[L.own]) return;
  if (t == null) begin
    fail("UNCLASSIFIED", {
         what,
         ": no request to the line needs memory data; chain:",
         chain_str(L),
         "; history:",
         L.history()
         });
    return;
  end
  a.t = t;
  if (posted_open(L, t.id))
    fail("MEMORY_ORDER", {what, ": a posted write of the line has no B response yet"});
  if (!t.need_data)
    fail("MEMORY", $sformatf("%s for %s, which needs no memory data; history:%s", what, tname(t), L.history()));
  else if (t.ar_seen && t.reread_ok) t.reread_ok = 0;
  else if (t.ar_seen)
    fail("DUPLICATE", $sformatf("%s: second memory read for %s; history:%s", what, tname(t), L.history()));
  else if (t.fwded)
    fail("MEMORY", $sformatf("%s for %s after the owner forwarded the data", what, tname(t)));
  else if (t.got_sdata && !t.ptl_fill)
    fail("MEMORY", $sformatf("%s for %s, which has snoop data", what, tname(t)));
  else if (t.lost_data && posted_open(L))
    fail("MEMORY", $sformatf(
         "%s for %s, whose line data is the posted poisoned line", what, tname(t)));
  else if (t.gate_slot >= 0 && t.tgt[t.gate_slot] &&
             !(t.ans[t.gate_slot] && t.sbeats[t.gate_slot] == 2'b11))
    fail("ORDER", $sformatf("%s for %s before the owner's answer; history:%s", what, tname(t), L.history()));
  t.ar_seen = 1;
  // request-to-ARVALID latency
  if (!t.pull) begin
    int unsigned lat = c_arv_rise - t.c_req;
    lat_all_n++;
    if (lat > lat_all_max) lat_all_max = lat;
    if (t.unloaded) begin
      if (lat_n == 0 || lat < lat_min) lat_min = lat;
      if (lat > lat_max) lat_max = lat;
      lat_sum += lat;
      lat_n++;
    end
  end
endfunction

// Learn memory contents from an OKAY read beat
function automatic void learn_mem(rm_line L, bit beat, bit [255:0] data, bit [3:0] user,
                                  string what);
  for (int i = 0; i < 32; i++) begin
    int j = beat * 32 + i;
    bit [7:0] b = data[i*8+:8];
    if (L.memk[j]) begin
      if (L.mem[j*8+:8] != b) begin
        fail("MEMORY_IMAGE", $sformatf(
             "%s: byte %0d reads %02h, memory was written %02h", what, j, b, L.mem[j*8+:8]));
        L.mem[j*8+:8] = b;
      end
    end else begin
      L.mem[j*8+:8] = b;
      L.memk[j] = 1;
      if (!L.msk[j]) begin
        L.ms[j*8+:8] = b;
        L.msk[j] = 1;
      end
      if (!L.vk[j]) begin
        L.val[j*8+:8] = b;
        L.vk[j] = 1;
      end
    end
  end
  for (int c = 0; c < 4; c++) begin
    int k = beat * 4 + c;
    if (L.memp[8+k] && L.memp[k] != user[c])
      fail("MEMORY_IMAGE", $sformatf(
           "%s: chunk %0d reads poison %0d, memory holds %0d", what, k, user[c], L.memp[k]));
    L.memp[k]   = user[c];
    L.memp[8+k] = 1;
    if (!L.msp[8+k]) begin
      L.msp[k]   = user[c];
      L.msp[8+k] = 1;
    end
    if (!L.vp[8+k]) begin
      L.vp[k]   = user[c];
      L.vp[8+k] = 1;
    end
  end
endfunction

// An AXI fault names the entry of the access with its request's opcode and
// TxnID. An entry with no request (a back-invalidation) shows 0 in both.
function automatic void axi_fault_entry(rm_fault f, rm_txn t);
  fault_entry(f, t, 0);
  if (t.bi) begin
    f.op = 0;
    f.txn = 0;
    f.op_known = 1;
    f.txn_known = 1;
  end
endfunction

function automatic void axi_r(int id, bit [255:0] data, bit [1:0] resp, bit last, bit [3:0] user);
  rm_axr a;
  rm_line L;
  int beat;
  string what;
  if (!rd_q.exists(id) || rd_q[id].size() == 0) begin
    fail("AXI", $sformatf("R beat with ID %0d and no read outstanding", id));
    return;
  end
  a = rd_q[id][0];
  L = get_line(a.line);
  beat = a.beats;
  what = $sformatf("AXI R beat %0d of line %h", beat, a.line);
  if (last != (beat == 1)) fail("STIMULUS", {what, ": RLAST on the wrong beat"});
  if (resp[1]) begin
    a.err  = 1;
    a.code = (resp == 2'b11) ? `MHN_ERR_NDERR : `MHN_ERR_DERR;
    if (a.t != null) a.t.mem_beat_err[beat] = a.code;
  end else learn_mem(L, beat[0], data, user, what);
  a.beats++;
  if (beat == 0) return;
  void'(rd_q[id].pop_front());
  L.ar_open--;
  if (a.err) begin
    rm_fault f = predict(`MHN_FC_AXI_RD_ERR, 0, 0, 0, what);
    f.nid_known = 1;
    if (a.t != null) axi_fault_entry(f, a.t);
  end
  if (a.t != null) begin
    a.t.ar_done = 1;
    if (a.t.ptl_fill && !a.err) begin
      rm_mask_t fill = ~a.t.sdk & L.memk;
      a.t.sdata = rm_merge(a.t.sdata, L.mem, fill);
      a.t.sdk |= fill;
    end
    if (a.err) begin
      a.t.mem_err = 1;
      a.t.mem_err_code = (a.t.mem_beat_err[0] == `MHN_ERR_NDERR || a.t.mem_beat_err[1] == `MHN_ERR_NDERR) ?
            `MHN_ERR_NDERR : `MHN_ERR_DERR;
      if (rm_op_atomic(a.t.r.op) && !a.t.pull && a.t.w_applied && (!a.t.got_sdata || a.t.ptl_fill) &&
          !a.t.comp_sent && a.t.cd_beats == 0)
        unapply_atomic(a.t, L);
    end
    progress(a.t);
    if (a.t.parent != null) progress(a.t.parent);
    for (int i = 0; i < L.q.size(); i++) if (L.q[i].stash_slot >= 0) wu_stash_step(L.q[i]);
  end
endfunction

// The model took an atomic's old line from a posted line that retired
// before the slice read it, so the slice read memory instead, or from partial
// snoop data whose bytes it knew, while the slice still read memory under
// them. That read failed: the operation is not performed and its new line is
// never owed, but partial dirty snoop data is.
function automatic void unapply_atomic(rm_txn t, rm_line L);
  for (int i = L.wq.size() - 1; i >= 0; i--)
    if (L.wq[i].owner_id == t.id && !L.wq[i].covered) begin
      L.wq.delete(i);
      n_ver_open--;
      t.n_ver--;
    end
  L.ms  = t.old_d;
  L.msk = t.old_k;
  L.msp = t.old_p;
  if (!L.newer) begin
    L.val = t.old_d;
    L.vk  = t.old_k;
    L.vp  = t.old_p;
  end
  // an operand that timed out decides the RespErr before a failed read
  t.exp_err = t.wd_timeout ? `MHN_ERR_NDERR : t.mem_err_code;
  if (t.got_sdata && t.spd) void'(post_line(t, L, t.old_d, t.old_k, t.old_p, t.sneed, 1));
endfunction

function automatic void axi_aw(int id, bit [47:0] addr, bit [7:0] len, bit [2:0] size,
                               bit [1:0] burst, bit lock, bit [3:0] cache, bit [2:0] prot,
                               bit [3:0] qos);
  rm_line L = get_line(addr[47:6]);
  rm_axw  w = new;
  string  shape = axi_shape(addr, len, size, burst, lock, cache, prot, qos);
  string  what = $sformatf("AXI write ID %0d of line %h", id, addr[47:6]);
  n_axi_w++;
  if (shape != "") fail("AXI", {what, ": ", shape});
  if (b_q.exists(id) && b_q[id].size() != 0) fail("AXI", {what, ": ID already outstanding"});
  if (L.ar_open != 0 || L.aw_open != 0)
    fail("AXI_ORDER", {what, ": another access to the line is outstanding"});
  w.id   = id;
  w.tag  = axw_tag++;
  w.line = L.line;
  w.c_aw = cyc;
  L.aw_open++;
  aw_q.push_back(w);
  b_q[id].push_back(w);
endfunction

function automatic void axi_w(bit [255:0] data, bit [31:0] strb, bit last, bit [3:0] user);
  rm_axw w;
  bit beat;
  if (aw_q.size() == 0) begin
    fail("AXI", "W beat with no AW accepted before it");
    return;
  end
  w = aw_q[0];
  beat = w.beats[0];
  if (last != beat)
    fail("AXI", $sformatf("AXI write of line %h: WLAST %0d on beat %0d", w.line, last, beat));
  w.d[beat*256+:256] = data;
  w.strb[beat*32+:32] = strb;
  w.p[beat*4+:4] = user;
  w.beats++;
  if (beat == 0) return;
  void'(aw_q.pop_front());
  match_write(w);
endfunction

// Newest version not yet written that an AXI write carries
// Bytes a write that carries version i may strobe: its own, and those of
// the older versions not yet written, which collapse may merge into it
function automatic rm_mask_t strb_bound(rm_line L, int i);
  rm_mask_t m = L.wq[i].strb_max;
  for (int j = 0; j < i; j++) if (!L.wq[j].covered) m |= L.wq[j].strb_max;
  return m;
endfunction

function automatic rm_wver owed_version(rm_line L, rm_axw w, rm_chunk_t full);
  for (int i = L.wq.size() - 1; i >= 0; i--) begin
    rm_wver v = L.wq[i];
    if (v.covered) continue;
    if ((w.strb & v.need) != v.need) continue;
    if ((w.strb & ~strb_bound(L, i)) != 0) continue;
    if (!v.any_data && rm_diff(w.d, v.d, w.strb & v.k) != 0) continue;
    if (((w.p ^ v.p[7:0]) & full & v.p[15:8]) != 0) continue;
    if (v.rewrite && w.strb != '1) continue;
    return v;
  end
  return null;
endfunction

// A transaction in service whose lookup left the line in the filter pins
// its way, and replacement never takes a pinned way
function automatic bit line_pinned(rm_line L);
  if (L.own_unsure) return 0;
  foreach (L.q[i])
    if (L.q[i].st == TS_ACCEPT && L.q[i].planned && !L.q[i].bi && !L.q[i].released && !L.q[i].q_reject) return 1;
  return 0;
endfunction

// An AXI write must carry a version of the line the slice owes memory,
// never older than a version already written
function automatic void match_write(rm_axw w);
  rm_line L = get_line(w.line);
  rm_wver best = null;
  string what = $sformatf("AXI write of line %h (WSTRB %016h)", w.line, w.strb);
  rm_chunk_t full = '0;
  rm_chunk_t touched = rm_chunks(w.strb);
  for (int c = 0; c < 8; c++) full[c] = w.strb[c*8+:8] == 8'hFF;
  if (w.strb == 0) fail("AXI", {what, ": no byte strobed"});
  best = owed_version(L, w, full);
  // A poisoned write of a line whose recorded owner is quarantined belongs
  // first to the lookup of the oldest waiting request of the line, which
  // finds that owner (OWNER_LOST), and only then to a victim eviction.
  if (best == null && L.own_v && quar[L.own] && w.strb == '1 && w.p == '1) begin
    rm_txn head = null;
    foreach (L.q[i])
      if (!(L.q[i].st inside {TS_DONE, TS_RETRIED, TS_REJECT})) begin
        head = L.q[i];
        break;
      end
    // only when the request arrived after the quarantine, so its lookup saw it
    if (head != null && !head.planned && !head.bi && !head.pull && head.c_req < cyc &&
        c_quar[L.own] < head.c_req) begin
      start_service(head, what);
      if (head.q_reject) requalify(head);
      best = owed_version(L, w, full);
    end else if (head != null && !head.planned && !head.bi && !head.pull && head.c_req < cyc) begin
      // A request that arrived just before the quarantine may have looked
      // the line up before it landed. Its owner snoop was then dropped
      // unsent, and this write shows that loss.
      int s = L.own;
      start_service(head, what);
      if (head.q_reject) requalify(head);
      if (head.planned && head.tgt[s] && !head.sent[s] && !head.ans[s] && head.q_ambig[s])
        settle_lost(head, s, 0);
      best = owed_version(L, w, full);
    end
  end
  // A write held until its Comp may reach memory first, which shows that
  // its beats were taken
  if (best == null)
    foreach (L.q[i])
      if (L.q[i].st == TS_ACCEPT && L.q[i].wd_fuzzy && !L.q[i].comp_sent) begin
        settle_fuzzy_wdata(L.q[i], `MHN_ERR_OK);
        progress(L.q[i]);
        best = owed_version(L, w, full);
        break;
      end
  // The entry in service may have looked the line up before its owner's
  // quarantine landed and removed the owner record at L4 (an atomic, a
  // WriteUnique). Its owner snoop was then dropped unsent, and this
  // poisoned write shows that loss.
  if (best == null && w.strb == '1 && w.p == '1)
    foreach (L.q[i]) begin
      rm_txn c = L.q[i];
      int s;
      if (c.st inside {TS_DONE, TS_RETRIED, TS_REJECT}) continue;
      s = c.pre_own;
      if (c.planned && !c.bi && !c.released && c.pre_own_v && quar[s] && c.tgt[s] && !c.sent[s] && !c.ans[s] &&
          c.q_ambig[s]) begin
        settle_lost(c, s, 0);
        progress(c);
        best = owed_version(L, w, full);
      end
      break;
    end
  // The line's entry in service may have taken a back-invalidation's
  // snoops as its own; the dirty data they brought is then posted.
  if (best == null)
    foreach (L.q[i])
      if (L.q[i].planned && !L.q[i].bi && !L.q[i].released) begin
        if (L.q[i].got_sdata && L.q[i].spd && !L.q[i].posted_pd && convert_to_bi(L.q[i]))
          best = owed_version(L, w, full);
        break;
      end
  // Two posted lines with equal bytes cannot be told apart, so an earlier
  // write may already have covered the version this write carries. Writing
  // again the value memory already holds from the newest written version
  // leaves memory as it must end, and is accepted.
  if (best == null)
    for (int i = L.wq.size() - 1; i >= 0; i--) begin
      rm_wver v = L.wq[i];
      bit newer_written = 0;
      if (!v.covered) continue;
      for (int j = 0; j < 64; j++) if (w.strb[j] && L.wlast[j] > v.seq) newer_written = 1;
      if (newer_written) break;
      if (v.any_data && !v.rewrite && i == L.wq.size() - 1 && w.strb == '1 && w.p == '1 &&
          !(L.own_v && quar[L.own])) begin
        // a second write of the newest poisoned line of a lost owner
        w.seq = v.seq;
        L.mem = w.d;
        L.memk = '1;
        L.memp = '1;
        return;
      end
      if (v.any_data || v.rewrite || (w.strb & ~v.k) != 0 || (w.strb & v.need) != v.need) continue;
      if (rm_diff(w.d, v.d, w.strb) != 0 || ((w.p ^ v.p[7:0]) & full & v.p[15:8]) != 0) continue;
      w.seq = v.seq;
      L.mem = rm_merge(L.mem, w.d, w.strb);
      L.memk |= w.strb;
      for (int c = 0; c < 8; c++)
      if (full[c]) begin
        L.memp[c]   = w.p[c];
        L.memp[8+c] = 1;
      end
      return;
    end
  if (best == null && L.own_v && quar[L.own] && w.strb == '1 && w.p == '1 && !(line_pinned(L) && !releasing[L.own])) begin
    if (releasing[L.own]) begin
      // the release sweep reached the line; its fault was predicted when
      // the release was asked. A victim record read before the write was
      // logged by a lookup before the release, and stands for that fault.
      if (take_early_victim(L.line, nt_nid[L.own])) take_release_fault(L.line, nt_nid[L.own]);
      lose_line(L, "release sweep");
      L.pres[L.own] = 0;
      L.own_v = 0;
      L.own_unsure = 0;
    end else begin
      // eviction of a line owned by a quarantined node: no snoop shows it
      rm_fault f = predict(
          `MHN_FC_OWNER_LOST, 0, nt_nid[L.own], 1, "victim line owned by a quarantined node"
      );
      // the back-invalidation writes the line within its life, which
      // starts at the lookup that took the victim's way
      f.c_fault = cyc > LIFE_MAX ? cyc - LIFE_MAX : 0;
      f.window  = LIFE_MAX + LOG_WINDOW;
      f.addr = {L.line, 6'd0};
      f.line_known = 1;
      // its record may already have been read
      if (take_early_victim(L.line, nt_nid[L.own])) f.matched = 1;
      lose_line(L, "quarantined owner evicted");
      L.own_v = 0;
      L.own_unsure = 0;
      L.pres  = '0;
    end
    best = L.wq[$];
    best.c_req = 0;
  end
  if (best == null) begin
    string s = {what, ": matches no line value the slice owes memory"};
    if (L.wq.size() == 0) s = {s, " (none owed)"};
    else begin
      rm_wver   v = L.wq[$];
      rm_mask_t dm = rm_diff(w.d, v.d, w.strb & v.k);
      s = {
        s,
        $sformatf(
            "; newest owed: need %016h poison %02h, data differs at %016h:%s; seen:%s",
            v.need,
            v.p,
            dm,
            rm_hex_bytes(
                v.d, dm
            ),
            rm_hex_bytes(
                w.d, dm
            )
        )
      };
    end
    foreach (L.wq[i])
      if (!L.wq[i].covered)
        s = {s, $sformatf("\n    owed seq %0d need %016h made in cycle %0d by request #%0d", L.wq[i].seq,
                          L.wq[i].need, L.wq[i].c_made, L.wq[i].owner_id)};
    fail("MEMORY_WRITE", {s, "; history:", L.history()});
  end else begin
    for (int j = 0; j < 64; j++)
    if (w.strb[j]) begin
      if (L.wlast[j] > best.seq)
        fail("MEMORY_WRITE", $sformatf("%s: byte %0d goes back to an older value", what, j));
      L.wlast[j] = best.seq;
    end
    best.covered = 1;
    best.aw_tag  = w.tag;
    w.seq = best.seq;
    w.vers.push_back(best);
    w.rewrite = best.rewrite;
    foreach (L.wq[i]) begin
      rm_wver v = L.wq[i];
      bit done = 1;
      if (v.covered || v.seq > best.seq) continue;
      for (int j = 0; j < 64; j++) if (v.need[j] && L.wlast[j] < v.seq) done = 0;
      if (done) begin
        v.covered = 1;
        v.aw_tag  = w.tag;
        w.vers.push_back(v);
      end
    end
    if (best.any_data && best == L.wq[$]) begin
      // a rewrite's bytes are known once written
      L.ms = rm_merge(L.ms, w.d, w.strb & ~L.msk);
      L.msk |= w.strb;
    end
  end
  // memory image
  L.mem = rm_merge(L.mem, w.d, w.strb);
  L.memk |= w.strb;
  for (int c = 0; c < 8; c++)
  if (full[c]) begin
    L.memp[c]   = w.p[c];
    L.memp[8+c] = 1;
  end else if (touched[c] && w.p[c]) rm_set_pois(L.memp, c);
endfunction

function automatic void axi_b(int id, bit [1:0] resp);
  rm_axw  w;
  rm_line L;
  string  what;
  if (!b_q.exists(id) || b_q[id].size() == 0) begin
    fail("STIMULUS", $sformatf("B response with ID %0d and no write outstanding", id));
    return;
  end
  w = b_q[id][0];
  if (w.beats < 2) begin
    fail("STIMULUS", $sformatf("B response with ID %0d before the write data", id));
    return;
  end
  void'(b_q[id].pop_front());
  L = get_line(w.line);
  L.aw_open--;
  what = $sformatf("AXI B of line %h", w.line);
  foreach (w.vers[i]) begin
    rm_wver v = w.vers[i];
    if (!v.b_done) n_ver_open--;
    v.b_done = 1;
    v.c_b = cyc;
    if (resp[1]) begin
      v.b_err  = 1;
      v.b_code = (resp == 2'b11) ? `MHN_ERR_NDERR : `MHN_ERR_DERR;
    end
    if (v.c_req != 0 && cyc > v.c_req + LIFE_MAX)
      fail("PROGRESS", $sformatf(
           "%s: the request that posted it arrived %0d cycles before", what, cyc - v.c_req));
  end
  if (resp[1]) write_error(L, w, what);
  // drop acknowledged versions, keeping the newest few for persist checks
  while (L.wq.size() > 8 && L.wq[0].b_done) void'(L.wq.pop_front());
  foreach (active[i]) if (active[i].line == L.line) progress(active[i]);
endfunction

// Bytes outside keep become unknown, with their chunks' poison
function automatic void forget_bytes(ref rm_mask_t k, ref rm_pois_t p, input rm_mask_t keep);
  k &= keep;
  for (int c = 0; c < 8; c++)
  if (keep[c*8+:8] != 8'hFF) begin
    p[c] = 0;
    p[8+c] = 0;
  end
endfunction

function automatic void write_error(rm_line L, rm_axw w, string what);
  rm_fault f;
  int top = 0;
  bit newer_v = 0;
  rm_chunk_t covered_c = '0;
  rm_mask_t later = '0;
  if (w.rewrite) begin
    f = predict(`MHN_FC_AXI_WR_LOST, 0, 0, 0, what);
    f.addr = {L.line, 6'd0};
    // The line holds unknown data until it is written again; only the
    // bytes a newer posted write still carries stay known.
    foreach (L.wq[i]) if (!L.wq[i].b_done && L.wq[i].seq > w.seq) later |= L.wq[i].need;
    L.memk = '0;
    L.memp = '0;
    // requests that will read it take the same unknown bytes
    foreach (active[i]) begin
      rm_txn t = active[i];
      if (t.line != L.line || t.got_sdata || t.pull || t.cd_beats != 0) continue;
      if (t.old_fixed) forget_bytes(t.old_k, t.old_p, later);
      if (t.exp_fixed) forget_bytes(t.exp_k, t.exp_p, later);
    end
    // A unique holder may be clean and drop its copy without data, so the
    // coherent value is forgotten as well; a dirty holder's data comes back
    // with its snoop answer or copy-back.
    L.msk &= later;
    L.vk &= later;
    for (int c = 0; c < 8; c++)
    if (later[c*8+:8] != 8'hFF) begin
      L.msp[c] = 0;
      L.msp[8+c] = 0;
      L.vp[c] = 0;
      L.vp[8+c] = 0;
    end
    return;
  end
  f = predict(`MHN_FC_AXI_WR_ERR, 0, 0, 0, what);
  if (w.vers.size() != 0 && w.vers[0].owner != null) axi_fault_entry(f, w.vers[0].owner);
  L.err_v = 1;
  L.err_c = cyc;
  L.err_seq = L.wseq;
  L.err_val = L.val;
  L.err_vk = L.vk;
  L.err_vp = L.vp;
  L.err_ms = L.ms;
  L.err_msk = L.msk;
  L.err_msp = L.msp;
  foreach (w.vers[i]) if (w.vers[i].seq > top) top = w.vers[i].seq;
  if (w.seq > top) top = w.seq;
  begin
    rm_wver v = new;
    v.seq = top;
    v.any_data = 1;
    v.rewrite = 1;
    v.p = '1;
    v.need = '1;
    v.c_made = cyc;
    n_ver_open++;
    foreach (L.wq[i])
    if (L.wq[i].seq > top) begin
      newer_v = 1;
      covered_c |= rm_chunks(L.wq[i].need) & ~rm_chunks(~L.wq[i].need);
    end
    L.wq.push_front(v);
  end
  // later readers see every chunk no newer write replaces as poisoned
  for (int c = 0; c < 8; c++)
  if (!(newer_v && covered_c[c])) begin
    rm_set_pois(L.msp, c);
    if (!L.newer) rm_set_pois(L.vp, c);
  end
endfunction
