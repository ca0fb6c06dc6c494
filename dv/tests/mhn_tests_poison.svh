// TESTS OF POISON AND WRITE ORDER WHEN AN OWNER'S DATA IS LOST
class mhn_tests_poison extends mhn_tests_sweep;
  function new(mhn_cfg c);
    super.new(c);
  endfunction

// KNOBS PER TEST
function void configure_test(string name);
  super.configure_test(name);
  if (name == "lost_owner_write_late" || name == "lost_owner_nosnp" || name == "lost_owner_nosnp_late")
    cfg.n_cache = 16;
  if (name == "lost_owner_stash_pull") cfg.n_cache = 8;
endfunction

// HELPERS
// AXI writes of a line whose data came in from a cycle on, in W order
function void line_writes(laddr_t l, int since, ref mhn_axi_wr_rec found[$]);
  found.delete();
  foreach (env.mem.wr_log[i])
    if (env.mem.wr_log[i].addr[47:6] == l && env.mem.wr_log[i].aw_cycle >= since)
      found.push_back(env.mem.wr_log[i]);
endfunction

// the same, each write put in the log
function void logged_line_writes(laddr_t l, int since, ref mhn_axi_wr_rec found[$], input string what);
  line_writes(l, since, found);
  foreach (found[i])
    mhn_log::info($sformatf("%s: AXI write %0d of line %011h AW %0d B %0d WSTRB %016h WUSER %02h", what, i, l,
                            spec_cycle(found[i].aw_cycle), spec_cycle(found[i].b_cycle), found[i].strb,
                            found[i].user));
endfunction

// Pairs of AXI accesses of a line outstanding together, from a cycle on. A
// read is outstanding from its AR handshake to its RLAST handshake and a
// write from its AW handshake to its B. An access that ends in the cycle
// another starts is not counted.
function int line_overlaps(laddr_t l, int since, string what);
  int start[$];
  int stop[$];
  string kind[$];
  int n = 0;
  int never = 32'h7FFF_FFFF;
  foreach (env.mem.rd_log[i]) begin
    mhn_axi_rd_rec r = env.mem.rd_log[i];
    if (r.addr[47:6] != l || r.accept_cycle < since) continue;
    start.push_back(r.accept_cycle);
    stop.push_back(r.last_cycle < 0 ? never : r.last_cycle);
    kind.push_back("read");
  end
  foreach (env.mem.wr_log[i]) begin
    mhn_axi_wr_rec w = env.mem.wr_log[i];
    if (w.addr[47:6] != l || w.aw_cycle < since) continue;
    start.push_back(w.aw_cycle);
    stop.push_back(w.b_cycle < 0 ? never : w.b_cycle);
    kind.push_back("write");
  end
  foreach (start[i])
    for (int j = i + 1; j < start.size(); j++)
      if (start[i] < stop[j] && start[j] < stop[i]) begin
        n++;
        mhn_log::info($sformatf("%s: %s %0d-%0d and %s %0d-%0d of line %011h outstanding together", what,
                                kind[i], spec_cycle(start[i]), spec_cycle(stop[i]), kind[j],
                                spec_cycle(start[j]), spec_cycle(stop[j]), l));
      end
  return n;
endfunction

function poison_t full_chunks(bemask_t be);
  poison_t c = 0;
  for (int i = 0; i < 8; i++) c[i] = be[i*8+:8] == 8'hFF;
  return c;
endfunction

function poison_t touched_chunks(bemask_t be);
  poison_t c = 0;
  for (int i = 0; i < 8; i++) c[i] = be[i*8+:8] != 0;
  return c;
endfunction

function bit same_bytes(line_t a, line_t b, bemask_t be);
  for (int i = 0; i < 64; i++) if (be[i] && a[i*8+:8] != b[i*8+:8]) return 0;
  return 1;
endfunction

// Checks a record that names the entry of a request
function void check_entry_record(log_rec_t r, mhn_txn t, int opcode, int txn, string what);
  check(r.trk_valid, $sformatf("%s: record names a tracker entry", what));
  check(r.trk == int'(t.dbid[6:0]), $sformatf("%s: record TRK %0d, the entry's DBID %0d", what, r.trk,
                                              t.dbid[6:0]));
  check(r.opcode == opcode, $sformatf("%s: record OPCODE %02h (expected %02h)", what, r.opcode, opcode));
  check(r.txn == txn_t'(txn), $sformatf("%s: record TXNID %03h (expected %03h)", what, r.txn, txn));
  check(r.addr == pa_of(t.line), $sformatf("%s: record address %012h (expected %012h)", what, r.addr,
                                           pa_of(t.line)));
  check(r.src_valid, $sformatf("%s: record has a source", what));
endfunction

// The two beats of the CompData a slot received for a line from a cycle on
function int comp_data_of(int slot, laddr_t l, int since, ref rx_rec_t found[$]);
  found.delete();
  foreach (env.agents[slot].rx[i]) begin
    rx_rec_t r = env.agents[slot].rx[i];
    if (r.ch == CH_DAT && r.opcode == `MHN_DAT_COMP_DATA && r.line == l && r.cycle >= since)
      found.push_back(r);
  end
  return found.size();
endfunction

// The stash snoop a slot received for a line, and whether it pulled
function bit pulled(int slot, laddr_t l, int opcode, int since);
  foreach (env.agents[slot].rx[i]) begin
    rx_rec_t r = env.agents[slot].rx[i];
    if (r.ch == CH_SNP && r.opcode == opcode && r.line == l && r.cycle >= since) return r.ans.pull;
  end
  return 0;
endfunction

// LOST OWNER, THEN A WRITEUNIQUE
// The line of a lost owner is posted poisoned, and R's write follows it to
// memory, so memory ends with R's bytes and the poison its chunks merge to.
// A lookup that finds a quarantined owner, an owner snoop timeout and an
// owner answer outside its set each lose the owner's data.
task check_write_after_loss(mhn_txn tw, line_t v, bemask_t be, int since, string what);
  mhn_axi_wr_rec w[$];
  mhn_txn t;
  laddr_t l = tw.line;
  poison_t pz;
  poison_t expect_pz = ~full_chunks(be);
  poison_t user_need = touched_chunks(be) & ~full_chunks(be);
  line_t m;

  wait_done(tw, 6000);
  check(tw.done && !tw.rejected, $sformatf("%s: the write completes", what));
  check(tw.comp_err == `MHN_ERR_OK, $sformatf("%s: Comp RespErr %0d", what, tw.comp_err));
  env.golden.make_unknown(l, 1);
  mem_settle();

  // order and content of the writes at the AXI port
  logged_line_writes(l, since, w, what);
  // The poisoned line goes first. Collapse may cancel it into R's write,
  // which then strobes the whole line with the merged poison.
  check(w.size() == 1 || w.size() == 2,
        $sformatf("%s: one or two AXI writes of the line (%0d)", what, w.size()));
  if (w.size() == 2)
    check(w[0].strb == '1 && w[0].user == '1,
          $sformatf("%s: the first write is the poisoned line, WSTRB %016h WUSER %02h (expected all set)", what,
                    w[0].strb, w[0].user));
  if (w.size() == 1)
    check(w[0].strb == '1 && w[0].user == expect_pz,
          $sformatf("%s: the one write is R's line over the poisoned one, WSTRB %016h WUSER %02h (expected all set, %02h)",
                    what, w[0].strb, w[0].user, expect_pz));
  if (w.size() != 0) begin
    mhn_axi_wr_rec last = w[w.size()-1];
    check((last.strb & be) == be, $sformatf("%s: the last write strobes R's bytes (WSTRB %016h, R's %016h)", what,
                                            last.strb, be));
    check(same_bytes(last.data, v, be), $sformatf("%s: the last write carries R's bytes", what));
    check((last.user & full_chunks(be)) == 0,
          $sformatf("%s: the last write has WUSER clear on the chunks R wrote whole (WUSER %02h, chunks %02h)",
                    what, last.user, full_chunks(be)));
    check((last.user & user_need & touched_chunks(last.strb)) == (user_need & touched_chunks(last.strb)),
          $sformatf("%s: the last write has WUSER set on the chunks R wrote in part (WUSER %02h, chunks %02h)",
                    what, last.user, user_need));
  end
  if (w.size() == 2)
    check(w[0].b_cycle >= 0 && w[0].b_cycle <= w[1].aw_cycle,
          $sformatf("%s: R's write starts after the B of the poisoned line (AW %0d, B %0d)", what,
                    spec_cycle(w[1].aw_cycle), spec_cycle(w[0].b_cycle)));
  check(line_overlaps(l, since, what) == 0, $sformatf("%s: no two AXI accesses of the line outstanding together",
                                                      what));

  // memory and a later read
  m = mem_line(l);
  pz = env.mem.read_poison(l);
  check(same_bytes(m, v, be), $sformatf("%s: memory holds R's bytes", what));
  check(pz == expect_pz, $sformatf("%s: memory poison %02h (expected %02h)", what, pz, expect_pz));
  req(16, `MHN_OP_READ_ONCE, l, t);
  check(t.done && t.rresperr == `MHN_ERR_OK, $sformatf("%s: ReadOnce completes OK", what));
  check(same_bytes(t.rdata, v, be), $sformatf("%s: ReadOnce returns R's bytes", what));
  check(t.rpoison == expect_pz, $sformatf("%s: ReadOnce poison %02h (expected %02h)", what, t.rpoison, expect_pz));
endtask

// Issues R's write of the line from slot 1 with the given enables
task write_after_loss(bit [6:0] op, laddr_t l, bemask_t be, output mhn_txn tw, output line_t v);
  mhn_req_opts o = opts();
  v = env.rng.line();
  o.has_data = 1;
  o.data = v;
  o.be = be;
  tw = env.agents[1].issue(op, pa_of(l), o);
endtask

// The owner found quarantined by R's lookup
task lost_owner_quarantine_case(int owner, bit [6:0] op, bemask_t be, string what);
  mhn_txn t;
  mhn_txn tw;
  mhn_req_opts o;
  log_rec_t found[$];
  laddr_t l = fresh_line();
  line_t v;
  int since;

  // the owner holds the line, then is quarantined by one fault
  req(owner, `MHN_OP_READ_UNIQUE, l, t);
  check(t.done && t.rresp == `MHN_ST_UC, $sformatf("%s: slot %0d granted UC", what, owner));
  apb_write(`MHN_REG_QUAR_THRESHOLD, 1);
  env.leave_checks(env.agents[owner]);
  env.agents[owner].faults_total++;
  o = opts();
  o.expect_reject = 1;
  o.fault_class = `MHN_FC_BAD_OPCODE;
  req(owner, 7'h0B, fresh_line(), t, o);
  check(t.rejected, $sformatf("%s: the reserved opcode is rejected", what));
  step(100);
  expect_quarantined(owner, 1, what);
  apb_write(`MHN_REG_QUAR_THRESHOLD, 0);
  env.agents[owner].reset();
  drain_log();

  since = mhn_log::cycle;
  write_after_loss(op, l, be, tw, v);
  check_write_after_loss(tw, v, be, since, what);
  step(100);
  drain_log();
  void'(records_of(`MHN_FC_OWNER_LOST, cfg.slot_nid[owner], found));
  check(found.size() == 1, $sformatf("%s: one OWNER_LOST record against slot %0d (%0d)", what, owner, found.size()));
  if (found.size() != 0) begin
    check_entry_record(found[0], tw, op, tw.txnid, {what, ": OWNER_LOST"});
    check(found[0].cyc >= spec_cycle(tw.sent_cycle), $sformatf("%s: OWNER_LOST logged after R's request", what));
  end
endtask

task test_lost_owner_write_quarantine();
  bemask_t ptl = byte_range_mask(0, 8) | byte_range_mask(20, 6) | byte_range_mask(40, 16) | byte_range_mask(63, 1);
  bring_up();
  lost_owner_quarantine_case(2, `MHN_OP_WRITE_UNIQUE_FULL, '1, "quarantined owner, WriteUniqueFull");
  lost_owner_quarantine_case(3, `MHN_OP_WRITE_UNIQUE_PTL, ptl, "quarantined owner, WriteUniquePtl");
  drain();
  check_memory();
endtask

// The owner never answers R's snoop
task lost_owner_timeout_case(int owner, bit [6:0] op, bemask_t be, int T, string what);
  mhn_txn tw;
  log_rec_t found[$];
  laddr_t l = fresh_line();
  line_t v;
  line_t old;
  int since;
  int s;
  int snp = (op == `MHN_OP_WRITE_UNIQUE_FULL) ? `MHN_SNP_MAKE_INVALID : `MHN_SNP_CLEAN_INVALID;

  own_dirty(owner, l, old);
  drain_log();
  log_recs.delete();
  env.agents[owner].silent_next_snoop = 1;
  since = mhn_log::cycle;
  write_after_loss(op, l, be, tw, v);
  while (snoops_seen(owner, snp, l, since) == 0 && mhn_log::cycle < since + 300) step(1);
  s = port_cycle_of(0, CH_SNP, cfg.slot_nid[owner], snp, -1, since);
  check(s >= 0, $sformatf("%s: the owner got %s", what, snp_op_name(5'(snp))));
  check_write_after_loss(tw, v, be, since, what);
  step(100);
  drain_log();
  expect_record(`MHN_FC_SNP_TIMEOUT, cfg.slot_nid[owner], s + T + 1, what);
  expect_record(`MHN_FC_OWNER_LOST, cfg.slot_nid[owner], s + T + 1, what);
  void'(records_of(`MHN_FC_OWNER_LOST, cfg.slot_nid[owner], found));
  if (found.size() != 0) check_entry_record(found[0], tw, op, tw.txnid, {what, ": OWNER_LOST"});
  expect_quarantined(owner, 1, what);
  env.agents[owner].reset();
endtask

task test_lost_owner_write_timeout();
  int T = 64;
  bring_up();
  env.keep_port_log = 1;
  apb_write(`MHN_REG_QUAR_THRESHOLD, 0);
  apb_write(`MHN_REG_SNP_TIMEOUT, T);
  env.snp_timeout = T;
  lost_owner_timeout_case(2, `MHN_OP_WRITE_UNIQUE_PTL, '1, T, "owner timeout, WriteUniquePtl with every byte enabled");
  lost_owner_timeout_case(3, `MHN_OP_WRITE_UNIQUE_FULL, '1, T, "owner timeout, WriteUniqueFull");
  drain();
  check_memory();
endtask

// The owner answers R's SnpMakeInvalid with dirty data (DIRTY_CLAIM)
task test_lost_owner_write_claim();
  mhn_txn tw;
  log_rec_t found[$];
  rx_rec_t snoop;
  laddr_t l;
  line_t v;
  line_t old;
  int since;
  int ans;
  bit got = 0;
  string what = "owner claim, WriteUniqueFull";
  bring_up();
  env.keep_port_log = 1;
  apb_write(`MHN_REG_QUAR_THRESHOLD, 0);
  l = fresh_line();
  own_dirty(2, l, old);
  drain_log();
  log_recs.delete();
  force_ans(2, l, ST_I, 1, 1);
  env.leave_checks(env.agents[2]);
  env.agents[2].faults_total++;
  since = mhn_log::cycle;
  write_after_loss(`MHN_OP_WRITE_UNIQUE_FULL, l, '1, tw, v);
  while (snoops_seen(2, `MHN_SNP_MAKE_INVALID, l, since) == 0 && mhn_log::cycle < since + 300) step(1);
  foreach (env.agents[2].rx[i])
    if (!got && env.agents[2].rx[i].ch == CH_SNP && env.agents[2].rx[i].line == l && env.agents[2].rx[i].cycle >= since) begin
      snoop = env.agents[2].rx[i];
      got = 1;
    end
  check(got && snoop.opcode == `MHN_SNP_MAKE_INVALID, $sformatf("%s: the owner got SnpMakeInvalid", what));
  check_write_after_loss(tw, v, '1, since, what);
  ans = port_cycle_of(1, CH_DAT, cfg.slot_nid[2], `MHN_DAT_SNP_RESP_DATA, -1, since);
  check(ans >= 0, $sformatf("%s: the owner answered SnpRespData", what));
  step(100);
  drain_log();
  expect_record(`MHN_FC_DIRTY_CLAIM, cfg.slot_nid[2], ans, what);
  void'(records_of(`MHN_FC_DIRTY_CLAIM, cfg.slot_nid[2], found));
  if (found.size() != 0) check_entry_record(found[0], tw, `MHN_DAT_SNP_RESP_DATA, snoop.txn, {what, ": DIRTY_CLAIM"});
  expect_record(`MHN_FC_OWNER_LOST, cfg.slot_nid[2], ans, what);
  void'(records_of(`MHN_FC_OWNER_LOST, cfg.slot_nid[2], found));
  if (found.size() != 0) check_entry_record(found[0], tw, `MHN_OP_WRITE_UNIQUE_FULL, tw.txnid, {what, ": OWNER_LOST"});
  drain();
  check_memory();
endtask

// WRITEUNIQUEFULLSTASH THAT DISCARDED AN OWNER'S COPY
// Every enable is set but byte b. The owner's dirty copy is discarded, so
// chunk b/8 is poisoned, in the line the stashee pulls and in memory for
// the plain WriteUniqueFull.
task stash_discard_case(int b, bit stash);
  mhn_txn tw;
  mhn_txn t;
  mhn_req_opts o;
  rx_rec_t cd[$];
  laddr_t l = fresh_line();
  line_t old;
  line_t w = env.rng.line();
  bemask_t be = ~(64'd1 << b);
  poison_t expect_pz = 8'd1 << (b / 8);
  poison_t pz;
  int since;
  int n = 0;
  string what = $sformatf("%s, byte %0d clear", stash ? "WriteUniqueFullStash" : "WriteUniqueFull", b);

  own_dirty(0, l, old);
  env.golden.make_unknown(l, 1);
  env.agents[1].pull_policy = 1;
  env.agents[16].hold_wdata = 1;
  o = opts();
  o.has_data = 1;
  o.data = w;
  if (stash) o.stash_slot = 1;
  since = mhn_log::cycle;
  tw = env.agents[16].issue(stash ? `MHN_OP_WRITE_UNIQUE_FULL_STASH : `MHN_OP_WRITE_UNIQUE_FULL, pa_of(l), o);
  wait_dbid(tw);
  take_held(16, tw);
  env.agents[16].hold_wdata = 0;
  tw.wbe = be;
  env.agents[16].send_wdata(tw);
  wait_done(tw);
  check(tw.done && tw.comp_err == `MHN_ERR_OK, $sformatf("%s: the write completes OK", what));
  expect_snoops(0, `MHN_SNP_MAKE_INVALID, l, since, 1, what);
  expect_state(0, l, ST_I, {what, ": owner's copy discarded"});
  if (stash) begin
    while (env.agents[1].state(l) == ST_I && n < 2000) begin
      step(1);
      n++;
    end
    check(pulled(1, l, `MHN_SNP_MAKE_INVALID_STASH, since), $sformatf("%s: the stashee pulled the line", what));
    check(comp_data_of(1, l, since, cd) == 2, $sformatf("%s: the stashee got two CompData beats", what));
    foreach (cd[i])
      check(cd[i].resp == `MHN_ST_UC_PD && cd[i].resperr == `MHN_ERR_OK,
            $sformatf("%s: CompData %s RespErr %0d (expected UC_PD OK)", what, resp_name(cd[i].resp), cd[i].resperr));
    expect_state(1, l, ST_UD, what);
    pz = env.agents[1].line(l).poison;
    check(pz == expect_pz, $sformatf("%s: the stashee's line has poison %02h (expected %02h)", what, pz, expect_pz));
    check(same_bytes(env.agents[1].line(l).data, w, be), $sformatf("%s: the stashee holds R's bytes", what));
    step(50);
    check(env.mem.writes_to(l) == 0, $sformatf("%s: the pulled line is not written to memory", what));
    req(1, `MHN_OP_WRITE_BACK_FULL, l, t);
    check(t.done, $sformatf("%s: the stashee writes the line back", what));
  end
  env.golden.make_unknown(l, 1);
  mem_settle();
  pz = env.mem.read_poison(l);
  check(pz == expect_pz, $sformatf("%s: memory poison %02h (expected %02h)", what, pz, expect_pz));
  check(same_bytes(mem_line(l), w, be), $sformatf("%s: memory holds R's bytes", what));
endtask

task test_stash_full_discard_poison();
  int bytes[4] = '{5, 30, 33, 60};
  bring_up();
  foreach (bytes[i]) begin
    stash_discard_case(bytes[i], 1);
    stash_discard_case(bytes[i], 0);
  end
  drain();
  check_memory();
endtask

// PULLED WRITEUNIQUEPTLSTASH WHOSE FILL READ FAILS
// Chunks 0, 2 and 3 are written whole, chunks 1 and 4 in part and 5 to 7
// not at all, so the pulled line has poison f2. The stashee's writeback
// keeps that poison in memory.
task stash_fill_error_case(bit [1:0] rresp, bit [1:0] beats);
  mhn_txn tw;
  mhn_txn t;
  mhn_req_opts o;
  rx_rec_t cd[$];
  laddr_t l = fresh_line();
  line_t w = env.rng.line();
  bemask_t be = byte_range_mask(0, 8) | byte_range_mask(8, 4) | byte_range_mask(16, 16) | byte_range_mask(36, 2);
  poison_t expect_pz = 8'hF2;
  bit [1:0] expect_err = (rresp == 2'b11) ? `MHN_ERR_NDERR : `MHN_ERR_DERR;
  poison_t pz;
  int since;
  int reads = 0;
  int n = 0;
  int errs0 = axi_faults_logged(`MHN_FC_AXI_RD_ERR);
  string what = $sformatf("%s on beats %b", rresp == 2'b11 ? "DECERR" : "SLVERR", beats);

  env.mem.rd_err_once[l] = rresp;
  env.mem.rd_err_beats_once[l] = beats;
  env.agents[3].pull_policy = 1;
  o = opts();
  o.stash_slot = 3;
  o.has_data = 1;
  o.data = w;
  o.be = be;
  since = mhn_log::cycle;
  req(16, `MHN_OP_WRITE_UNIQUE_PTL_STASH, l, tw, o);
  while (env.agents[3].state(l) == ST_I && n < 2000) begin
    step(1);
    n++;
  end
  step(50);
  env.golden.make_unknown(l, 1);

  check(pulled(3, l, `MHN_SNP_UNIQUE_STASH, since), $sformatf("%s: the stashee pulled the line", what));
  foreach (env.mem.rd_log[i])
    if (env.mem.rd_log[i].addr[47:6] == l && env.mem.rd_log[i].accept_cycle >= since) begin
      reads++;
      check(env.mem.rd_log[i].resp == rresp, $sformatf("%s: the fill read got RRESP %b", what, env.mem.rd_log[i].resp));
    end
  check(reads == 1, $sformatf("%s: one memory read fills the line (%0d)", what, reads));
  check(!env.mem.rd_err_once.exists(l), $sformatf("%s: the error was given", what));
  check(comp_data_of(3, l, since, cd) == 2, $sformatf("%s: the stashee got two CompData beats", what));
  foreach (cd[i])
    check(cd[i].resp == `MHN_ST_UC_PD && cd[i].resperr == expect_err,
          $sformatf("%s: CompData %s RespErr %0d (expected UC_PD %0d)", what, resp_name(cd[i].resp), cd[i].resperr,
                    expect_err));
  expect_state(3, l, ST_UD, what);
  pz = env.agents[3].line(l).poison;
  check(pz == expect_pz, $sformatf("%s: the stashee's line has poison %02h (expected %02h)", what, pz, expect_pz));
  check(same_bytes(env.agents[3].line(l).data, w, be), $sformatf("%s: the stashee holds R's bytes", what));
  check(env.mem.writes_to(l) == 0, $sformatf("%s: the pulled line is not written to memory", what));
  check(tw.done && !tw.rejected, $sformatf("%s: the write completes", what));

  // the stashee's writeback
  req(3, `MHN_OP_WRITE_BACK_FULL, l, t);
  check(t.done, $sformatf("%s: the stashee writes the line back", what));
  mem_settle();
  pz = env.mem.read_poison(l);
  check(env.mem.writes_to(l) == 1, $sformatf("%s: one memory write, the writeback", what));
  check(pz == expect_pz, $sformatf("%s: memory poison %02h after the writeback (expected %02h)", what, pz, expect_pz));
  check(same_bytes(mem_line(l), w, be), $sformatf("%s: memory holds R's bytes", what));
  step(100);
  drain_log();
  check(axi_faults_logged(`MHN_FC_AXI_RD_ERR) == errs0 + 1, $sformatf("%s: one AXI_RD_ERR logged", what));
endtask

task test_stash_fill_error_poison();
  bring_up();
  stash_fill_error_case(2'b10, 2'b01);
  stash_fill_error_case(2'b10, 2'b10);
  stash_fill_error_case(2'b10, 2'b11);
  stash_fill_error_case(2'b11, 2'b11);
  stash_fill_error_case(2'b11, 2'b10);
  drain();
  check_memory();
endtask

// LOST OWNER, THEN A WRITEUNIQUE WHOSE DATA COMES LATE
// With a short memory latency, R's data comes a set number of cycles after
// its DBIDResp, within WDATA_TIMEOUT, so across the sweep it lands before
// the read for the poisoned line is back, while the poisoned line waits for
// its post, while that write waits for its B, and after the B. The poisoned
// line reaches memory first in every case. A cancelled WriteUniquePtl
// writes nothing, so only the poisoned line is written.
task test_lost_owner_write_late();
  int delays[10] = '{0, 6, 12, 18, 24, 30, 36, 42, 50, 58};
  bring_up();
  cfg.rd_lat = 12;
  cfg.wr_lat = 12;
  foreach (delays[i]) begin
    bit [6:0] op = (i % 2 == 0) ? `MHN_OP_WRITE_UNIQUE_FULL : `MHN_OP_WRITE_UNIQUE_PTL;
    bemask_t be = (i % 2 == 0) ? '1 : byte_range_mask(8, 16) | byte_range_mask(44, 3);
    env.agents[1].wdata_delay = delays[i];
    lost_owner_quarantine_case(2 + i, op, be, $sformatf("quarantined owner, %s, data %0d cycles after DBIDResp",
                                                         (i % 2 == 0) ? "WriteUniqueFull" : "WriteUniquePtl",
                                                         delays[i]));
  end
  env.agents[1].wdata_delay = 0;

  // cancelled data: the poisoned line alone
  begin
    mhn_txn t;
    mhn_txn tw;
    mhn_req_opts o;
    mhn_axi_wr_rec w[$];
    laddr_t l = fresh_line();
    int since;
    string what = "quarantined owner, cancelled WriteUniquePtl";
    req(12, `MHN_OP_READ_UNIQUE, l, t);
    apb_write(`MHN_REG_QUAR_THRESHOLD, 1);
    env.leave_checks(env.agents[12]);
    env.agents[12].faults_total++;
    o = opts();
    o.expect_reject = 1;
    o.fault_class = `MHN_FC_BAD_OPCODE;
    req(12, 7'h0B, fresh_line(), t, o);
    step(100);
    expect_quarantined(12, 1, what);
    apb_write(`MHN_REG_QUAR_THRESHOLD, 0);
    env.agents[12].reset();
    drain_log();
    since = mhn_log::cycle;
    o = opts();
    o.has_data = 1;
    o.data = env.rng.line();
    o.cancel = 1;
    req(1, `MHN_OP_WRITE_UNIQUE_PTL, l, tw, o, 6000);
    check(tw.done && tw.comp_err == `MHN_ERR_OK, $sformatf("%s: the write completes OK", what));
    env.golden.make_unknown(l, 1);
    mem_settle();
    line_writes(l, since, w);
    check(w.size() == 1, $sformatf("%s: one AXI write of the line (%0d)", what, w.size()));
    if (w.size() >= 1)
      check(w[0].strb == '1 && w[0].user == '1, $sformatf("%s: it is the poisoned line (WSTRB %016h WUSER %02h)",
                                                         what, w[0].strb, w[0].user));
    check(line_overlaps(l, since, what) == 0, $sformatf("%s: no two AXI accesses of the line outstanding together",
                                                        what));
    check(env.mem.read_poison(l) == 8'hFF, $sformatf("%s: memory poison %02h", what, env.mem.read_poison(l)));
    req(16, `MHN_OP_READ_ONCE, l, t);
    check(t.done && t.rpoison == 8'hFF, $sformatf("%s: ReadOnce poison %02h", what, t.rpoison));
  end
  drain();
  check_memory();
endtask

// QUARANTINED OWNER, THEN A WRITENOSNP OR A PULLED STASH
// R is the I/O slot 16, the stashee slot 1 and the later reader slot 17.
// The owner takes the line in UC, or in UD after a store, and one malformed
// request under a threshold of 1 quarantines it.
task quarantine_line_owner(int owner, laddr_t l, bit dirty, string what);
  mhn_txn t;
  mhn_req_opts o;
  bit [31:0] threshold;
  req(owner, `MHN_OP_READ_UNIQUE, l, t);
  check(t.done && t.rresp == `MHN_ST_UC, $sformatf("%s: slot %0d granted UC", what, owner));
  if (dirty && st_unique(env.agents[owner].state(l))) env.agents[owner].store(l, env.rng.line(), '1);
  expect_state(owner, l, dirty ? ST_UD : ST_UC, {what, ": owner's copy"});

  apb_read(`MHN_REG_QUAR_THRESHOLD, threshold);
  apb_write(`MHN_REG_QUAR_THRESHOLD, 1);
  env.leave_checks(env.agents[owner]);
  env.agents[owner].faults_total++;
  o = opts();
  o.expect_reject = 1;
  o.fault_class = `MHN_FC_BAD_OPCODE;
  req(owner, 7'h0B, fresh_line(), t, o);
  check(t.rejected, $sformatf("%s: the reserved opcode is rejected", what));
  wait_quarantined(owner);
  apb_write(`MHN_REG_QUAR_THRESHOLD, threshold);
  env.agents[owner].reset();
  drain_log();
endtask

// AW handshake and B of the first AXI write of a line from a cycle on, -1
// while there is none
function void first_write_of(laddr_t l, int since, output int aw, output int b);
  aw = -1;
  b = -1;
  foreach (env.mem.aw_log[i])
    if (env.mem.aw_log[i].addr[47:6] == l && env.mem.aw_log[i].accept_cycle >= since) begin
      aw = env.mem.aw_log[i].accept_cycle;
      break;
    end
  foreach (env.mem.wr_log[i])
    if (env.mem.wr_log[i].addr[47:6] == l && env.mem.wr_log[i].aw_cycle >= since) begin
      b = env.mem.wr_log[i].b_cycle;
      break;
    end
endfunction

// steps until the first write of the line has its AW, or its B with
// want_b, or until last_cycle
task wait_first_write(laddr_t l, int since, bit want_b, int last_cycle, output int aw, output int b);
  first_write_of(l, since, aw, b);
  while ((want_b ? b : aw) < 0 && mhn_log::cycle < last_cycle) begin
    step(1);
    first_write_of(l, since, aw, b);
  end
endtask

// The one OWNER_LOST record of the owner names R's entry. Its lookup comes
// after R's REQ and no later than the DBIDResp.
task check_lost_record(int owner, mhn_txn tw, int req_port, int dbid_port, int lost0, int faults0, string what);
  log_rec_t found[$];
  step(100);
  drain_log();
  void'(records_of(`MHN_FC_OWNER_LOST, cfg.slot_nid[owner], found));
  check(found.size() == 1, $sformatf("%s: one OWNER_LOST record against slot %0d (%0d)", what, owner, found.size()));
  if (found.size() != 0) begin
    check_entry_record(found[0], tw, tw.op, tw.txnid, {what, ": OWNER_LOST"});
    check(found[0].repeats == 0, $sformatf("%s: OWNER_LOST REPEAT %0d", what, found[0].repeats));
    check(found[0].cyc >= spec_cycle(req_port) && found[0].cyc <= spec_cycle(dbid_port) + 64,
          $sformatf("%s: OWNER_LOST written in cycle %0d, REQ in %0d and DBIDResp in %0d", what, found[0].cyc,
                    spec_cycle(req_port), spec_cycle(dbid_port)));
  end
  expect_class_count(`MHN_FC_OWNER_LOST, lost0 + 1, what);
  expect_node_faults(owner, faults0, {what, ": OWNER_LOST does not count against the owner"});
endtask

// DBIDResp and Comp of R's write at the ports, and R's two data beats
task check_write_responses(mhn_txn tw, int since, output int req_port, output int dbid_port, output int comp_port,
                           output int data_first, output int data_last, input string what);
  nid_t rn = cfg.slot_nid[tw.slot];
  req_port = port_cycle_of(1, CH_REQ, rn, tw.op, tw.txnid, since);
  dbid_port = port_cycle_of(0, CH_RSP, rn, `MHN_RSP_DBID_RESP, tw.txnid, since);
  comp_port = port_cycle_of(0, CH_RSP, rn, `MHN_RSP_COMP, tw.txnid, since);
  data_first = port_cycle_of(1, CH_DAT, rn, `MHN_DAT_NON_COPY_BACK_WR_DATA, tw.dbid, since);
  data_last = last_port_cycle_of(1, CH_DAT, rn, `MHN_DAT_NON_COPY_BACK_WR_DATA, tw.dbid, since);
  check(tw.done && !tw.rejected, $sformatf("%s: the write completes", what));
  check(count_port(0, CH_RSP, rn, `MHN_RSP_DBID_RESP, tw.txnid, since) == 1,
        $sformatf("%s: one DBIDResp to R", what));
  check(count_port(0, CH_RSP, rn, `MHN_RSP_COMP, tw.txnid, since) == 1, $sformatf("%s: one Comp to R", what));
  check(count_port(1, CH_DAT, rn, `MHN_DAT_NON_COPY_BACK_WR_DATA, tw.dbid, since) == 2,
        $sformatf("%s: R sent two data beats", what));
  check(tw.dbid_err == `MHN_ERR_OK && tw.comp_err == `MHN_ERR_OK,
        $sformatf("%s: DBIDResp RespErr %0d, Comp RespErr %0d (expected OK)", what, tw.dbid_err, tw.comp_err));
  check(req_port >= 0 && dbid_port > req_port, $sformatf("%s: DBIDResp in cycle %0d after the REQ in %0d", what,
                                                        spec_cycle(dbid_port), spec_cycle(req_port)));
  check(comp_port > dbid_port && comp_port > data_last,
        $sformatf("%s: Comp in cycle %0d after the DBIDResp in %0d and R's last beat in %0d", what,
                  spec_cycle(comp_port), spec_cycle(dbid_port), spec_cycle(data_last)));
endtask

// WRITENOSNP BEHIND A QUARANTINED OWNER
// The lookup posts the poisoned line, and R's write follows that write's B
// with every strobe set and the chunks R did not write whole poisoned. The
// hold sets where R's data lands against the poisoned write.
typedef enum int {
  HOLD_NONE = 0,  // the data follows the agent's wdata_delay
  HOLD_AW = 1,  // AWREADY low until R's data is in
  HOLD_B = 2,  // data sent at the poisoned write's AW, whose B waits for it
  HOLD_DATA = 3  // data sent after the poisoned write's B
} nosnp_hold_e;

int nosnp_windows[3];  // cases whose data came before the AW, between AW and B, after B
string window_name[3] = '{"before the poisoned write's AW", "between its AW and B", "after its B"};

task lost_owner_nosnp_case(int owner, bit dirty, bit [6:0] op, bemask_t be, nosnp_hold_e hold, string what,
                           int wdata_delay = 0);
  mhn_txn tw;
  mhn_txn t;
  mhn_req_opts o;
  mhn_axi_wr_rec w[$];
  laddr_t l = fresh_line();
  line_t v = env.rng.line();
  poison_t expect_pz = ~full_chunks(be);
  nid_t rn = cfg.slot_nid[16];
  int since;
  int lost0;
  int faults0;
  int req_port;
  int dbid_port;
  int comp_port;
  int data_first;
  int data_last;
  int aw;
  int b;
  int window;
  int n = 0;

  quarantine_line_owner(owner, l, dirty, what);
  class_count_of(`MHN_FC_OWNER_LOST, lost0);
  node_faults_of(owner, faults0);

  o = opts();
  o.has_data = 1;
  o.data = v;
  o.be = be;
  env.agents[16].wdata_delay = wdata_delay;
  if (hold == HOLD_AW) env.mem.hold_aw = 1;
  if (hold == HOLD_B) env.mem.hold_b[l] = 1;
  if (hold == HOLD_B || hold == HOLD_DATA) env.agents[16].hold_wdata = 1;
  since = mhn_log::cycle;
  tw = env.agents[16].issue(op, pa_of(l), o);
  // the agent enables every byte of a Full write, so the enables are set
  // here, ahead of the DBIDResp
  tw.wbe = be;
  wait_dbid(tw);

  // Each hold ends at its event, or 48 cycles after the DBIDResp so that
  // R's data still beats WDATA_TIMEOUT.
  case (hold)
    HOLD_AW: begin
      while (count_port(1, CH_DAT, rn, `MHN_DAT_NON_COPY_BACK_WR_DATA, tw.dbid, since) < 2 &&
             mhn_log::cycle < tw.dbid_cycle + 48)
        step(1);
      env.mem.hold_aw = 0;
    end
    HOLD_B: begin
      wait_first_write(l, since, 0, tw.dbid_cycle + 48, aw, b);
      env.agents[16].hold_wdata = 0;
      while (count_port(1, CH_DAT, rn, `MHN_DAT_NON_COPY_BACK_WR_DATA, tw.dbid, since) < 2 && n < 100) begin
        step(1);
        n++;
      end
      env.mem.hold_b.delete(l);
    end
    HOLD_DATA: begin
      wait_first_write(l, since, 1, tw.dbid_cycle + 48, aw, b);
      env.agents[16].hold_wdata = 0;
    end
    default: ;
  endcase
  wait_done(tw, 6000);
  env.agents[16].wdata_delay = 0;
  env.golden.make_unknown(l, 1);
  mem_settle();

  // R's responses and data at the ports
  check_write_responses(tw, since, req_port, dbid_port, comp_port, data_first, data_last, what);

  // the poisoned line, then R's write after its B
  logged_line_writes(l, since, w, what);
  check(w.size() == 2, $sformatf("%s: two AXI writes of the line (%0d)", what, w.size()));
  if (w.size() >= 1)
    check(w[0].strb == '1 && w[0].user == '1,
          $sformatf("%s: the first write is the poisoned line, WSTRB %016h WUSER %02h (expected all set)", what,
                    w[0].strb, w[0].user));
  if (w.size() >= 2) begin
    check(w[0].b_cycle >= 0 && w[1].aw_cycle > w[0].b_cycle,
          $sformatf("%s: R's write has its AW in cycle %0d, after the poisoned line's B in %0d", what,
                    spec_cycle(w[1].aw_cycle), spec_cycle(w[0].b_cycle)));
    check(w[1].strb == '1, $sformatf("%s: R's write strobes every byte (WSTRB %016h)", what, w[1].strb));
    check(w[1].user == expect_pz, $sformatf("%s: R's write has WUSER %02h (expected %02h)", what, w[1].user,
                                            expect_pz));
    check(same_bytes(w[1].data, v, be), $sformatf("%s: R's write carries R's bytes", what));
  end

  // where R's data landed
  first_write_of(l, since, aw, b);
  if (aw >= 0 && data_last >= 0 && data_last < aw) window = 0;
  else if (b >= 0 && data_first > b) window = 2;
  else window = 1;
  nosnp_windows[window]++;
  mhn_log::info($sformatf("%s: R's data in cycles %0d and %0d, %s (AW %0d, B %0d)", what, spec_cycle(data_first),
                          spec_cycle(data_last), window_name[window], spec_cycle(aw), spec_cycle(b)));
  if (hold != HOLD_NONE)
    check(window == int'(hold) - 1, $sformatf("%s: R's data came %s (held for %s)", what, window_name[window],
                                              window_name[int'(hold)-1]));

  // memory and a later read
  check(same_bytes(mem_line(l), v, be), $sformatf("%s: memory holds R's bytes", what));
  check(env.mem.read_poison(l) == expect_pz, $sformatf("%s: memory poison %02h (expected %02h)", what,
                                                       env.mem.read_poison(l), expect_pz));
  req(17, `MHN_OP_READ_ONCE, l, t);
  check(t.done && t.rresp == `MHN_ST_I && t.rresperr == `MHN_ERR_OK && t.rsrc == cfg.home_nid,
        $sformatf("%s: ReadOnce gets CompData I OK from the home", what));
  check(same_bytes(t.rdata, v, be), $sformatf("%s: ReadOnce returns R's bytes", what));
  check(t.rpoison == expect_pz, $sformatf("%s: ReadOnce poison %02h (expected %02h)", what, t.rpoison, expect_pz));
  check(any_snoops(l, since) == 0, $sformatf("%s: no snoop of the line (%0d)", what, any_snoops(l, since)));
  check(line_overlaps(l, since, what) == 0, $sformatf("%s: no two AXI accesses of the line outstanding together",
                                                      what));
  check_lost_record(owner, tw, req_port, dbid_port, lost0, faults0, what);
endtask

// A cancelled WriteNoSnpPtl writes nothing of R, so the poisoned line is
// the only write of the line
task lost_owner_nosnp_cancel_case(int owner, string what);
  mhn_txn tw;
  mhn_txn t;
  mhn_req_opts o;
  mhn_axi_wr_rec w[$];
  laddr_t l = fresh_line();
  nid_t rn = cfg.slot_nid[16];
  int since;
  int lost0;
  int faults0;
  int req_port;
  int dbid_port;
  int comp_port;
  int cancel_last;

  quarantine_line_owner(owner, l, 1, what);
  class_count_of(`MHN_FC_OWNER_LOST, lost0);
  node_faults_of(owner, faults0);
  o = opts();
  o.has_data = 1;
  o.data = env.rng.line();
  o.be = byte_range_mask(0, 16);
  o.cancel = 1;
  since = mhn_log::cycle;
  tw = env.agents[16].issue(`MHN_OP_WRITE_NO_SNP_PTL, pa_of(l), o);
  wait_done(tw, 6000);
  env.golden.make_unknown(l, 1);
  mem_settle();

  req_port = port_cycle_of(1, CH_REQ, rn, tw.op, tw.txnid, since);
  dbid_port = port_cycle_of(0, CH_RSP, rn, `MHN_RSP_DBID_RESP, tw.txnid, since);
  comp_port = port_cycle_of(0, CH_RSP, rn, `MHN_RSP_COMP, tw.txnid, since);
  cancel_last = last_port_cycle_of(1, CH_DAT, rn, `MHN_DAT_WRITE_DATA_CANCEL, tw.dbid, since);
  check(tw.done && !tw.rejected && tw.dbid_err == `MHN_ERR_OK && tw.comp_err == `MHN_ERR_OK,
        $sformatf("%s: the write completes with DBIDResp and Comp OK", what));
  check(count_port(0, CH_RSP, rn, `MHN_RSP_DBID_RESP, tw.txnid, since) == 1 &&
        count_port(0, CH_RSP, rn, `MHN_RSP_COMP, tw.txnid, since) == 1,
        $sformatf("%s: one DBIDResp and one Comp to R", what));
  check(count_port(1, CH_DAT, rn, `MHN_DAT_WRITE_DATA_CANCEL, tw.dbid, since) == 2,
        $sformatf("%s: R sent two WriteDataCancel beats", what));
  check(comp_port > dbid_port && comp_port > cancel_last,
        $sformatf("%s: Comp in cycle %0d after the DBIDResp in %0d and the last cancel beat in %0d", what,
                  spec_cycle(comp_port), spec_cycle(dbid_port), spec_cycle(cancel_last)));
  line_writes(l, since, w);
  check(w.size() == 1, $sformatf("%s: one AXI write of the line (%0d)", what, w.size()));
  if (w.size() >= 1)
    check(w[0].strb == '1 && w[0].user == '1, $sformatf("%s: it is the poisoned line (WSTRB %016h WUSER %02h)",
                                                       what, w[0].strb, w[0].user));
  check(env.mem.read_poison(l) == 8'hFF, $sformatf("%s: memory poison %02h", what, env.mem.read_poison(l)));
  req(17, `MHN_OP_READ_ONCE, l, t);
  check(t.done && t.rresperr == `MHN_ERR_OK && t.rpoison == 8'hFF,
        $sformatf("%s: ReadOnce RespErr %0d poison %02h (expected OK, ff)", what, t.rresperr, t.rpoison));
  check(any_snoops(l, since) == 0, $sformatf("%s: no snoop of the line (%0d)", what, any_snoops(l, since)));
  check(line_overlaps(l, since, what) == 0, $sformatf("%s: no two AXI accesses of the line outstanding together",
                                                      what));
  check_lost_record(owner, tw, req_port, dbid_port, lost0, faults0, what);
endtask

task test_lost_owner_nosnp();
  bemask_t some_clear = ~(byte_range_mask(5, 1) | byte_range_mask(30, 4) | byte_range_mask(63, 1));
  bemask_t ptl = byte_range_mask(0, 8) | byte_range_mask(12, 2) | byte_range_mask(24, 16) | byte_range_mask(50, 3);
  bemask_t upper = byte_range_mask(32, 5) | byte_range_mask(48, 16);
  bring_up();
  env.keep_port_log = 1;
  nosnp_windows = '{0, 0, 0};
  lost_owner_nosnp_case(2, 0, `MHN_OP_WRITE_NO_SNP_FULL, '1, HOLD_NONE, "UC owner, WriteNoSnpFull");
  lost_owner_nosnp_case(3, 1, `MHN_OP_WRITE_NO_SNP_FULL, '1, HOLD_NONE, "UD owner, WriteNoSnpFull");
  lost_owner_nosnp_case(4, 1, `MHN_OP_WRITE_NO_SNP_FULL, some_clear, HOLD_NONE,
                        "UD owner, WriteNoSnpFull with four enables clear");
  lost_owner_nosnp_case(5, 0, `MHN_OP_WRITE_NO_SNP_PTL, ptl, HOLD_NONE, "UC owner, WriteNoSnpPtl");
  lost_owner_nosnp_case(6, 1, `MHN_OP_WRITE_NO_SNP_PTL, upper, HOLD_NONE,
                        "UD owner, WriteNoSnpPtl with beat 0 empty");

  // R's data held against the poisoned write, with a short memory latency
  // so that its B comes within WDATA_TIMEOUT
  cfg.rd_lat = 12;
  cfg.wr_lat = 12;
  lost_owner_nosnp_case(7, 0, `MHN_OP_WRITE_NO_SNP_PTL, ptl, HOLD_AW, "WriteNoSnpPtl, data before the AW");
  lost_owner_nosnp_case(8, 1, `MHN_OP_WRITE_NO_SNP_FULL, some_clear, HOLD_B,
                        "WriteNoSnpFull with enables clear, data between AW and B");
  lost_owner_nosnp_case(9, 0, `MHN_OP_WRITE_NO_SNP_PTL, ptl, HOLD_DATA, "WriteNoSnpPtl, data after the B");
  lost_owner_nosnp_case(10, 1, `MHN_OP_WRITE_NO_SNP_FULL, '1, HOLD_AW, "WriteNoSnpFull, data before the AW");
  lost_owner_nosnp_case(11, 0, `MHN_OP_WRITE_NO_SNP_FULL, '1, HOLD_DATA, "WriteNoSnpFull, data after the B");
  lost_owner_nosnp_case(12, 1, `MHN_OP_WRITE_NO_SNP_PTL, upper, HOLD_B,
                        "WriteNoSnpPtl with beat 0 empty, data between AW and B");
  lost_owner_nosnp_cancel_case(13, "UD owner, cancelled WriteNoSnpPtl");
  drain();
  check_memory();
endtask

// The data of R comes a set number of cycles after its DBIDResp, with a
// short memory latency, as in lost_owner_write_late. The seed moves every
// delay by up to three cycles, and 59 cycles still beat WDATA_TIMEOUT.
task test_lost_owner_nosnp_late();
  int offset = (cfg.seed - 1) % 4;
  bemask_t some_clear = ~(byte_range_mask(9, 2) | byte_range_mask(44, 1));
  bemask_t ptl = byte_range_mask(8, 16) | byte_range_mask(44, 3) | byte_range_mask(56, 8);
  bring_up();
  env.keep_port_log = 1;
  nosnp_windows = '{0, 0, 0};
  cfg.rd_lat = 12;
  cfg.wr_lat = 12;
  for (int i = 0; i < 15; i++) begin
    bit [6:0] op = (i % 3 == 2) ? `MHN_OP_WRITE_NO_SNP_PTL : `MHN_OP_WRITE_NO_SNP_FULL;
    bemask_t be = (i % 3 == 0) ? '1 : (i % 3 == 1) ? some_clear : ptl;
    lost_owner_nosnp_case(i + 1, i % 2, op, be, HOLD_NONE,
                          $sformatf("%s, data %0d cycles after DBIDResp", req_op_name(op), 4 * i + offset),
                          4 * i + offset);
  end
  mhn_log::info($sformatf("R's data %s in %0d cases, %s in %0d, %s in %0d", window_name[0], nosnp_windows[0],
                          window_name[1], nosnp_windows[1], window_name[2], nosnp_windows[2]));
  foreach (nosnp_windows[k])
    check(nosnp_windows[k] != 0, $sformatf("the sweep puts R's data %s in some case", window_name[k]));
  drain();
  check_memory();
endtask

// PULLED STASH BEHIND A QUARANTINED OWNER
// The lookup posts the poisoned line and clears the owner, and the pull
// takes that line as its memory data, so the stashee gets R's bytes with
// every chunk R did not write whole poisoned. Nothing but the poisoned line
// is written until the stashee writes the line back. With late set, R's
// data is sent after the poisoned write's B.
task lost_owner_stash_case(int owner, bit dirty, bit [6:0] op, bemask_t be, bit late, string what);
  mhn_txn tw;
  mhn_txn t;
  mhn_req_opts o;
  mhn_axi_wr_rec w[$];
  rx_rec_t cd[$];
  laddr_t l = fresh_line();
  line_t v = env.rng.line();
  poison_t expect_pz = ~full_chunks(be);
  nid_t sn = cfg.slot_nid[1];
  int snp = (op == `MHN_OP_WRITE_UNIQUE_FULL_STASH) ? `MHN_SNP_MAKE_INVALID_STASH : `MHN_SNP_UNIQUE_STASH;
  int since;
  int lost0;
  int faults0;
  int req_port;
  int dbid_port;
  int comp_port;
  int data_first;
  int data_last;
  int pull_port;
  int aw;
  int b;
  int n = 0;

  quarantine_line_owner(owner, l, dirty, what);
  class_count_of(`MHN_FC_OWNER_LOST, lost0);
  node_faults_of(owner, faults0);

  env.agents[1].pull_policy = 1;
  o = opts();
  o.stash_slot = 1;
  o.has_data = 1;
  o.data = v;
  o.be = be;
  if (late) env.agents[16].hold_wdata = 1;
  since = mhn_log::cycle;
  tw = env.agents[16].issue(op, pa_of(l), o);
  // the agent enables every byte of a Full write, so the enables are set
  // here, ahead of the DBIDResp
  tw.wbe = be;
  wait_dbid(tw);
  if (late) begin
    wait_first_write(l, since, 1, tw.dbid_cycle + 48, aw, b);
    check(b >= 0, $sformatf("%s: the poisoned write has its B before R's data is sent", what));
    env.agents[16].hold_wdata = 0;
  end
  while (env.agents[1].state(l) == ST_I && n < 2000) begin
    step(1);
    n++;
  end
  wait_done(tw, 3000);
  step(50);

  // the stash snoop and the pulled line
  expect_snoops(1, snp, l, since, 1, what);
  check(any_snoops(l, since) == 1, $sformatf("%s: the stash snoop is the only snoop of the line (%0d)", what,
                                             any_snoops(l, since)));
  check(pulled(1, l, snp, since), $sformatf("%s: the stashee pulled the line", what));
  check(comp_data_of(1, l, since, cd) == 2, $sformatf("%s: the stashee got two CompData beats", what));
  foreach (cd[i])
    check(cd[i].resp == `MHN_ST_UC_PD && cd[i].resperr == `MHN_ERR_OK && cd[i].src == cfg.home_nid,
          $sformatf("%s: CompData %s RespErr %0d from %03h (expected UC_PD OK from the home)", what,
                    resp_name(cd[i].resp), cd[i].resperr, cd[i].src));
  expect_state(1, l, ST_UD, what);
  check(same_bytes(env.agents[1].line(l).data, v, be), $sformatf("%s: the stashee holds R's bytes", what));
  check(env.agents[1].line(l).poison == expect_pz, $sformatf("%s: the stashee's line has poison %02h (expected %02h)",
                                                            what, env.agents[1].line(l).poison, expect_pz));

  // R's responses; its Comp goes with the CompData to the stashee
  check_write_responses(tw, since, req_port, dbid_port, comp_port, data_first, data_last, what);
  pull_port = port_cycle_of(0, CH_DAT, sn, `MHN_DAT_COMP_DATA, -1, since);
  check(pull_port >= 0 && comp_port >= pull_port,
        $sformatf("%s: R's Comp in cycle %0d, the first CompData beat to the stashee in %0d", what,
                  spec_cycle(comp_port), spec_cycle(pull_port)));

  // only the poisoned line reaches memory
  env.golden.make_unknown(l, 1);
  mem_settle();
  logged_line_writes(l, since, w, what);
  check(w.size() == 1, $sformatf("%s: one AXI write of the line before the writeback (%0d)", what, w.size()));
  if (w.size() >= 1)
    check(w[0].strb == '1 && w[0].user == '1,
          $sformatf("%s: it is the poisoned line, WSTRB %016h WUSER %02h (expected all set)", what, w[0].strb,
                    w[0].user));
  check(env.mem.read_poison(l) == 8'hFF, $sformatf("%s: memory poison %02h before the writeback", what,
                                                   env.mem.read_poison(l)));
  check_lost_record(owner, tw, req_port, dbid_port, lost0, faults0, what);

  // the stashee is the owner and writes its line back
  req(1, `MHN_OP_WRITE_BACK_FULL, l, t);
  check(t.done && !t.rejected, $sformatf("%s: the stashee writes the line back", what));
  mem_settle();
  line_writes(l, since, w);
  check(w.size() == 2, $sformatf("%s: the writeback is the second AXI write of the line (%0d)", what, w.size()));
  check(same_bytes(mem_line(l), v, be), $sformatf("%s: memory holds R's bytes", what));
  check(env.mem.read_poison(l) == expect_pz, $sformatf("%s: memory poison %02h after the writeback (expected %02h)",
                                                       what, env.mem.read_poison(l), expect_pz));
  req(17, `MHN_OP_READ_ONCE, l, t);
  check(t.done && t.rresperr == `MHN_ERR_OK, $sformatf("%s: ReadOnce completes OK", what));
  check(same_bytes(t.rdata, v, be), $sformatf("%s: ReadOnce returns R's bytes", what));
  check(t.rpoison == expect_pz, $sformatf("%s: ReadOnce poison %02h (expected %02h)", what, t.rpoison, expect_pz));
  check(line_overlaps(l, since, what) == 0, $sformatf("%s: no two AXI accesses of the line outstanding together",
                                                      what));
endtask

task test_lost_owner_stash_pull();
  bemask_t some_clear = ~(byte_range_mask(5, 1) | byte_range_mask(40, 8));
  bemask_t ptl = byte_range_mask(0, 8) | byte_range_mask(12, 2) | byte_range_mask(24, 16) | byte_range_mask(50, 3);
  bring_up();
  env.keep_port_log = 1;
  cfg.rd_lat = 12;
  cfg.wr_lat = 12;
  lost_owner_stash_case(2, 1, `MHN_OP_WRITE_UNIQUE_FULL_STASH, '1, 0, "UD owner, pulled WriteUniqueFullStash");
  lost_owner_stash_case(3, 0, `MHN_OP_WRITE_UNIQUE_PTL_STASH, ptl, 0, "UC owner, pulled WriteUniquePtlStash");
  lost_owner_stash_case(4, 1, `MHN_OP_WRITE_UNIQUE_FULL_STASH, some_clear, 1,
                        "UD owner, pulled WriteUniqueFullStash with enables clear, data after the B");
  lost_owner_stash_case(5, 0, `MHN_OP_WRITE_UNIQUE_PTL_STASH, ptl, 1,
                        "UC owner, pulled WriteUniquePtlStash, data after the B");
  lost_owner_stash_case(6, 1, `MHN_OP_WRITE_UNIQUE_FULL_STASH, '1, 1,
                        "UD owner, pulled WriteUniqueFullStash, data after the B");
  drain();
  check_memory();
endtask

// DISPATCH
task run_test(string name);
  case (name)
    "lost_owner_write_quarantine": test_lost_owner_write_quarantine();
    "lost_owner_write_timeout": test_lost_owner_write_timeout();
    "lost_owner_write_claim": test_lost_owner_write_claim();
    "stash_full_discard_poison": test_stash_full_discard_poison();
    "stash_fill_error_poison": test_stash_fill_error_poison();
    "lost_owner_write_late": test_lost_owner_write_late();
    "lost_owner_nosnp": test_lost_owner_nosnp();
    "lost_owner_nosnp_late": test_lost_owner_nosnp_late();
    "lost_owner_stash_pull": test_lost_owner_stash_pull();
    default: super.run_test(name);
  endcase
endtask

endclass
