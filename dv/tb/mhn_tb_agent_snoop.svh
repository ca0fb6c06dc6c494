function automatic snp_ans_t mk_ans(cstate_e fin, bit data, bit pd, bit ptl = 0, bit fwd = 0,
                                    bit [2:0] fwd_resp = 0);
  snp_ans_t a;
  a.fin = fin;
  a.data = data;
  a.pd = pd;
  a.ptl = ptl;
  a.fwd = fwd;
  a.fwd_resp = fwd_resp;
  a.pull = 0;
  a.garbage = 0;
  a.fault_id = -1;
  return a;
endfunction

function automatic bit snp_is_fwd(bit [4:0] op);
  return op >= `MHN_SNP_SHARED_FWD;
endfunction

function automatic bit snp_is_stash(bit [4:0] op);
  return op == `MHN_SNP_STASH_SHARED || op == `MHN_SNP_STASH_UNIQUE ||
      op == `MHN_SNP_MAKE_INVALID_STASH || op == `MHN_SNP_UNIQUE_STASH;
endfunction

function bit [2:0] mhn_agent::snoop_resp_code(cstate_e fin, bit pd);
  case (fin)
    ST_I: return pd ? `MHN_ST_I_PD : `MHN_ST_I;
    ST_SC: return pd ? `MHN_ST_SC_PD : `MHN_ST_SC;
    ST_SD: return pd ? `MHN_ST_SD_PD : `MHN_ST_SD;
    default: return pd ? `MHN_ST_UC_PD : `MHN_ST_UC;
  endcase
endfunction

// Every answer the snoop allows from the state held. The home may send a
// snoop to a line the node no longer holds; that answer is I without data.
function void mhn_agent::legal_answers(snp_t s, cstate_e st, ref snp_ans_t a[$]);
  bit [4:0] op = s.opcode;
  bit fwd = snp_is_fwd(op);
  bit full = st_full_data(st) && st != ST_SC;
  bit dirty = st_dirty(st);
  cstate_e fins[$];
  bit pds[$];
  bit [2:0] fr;
  a.delete();

  // final states and passed-dirty per snoop family
  case (op)
    `MHN_SNP_ONCE, `MHN_SNP_ONCE_FWD: begin
      fr = `MHN_ST_I;
      case (st)
        ST_UC: begin fins = '{ST_UC, ST_SC, ST_I}; pds = '{0, 0, 0}; end
        ST_UD: begin fins = '{ST_UD, ST_SD, ST_SC, ST_I}; pds = '{0, 0, 1, 1}; end
        ST_SD: begin fins = '{ST_SD, ST_SC, ST_I}; pds = '{0, 1, 1}; end
        ST_SC: begin fins = '{ST_SC, ST_I}; pds = '{0, 0}; end
        ST_UCE: begin fins = '{ST_UCE, ST_I}; pds = '{0, 0}; end
        ST_UDP: begin fins = '{ST_I}; pds = '{1}; end
        default: begin fins = '{ST_I}; pds = '{0}; end
      endcase
    end
    `MHN_SNP_SHARED, `MHN_SNP_NOT_SHARED_DIRTY, `MHN_SNP_SHARED_FWD,
    `MHN_SNP_NOT_SHARED_DIRTY_FWD, `MHN_SNP_CLEAN, `MHN_SNP_CLEAN_FWD: begin
      bit keep_sd = !s.dngtsd;
      fr = `MHN_ST_SC;
      case (st)
        ST_UC: begin fins = '{ST_SC, ST_I}; pds = '{0, 0}; end
        ST_UD, ST_SD: begin
          if (keep_sd) begin fins = '{ST_SD, ST_SC, ST_I}; pds = '{0, 1, 1}; end
          else begin fins = '{ST_SC, ST_I}; pds = '{1, 1}; end
        end
        ST_SC: begin fins = '{ST_SC, ST_I}; pds = '{0, 0}; end
        ST_UDP: begin fins = '{ST_I}; pds = '{1}; end
        default: begin fins = '{ST_I}; pds = '{0}; end
      endcase
    end
    `MHN_SNP_UNIQUE, `MHN_SNP_PREFER_UNIQUE, `MHN_SNP_CLEAN_INVALID, `MHN_SNP_UNIQUE_FWD,
    `MHN_SNP_PREFER_UNIQUE_FWD: begin
      fr = dirty ? `MHN_ST_UC_PD : `MHN_ST_UC;
      fins = '{ST_I};
      // a forwarded snoop passes the dirty line to the requester
      pds = '{(dirty && !(fwd && full))};
    end
    `MHN_SNP_MAKE_INVALID: begin
      a.push_back(mk_ans(ST_I, 0, 0));
      return;
    end
    `MHN_SNP_CLEAN_SHARED: begin
      case (st)
        ST_UC: begin fins = '{ST_UC, ST_SC, ST_I}; pds = '{0, 0, 0}; end
        ST_UD: begin fins = '{ST_UC, ST_SC, ST_I}; pds = '{1, 1, 1}; end
        ST_SD: begin fins = '{ST_SC, ST_I}; pds = '{1, 1}; end
        ST_SC: begin
          // MakeReadUnique keeps its copy: a dataless grant may follow
          if (line(s.addr).busy != null && line(s.addr).busy.op == `MHN_OP_MAKE_READ_UNIQUE) begin
            fins = '{ST_SC};
            pds = '{0};
          end else begin
            fins = '{ST_SC, ST_I};
            pds = '{0, 0};
          end
        end
        ST_UCE: begin fins = '{ST_UCE, ST_I}; pds = '{0, 0}; end
        ST_UDP: begin fins = '{ST_I}; pds = '{1}; end
        default: begin fins = '{ST_I}; pds = '{0}; end
      endcase
    end
    default: begin
      bad($sformatf("no answer rule for %s", snp_op_name(op)));
      a.push_back(mk_ans(st, 0, 0));
      return;
    end
  endcase

  foreach (fins[i]) begin
    bit pd = pds[i];
    cstate_e f = fins[i];
    if (st == ST_UDP) begin
      // partial dirty data goes to the home only, never forwarded
      a.push_back(mk_ans(f, 1, 1, 1));
    end else if (fwd && full) begin
      // forward, and send the home data only with passed dirty
      a.push_back(mk_ans(f, pd, pd, 0, 1, fr));
    end else if (fwd && st == ST_SC) begin
      a.push_back(mk_ans(f, 0, 0, 0, 1, fr));
      a.push_back(mk_ans(f, 0, 0));
    end else if (fwd) begin
      a.push_back(mk_ans(f, 0, 0));
    end else if (pd || dirty && f != ST_I && op != `MHN_SNP_CLEAN_SHARED) begin
      // dirty data the requester needs and a dirty copy kept
      a.push_back(mk_ans(f, 1, pd));
    end else if (full && op != `MHN_SNP_CLEAN_SHARED && op != `MHN_SNP_CLEAN_INVALID) begin
      // a clean owner may return its data or let the home read memory
      a.push_back(mk_ans(f, 1, 0));
      if (!s.rettosrc) a.push_back(mk_ans(f, 0, 0));
    end else begin
      a.push_back(mk_ans(f, 0, 0));
    end
  end
endfunction

// Snoops may be answered after a fixed delay, from the state held then
function void mhn_agent::recv_snp(snp_t s);
  int dly = (my_snoop_delay >= 0) ? my_snoop_delay : env.cfg.snoop_delay;
  snp_port_cycle = env.icn.cur_born;
  if (dly > 0 && caching) begin
    snp_wait.push_back(s);
    snp_due.push_back(mhn_log::cycle + dly);
    snp_born.push_back(snp_port_cycle);
    return;
  end
  take_snoop(s);
endfunction

function void mhn_agent::take_snoop(snp_t s);
  laddr_t l = s.addr;
  cstate_e st;
  snp_ans_t choices[$];
  snp_ans_t a;
  rx_rec_t rec;
  n_snoops++;
  rec.cycle = mhn_log::cycle;
  rec.ch = CH_SNP;
  rec.opcode = s.opcode;
  rec.txn = s.txn;
  rec.line = l;
  rec.src = s.src;
  rec.snp = s;
  if (!caching) begin
    note(rec);
    bad($sformatf("%s to an I/O node", snp_op_name(s.opcode)));
    return;
  end
  if (s.src != env.cfg.home_nid) bad($sformatf("snoop from %03h, not the home", s.src));
  if (slice_of(pa_of(l)) != env.cfg.slice_id)
    bad($sformatf("snoop to line %011h, not homed at this slice", l));
  if (s.txn[11:7] != 0) bad($sformatf("snoop TxnID %03h is not a tracker index", s.txn));
  if (s.rettosrc) bad($sformatf("%s with RetToSrc set", snp_op_name(s.opcode)));
  if (s.dndp == snp_is_stash(s.opcode))
    bad($sformatf("%s with DoNotDataPull %0d", snp_op_name(s.opcode), s.dndp));
  if (snp_is_fwd(s.opcode)) begin
    if (!trusted) bad($sformatf("%s to an untrusted node", snp_op_name(s.opcode)));
    if (env.agent_by_nid(s.fwdnid) == null)
      bad($sformatf("%s with FwdNID %03h of no node", snp_op_name(s.opcode), s.fwdnid));
  end
  st = state(l);

  if (snp_is_stash(s.opcode)) begin
    mhn_line x = line(l);
    bit can_pull = st == ST_I && !s.dndp && x.busy == null && !x.pull_pending;
    bit offer = s.opcode == `MHN_SNP_MAKE_INVALID_STASH || s.opcode == `MHN_SNP_UNIQUE_STASH;
    // a usable stash target is never in P, so it holds nothing
    if (st != ST_I)
      bad($sformatf("%s while the stashee holds the line in %s", snp_op_name(s.opcode),
                    st_name(st)));
    a = mk_ans(ST_I, 0, 0);
    if (can_pull) a.pull = pull_policy == 1 || pull_policy == 0 && rng.pct(60);
    if (forced.exists(l) && forced[l].size() != 0) a = forced[l].pop_front();
    if (!can_pull && a.pull) begin
      // a forced pull the snoop does not allow is a fault the test asked for
      void'(record_fault(`MHN_FC_BAD_DATAPULL, s.txn, pa_of(l)));
    end else if (!can_pull && (s.dndp || st != ST_I) && env.fault_hook(this, F_BAD_DATAPULL)) begin
      a.pull = 1;
      void'(record_fault(`MHN_FC_BAD_DATAPULL, s.txn, pa_of(l)));
    end
    if (a.pull && can_pull) begin
      // the stashee names the TxnID its data comes back with
      mhn_pull p = new;
      p.line = l;
      p.unique_snoop = s.opcode == `MHN_SNP_STASH_UNIQUE;
      p.write_stash = offer;
      p.cycle = mhn_log::cycle;
      p.golden_lo = env.golden.version(l);
      a.pull_txn = alloc_txnid();
      pulls[a.pull_txn] = p;
      mhn_log::debug($sformatf("slot %0d pulls line %011h for snoop %03h, data TxnID %03h", slot,
                               l, s.txn, a.pull_txn));
      x.pull_pending = 1;
    end
    if (st != ST_I) set_state(l, ST_I);
    rec.ans = a;
    note(rec);
    answer_snoop(s, a);
    return;
  end

  legal_answers(s, st, choices);
  a = choices[rng.range(0, choices.size() - 1)];
  if (forced.exists(l) && forced[l].size() != 0) a = forced[l].pop_front();

  // faults of the fault workload
  begin
    int kind;
    int mask = (!a.data && !a.fwd ? (1 << F_BAD_DATAPULL) : 0) |
        ((st == ST_SC && !line(l).was_owner) ? (1 << F_DIRTY_CLAIM) : 0);
    bit hit;
    hit = msg_fault(mask, kind);
    // Silence is drawn apart and far less often, because it keeps the node
    // out until its release sweep has ended.
    if (!hit && env.cfg.faulty[slot] && env.cfg.msg_silent_per_10k != 0 && !awaiting_release &&
        rng.range(0, 9999) < env.cfg.msg_silent_per_10k) begin
      hit = 1;
      kind = F_SILENT;
    end
    if (silent_next_snoop && !awaiting_release) begin
      silent_next_snoop = 0;
      hit = 1;
      kind = F_SILENT;
    end
    if (hit) begin
      case (kind)
        F_SILENT: begin
          // never answers; the timer expires SNP_TIMEOUT cycles after the snoop
          int id = record_fault(`MHN_FC_SNP_TIMEOUT, s.txn, pa_of(l));
          env.faults[id].port_cycle = snp_port_cycle + env.snp_timeout + 1;
          env.faults[id].timer = 1;
          // the node stops issuing and waits for its quarantine and release
          note(rec);
          awaiting_release = 1;
          env.leave_checks(this);
          return;
        end
        F_BAD_DATAPULL: begin
          a.pull = 1;
          a.fault_id = record_fault(`MHN_FC_BAD_DATAPULL, s.txn, pa_of(l));
          env.leave_checks(this);
        end
        default: begin
          a = mk_ans(ST_I, 1, 1);
          a.garbage = 1;
          a.fault_id = record_fault(`MHN_FC_DIRTY_CLAIM, s.txn, pa_of(l));
        end
      endcase
      rec.ans = a;
      note(rec);
      answer_snoop(s, a);
      return;
    end
  end

  // faults: a dirty claim from a clean non-owner, or a DataPull nobody asked for
  if (st == ST_SC && !line(l).pull_pending && s.opcode != `MHN_SNP_MAKE_INVALID &&
      !env.maybe_owner(this, l) && env.fault_hook(this, F_DIRTY_CLAIM)) begin
    a = mk_ans(ST_I, 1, 1);
    a.garbage = 1;
    a.fault_id = record_fault(`MHN_FC_DIRTY_CLAIM, s.txn, pa_of(l));
  end else if (!a.data && !a.fwd && env.fault_hook(this, F_BAD_DATAPULL)) begin
    // The answer may be dropped with the DataPull, so the node may then be
    // quarantined after a snoop timeout: it leaves the coherence checks.
    a.pull = 1;
    a.fault_id = record_fault(`MHN_FC_BAD_DATAPULL, s.txn, pa_of(l));
    env.leave_checks(this);
  end
  rec.ans = a;
  note(rec);
  answer_snoop(s, a);
endfunction

function void mhn_agent::answer_snoop(snp_t s, snp_ans_t a);
  laddr_t l = s.addr;
  mhn_line x = line(l);
  cstate_e st = x.st;
  line_t v = x.data;
  bemask_t be = (st == ST_UDP) ? x.valid : '1;
  poison_t pz = x.poison;
  bit [2:0] code = snoop_resp_code(a.fin, a.pd);
  if (a.garbage) v = rng.line();
  while (before_answer.size() != 0) send_rsp_home(before_answer.pop_front());

  if (a.fwd) begin
    dat_t d;
    for (int b = 0; b < 2; b++) begin
      d = '{default: 0};
      d.tgt = s.fwdnid;
      d.txn = s.fwdtxn;
      d.opcode = `MHN_DAT_COMP_DATA;
      d.resp = a.fwd_resp;
      d.homenid = env.cfg.home_nid;
      d.dbid = s.txn;
      d.dataid = b[0];
      d.be = '1;
      d.data = v[b*256+:256];
      d.poison = pz[b*4+:4];
      send_dat(d, 0);
    end
  end

  if (a.data) begin
    dat_t d;
    for (int b = 0; b < 2; b++) begin
      d = '{default: 0};
      d.txn = s.txn;
      d.opcode = a.fwd ? `MHN_DAT_SNP_RESP_DATA_FWDED :
          a.ptl ? `MHN_DAT_SNP_RESP_DATA_PTL : `MHN_DAT_SNP_RESP_DATA;
      d.resp = code;
      d.fwdstate = a.fwd ? a.fwd_resp : 3'd0;
      d.dataid = b[0];
      d.be = be[b*32+:32];
      d.data = v[b*256+:256];
      d.poison = a.garbage ? 4'h0 : pz[b*4+:4];
      send_dat(d, 1, a.fault_id);
    end
  end else begin
    rsp_t r = '{default: 0};
    r.txn = s.txn;
    r.opcode = a.fwd ? `MHN_RSP_SNP_RESP_FWDED : `MHN_RSP_SNP_RESP;
    r.resp = code;
    r.fwdstate = a.fwd ? a.fwd_resp : {2'b00, a.pull};
    if (a.pull) r.dbid = a.pull_txn;
    if (wrong_lane_copy) begin
      rsp_t w = r;
      w.tgt = env.cfg.home_nid;
      w.src = nid;
      wrong_lane_copy = 0;
      env.icn.send_rsp_wrong_lane(dat_flit_t'(pack_rsp(w)), nid, w.tgt, -1);
    end
    if (answer_rsp_delay > 0) begin
      r.tgt = env.cfg.home_nid;
      late_rsp.push_back(r);
      late_due.push_back(mhn_log::cycle + answer_rsp_delay);
    end else if (answer_rsp_delay == 0) send_rsp_home(r, a.fault_id);
  end

  if (a.fin != st) set_state(l, a.fin);
  if (a.fin == ST_I) x.valid = 0;
endfunction
