// TESTS OF POISON AND WRITE ORDER WHEN AN OWNER'S DATA IS LOST
class mhn_tests_poison extends mhn_tests_sweep;
  function new(mhn_cfg c);
    super.new(c);
  endfunction

// KNOBS PER TEST
function void configure_test(string name);
  super.configure_test(name);
endfunction

// HELPERS
// AXI writes of a line whose data came in from a cycle on, in W order
function void line_writes(laddr_t l, int since, ref mhn_axi_wr_rec found[$]);
  found.delete();
  foreach (env.mem.wr_log[i])
    if (env.mem.wr_log[i].addr[47:6] == l && env.mem.wr_log[i].aw_cycle >= since)
      found.push_back(env.mem.wr_log[i]);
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
  line_writes(l, since, w);
  foreach (w[i])
    mhn_log::info($sformatf("%s: AXI write %0d of line %011h AW %0d B %0d WSTRB %016h WUSER %02h", what, i, l,
                            spec_cycle(w[i].aw_cycle), spec_cycle(w[i].b_cycle), w[i].strb, w[i].user));
  check(w.size() == 2, $sformatf("%s: two AXI writes of the line, the poisoned line and R's (%0d)", what, w.size()));
  if (w.size() >= 1)
    check(w[0].strb == '1 && w[0].user == '1,
          $sformatf("%s: the first write is the poisoned line, WSTRB %016h WUSER %02h (expected all set)", what,
                    w[0].strb, w[0].user));
  if (w.size() >= 2) begin
    check((w[1].strb & be) == be, $sformatf("%s: the second write strobes R's bytes (WSTRB %016h, R's %016h)", what,
                                            w[1].strb, be));
    check(same_bytes(w[1].data, v, be), $sformatf("%s: the second write carries R's bytes", what));
    check((w[1].user & full_chunks(be)) == 0,
          $sformatf("%s: the second write has WUSER clear on the chunks R wrote whole (WUSER %02h, chunks %02h)",
                    what, w[1].user, full_chunks(be)));
    check((w[1].user & user_need & touched_chunks(w[1].strb)) == (user_need & touched_chunks(w[1].strb)),
          $sformatf("%s: the second write has WUSER set on the chunks R wrote in part (WUSER %02h, chunks %02h)",
                    what, w[1].user, user_need));
    check(w[0].b_cycle >= 0 && w[0].b_cycle <= w[1].aw_cycle,
          $sformatf("%s: R's write starts after the B of the poisoned line (AW %0d, B %0d)", what,
                    spec_cycle(w[1].aw_cycle), spec_cycle(w[0].b_cycle)));
  end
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

// DISPATCH
task run_test(string name);
  case (name)
    "lost_owner_write_quarantine": test_lost_owner_write_quarantine();
    "lost_owner_write_timeout": test_lost_owner_write_timeout();
    "lost_owner_write_claim": test_lost_owner_write_claim();
    "stash_full_discard_poison": test_stash_full_discard_poison();
    "stash_fill_error_poison": test_stash_fill_error_poison();
    default: super.run_test(name);
  endcase
endtask

endclass
