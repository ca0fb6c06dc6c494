class mhn_env;
  mhn_cfg cfg;
  mhn_rng rng;
  mhn_golden golden;
  mhn_icn icn;
  mhn_axi_mem mem;
  mhn_ports p;
  mhn_agent agents[32];
  mhn_agent by_nid[nid_t];

  // addresses the random traffic draws from
  laddr_t coh_lines[$];
  laddr_t nosnp_lines[$];
  bit nosnp_set[laddr_t];
  int hot_pct = 0;  // share of picks from the first hot_n lines
  int hot_n = 4;

  bit traffic_on;
  int snp_timeout = 96;  // as programmed, for timeout fault records
  int credit_timeout = `MHN_TO_CREDIT_DEFAULT;  // as programmed, for the grant bound
  bit [26:0] tput_tags[96];
  bit changed[laddr_t];
  mhn_fault_rec faults[$];
  int n_silent;

  // statistics
  longint dat_out_beats;
  longint dat_out_good;  // DAT out to caching slots 0 to 11
  longint retry_count;
  longint backinv_count;
  int grants_out;
  int max_grants_out;
  int grants_checked;  // PCrdGrants measured against the grant bound
  int max_grant_wait;
  int grant_late;  // PCrdGrants later than the bound
  int grants_sent;
  int last_grant_cycle;  // port cycle of the newest PCrdGrant
  longint req_in;
  int last_req_port_cycle;
  int snp_count[int];
  int in_reset_cycles;
  bit was_in_reset;
  bit quiet_from_first_reset_cycle;  // outputs are checked from the first cycle with rst_n low
  int filter_cover_checks;  // lookups the testbench top checked against the node models

  // port record of every flit, for directed timing checks
  bit keep_port_log;
  port_rec_t port_log[$];

  function new(mhn_cfg c);
    cfg = c;
    rng = new(64'(c.seed));
    golden = new;
    p = new;
    icn = new(this, 64'(c.seed) * 3 + 1);
    mem = new(this, 64'(c.seed) * 5 + 2);
    golden.mem = mem;
    for (int i = 0; i < 32; i++) agents[i] = new(this, i);
    configure_agents();
    tput_init();
  endfunction

  function void configure_agents();
    by_nid.delete();
    for (int i = 0; i < 32; i++) begin
      bit on = (i < 16) ? (i < cfg.n_cache) : (i - 16 < cfg.n_io);
      agents[i].configure(cfg.slot_nid[i], !cfg.untrusted[i], on, 64'(cfg.seed) * 7 + 64'(i));
      agents[i].next_txnid = rng.range(0, 4095);
      if (on) by_nid[cfg.slot_nid[i]] = agents[i];
    end
  endfunction

  function mhn_agent agent_by_nid(nid_t n);
    if (by_nid.exists(n)) return by_nid[n];
    return null;
  endfunction

  // ADDRESSES
  function bit [47:0] new_addr(bit [41:0] seed_line);
    return fix_slice(pa_of(seed_line), cfg.slice_id);
  endfunction

  function void add_lines(int n, bit nosnp, int same_set = -1);
    for (int i = 0; i < n; i++) begin
      bit [47:0] a;
      laddr_t l;
      do begin
        a = new_addr({rng.u32(), 10'(rng.u32())});
        if (same_set >= 0) a[20:9] = 12'(same_set);
        a = fix_slice(a, cfg.slice_id);
        l = line_of(a);
      end while (nosnp_set.exists(l) || has_line(l));
      if (nosnp) begin
        nosnp_lines.push_back(l);
        nosnp_set[l] = 1;
      end else coh_lines.push_back(l);
    end
  endfunction

  // Throughput lines: sets with PA[20:18] = 0, 96 tags each
  function void tput_init();
    for (int t = 0; t < 96; t++) tput_tags[t] = 27'(rng.u32()) | 27'(t << 20);
  endfunction

  function laddr_t tput_line(mhn_rng r);
    int idx = r.range(0, 96 * 512 - 1);
    bit [47:0] a = 0;
    a[47:21] = tput_tags[idx / 512];
    a[17:9] = 9'(idx % 512);
    return line_of(fix_slice(a, cfg.slice_id));
  endfunction

  // Mostly a line another model holds, so a CMO finds about one holder
  function laddr_t tput_cmo_line(mhn_agent me, mhn_rng r);
    mhn_agent cand[$];
    if (r.pct(90)) begin
      for (int i = 0; i < 16; i++)
        if (agents[i] != me && agents[i].active && agents[i].held_list.size() != 0)
          cand.push_back(agents[i]);
      if (cand.size() != 0) begin
        mhn_agent a = cand[r.range(0, cand.size() - 1)];
        return a.held_list[r.range(0, a.held_list.size() - 1)];
      end
    end
    return tput_line(r);
  endfunction

  function bit has_line(laddr_t l);
    foreach (coh_lines[i]) if (coh_lines[i] == l) return 1;
    return 0;
  endfunction

  function bit is_nosnp_line(laddr_t l);
    return nosnp_set.exists(l);
  endfunction

  function laddr_t pick_line(mhn_agent a);
    if (nosnp_lines.size() != 0 && rng.pct(10)) return nosnp_lines[rng.range(0, nosnp_lines.size() - 1)];
    if (coh_lines.size() == 0) add_lines(1, 0);
    if (hot_pct != 0 && rng.pct(hot_pct))
      return coh_lines[rng.range(0, (hot_n < coh_lines.size() ? hot_n : coh_lines.size()) - 1)];
    return coh_lines[rng.range(0, coh_lines.size() - 1)];
  endfunction

  // COHERENCE CHECK OVER ALL AGENTS
  function void line_changed(laddr_t l);
    changed[l] = 1;
  endfunction

  function void check_line(laddr_t l);
    int n_unique = 0;
    int n_valid = 0;
    int n_sd = 0;
    int first_full = -1;
    string who = "";
    for (int i = 0; i < 16; i++) begin
      mhn_agent a = agents[i];
      cstate_e s;
      if (!a.active || a.dead) continue;
      s = a.state(l);
      if (s == ST_I) continue;
      n_valid++;
      if (st_unique(s)) n_unique++;
      if (s == ST_SD) n_sd++;
      who = {who, $sformatf(" %0d:%s", i, st_name(s))};
      if (st_full_data(s)) begin
        if (first_full < 0) first_full = i;
        else if (agents[first_full].line(l).data != a.line(l).data)
          mhn_log::error($sformatf("line %011h: slots %0d and %0d hold different data", l,
                                   first_full, i));
      end
    end
    if (n_unique > 1 || n_unique == 1 && n_valid > 1 || n_sd > 1)
      mhn_log::error($sformatf("line %011h: single writer or many readers broken:%s", l, who));
  endfunction

  function bit maybe_owner(mhn_agent a, laddr_t l);
    return a.line(l).was_owner;
  endfunction

  // FAULTS
  function bit fault_hook(mhn_agent a, fault_e kind);
    if (!cfg.faulty[a.slot] || cfg.fault_pm == 0 || a.dead || !cfg.fault_kinds[kind]) return 0;
    return a.rng.permille(cfg.fault_pm * 4);
  endfunction

  function int silent_count();
    return n_silent;
  endfunction

  // GRANT BOUND
  // A slot owed a credit is granted within 32 grant turns, each at most the
  // longer of a grant's count (the PCrdGrant's way out, CREDIT_TIMEOUT and one
  // entry life) and the wait for a free entry (one entry life and a
  // back-invalidation behind it). A request with k of its source's requests
  // waiting, itself included, is granted within k such bounds.
  function int grant_turn();
    int o = 32;
    int life = 4096;
    int turn_count = o + credit_timeout;
    int turn_entry = snp_timeout + o + 128;
    return ((turn_count > turn_entry) ? turn_count : turn_entry) + life + 2;
  endfunction

  function longint grant_bound(int rank);
    return longint'(rank < 1 ? 1 : rank) * 32 * grant_turn();
  endfunction

  // A node whose answers the slice may drop leaves the coherence checks
  // Lines it owns, or may have been made owner of by a request still open,
  // may be poisoned when it is quarantined.
  function void leave_checks(mhn_agent a);
    // requests sent after the first leave may still make it an owner
    if (a.dead) begin
      foreach (a.out[k]) golden.make_unknown(a.out[k].line, 1);
      foreach (a.pulls[k]) golden.make_unknown(a.pulls[k].line, 1);
      return;
    end
    a.dead = 1;
    foreach (a.lines[l]) begin
      if (st_owner(a.lines[l].st) || a.lines[l].was_owner) golden.make_unknown(l, 1);
      line_changed(l);
    end
    // a clean line dropped silently still names its owner in the filter
    foreach (a.ever_owned[l]) golden.make_unknown(l, 1);
    foreach (a.out[k]) golden.make_unknown(a.out[k].line, 1);
    foreach (a.pulls[k]) golden.make_unknown(a.pulls[k].line, 1);
  endfunction

  // A silent node is expected to be quarantined: lines it owns lose their data
  function void go_silent(mhn_agent a);
    a.silent = 1;
    n_silent++;
    void'(a.record_fault(`MHN_FC_SNP_TIMEOUT, 0, 0));
    leave_checks(a);
    mhn_log::info($sformatf("slot %0d goes silent", a.slot));
  endfunction

  // ATOMICS
  // The new line value follows from the old one returned (or the newest
  // known value for AtomicStore) when nothing raced with the atomic.
  function void atomic_done(mhn_agent a, mhn_txn t, bit applied);
    line_t old_line;
    line_t nv;
    bit race;
    mhn_line_hist x = golden.get(t.line);
    int off = int'(t.addr[5:0]);
    race = golden.version(t.line) != t.golden_lo || x.wr_data.num() > 1;
    golden.writer_done(t.line, t.id, 0, t.wdata);
    if (t.rejected) return;
    if (op_is_atomic_store(t.op)) begin
      if (t.comp_err != `MHN_ERR_OK) return;
      old_line = golden.last_value(t.line);
      if ((golden.last_known(t.line) & t.wbe) != t.wbe) race = 1;
    end else begin
      if (t.rresperr != `MHN_ERR_OK) return;
      old_line = t.rdata;
      // the old value returned is checked against the history
      begin
        string why = golden.check_read(t.line, t.golden_lo, t.rdata, '1, t.rpoison, 0);
        if (why != "") a.bad($sformatf("%s old value: %s", t.describe(), why));
      end
    end
    nv = atomic_result(t.op, off, t.atomic_bytes, old_line, t.wdata);
    begin
      bemask_t tb = atomic_target(t.op, off, t.atomic_bytes);
      bit poison = golden.poison_kept(t.line, tb);
      if (race) golden.push(t.line, golden.last_value(t.line), golden.last_known(t.line) & ~tb, poison);
      else golden.push(t.line, merge_bytes(golden.last_value(t.line), nv, tb), golden.last_known(t.line), poison);
    end
  endfunction

  // FLIT HOOKS
  function void log_port(mhn_flit f, int port, bit to_home);
    port_rec_t r;
    if (!keep_port_log) return;
    r.cycle = port;
    r.ch = f.ch;
    r.to_home = to_home;
    r.src = f.src;
    r.tgt = f.tgt;
    r.bits = f.bits;
    case (f.ch)
      CH_REQ: begin
        req_t q = unpack_req(req_flit_t'(f.bits));
        r.opcode = q.opcode;
        r.txn = q.txn;
      end
      CH_RSP: begin
        rsp_t q = unpack_rsp(rsp_flit_t'(f.bits));
        r.opcode = q.opcode;
        r.txn = q.txn;
      end
      CH_SNP: begin
        snp_t q = unpack_snp(snp_flit_t'(f.bits));
        r.opcode = q.opcode;
        r.txn = q.txn;
      end
      default: begin
        dat_t q = unpack_dat(f.bits);
        r.opcode = q.opcode;
        r.txn = q.txn;
      end
    endcase
    port_log.push_back(r);
  endfunction

  function void on_slice_flit(mhn_flit f);
    log_port(f, f.born, 0);
    if (f.ch == CH_DAT) begin
      mhn_agent a = agent_by_nid(f.tgt);
      dat_out_beats++;
      if (a != null && a.slot < 12) dat_out_good++;
    end
    if (f.ch == CH_RSP) begin
      rsp_t r = unpack_rsp(rsp_flit_t'(f.bits));
      if (r.opcode == `MHN_RSP_RETRY_ACK) retry_count++;
      if (r.opcode == `MHN_RSP_PCRD_GRANT) begin
        grants_sent++;
        last_grant_cycle = f.born;
        grants_out++;
        if (grants_out > max_grants_out) max_grants_out = grants_out;
      end
    end
    if (f.ch == CH_SNP) begin
      snp_t s = unpack_snp(snp_flit_t'(f.bits));
      snp_count[s.opcode]++;
      if (s.opcode == `MHN_SNP_CLEAN_INVALID && !invalidating_request(s.addr)) backinv_count++;
    end
  endfunction

  // An agent request to the line that sends SnpCleanInvalid itself
  function bit invalidating_request(laddr_t l);
    foreach (agents[i])
      foreach (agents[i].out[k]) begin
        mhn_txn t = agents[i].out[k];
        if (t.line == l && (t.op == `MHN_OP_CLEAN_INVALID || t.op == `MHN_OP_READ_ONCE_CLEAN_INV ||
                            t.op == `MHN_OP_CLEAN_UNIQUE || t.op == `MHN_OP_WRITE_UNIQUE_PTL ||
                            t.op == `MHN_OP_WRITE_UNIQUE_PTL_STASH))
          return 1;
      end
    return 0;
  endfunction

  function void on_home_flit(mhn_flit f);
    int port = mhn_log::cycle + 1;  // valid at the slice input in the next cycle
    log_port(f, port, 1);
    if (f.txn != null) begin
      f.txn.sent_cycle = port;
      if (f.txn.first_sent_cycle < 0) f.txn.first_sent_cycle = port;
    end
    if (f.ch == CH_REQ) begin
      req_t r = unpack_req(req_flit_t'(f.bits));
      req_in++;
      last_req_port_cycle = port;
      if (!r.allowretry && grants_out > 0) grants_out--;
    end
    if (f.fault_id >= 0 && f.fault_id < faults.size()) faults[f.fault_id].port_cycle = port;
  endfunction

  // RESET
  function void reset_models();
    icn.reset();
    mem.reset();
    foreach (agents[i]) agents[i].reset();
    golden.h.delete();
    changed.delete();
    n_silent = 0;
    grants_out = 0;
  endfunction

  function bit all_idle();
    foreach (agents[i]) if (agents[i].active && !agents[i].dead && !agents[i].idle()) return 0;
    return icn.idle() && mem.idle();
  endfunction

  function int outstanding();
    int n = 0;
    foreach (agents[i]) if (agents[i].active && !agents[i].dead) n += agents[i].out.num();
    return n;
  endfunction

  // ONE CYCLE
  // Called at the clock edge with the slice outputs of the cycle that ends;
  // leaves in p the inputs for the next cycle.
  function void tick(bit rst_n);
    if (!rst_n) begin
      if (was_in_reset || quiet_from_first_reset_cycle) check_reset_quiet();
      was_in_reset = 1;
      in_reset_cycles++;
      reset_models();
      icn.idle_outputs(p);
      mem.idle_outputs(p);
      icn.reset_release_cycle = mhn_log::cycle + 1;
      return;
    end
    was_in_reset = 0;
    in_reset_cycles = 0;

    icn.receive(p);
    mem.tick(p);
    icn.deliver();
    foreach (agents[i]) agents[i].tick();
    icn.drive(p);
    foreach (changed[l]) check_line(l);
    changed.delete();
  endfunction

  // No transfer leaves the slice while its logic is in reset
  function void check_reset_quiet();
    if (p.s_req_lcrdv || p.s_rsp_ack_lcrdv || p.s_rsp_snp_lcrdv || p.s_dat_lcrdv)
      mhn_log::error("input credit granted during reset");
    if (p.m_rsp_flitv || p.m_snp_flitv || p.m_dat_flitv) mhn_log::error("flit sent during reset");
    if (p.arvalid || p.awvalid || p.wvalid) mhn_log::error("AXI valid asserted during reset");
  endfunction
endclass
