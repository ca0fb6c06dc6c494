// TOP-LEVEL TESTS
class mhn_top_tests extends mhn_test_base;
  function new(mhn_cfg c);
    super.new(c);
  endfunction

// KNOBS PER TEST
// Runs before the models are built; the test body may change more later.
function void configure_test(string name);
  cfg.n_cache = 4;
  cfg.n_io = 2;
  cfg.set_all_delays(1, 1);
  if (name == "tput_mixed" || name == "flt_mixed_1pct") begin
    cfg.n_cache = 16;
    cfg.n_io = 0;
    cfg.tput_mode = 1;
    cfg.snoop_delay = 8;
    cfg.compack_delay = 2;
    cfg.set_all_delays(0, 0);
    cfg.icn_round_robin = 1;
    cfg.mem_ooo = 0;
    cfg.watchdog = 400000;
    if (name == "flt_mixed_1pct") begin
      cfg.untrusted = 32'h0000_F000;
      cfg.faulty = 32'h0000_F000;
      cfg.msg_fault_pct = 7;
      cfg.msg_silent_per_10k = 1;
      cfg.tput_max_out = 6;
    end
  end
  if (name.substr(0, 4) == "rand_") rand_knobs();
  if (name == "tput_overload") begin
    cfg.n_cache = 16;
    cfg.n_io = 0;
    cfg.tput_mode = 1;
    cfg.tput_max_out = 8;
    cfg.snoop_delay = 8;
    cfg.compack_delay = 2;
    cfg.set_all_delays(0, 0);
    cfg.icn_round_robin = 1;
    cfg.mem_ooo = 0;
  end
  if (name == "flt_axi_flood") begin
    cfg.arready_pct = 90;
    cfg.lat_jitter = 8;
  end
endfunction

// Random traffic over slow links and a slow AXI slave, with two untrusted
// caching slots
function void rand_knobs();
  cfg.n_cache = 6;
  cfg.n_io = 3;
  cfg.set_all_delays(1, 6);
  cfg.set_backpressure(20);
  cfg.bp_stall_pct = 1;
  cfg.bp_stall_max = 20;
  cfg.arready_pct = 80;
  cfg.awready_pct = 80;
  cfg.wready_pct = 80;
  cfg.rgap_pct = 10;
  cfg.bgap_pct = 10;
  cfg.lat_jitter = 10;
  cfg.mem_interleave = 1;
  cfg.untrusted = 32'h0000_0024;
  cfg.issue_pct = 30;
  cfg.max_out = 4;
  cfg.silent_drop_pct = 5;
endfunction

// Malformed messages from caching slot 3 and I/O slot 17, which are
// untrusted, of every kind but silence
function void fault_knobs();
  cfg.faulty = 32'h0002_0008;
  cfg.untrusted = cfg.untrusted | cfg.faulty;
  cfg.fault_pm = 10;
  cfg.fault_kinds = 16'hFFFF & ~(16'(1) << F_SILENT);
endfunction

// DIRECTED HELPERS
function void force_ans(int slot, laddr_t l, cstate_e fin, bit data, bit pd,
                                  bit fwd = 0, bit [2:0] fwd_resp = 0);
  env.agents[slot].add_forced(l, mk_ans(fin, data, pd, 0, fwd, fwd_resp));
endfunction

function void expect_snoops(int slot, int opcode, laddr_t l, int since, int n,
                                      string what);
  int got = snoops_seen(slot, opcode, l, since);
  check(got == n, $sformatf("%s: slot %0d got %0d %s (expected %0d)", what, slot, got,
                            snp_op_name(5'(opcode)), n));
endfunction

function void expect_no_snoops(laddr_t l, int since, string what);
  int got = any_snoops(l, since);
  check(got == 0, $sformatf("%s: %0d snoops for line %011h (expected none)", what, got, l));
endfunction

function void expect_state(int slot, laddr_t l, cstate_e s, string what);
  cstate_e got = env.agents[slot].state(l);
  check(got == s, $sformatf("%s: slot %0d holds %s (expected %s)", what, slot, st_name(got),
                            st_name(s)));
endfunction

function void expect_grant(mhn_txn t, bit [2:0] resp, int from_slot, string what);
  nid_t src = (from_slot < 0) ? cfg.home_nid : cfg.slot_nid[from_slot];
  check(t.done && !t.rejected, {what, ": completed"});
  check(t.rresp == resp, $sformatf("%s: granted %s (expected %s)", what, resp_name(t.rresp),
                                   resp_name(resp)));
  check(t.rsrc == src, $sformatf("%s: data from %03h (expected %03h)", what, t.rsrc, src));
  check(t.rresperr == `MHN_ERR_OK, $sformatf("%s: RespErr %0d", what, t.rresperr));
endfunction

function void expect_data(mhn_txn t, line_t v, string what);
  check(t.rdata == v, $sformatf("%s: data %0h... (expected %0h...)", what, t.rdata[63:0],
                                v[63:0]));
endfunction

function line_t mem_line(laddr_t l);
  return env.mem.read_line(l);
endfunction

// Takes a line to a state at one agent with stored data it returns
task own_dirty(int slot, laddr_t l, output line_t v);
  mhn_txn t;
  req(slot, `MHN_OP_READ_UNIQUE, l, t);
  v = env.rng.line();
  if (st_unique(env.agents[slot].state(l))) env.agents[slot].store(l, v, '1);
  v = env.agents[slot].line(l).data;
  expect_state(slot, l, ST_UD, "setup dirty owner");
endtask

// Waits until the memory and the links have been quiet for a while, so
// that posted writes have reached memory
task mem_settle(int limit = 4000);
  int n = 0;
  int calm = 0;
  while (calm < 150 && n < limit) begin
    step(1);
    n++;
    if (env.mem.idle() && env.icn.idle() && !env.p.awvalid && !env.p.arvalid) calm++;
    else calm = 0;
  end
endtask

// SYNDROME LOG
typedef struct {
  int cls;
  int chan;
  bit trk_valid;
  int trk;
  int opcode;
  bit [47:0] addr;
  txn_t txn;
  nid_t src;
  bit src_valid;
  int repeats;
  int cyc;
  int read_cycle;
} log_rec_t;

log_rec_t log_recs[$];
bit log_overflow_ok;  // a flood test counts overflow instead of failing on it
int log_overflow_count;

task pop_log(output int n);
  bit [31:0] st;
  bit [31:0] w[4];
  apb_read(`MHN_REG_LOG_STATUS, st);
  n = st[5:0];
  for (int i = 0; i < n; i++) begin
    log_rec_t r;
    for (int k = 0; k < 4; k++) apb_read(`MHN_REG_LOG_W0 + 12'(4 * k), w[k]);
    apb_write(`MHN_REG_LOG_POP, 0);
    r.cls = w[0][4:0];
    r.chan = w[0][6:5];
    r.trk_valid = w[0][7];
    r.trk = w[0][14:8];
    r.opcode = w[0][21:15];
    r.addr = {w[0][31:22], w[2], 6'd0};
    r.txn = w[1][11:0];
    r.src = w[1][22:12];
    r.src_valid = w[1][23];
    r.repeats = w[1][31:24];
    r.cyc = w[3];
    r.read_cycle = mhn_log::cycle;
    log_recs.push_back(r);
    mhn_log::debug($sformatf("log class %0d chan %0d src %03h txn %03h op %02h addr %012h repeat %0d cycle %0d",
                             r.cls, r.chan, r.src, r.txn, r.opcode, r.addr, r.repeats, r.cyc));
  end
  if (log_overflow_ok) log_overflow_count = st[31:16];
  else if (st[8])
    mhn_log::error($sformatf("syndrome log overflowed (%0d faults not logged)", st[31:16]));
endtask

task drain_log();
  int n;
  do pop_log(n); while (n != 0);
endtask

// Spec cycle numbers count from the first edge with rst_n high
function int spec_cycle(int tb_cycle);
  return tb_cycle - env.icn.reset_release_cycle;
endfunction

// Matches injected faults to records of their class and source. A record
// with REPEAT n stands for n + 1 faults, its own and n merged into it, all of
// which reached the port no more than 64 cycles before its CYCLE. Each
// record first takes its own fault (the one whose TxnID it shows, where the
// record shows the flit's TxnID), then the oldest faults left for its
// merged count. A fault left without a record was not logged in time. A
// duplicate CompAck may be logged as UNEXP_RSP, and a node that may have
// been quarantined logs QUARANTINED instead. With overflow_ok, the faults
// without a record must add up to LOG_STATUS.OVERFLOW_COUNT, and a record
// that finds fewer faults than it counts fails.
int kind_injected[32];
int kind_logged[32];
int kind_worst[32];
int faults_unlogged;

function string fault_name(int c);
  string n[32] = '{"NONE", "BAD_OPCODE", "BAD_ATTR", "BAD_STASH", "UNKNOWN_SRC", "BAD_ADDR",
                   "NO_CREDIT", "CREDIT_UNUSED", "QUARANTINED", "UNEXP_RSP", "UNEXP_DAT",
                   "DUP_COMPACK", "DUP_SNPRESP", "DIRTY_CLAIM", "BAD_DATAPULL", "SNP_TIMEOUT",
                   "WDATA_TIMEOUT", "COMPACK_TIMEOUT", "PULL_TIMEOUT", "AXI_RD_ERR", "AXI_WR_ERR",
                   "AXI_WR_LOST", "OWNER_LOST", "QUARANTINE", "WRONG_LANE", "BAD_TGT", "26", "27",
                   "28", "29", "30", "31"};
  return n[c % 32];
endfunction

// Classes whose record shows the TxnID of the flit
function bit shows_flit_txn(int c);
  return c == `MHN_FC_BAD_OPCODE || c == `MHN_FC_BAD_ATTR || c == `MHN_FC_BAD_STASH ||
      c == `MHN_FC_UNKNOWN_SRC || c == `MHN_FC_BAD_ADDR || c == `MHN_FC_NO_CREDIT ||
      c == `MHN_FC_QUARANTINED || c == `MHN_FC_UNEXP_RSP || c == `MHN_FC_UNEXP_DAT ||
      c == `MHN_FC_DUP_COMPACK || c == `MHN_FC_DUP_SNPRESP || c == `MHN_FC_DIRTY_CLAIM ||
      c == `MHN_FC_BAD_DATAPULL || c == `MHN_FC_WRONG_LANE || c == `MHN_FC_BAD_TGT;
endfunction

function string log_key(int c, bit src_valid, nid_t src);
  return src_valid ? $sformatf("%0d/%03h", c, src) : $sformatf("%0d/-", c);
endfunction

function void match_faults(string what, bit overflow_ok = 0);
  int order[$];
  int by_key[string][$];
  int first_of[int];
  bit taken[int];
  int lat_of[int];
  int missing = 0;
  int short_records = 0;
  int worst = 0;
  foreach (kind_injected[c]) begin
    kind_injected[c] = 0;
    kind_logged[c] = 0;
    kind_worst[c] = -1;
  end
  foreach (env.faults[i]) if (env.faults[i].port_cycle >= 0) order.push_back(i);
  order.sort(x) with (env.faults[x].port_cycle);
  foreach (order[n]) begin
    mhn_fault_rec f = env.faults[order[n]];
    mhn_agent a = f.src_valid ? env.agent_by_nid(f.src) : null;
    kind_injected[f.fclass % 32]++;
    by_key[log_key(f.fclass, f.src_valid, f.src)].push_back(order[n]);
    if (f.alt_class != 0) by_key[log_key(f.alt_class, f.src_valid, f.src)].push_back(order[n]);
    if (f.fclass == `MHN_FC_DUP_COMPACK)
      by_key[log_key(`MHN_FC_UNEXP_RSP, f.src_valid, f.src)].push_back(order[n]);
    if (a != null && (a.dead || a.quarantined_once))
      by_key[log_key(`MHN_FC_QUARANTINED, f.src_valid, f.src)].push_back(order[n]);
  end

  // first faults: each record takes the fault whose TxnID it shows, so that
  // no merged count can take it away
  foreach (log_recs[j]) begin
    log_rec_t r = log_recs[j];
    string key = log_key(r.cls, r.src_valid, r.src);
    if (!by_key.exists(key)) continue;
    foreach (by_key[key][q]) begin
      int id = by_key[key][q];
      mhn_fault_rec f = env.faults[id];
      int port = spec_cycle(f.port_cycle);
      if (port > r.cyc + 1) break;
      if (taken.exists(id) || port < r.cyc - 64) continue;
      if (!f.timer && shows_flit_txn(r.cls) && r.txn != f.txn) continue;
      taken[id] = 1;
      lat_of[id] = r.cyc - port;
      first_of[j] = id;
      break;
    end
    if (!first_of.exists(j) && overflow_ok) begin
      short_records++;
      if (short_records <= 10)
        mhn_log::error($sformatf("%s: record %s from %03h txn %03h at cycle %0d has no fault within 64 cycles before it",
                                 what, fault_name(r.cls), r.src, r.txn, r.cyc));
    end
  end

  // merged faults: the oldest left within 64 cycles before the record
  foreach (log_recs[j]) begin
    log_rec_t r = log_recs[j];
    string key = log_key(r.cls, r.src_valid, r.src);
    int want = (r.repeats >= 255) ? (1 << 30) : r.repeats;
    int got = 0;
    if (!first_of.exists(j) || want == 0) continue;
    foreach (by_key[key][q]) begin
      int id = by_key[key][q];
      int port = spec_cycle(env.faults[id].port_cycle);
      if (got >= want || port > r.cyc + 1) break;
      if (taken.exists(id) || port < r.cyc - 64) continue;
      taken[id] = 1;
      lat_of[id] = r.cyc - port;
      got++;
    end
    if (got < want && r.repeats < 255 && overflow_ok) begin
      short_records++;
      if (short_records <= 10)
        mhn_log::error($sformatf("%s: record %s from %03h at cycle %0d merges %0d faults, %0d more arrived within 64 cycles before it",
                                 what, fault_name(r.cls), r.src, r.cyc, want, got));
    end
  end

  foreach (order[n]) begin
    mhn_fault_rec f = env.faults[order[n]];
    if (!taken.exists(order[n])) begin
      missing++;
      if (missing <= 10 && !overflow_ok)
        mhn_log::error($sformatf("%s: fault %s from %03h txn %03h at cycle %0d has no record within 64 cycles",
                                 what, fault_name(f.fclass), f.src, f.txn, spec_cycle(f.port_cycle)));
    end else begin
      kind_logged[f.fclass % 32]++;
      if (lat_of[order[n]] > kind_worst[f.fclass % 32]) kind_worst[f.fclass % 32] = lat_of[order[n]];
      if (lat_of[order[n]] > worst) worst = lat_of[order[n]];
    end
  end
  faults_unlogged = missing;

  foreach (kind_injected[c])
    if (kind_injected[c] != 0)
      $display("%s fault %s injected %0d logged %0d worst_log_latency %0d", what, fault_name(c),
               kind_injected[c], kind_logged[c], kind_worst[c]);
  mhn_log::info($sformatf("%s: %0d faults injected, %0d records, worst log latency %0d cycles",
                          what, order.size(), log_recs.size(), worst));
  if (overflow_ok) begin
    check(missing == log_overflow_count,
          $sformatf("%s: %0d faults without a record within 64 cycles, OVERFLOW_COUNT %0d", what,
                    missing, log_overflow_count));
    check(short_records == 0, $sformatf("%s: every record holds its faults (%0d do not)", what,
                                        short_records));
  end else
    check(missing == 0, $sformatf("%s: every fault logged within 64 cycles", what));
endfunction

// READ CLASSES ON A MISS
task test_read_miss();
  mhn_txn t;
  laddr_t l;
  int since;
  bit [6:0] alloc_ops[5] = '{`MHN_OP_READ_CLEAN, `MHN_OP_READ_NOT_SHARED_DIRTY,
                             `MHN_OP_READ_SHARED, `MHN_OP_READ_UNIQUE, `MHN_OP_READ_PREFER_UNIQUE};
  bit [6:0] once_ops[3] = '{`MHN_OP_READ_ONCE, `MHN_OP_READ_ONCE_CLEAN_INV,
                            `MHN_OP_READ_ONCE_MAKE_INV};
  cfg.untrusted[1] = 1;
  env.configure_agents();
  bring_up();

  // allocating reads from a trusted node: alone, so UC
  foreach (alloc_ops[i]) begin
    string what = {req_op_name(alloc_ops[i]), " miss"};
    l = fresh_line();
    since = mhn_log::cycle;
    req(0, alloc_ops[i], l, t);
    expect_grant(t, `MHN_ST_UC, -1, what);
    expect_data(t, mem_line(l), what);
    expect_state(0, l, ST_UC, what);
    expect_no_snoops(l, since, what);
    check(env.mem.reads_to(l) == 1, {what, ": one memory read"});
  end

  // shared reads from an untrusted node: SC; unique ones still UC
  foreach (alloc_ops[i]) begin
    string what = {req_op_name(alloc_ops[i]), " miss, untrusted"};
    bit uniq = alloc_ops[i] == `MHN_OP_READ_UNIQUE || alloc_ops[i] == `MHN_OP_READ_PREFER_UNIQUE;
    l = fresh_line();
    req(1, alloc_ops[i], l, t);
    expect_grant(t, uniq ? `MHN_ST_UC : `MHN_ST_SC, -1, what);
    expect_data(t, mem_line(l), what);
  end

  // non-allocating reads, from a caching and an I/O node, with and without CompAck
  foreach (once_ops[i]) begin
    for (int s = 0; s < 2; s++) begin
      string what = $sformatf("%s miss from slot %0d", req_op_name(once_ops[i]), s ? 16 : 0);
      mhn_req_opts o = opts();
      o.expcompack = s;
      l = fresh_line();
      since = mhn_log::cycle;
      req(s ? 16 : 0, once_ops[i], l, t, o);
      expect_grant(t, `MHN_ST_I, -1, what);
      expect_data(t, mem_line(l), what);
      expect_no_snoops(l, since, what);
    end
  end

  // ReadNoSnp on a non-snoopable line
  l = fresh_nosnp_line();
  req(16, `MHN_OP_READ_NO_SNP, l, t);
  expect_grant(t, `MHN_ST_I, -1, "ReadNoSnp");
  expect_data(t, mem_line(l), "ReadNoSnp");

  // MakeReadUnique from SC with no other holder: dataless Comp UC
  l = fresh_line();
  req(1, `MHN_OP_READ_SHARED, l, t);
  expect_state(1, l, ST_SC, "untrusted ReadShared");
  req(1, `MHN_OP_MAKE_READ_UNIQUE, l, t);
  check(t.got_comp && t.beats == 0 && t.comp_resp == `MHN_ST_UC,
        "MakeReadUnique with the copy recorded gets a dataless Comp UC");
  expect_state(1, l, ST_UC, "MakeReadUnique");
  drain();
  check_memory();
endtask

// READ CLASSES ON A LINE OWNED BY ANOTHER CLUSTER
// The owner holds the line dirty; trusted owners get forwarding snoops,
// untrusted ones the plain snoop and the slice sends the data.
task read_owned(bit trusted_owner);
  mhn_txn t;
  laddr_t l;
  line_t v;
  int since;
  string tag = trusted_owner ? "trusted owner" : "untrusted owner";
  bit [6:0] ops[7] = '{`MHN_OP_READ_ONCE, `MHN_OP_READ_CLEAN, `MHN_OP_READ_NOT_SHARED_DIRTY,
                       `MHN_OP_READ_SHARED, `MHN_OP_READ_UNIQUE, `MHN_OP_READ_PREFER_UNIQUE,
                       `MHN_OP_READ_ONCE_CLEAN_INV};
  int fwd_op[7] = '{`MHN_SNP_ONCE_FWD, `MHN_SNP_CLEAN_FWD, `MHN_SNP_NOT_SHARED_DIRTY_FWD,
                    `MHN_SNP_SHARED_FWD, `MHN_SNP_UNIQUE_FWD, `MHN_SNP_PREFER_UNIQUE_FWD, -1};
  int plain_op[7] = '{`MHN_SNP_ONCE, `MHN_SNP_CLEAN, `MHN_SNP_NOT_SHARED_DIRTY, `MHN_SNP_SHARED,
                      `MHN_SNP_UNIQUE, `MHN_SNP_PREFER_UNIQUE, `MHN_SNP_CLEAN_INVALID};
  cfg.untrusted[1] = !trusted_owner;
  env.configure_agents();
  bring_up();

  foreach (ops[i]) begin
    string what = $sformatf("%s, %s", req_op_name(ops[i]), tag);
    bit fwd = trusted_owner && fwd_op[i] >= 0;
    bit uniq = ops[i] == `MHN_OP_READ_UNIQUE || ops[i] == `MHN_OP_READ_PREFER_UNIQUE;
    l = fresh_line();
    own_dirty(1, l, v);
    since = mhn_log::cycle;
    req(0, ops[i], l, t);
    expect_snoops(1, fwd ? fwd_op[i] : plain_op[i], l, since, 1, what);
    check(any_snoops(l, since) == 1, {what, ": one snoop in all"});
    expect_data(t, v, what);
    check(t.rsrc == (fwd ? cfg.slot_nid[1] : cfg.home_nid),
          $sformatf("%s: data from %03h", what, t.rsrc));
    if (uniq) begin
      check(t.rresp == `MHN_ST_UC_PD, {what, ": dirty line passed as UC_PD"});
      expect_state(1, l, ST_I, what);
    end
    if (ops[i] == `MHN_OP_READ_ONCE_CLEAN_INV) begin
      expect_state(1, l, ST_I, what);
      mem_settle();
      check(mem_line(l) == v, {what, ": dirty data written to memory"});
    end
    if (ops[i] == `MHN_OP_READ_CLEAN || ops[i] == `MHN_OP_READ_NOT_SHARED_DIRTY ||
        ops[i] == `MHN_OP_READ_SHARED)
      check(t.rresp == `MHN_ST_SC, {what, ": shared read granted SC"});
  end

  // ReadOnceMakeInvalid: the owner gets SnpUnique, the dirty data goes to R
  // and never to memory
  begin
    line_t old;
    l = fresh_line();
    old = mem_line(l);
    own_dirty(1, l, v);
    since = mhn_log::cycle;
    req(16, `MHN_OP_READ_ONCE_MAKE_INV, l, t);
    expect_snoops(1, `MHN_SNP_UNIQUE, l, since, 1, "ReadOnceMakeInvalid");
    expect_data(t, v, "ReadOnceMakeInvalid");
    expect_state(1, l, ST_I, "ReadOnceMakeInvalid");
    mem_settle();
    check(env.mem.writes_to(l) == 0 && mem_line(l) == old,
          "ReadOnceMakeInvalid: dirty data never written");
  end

  // MakeReadUnique: R in SC, the owner kept SD after a forwarded snoop
  begin
    l = fresh_line();
    own_dirty(1, l, v);
    if (trusted_owner) force_ans(1, l, ST_SD, 0, 0, 1, `MHN_ST_SC);
    else force_ans(1, l, ST_SD, 1, 0);
    req(0, `MHN_OP_READ_SHARED, l, t);
    expect_state(1, l, ST_SD, "owner kept SD");
    expect_state(0, l, ST_SC, "reader SC");
    since = mhn_log::cycle;
    req(0, `MHN_OP_MAKE_READ_UNIQUE, l, t);
    expect_snoops(1, `MHN_SNP_UNIQUE, l, since, 1, "MakeReadUnique");
    check(t.got_comp && t.beats == 0 && t.comp_resp == `MHN_ST_UC_PD,
          "MakeReadUnique: dataless Comp UC_PD after the owner passed dirty data");
    expect_state(0, l, ST_UD, "MakeReadUnique");
    mem_settle();
    check(env.mem.writes_to(l) == 0, "MakeReadUnique: passed dirty data not written");
  end
  drain();
  check_memory();
endtask

// READS WITH CLEAN SHARERS AND NO OWNER
task test_read_sharers();
  mhn_txn t;
  laddr_t l;
  int since;
  cfg.untrusted[1] = 1;
  cfg.untrusted[2] = 1;
  env.configure_agents();
  bring_up();

  // two untrusted sharers, no owner
  l = fresh_line();
  req(1, `MHN_OP_READ_SHARED, l, t);
  req(2, `MHN_OP_READ_SHARED, l, t);
  expect_state(1, l, ST_SC, "sharer 1");
  expect_state(2, l, ST_SC, "sharer 2");

  since = mhn_log::cycle;
  req(0, `MHN_OP_READ_CLEAN, l, t);
  expect_grant(t, `MHN_ST_SC, -1, "ReadClean with sharers");
  expect_no_snoops(l, since, "ReadClean with sharers");
  req(0, `MHN_OP_EVICT, l, t);

  since = mhn_log::cycle;
  req(0, `MHN_OP_READ_PREFER_UNIQUE, l, t);
  expect_grant(t, `MHN_ST_SC, -1, "ReadPreferUnique with sharers");
  expect_no_snoops(l, since, "ReadPreferUnique with sharers");
  req(0, `MHN_OP_EVICT, l, t);

  since = mhn_log::cycle;
  req(0, `MHN_OP_READ_UNIQUE, l, t);
  expect_grant(t, `MHN_ST_UC, -1, "ReadUnique with sharers");
  expect_snoops(1, `MHN_SNP_UNIQUE, l, since, 1, "ReadUnique with sharers");
  expect_snoops(2, `MHN_SNP_UNIQUE, l, since, 1, "ReadUnique with sharers");
  expect_state(1, l, ST_I, "ReadUnique invalidates");
  expect_state(2, l, ST_I, "ReadUnique invalidates");

  // ReadUnique from SC: the requester's own copy is not snooped
  l = fresh_line();
  req(1, `MHN_OP_READ_SHARED, l, t);
  req(0, `MHN_OP_READ_SHARED, l, t);
  since = mhn_log::cycle;
  req(0, `MHN_OP_READ_UNIQUE, l, t);
  check(t.done && (t.rresp == `MHN_ST_UC || t.rresp == `MHN_ST_UC_PD), "ReadUnique from SC");
  expect_snoops(0, -1, l, since, 0, "ReadUnique from SC");
  expect_snoops(1, `MHN_SNP_UNIQUE, l, since, 1, "ReadUnique from SC");
  drain();
  check_memory();
endtask

// WRITEBACKS AND EVICTIONS
task test_writebacks();
  mhn_txn t;
  laddr_t l;
  line_t v;
  int since;
  bring_up();

  // WriteBackFull from UD: memory takes the line, the filter drops R
  l = fresh_line();
  own_dirty(0, l, v);
  req(0, `MHN_OP_WRITE_BACK_FULL, l, t);
  check(t.done && t.got_dbid && t.wresp == `MHN_ST_UC_PD, "WriteBackFull from UD");
  expect_state(0, l, ST_I, "WriteBackFull");
  mem_settle();
  check(mem_line(l) == v, "WriteBackFull: memory holds the line");
  since = mhn_log::cycle;
  req(1, `MHN_OP_READ_UNIQUE, l, t);
  expect_no_snoops(l, since, "after WriteBackFull");
  expect_data(t, v, "read after WriteBackFull");

  // WriteBackPtl from UDP: only the valid bytes reach memory
  begin
    line_t old_line;
    bemask_t be = byte_range_mask(8, 20);
    l = fresh_line();
    old_line = mem_line(l);
    req(0, `MHN_OP_CLEAN_UNIQUE, l, t);
    expect_state(0, l, ST_UCE, "CleanUnique from I");
    v = env.rng.line();
    env.agents[0].store(l, v, be);
    expect_state(0, l, ST_UDP, "partial store");
    req(0, `MHN_OP_WRITE_BACK_PTL, l, t);
    mem_settle();
    check(mem_line(l) == merge_bytes(old_line, v, be), "WriteBackPtl merges the valid bytes");
  end

  // WriteCleanFull keeps a clean copy and the ownership
  l = fresh_line();
  own_dirty(0, l, v);
  req(0, `MHN_OP_WRITE_CLEAN_FULL, l, t);
  expect_state(0, l, ST_UC, "WriteCleanFull");
  mem_settle();
  check(mem_line(l) == v, "WriteCleanFull: memory holds the line");
  since = mhn_log::cycle;
  req(1, `MHN_OP_READ_SHARED, l, t);
  expect_snoops(0, `MHN_SNP_SHARED_FWD, l, since, 1, "owner after WriteCleanFull");

  // WriteEvictFull and WriteEvictOrEvict from UC, Evict from SC
  begin
    bit [6:0] ops[2] = '{`MHN_OP_WRITE_EVICT_FULL, `MHN_OP_WRITE_EVICT_OR_EVICT};
    foreach (ops[i]) begin
      l = fresh_line();
      req(0, `MHN_OP_READ_UNIQUE, l, t);
      req(0, ops[i], l, t);
      check(t.done && t.wresp == `MHN_ST_UC, {req_op_name(ops[i]), " from UC"});
      expect_state(0, l, ST_I, req_op_name(ops[i]));
      since = mhn_log::cycle;
      req(1, `MHN_OP_READ_UNIQUE, l, t);
      expect_no_snoops(l, since, {"after ", req_op_name(ops[i])});
    end
  end
  l = fresh_line();
  req(0, `MHN_OP_READ_UNIQUE, l, t);
  req(1, `MHN_OP_READ_SHARED, l, t);
  if (env.agents[0].state(l) != ST_I) begin
    req(0, `MHN_OP_EVICT, l, t);
    check(t.done && t.comp_resp == `MHN_ST_I, "Evict gets Comp I");
  end
  since = mhn_log::cycle;
  req(2, `MHN_OP_READ_UNIQUE, l, t);
  expect_snoops(0, -1, l, since, 0, "evicted node not snooped");
  expect_snoops(1, `MHN_SNP_UNIQUE, l, since, 1, "remaining sharer snooped");
  drain();
  check_memory();
endtask

// CACHE MAINTENANCE
task test_cmos();
  mhn_txn t;
  laddr_t l;
  line_t v;
  int since;
  bring_up();

  // CleanShared: owner cleaned, data in memory, owner keeps a clean copy or none
  l = fresh_line();
  own_dirty(1, l, v);
  since = mhn_log::cycle;
  req(16, `MHN_OP_CLEAN_SHARED, l, t);
  expect_snoops(1, `MHN_SNP_CLEAN_SHARED, l, since, 1, "CleanShared");
  check(!st_dirty(env.agents[1].state(l)), "CleanShared leaves the owner clean");
  mem_settle();
  check(mem_line(l) == v, "CleanShared: dirty data written");

  // CleanSharedPersist: Comp only after the write has its B
  l = fresh_line();
  own_dirty(1, l, v);
  req(16, `MHN_OP_CLEAN_SHARED_PERSIST, l, t);
  check(t.done && t.comp_err == `MHN_ERR_OK, "CleanSharedPersist completes OK");
  check(env.mem.writes_to(l) == 1, "CleanSharedPersist: one write");
  begin
    int b = -1;
    foreach (env.mem.wr_log[i]) if (env.mem.wr_log[i].addr[47:6] == l) b = env.mem.wr_log[i].b_cycle;
    check(b >= 0 && t.comp_cycle > b, $sformatf("CleanSharedPersist: Comp at %0d after B at %0d",
                                                t.comp_cycle, b));
  end

  // CleanSharedPersistSep: Comp, then Persist with the group after the B
  begin
    mhn_req_opts o = opts();
    int b = -1;
    o.grp = 8'h5A;
    l = fresh_line();
    own_dirty(1, l, v);
    req(16, `MHN_OP_CLEAN_SHARED_PERSIST_SEP, l, t, o);
    check(t.done && t.got_persist && t.persist_err == `MHN_ERR_OK,
          "CleanSharedPersistSep gets Comp and Persist");
    foreach (env.mem.wr_log[i]) if (env.mem.wr_log[i].addr[47:6] == l) b = env.mem.wr_log[i].b_cycle;
    check(b >= 0 && t.persist_cycle > b, "CleanSharedPersistSep: Persist after the B");
  end

  // CleanInvalid: every copy gone, data in memory, line leaves the filter
  l = fresh_line();
  own_dirty(1, l, v);
  req(2, `MHN_OP_READ_SHARED, l, t);
  since = mhn_log::cycle;
  req(16, `MHN_OP_CLEAN_INVALID, l, t);
  check(t.done && t.comp_resp == `MHN_ST_I, "CleanInvalid Comp I");
  expect_state(1, l, ST_I, "CleanInvalid");
  expect_state(2, l, ST_I, "CleanInvalid");
  mem_settle();
  check(mem_line(l) == v, "CleanInvalid: dirty data written");
  since = mhn_log::cycle;
  req(3, `MHN_OP_READ_UNIQUE, l, t);
  expect_no_snoops(l, since, "after CleanInvalid");

  // MakeInvalid: dirty data discarded, memory keeps the old line
  begin
    line_t old;
    l = fresh_line();
    old = mem_line(l);
    own_dirty(1, l, v);
    since = mhn_log::cycle;
    req(16, `MHN_OP_MAKE_INVALID, l, t);
    expect_snoops(1, `MHN_SNP_MAKE_INVALID, l, since, 1, "MakeInvalid");
    expect_state(1, l, ST_I, "MakeInvalid");
    mem_settle();
    check(env.mem.writes_to(l) == 0, "MakeInvalid writes nothing");
    req(16, `MHN_OP_READ_ONCE, l, t);
    expect_data(t, old, "read after MakeInvalid returns the old memory line");
  end

  // CleanUnique from SC with a dirty SD owner: owner's data written
  l = fresh_line();
  own_dirty(1, l, v);
  force_ans(1, l, ST_SD, 0, 0, 1, `MHN_ST_SC);
  req(0, `MHN_OP_READ_SHARED, l, t);
  since = mhn_log::cycle;
  req(0, `MHN_OP_CLEAN_UNIQUE, l, t);
  expect_snoops(1, `MHN_SNP_CLEAN_INVALID, l, since, 1, "CleanUnique");
  check(t.comp_resp == `MHN_ST_UC, "CleanUnique Comp UC");
  expect_state(0, l, ST_UC, "CleanUnique");
  expect_state(1, l, ST_I, "CleanUnique");
  mem_settle();
  check(mem_line(l) == v, "CleanUnique: owner's dirty data written");

  // MakeUnique from SC with an SD owner: owner's data discarded
  begin
    line_t old;
    l = fresh_line();
    old = mem_line(l);
    own_dirty(1, l, v);
    force_ans(1, l, ST_SD, 0, 0, 1, `MHN_ST_SC);
    req(0, `MHN_OP_READ_SHARED, l, t);
    since = mhn_log::cycle;
    req(0, `MHN_OP_MAKE_UNIQUE, l, t);
    expect_snoops(1, `MHN_SNP_MAKE_INVALID, l, since, 1, "MakeUnique");
    expect_state(0, l, ST_UD, "MakeUnique then full write");
    mem_settle();
    check(env.mem.writes_to(l) == 0 && mem_line(l) == old, "MakeUnique writes nothing");
  end
  drain();
  check_memory();
endtask

// WRITEBACK CROSSING A SNOOP
// B's ReadUnique snoops A while A's WriteBackFull waits behind it: A answers
// from UD, its CopyBackWrData then says I, and memory gets A's data once.
task test_wb_cross_snoop();
  mhn_txn t;
  mhn_txn tb;
  mhn_txn tw;
  laddr_t l;
  line_t v;
  int n = 0;
  nid_t a_nid;
  bring_up();
  a_nid = cfg.slot_nid[0];
  for (int round = 0; round < 2; round++) begin
    l = fresh_line();
    own_dirty(0, l, v);
    env.icn.hold_node[a_nid] = 1;
    env.icn.hold_node_ch[a_nid] = 1 << CH_SNP;
    tb = env.agents[1].issue(round ? `MHN_OP_READ_SHARED : `MHN_OP_READ_UNIQUE, pa_of(l));
    n = 0;
    while (snoops_pending(a_nid) == 0 && n < 500) begin
      step(1);
      n++;
    end
    check(snoops_pending(a_nid) != 0, "snoop to the writer is held");
    tw = env.agents[0].issue(`MHN_OP_WRITE_BACK_FULL, pa_of(l));
    step(20);
    env.icn.hold_node[a_nid] = 0;
    wait_done(tb);
    wait_done(tw);
    expect_data(tb, v, "reader gets the writer's dirty data");
    if (round == 0) check(tw.wresp == `MHN_ST_I, "CopyBackWrData after the snoop says I");
    mem_settle();
    if (round == 0) check(env.mem.writes_to(l) <= 1, "memory written at most once");
  end
  drain();
  check_memory();
endtask

function int snoops_pending(nid_t n);
  int c = 0;
  foreach (env.icn.node_q[i]) if (env.icn.node_q[i].tgt == n && env.icn.node_q[i].ch == CH_SNP) c++;
  return c;
endfunction

// SAME-LINE CHAIN
// Requests to one line reach the port one per cycle and are served in that
// order; each requester stores its slot number into the line.
task test_chain_order();
  mhn_txn t[6];
  laddr_t l;
  int order[$];
  cfg.n_cache = 6;
  env.configure_agents();
  bring_up();
  l = fresh_line();
  for (int round = 0; round < 3; round++) begin
    int ports[6];
    for (int s = 0; s < 6; s++) begin
      t[s] = env.agents[s].issue(round == 1 && s % 2 ? `MHN_OP_READ_SHARED : `MHN_OP_READ_UNIQUE,
                                 pa_of(l));
      step(1);
    end
    for (int s = 0; s < 6; s++) wait_done(t[s], 10000);
    for (int s = 0; s < 6; s++) ports[s] = t[s].sent_cycle;
    for (int s = 1; s < 6; s++) begin
      check(ports[s] > ports[s-1], "requests reached the port in issue order");
      check(t[s].done_cycle >= t[s-1].done_cycle || t[s].op == `MHN_OP_READ_SHARED &&
            t[s-1].op == `MHN_OP_READ_SHARED,
            $sformatf("round %0d: slot %0d completed after slot %0d", round, s, s - 1));
    end
    for (int s = 0; s < 6; s++)
      if (st_unique(env.agents[s].state(l))) env.agents[s].store(l, {64{8'(s + 1)}}, '1);
    // the last unique requester wrote last
    for (int s = 0; s < 6; s++) if (t[s].op == `MHN_OP_READ_UNIQUE) check(t[s].done, "done");
  end
  drain();
  check_memory();
endtask

// STASHING
task test_stash();
  mhn_txn t;
  laddr_t l;
  int since;
  int reads;
  mhn_req_opts o;
  bring_up();

  // StashOnceShared pulled: the stashee gets the line, the requester Comp
  l = fresh_line();
  env.agents[1].pull_policy = 1;
  o = opts();
  o.stash_slot = 1;
  o.lpid = 5'd9;
  o.lpid_valid = 1;
  since = mhn_log::cycle;
  req(16, `MHN_OP_STASH_ONCE_SHARED, l, t, o);
  check(t.got_comp && !t.rejected, "StashOnceShared Comp");
  wait_quiet();
  expect_snoops(1, `MHN_SNP_STASH_SHARED, l, since, 1, "StashOnceShared");
  check(env.agents[1].rx.size() != 0, "stashee saw the snoop");
  foreach (env.agents[1].rx[i])
    if (env.agents[1].rx[i].ch == CH_SNP && env.agents[1].rx[i].line == l)
      check(env.agents[1].rx[i].snp.stashlpidv && env.agents[1].rx[i].snp.stashlpid == 5'd9,
            "stash snoop carries the LPID");
  check(env.agents[1].state(l) == ST_SC || env.agents[1].state(l) == ST_UC,
        "pulled StashOnceShared leaves the stashee SC or UC");

  // StashOnceSepUnique pulled: StashDone with the group after the pull
  l = fresh_line();
  o = opts();
  o.stash_slot = 2;
  o.grp = 8'hA7;
  env.agents[2].pull_policy = 1;
  req(16, `MHN_OP_STASH_ONCE_SEP_UNIQUE, l, t, o);
  check(t.got_stashdone, "StashOnceSepUnique gets StashDone");
  wait_quiet();
  check(st_unique(env.agents[2].state(l)), "pulled StashOnceSepUnique leaves the stashee unique");

  // declined: no memory read, StashDone, the line then serves a later read
  l = fresh_line();
  env.agents[1].pull_policy = 2;
  o = opts();
  o.stash_slot = 1;
  o.grp = 8'h11;
  reads = env.mem.reads_to(l);
  req(16, `MHN_OP_STASH_ONCE_SEP_SHARED, l, t, o);
  check(t.got_stashdone, "declined StashOnceSepShared gets StashDone");
  wait_quiet();
  expect_state(1, l, ST_I, "declining stashee stays I");
  check(env.mem.reads_to(l) == reads, "a declined stash reads no memory");
  req(0, `MHN_OP_READ_SHARED, l, t);
  expect_data(t, mem_line(l), "read after a declined stash");

  // unusable targets: the requester itself, or a node already holding the line
  l = fresh_line();
  o = opts();
  o.stash_slot = 0;
  since = mhn_log::cycle;
  req(0, `MHN_OP_STASH_ONCE_SHARED, l, t, o);
  check(t.got_comp, "stash to itself completes");
  req(1, `MHN_OP_READ_SHARED, l, t);
  o = opts();
  o.stash_slot = 1;
  req(16, `MHN_OP_STASH_ONCE_SEP_SHARED, l, t, o);
  check(t.got_comp && t.got_stashdone, "stash to a holder completes as plain");
  expect_snoops(1, `MHN_SNP_STASH_SHARED, l, since, 0, "no stash snoop to a holder");

  // WriteUniqueFullStash pulled: the stashee gets the written line dirty, no memory write
  begin
    line_t v = env.rng.line();
    l = fresh_line();
    env.agents[3].pull_policy = 1;
    o = opts();
    o.stash_slot = 3;
    o.has_data = 1;
    o.data = v;
    since = mhn_log::cycle;
    req(17, `MHN_OP_WRITE_UNIQUE_FULL_STASH, l, t, o);
    wait_quiet();
    expect_snoops(3, `MHN_SNP_MAKE_INVALID_STASH, l, since, 1, "WriteUniqueFullStash offer");
    expect_state(3, l, ST_UD, "pulled write stash");
    check(env.agents[3].line(l).data == v, "stashee holds the written line");
    check(env.mem.writes_to(l) == 0, "pulled write stash writes no memory");
  end

  // WriteUniquePtlStash declined: the line is made whole and posted
  begin
    line_t v = env.rng.line();
    line_t old;
    bemask_t be = byte_range_mask(16, 12);
    l = fresh_line();
    old = mem_line(l);
    env.agents[3].pull_policy = 2;
    o = opts();
    o.stash_slot = 3;
    o.has_data = 1;
    o.data = v;
    o.be = be;
    since = mhn_log::cycle;
    req(17, `MHN_OP_WRITE_UNIQUE_PTL_STASH, l, t, o);
    wait_quiet();
    expect_snoops(3, `MHN_SNP_UNIQUE_STASH, l, since, 1, "WriteUniquePtlStash offer");
    mem_settle();
    check(mem_line(l) == merge_bytes(old, v, be), "declined partial write stash reaches memory");
  end
  drain();
  check_memory();
endtask

// ATOMICS
task atomic_case(int slot, bit [6:0] op, laddr_t l, int off, int bytes,
                           bit [127:0] operand, bit [127:0] swap_value, string what);
  mhn_txn t;
  mhn_req_opts o = opts();
  line_t old = env.golden.last_value(l);
  line_t expect_line;
  line_t pay;
  bemask_t be;
  o.atomic_bytes = bytes;
  o.operand = operand;
  o.swap = swap_value;
  t = env.agents[slot].issue(op, pa_of(l) + 48'(off), o);
  wait_done(t);
  atomic_fill(op, off, bytes, operand, swap_value, pay, be);
  expect_line = atomic_result(op, off, bytes, old, pay);
  check(t.done && !t.rejected && t.got_dbid, {what, ": DBIDResp and completion"});
  if (!op_is_atomic_store(op)) begin
    check(t.rresp == `MHN_ST_I && t.rresperr == `MHN_ERR_OK, {what, ": CompData I OK"});
    expect_data(t, old, {what, " returns the old line"});
  end
  mem_settle();
  req(16, `MHN_OP_READ_ONCE, l, t);
  expect_data(t, expect_line, {what, ": line after the operation"});
endtask

task test_atomics();
  laddr_t l;
  line_t v;
  line_t cur;
  bring_up();
  l = fresh_line();
  atomic_case(16, `MHN_OP_ATOMIC_LOAD + `MHN_AOP_ADD, l, 8, 8, 128'h1234_5678_9ABC_DEF0,
              0, "AtomicLoad ADD 8 bytes");
  atomic_case(16, `MHN_OP_ATOMIC_LOAD + `MHN_AOP_SMAX, l, 4, 4, 128'h8000_0001, 0,
              "AtomicLoad SMAX 4 bytes");
  atomic_case(17, `MHN_OP_ATOMIC_STORE + `MHN_AOP_EOR, l, 33, 1, 128'hA5, 0, "AtomicStore EOR");
  atomic_case(16, `MHN_OP_ATOMIC_SWAP, l, 16, 2, 128'hBEEF, 0, "AtomicSwap 2 bytes");
  cur = env.golden.last_value(l);
  atomic_case(16, `MHN_OP_ATOMIC_COMPARE, l, 32, 16, 128'(cur >> 256), 128'h0F0F_0F0F,
              "AtomicCompare 16 bytes, match");
  atomic_case(16, `MHN_OP_ATOMIC_COMPARE, l, 0, 32, 128'h1, 128'h2, "AtomicCompare 32 bytes, mismatch");
  // an atomic on a line owned dirty elsewhere takes the owner's data
  l = fresh_line();
  own_dirty(1, l, v);
  atomic_case(16, `MHN_OP_ATOMIC_LOAD + `MHN_AOP_UMIN, l, 0, 8, 128'h1, 0,
              "AtomicLoad UMIN on a dirty line");
  expect_state(1, l, ST_I, "atomic invalidates the owner");
  // from a caching node holding the line: R is snooped too
  l = fresh_line();
  begin
    mhn_txn t;
    req(0, `MHN_OP_READ_SHARED, l, t);
  end
  atomic_case(0, `MHN_OP_ATOMIC_LOAD + `MHN_AOP_SET, l, 40, 8, 128'hFF00, 0,
              "AtomicLoad SET from a holder");
  expect_state(0, l, ST_I, "atomic snoops its own requester");
  drain();
  check_memory();
endtask

// REJECTION AND THE SYNDROME LOG
task test_reject_logged();
  mhn_txn t;
  laddr_t l;
  mhn_req_opts o;
  bit [31:0] w;
  int since;
  bring_up();
  apb_read(`MHN_REG_LOG_STATUS, w);
  check(w[5:0] == 0, "log empty after reset");
  l = fresh_line();

  // reserved opcode from an I/O node
  o = opts();
  o.expect_reject = 1;
  o.fault_class = `MHN_FC_BAD_OPCODE;
  since = mhn_log::cycle;
  req(16, 7'h0B, l, t, o);
  check(t.rejected && t.comp_err == `MHN_ERR_NDERR && t.comp_resp == `MHN_ST_I,
        "reserved opcode rejected with Comp NDERR, Resp I");
  step(100);
  check(rx_count(16, CH_RSP, `MHN_RSP_COMP, since) == 1 && rx_count(16, CH_DAT,
        `MHN_DAT_COMP_DATA, since) == 0, "exactly one Comp and nothing else");
  expect_no_snoops(l, since, "rejected request");
  pop_log(since);
  check(log_recs.size() == 1, $sformatf("one log record (%0d)", log_recs.size()));
  if (log_recs.size() != 0) begin
    log_rec_t r = log_recs[0];
    check(r.cls == `MHN_FC_BAD_OPCODE, $sformatf("record class %0d", r.cls));
    check(r.chan == 0, $sformatf("record reserved bits 6:5 are 0 (%0d)", r.chan));
    check(r.opcode == 7'h0B, "record opcode");
    check(r.txn == t.txnid, "record TxnID");
    check(r.src_valid && r.src == cfg.slot_nid[16], "record source");
    check(r.addr == pa_of(l), $sformatf("record address %012h", r.addr));
    check(!r.trk_valid, "no tracker for a rejected request");
    check(r.cyc - spec_cycle(t.sent_cycle) <= 64 && r.cyc >= spec_cycle(t.sent_cycle),
          $sformatf("logged %0d cycles after the request", r.cyc - spec_cycle(t.sent_cycle)));
  end
  apb_read(`MHN_REG_CLASS_COUNT + 12'(4 * `MHN_FC_BAD_OPCODE), w);
  check(w == 1, "CLASS_COUNT of BAD_OPCODE is 1");
  apb_read(`MHN_REG_NODE_FAULTS + 12'(4 * 16), w);
  check(w == 1, "NODE_FAULTS of the source is 1");
  apb_read(`MHN_REG_IRQ_STATUS, w);
  check(w[`MHN_IRQ_FAULT], "IRQ_STATUS.FAULT set");

  // each request check in turn, from the spec's order
  log_recs.delete();
  env.faults.delete();
  begin
    o = opts();
    o.expect_reject = 1;
    o.fault_class = `MHN_FC_BAD_ATTR;
    req(16, `MHN_OP_READ_SHARED, l, t, o);  // caching-only opcode from an I/O slot
    o = opts();
    o.expect_reject = 1;
    o.fault_class = `MHN_FC_BAD_STASH;
    o.lpid_valid = 1;
    req(16, `MHN_OP_STASH_ONCE_SHARED, l, t, o);  // (0,1) reserved
    o = opts();
    o.expect_reject = 1;
    o.fault_class = `MHN_FC_BAD_ADDR;
    o.memattr = 4'b0110;
    req(0, `MHN_OP_READ_ONCE, l, t, o);  // Device
    o = opts();
    o.expect_reject = 1;
    o.fault_class = `MHN_FC_BAD_ADDR;
    t = env.agents[0].issue(`MHN_OP_READ_ONCE, fix_slice(pa_of(l), cfg.slice_id + 3'd2), o);
    wait_done(t);
    o = opts();
    o.expect_reject = 1;
    o.fault_class = `MHN_FC_BAD_ATTR;
    o.expcompack = 0;
    req(0, `MHN_OP_READ_UNIQUE, l, t, o);
    o = opts();
    o.expect_reject = 1;
    o.fault_class = `MHN_FC_BAD_ATTR;
    o.atomic_bytes = 4;
    t = env.agents[16].issue(`MHN_OP_ATOMIC_SWAP, pa_of(l) + 48'd2, o);  // misaligned
    wait_done(t);
    o = opts();
    o.expect_reject = 1;
    o.fault_class = `MHN_FC_NO_CREDIT;
    o.allowretry = 0;
    req(17, `MHN_OP_READ_ONCE, l, t, o);
  end
  step(100);
  drain_log();
  match_faults("request checks");
  drain();
  check_memory();
endtask

// UNLOADED LATENCY
task lat_case(bit [6:0] op, laddr_t l, output int lat);
  mhn_txn t;
  int a = -1;
  wait_idle_credits();
  t = env.agents[op == `MHN_OP_READ_NO_SNP ? 16 : 0].issue(op, pa_of(l));
  wait_done(t);
  foreach (env.mem.rd_log[i]) if (env.mem.rd_log[i].addr[47:6] == l && a < 0) a = env.mem.rd_log[i].valid_cycle;
  lat = a - t.sent_cycle;
  $display("latency req_to_arvalid=%0d target<=6 (%s)", lat, req_op_name(op));
  check(a >= 0 && lat <= 6, $sformatf("%s REQ to ARVALID %0d cycles, target 6", req_op_name(op),
                                      lat));
endtask

// idle for 100 cycles with every output credit held
task wait_idle_credits();
  int calm = 0;
  int n = 0;
  while (calm < 100 && n < 5000) begin
    step(1);
    n++;
    if (env.all_idle() && env.icn.crd_out[CH_RSP] == 15 && env.icn.crd_out[CH_SNP] == 15 &&
        env.icn.crd_out[CH_DAT] == 15)
      calm++;
    else calm = 0;
  end
  check(calm >= 100, "slice idle with every output credit held");
endtask

task test_lat_unloaded();
  int lat;
  bring_up();
  lat_case(`MHN_OP_READ_SHARED, fresh_line(), lat);
  lat_case(`MHN_OP_READ_NO_SNP, fresh_nosnp_line(), lat);
endtask

// CORNER: ReadOnceMakeInvalid drops dirty data while a ReadShared waits
task test_corner_romi_dirty();
  mhn_txn t1;
  mhn_txn t2;
  laddr_t l;
  line_t v;
  line_t old;
  bring_up();
  l = fresh_line();
  old = mem_line(l);
  own_dirty(1, l, v);
  t1 = env.agents[16].issue(`MHN_OP_READ_ONCE_MAKE_INV, pa_of(l));
  step(1);
  t2 = env.agents[2].issue(`MHN_OP_READ_SHARED, pa_of(l));
  wait_done(t1);
  wait_done(t2);
  check(t1.sent_cycle < t2.sent_cycle, "ReadOnceMakeInvalid reached the port first");
  expect_data(t1, v, "ReadOnceMakeInvalid gets the dirty data");
  expect_data(t2, old, "the waiting ReadShared gets the data from before the discarded writes");
  expect_state(1, l, ST_I, "owner invalidated");
  mem_settle();
  check(env.mem.writes_to(l) == 0, "discarded dirty data never written");
  drain();
  check_memory();
endtask

// CORNER: a filter back-invalidation crosses a writeback from the same node
// Twelve lines of one set fill its ways at node 0, dirty. A read of a
// thirteenth line of the set picks a victim; node 0's snoops are held while
// it sends WriteBackFull for all twelve, so the victim's writeback crosses
// the back-invalidation whichever way is chosen.
task test_corner_backinv_wb();
  mhn_txn t;
  mhn_txn wb[$];
  laddr_t set_lines[$];
  line_t vals[laddr_t];
  nid_t a_nid;
  int set = 12'h2C3;
  int n = 0;
  int since;
  bring_up();
  a_nid = cfg.slot_nid[0];
  env.add_lines(13, 0, set);
  for (int i = 0; i < 13; i++) set_lines.push_back(env.coh_lines[env.coh_lines.size() - 13 + i]);
  for (int i = 0; i < 12; i++) begin
    line_t v;
    own_dirty(0, set_lines[i], v);
    vals[set_lines[i]] = v;
  end
  env.icn.hold_node[a_nid] = 1;
  env.icn.hold_node_ch[a_nid] = 1 << CH_SNP;
  since = mhn_log::cycle;
  t = env.agents[1].issue(`MHN_OP_READ_SHARED, pa_of(set_lines[12]));
  while (snoops_pending(a_nid) == 0 && n < 1000) begin
    step(1);
    n++;
  end
  check(snoops_pending(a_nid) == 1, "one back-invalidation snoop to the holder");
  for (int i = 0; i < 12; i++) wb.push_back(env.agents[0].issue(`MHN_OP_WRITE_BACK_FULL,
                                                                 pa_of(set_lines[i])));
  step(30);
  env.icn.hold_node[a_nid] = 0;
  wait_done(t);
  foreach (wb[i]) wait_done(wb[i]);
  begin
    int n_bi = 0;
    foreach (set_lines[i]) n_bi += snoops_seen(0, `MHN_SNP_CLEAN_INVALID, set_lines[i], since);
    check(n_bi == 1, $sformatf("the holder got one SnpCleanInvalid for the victim (%0d)", n_bi));
  end
  begin
    int crossed = 0;
    foreach (wb[i]) if (wb[i].wresp == `MHN_ST_I) crossed++;
    check(crossed == 1, $sformatf("exactly one writeback crossed the back-invalidation (%0d)",
                                  crossed));
  end
  mem_settle();
  for (int i = 0; i < 12; i++)
    check(mem_line(set_lines[i]) == vals[set_lines[i]],
          $sformatf("line %0d of the set holds the writer's data in memory", i));
  drain();
  check_memory();
endtask

// CORNER: the stashee declines the DataPull
task test_corner_stash_decline();
  mhn_txn t;
  mhn_txn t2;
  laddr_t l;
  mhn_req_opts o;
  int since;
  bring_up();
  l = fresh_line();
  env.agents[1].pull_policy = 2;
  o = opts();
  o.stash_slot = 1;
  o.grp = 8'h42;
  since = mhn_log::cycle;
  t = env.agents[16].issue(`MHN_OP_STASH_ONCE_SEP_UNIQUE, pa_of(l), o);
  step(2);
  t2 = env.agents[2].issue(`MHN_OP_READ_UNIQUE, pa_of(l));
  wait_done(t);
  wait_done(t2);
  expect_snoops(1, `MHN_SNP_STASH_UNIQUE, l, since, 1, "stash snoop");
  check(t.got_comp && t.got_stashdone, "Comp and StashDone");
  check(t2.done_cycle > t.comp_cycle, "the later read completes after the stash's Comp");
  expect_state(1, l, ST_I, "stashee declined");
  check(env.mem.reads_to(l) == 1, "only the later read reads memory");
  expect_grant(t2, `MHN_ST_UC, -1, "read after the declined stash");
  expect_snoops(1, -1, l, since, 1, "stashee snooped only by the stash");
  drain();
  check_memory();
endtask

// CORNER: MakeReadUnique after the requester's shared copy was snooped away
task test_corner_mru_after_snoop();
  mhn_txn tb;
  mhn_txn ta;
  laddr_t l;
  cfg.untrusted[0] = 1;
  cfg.untrusted[1] = 1;
  env.configure_agents();
  bring_up();
  l = fresh_line();
  req(0, `MHN_OP_READ_SHARED, l, tb);
  req(1, `MHN_OP_READ_SHARED, l, tb);
  expect_state(0, l, ST_SC, "A shares");
  expect_state(1, l, ST_SC, "B shares");
  tb = env.agents[1].issue(`MHN_OP_READ_UNIQUE, pa_of(l));
  step(1);
  ta = env.agents[0].issue(`MHN_OP_MAKE_READ_UNIQUE, pa_of(l));
  wait_done(tb);
  wait_done(ta);
  check(tb.sent_cycle < ta.sent_cycle, "ReadUnique reached the port first");
  check(ta.beats == 2'b11, "MakeReadUnique after losing its copy gets CompData");
  check(ta.rresp == `MHN_ST_UC || ta.rresp == `MHN_ST_UC_PD, "and a unique grant");
  check(st_unique(env.agents[0].state(l)), "A ends unique");
  expect_state(1, l, ST_I, "B invalidated by A's request");
  drain();
  check_memory();
endtask

// CORNER: CleanSharedPersist on poisoned data
// The line is poisoned in memory in one chunk; the owner reads it, writes
// another chunk, and the persist CMO writes it back with its poison and
// completes OK.
task test_corner_csp_poison();
  mhn_txn t;
  laddr_t l;
  line_t v;
  poison_t pz;
  bring_up();
  l = fresh_line();
  env.mem.write_line(l, env.mem.read_line(l), '1, 8'b0000_0100);
  env.golden.h.delete(l);
  req(1, `MHN_OP_READ_UNIQUE, l, t);
  check(t.rpoison == 8'b0000_0100, $sformatf("poison delivered with the data (%02h)", t.rpoison));
  check(t.rresperr == `MHN_ERR_OK, "poisoned read completes OK");
  env.agents[1].store(l, env.rng.line(), byte_range_mask(48, 8));
  v = env.agents[1].line(l).data;
  req(16, `MHN_OP_CLEAN_SHARED_PERSIST, l, t);
  check(t.done && t.comp_err == `MHN_ERR_OK, "CleanSharedPersist over poison completes OK");
  mem_settle();
  pz = env.mem.read_poison(l);
  check(pz == 8'b0000_0100, $sformatf("memory keeps the poison of chunk 2 only (%02h)", pz));
  check(mem_line(l) == v, "memory holds the owner's line");
  drain();
endtask

// RACE: SNP faster than RSP, MakeUnique or CleanUnique against ReadUnique
// The single-writer check over every agent is the oracle.
task test_race_unique_snp_fast();
  mhn_txn ta;
  mhn_txn tb;
  laddr_t l;
  cfg.node_dly_min[CH_SNP] = 1;
  cfg.node_dly_max[CH_SNP] = 1;
  cfg.node_dly_min[CH_RSP] = 12;
  cfg.node_dly_max[CH_RSP] = 20;
  cfg.node_dly_min[CH_DAT] = 12;
  cfg.node_dly_max[CH_DAT] = 20;
  bring_up();
  for (int i = 0; i < 24; i++) begin
    bit [6:0] op = (i % 2) ? `MHN_OP_CLEAN_UNIQUE : `MHN_OP_MAKE_UNIQUE;
    int gap = i / 2 - 6;
    l = fresh_line();
    req(0, `MHN_OP_READ_SHARED, l, ta);
    req(1, `MHN_OP_READ_SHARED, l, ta);
    if (gap >= 0) begin
      ta = env.agents[0].issue(op, pa_of(l));
      step(gap);
      tb = env.agents[2].issue(`MHN_OP_READ_UNIQUE, pa_of(l));
    end else begin
      tb = env.agents[2].issue(`MHN_OP_READ_UNIQUE, pa_of(l));
      step(-gap);
      ta = env.agents[0].issue(op, pa_of(l));
    end
    wait_done(ta);
    wait_done(tb);
    if (st_unique(env.agents[0].state(l))) env.agents[0].store(l, env.rng.line(), '1);
    if (st_unique(env.agents[2].state(l))) env.agents[2].store(l, env.rng.line(), '1);
    step(50);
  end
  check(n_checks > 0 && mhn_log::errors == 0, "no two writers in any of the races");
  drain();
  check_memory();
endtask

// RACE: CompAck arrival swept against a same-line request, cycle by cycle
task test_race_compack_sweep();
  mhn_txn tb;
  mhn_txn tc;
  laddr_t l;
  bring_up();
  for (int d = -6; d <= 6; d++) begin
    line_t v;
    l = fresh_line();
    env.agents[0].hold_compack = 1;
    tb = env.agents[0].issue(`MHN_OP_READ_UNIQUE, pa_of(l));
    while (tb.beats != 2'b11) step(1);
    v = env.rng.line();
    env.agents[0].store(l, v, '1);
    step(10);
    if (d < 0) begin
      env.agents[0].hold_compack = 0;
      step(-d);
      tc = env.agents[1].issue(`MHN_OP_READ_SHARED, pa_of(l));
    end else begin
      tc = env.agents[1].issue(`MHN_OP_READ_SHARED, pa_of(l));
      step(d);
      env.agents[0].hold_compack = 0;
    end
    wait_done(tb);
    wait_done(tc);
    check(tc.done, $sformatf("offset %0d: the chained request completes", d));
    expect_data(tc, v, $sformatf("offset %0d: the chained read sees the store", d));
  end
  drain();
  check_memory();
endtask

// PARTIAL MERGE READ ERRORS: a read merged over SnpRespDataPtl takes the
// RespErr of its failed memory read on both beats and keeps the snoop bytes
task test_ptl_merge_read_err();
  mhn_txn t;
  laddr_t l;
  line_t v;
  bemask_t be = byte_range_mask(8, 20);
  bit [1:0] rresp[2] = '{2'b10, 2'b11};
  bit [1:0] resperr[2] = '{`MHN_ERR_DERR, `MHN_ERR_NDERR};
  int reads;
  bring_up();

  foreach (rresp[i]) begin
    l = fresh_line();
    req(0, `MHN_OP_CLEAN_UNIQUE, l, t);
    expect_state(0, l, ST_UCE, "CleanUnique from I");
    v = env.rng.line();
    env.agents[0].store(l, v, be);
    expect_state(0, l, ST_UDP, "partial store");
    env.mem.rd_err_once[l] = rresp[i];
    reads = env.mem.reads_to(l);
    req(1, `MHN_OP_READ_PREFER_UNIQUE, l, t);
    check(env.mem.reads_to(l) == reads + 1, $sformatf("RRESP %b: one memory read under the snoop bytes", rresp[i]));
    check(t.rresp == `MHN_ST_UC_PD, $sformatf("RRESP %b: the partial dirty line passed as UC_PD", rresp[i]));
    check(t.rresperr == resperr[i], $sformatf("RRESP %b: RespErr %0d on the merged line, expected %0d", rresp[i],
                                              t.rresperr, resperr[i]));
    check(merge_bytes(t.rdata, v, be) == t.rdata, $sformatf("RRESP %b: snoop bytes sent as received", rresp[i]));
    expect_state(0, l, ST_I, "owner snooped out");
    expect_state(1, l, ST_UD, "merged line kept dirty");
    // the bytes memory failed to give are now dirty in node 1
    env.golden.make_unknown(l, 1);
  end
  drain();
endtask

// POSTED WRITES: a partial posted line is never forwarded; a whole one is
task test_posted_partial_read();
  mhn_txn tw;
  mhn_txn tr;
  laddr_t l;
  mhn_req_opts o;
  line_t old;
  line_t v;
  bemask_t be = byte_range_mask(4, 8);
  bring_up();

  l = fresh_line();
  old = mem_line(l);
  v = env.rng.line();
  env.mem.hold_aw = 1;
  o = opts();
  o.has_data = 1;
  o.data = v;
  o.be = be;
  req(16, `MHN_OP_WRITE_UNIQUE_PTL, l, tw, o);
  tr = env.agents[0].issue(`MHN_OP_READ_SHARED, pa_of(l));
  step(300);
  check(!tr.done, "a read behind a partial posted write waits for its B");
  env.mem.hold_aw = 0;
  wait_done(tr);
  expect_data(tr, merge_bytes(old, v, be), "read sees the partial write merged into memory");
  begin
    int b = -1;
    foreach (env.mem.wr_log[i]) if (env.mem.wr_log[i].addr[47:6] == l) b = env.mem.wr_log[i].b_cycle;
    check(b >= 0 && tr.done_cycle > b, "the read completed after the write's B");
  end

  // a whole posted line is forwarded while its AW is still held
  l = fresh_line();
  v = env.rng.line();
  env.mem.hold_aw = 1;
  o = opts();
  o.has_data = 1;
  o.data = v;
  req(16, `MHN_OP_WRITE_UNIQUE_FULL, l, tw, o);
  req(0, `MHN_OP_READ_SHARED, l, tr, o, 1000);
  check(tr.done, "a read of a whole posted line does not wait for memory");
  expect_data(tr, v, "read takes the newest posted line");
  check(env.mem.reads_to(l) == 0, "no memory read for a forwarded posted line");
  env.mem.hold_aw = 0;
  drain();
  check_memory();
endtask

// PERSIST AGAINST WRITEBACK COLLAPSE
task test_persist_collapse();
  mhn_txn tp;
  mhn_txn tw;
  laddr_t l;
  line_t v;
  line_t w;
  mhn_req_opts o;
  int b_first = -1;
  bring_up();
  l = fresh_line();
  own_dirty(1, l, v);
  env.mem.hold_aw = 1;
  o = opts();
  o.grp = 8'h3C;
  tp = env.agents[16].issue(`MHN_OP_CLEAN_SHARED_PERSIST_SEP, pa_of(l), o);
  step(60);
  w = env.rng.line();
  o = opts();
  o.has_data = 1;
  o.data = w;
  tw = env.agents[17].issue(`MHN_OP_WRITE_UNIQUE_FULL, pa_of(l), o);
  step(100);
  check(!tp.got_persist, "Persist waits for the B");
  env.mem.hold_aw = 0;
  wait_done(tp);
  wait_done(tw);
  mem_settle();
  check(env.mem.writes_to(l) == 2, $sformatf("the persisted write was not collapsed (%0d writes)",
                                             env.mem.writes_to(l)));
  foreach (env.mem.wr_log[i])
    if (env.mem.wr_log[i].addr[47:6] == l && b_first < 0) begin
      b_first = env.mem.wr_log[i].b_cycle;
      check(env.mem.wr_log[i].data == v, "the first write carries the owner's data");
    end
  check(tp.persist_cycle > b_first, "Persist after the B of the persisted write");
  check(tp.persist_err == `MHN_ERR_OK, "Persist OK");
  check(mem_line(l) == w, "memory ends with the newer write");
  drain();
  check_memory();
endtask

// AXI ERRORS
task test_axi_errors();
  mhn_txn t;
  laddr_t l;
  line_t v;
  bit [31:0] w;
  int n;
  bring_up();
  apb_write(`MHN_REG_IRQ_ENABLE, 32'h3F);

  // read errors: SLVERR gives DERR, DECERR gives NDERR, memory unchanged
  l = fresh_line();
  env.mem.rd_err_once[l] = 2'b10;
  req(0, `MHN_OP_READ_SHARED, l, t);
  check(t.rresperr == `MHN_ERR_DERR, "RRESP SLVERR gives CompData DERR");
  req(0, `MHN_OP_EVICT, l, t);
  l = fresh_line();
  env.mem.rd_err_once[l] = 2'b11;
  req(16, `MHN_OP_READ_ONCE, l, t);
  check(t.rresperr == `MHN_ERR_NDERR, "RRESP DECERR gives CompData NDERR");
  step(100);
  drain_log();
  n = 0;
  foreach (log_recs[i]) if (log_recs[i].cls == `MHN_FC_AXI_RD_ERR && !log_recs[i].src_valid) n++;
  check(n == 2, $sformatf("AXI_RD_ERR logged once per burst (%0d)", n));

  // write error: the line is rewritten with every poison bit set
  l = fresh_line();
  own_dirty(0, l, v);
  env.mem.wr_err_once[l] = 2'b10;
  req(0, `MHN_OP_WRITE_BACK_FULL, l, t);
  env.golden.make_unknown(l, 1);
  mem_settle();
  check(env.mem.writes_to(l) == 2, "failed write followed by the poisoned rewrite");
  check(env.mem.read_poison(l) == 8'hFF, "memory line poisoned after the write error");
  apb_read(`MHN_REG_IRQ_STATUS, w);
  check(w[`MHN_IRQ_AXI_WR_ERR], "IRQ_STATUS.AXI_WR_ERR");
  check(env.p.irq, "env.p.irq raised");
  req(1, `MHN_OP_READ_SHARED, l, t);
  check(t.rpoison == 8'hFF && t.rresperr == `MHN_ERR_OK, "later read sees every chunk poisoned");

  // the rewrite fails too: AXI_WR_LOST and UNRECOVERABLE
  l = fresh_line();
  own_dirty(0, l, v);
  env.mem.wr_err_once[l] = 2'b11;
  req(0, `MHN_OP_WRITE_BACK_FULL, l, t);
  env.golden.make_unknown(l, 1);
  while (env.mem.writes_to(l) < 1) step(1);
  env.mem.wr_err_once[l] = 2'b10;
  mem_settle();
  apb_read(`MHN_REG_IRQ_STATUS, w);
  check(w[`MHN_IRQ_UNRECOVERABLE], "IRQ_STATUS.UNRECOVERABLE after the rewrite fails");
  drain_log();
  n = 0;
  foreach (log_recs[i]) if (log_recs[i].cls == `MHN_FC_AXI_WR_LOST) n++;
  check(n == 1, "AXI_WR_LOST logged");
  apb_write(`MHN_REG_IRQ_STATUS, 32'h3F);
  apb_read(`MHN_REG_IRQ_STATUS, w);
  check(w == 0, "IRQ_STATUS clears by writing ones");
  step(2);
  check(!env.p.irq, "env.p.irq low once cleared");
  drain();
endtask

// QUARANTINE OF A SILENT OWNER, AND ITS RELEASE
task test_quarantine_owner();
  mhn_txn t;
  laddr_t l;
  line_t v;
  bit [31:0] w;
  int n = 0;
  int since;
  cfg.n_cache = 4;
  bring_up();
  apb_write(`MHN_REG_IRQ_ENABLE, 32'h3F);
  l = fresh_line();
  own_dirty(1, l, v);
  env.agents[1].silent = 1;
  env.leave_checks(env.agents[1]);
  since = mhn_log::cycle;
  req(0, `MHN_OP_READ_SHARED, l, t, null, 3000);
  check(t.done && t.rpoison == 8'hFF && t.rresperr == `MHN_ERR_OK,
        "reader of a timed-out owner's line gets it with every chunk poisoned");
  check(t.done_cycle - since >= 96, "the reader waited for the snoop timeout");
  apb_read(`MHN_REG_QUAR_STATUS, w);
  check(w[1], "owner quarantined");
  apb_read(`MHN_REG_IRQ_STATUS, w);
  check(w[`MHN_IRQ_QUARANTINE], "IRQ_STATUS.QUARANTINE");
  drain_log();
  n = 0;
  foreach (log_recs[i])
    if (log_recs[i].src == cfg.slot_nid[1] && (log_recs[i].cls == `MHN_FC_SNP_TIMEOUT ||
                                                log_recs[i].cls == `MHN_FC_QUARANTINE))
      n++;
  check(n >= 2, "SNP_TIMEOUT and QUARANTINE logged against the owner");

  // its requests are now rejected
  env.agents[1].reset();
  env.agents[1].silent = 0;
  begin
    mhn_req_opts o = opts();
    o.expect_reject = 1;
    req(1, `MHN_OP_READ_SHARED, fresh_line(), t, o);
    check(t.rejected, "quarantined node's request rejected");
  end

  // release: the sweep ends, the slot leaves quarantine
  apb_write(`MHN_REG_QUAR_RELEASE, 1);
  n = 0;
  do begin
    step(200);
    apb_read(`MHN_REG_QUAR_STATUS, w);
    n += 200;
  end while (w[1] && n < 25000);
  check(!w[1], $sformatf("release done within the sweep bound (%0d cycles)", n));
  apb_read(`MHN_REG_IRQ_STATUS, w);
  check(w[`MHN_IRQ_RELEASE_DONE], "IRQ_STATUS.RELEASE_DONE");
  apb_read(`MHN_REG_NODE_FAULTS + 12'(4 * 1), w);
  check(w == 0, "NODE_FAULTS cleared by the release");
  env.agents[1].dead = 0;
  env.agents[1].faults_total = 0;
  req(2, `MHN_OP_READ_SHARED, l, t);
  check(t.rpoison == 8'hFF, "the line stays poisoned after the release");
  req(1, `MHN_OP_READ_SHARED, fresh_line(), t);
  check(t.done && !t.rejected, "the released node is served again");
  drain();
endtask

// RETRY AND PROTOCOL CREDITS
task test_retry_credit();
  mhn_txn ts[$];
  laddr_t l;
  int retries = 0;
  cfg.n_cache = 8;
  cfg.n_io = 4;
  env.configure_agents();
  bring_up();
  cfg.rd_lat = 1500;
  // many reads to distinct lines while memory is slow fill the trackers
  for (int k = 0; k < 200; k++) begin
    int s = (k % 12 < 8) ? k % 12 : 16 + k % 12 - 8;
    ts.push_back(env.agents[s].issue(s < 16 ? `MHN_OP_READ_SHARED : `MHN_OP_READ_ONCE,
                                     pa_of(fresh_line())));
    if (k % 4 == 3) step(1);
  end
  // and a burst to one line runs into the chain cap
  l = fresh_line();
  for (int s = 0; s < 8; s++) ts.push_back(env.agents[s].issue(`MHN_OP_READ_ONCE, pa_of(l)));
  step(400);
  cfg.rd_lat = 40;
  foreach (ts[i]) wait_done(ts[i], 20000);
  foreach (env.agents[i]) retries += env.agents[i].n_retry;
  check(retries > 0, $sformatf("requests were retried (%0d RetryAcks)", retries));
  check(env.max_grants_out <= 2, $sformatf("at most two grants outstanding (%0d)",
                                           env.max_grants_out));
  foreach (ts[i]) check(ts[i].done, "every retried request completed with its credit");
  drain();
  check_memory();
endtask

// RANDOM TRAFFIC
task run_random(int cycles, int hot, int lines, int nosnp_lines, int same_set = -1);
  bring_up();
  if (same_set >= 0) begin
    env.add_lines(lines, 0, same_set);
    env.add_lines(lines, 0, same_set + 1);
  end else env.add_lines(lines, 0);
  env.add_lines(nosnp_lines, 1);
  env.hot_n = hot;
  env.hot_pct = 30;
  env.traffic_on = 1;
  step(cycles);
  drain(40000);
  check_memory();
  check_lives();
  begin
    int done = 0;
    foreach (env.agents[i]) done += env.agents[i].n_done;
    mhn_log::info($sformatf("%0d requests completed", done));
    check(done > cycles / 40, "random traffic made progress");
  end
endtask

task test_rand_coh();
  cfg.node_dly_min[CH_SNP] = 1;
  cfg.node_dly_max[CH_SNP] = 2;
  cfg.node_dly_min[CH_RSP] = 2;
  cfg.node_dly_max[CH_RSP] = 10;
  run_random(20000, 6, 40, 4);
endtask

task test_rand_conflict();
  cfg.n_cache = 8;
  env.configure_agents();
  run_random(20000, 4, 20, 2, 12'h155);
endtask

task test_rand_reorder();
  cfg.reorder = 1;
  cfg.set_all_delays(1, 12);
  run_random(15000, 4, 24, 4);
endtask

task test_rand_io();
  cfg.n_cache = 3;
  cfg.n_io = 6;
  env.configure_agents();
  run_random(15000, 4, 16, 8);
endtask

// Random traffic with faulty nodes: every fault logged within 64 cycles,
// every request done within the life bound
task test_rand_faults();
  fault_knobs();
  env.configure_agents();
  bring_up();
  apb_write(`MHN_REG_QUAR_THRESHOLD, 0);
  env.add_lines(30, 0);
  env.add_lines(4, 1);
  env.traffic_on = 1;
  start_log_popper(0);
  step(20000);
  finish_fault_traffic("random faults");
endtask

task finish_fault_traffic(string what);
  drain(40000);
  step(200);
  stop_log_popper();
  drain_log();
  match_faults(what);
  check_lives();
  check_memory();
endtask

// THROUGHPUT WORKLOAD
// Warm-up 40,000 cycles from the first REQ credit, then a 40,000-cycle window
longint tput_good_beats;

// Counted from slice signals by the top module, for the throughput report only
longint perf_accepts;
longint perf_lookups;
longint perf_replays;
longint perf_redos;
longint perf_tracker_busy;  // sum over cycles of the valid tracker entries
longint perf_ar;
longint perf_r_beats;
longint perf_read_queue;  // sum over cycles of the reads queued ahead of AR
int perf_sweep_bank;  // filter bank of the set the release sweep is on

typedef struct {
  longint dat_out;
  longint good;
  longint accepts;
  longint retries;
  longint lookups;
  longint replays;
  longint redos;
  longint tracker_busy;
  longint ar;
  longint r_beats;
  longint read_queue;
  longint backinv;
  longint link_in[4];
  longint link_out[4];
} tput_counts_t;

function tput_counts_t tput_sample();
  tput_counts_t c;
  c.dat_out = env.dat_out_beats;
  c.good = env.dat_out_good;
  c.accepts = perf_accepts;
  c.retries = env.retry_count;
  c.lookups = perf_lookups;
  c.replays = perf_replays;
  c.redos = perf_redos;
  c.tracker_busy = perf_tracker_busy;
  c.ar = perf_ar;
  c.r_beats = perf_r_beats;
  c.read_queue = perf_read_queue;
  c.backinv = env.backinv_count;
  foreach (c.link_in[i]) c.link_in[i] = env.icn.n_in[i];
  foreach (c.link_out[i]) c.link_out[i] = env.icn.n_out[i];
  return c;
endfunction

// Prints the window rates and names every link above 0.9 flits a cycle
task tput_report(string name, tput_counts_t c0, tput_counts_t c1, int window);
  real w = real'(window);
  real load[7];
  string link[7] = '{"REQ in", "RSP in ack lane", "RSP in snoop lane", "SNP out", "RSP out",
                     "DAT in", "DAT out"};
  load[0] = (c1.link_in[CH_REQ] - c0.link_in[CH_REQ]) / w;
  load[1] = (c1.link_in[mhn_icn::LANE_ACK] - c0.link_in[mhn_icn::LANE_ACK]) / w;
  load[2] = (c1.link_in[mhn_icn::LANE_SNPRSP] - c0.link_in[mhn_icn::LANE_SNPRSP]) / w;
  load[3] = (c1.link_out[CH_SNP] - c0.link_out[CH_SNP]) / w;
  load[4] = (c1.link_out[CH_RSP] - c0.link_out[CH_RSP]) / w;
  load[5] = (c1.link_in[CH_DAT] - c0.link_in[CH_DAT]) / w;
  load[6] = (c1.link_out[CH_DAT] - c0.link_out[CH_DAT]) / w;
  $display("%s per cycle: requests %0.3f retries %0.3f lookups %0.3f replays %0.3f redone_lookups %0.3f back_invalidations %0.3f",
           name, (c1.accepts - c0.accepts) / w, (c1.retries - c0.retries) / w,
           (c1.lookups - c0.lookups) / w, (c1.replays - c0.replays) / w,
           (c1.redos - c0.redos) / w, (c1.backinv - c0.backinv) / w);
  $display("%s link load: req_in %0.3f rsp_ack_in %0.3f rsp_snp_in %0.3f snp_out %0.3f rsp_out %0.3f dat_in %0.3f dat_out %0.3f",
           name, load[0], load[1], load[2], load[3], load[4], load[5], load[6]);
  $display("%s memory and trackers: ar %0.3f r_beats %0.3f mean_reads_queued_before_ar %0.1f mean_tracker_entries %0.1f",
           name, (c1.ar - c0.ar) / w, (c1.r_beats - c0.r_beats) / w,
           (c1.read_queue - c0.read_queue) / w, (c1.tracker_busy - c0.tracker_busy) / w);
  foreach (load[i])
    if (load[i] > 0.9) $display("%s limit: %s at %0.3f flits a cycle", name, link[i], load[i]);
endtask

// Steps through the window and prints the mean number of requests open per
// class, and of those still waiting for a REQ link credit, so that with the
// request rate the mean time a request stays open follows (Little's law).
// It also prints the mean time from the REQ port to completion per opcode of
// the requests that completed in the window.
task tput_occupancy(string name, int window);
  longint open_read = 0;
  longint open_cmo = 0;
  longint unsent = 0;
  mhn_txn seen[mhn_txn];
  longint life_sum[int];
  int life_n[int];
  int life_long[int];
  for (int c = 0; c < window; c++) begin
    mhn_txn now_open[mhn_txn];
    step();
    foreach (env.agents[i])
      foreach (env.agents[i].out[k]) begin
        mhn_txn t = env.agents[i].out[k];
        now_open[t] = t;
        if (op_is_read(t.op)) open_read++;
        else open_cmo++;
        if (t.sent_cycle < 0) unsent++;
      end
    foreach (seen[t])
      if (!now_open.exists(t) && t.first_sent_cycle >= 0) begin
        int life = mhn_log::cycle - t.first_sent_cycle;
        life_sum[t.op] += life;
        life_n[t.op]++;
        if (life > 150) life_long[t.op]++;
      end
    seen = now_open;
  end
  $display("%s mean open: reads %0.1f cmos %0.1f waiting_for_req_credit %0.1f", name,
           real'(open_read) / window, real'(open_cmo) / window, real'(unsent) / window);
  foreach (life_n[op])
    $display("%s %s: %0d completed, mean %0.1f cycles from the REQ port, %0d over 150", name,
             req_op_name(7'(op)), life_n[op], real'(life_sum[op]) / life_n[op],
             life_long.exists(op) ? life_long[op] : 0);
endtask

task tput_run(string name, bit faults);
  tput_counts_t c0;
  tput_counts_t c1;
  real rate;
  int window = 40000;
  bit stop = 0;
  cfg.tput_max_out = 6;
  bring_up();
  if (faults) apb_write(`MHN_REG_QUAR_THRESHOLD, 0);
  env.traffic_on = 1;
  if (faults)
    fork
      begin
        int n;
        while (!stop) begin
          pop_log(n);
          quarantine_service();
        end
      end
    join_none
  while (mhn_log::cycle - env.icn.first_credit_cycle[CH_REQ] < 40000) step(100);
  c0 = tput_sample();
  tput_occupancy(name, window);
  c1 = tput_sample();
  rate = real'(c1.dat_out - c0.dat_out) / window;
  tput_good_beats = c1.good - c0.good;
  $display("%s dat_out_beats_per_cycle=%0.3f target>=0.90 (make test)", name, rate);
  $display("%s good_models_dat_out_beats=%0d", name, tput_good_beats);
  $display("%s models 0 to 11: %0.3f DAT-out beats a cycle over %0d cycles (make test)", name,
           real'(tput_good_beats) / window, window);
  tput_report(name, c0, c1, window);
  if (!faults) check(rate >= 0.9, $sformatf("DAT-out %0.3f beats a cycle, target 0.9", rate));
  env.traffic_on = 0;
  wait_quiet(40000);
  stop = 1;
  step(200);
  if (faults) drain_log();
  check_lives();
endtask

// Resets a quarantined faulty model and releases it
task quarantine_service();
  bit [31:0] w;
  apb_read(`MHN_REG_QUAR_STATUS, w);
  for (int s = 0; s < 16; s++) begin
    if (!w[s]) continue;
    if (!env.agents[s].awaiting_release && !env.agents[s].dead)
      mhn_log::error($sformatf("slot %0d quarantined without a fault of its own", s));
    if (env.agents[s].release_asked) continue;
    env.agents[s].reset();
    env.agents[s].silent = 1;
    env.agents[s].awaiting_release = 1;
    env.agents[s].release_asked = 1;
    apb_write(`MHN_REG_QUAR_RELEASE, s);
  end
  for (int s = 0; s < 16; s++)
    if (env.agents[s].release_asked && !w[s]) begin
      env.agents[s].release_asked = 0;
      env.agents[s].silent = 0;
      env.agents[s].awaiting_release = 0;
    end
endtask

task test_tput_mixed();
  tput_run("tput_mixed", 0);
endtask

// LOG POPPER
// Reads the log while a test runs. It is stopped before the final drain,
// and the drain waits until the last pop has ended, so that no record is
// read twice or popped unread.
bit log_stop;
bit log_popper_on;

task start_log_popper(bit with_release);
  log_stop = 0;
  log_popper_on = 1;
  fork
    begin
      int n;
      while (!log_stop) begin
        pop_log(n);
        if (with_release) release_service();
        else step(1);
      end
      log_popper_on = 0;
    end
  join_none
endtask

task stop_log_popper();
  log_stop = 1;
  while (log_popper_on) step(1);
endtask

// FAULT WORKLOAD
// The throughput workload with slots 12 to 15 untrusted and faulty. A silent
// model is quarantined; the test resets it and releases it, and forces one
// silence at the start of the window so that a release sweep runs inside it.
int releases_done;
int release_done_cycle[$];

task release_service();
  bit [31:0] w;
  apb_read(`MHN_REG_QUAR_STATUS, w);
  for (int s = 0; s < 16; s++) begin
    if (!w[s]) continue;
    if (!env.agents[s].awaiting_release && !env.agents[s].dead)
      mhn_log::error($sformatf("slot %0d quarantined without a fault of its own", s));
    if (env.agents[s].release_asked) continue;
    env.agents[s].quarantined_once = 1;
    env.agents[s].reset();
    env.agents[s].silent = 1;
    env.agents[s].awaiting_release = 1;
    env.agents[s].release_asked = 1;
    apb_write(`MHN_REG_QUAR_RELEASE, s);
  end
  for (int s = 0; s < 16; s++)
    if (env.agents[s].release_asked && !w[s]) begin
      env.agents[s].release_asked = 0;
      env.agents[s].silent = 0;
      env.agents[s].awaiting_release = 0;
      releases_done++;
      release_done_cycle.push_back(mhn_log::cycle);
    end
endtask

function longint tput_reference(string key);
  string path;
  string text;
  int fd;
  longint v;
  longint found = -1;
  if (!$value$plusargs("TPUT_LOG=%s", path)) return -1;
  fd = $fopen(path, "r");
  if (fd == 0) return -1;
  while ($fgets(text, fd)) begin
    int at = key.len() + 1;
    if (text.len() > at && text.substr(0, at - 1) == {key, "="})
      if ($sscanf(text.substr(at, text.len() - 1), "%d", v) == 1) found = v;
  end
  $fclose(fd);
  return found;
endfunction

// Flits valid at the four inputs and malformed messages in the window
longint flt_flits[4];
int flt_malformed[32];
int flt_malformed_total;

// A malformed message counts once, at the port cycle of its last flit or
// at its timer's expiry, and only when it is of a kind of the workload. A
// flit refused as QUARANTINED is counted as a flit and not as malformed,
// because that class logs the state of its source, not the message.
function void count_malformed(int from, int to, int kinds[7]);
  flt_malformed_total = 0;
  foreach (flt_malformed[c]) flt_malformed[c] = 0;
  foreach (env.faults[i]) begin
    mhn_fault_rec f = env.faults[i];
    if (f.port_cycle <= from || f.port_cycle > to) continue;
    flt_malformed[f.fclass % 32]++;
    foreach (kinds[k]) if (f.fclass == kinds[k]) flt_malformed_total++;
  end
endfunction

task test_flt_mixed_1pct();
  int window = 40000;
  int w0;
  int w1;
  int forced = -1;
  longint good0;
  longint good;
  longint ref_beats;
  longint flits0[4];
  longint flits = 0;
  string lane[4] = '{"req_in", "rsp_ack_in", "rsp_snp_in", "dat_in"};
  int link[4] = '{CH_REQ, mhn_icn::LANE_ACK, mhn_icn::LANE_SNPRSP, CH_DAT};
  real share;
  int kinds[7] = '{`MHN_FC_BAD_ATTR, `MHN_FC_BAD_STASH, `MHN_FC_UNEXP_RSP, `MHN_FC_DUP_COMPACK,
                   `MHN_FC_DIRTY_CLAIM, `MHN_FC_BAD_DATAPULL, `MHN_FC_SNP_TIMEOUT};
  bring_up();
  apb_write(`MHN_REG_QUAR_THRESHOLD, 0);
  env.traffic_on = 1;
  start_log_popper(1);
  while (mhn_log::cycle - env.icn.first_credit_cycle[CH_REQ] < 40000) step(100);

  // WINDOW
  good0 = env.dat_out_good;
  w0 = mhn_log::cycle;
  foreach (link[i]) flits0[i] = env.icn.n_in[link[i]];
  // a model that is not waiting for its release goes silent early in the window
  while (forced < 0 && mhn_log::cycle - w0 < window / 4) begin
    for (int s = 12; s < 16 && forced < 0; s++)
      if (!env.agents[s].awaiting_release && !env.agents[s].release_asked && !env.agents[s].silent) forced = s;
    if (forced < 0) step(100);
  end
  check(forced >= 0, "a faulty model free to go silent in the first quarter of the window");
  if (forced >= 0) env.agents[forced].silent_next_snoop = 1;
  step(window - (mhn_log::cycle - w0));
  w1 = mhn_log::cycle;
  good = env.dat_out_good - good0;
  foreach (link[i]) begin
    flt_flits[i] = env.icn.n_in[link[i]] - flits0[i];
    flits += flt_flits[i];
  end
  $display("flt_mixed_1pct good_models_dat_out_beats=%0d", good);
  begin
    int n = 0;
    foreach (release_done_cycle[i]) if (release_done_cycle[i] > w0 && release_done_cycle[i] <= w1) n++;
    $display("flt_mixed_1pct releases completed in the window %0d, in all %0d", n, releases_done);
    check(n > 0, "a release sweep ran and completed inside the window");
  end

  // DRAIN AND CHECK
  env.traffic_on = 0;
  wait_quiet(40000);
  step(200);
  stop_log_popper();
  drain_log();

  // malformed share of the window, counted once every timer has expired
  count_malformed(w0, w1, kinds);
  share = (flits == 0) ? 0.0 : real'(flt_malformed_total) / real'(flits);
  $display("flt_mixed_1pct window flits: %s %0d %s %0d %s %0d %s %0d, in all %0d", lane[0],
           flt_flits[0], lane[1], flt_flits[1], lane[2], flt_flits[2], lane[3], flt_flits[3], flits);
  foreach (flt_malformed[c])
    if (flt_malformed[c] != 0)
      $display("flt_mixed_1pct window malformed %s %0d", fault_name(c), flt_malformed[c]);
  $display("flt_mixed_1pct malformed share %0.2f%% (%0d malformed messages of %0d flits in %0d cycles) (make test)",
           100.0 * share, flt_malformed_total, flits, w1 - w0);
  $display("flt_mixed_1pct models 0 to 11: %0.3f DAT-out beats a cycle over %0d cycles at a %0.2f%% malformed share (make test)",
           real'(good) / (w1 - w0), w1 - w0, 100.0 * share);
  check(flits > 0, "flits counted at the inputs in the window");
  check(flt_malformed_total * 100 >= flits,
        $sformatf("at least 1%% of the window's flits malformed (%0d of %0d)", flt_malformed_total, flits));

  match_faults("flt_mixed_1pct");
  begin
    int worst = 0;
    foreach (kind_worst[c]) if (kind_worst[c] > worst) worst = kind_worst[c];
    $display("flt_mixed_1pct worst fault-logging latency %0d cycles over the run's %0d faults (make test)",
             worst, env.faults.size());
  end
  foreach (kinds[k]) begin
    check(kind_injected[kinds[k]] > 0, $sformatf("fault kind %s injected", fault_name(kinds[k])));
    check(flt_malformed[kinds[k]] > 0, $sformatf("fault kind %s in the window", fault_name(kinds[k])));
  end
  check_lives();
  ref_beats = tput_reference("tput_mixed good_models_dat_out_beats");
  check(ref_beats > 0, "tput_mixed figure for the good models available");
  if (ref_beats > 0) begin
    $display("flt_mixed_1pct models 0 to 11 keep %0.1f%% of their tput_mixed DAT-out beats (%0d of %0d, target 90%%) (make test)",
             100.0 * good / ref_beats, good, ref_beats);
    check(good * 10 >= ref_beats * 9,
          $sformatf("good models keep %0d of %0d DAT-out beats (at least 90%%)", good, ref_beats));
  end
endtask

// FLOODS
// Two nodes keep a malformed flit waiting on every input. Counters must
// count every fault, records (own or merged) must come within 64 cycles,
// faults without a record must add up to the overflow count, and no good
// node may be timed out or quarantined.
task flood_counters(string what, int good_slots[$]);
  bit [31:0] w;
  int per_class[32];
  int per_node[nid_t];
  foreach (env.faults[i])
    if (env.faults[i].port_cycle >= 0) begin
      per_class[env.faults[i].fclass % 32]++;
      if (env.faults[i].src_valid) per_node[env.faults[i].src]++;
    end
  for (int c = 1; c < 26; c++) begin
    apb_read(`MHN_REG_CLASS_COUNT + 12'(4 * c), w);
    if (c == `MHN_FC_AXI_WR_ERR) begin
      bit [31:0] lost;
      apb_read(`MHN_REG_CLASS_COUNT + 12'(4 * `MHN_FC_AXI_WR_LOST), lost);
      check(w + lost == per_class[c], $sformatf("%s: CLASS_COUNT AXI_WR_ERR %0d + AXI_WR_LOST %0d, B errors %0d",
                                             what, w, lost, per_class[c]));
    end else if (c != `MHN_FC_AXI_WR_LOST)
      check(w == per_class[c], $sformatf("%s: CLASS_COUNT %s %0d, sent %0d", what, fault_name(c), w,
                                         per_class[c]));
  end
  for (int s = 0; s < 32; s++) begin
    int n;
    if (!env.agents[s].active) continue;
    n = per_node.exists(env.agents[s].nid) ? per_node[env.agents[s].nid] : 0;
    apb_read(`MHN_REG_NODE_FAULTS + 12'(4 * s), w);
    check(w == n, $sformatf("%s: NODE_FAULTS of slot %0d %0d, sent %0d", what, s, w, n));
  end
  apb_read(`MHN_REG_QUAR_STATUS, w);
  foreach (good_slots[i]) check(!w[good_slots[i]], $sformatf("%s: good slot %0d not quarantined", what,
                                                          good_slots[i]));
  begin
    int bad = 0;
    foreach (log_recs[j])
      foreach (good_slots[i])
        if (log_recs[j].src_valid && log_recs[j].src == env.agents[good_slots[i]].nid) bad++;
    check(bad == 0, $sformatf("%s: no record against a good node (%0d)", what, bad));
  end
endtask

task flood_traffic_setup();
  cfg.n_cache = 6;
  cfg.n_io = 2;
  cfg.untrusted = 32'h0000_0030;
  cfg.use_stash = 0;
  cfg.issue_pct = 30;
  cfg.max_out = 4;
  env.configure_agents();
  bring_up();
  apb_write(`MHN_REG_QUAR_THRESHOLD, 0);
  env.add_lines(30, 0);
  env.add_lines(4, 1);
endtask

task test_flt_flood();
  int good[$] = '{0, 1, 2, 3, 16, 17};
  int done0 = 0;
  int done1 = 0;
  flood_traffic_setup();
  log_overflow_ok = 1;
  env.agents[4].flood = 1;
  env.agents[5].flood = 1;
  env.traffic_on = 1;
  start_log_popper(0);
  foreach (good[i]) done0 += env.agents[good[i]].n_done;
  step(5000);
  foreach (good[i]) done1 += env.agents[good[i]].n_done;
  mhn_log::info($sformatf("good nodes completed %0d requests during the flood", done1 - done0));
  check(done1 - done0 > 100, "good nodes keep traffic running during the flood");
  env.traffic_on = 0;
  wait_quiet(20000);
  step(200);
  stop_log_popper();
  drain_log();
  match_faults("flt_flood", 1);
  foreach (kind_injected[c])
    if (kind_injected[c] != 0) mhn_log::info($sformatf("flood %s %0d", fault_name(c), kind_injected[c]));
  check(kind_injected[`MHN_FC_BAD_OPCODE] > 1000 && kind_injected[`MHN_FC_UNEXP_RSP] > 2000 &&
        kind_injected[`MHN_FC_UNEXP_DAT] > 1000, "the flood reached every input");
  flood_counters("flt_flood", good);
  check_lives();
  drain();
  check_memory();
endtask

// Memory answers every access with an error for a while. Each error
// response is a fault without a source.
task test_flt_axi_flood();
  int good[$] = '{0, 1, 2, 3, 4, 5, 16, 17};
  int r0;
  int b0;
  flood_traffic_setup();
  log_overflow_ok = 1;
  env.traffic_on = 1;
  start_log_popper(0);
  step(500);
  r0 = env.mem.rd_err_cycles.size();
  b0 = env.mem.wr_err_cycles.size();
  cfg.rd_err_pm = 1000;
  cfg.wr_err_pm = 1000;
  // data written or read in the flood is not checked
  foreach (env.coh_lines[i]) env.golden.make_unknown(env.coh_lines[i], 1);
  foreach (env.nosnp_lines[i]) env.golden.make_unknown(env.nosnp_lines[i], 1);
  step(3000);
  env.traffic_on = 0;
  wait_quiet(20000);
  cfg.rd_err_pm = 0;
  cfg.wr_err_pm = 0;
  step(200);
  stop_log_popper();
  drain_log();
  foreach (env.mem.rd_err_cycles[i]) begin
    mhn_fault_rec f = new;
    f.fclass = `MHN_FC_AXI_RD_ERR;
    f.src_valid = 0;
    f.timer = 1;
    f.port_cycle = env.mem.rd_err_cycles[i];
    env.faults.push_back(f);
  end
  foreach (env.mem.wr_err_cycles[i]) begin
    mhn_fault_rec f = new;
    f.fclass = `MHN_FC_AXI_WR_ERR;
    f.alt_class = `MHN_FC_AXI_WR_LOST;
    f.src_valid = 0;
    f.timer = 1;
    f.port_cycle = env.mem.wr_err_cycles[i];
    env.faults.push_back(f);
  end
  mhn_log::info($sformatf("error responses: %0d reads, %0d writes", env.mem.rd_err_cycles.size() - r0,
                          env.mem.wr_err_cycles.size() - b0));
  check(env.mem.rd_err_cycles.size() - r0 > 100 && env.mem.wr_err_cycles.size() - b0 > 20,
        "memory answered errors back to back");
  match_faults("flt_axi_flood", 1);
  flood_counters("flt_axi_flood", good);
  check_lives();
endtask

// DIRECTED CONTAINMENT TESTS
// Flits are placed on exact port cycles: a flit handed to the interconnect
// at the falling edge after cycle c is valid at the slice input in c + 2.
task wait_cycle(int c);
  while (mhn_log::cycle < c) step(1);
endtask

// First flit at a port from a cycle on; to_home 1 for slice inputs
function int port_cycle_of(bit to_home, chan_e ch, nid_t node, int opcode, int txn, int since);
  foreach (env.port_log[i]) begin
    port_rec_t r = env.port_log[i];
    if (r.cycle < since || r.to_home != to_home || r.ch != ch) continue;
    if ((to_home ? r.src : r.tgt) != node) continue;
    if (opcode >= 0 && r.opcode != opcode) continue;
    if (txn >= 0 && r.txn != txn) continue;
    return r.cycle;
  end
  return -1;
endfunction

function int last_port_cycle_of(bit to_home, chan_e ch, nid_t node, int opcode, int txn, int since);
  int c = -1;
  foreach (env.port_log[i]) begin
    port_rec_t r = env.port_log[i];
    if (r.cycle < since || r.to_home != to_home || r.ch != ch) continue;
    if ((to_home ? r.src : r.tgt) != node) continue;
    if (opcode >= 0 && r.opcode != opcode) continue;
    if (txn >= 0 && r.txn != txn) continue;
    c = r.cycle;
  end
  return c;
endfunction

function int count_port(bit to_home, chan_e ch, nid_t node, int opcode, int txn, int since);
  int n = 0;
  foreach (env.port_log[i]) begin
    port_rec_t r = env.port_log[i];
    if (r.cycle < since || r.to_home != to_home || r.ch != ch) continue;
    if ((to_home ? r.src : r.tgt) != node) continue;
    if (opcode >= 0 && r.opcode != opcode) continue;
    if (txn >= 0 && r.txn != txn) continue;
    n++;
  end
  return n;
endfunction

// Records of a class from a node, popped so far
function int records_of(int cls, nid_t src, ref log_rec_t found[$]);
  found.delete();
  foreach (log_recs[i])
    if (log_recs[i].cls == cls && log_recs[i].src_valid && log_recs[i].src == src) found.push_back(log_recs[i]);
  return found.size();
endfunction

function void expect_record(int cls, nid_t src, int port, string what);
  log_rec_t found[$];
  int n = records_of(cls, src, found);
  check(n == 1, $sformatf("%s: one %s record from %03h (%0d)", what, fault_name(cls), src, n));
  if (n != 0)
    check(found[0].cyc >= spec_cycle(port) - 1 && found[0].cyc <= spec_cycle(port) + 64,
          $sformatf("%s: %s logged %0d cycles after cycle %0d", what, fault_name(cls),
                    found[0].cyc - spec_cycle(port), spec_cycle(port)));
endfunction

function void expect_no_record(int cls, nid_t src, string what);
  log_rec_t found[$];
  check(records_of(cls, src, found) == 0, $sformatf("%s: no %s record from %03h", what,
                                                   fault_name(cls), src));
endfunction

task expect_quarantined(int slot, bit q, string what);
  bit [31:0] w;
  apb_read(`MHN_REG_QUAR_STATUS, w);
  check(w[slot] == q, $sformatf("%s: slot %0d %s", what, slot, q ? "quarantined" : "not quarantined"));
endtask

// REQ with a TgtID other than home_nid
task test_bad_tgt();
  mhn_txn t;
  mhn_req_opts o;
  laddr_t l;
  bit [31:0] w;
  int since;
  bring_up();
  env.keep_port_log = 1;
  l = fresh_line();
  o = opts();
  o.expect_reject = 1;
  o.fault_class = `MHN_FC_BAD_TGT;
  o.tgt = cfg.home_nid ^ 11'h001;
  since = mhn_log::cycle;
  req(0, `MHN_OP_READ_SHARED, l, t, o);
  check(t.rejected && t.comp_err == `MHN_ERR_NDERR && t.comp_resp == `MHN_ST_I,
        "REQ to another TgtID rejected with Comp NDERR, Resp I");
  step(100);
  check(env.mem.reads_to(l) == 0, "no memory read for the rejected request");
  expect_no_snoops(l, since, "rejected request");
  check(rx_count(0, CH_RSP, `MHN_RSP_COMP, since) == 1 && rx_count(0, CH_DAT, `MHN_DAT_COMP_DATA, since) == 0,
        "exactly one Comp and nothing else");
  drain_log();
  check(log_recs.size() == 1, $sformatf("one record (%0d)", log_recs.size()));
  if (log_recs.size() != 0) begin
    log_rec_t r = log_recs[0];
    check(r.cls == `MHN_FC_BAD_TGT, $sformatf("record class %s", fault_name(r.cls)));
    check(r.opcode == `MHN_OP_READ_SHARED && r.txn == t.txnid && r.src_valid && r.src == cfg.slot_nid[0],
          "record opcode, TxnID and source of the flit");
    check(r.addr == pa_of(l) && !r.trk_valid, "record address, no tracker");
    check(r.cyc >= spec_cycle(t.sent_cycle) && r.cyc <= spec_cycle(t.sent_cycle) + 64,
          $sformatf("logged %0d cycles after the request", r.cyc - spec_cycle(t.sent_cycle)));
  end
  apb_read(`MHN_REG_CLASS_COUNT + 12'(4 * `MHN_FC_BAD_TGT), w);
  check(w == 1, $sformatf("CLASS_COUNT of BAD_TGT is 1 (%0d)", w));
  apb_read(`MHN_REG_NODE_FAULTS, w);
  check(w == 1, $sformatf("NODE_FAULTS of the source is 1 (%0d)", w));
  req(0, `MHN_OP_READ_SHARED, l, t);
  expect_grant(t, `MHN_ST_UC, -1, "the same request to home_nid");
  drain();
  check_memory();
endtask

// Snoop answers at the SNP_TIMEOUT deadline, one cycle after it, and data
// beats that reach the port at the deadline right behind a run of other DAT
// flits, so that they wait in the DAT input queue
task test_snp_deadline();
  mhn_txn t;
  laddr_t l;
  line_t v;
  int s;
  int ans;
  int late;
  int T = 32;
  cfg.n_cache = 6;
  cfg.untrusted = 32'h0000_0008;
  env.configure_agents();
  bring_up();
  env.keep_port_log = 1;
  apb_write(`MHN_REG_SNP_TIMEOUT, T);
  apb_write(`MHN_REG_QUAR_THRESHOLD, 0);
  env.snp_timeout = T;

  // answer at the deadline: met
  l = fresh_line();
  make_state(1, l, ST_SC);
  force_ans(1, l, ST_I, 0, 0);
  env.agents[1].my_snoop_delay = T - 3;
  req(0, `MHN_OP_READ_UNIQUE, l, t);
  s = port_cycle_of(0, CH_SNP, cfg.slot_nid[1], -1, -1, t.sent_cycle);
  ans = port_cycle_of(1, CH_RSP, cfg.slot_nid[1], `MHN_RSP_SNP_RESP, -1, s);
  check(s >= 0 && ans - s == T, $sformatf("answer valid at the port %0d cycles after the snoop (stimulus %0d)", ans - s, T));
  check(t.done && !t.rejected, "ReadUnique done with the answer at the deadline");
  step(100);

  // one cycle late: timed out
  l = fresh_line();
  make_state(2, l, ST_SC);
  force_ans(2, l, ST_I, 0, 0);
  env.agents[2].my_snoop_delay = T - 2;
  env.leave_checks(env.agents[2]);
  req(0, `MHN_OP_READ_UNIQUE, l, t);
  s = port_cycle_of(0, CH_SNP, cfg.slot_nid[2], -1, -1, t.sent_cycle);
  ans = port_cycle_of(1, CH_RSP, cfg.slot_nid[2], `MHN_RSP_SNP_RESP, -1, s);
  late = s + T + 1;
  check(s >= 0 && ans - s == T + 1, $sformatf("late answer %0d cycles after the snoop (stimulus %0d)", ans - s, T + 1));
  check(t.done && !t.rejected, "ReadUnique done after the timeout");
  step(100);

  // an untrusted dirty owner's data: its last beat at the deadline, after
  // eight stray DAT flits from slot 5 on the cycles before
  l = fresh_line();
  own_dirty(3, l, v);
  force_ans(3, l, ST_I, 1, 1);
  env.agents[3].my_snoop_delay = T - 4;
  t = env.agents[0].issue(`MHN_OP_READ_UNIQUE, pa_of(l));
  s = -1;
  while (s < 0 && mhn_log::cycle < t.issue_cycle + 200) begin
    step(1);
    s = port_cycle_of(0, CH_SNP, cfg.slot_nid[3], -1, -1, t.issue_cycle);
  end
  for (int k = 0; k < 8; k++) begin
    dat_t d = '{default: 0};
    wait_cycle(s + T - 11 + k);
    d.opcode = `MHN_DAT_NON_COPY_BACK_WR_DATA;
    d.txn = txn_t'(12'hE00 + k);
    d.be = '1;
    env.agents[5].send_dat(d, 1);
  end
  wait_done(t);
  ans = last_port_cycle_of(1, CH_DAT, cfg.slot_nid[3], `MHN_DAT_SNP_RESP_DATA, -1, s);
  check(s >= 0 && ans - s == T, $sformatf("last data beat %0d cycles after the snoop (stimulus %0d)", ans - s, T));
  begin
    int busy = 0;
    foreach (env.port_log[i])
      if (env.port_log[i].to_home && env.port_log[i].ch == CH_DAT && env.port_log[i].cycle >= ans - 9 &&
          env.port_log[i].cycle <= ans)
        busy++;
    check(busy == 10, $sformatf("DAT input carried a flit in each of the 10 cycles up to the deadline (%0d)", busy));
  end
  expect_grant(t, `MHN_ST_UC_PD, -1, "ReadUnique with dirty data at the deadline");
  expect_data(t, v, "ReadUnique with dirty data at the deadline");
  step(200);
  drain_log();
  expect_no_record(`MHN_FC_SNP_TIMEOUT, cfg.slot_nid[1], "answer at the deadline");
  expect_quarantined(1, 0, "answer at the deadline");
  expect_record(`MHN_FC_SNP_TIMEOUT, cfg.slot_nid[2], late, "answer one cycle late");
  begin
    log_rec_t found[$];
    if (records_of(`MHN_FC_SNP_TIMEOUT, cfg.slot_nid[2], found) != 0)
      check(found[0].cyc >= spec_cycle(late) - 1,
            $sformatf("SNP_TIMEOUT logged in cycle %0d, the wait expired after %0d", found[0].cyc, spec_cycle(late - 1)));
  end
  expect_quarantined(2, 1, "answer one cycle late");
  expect_no_record(`MHN_FC_SNP_TIMEOUT, cfg.slot_nid[3], "data at the deadline");
  expect_quarantined(3, 0, "data at the deadline");
  env.agents[5].faults_total++;
  drain();
endtask

// The CompAck timer runs from the last CompData beat sent
task send_ack_at(int slot, mhn_txn t, int port);
  rsp_t r = '{default: 0};
  mhn_agent a = env.agents[slot];
  wait_cycle(port - 2);
  foreach (a.held_acks[i])
    if (a.held_acks[i] == t) begin
      a.held_acks.delete(i);
      break;
    end
  r.opcode = `MHN_RSP_COMP_ACK;
  r.txn = t.rdbid;
  t.compack_sent = 1;
  a.send_rsp_home(r);
  a.finish(t);
endtask

task test_compack_timer();
  mhn_txn t[2];
  int last[2];
  int A = 16;
  bring_up();
  env.keep_port_log = 1;
  apb_write(`MHN_REG_COMPACK_TIMEOUT, A);
  for (int k = 0; k < 2; k++) begin
    laddr_t l = fresh_line();
    env.agents[k].hold_compack = 1;
    t[k] = env.agents[k].issue(`MHN_OP_READ_SHARED, pa_of(l));
    while (t[k].beats != 2'b11) step(1);
    last[k] = last_port_cycle_of(0, CH_DAT, cfg.slot_nid[k], `MHN_DAT_COMP_DATA, t[k].txnid, t[k].sent_cycle);
    if (k == 1) env.leave_checks(env.agents[1]);
    send_ack_at(k, t[k], last[k] + A + k);
    env.agents[k].hold_compack = 0;
    step(10);
    check(port_cycle_of(1, CH_RSP, cfg.slot_nid[k], `MHN_RSP_COMP_ACK, -1, last[k]) == last[k] + A + k,
          $sformatf("CompAck valid %0d cycles after the last data beat", A + k));
  end
  step(100);
  drain_log();
  expect_no_record(`MHN_FC_COMPACK_TIMEOUT, cfg.slot_nid[0], "CompAck at the deadline");
  expect_quarantined(0, 0, "CompAck at the deadline");
  expect_record(`MHN_FC_COMPACK_TIMEOUT, cfg.slot_nid[1], last[1] + A + 1, "CompAck one cycle late");
  expect_quarantined(1, 1, "CompAck one cycle late");
  drain();
endtask

// The credit timer runs from the cycle PCrdGrant is valid at m_rsp
task test_credit_timer();
  mhn_txn busy[$];
  mhn_txn t[2];
  int grant[2];
  int C = 16;
  bit [31:0] w;
  laddr_t l;
  cfg.n_cache = 8;
  env.configure_agents();
  bring_up();
  env.keep_port_log = 1;
  apb_write(`MHN_REG_CREDIT_TIMEOUT, C);
  cfg.rd_lat = 600;
  l = fresh_line();
  // four entries on one line, so the next request to it is retried
  for (int s = 0; s < 4; s++) busy.push_back(env.agents[s].issue(`MHN_OP_READ_ONCE, pa_of(l)));
  step(20);
  for (int k = 0; k < 2; k++) begin
    int slot = 4 + k;
    env.agents[slot].hold_credit = 1;
    t[k] = env.agents[slot].issue(`MHN_OP_READ_ONCE, pa_of(l));
    while (env.agents[slot].pcrd[0] == 0 && mhn_log::cycle < 20000) step(1);
    grant[k] = port_cycle_of(0, CH_RSP, cfg.slot_nid[slot], `MHN_RSP_PCRD_GRANT, -1, t[k].sent_cycle);
    check(grant[k] >= 0, $sformatf("slot %0d granted a credit", slot));
    if (k == 1) env.agents[slot].faults_total++;  // its late request is rejected
    wait_cycle(grant[k] + C + k - 2);
    env.agents[slot].hold_credit = 0;
    begin
      mhn_agent a = env.agents[slot];
      a.pcrd[0]--;
      a.credit_wait.delete(0);
      a.spend_grant(t[k]);
      t[k].waiting_credit = 0;
      t[k].req.allowretry = 0;
      t[k].req.pcrdtype = 0;
      t[k].retries++;
      if (k == 1) t[k].expect_reject = 1;
      a.send_req(t[k]);
    end
    step(4);
    check(t[k].sent_cycle == grant[k] + C + k, $sformatf("credited request %0d cycles after the grant",
                                                        t[k].sent_cycle - grant[k]));
  end
  cfg.rd_lat = 40;
  foreach (busy[i]) wait_done(busy[i], 4000);
  wait_done(t[0], 4000);
  wait_done(t[1], 4000);
  check(t[0].done && !t[0].rejected, "credited request at the deadline accepted");
  check(t[1].rejected && t[1].comp_err == `MHN_ERR_NDERR, "credited request one cycle late rejected");
  step(100);
  drain_log();
  expect_no_record(`MHN_FC_CREDIT_UNUSED, cfg.slot_nid[4], "credit spent at the deadline");
  expect_quarantined(4, 0, "credit spent at the deadline");
  // an expired grant quarantines its node at once, so the late request finds it quarantined
  expect_record(`MHN_FC_CREDIT_UNUSED, cfg.slot_nid[5], grant[1] + C + 1, "credit one cycle late");
  expect_record(`MHN_FC_QUARANTINED, cfg.slot_nid[5], t[1].sent_cycle, "credit one cycle late");
  expect_no_record(`MHN_FC_NO_CREDIT, cfg.slot_nid[5], "credit one cycle late");
  expect_quarantined(5, 1, "credit one cycle late");
  env.leave_checks(env.agents[5]);
  drain();
endtask

// SNP_TIMEOUT record fields
task test_snp_timeout_record();
  mhn_txn t;
  laddr_t l;
  int s;
  bring_up();
  env.keep_port_log = 1;
  l = fresh_line();
  make_state(1, l, ST_SC);
  env.agents[1].silent = 1;
  env.leave_checks(env.agents[1]);
  req(0, `MHN_OP_READ_UNIQUE, l, t, null, 3000);
  check(t.done && !t.rejected, "ReadUnique done after the snoop timed out");
  s = port_cycle_of(0, CH_SNP, cfg.slot_nid[1], -1, -1, t.sent_cycle);
  step(100);
  drain_log();
  expect_record(`MHN_FC_SNP_TIMEOUT, cfg.slot_nid[1], s + 97, "silent sharer");
  begin
    log_rec_t found[$];
    if (records_of(`MHN_FC_SNP_TIMEOUT, cfg.slot_nid[1], found) != 0) begin
      check(found[0].trk_valid, "SNP_TIMEOUT record names its tracker entry");
      check(found[0].opcode == `MHN_OP_READ_UNIQUE, $sformatf("SNP_TIMEOUT record opcode %02h, the request's %02h",
                                                              found[0].opcode, `MHN_OP_READ_UNIQUE));
      check(found[0].txn == t.txnid, $sformatf("SNP_TIMEOUT record TxnID %03h, the requester's %03h",
                                               found[0].txn, t.txnid));
      check(found[0].addr == pa_of(l), "SNP_TIMEOUT record address is the line");
    end
  end
  drain();
endtask

// A SnpResp outside its set that also carries a DataPull
task test_two_records();
  mhn_txn t;
  laddr_t l;
  snp_ans_t a;
  int ans;
  bring_up();
  env.keep_port_log = 1;
  apb_write(`MHN_REG_QUAR_THRESHOLD, 0);
  l = fresh_line();
  make_state(1, l, ST_SC);
  a = mk_ans(ST_SC, 0, 0);  // SnpUnique must leave I
  a.pull = 1;
  a.pull_txn = 12'h0F0;
  env.agents[1].add_forced(l, a);
  env.leave_checks(env.agents[1]);
  req(0, `MHN_OP_READ_UNIQUE, l, t);
  check(t.done && (t.rresp == `MHN_ST_UC || t.rresp == `MHN_ST_UC_PD), "ReadUnique completes unique");
  ans = port_cycle_of(1, CH_RSP, cfg.slot_nid[1], `MHN_RSP_SNP_RESP, -1, t.sent_cycle);
  step(100);
  drain_log();
  expect_record(`MHN_FC_DIRTY_CLAIM, cfg.slot_nid[1], ans, "SnpResp SC to SnpUnique with DataPull");
  expect_record(`MHN_FC_BAD_DATAPULL, cfg.slot_nid[1], ans, "SnpResp SC to SnpUnique with DataPull");
  expect_quarantined(1, 0, "threshold off");
  drain();
endtask

// CompAck and write data from a source with no slot, and from a
// quarantined slot
task test_unknown_src_ack();
  mhn_txn t;
  mhn_txn tw;
  laddr_t l;
  rsp_t r;
  dat_t d;
  nid_t ghost = 11'h5A5;
  int since;
  bit [31:0] w;
  bring_up();
  env.keep_port_log = 1;
  apb_write(`MHN_REG_QUAR_THRESHOLD, 1);
  since = mhn_log::cycle;

  // a stranger's CompAck and data carry the TxnIDs of live transactions
  l = fresh_line();
  env.agents[0].hold_compack = 1;
  t = env.agents[0].issue(`MHN_OP_READ_SHARED, pa_of(l));
  while (t.beats != 2'b11) step(1);
  r = '{default: 0};
  r.tgt = cfg.home_nid;
  r.src = ghost;
  r.opcode = `MHN_RSP_COMP_ACK;
  r.txn = t.rdbid;
  env.icn.send(CH_RSP, dat_flit_t'(pack_rsp(r)), ghost, cfg.home_nid, 1, -1, null);
  env.agents[1].hold_wdata = 1;
  tw = env.agents[1].issue(`MHN_OP_WRITE_UNIQUE_FULL, pa_of(fresh_line()));
  while (!tw.got_dbid) step(1);
  d = '{default: 0};
  d.tgt = cfg.home_nid;
  d.src = ghost;
  d.opcode = `MHN_DAT_NON_COPY_BACK_WR_DATA;
  d.txn = tw.dbid;
  d.be = '1;
  env.icn.send(CH_DAT, pack_dat(d), ghost, cfg.home_nid, 1, -1, null);
  step(8);
  check(!t.done, "the stranger's CompAck does not end the transaction");
  env.agents[0].hold_compack = 0;
  env.agents[1].hold_wdata = 0;
  wait_done(t);
  wait_done(tw);
  check(tw.done && tw.comp_err == `MHN_ERR_OK, "the write completes with its own data");
  step(100);

  // slot 2 is quarantined by one fault, then sends a CompAck and data
  r = '{default: 0};
  r.opcode = `MHN_RSP_COMP_ACK;
  r.txn = 12'hF00;
  env.agents[2].send_rsp_home(r);
  step(100);
  expect_quarantined(2, 1, "threshold 1");
  env.leave_checks(env.agents[2]);
  r.txn = 12'hF01;
  env.agents[2].send_rsp_home(r);
  d = '{default: 0};
  d.opcode = `MHN_DAT_NON_COPY_BACK_WR_DATA;
  d.txn = 12'hF02;
  d.be = '1;
  env.agents[2].send_dat(d, 1);
  step(100);
  drain_log();
  begin
    log_rec_t found[$];
    int n = records_of(`MHN_FC_UNKNOWN_SRC, ghost, found);
    check(n >= 1 && n <= 2, $sformatf("UNKNOWN_SRC records for the stranger (%0d)", n));
    n = 0;
    foreach (found[i]) n += found[i].repeats + 1;
    check(n == 2, $sformatf("two UNKNOWN_SRC faults logged (%0d)", n));
    n = records_of(`MHN_FC_QUARANTINED, cfg.slot_nid[2], found);
    check(n >= 1 && n <= 2, $sformatf("QUARANTINED records for slot 2 (%0d)", n));
    n = 0;
    foreach (found[i]) n += found[i].repeats + 1;
    check(n == 2, $sformatf("two QUARANTINED faults logged (%0d)", n));
  end
  apb_read(`MHN_REG_CLASS_COUNT + 12'(4 * `MHN_FC_UNKNOWN_SRC), w);
  check(w == 2, $sformatf("CLASS_COUNT UNKNOWN_SRC 2 (%0d)", w));
  apb_read(`MHN_REG_CLASS_COUNT + 12'(4 * `MHN_FC_QUARANTINED), w);
  check(w == 2, $sformatf("CLASS_COUNT QUARANTINED 2 (%0d)", w));
  expect_quarantined(0, 0, "requester of the live transaction");
  expect_quarantined(1, 0, "writer of the live transaction");
  drain();
  check_memory();
endtask

// A trusted owner with one fault to go forwards to R; its duplicate CompAck
// quarantines it before its SnpRespFwded arrives (race), or the
// SnpRespFwded never comes (timeout). R must get exactly its one CompData,
// and R's next transaction with the same TxnID must be untouched.
task quar_fwd(bit timeout);
  mhn_txn t;
  mhn_txn tr;
  mhn_txn tn;
  laddr_t l;
  rsp_t dup;
  bit [31:0] w;
  int snp;
  int ack_port;
  string what = timeout ? "quar_fwd_timeout" : "quar_fwd_race";
  bring_up();
  env.keep_port_log = 1;
  apb_write(`MHN_REG_QUAR_THRESHOLD, 2);
  l = fresh_line();

  // O (slot 1) owns the line clean and has one counted fault
  req(1, `MHN_OP_READ_UNIQUE, l, t);
  check(t.done && t.rresp == `MHN_ST_UC, "owner holds the line UC");
  dup = '{default: 0};
  dup.opcode = `MHN_RSP_COMP_ACK;
  dup.txn = 12'hF10;
  env.agents[1].send_rsp_home(dup);
  step(50);
  apb_read(`MHN_REG_NODE_FAULTS + 12'(4 * 1), w);
  check(w == 1, $sformatf("owner has one fault to go (NODE_FAULTS %0d)", w));

  // its answer forwards to R, then a duplicate CompAck, then SnpRespFwded late
  dup.txn = t.rdbid;
  env.agents[1].before_answer.push_back(dup);
  env.agents[1].add_forced(l, mk_ans(ST_SC, 0, 0, 0, 1, `MHN_ST_SC));
  env.agents[1].answer_rsp_delay = timeout ? -1 : 70;
  env.agents[1].faults_total++;
  tr = env.agents[0].issue(`MHN_OP_READ_SHARED, pa_of(l));
  wait_done(tr, 3000);
  snp = port_cycle_of(0, CH_SNP, cfg.slot_nid[1], `MHN_SNP_SHARED_FWD, -1, tr.sent_cycle);
  check(snp >= 0, "SnpSharedFwd sent to the trusted owner");
  check(tr.done && tr.rsrc == cfg.slot_nid[1] && tr.rresp == `MHN_ST_SC, "R gets the owner's forwarded CompData");
  ack_port = port_cycle_of(1, CH_RSP, cfg.slot_nid[1], `MHN_RSP_COMP_ACK, t.rdbid, snp);
  step(40);
  expect_quarantined(1, 1, "duplicate CompAck");
  if (!timeout) begin
    int fwded;
    step(60);
    fwded = port_cycle_of(1, CH_RSP, cfg.slot_nid[1], `MHN_RSP_SNP_RESP_FWDED, -1, snp);
    check(fwded > ack_port && fwded - snp < 96, $sformatf("SnpRespFwded %0d cycles after the CompAck, before the timeout",
                                                          fwded - ack_port));
  end
  env.leave_checks(env.agents[1]);
  step(300);

  // nothing more reaches R for that TxnID, and its reuse is untouched
  check(count_port(0, CH_DAT, cfg.slot_nid[0], `MHN_DAT_COMP_DATA, tr.txnid, tr.sent_cycle) == 0,
        "the slice sends R no CompData of its own");
  check(count_port(0, CH_RSP, cfg.slot_nid[0], -1, tr.txnid, tr.sent_cycle) == 0,
        "the slice sends R no response for the finished TxnID");
  env.agents[0].next_txnid = tr.txnid;
  begin
    laddr_t other = fresh_line();
    tn = env.agents[0].issue(`MHN_OP_READ_SHARED, pa_of(other));
    wait_done(tn);
    check(tn.txnid == tr.txnid, "R reuses the TxnID");
    expect_grant(tn, `MHN_ST_UC, -1, "R's next transaction with the same TxnID");
    expect_data(tn, mem_line(other), "R's next transaction with the same TxnID");
  end
  if (timeout) begin
    mem_settle();
    req(2, `MHN_OP_READ_SHARED, l, t);
    check(t.done && t.rpoison == 8'hFF, "the line is poisoned after the forwarding snoop timed out");
    env.golden.make_unknown(l, 1);
  end
  step(100);
  drain_log();
  begin
    log_rec_t found[$];
    int n = records_of(`MHN_FC_DUP_COMPACK, cfg.slot_nid[1], found) +
        records_of(`MHN_FC_UNEXP_RSP, cfg.slot_nid[1], found);
    check(n >= 2, $sformatf("both faults of the owner logged (%0d)", n));
    check(records_of(`MHN_FC_QUARANTINE, cfg.slot_nid[1], found) == 1, "QUARANTINE logged for the owner");
    if (timeout) expect_record(`MHN_FC_SNP_TIMEOUT, cfg.slot_nid[1], snp + 97, "forwarding snoop timed out");
    else begin
      expect_no_record(`MHN_FC_SNP_TIMEOUT, cfg.slot_nid[1], "SnpRespFwded before the timeout");
      expect_no_record(`MHN_FC_QUARANTINED, cfg.slot_nid[1], "SnpRespFwded taken as the answer");
    end
  end
  drain();
endtask

// A CompAck on the snoop-response lane and a SnpResp on the acknowledgement
// lane are logged WRONG_LANE and dropped; the transactions finish on the
// copies sent on the right lanes.
task test_wrong_lane();
  mhn_txn t;
  laddr_t l;
  rsp_t r;
  int wrong_ack;
  int s;
  bit [31:0] w;
  bring_up();
  env.keep_port_log = 1;

  // CompAck on the snoop-response lane, then on its own lane
  l = fresh_line();
  env.agents[0].hold_compack = 1;
  t = env.agents[0].issue(`MHN_OP_READ_SHARED, pa_of(l));
  while (t.beats != 2'b11) step(1);
  r = '{default: 0};
  r.tgt = cfg.home_nid;
  r.src = cfg.slot_nid[0];
  r.opcode = `MHN_RSP_COMP_ACK;
  r.txn = t.rdbid;
  env.icn.send_rsp_wrong_lane(dat_flit_t'(pack_rsp(r)), r.src, r.tgt, -1);
  step(30);
  wrong_ack = port_cycle_of(1, CH_RSP, cfg.slot_nid[0], `MHN_RSP_COMP_ACK, t.rdbid, t.sent_cycle);
  check(!t.done, "CompAck on the wrong lane does not end the transaction");
  env.agents[0].hold_compack = 0;
  wait_done(t);
  expect_grant(t, `MHN_ST_UC, -1, "ReadShared acknowledged on its lane");

  // SnpResp on the acknowledgement lane, then on its own lane
  l = fresh_line();
  make_state(1, l, ST_SC);
  force_ans(1, l, ST_I, 0, 0);
  env.agents[1].wrong_lane_copy = 1;
  env.agents[1].my_snoop_delay = 4;
  req(0, `MHN_OP_READ_UNIQUE, l, t);
  s = port_cycle_of(0, CH_SNP, cfg.slot_nid[1], -1, -1, t.sent_cycle);
  check(t.done && (t.rresp == `MHN_ST_UC || t.rresp == `MHN_ST_UC_PD), "ReadUnique done on the right-lane answer");
  check(count_port(1, CH_RSP, cfg.slot_nid[1], `MHN_RSP_SNP_RESP, -1, s) == 2, "the answer went on both lanes");
  step(100);
  drain_log();
  expect_record(`MHN_FC_WRONG_LANE, cfg.slot_nid[0], wrong_ack, "CompAck on the snoop-response lane");
  expect_record(`MHN_FC_WRONG_LANE, cfg.slot_nid[1], port_cycle_of(1, CH_RSP, cfg.slot_nid[1], `MHN_RSP_SNP_RESP, -1, s),
                "SnpResp on the acknowledgement lane");
  begin
    log_rec_t found[$];
    if (records_of(`MHN_FC_WRONG_LANE, cfg.slot_nid[0], found) != 0)
      check(found[0].opcode == `MHN_RSP_COMP_ACK && found[0].txn == r.txn,
            "WRONG_LANE record shows the CompAck and its TxnID");
    if (records_of(`MHN_FC_WRONG_LANE, cfg.slot_nid[1], found) != 0)
      check(found[0].opcode == `MHN_RSP_SNP_RESP, "WRONG_LANE record shows the SnpResp");
  end
  expect_no_record(`MHN_FC_COMPACK_TIMEOUT, cfg.slot_nid[0], "requester");
  expect_no_record(`MHN_FC_SNP_TIMEOUT, cfg.slot_nid[1], "snooped node");
  expect_quarantined(0, 0, "requester");
  expect_quarantined(1, 0, "snooped node");
  apb_read(`MHN_REG_CLASS_COUNT + 12'(4 * `MHN_FC_WRONG_LANE), w);
  check(w == 2, $sformatf("CLASS_COUNT WRONG_LANE 2 (%0d)", w));
  drain();
  check_memory();
endtask

// A slow untrusted owner answers after its snoop timed out. The late data is
// dropped and logged, and the requester's next transaction with the same
// TxnID gets only its own data.
task test_late_owner();
  mhn_txn t;
  mhn_txn tn;
  laddr_t l;
  laddr_t other;
  line_t v;
  int s;
  int T = 32;
  cfg.untrusted = 32'h0000_0002;
  env.configure_agents();
  bring_up();
  env.keep_port_log = 1;
  apb_write(`MHN_REG_SNP_TIMEOUT, T);
  env.snp_timeout = T;
  l = fresh_line();
  own_dirty(1, l, v);
  force_ans(1, l, ST_I, 1, 1);
  env.agents[1].my_snoop_delay = T + 20;
  env.leave_checks(env.agents[1]);
  req(0, `MHN_OP_READ_SHARED, l, t, null, 3000);
  s = port_cycle_of(0, CH_SNP, cfg.slot_nid[1], -1, -1, t.sent_cycle);
  check(s >= 0 && t.done_cycle - s > T, "the requester waited for the snoop timeout");
  check(t.done && t.rpoison == 8'hFF && t.rresperr == `MHN_ERR_OK, "the requester gets the line with every chunk poisoned");
  env.golden.make_unknown(l, 1);

  // the same TxnID again, once the CompAck is in
  step(4);
  env.agents[0].next_txnid = t.txnid;
  other = fresh_line();
  tn = env.agents[0].issue(`MHN_OP_READ_SHARED, pa_of(other));
  wait_done(tn);
  check(tn.txnid == t.txnid, "the requester reuses the TxnID");
  step(200);
  check(port_cycle_of(1, CH_DAT, cfg.slot_nid[1], `MHN_DAT_SNP_RESP_DATA, -1, s) > s + T,
        "the owner's data arrived after the timeout");
  expect_grant(tn, `MHN_ST_UC, -1, "next transaction with the same TxnID");
  expect_data(tn, mem_line(other), "next transaction with the same TxnID");
  check(count_port(0, CH_DAT, cfg.slot_nid[0], `MHN_DAT_COMP_DATA, t.txnid, t.sent_cycle) == 4,
        "two CompData beats for each of the two transactions, none more");
  drain_log();
  expect_record(`MHN_FC_SNP_TIMEOUT, cfg.slot_nid[1], s + T + 1, "slow owner");
  begin
    log_rec_t found[$];
    int n = records_of(`MHN_FC_QUARANTINED, cfg.slot_nid[1], found);
    int m = 0;
    foreach (found[i]) m += found[i].repeats + 1;
    check(m == 2, $sformatf("both late data beats logged QUARANTINED (%0d)", m));
  end
  expect_quarantined(1, 1, "slow owner");
  drain();
endtask

// Silent requesters ahead of a good one on one line, at the longest
// timeouts the registers allow. Each takes the line unique and never sends
// its CompAck, or answers no snoop. The good requester's life and every
// life must stay within 4,096 cycles.
task test_silent_chain();
  mhn_txn ts[$];
  mhn_txn g;
  laddr_t l;
  bit [31:0] w;
  int worst = 0;
  cfg.n_cache = 9;
  cfg.untrusted = 32'h0000_01FE;
  env.configure_agents();
  bring_up();
  env.keep_port_log = 1;
  apb_write(`MHN_REG_SNP_TIMEOUT, 4095);
  apb_write(`MHN_REG_COMPACK_TIMEOUT, 4095);
  apb_read(`MHN_REG_SNP_TIMEOUT, w);
  check(w == 96, $sformatf("SNP_TIMEOUT clamped to 96 (%0d)", w));
  apb_read(`MHN_REG_COMPACK_TIMEOUT, w);
  check(w == 64, $sformatf("COMPACK_TIMEOUT clamped to 64 (%0d)", w));
  l = fresh_line();
  for (int s = 1; s <= 8; s++) begin
    env.agents[s].hold_compack = 1;
    env.agents[s].my_snoop_delay = 100000;
    env.leave_checks(env.agents[s]);
    env.agents[s].faults_total++;
    ts.push_back(env.agents[s].issue(`MHN_OP_READ_UNIQUE, pa_of(l)));
  end
  g = env.agents[0].issue(`MHN_OP_READ_UNIQUE, pa_of(l));
  wait_done(g, 5000);
  check(g.done, "the good requester completed");
  if (g.done) begin
    $display("silent_chain good requester life %0d cycles (bound 4096)", g.done_cycle - g.sent_cycle);
    check(g.done_cycle - g.first_sent_cycle <= 4096, "good requester retired within 4,096 cycles");
  end
  step(500);
  foreach (ts[i]) begin
    int end_cycle = last_port_cycle_of(0, CH_DAT, cfg.slot_nid[ts[i].slot], -1, ts[i].txnid, ts[i].first_sent_cycle);
    int e2 = last_port_cycle_of(0, CH_RSP, cfg.slot_nid[ts[i].slot], -1, ts[i].txnid, ts[i].first_sent_cycle);
    if (e2 > end_cycle) end_cycle = e2;
    if (end_cycle - ts[i].first_sent_cycle > worst) worst = end_cycle - ts[i].first_sent_cycle;
  end
  $display("silent_chain longest silent requester life to its last response %0d cycles", worst);
  check(worst > 0 && worst <= 4096, "every silent requester's entry answered within 4,096 cycles");
  foreach (ts[i]) env.agents[ts[i].slot].hold_compack = 0;
  drain();
endtask

// A chain on one line grown by credited requests while its head waits for a
// CompAck. An entry's place in the chain is read from the ports: the
// requests to the line accepted before it and not yet retired. At most five
// may be ahead of any entry when it joins.
task test_chain_credit();
  mhn_txn ts[$];
  laddr_t l;
  int worst = 0;
  int credited = 0;
  cfg.n_cache = 12;
  env.configure_agents();
  bring_up();
  for (int round = 0; round < 4; round++) begin
    mhn_txn head;
    l = fresh_line();
    env.agents[0].hold_compack = 1;
    head = env.agents[0].issue(`MHN_OP_READ_UNIQUE, pa_of(l));
    step(10);
    for (int s = 1; s < 12; s++) ts.push_back(env.agents[s].issue(`MHN_OP_READ_UNIQUE, pa_of(l)));
    step(50);
    env.agents[0].hold_compack = 0;
    wait_done(head);
    ts.push_back(head);
    foreach (ts[i]) wait_done(ts[i], 8000);
    foreach (ts[i]) begin
      int ahead = 0;
      if (!ts[i].done) continue;
      if (ts[i].retries != 0) credited++;
      foreach (ts[j])
        if (j != i && ts[j].line == ts[i].line && ts[j].sent_cycle < ts[i].sent_cycle &&
            ts[j].done_cycle + 1 > ts[i].sent_cycle)
          ahead++;
      if (ahead > worst) worst = ahead;
    end
    for (int s = 0; s < 12; s++) env.agents[s].unload("next round");
    ts.delete();
  end
  $display("chain_credit credited requests %0d, most entries ahead at join %0d (bound 5)", credited, worst);
  check(credited > 0, "credited requests joined the chain");
  check(worst <= 5, $sformatf("at most five entries ahead of an entry that joins (%0d)", worst));
  check(env.max_grants_out <= 2, $sformatf("at most two grants outstanding (%0d)", env.max_grants_out));
  drain();
endtask

// A quarantined node's lines that no lookup touched before its release are
// posted poisoned by the release sweep
task test_release_sweep_poison();
  mhn_txn t;
  laddr_t lc;
  laddr_t ld;
  line_t v;
  rsp_t r;
  bit [31:0] w;
  int n = 0;
  bring_up();
  apb_write(`MHN_REG_QUAR_THRESHOLD, 1);
  lc = fresh_line();
  ld = fresh_line();
  req(1, `MHN_OP_READ_UNIQUE, lc, t);
  check(t.rresp == `MHN_ST_UC, "node holds the first line UC clean");
  own_dirty(1, ld, v);
  env.leave_checks(env.agents[1]);
  env.agents[1].faults_total++;
  r = '{default: 0};
  r.opcode = `MHN_RSP_COMP_ACK;
  r.txn = 12'hF20;
  env.agents[1].send_rsp_home(r);
  step(100);
  expect_quarantined(1, 1, "one fault at threshold 1");
  env.agents[1].reset();
  apb_write(`MHN_REG_QUAR_RELEASE, 1);
  do begin
    step(200);
    apb_read(`MHN_REG_QUAR_STATUS, w);
    n += 200;
  end while (w[1] && n < 25000);
  check(!w[1], $sformatf("release done (%0d cycles)", n));
  env.golden.make_unknown(lc, 1);
  env.golden.make_unknown(ld, 1);
  req(2, `MHN_OP_READ_SHARED, lc, t);
  check(t.done && t.rpoison == 8'hFF, $sformatf("clean line owned at the release reads poisoned (%02h)", t.rpoison));
  req(2, `MHN_OP_READ_SHARED, ld, t);
  check(t.done && t.rpoison == 8'hFF, $sformatf("dirty line owned at the release reads poisoned (%02h)", t.rpoison));
  drain_log();
  begin
    log_rec_t found[$];
    int m = 0;
    void'(records_of(`MHN_FC_OWNER_LOST, cfg.slot_nid[1], found));
    foreach (found[i]) m += found[i].repeats + 1;
    check(m == 2, $sformatf("two OWNER_LOST faults logged against the node (%0d)", m));
  end
  drain();
endtask

// THROUGHPUT OVERLOAD AND STRIDE
// The throughput workload with eight requests outstanding per model: no
// throughput target, but no deadlock and every tracker retired in time.
task test_tput_overload();
  longint beats0;
  longint retry0;
  longint req0;
  int window = 40000;
  real rate;
  int worst = 0;
  bring_up();
  env.traffic_on = 1;
  while (mhn_log::cycle - env.icn.first_credit_cycle[CH_REQ] < 20000) step(100);
  beats0 = env.dat_out_beats;
  retry0 = env.retry_count;
  req0 = env.req_in;
  step(window);
  rate = real'(env.dat_out_beats - beats0) / window;
  foreach (env.agents[i]) if (env.agents[i].max_life_seen > worst) worst = env.agents[i].max_life_seen;
  $display("tput_overload dat_out_beats_per_cycle=%0.3f retries_per_cycle=%0.3f requests_per_cycle=%0.3f longest_life=%0d (make test)",
           rate, real'(env.retry_count - retry0) / window, real'(env.req_in - req0) / window, worst);
  check(env.dat_out_beats - beats0 > window / 10, "traffic kept moving through the window");
  env.traffic_on = 0;
  wait_quiet(40000);
  check_lives();
endtask

// Requests whose lines lie 4 KB apart, beside the same number to lines
// spread over every set. CleanShared to absent lines takes a filter lookup
// and no memory access, so the rate of accepted requests is the lookup rate
// of new requests. Reads of the same pattern follow.
task stride_phase(string what, bit stride, bit [6:0] op, int count);
  mhn_txn ts[$];
  bit [47:0] base = pa_of(fresh_line());
  int c0;
  longint acc0 = env.req_in - env.retry_count;
  step(1);
  c0 = mhn_log::cycle;
  for (int k = 0; k < count; k++) begin
    bit [47:0] a = stride ? fix_slice(base + 48'(k) * 48'h1000, cfg.slice_id) : pa_of(fresh_line());
    int s = k % 16;
    while (env.agents[s].out.num() >= 6) step(1);
    ts.push_back(env.agents[s].issue(op, a));
  end
  foreach (ts[i]) wait_done(ts[i], 20000);
  $display("stride_4k %s %s: %0d requests in %0d cycles, lookups_per_cycle=%0.3f", what, req_op_name(op),
           count, mhn_log::cycle - c0, real'(env.req_in - env.retry_count - acc0) / (mhn_log::cycle - c0));
  foreach (ts[i]) check(ts[i].done, {what, ": every request completed"});
endtask

task test_stride_4k();
  cfg.n_cache = 16;
  cfg.n_io = 0;
  env.configure_agents();
  bring_up();
  stride_phase("4 KB stride", 1, `MHN_OP_CLEAN_SHARED, 4000);
  stride_phase("spread", 0, `MHN_OP_CLEAN_SHARED, 4000);
  stride_phase("4 KB stride", 1, `MHN_OP_READ_ONCE, 2000);
  stride_phase("spread", 0, `MHN_OP_READ_ONCE, 2000);
  drain();
  check_memory();
endtask

// DISPATCH
task run_test(string name);
  case (name)
    "smoke": test_smoke();
    "read_miss": test_read_miss();
    "read_owned_trusted": read_owned(1);
    "read_owned_untrusted": read_owned(0);
    "read_sharers": test_read_sharers();
    "writebacks": test_writebacks();
    "cmos": test_cmos();
    "wb_cross_snoop": test_wb_cross_snoop();
    "chain_order": test_chain_order();
    "stash": test_stash();
    "atomics": test_atomics();
    "reject_logged": test_reject_logged();
    "lat_unloaded": test_lat_unloaded();
    "corner_romi_dirty": test_corner_romi_dirty();
    "corner_backinv_wb": test_corner_backinv_wb();
    "corner_stash_decline": test_corner_stash_decline();
    "corner_mru_after_snoop": test_corner_mru_after_snoop();
    "corner_csp_poison": test_corner_csp_poison();
    "race_unique_snp_fast": test_race_unique_snp_fast();
    "race_compack_sweep": test_race_compack_sweep();
    "posted_partial_read": test_posted_partial_read();
    "persist_collapse": test_persist_collapse();
    "axi_errors": test_axi_errors();
    "ptl_merge_read_err": test_ptl_merge_read_err();
    "quarantine_owner": test_quarantine_owner();
    "retry_credit": test_retry_credit();
    "rand_coh": test_rand_coh();
    "rand_conflict": test_rand_conflict();
    "rand_reorder": test_rand_reorder();
    "rand_io": test_rand_io();
    "rand_faults": test_rand_faults();
    "tput_mixed": test_tput_mixed();
    "flt_mixed_1pct": test_flt_mixed_1pct();
    "flt_flood": test_flt_flood();
    "flt_axi_flood": test_flt_axi_flood();
    "bad_tgt": test_bad_tgt();
    "snp_deadline": test_snp_deadline();
    "compack_timer": test_compack_timer();
    "credit_timer": test_credit_timer();
    "snp_timeout_record": test_snp_timeout_record();
    "two_records": test_two_records();
    "unknown_src_ack": test_unknown_src_ack();
    "quar_fwd_race": quar_fwd(0);
    "quar_fwd_timeout": quar_fwd(1);
    "tput_overload": test_tput_overload();
    "late_owner": test_late_owner();
    "release_sweep_poison": test_release_sweep_poison();
    "chain_credit": test_chain_credit();
    "wrong_lane": test_wrong_lane();
    "silent_chain": test_silent_chain();
    "stride_4k": test_stride_4k();
    "case": test_case_file();
    "atomic_poison": test_atomic_poison();
    default: mhn_log::error({"unknown test ", name});
  endcase
endtask

// SMOKE: one read and one writeback end to end
task test_smoke();
  mhn_txn t;
  laddr_t l;
  line_t v;
  bring_up();
  l = fresh_line();
  req(0, `MHN_OP_READ_SHARED, l, t);
  expect_grant(t, `MHN_ST_UC, -1, "ReadShared miss");
  expect_data(t, mem_line(l), "ReadShared miss");
  v = env.rng.line();
  env.agents[0].store(l, v, '1);
  req(0, `MHN_OP_WRITE_BACK_FULL, l, t);
  mem_settle();
  check(mem_line(l) == v, "WriteBackFull reaches memory");
  drain();
  check_memory();
endtask

// STIMULUS FILES
// One command a line, at a cycle counted from the end of bring-up:
//   <cycle> <slot> <Opcode> <line> [key=value ...]   request
//   <cycle> <slot> store <line> [fill=<byte>] [be=<hex>]
//   <cycle> <slot> answer <line> <state> [data=1] [pd=1] [fwd=1] [fwdresp=<Resp>]
//   <cycle> <slot> pull always|never|random
//   <cycle> <slot> hold snp|rsp|dat|off      hold flits to the node
//   <cycle> <slot> expect <line> <state>
//   <cycle> wait                            until every request is done
//   <cycle> expectmem <line>                memory holds the newest value
//   <cycle> untrusted <slot>                applied before bring-up
// A line is a name (A, B, ...) for a fresh line of this slice; S0 to S15
// are lines of one filter set. Request keys: expcompack, stash, lpid, grp,
// be, fill, bytes, off, reject.
function laddr_t case_line(string name, ref laddr_t names[string], ref int set_used);
  if (!names.exists(name)) begin
    if (name.substr(0, 0) == "S") begin
      env.add_lines(1, 0, 12'h0A5);
      names[name] = env.coh_lines[env.coh_lines.size()-1];
    end else names[name] = fresh_line();
  end
  return names[name];
endfunction

function cstate_e state_from_name(string n);
  for (int s = 0; s < 7; s++) if (st_name(cstate_e'(s)) == n) return cstate_e'(s);
  mhn_log::error({"unknown state ", n});
  return ST_I;
endfunction

function int resp_from_name(string n);
  for (int r = 0; r < 8; r++) if (resp_name(3'(r)) == n) return r;
  return 0;
endfunction

task test_case_file();
  string path;
  int fd;
  string lines[$];
  string text;
  laddr_t names[string];
  int set_used = 0;
  int t0;
  if (!$value$plusargs("CASE=%s", path)) begin
    mhn_log::error("+CASE=<file> not given");
    return;
  end
  fd = $fopen(path, "r");
  if (fd == 0) begin
    mhn_log::error({"cannot open ", path});
    return;
  end
  while ($fgets(text, fd)) lines.push_back(text);
  $fclose(fd);
  mhn_log::info($sformatf("case %s: %0d lines", path, lines.size()));

  // words of each line
  begin
    string words[$][$];
    foreach (lines[i]) begin
      string w[$];
      string cur = "";
      for (int c = 0; c < lines[i].len(); c++) begin
        byte ch = lines[i][c];
        if (ch == "#") break;
        if (ch == " " || ch == "\t" || ch == "\n" || ch == "\r") begin
          if (cur != "") w.push_back(cur);
          cur = "";
        end else cur = {cur, string'(ch)};
      end
      if (cur != "") w.push_back(cur);
      if (w.size() != 0) words.push_back(w);
    end

    foreach (words[i])
      if (words[i].size() >= 3 && words[i][1] == "untrusted") cfg.untrusted[words[i][2].atoi()] = 1;
    env.configure_agents();
    bring_up();
    t0 = mhn_log::cycle;

    foreach (words[i]) begin
      string w[$] = words[i];
      int at = w[0].atoi();
      while (mhn_log::cycle - t0 < at) step(1);
      if (w.size() < 2) continue;
      if (w[1] == "untrusted") continue;
      if (w[1] == "wait") begin
        wait_quiet();
        continue;
      end
      if (w[1] == "expectmem") begin
        laddr_t l = case_line(w[2], names, set_used);
        mem_settle();
        check(mem_line(l) == env.golden.last_value(l), {"memory holds line ", w[2]});
        continue;
      end
      begin
        int slot = w[1].atoi();
        string verb = w[2];
        mhn_agent a = env.agents[slot];
        if (verb == "store") begin
          laddr_t l = case_line(w[3], names, set_used);
          line_t v = env.rng.line();
          bemask_t be = '1;
          for (int k = 4; k < w.size(); k++) begin
            if (w[k].substr(0, 4) == "fill=") v = {64{8'(w[k].substr(5, w[k].len() - 1).atohex())}};
            if (w[k].substr(0, 2) == "be=") be = w[k].substr(3, w[k].len() - 1).atohex();
          end
          a.store(l, v, be);
        end else if (verb == "answer") begin
          laddr_t l = case_line(w[3], names, set_used);
          snp_ans_t ans = mk_ans(state_from_name(w[4]), 0, 0);
          for (int k = 5; k < w.size(); k++) begin
            if (w[k] == "data=1") ans.data = 1;
            if (w[k] == "pd=1") ans.pd = 1;
            if (w[k] == "fwd=1") ans.fwd = 1;
            if (w[k].substr(0, 7) == "fwdresp=") ans.fwd_resp = 3'(resp_from_name(w[k].substr(8, w[k].len() - 1)));
          end
          a.add_forced(l, ans);
        end else if (verb == "pull") begin
          a.pull_policy = (w[3] == "always") ? 1 : (w[3] == "never") ? 2 : 0;
        end else if (verb == "hold") begin
          a.env.icn.hold_node[a.nid] = w[3] != "off";
          a.env.icn.hold_node_ch[a.nid] = (w[3] == "snp") ? (1 << CH_SNP) : (w[3] == "rsp") ?
              (1 << CH_RSP) : (1 << CH_DAT);
        end else if (verb == "expect") begin
          laddr_t l = case_line(w[3], names, set_used);
          expect_state(slot, l, state_from_name(w[4]), {"line ", w[3]});
        end else begin
          int op = req_op_from_name(verb);
          laddr_t l = case_line(w[3], names, set_used);
          mhn_req_opts o = opts();
          int off = 0;
          if (op < 0) begin
            mhn_log::error({"unknown command ", verb});
            continue;
          end
          for (int k = 4; k < w.size(); k++) begin
            string key;
            string val;
            int eq = -1;
            for (int c = 0; c < w[k].len(); c++) if (w[k][c] == "=") eq = c;
            if (eq < 0) continue;
            key = w[k].substr(0, eq - 1);
            val = w[k].substr(eq + 1, w[k].len() - 1);
            case (key)
              "expcompack": o.expcompack = val.atoi();
              "stash": o.stash_slot = val.atoi();
              "lpid": begin
                o.lpid = 5'(val.atoi());
                o.lpid_valid = 1;
              end
              "grp": o.grp = 8'(val.atohex());
              "be": o.be = val.atohex();
              "fill": begin
                o.has_data = 1;
                o.data = {64{8'(val.atohex())}};
              end
              "bytes": o.atomic_bytes = val.atoi();
              "off": off = val.atoi();
              "operand": o.operand = 128'(val.atohex());
              "reject": o.expect_reject = val.atoi();
              default: mhn_log::error({"unknown key ", key});
            endcase
          end
          void'(a.issue(7'(op), pa_of(l) + 48'(off), o));
        end
      end
    end
  end
  wait_quiet();
  drain();
  check_memory();
endtask
// ATOMICS ON POISONED DATA
// Chunk 1 of the line is poisoned in memory. An atomic whose target lies in
// chunk 1 is not performed and answers DERR with the old line.
task test_atomic_poison();
  mhn_txn t;
  mhn_req_opts o;
  laddr_t l;
  line_t old;
  bring_up();
  l = fresh_line();
  old = env.mem.read_line(l);
  env.mem.write_line(l, old, '1, 8'b0000_0010);
  env.golden.h.delete(l);
  o = opts();
  o.atomic_bytes = 8;
  o.operand = 128'h1;
  t = env.agents[16].issue(`MHN_OP_ATOMIC_LOAD + `MHN_AOP_ADD, pa_of(l) + 48'd8, o);
  wait_done(t);
  check(t.done && !t.rejected && t.got_dbid, "AtomicLoad on a poisoned chunk completes");
  check(t.rresperr == `MHN_ERR_DERR,
        $sformatf("AtomicLoad on a poisoned chunk answers DERR (RespErr %0d)", t.rresperr));
  expect_data(t, old, "AtomicLoad on a poisoned chunk returns the old line");
  mem_settle();
  check(env.mem.read_line(l) == old, "memory line unchanged after the refused atomic");
  check(env.mem.read_poison(l) == 8'b0000_0010, "memory keeps the poison of chunk 1");
  drain();
endtask
endclass
