// FEATURE AND CONTAINMENT TESTS
class mhn_tests_features extends mhn_tests_model;
  function new(mhn_cfg c);
    super.new(c);
  endfunction

// KNOBS PER TEST
function void configure_test(string name);
  super.configure_test(name);
endfunction

// HELPERS
// RSP flits the slice sent a node from a cycle on
function int rsp_to_node(nid_t node, int opcode, int txn, int since, ref rsp_t found[$]);
  found.delete();
  foreach (env.port_log[i]) begin
    port_rec_t r = env.port_log[i];
    if (r.cycle < since || r.to_home || r.ch != CH_RSP || r.tgt != node) continue;
    if (opcode >= 0 && r.opcode != opcode) continue;
    if (txn >= 0 && r.txn != txn) continue;
    found.push_back(unpack_rsp(rsp_flit_t'(r.bits)));
  end
  return found.size();
endfunction

// Faults of a class from a node, merged ones included
function int faults_logged(int cls, nid_t src);
  log_rec_t found[$];
  int n = 0;
  void'(records_of(cls, src, found));
  foreach (found[i]) n += found[i].repeats + 1;
  return n;
endfunction

function int axi_faults_logged(int cls);
  int n = 0;
  foreach (log_recs[i]) if (log_recs[i].cls == cls) n += log_recs[i].repeats + 1;
  return n;
endfunction

// B handshake of the n-th AXI write of a line, -1 while it has none
function int b_cycle_of(laddr_t l, int n);
  int k = 0;
  foreach (env.mem.wr_log[i])
    if (env.mem.wr_log[i].addr[47:6] == l) begin
      if (k == n) return env.mem.wr_log[i].b_cycle;
      k++;
    end
  return -1;
endfunction

// AXI reads of a line accepted before a cycle
function int reads_before(laddr_t l, int c);
  int n = 0;
  foreach (env.mem.rd_log[i]) if (env.mem.rd_log[i].addr[47:6] == l && env.mem.rd_log[i].accept_cycle < c) n++;
  return n;
endfunction

function int pull_txn_of(int slot, laddr_t l);
  foreach (env.agents[slot].pulls[k]) if (env.agents[slot].pulls[k].line == l) return int'(k);
  return -1;
endfunction

// Takes a write out of the agent's held data, so the test sends it
function void take_held(int slot, mhn_txn t);
  foreach (env.agents[slot].held_wdata[i])
    if (env.agents[slot].held_wdata[i] == t) begin
      env.agents[slot].held_wdata.delete(i);
      break;
    end
endfunction

// One write beat, valid at the slice input in the given cycle
task send_beat_at(int slot, mhn_txn t, int beat, int port);
  dat_t d = '{default: 0};
  wait_cycle(port - 2);
  d.opcode = `MHN_DAT_NON_COPY_BACK_WR_DATA;
  d.tgt = t.home;
  d.txn = t.dbid;
  d.dataid = beat[0];
  d.be = t.wbe[beat*32+:32];
  d.data = t.wdata[beat*256+:256];
  d.poison = t.wpoison[beat*4+:4];
  t.data_sent = 1;
  env.agents[slot].send_dat(d, 1);
endtask

task wait_dbid(mhn_txn t, int limit = 2000);
  int n = 0;
  while (!t.got_dbid && n < limit) begin
    step(1);
    n++;
  end
  check(t.got_dbid, $sformatf("%s got its DBIDResp", t.describe()));
endtask

// Posts a partial write whose B is held, so that a later line that needs
// memory bytes cannot be made whole until the test releases the B
task post_held_partial(int slot, laddr_t l, line_t v, bemask_t be);
  mhn_txn t;
  mhn_req_opts o = opts();
  int n = 0;
  env.mem.hold_b[l] = 1;
  o.has_data = 1;
  o.data = v;
  o.be = be;
  req(slot, `MHN_OP_WRITE_UNIQUE_PTL, l, t, o);
  check(t.done && t.comp_err == `MHN_ERR_OK, "partial write posted while its B is held");
  while (env.mem.writes_to(l) == 0 && n < 1000) begin
    step(1);
    n++;
  end
  check(env.mem.writes_to(l) == 1, "the partial write is on AXI");
endtask

task wait_quarantined(int slot, int limit = 400);
  bit [31:0] w;
  int n = 0;
  do begin
    apb_read(`MHN_REG_QUAR_STATUS, w);
    n += 4;
  end while (!w[slot] && n < limit);
  check(w[slot], $sformatf("slot %0d shows in QUAR_STATUS", slot));
endtask

// STASH PULL FROM A POSTED LINE
// Forwarding from posted lines, stash requests
task test_stash_pull_posted();
  mhn_txn tw;
  mhn_txn ts;
  mhn_req_opts o;
  laddr_t l;
  line_t v;
  int n = 0;
  int b;
  bring_up();
  l = fresh_line();
  v = env.rng.line();
  env.mem.hold_b[l] = 1;
  o = opts();
  o.has_data = 1;
  o.data = v;
  req(17, `MHN_OP_WRITE_UNIQUE_FULL, l, tw, o);
  check(tw.done && tw.comp_err == `MHN_ERR_OK, "WriteUniqueFull posted while its B is held");

  env.agents[1].pull_policy = 1;
  o = opts();
  o.stash_slot = 1;
  o.grp = 8'h5A;
  ts = env.agents[16].issue(`MHN_OP_STASH_ONCE_SEP_SHARED, pa_of(l), o);
  while (env.agents[1].state(l) == ST_I && n < 400) begin
    step(1);
    n++;
  end
  check(env.agents[1].state(l) != ST_I, "the stashee's pull completes while the write waits for its B");
  check(env.agents[1].line(l).data == v, "the stashee holds the newest posted line");
  check(env.mem.reads_to(l) == 0, "no AXI read of the line while its write waits for the B");

  env.mem.hold_b.delete(l);
  wait_done(ts);
  check(ts.got_comp && ts.got_stashdone, "StashOnceSepShared gets Comp and StashDone");
  mem_settle();
  b = b_cycle_of(l, 0);
  check(b >= 0 && reads_before(l, b) == 0, "no AXI read of the line before the write's B");
  check(env.agents[1].state(l) != ST_I && env.agents[1].line(l).data == v, "the stashee keeps the posted line");

  // a WriteUniquePtlStash offer made whole from the posted line
  begin
    line_t w = env.rng.line();
    bemask_t be = byte_range_mask(20, 24);
    line_t whole;
    l = fresh_line();
    v = env.rng.line();
    whole = merge_bytes(v, w, be);
    env.mem.hold_b[l] = 1;
    o = opts();
    o.has_data = 1;
    o.data = v;
    req(17, `MHN_OP_WRITE_UNIQUE_FULL, l, tw, o);
    env.agents[2].pull_policy = 1;
    o = opts();
    o.stash_slot = 2;
    o.has_data = 1;
    o.data = w;
    o.be = be;
    ts = env.agents[16].issue(`MHN_OP_WRITE_UNIQUE_PTL_STASH, pa_of(l), o);
    n = 0;
    while (env.agents[2].state(l) == ST_I && n < 400) begin
      step(1);
      n++;
    end
    check(env.agents[2].state(l) == ST_UD, "the offer's pull completes while the posted write waits for its B");
    check(env.agents[2].line(l).data == whole, "the stashee holds the offer merged over the posted line");
    check(env.mem.reads_to(l) == 0, "no AXI read of the line while its write waits for the B");
    env.mem.hold_b.delete(l);
    wait_done(ts);
    check(ts.done && ts.comp_err == `MHN_ERR_OK, "WriteUniquePtlStash completes OK");
    mem_settle();
    b = b_cycle_of(l, 0);
    check(b >= 0 && reads_before(l, b) == 0, "no AXI read of the line before the write's B");
    check(env.mem.writes_to(l) == 1, "the pulled offer is not written to memory");
  end
  drain();
  check_memory();
endtask

// ATOMIC ON A POSTED LINE
// Atomics, forwarding from posted lines
task test_atomic_posted();
  mhn_txn tw;
  mhn_txn t;
  mhn_req_opts o;
  laddr_t l;
  line_t v;
  line_t pay;
  bemask_t be;
  bit [6:0] op = `MHN_OP_ATOMIC_LOAD + `MHN_AOP_ADD;
  int n = 0;
  bring_up();
  l = fresh_line();
  v = env.rng.line();
  env.mem.hold_b[l] = 1;
  o = opts();
  o.has_data = 1;
  o.data = v;
  req(17, `MHN_OP_WRITE_UNIQUE_FULL, l, tw, o);
  check(tw.done && tw.comp_err == `MHN_ERR_OK, "WriteUniqueFull posted while its B is held");

  o = opts();
  o.atomic_bytes = 8;
  o.operand = 128'h0123_4567_89AB_CDEF;
  t = env.agents[16].issue(op, pa_of(l) + 48'd8, o);
  while (!t.done && n < 400) begin
    step(1);
    n++;
  end
  check(t.done, "the atomic completes while the write waits for its B");
  check(env.mem.reads_to(l) == 0, "no AXI read of the line while its write waits for the B");
  env.mem.hold_b.delete(l);
  wait_done(t);
  check(t.got_dbid && t.rresp == `MHN_ST_I && t.rresperr == `MHN_ERR_OK, "AtomicLoad CompData I OK");
  expect_data(t, v, "AtomicLoad returns the posted line as the old line");
  mem_settle();
  atomic_fill(op, 8, 8, o.operand, 0, pay, be);
  check(mem_line(l) == atomic_result(op, 8, 8, v, pay), "memory holds the operation applied to the posted line");
  check(env.mem.reads_to(l) == 0, "the line was never read from memory");
  drain();
  check_memory();
endtask

// ATOMICCOMPARE WITHOUT A MATCH
// Atomics
task test_atomic_compare_miss();
  mhn_txn t;
  mhn_req_opts o;
  laddr_t l;
  line_t cur;
  line_t pay;
  bemask_t be;
  bring_up();
  l = fresh_line();
  cur = mem_line(l);
  o = opts();
  o.atomic_bytes = 16;
  o.operand = ~(128'(cur >> 128));
  o.swap = 128'h5A5A_5A5A_5A5A_5A5A;
  t = env.agents[16].issue(`MHN_OP_ATOMIC_COMPARE, pa_of(l) + 48'd16, o);
  wait_done(t);
  check(t.done && !t.rejected && t.got_dbid, "AtomicCompare completes");
  check(t.rresp == `MHN_ST_I && t.rresperr == `MHN_ERR_OK, "AtomicCompare CompData I OK");
  expect_data(t, cur, "AtomicCompare returns the old line");
  mem_settle();
  check(env.mem.writes_to(l) == 0, $sformatf("no AXI write of the line after a compare that does not match (%0d)",
                                             env.mem.writes_to(l)));
  check(mem_line(l) == cur, "memory unchanged");

  // a match on the same line writes it once
  o = opts();
  o.atomic_bytes = 16;
  o.operand = 128'(cur >> 128);
  o.swap = 128'h5A5A_5A5A_5A5A_5A5A;
  t = env.agents[16].issue(`MHN_OP_ATOMIC_COMPARE, pa_of(l) + 48'd16, o);
  wait_done(t);
  expect_data(t, cur, "matching AtomicCompare returns the old line");
  mem_settle();
  atomic_fill(`MHN_OP_ATOMIC_COMPARE, 16, 16, o.operand, o.swap, pay, be);
  check(env.mem.writes_to(l) == 1, "a matching AtomicCompare writes the line once");
  check(mem_line(l) == atomic_result(`MHN_OP_ATOMIC_COMPARE, 16, 16, cur, pay), "the swap value is in memory");
  drain();
  check_memory();
endtask

// WRITEUNIQUEPTL TIMED OUT AFTER ONE BEAT
// Timeouts, write data rules
task test_wu_ptl_timeout_beat();
  mhn_txn tw;
  mhn_req_opts o;
  laddr_t l;
  line_t v;
  line_t w;
  line_t m;
  bemask_t be = byte_range_mask(4, 8) | byte_range_mask(36, 8);
  int W = 16;
  int s;
  bring_up();
  env.keep_port_log = 1;
  apb_write(`MHN_REG_WDATA_TIMEOUT, W);
  l = fresh_line();
  own_dirty(1, l, v);
  w = ~v;
  env.agents[16].hold_wdata = 1;
  o = opts();
  o.has_data = 1;
  o.data = w;
  o.be = be;
  tw = env.agents[16].issue(`MHN_OP_WRITE_UNIQUE_PTL, pa_of(l), o);
  wait_dbid(tw);
  take_held(16, tw);
  env.agents[16].hold_wdata = 0;
  env.leave_checks(env.agents[16]);
  env.agents[16].faults_total++;
  s = port_cycle_of(0, CH_RSP, cfg.slot_nid[16], `MHN_RSP_DBID_RESP, tw.txnid, tw.sent_cycle);
  send_beat_at(16, tw, 0, mhn_log::cycle + 2);
  wait_done(tw);
  check(tw.done && tw.comp_err == `MHN_ERR_NDERR, $sformatf("Comp NDERR after the write data timeout (RespErr %0d)",
                                                            tw.comp_err));
  expect_state(1, l, ST_I, "the owner was snooped");
  mem_settle();
  m = mem_line(l);
  check((m & {{32{8'h00}}, {32{8'hFF}}}) == (v & {{32{8'h00}}, {32{8'hFF}}}),
        "memory holds no byte of the requester's first beat");
  check(m == v, "memory holds the owner's line");
  check(env.mem.read_poison(l) == 0, $sformatf("no chunk poisoned (%02h)", env.mem.read_poison(l)));
  step(100);
  drain_log();
  expect_record(`MHN_FC_WDATA_TIMEOUT, cfg.slot_nid[16], s + W + 1, "one beat of two");
  expect_quarantined(16, 1, "requester after its write data timeout");
  drain();
  check_memory();
endtask

// WRITEUNIQUEFULL AFTER A DISCARD
// Writes, poison
task test_wuf_discard_poison();
  mhn_txn tw;
  mhn_req_opts o;
  laddr_t l;
  line_t v;
  line_t w;
  line_t m;
  poison_t pz;
  bemask_t be = ~(byte_range_mask(8, 4) | byte_range_mask(40, 8));
  bit ok = 1;
  bring_up();

  // enables clear in chunk 1 (four bytes) and chunk 5 (all)
  l = fresh_line();
  own_dirty(1, l, v);
  w = env.rng.line();
  env.agents[16].hold_wdata = 1;
  o = opts();
  o.has_data = 1;
  o.data = w;
  tw = env.agents[16].issue(`MHN_OP_WRITE_UNIQUE_FULL, pa_of(l), o);
  wait_dbid(tw);
  take_held(16, tw);
  env.agents[16].hold_wdata = 0;
  tw.wbe = be;
  env.agents[16].send_wdata(tw);
  wait_done(tw);
  check(tw.done && tw.comp_err == `MHN_ERR_OK, "WriteUniqueFull with clear enables completes OK");
  expect_state(1, l, ST_I, "the owner was snooped");
  env.golden.make_unknown(l, 1);
  mem_settle();
  pz = env.mem.read_poison(l);
  m = mem_line(l);
  check(pz == 8'b0010_0010, $sformatf("the chunks not fully written are poisoned (%02h, expected 22)", pz));
  for (int c = 0; c < 8; c++) if (c != 1 && c != 5 && m[c*64+:64] != w[c*64+:64]) ok = 0;
  check(ok, "the fully written chunks hold the requester's data");

  // a write data timeout after one beat: the requester wrote nothing
  l = fresh_line();
  own_dirty(2, l, v);
  apb_write(`MHN_REG_WDATA_TIMEOUT, 16);
  env.agents[17].hold_wdata = 1;
  o = opts();
  o.has_data = 1;
  o.data = env.rng.line();
  tw = env.agents[17].issue(`MHN_OP_WRITE_UNIQUE_FULL, pa_of(l), o);
  wait_dbid(tw);
  take_held(17, tw);
  env.agents[17].hold_wdata = 0;
  env.leave_checks(env.agents[17]);
  env.agents[17].faults_total++;
  send_beat_at(17, tw, 0, mhn_log::cycle + 2);
  wait_done(tw);
  check(tw.done && tw.comp_err == `MHN_ERR_NDERR, "Comp NDERR after the write data timeout");
  expect_state(2, l, ST_I, "the owner was snooped");
  env.golden.make_unknown(l, 1);
  mem_settle();
  pz = env.mem.read_poison(l);
  check(pz == 8'hFF, $sformatf("every chunk is poisoned after the timeout (%02h)", pz));
  drain();
  check_memory();
endtask

// STASHEE QUARANTINED BEFORE ITS PULL LOOKUP
// Stash requests, quarantine
task test_stash_pull_quarantined();
  mhn_txn tw;
  mhn_txn t;
  mhn_req_opts o;
  rsp_t r;
  rsp_t found[$];
  laddr_t l;
  line_t old;
  line_t w1 = env.rng.line();
  line_t w2 = env.rng.line();
  bemask_t be1 = byte_range_mask(0, 8);
  bemask_t be2 = byte_range_mask(32, 16);
  line_t expect_line;
  int pull = -1;
  int n = 0;
  int since;
  bring_up();
  env.keep_port_log = 1;
  apb_write(`MHN_REG_QUAR_THRESHOLD, 1);
  l = fresh_line();
  old = mem_line(l);
  expect_line = merge_bytes(merge_bytes(old, w1, be1), w2, be2);
  post_held_partial(17, l, w1, be1);

  env.agents[1].pull_policy = 1;
  o = opts();
  o.stash_slot = 1;
  o.has_data = 1;
  o.data = w2;
  o.be = be2;
  tw = env.agents[16].issue(`MHN_OP_WRITE_UNIQUE_PTL_STASH, pa_of(l), o);
  while ((pull < 0 || !tw.data_sent) && n < 2000) begin
    step(1);
    n++;
    pull = pull_txn_of(1, l);
  end
  check(pull >= 0, "the stashee asked for the line");
  step(20);

  // one stray CompAck quarantines the stashee
  env.leave_checks(env.agents[1]);
  env.agents[1].faults_total++;
  r = '{default: 0};
  r.opcode = `MHN_RSP_COMP_ACK;
  r.txn = 12'hF30;
  env.agents[1].send_rsp_home(r);
  wait_quarantined(1);
  since = mhn_log::cycle;
  env.mem.hold_b.delete(l);
  wait_done(tw, 3000);
  step(200);

  check(rsp_to_node(cfg.slot_nid[1], `MHN_RSP_COMP, pull, since, found) == 1,
        $sformatf("one Comp to the stashee for its pull (%0d)", found.size()));
  if (found.size() != 0) check(found[0].resperr == `MHN_ERR_NDERR, "the stashee's Comp carries NDERR");
  check(count_port(0, CH_DAT, cfg.slot_nid[1], -1, -1, since) == 0, "no CompData to the quarantined stashee");
  check(count_port(0, CH_SNP, cfg.slot_nid[1], -1, -1, since) == 0, "no snoop to the quarantined stashee");
  check(tw.done && tw.comp_err == `MHN_ERR_OK, "the requester's write completes OK");
  mem_settle();
  check(mem_line(l) == expect_line, "the offered line is posted as for a declined offer");
  req(0, `MHN_OP_READ_SHARED, l, t);
  expect_grant(t, `MHN_ST_UC, -1, "read after the refused pull");
  expect_data(t, expect_line, "read after the refused pull");
  env.agents[1].reset();
  drain();
  check_memory();
endtask

// STASH WAY FOR AN ABSENT LINE
// Stash requests, back-invalidation
task test_stash_way_absent();
  mhn_txn tw;
  mhn_txn t;
  mhn_req_opts o;
  laddr_t l;
  laddr_t fill[$];
  line_t old;
  line_t w1 = env.rng.line();
  line_t w2 = env.rng.line();
  bemask_t be1 = byte_range_mask(0, 8);
  bemask_t be2 = byte_range_mask(32, 16);
  int holder[3] = '{0, 2, 3};
  int set = env.rng.range(0, 4095);
  int n = 0;
  int since;
  int released;
  int during = 0;
  int after = 0;
  int held = 0;
  bring_up();
  env.add_lines(13, 0, set);
  l = env.coh_lines[env.coh_lines.size()-13];
  for (int i = 0; i < 12; i++) fill.push_back(env.coh_lines[env.coh_lines.size()-12+i]);
  old = mem_line(l);
  post_held_partial(17, l, w1, be1);

  // the offer takes its way at the first lookup and cannot be made whole yet
  env.agents[1].pull_policy = 1;
  o = opts();
  o.stash_slot = 1;
  o.has_data = 1;
  o.data = w2;
  o.be = be2;
  tw = env.agents[16].issue(`MHN_OP_WRITE_UNIQUE_PTL_STASH, pa_of(l), o);
  while ((pull_txn_of(1, l) < 0 || !tw.data_sent) && n < 2000) begin
    step(1);
    n++;
  end
  check(pull_txn_of(1, l) >= 0, "the stashee asked for the line");
  step(20);

  // twelve more lines of the set
  since = mhn_log::cycle;
  for (int i = 0; i < 12; i++) req(holder[i%3], `MHN_OP_READ_SHARED, fill[i], t);
  step(100);
  foreach (fill[i]) foreach (holder[k]) during += snoops_seen(holder[k], `MHN_SNP_CLEAN_INVALID, fill[i], since);
  check(during == 1, $sformatf("one back-invalidation while the stash holds its way (%0d)", during));

  // the pull's second lookup uses the held way
  released = mhn_log::cycle;
  env.mem.hold_b.delete(l);
  n = 0;
  while (env.agents[1].state(l) == ST_I && n < 3000) begin
    step(1);
    n++;
  end
  wait_done(tw, 3000);
  step(100);
  foreach (fill[i]) foreach (holder[k]) after += snoops_seen(holder[k], `MHN_SNP_CLEAN_INVALID, fill[i], released);
  check(after == 0, $sformatf("no back-invalidation at the pull's second lookup (%0d)", after));
  foreach (fill[i]) if (env.agents[holder[i%3]].state(fill[i]) != ST_I) held++;
  check(held == 11, $sformatf("eleven lines of the set keep their holders (%0d)", held));
  expect_state(1, l, ST_UD, "stashee after the pull");
  check(env.agents[1].line(l).data == merge_bytes(merge_bytes(old, w1, be1), w2, be2),
        "the stashee holds the merged line");
  check(env.mem.writes_to(l) == 1, "the pulled offer is not written to memory");
  drain();
  check_memory();
endtask

// Stash requests, back-invalidation
// A StashOnce to an absent line. The set fills while the stashee takes its
// time to answer, and the pull's implicit read then uses the held way.
task test_stash_way_absent_once();
  mhn_txn ts;
  mhn_txn fills[$];
  mhn_req_opts o;
  laddr_t l;
  laddr_t fill[$];
  int holder[3] = '{0, 2, 3};
  int set = env.rng.range(0, 4095);
  int n = 0;
  int snp = -1;
  int ans;
  int during = 0;
  int after = 0;
  int held = 0;
  bring_up();
  env.keep_port_log = 1;
  env.add_lines(13, 0, set);
  l = env.coh_lines[env.coh_lines.size()-13];
  for (int i = 0; i < 12; i++) fill.push_back(env.coh_lines[env.coh_lines.size()-12+i]);
  env.agents[1].pull_policy = 1;
  env.agents[1].my_snoop_delay = 85;
  cfg.rd_lat = 8;
  o = opts();
  o.stash_slot = 1;
  ts = env.agents[16].issue(`MHN_OP_STASH_ONCE_SHARED, pa_of(l), o);
  while (snp < 0 && n < 1000) begin
    step(1);
    n++;
    snp = port_cycle_of(0, CH_SNP, cfg.slot_nid[1], `MHN_SNP_STASH_SHARED, -1, ts.sent_cycle);
  end
  check(snp >= 0, "SnpStashShared sent");

  // twelve more lines of the set while the stashee waits
  // The last three go out only once the first three are done and their
  // CompAcks are in, so at most nine fills pin ways beside the held way and
  // none meets the pinned-way limit. Waiting for all nine would leave too
  // little of the stashee's answer time.
  for (int i = 0; i < 9; i++) fills.push_back(env.agents[holder[i%3]].issue(`MHN_OP_READ_SHARED, pa_of(fill[i])));
  for (int i = 0; i < 3; i++) wait_done(fills[i]);
  step(8);
  for (int i = 9; i < 12; i++) fills.push_back(env.agents[holder[i%3]].issue(`MHN_OP_READ_SHARED, pa_of(fill[i])));
  foreach (fills[i]) wait_done(fills[i]);
  wait_done(ts);
  cfg.rd_lat = 40;
  n = 0;
  while (env.agents[1].state(l) == ST_I && n < 1000) begin
    step(1);
    n++;
  end
  step(100);
  ans = port_cycle_of(1, CH_RSP, cfg.slot_nid[1], `MHN_RSP_SNP_RESP, -1, snp);
  foreach (fills[i]) begin
    check(fills[i].done && fills[i].sent_cycle + 30 < ans, "every fill was accepted well before the stashee answered");
    check(fills[i].retries == 0, "no fill was retried");
  end
  foreach (fill[i])
    foreach (holder[k]) begin
      during += snoops_seen(holder[k], `MHN_SNP_CLEAN_INVALID, fill[i], snp);
      after += snoops_seen(holder[k], `MHN_SNP_CLEAN_INVALID, fill[i], ans);
    end
  during -= after;
  check(during == 1, $sformatf("one back-invalidation while the stash holds its way (%0d)", during));
  check(after == 0, $sformatf("no back-invalidation at the pull's second lookup (%0d)", after));
  foreach (fill[i]) if (env.agents[holder[i%3]].state(fill[i]) != ST_I) held++;
  check(held == 11, $sformatf("eleven lines of the set keep their holders (%0d)", held));
  check(env.agents[1].state(l) == ST_SC || env.agents[1].state(l) == ST_UC, "the stashee holds the pulled line");
  drain();
  check_memory();
endtask

// PERSIST AFTER A WRITE ERROR
// Dataless requests, poison
task persist_after_error(bit [6:0] op, string what);
  mhn_txn tw;
  mhn_txn tp;
  mhn_req_opts o;
  laddr_t l = fresh_line();
  int e0 = env.mem.wr_err_cycles.size();
  o = opts();
  o.has_data = 1;
  o.data = env.rng.line();
  env.mem.wr_err_once[l] = 2'b10;
  env.mem.hold_b[l] = 1;
  req(17, `MHN_OP_WRITE_UNIQUE_FULL, l, tw, o);
  check(tw.done && tw.comp_err == `MHN_ERR_OK, {what, ": write posted while its B is held"});
  o = opts();
  o.grp = 8'h3C;
  tp = env.agents[16].issue(op, pa_of(l), o);
  step(60);
  check(op == `MHN_OP_CLEAN_SHARED_PERSIST ? !tp.got_comp : !tp.got_persist, {what, ": waits for the B"});
  env.mem.hold_b.delete(l);
  wait_done(tp);
  env.golden.make_unknown(l, 1);
  if (op == `MHN_OP_CLEAN_SHARED_PERSIST)
    check(tp.done && tp.comp_err == `MHN_ERR_DERR, $sformatf("%s: Comp RespErr DERR (%0d)", what, tp.comp_err));
  else
    check(tp.done && tp.persist_err == `MHN_ERR_DERR, $sformatf("%s: Persist RespErr DERR (%0d)", what,
                                                                  tp.persist_err));
  mem_settle();
  check(env.mem.writes_to(l) == 2, $sformatf("%s: the write and one poisoned rewrite (%0d writes)", what,
                                             env.mem.writes_to(l)));
  check(env.mem.wr_err_cycles.size() - e0 == 1, $sformatf("%s: one error response (%0d)", what,
                                                          env.mem.wr_err_cycles.size() - e0));
  check(env.mem.read_poison(l) == 8'hFF, {what, ": memory line poisoned"});
endtask

task test_persist_wr_err();
  bring_up();
  persist_after_error(`MHN_OP_CLEAN_SHARED_PERSIST, "CleanSharedPersist");
  persist_after_error(`MHN_OP_CLEAN_SHARED_PERSIST_SEP, "CleanSharedPersistSep");
  step(100);
  drain_log();
  check(axi_faults_logged(`MHN_FC_AXI_WR_ERR) == 2, $sformatf("two AXI_WR_ERR faults logged (%0d)",
                                                              axi_faults_logged(`MHN_FC_AXI_WR_ERR)));
  check(axi_faults_logged(`MHN_FC_AXI_WR_LOST) == 0, "no AXI_WR_LOST");
  drain();
endtask

// READS AROUND A WRITE ERROR'S B
// Forwarding from posted lines, poison. The read's REQ is swept over the
// cycles around the error B; k is its port cycle minus the B cycle.
task test_read_err_b_sweep();
  int same = 0;
  int early_written = 0;
  int early_poisoned = 0;
  int late = 0;
  bring_up();
  for (int d = -12; d <= 12; d++) begin
    mhn_txn tw;
    mhn_txn tr;
    mhn_txn tr2;
    mhn_req_opts o = opts();
    laddr_t l = fresh_line();
    line_t v = env.rng.line();
    int b = -1;
    int k;
    int n = 0;
    o.has_data = 1;
    o.data = v;
    env.mem.wr_err_once[l] = 2'b10;
    env.mem.hold_b[l] = 1;
    req(16, `MHN_OP_WRITE_UNIQUE_FULL, l, tw, o);
    while (env.mem.writes_to(l) == 0 && n < 1000) begin
      step(1);
      n++;
    end
    step(cfg.wr_lat + cfg.lat_jitter + 4);
    if (d <= 0) begin
      tr = env.agents[17].issue(`MHN_OP_READ_ONCE, pa_of(l));
      tr.no_data_check = 1;
      step(-d);
      env.mem.hold_b.delete(l);
    end else begin
      env.mem.hold_b.delete(l);
      step(d);
      tr = env.agents[17].issue(`MHN_OP_READ_ONCE, pa_of(l));
      tr.no_data_check = 1;
    end

    // hold the poisoned rewrite's B and read during it
    n = 0;
    while (b < 0 && n < 1000) begin
      step(1);
      n++;
      b = b_cycle_of(l, 0);
    end
    env.mem.hold_b[l] = 1;
    n = 0;
    while (env.mem.writes_to(l) < 2 && n < 1000) begin
      step(1);
      n++;
    end
    check(env.mem.writes_to(l) == 2, "the poisoned rewrite is on AXI");
    tr2 = env.agents[17].issue(`MHN_OP_READ_ONCE, pa_of(l));
    tr2.no_data_check = 1;
    step(100);
    env.mem.hold_b.delete(l);
    wait_done(tr);
    wait_done(tr2);
    env.golden.make_unknown(l, 1);

    k = tr.sent_cycle - b;
    $display("read_err_b_sweep step %0d: read at B%s%0d, poison %02h", d, k < 0 ? "" : "+", k, tr.rpoison);
    check(tr.done && tr.rresperr == `MHN_ERR_OK, $sformatf("read at B%0d completes OK", k));
    if (k >= 0) begin
      if (k == 0) same++;
      late++;
      check(tr.rpoison == 8'hFF, $sformatf("read at B%0d gets every chunk poisoned (%02h)", k, tr.rpoison));
    end else if (tr.rpoison == 8'hFF) early_poisoned++;
    else begin
      early_written++;
      check(tr.rpoison == 0 && tr.rdata == v,
            $sformatf("read at B%0d gets the written line or every chunk poisoned (%02h)", k, tr.rpoison));
    end
    check(tr2.done && tr2.rpoison == 8'hFF && tr2.rresperr == `MHN_ERR_OK,
          $sformatf("read during the poisoned rewrite gets every chunk poisoned (%02h)", tr2.rpoison));
    mem_settle();
    drain_log();
  end
  $display("read_err_b_sweep reads before the B: %0d written, %0d poisoned; at or after the B: %0d (%0d in its cycle)",
           early_written, early_poisoned, late, same);
  check(same >= 1, "a read arrived in the cycle of the error B");
  check(early_written + early_poisoned >= 1, "a read arrived before the error B");
  drain();
  check_memory();
endtask

// QUARANTINE INTERRUPT WATCH
// Notes the first cycle the interrupt pin shows a quarantine, to report
// whether a late flit reached its port before the quarantine showed.
int quar_irq_cycle;

task watch_quarantine_irq();
  apb_write(`MHN_REG_IRQ_ENABLE, 32'(1) << `MHN_IRQ_QUARANTINE);
  quar_irq_cycle = -1;
  fork
    begin
      int n = 0;
      while (quar_irq_cycle < 0 && n < 20000) begin
        step(1);
        n++;
        if (env.p.irq) quar_irq_cycle = mhn_log::cycle;
      end
    end
  join_none
endtask

function void report_late_flit(string what, int port);
  $display("%s: late flit valid in cycle %0d, quarantine interrupt first high in cycle %0d", what, port,
           quar_irq_cycle);
endfunction

// LATE FLITS OF A TIMED-OUT NODE
// Timeouts, quarantine, logging. Each flit reaches its port one cycle after
// its node's wait expired.
task test_quar_late_ack();
  mhn_txn t;
  laddr_t l;
  int last;
  int A = 16;
  bring_up();
  env.keep_port_log = 1;
  apb_write(`MHN_REG_COMPACK_TIMEOUT, A);
  watch_quarantine_irq();
  l = fresh_line();
  env.agents[1].hold_compack = 1;
  t = env.agents[1].issue(`MHN_OP_READ_SHARED, pa_of(l));
  while (t.beats != 2'b11) step(1);
  last = last_port_cycle_of(0, CH_DAT, cfg.slot_nid[1], `MHN_DAT_COMP_DATA, t.txnid, t.sent_cycle);
  env.leave_checks(env.agents[1]);
  env.agents[1].faults_total++;
  send_ack_at(1, t, last + A + 1);
  env.agents[1].hold_compack = 0;
  step(10);
  check(port_cycle_of(1, CH_RSP, cfg.slot_nid[1], `MHN_RSP_COMP_ACK, -1, last) == last + A + 1,
        "CompAck valid one cycle after its wait expired");
  step(100);
  report_late_flit("quar_late_ack", last + A + 1);
  drain_log();
  expect_record(`MHN_FC_COMPACK_TIMEOUT, cfg.slot_nid[1], last + A + 1, "late CompAck");
  expect_record(`MHN_FC_QUARANTINED, cfg.slot_nid[1], last + A + 1, "late CompAck");
  expect_no_record(`MHN_FC_UNEXP_RSP, cfg.slot_nid[1], "late CompAck");
  expect_no_record(`MHN_FC_DUP_COMPACK, cfg.slot_nid[1], "late CompAck");
  expect_quarantined(1, 1, "late CompAck");
  drain();
endtask

task test_quar_late_snpresp();
  mhn_txn t;
  laddr_t l;
  int s;
  int ans;
  int T = 32;
  bring_up();
  env.keep_port_log = 1;
  apb_write(`MHN_REG_SNP_TIMEOUT, T);
  env.snp_timeout = T;
  watch_quarantine_irq();
  l = fresh_line();
  make_state(2, l, ST_SC);
  force_ans(2, l, ST_I, 0, 0);
  env.agents[2].my_snoop_delay = T - 2;
  env.leave_checks(env.agents[2]);
  env.agents[2].faults_total++;
  req(0, `MHN_OP_READ_UNIQUE, l, t);
  s = port_cycle_of(0, CH_SNP, cfg.slot_nid[2], -1, -1, t.sent_cycle);
  ans = port_cycle_of(1, CH_RSP, cfg.slot_nid[2], `MHN_RSP_SNP_RESP, -1, s);
  check(s >= 0 && ans - s == T + 1, $sformatf("SnpResp valid %0d cycles after the snoop (stimulus %0d)", ans - s,
                                              T + 1));
  check(t.done && !t.rejected, "ReadUnique done after the timeout");
  step(100);
  report_late_flit("quar_late_snpresp", ans);
  drain_log();
  expect_record(`MHN_FC_SNP_TIMEOUT, cfg.slot_nid[2], s + T + 1, "late SnpResp");
  expect_record(`MHN_FC_QUARANTINED, cfg.slot_nid[2], ans, "late SnpResp");
  expect_no_record(`MHN_FC_UNEXP_RSP, cfg.slot_nid[2], "late SnpResp");
  expect_no_record(`MHN_FC_DUP_SNPRESP, cfg.slot_nid[2], "late SnpResp");
  expect_quarantined(2, 1, "late SnpResp");
  drain();
endtask

task test_quar_late_wdata();
  mhn_txn tw;
  mhn_req_opts o;
  laddr_t l;
  line_t old;
  int s;
  int W = 16;
  bring_up();
  env.keep_port_log = 1;
  apb_write(`MHN_REG_WDATA_TIMEOUT, W);
  watch_quarantine_irq();
  l = fresh_line();
  old = mem_line(l);
  env.agents[16].hold_wdata = 1;
  o = opts();
  o.has_data = 1;
  o.data = ~old;
  tw = env.agents[16].issue(`MHN_OP_WRITE_UNIQUE_FULL, pa_of(l), o);
  wait_dbid(tw);
  take_held(16, tw);
  env.agents[16].hold_wdata = 0;
  env.leave_checks(env.agents[16]);
  env.agents[16].faults_total++;
  s = port_cycle_of(0, CH_RSP, cfg.slot_nid[16], `MHN_RSP_DBID_RESP, tw.txnid, tw.sent_cycle);
  send_beat_at(16, tw, 0, s + W + 1);
  send_beat_at(16, tw, 1, s + W + 2);
  wait_done(tw);
  check(port_cycle_of(1, CH_DAT, cfg.slot_nid[16], `MHN_DAT_NON_COPY_BACK_WR_DATA, -1, s) == s + W + 1,
        "first beat valid one cycle after its wait expired");
  check(tw.done && tw.comp_err == `MHN_ERR_NDERR, "Comp NDERR after the write data timeout");
  mem_settle();
  check(mem_line(l) == old && env.mem.writes_to(l) == 0, "nothing written from the late beats");
  step(100);
  report_late_flit("quar_late_wdata", s + W + 1);
  drain_log();
  expect_record(`MHN_FC_WDATA_TIMEOUT, cfg.slot_nid[16], s + W + 1, "late write data");
  check(faults_logged(`MHN_FC_QUARANTINED, cfg.slot_nid[16]) == 2,
        $sformatf("both late beats logged QUARANTINED (%0d)", faults_logged(`MHN_FC_QUARANTINED, cfg.slot_nid[16])));
  expect_no_record(`MHN_FC_UNEXP_DAT, cfg.slot_nid[16], "late write data");
  expect_quarantined(16, 1, "late write data");
  drain();
  check_memory();
endtask

// STASH BEHIND A BACK-INVALIDATION
// Stash requests, back-invalidation
// The stashee holds twelve lines of one set UC. A ReadShared of a thirteenth
// line takes the oldest as its victim, and a WriteUniquePtlStash of that
// line comes one cycle after the read. The back-invalidation enters the
// chain ahead of the stash, which then finds the line absent, so the
// stashee is a usable target and gets the offer. The stash's DBIDResp is
// held back until after its SnpUniqueStash.
task test_stash_behind_backinv();
  mhn_txn t;
  mhn_txn tx;
  mhn_txn tw;
  mhn_txn evicts[$];
  mhn_req_opts o;
  laddr_t lines[$];
  laddr_t v;
  line_t old;
  line_t w = env.rng.line();
  bemask_t be = byte_range_mask(8, 16);
  int req_at;
  int bi_at;
  int offer_at;
  int dbid_at;
  bring_up();
  env.keep_port_log = 1;
  set_lines_of(12'h1C5, 13, lines);
  for (int i = 0; i < 12; i++) begin
    req(1, `MHN_OP_READ_UNIQUE, lines[i], t);
    check(t.done && t.rresp == `MHN_ST_UC, $sformatf("stashee holds line %0d UC", i));
  end
  v = lines[0];
  old = env.agents[1].line(v).data;
  step(20);

  // Evicts use up the slice's RSP credits, so the stash's DBIDResp leaves
  // only after its SnpUniqueStash
  env.cfg.bp_pct[CH_RSP] = 100;
  for (int i = 0; i < 20; i++) evicts.push_back(env.agents[3].issue(`MHN_OP_EVICT, pa_of(fresh_line())));
  step(100);

  // the miss and the stash one cycle apart
  env.agents[1].pull_policy = 1;
  o = opts();
  o.stash_slot = 1;
  o.has_data = 1;
  o.data = w;
  o.be = be;
  tx = env.agents[2].issue(`MHN_OP_READ_SHARED, pa_of(lines[12]));
  step(1);
  tw = env.agents[16].issue(`MHN_OP_WRITE_UNIQUE_PTL_STASH, pa_of(v), o);
  step(60);
  env.cfg.bp_pct[CH_RSP] = 0;
  wait_done(tx);
  wait_done(tw);
  foreach (evicts[i]) wait_done(evicts[i]);
  step(100);

  dbid_at = port_cycle_of(0, CH_RSP, cfg.slot_nid[16], `MHN_RSP_DBID_RESP, tw.txnid, tw.sent_cycle);
  req_at = port_cycle_of(1, CH_REQ, cfg.slot_nid[16], `MHN_OP_WRITE_UNIQUE_PTL_STASH, tw.txnid, tx.sent_cycle);
  bi_at = first_snoop_of(v, `MHN_SNP_CLEAN_INVALID, tx.sent_cycle);
  offer_at = first_snoop_of(v, `MHN_SNP_UNIQUE_STASH, tx.sent_cycle);
  check(bi_at >= 0, "stimulus: the thirteenth line took the stash's line as its victim");
  check(req_at >= 0 && req_at < bi_at,
        $sformatf("stimulus: the stash REQ (%0d) came before the back-invalidation's snoop (%0d)", req_at, bi_at));
  check(dbid_at > offer_at,
        $sformatf("stimulus: the DBIDResp (%0d) left after the SnpUniqueStash (%0d)", dbid_at, offer_at));
  check(offer_at > bi_at,
        $sformatf("SnpUniqueStash (%0d) follows the back-invalidation (%0d)", offer_at, bi_at));
  check(tx.done && tw.done && tw.comp_err == `MHN_ERR_OK, "both requests complete OK");
  expect_state(1, v, ST_UD, "stashee after the pull");
  check(env.agents[1].line(v).data == merge_bytes(old, w, be), "the stashee holds the merged line");
  drain();
  check_memory();
endtask

// ATOMIC HOLD BOUND
// Thirty-two atomics of every kind from six nodes to as many lines, issued
// together, so that every operand slot is taken and each freed slot is
// taken again at once. An AtomicLoad, AtomicSwap or AtomicCompare must end
// its operation within ATOMIC_OP_BOUND cycles of its last CompData beat.
// The AW of its new line shows the end at the ports. The AW comes after the
// operation and the post, so this check is stricter than the bound. Every
// compare matches, so that every one writes. An AtomicStore sends its Comp
// only after its post and holds no line after its last response, so only
// its data is checked.
localparam int ATOMIC_OP_BOUND = 137;

// Last flit of a kind between two cycles, so that a reused TxnID is not taken
function int flit_cycle_between(bit to_home, chan_e ch, int opcode, nid_t node, int txn,
                               int first, int last);
  int found = -1;
  foreach (env.port_log[i]) begin
    port_rec_t r = env.port_log[i];
    if (r.cycle < first || r.cycle > last) continue;
    if (r.to_home != to_home || r.ch != ch || r.opcode != opcode || r.txn != txn) continue;
    if (to_home ? r.src != node : r.tgt != node) continue;
    found = r.cycle;
  end
  return found;
endfunction

function int first_aw_after(laddr_t l, int since);
  foreach (env.mem.aw_log[i])
    if (env.mem.aw_log[i].addr[47:6] == l && env.mem.aw_log[i].accept_cycle >= since)
      return env.mem.aw_log[i].accept_cycle;
  return -1;
endfunction

task test_atomic_hold_bound();
  int sources[6] = '{0, 1, 2, 3, 16, 17};
  bit [6:0] kinds[8] = '{
      `MHN_OP_ATOMIC_STORE + `MHN_AOP_ADD,
      `MHN_OP_ATOMIC_LOAD + `MHN_AOP_SMAX,
      `MHN_OP_ATOMIC_SWAP,
      `MHN_OP_ATOMIC_COMPARE,
      `MHN_OP_ATOMIC_STORE + `MHN_AOP_UMIN,
      `MHN_OP_ATOMIC_LOAD + `MHN_AOP_EOR,
      `MHN_OP_ATOMIC_LOAD + `MHN_AOP_ADD,
      `MHN_OP_ATOMIC_COMPARE
  };
  int n_atomics = 32;
  mhn_txn ts[$];
  laddr_t ls[$];
  line_t olds[$];
  int offs[$];
  int sizes[$];
  bit [127:0] operands[$];
  bit [127:0] swaps[$];
  int most = 0;
  int n = 0;
  int worst = 0;
  int measured = 0;
  bit all_done;
  bring_up();
  env.keep_port_log = 1;

  // ISSUE
  for (int i = 0; i < n_atomics; i++) begin
    bit [6:0] op = kinds[i%8];
    laddr_t l = fresh_line();
    line_t old = env.golden.last_value(l);
    mhn_req_opts o = opts();
    int bytes;
    int off;
    if (op == `MHN_OP_ATOMIC_COMPARE) bytes = 2 << (i % 5);
    else bytes = 1 << (i % 4);
    off = ((i * 24) % 64) & ~(bytes - 1);
    o.atomic_bytes = bytes;
    o.operand = {env.rng.next(), env.rng.next()};
    o.swap = {env.rng.next(), env.rng.next()};
    if (op == `MHN_OP_ATOMIC_COMPARE) o.operand = 128'(old >> (off * 8));
    ls.push_back(l);
    olds.push_back(old);
    offs.push_back(off);
    sizes.push_back(bytes);
    operands.push_back(o.operand);
    swaps.push_back(o.swap);
    ts.push_back(env.agents[sources[i%6]].issue(op, pa_of(l) + 48'(off), o));
  end

  // An atomic with DBIDResp that is not done holds a slot, except an
  // AtomicStore between its operation and its Comp. Atomics with AllowRetry
  // 1 claim at most six slots, and the others are retried and come back
  // credited, so eight slots are in use only when two credited atomics come
  // back while six others hold theirs.
  do begin
    int holding = 0;
    step(1);
    n++;
    all_done = 1;
    foreach (ts[i]) begin
      if (ts[i].got_dbid && !ts[i].done) holding++;
      if (!ts[i].done) all_done = 0;
    end
    if (holding > most) most = holding;
  end while (!all_done && n < 20000);
  check(all_done, "every atomic completes");
  check(most >= 6, $sformatf("six or more atomics between DBIDResp and completion at once (%0d)", most));
  mem_settle();

  // BOUND AND DATA
  foreach (ts[i]) begin
    mhn_txn t = ts[i];
    nid_t node = env.agents[sources[i%6]].nid;
    string what = $sformatf("atomic %0d (%s, %0d bytes at %0d)", i, req_op_name(t.op), sizes[i], offs[i]);
    line_t pay;
    bemask_t be;
    line_t expect_line;
    mhn_txn tr;
    atomic_fill(t.op, offs[i], sizes[i], operands[i], swaps[i], pay, be);
    expect_line = atomic_result(t.op, offs[i], sizes[i], olds[i], pay);
    check(t.done && t.got_dbid && !t.rejected, {what, ": DBIDResp and completion"});
    if (op_is_atomic_store(t.op)) begin
      check(t.got_comp && t.comp_err == `MHN_ERR_OK, {what, ": Comp OK"});
    end else begin
      int last_beat = flit_cycle_between(0, CH_DAT, `MHN_DAT_COMP_DATA, node, t.txnid,
                                         t.issue_cycle, t.done_cycle);
      int operand = flit_cycle_between(1, CH_DAT, `MHN_DAT_NON_COPY_BACK_WR_DATA, node, t.dbid,
                                       t.issue_cycle, t.done_cycle);
      int aw = first_aw_after(ls[i], t.issue_cycle);
      check(t.rresp == `MHN_ST_I && t.rresperr == `MHN_ERR_OK, {what, ": CompData I OK"});
      expect_data(t, olds[i], {what, ": returns the old line"});
      check(last_beat >= 0 && operand >= 0 && aw >= 0,
            $sformatf("%s: last CompData beat (%0d), operand (%0d) and AW (%0d) seen", what,
                      last_beat, operand, aw));
      if (last_beat >= 0 && operand >= 0 && aw >= 0) begin
        measured++;
        if (aw - last_beat > worst) worst = aw - last_beat;
        check(operand < last_beat,
              $sformatf("%s: operand (%0d) in before the CompData (%0d)", what, operand, last_beat));
        check(aw - last_beat <= ATOMIC_OP_BOUND,
              $sformatf("%s: AW of the new line %0d cycles after the last CompData beat (bound %0d)",
                        what, aw - last_beat, ATOMIC_OP_BOUND));
      end
    end
    req(16, `MHN_OP_READ_ONCE, ls[i], tr);
    expect_data(tr, expect_line, {what, ": line after the operation"});
  end
  mhn_log::info($sformatf("atomic hold: %0d atomics measured, worst %0d cycles from the last CompData beat to the AW",
                          measured, worst));
  check(measured == 24, $sformatf("every AtomicLoad, AtomicSwap and AtomicCompare measured (%0d)", measured));
  drain();
  check_memory();
endtask

// DISPATCH
task run_test(string name);
  case (name)
    "stash_pull_posted": test_stash_pull_posted();
    "atomic_posted": test_atomic_posted();
    "atomic_compare_miss": test_atomic_compare_miss();
    "atomic_hold_bound": test_atomic_hold_bound();
    "wu_ptl_timeout_beat": test_wu_ptl_timeout_beat();
    "wuf_discard_poison": test_wuf_discard_poison();
    "stash_pull_quarantined": test_stash_pull_quarantined();
    "stash_way_absent": test_stash_way_absent();
    "stash_way_absent_once": test_stash_way_absent_once();
    "stash_behind_backinv": test_stash_behind_backinv();
    "persist_wr_err": test_persist_wr_err();
    "read_err_b_sweep": test_read_err_b_sweep();
    "quar_late_ack": test_quar_late_ack();
    "quar_late_snpresp": test_quar_late_snpresp();
    "quar_late_wdata": test_quar_late_wdata();
    default: super.run_test(name);
  endcase
endtask
endclass
