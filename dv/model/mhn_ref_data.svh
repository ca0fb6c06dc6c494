// WRITES, ATOMICS AND STASH OFFERS

function automatic rm_wver post_line(rm_txn t, rm_line L, rm_data_t d, rm_mask_t k, rm_pois_t p,
                                     rm_mask_t need, bit coherent_too);
  rm_wver v;
  if (need == 0) begin
    // nothing valid to write; the values still move
    L.ms  = d;
    L.msk = k;
    L.msp = p;
    if (coherent_too) begin
      L.val = d;
      L.vk  = k;
      L.vp  = p;
    end
    return null;
  end
  v = post_version(L, d, k, p, need, coherent_too);
  v.c_req = t.c_req;
  v.owner_id = t.id;
  v.owner = t;
  t.n_ver++;
  return v;
endfunction

function automatic void apply_copyback(rm_txn t, rm_line L);
  bit [2:0] resp = t.wresp;
  int rs = t.slot;
  bit owner = t.pre_own_v && t.pre_own == rs;
  bit [6:0] op = t.r.op;
  bit evict = op == `MHN_OP_WRITE_EVICT_FULL || op == `MHN_OP_WRITE_EVICT_OR_EVICT;
  bit ok_resp;
  t.w_applied = 1;
  if (t.wd_timeout) begin
    // taken as Resp I; the owner may have held the only dirty copy
    if (owner && !evict) owner_lost_line(t, L, nt_nid[rs], "copy-back data timeout of the owner");
    return;
  end
  if (t.wd_cancel) return;
  case (op)
    `MHN_OP_WRITE_BACK_FULL:
    ok_resp = resp inside {`MHN_ST_UC_PD, `MHN_ST_SD_PD, `MHN_ST_UC, `MHN_ST_SC, `MHN_ST_I};
    `MHN_OP_WRITE_BACK_PTL: ok_resp = resp inside {`MHN_ST_UC_PD, `MHN_ST_I};
    `MHN_OP_WRITE_CLEAN_FULL: ok_resp = resp inside {`MHN_ST_UC_PD, `MHN_ST_SD_PD, `MHN_ST_I};
    default: ok_resp = resp inside {`MHN_ST_UC, `MHN_ST_I};
  endcase
  if (!ok_resp) begin
    rm_fault f = flit_fault(
        `MHN_FC_UNEXP_DAT,
        3,
        t.r.src,
        t.trk,
        `MHN_DAT_COPY_BACK_WR_DATA,
        $sformatf(
            "CopyBackWrData Resp %s not allowed for %s", rm_st_name(resp), tname(t))
    );
    f.alt = 32'd1 << `MHN_FC_DIRTY_CLAIM;
    return;
  end
  if (resp == `MHN_ST_I) return;
  if (resp[2] || evict) begin
    rm_data_t d = L.ms;
    rm_mask_t k = L.msk;
    rm_pois_t p = L.msp;
    if (!owner) begin
      rm_fault f = flit_fault(
          `MHN_FC_DIRTY_CLAIM,
          3,
          t.r.src,
          t.trk,
          `MHN_DAT_COPY_BACK_WR_DATA,
          $sformatf(
              "copy-back %s data from a node that was not the owner at L4 (%s)",
              rm_st_name(
                  resp
              ),
              tname(
                  t
              ))
      );
      fault_entry(f, t, 1);
      return;
    end
    merge_into(d, k, p, t.wdata, t.wbe, t.wpois);
    void'(post_line(t, L, d, k, p, t.wbe, 1));
    L.newer = 0;
    if (op == `MHN_OP_WRITE_CLEAN_FULL) begin
      L.cst[rs] = (resp == `MHN_ST_SD_PD) ? RM_SC : RM_UC;
      L.newer   = L.cst[rs] == RM_UC;
    end else L.cst[rs] = RM_I;
  end
endfunction

function automatic void owner_lost_line(rm_txn t, rm_line L, rm_nid_t nid, string why);
  rm_fault f = entry_fault(`MHN_FC_OWNER_LOST, nid, 1, t, why);
  lose_line(L, why);
  L.wq[$].c_req = t.c_req;
  t.lost_data   = 1;
endfunction

// Line data for a merge: this request's snoop data, else the coherent line
function automatic void line_data(rm_txn t, rm_line L, output rm_data_t d, output rm_mask_t k,
                                  output rm_pois_t p);
  if (t.got_sdata) begin
    d = t.sdata;
    k = t.sdk;
    p = t.sdp;
  end else begin
    d = L.val;
    k = L.vk;
    p = L.vp;
  end
endfunction

function automatic void apply_wu(rm_txn t, rm_line L);
  rm_data_t d;
  rm_mask_t k;
  rm_pois_t p;
  rm_mask_t need;
  rm_mask_t lost = '0;
  bit full = t.r.op == `MHN_OP_WRITE_UNIQUE_FULL || t.r.op == `MHN_OP_WRITE_UNIQUE_FULL_STASH;
  rm_mask_t be = t.wd_cancel ? '0 : t.wbe;
  line_data(t, L, d, k, p);
  merge_into(d, k, p, t.wdata, be, t.wpois);
  need = be;
  if (t.spd) need |= t.sneed;
  if (full && t.ow_snooped) begin
    // the owner's data was discarded: chunks R did not fully write are lost
    for (int c = 0; c < 8; c++)
    if (be[c*8+:8] != 8'hFF) begin
      rm_set_pois(p, c);
      lost[c*8+:8] = ~be[c*8+:8];
      need[c*8+:8] = 8'hFF;
    end
  end
  if (t.stash_slot >= 0) begin
    // hold the line for the offer; memory fills what is still unknown. A
    // pulled line keeps R's bytes of a lost chunk, and its other bytes are
    // not checked.
    t.wu_d = d;
    t.wu_k = k & ~lost;
    t.wu_p = p;
    t.wu_need = need;
    t.wu_own = be;
    if (t.got_sdata) t.wu_own |= t.sdk;
    t.wu_lost = lost;
    L.val = d;
    L.vk = t.wu_k;
    L.vp = p;
    L.newer = 0;
    t.wu_ready = 1;
    t.w_applied = 1;
    wu_stash_step(t);
    return;
  end
  for (int c = 0; c < 8; c++) if (lost[c*8+:8] != 0) k[c*8+:8] = '0;
  void'(post_line(t, L, d, k, p, need, 1));
  L.newer = 0;
  t.w_applied = 1;
endfunction

// A posted offer is checked as the plain WriteUnique: a lost chunk is
// unknown as a whole
function automatic rm_mask_t wu_post_known(rm_txn t);
  rm_mask_t k = t.wu_k;
  for (int c = 0; c < 8; c++) if (t.wu_lost[c*8+:8] != 0) k[c*8+:8] = '0;
  return k;
endfunction

// A declined or refused offer is posted as the plain WriteUnique, so its
// write strobes only R's bytes, snoop data and lost chunks. Memory bytes
// that a make-whole read brought are never written.
function automatic void post_offer(rm_txn t, rm_line L);
  rm_wver v = post_line(t, L, t.wu_d, wu_post_known(t), t.wu_p, t.wu_need, 1);
  if (v != null) v.strb_max = t.wu_own | t.wu_need;
  t.wu_posted = 1;
endfunction

// Offer of a WriteUnique*Stash: post on decline, pull once whole
function automatic void wu_stash_step(rm_txn t);
  rm_line L = get_line(t.line);
  if (!t.wu_ready || t.wu_posted) return;
  if (t.declined) begin
    post_offer(t, L);
    return;
  end
  if (t.pulled && t.child == null) begin
    // whole once memory has filled the unknown bytes
    rm_mask_t fill = ~t.wu_k & L.msk;
    t.wu_d = rm_merge(t.wu_d, L.ms, fill);
    t.wu_k |= fill;
    if (t.wu_k != '1 && !t.mem_err && !t.ar_done) return;
    if (quar_shown(t.stash_slot)) begin
      // the second lookup finds the stashee quarantined: declined offer
      refuse_pull(t);
      t.declined = 1;
      post_offer(t, L);
      return;
    end
    if (t.mem_err) begin
      // every chunk that needed memory bytes is poisoned, whichever beat
      // failed, and DECERR on either beat gives NDERR
      for (int c = 0; c < 8; c++) if ((t.wu_own[c*8+:8] | t.wu_lost[c*8+:8]) != 8'hFF) rm_set_pois(t.wu_p, c);
      t.wu_err = t.mem_err_code;
    end
    t.wu_k &= ~t.wu_lost;
    L.val = t.wu_d;
    L.vk  = t.wu_k;
    L.vp  = t.wu_p;
    start_pull(t);
    t.child.exp_err = t.wu_err;
    t.wu_posted = 1;
  end
endfunction

function automatic void apply_atomic(rm_txn t, rm_line L);
  rm_data_t d;
  rm_mask_t k;
  rm_pois_t p;
  rm_mask_t tgt = rm_atomic_target(t.r.op, t.r.addr, t.r.size);
  rm_mask_t opnd = rm_atomic_operand(t.r.op, t.r.addr, t.r.size);
  line_data(t, L, d, k, p);
  if (!t.old_fixed) begin
    if ((k & tgt) != tgt && !t.mem_err && !t.wd_timeout && !t.ar_done)
      return;  // wait for memory data
    t.old_d = d;
    t.old_k = k;
    t.old_p = p;
    t.old_fixed = 1;
  end
  d = t.old_d;
  k = t.old_k;
  p = t.old_p;
  t.w_applied = 1;
  if (t.wd_timeout) begin
    t.exp_err = `MHN_ERR_NDERR;
    if (t.spd) void'(post_line(t, L, d, k, p, t.sneed, 1));
    return;
  end
  // A failed read under partial snoop data performs no operation either,
  // and the dirty bytes are still owed.
  if (t.mem_err && (!t.got_sdata || t.ptl_fill)) begin
    t.exp_err = t.mem_err_code;
    if (t.got_sdata && t.spd) void'(post_line(t, L, d, k, p, t.sneed, 1));
    return;
  end
  if ((p[7:0] & rm_chunks(tgt)) != 0 || (t.wpois & rm_chunks(opnd)) != 0) begin
    t.a_poisoned = 1;
    t.exp_err = `MHN_ERR_DERR;
    if (t.spd) void'(post_line(t, L, d, k, p, t.sneed, 1));
    return;
  end
  if (t.r.op == `MHN_OP_ATOMIC_COMPARE && !rm_compare_match(t.r.addr, t.r.size, d, t.wdata)) begin
    // memory is unchanged: only dirty snoop data is posted
    if (t.spd) void'(post_line(t, L, d, k, p, t.sneed, 1));
    return;
  end
  d = rm_atomic_new(t.r.op, t.r.addr, t.r.size, d, t.wdata);
  void'(post_line(t, L, d, k, p, '1, 1));
  L.newer = 0;
endfunction

function automatic void apply_write(rm_txn t);
  rm_line L = get_line(t.line);
  if (t.w_applied || !t.planned || !t.exp_wd || t.q_reject || t.wd_fuzzy) return;
  if (!(t.wd_done || t.wd_cancel)) return;
  if (!snp_settled(t, 0)) return;
  if (t.ck == CK_COMPDBID) apply_copyback(t, L);
  else if (rm_op_write_nosnp(t.r.op)) begin
    rm_data_t d = L.ms;
    rm_mask_t k = L.msk;
    rm_pois_t p = L.msp;
    rm_mask_t be = t.wd_cancel ? '0 : t.wbe;
    merge_into(d, k, p, t.wdata, be, t.wpois);
    void'(post_line(t, L, d, k, p, be, !L.newer));
    if (t.wd_timeout) t.exp_err = `MHN_ERR_NDERR;
    t.w_applied = 1;
  end else if (rm_op_write_unique(t.r.op)) begin
    apply_wu(t, L);
    if (t.wd_timeout) t.exp_err = `MHN_ERR_NDERR;
  end else apply_atomic(t, L);
endfunction
