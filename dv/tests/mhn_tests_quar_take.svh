// TESTS OF ANSWERS AND OPERANDS TAKEN AS THEIR NODE IS QUARANTINED
class mhn_tests_quar_take extends mhn_tests_quar_wait;
  function new(mhn_cfg c);
    super.new(c);
  endfunction

// KNOBS PER TEST
function void configure_test(string name);
  super.configure_test(name);
  if (name.substr(0, 9) == "quar_take_") begin
    cfg.n_cache = 6;
    cfg.untrusted = 32'h0000_0010;
  end
endfunction

// THE QUARANTINE
// Node x shares a line with slot 5 and never answers the SnpUnique of a
// ReadUnique from slot 0. In a quiet slice nothing holds that expiry back,
// so the node is quarantined in cycle E = s + T + 1, s being the port cycle
// of its snoop. The flit under test is placed in E + d. A flit valid by
// E - 1 is shown by its idle input in E at the latest and is taken. From E
// on it is refused and logged QUARANTINED, unless it answers a forwarding
// snoop that stays open.
int take_timeout = 16;  // SNP_TIMEOUT of the quarantining snoop
laddr_t expiry_line;
int take_first;  // first log record of the round
int take_since;  // first port cycle of the round

task take_setup(int x, int T);
  early_setup();
  take_stray_ack = 0;
  take_timeout = T;
  apb_write(`MHN_REG_SNP_TIMEOUT, T);
  env.snp_timeout = T;
  if (take_cause == CAUSE_THRESHOLD) apb_write(`MHN_REG_QUAR_THRESHOLD, 1);
  if (take_cause == CAUSE_WDATA) apb_write(`MHN_REG_WDATA_TIMEOUT, take_wdata_timeout);
  expiry_line = fresh_line();
  make_state(5, expiry_line, ST_SC);
  make_state(x, expiry_line, ST_SC);
  check(env.agents[x].state(expiry_line) == ST_SC, $sformatf("slot %0d shares the line that times out", x));
  step(40);
  drain_log();
  take_first = log_recs.size();
  take_since = mhn_log::cycle;
endtask

// Starts the snoop that times out and returns its expiry cycle
task start_expiry(int x, output int e);
  int s;
  int i;
  int mark = mhn_log::cycle;
  mhn_txn t;
  env.agents[x].silent_next_snoop = 1;
  env.agents[x].faults_total++;
  t = env.agents[0].issue(`MHN_OP_READ_UNIQUE, pa_of(expiry_line));
  wait_snoop(cfg.slot_nid[x], expiry_line, mark, s, i, 200);
  check(s >= 0, $sformatf("slot %0d got the snoop that times out", x));
  e = s + take_timeout + 1;
endtask

// OTHER CAUSES
// With QUAR_THRESHOLD 1, a SnpResp to no snoop from the node, valid in
// cycle F, is UNEXP_RSP and quarantines it. The snoop answer rounds, which
// hold the snoop-response lane, send a CompAck of no transaction on the
// acknowledgement lane instead. A write data timeout of a WriteNoSnpFull
// whose data never comes quarantines the node in cycle w + WDATA_TIMEOUT + 1
// or later, w being the port cycle of its DBIDResp.
// The ports show neither quarantine cycle exactly, so for these causes the
// rounds take the verdict on each flit from the log and check that the
// outcome matches it, and a sweep checks that a flit is never taken after
// an earlier one was refused.
typedef enum int {
  CAUSE_SNOOP = 0,
  CAUSE_THRESHOLD = 1,
  CAUSE_WDATA = 2
} take_cause_e;

take_cause_e take_cause = CAUSE_SNOOP;
bit take_stray_ack;  // the threshold fault is a CompAck
int take_stray_port;
int take_stray_slot;
int take_wdata_timeout = 24;
int take_max_d = 4;  // last offset of the sweep
int take_cause_class = `MHN_FC_SNP_TIMEOUT;

function string cause_name(take_cause_e c);
  case (c)
    CAUSE_SNOOP: return "snoop timeout";
    CAUSE_THRESHOLD: return "threshold fault";
    default: return "write data timeout";
  endcase
endfunction

// Starts the round's cause and returns the cycle the offsets count from:
// the expiry cycle of a snoop timeout, the port cycle of the threshold
// fault lead cycles ahead, or the first cycle a write data wait can expire.
task start_cause(int x, int lead, output int e);
  mhn_agent a = env.agents[x];
  take_cause_class = take_cause == CAUSE_SNOOP ? `MHN_FC_SNP_TIMEOUT :
      take_cause == CAUSE_THRESHOLD ? `MHN_FC_UNEXP_RSP : `MHN_FC_WDATA_TIMEOUT;
  if (take_cause == CAUSE_SNOOP) start_expiry(x, e);
  else if (take_cause == CAUSE_THRESHOLD) begin
    env.leave_checks(a);
    a.faults_total++;
    e = mhn_log::cycle + lead;
    take_stray_port = e;
    take_stray_slot = x;
    fork
      begin
        wait_cycle(take_stray_port - 2);
        if (take_stray_ack) send_rsp_now(take_stray_slot, `MHN_RSP_COMP_ACK, txn_t'(12'hE40));
        else send_rsp_now(take_stray_slot, `MHN_RSP_SNP_RESP, txn_t'(12'hE50));
      end
    join_none
  end else begin
    mhn_req_opts o = opts();
    mhn_txn t;
    int n_wait = 0;
    int mark = mhn_log::cycle;
    env.leave_checks(a);
    a.faults_total++;
    o.has_data = 1;
    o.data = env.rng.line();
    a.hold_wdata = 1;
    t = a.issue(`MHN_OP_WRITE_NO_SNP_FULL, pa_of(fresh_nosnp_line()), o);
    while (!t.got_dbid && n_wait < 200) begin
      step(1);
      n_wait++;
    end
    e = port_cycle_of(0, CH_RSP, cfg.slot_nid[x], `MHN_RSP_DBID_RESP, t.txnid, mark);
    check(t.got_dbid && e >= 0, "the write that times out got its DBIDResp");
    e += take_wdata_timeout + 1;
    // the write stays held; its data is never sent
    a.held_wdata.delete();
    give_up(x, t);
  end
endtask

// Faults of a class from a node among the records of the round, merged
// records counted by their REPEAT
function int faults_from(int cls, nid_t src);
  int n = 0;
  for (int k = take_first; k < log_recs.size(); k++)
    if (log_recs[k].cls == cls && log_recs[k].src_valid && log_recs[k].src == src) n += 1 + log_recs[k].repeats;
  return n;
endfunction

// The round's records are the timeout and the quarantine of x, q flits of
// x refused, and lost OWNER_LOST records of x, and nothing else
task expect_round_records(string what, int x, int first_port, int last_port, int q, int lost, int q_opcode);
  nid_t n = cfg.slot_nid[x];
  int all = 0;
  int seen;
  step(100);
  drain_log();
  for (int k = take_first; k < log_recs.size(); k++) all += 1 + log_recs[k].repeats;
  check(faults_from(take_cause_class, n) == 1, $sformatf("%s: one %s of the node", what, fault_name(take_cause_class)));
  check(faults_from(`MHN_FC_QUARANTINE, n) == 1, $sformatf("%s: one QUARANTINE of the node", what));
  seen = faults_from(`MHN_FC_QUARANTINED, n);
  check(seen == q, $sformatf("%s: %0d flits logged QUARANTINED (expected %0d)", what, seen, q));
  seen = faults_from(`MHN_FC_OWNER_LOST, n);
  check(seen == lost, $sformatf("%s: %0d OWNER_LOST of the node (expected %0d)", what, seen, lost));
  check(all == 2 + q + lost, $sformatf("%s: %0d faults logged in the round (expected %0d)", what, all, 2 + q + lost));
  expect_class_count(`MHN_FC_QUARANTINED, q, what);
  for (int k = take_first; k < log_recs.size(); k++)
    if (log_recs[k].cls == `MHN_FC_QUARANTINED)
      check(log_recs[k].opcode == q_opcode && log_recs[k].cyc >= spec_cycle(first_port) &&
            log_recs[k].cyc <= spec_cycle(last_port) + 64,
            $sformatf("%s: QUARANTINED OPCODE %02h (expected %02h), CYCLE %0d within 64 cycles of the flit in %0d",
                      what, log_recs[k].opcode, q_opcode, log_recs[k].cyc, spec_cycle(last_port)));
  if (all != 2 + q + lost) show_records(what, take_first);
  expect_quarantined(x, 1, what);
endtask

// AXI writes of a line since the round began
function int line_writes(laddr_t l, output mhn_axi_wr_rec last);
  int n = 0;
  last = null;
  foreach (env.mem.wr_log[k])
    if (env.mem.wr_log[k].addr[47:6] == l && env.mem.wr_log[k].aw_cycle >= take_since) begin
      n++;
      last = env.mem.wr_log[k];
    end
  return n;
endfunction

function string offset_name(int d);
  return d < 0 ? $sformatf("%0d", d) : $sformatf("+%0d", d);
endfunction

function string verdict(bit taken);
  return taken ? "taken" : "refused";
endfunction

// The verdict of a round: from the offset for a snoop timeout, else from
// the QUARANTINED records of the node, which must then be whole flits of
// one answer from the last backwards.
int sweep_refused[string];

function int refused_in_round(int x);
  return faults_from(`MHN_FC_QUARANTINED, cfg.slot_nid[x]);
endfunction

function void note_verdict(string kind, int d, int q);
  sweep_refused[$sformatf("%s %0d", kind, d + 100)] = q;
endfunction

// After a sweep of one kind over offsets lo to hi, a later offset never has
// fewer refused flits than an earlier one
function void check_sweep(string kind, int lo, int hi);
  int prev = 0;
  int onset = hi + 1;
  for (int d = lo; d <= hi; d++) begin
    string key = $sformatf("%s %0d", kind, d + 100);
    if (!sweep_refused.exists(key)) continue;
    check(sweep_refused[key] >= prev, $sformatf("%s with the %s: %0d flits refused at %s, %0d at an earlier offset",
                                                kind, cause_name(take_cause), sweep_refused[key], offset_name(d),
                                                prev));
    if (sweep_refused[key] > 0 && onset > hi) onset = d;
    prev = sweep_refused[key];
  end
  mhn_log::info($sformatf("%s with the %s: first refusal at offset %s", kind, cause_name(take_cause),
                          onset > hi ? "none" : offset_name(onset)));
endfunction

// ATOMIC OPERAND
// Slot 2 sends an atomic on a line no node holds, and its operand beat is
// held until E + d. Taken, the atomic is performed: its response carries
// OK, the new line is written once with WUSER clear. Refused, the wait ends
// as a write data timeout without a WDATA_TIMEOUT record: the atomic is not
// performed, the response carries NDERR (CompData still returns the old
// line), and nothing is written.
bit [6:0] atomic_ops[4] = '{`MHN_OP_ATOMIC_STORE + `MHN_AOP_ADD, `MHN_OP_ATOMIC_LOAD + `MHN_AOP_EOR,
                            `MHN_OP_ATOMIC_SWAP, `MHN_OP_ATOMIC_COMPARE};

task atomic_round(bit [6:0] op, int d);
  int x = 2;
  nid_t n = cfg.slot_nid[x];
  mhn_agent a = env.agents[x];
  bit exact = take_cause == CAUSE_SNOOP;
  bit taken = d < 0;
  bit store = op_is_atomic_store(op);
  string what = $sformatf("%s operand at E%s, %s", req_op_name(op), offset_name(d), cause_name(take_cause));
  int W = `MHN_TO_WDATA_DEFAULT;
  int bytes = (op == `MHN_OP_ATOMIC_COMPARE) ? 16 : 8;
  int off = (op == `MHN_OP_ATOMIC_COMPARE) ? 32 : 8;
  mhn_req_opts o = opts();
  mhn_axi_wr_rec w;
  mhn_txn t;
  laddr_t l;
  line_t old;
  line_t pay;
  line_t result;
  bemask_t be;
  int dbid_port;
  int e;
  int p;
  int writes;
  int n_wait = 0;

  take_setup(x, 16);
  l = fresh_line();
  old = mem_line(l);
  o.atomic_bytes = bytes;
  o.operand = (op == `MHN_OP_ATOMIC_COMPARE) ? 128'(old >> (off * 8)) : 128'h0F1E_2D3C_4B5A_6978;
  o.swap = 128'hC3C3_A5A5_5A5A_3C3C;
  atomic_fill(op, off, bytes, o.operand, o.swap, pay, be);
  result = atomic_result(op, off, bytes, old, pay);
  check(result != old, $sformatf("%s: the operation changes the line", what));

  a.hold_wdata = 1;
  t = a.issue(op, pa_of(l) + 48'(off), o);
  while (!t.got_dbid && n_wait < 300) begin
    step(1);
    n_wait++;
  end
  dbid_port = port_cycle_of(0, CH_RSP, n, `MHN_RSP_DBID_RESP, t.txnid, take_since);
  check(t.got_dbid && dbid_port >= 0, $sformatf("%s: DBIDResp sent", what));
  start_cause(x, 12, e);
  check(e + take_max_d <= dbid_port + W, $sformatf("%s: the operand wait from cycle %0d runs past cycle %0d", what,
                                          dbid_port, e + take_max_d));

  // the operand beat in E + d
  wait_cycle(e + d - 2);
  foreach (a.held_wdata[k])
    if (a.held_wdata[k] == t) begin
      a.held_wdata.delete(k);
      break;
    end
  a.send_wdata(t);
  a.hold_wdata = 0;
  step(4);
  p = port_cycle_of(1, CH_DAT, n, `MHN_DAT_NON_COPY_BACK_WR_DATA, t.dbid, take_since);
  check(p == e + d, $sformatf("%s: operand valid in cycle %0d, expiry cycle %0d", what, p, e));
  mhn_log::info($sformatf("%s: DBIDResp in cycle %0d, expiry cycle %0d, operand in %0d", what, dbid_port, e, p));
  wait_done(t, 2000);
  mem_settle();
  step(100);
  drain_log();
  if (!exact) begin
    taken = refused_in_round(x) == 0;
    note_verdict(req_op_name(op), d, refused_in_round(x));
  end

  // the response
  if (store)
    check(t.got_comp && t.comp_err == (taken ? `MHN_ERR_OK : `MHN_ERR_NDERR),
          $sformatf("%s: %s, so Comp RespErr %0d (got %0d)", what, verdict(taken),
                    taken ? `MHN_ERR_OK : `MHN_ERR_NDERR, t.comp_err));
  else begin
    check(t.beats == 2'b11 && t.rresp == `MHN_ST_I && t.rresperr == (taken ? `MHN_ERR_OK : `MHN_ERR_NDERR),
          $sformatf("%s: %s, so CompData I RespErr %0d (got Resp %0d RespErr %0d)", what, verdict(taken),
                    taken ? `MHN_ERR_OK : `MHN_ERR_NDERR, t.rresp, t.rresperr));
    check(t.rdata == old && t.rpoison == 0, $sformatf("%s: CompData returns the old line", what));
    check(count_port(0, CH_DAT, n, `MHN_DAT_COMP_DATA, t.txnid, take_since) == 2,
          $sformatf("%s: one CompData of two beats", what));
  end
  check(count_port(0, CH_RSP, n, `MHN_RSP_COMP, t.txnid, take_since) == (store ? 1 : 0),
        $sformatf("%s: %s Comp", what, store ? "one" : "no"));

  // memory
  writes = line_writes(l, w);
  if (taken) begin
    check(writes == 1 && w != null && w.user == 0, $sformatf("%s: the new line written once, WUSER clear (%0d writes)",
                                                       what, writes));
    check(mem_line(l) == result && env.mem.read_poison(l) == 0, $sformatf("%s: memory holds the new line", what));
  end else begin
    check(writes == 0, $sformatf("%s: not performed, so nothing written (%0d writes)", what, writes));
    check(mem_line(l) == old && env.mem.read_poison(l) == 0, $sformatf("%s: memory holds the old line", what));
  end
  expect_round_records(what, x, p, p, taken ? 0 : 1, 0, `MHN_DAT_NON_COPY_BACK_WR_DATA);
  check(faults_from(`MHN_FC_WDATA_TIMEOUT, n) == (take_cause == CAUSE_WDATA ? 1 : 0),
        $sformatf("%s: no WDATA_TIMEOUT record of the atomic", what));

  // a later read sees the one outcome
  begin
    mhn_txn tr;
    req(16, `MHN_OP_READ_ONCE, l, tr, null, 2000);
    check(tr.done && tr.rdata == (taken ? result : old) && tr.rpoison == 0,
          $sformatf("%s: a later ReadOnce returns the %s line", what, taken ? "new" : "old"));
  end
endtask

task test_quar_take_atomic();
  for (int d = -4; d <= 4; d++) atomic_round(atomic_ops[(d + 4) % 4], d);
  foreach (atomic_ops[k]) begin
    atomic_round(atomic_ops[k], -1);
    atomic_round(atomic_ops[k], 0);
  end
  drain();
  check_memory();
endtask

// COMPACK OF A READ
// Slot 2 reads a line no node holds and holds its CompAck until E + d. A
// CompAck taken counts as received. A refused one is logged QUARANTINED,
// and the quarantine ends the wait as if the CompAck had been received.
// Either way nothing more of the wait is logged (no COMPACK_TIMEOUT), and
// the line is released. Slot 2 owns the line after its read, so a later
// ReadUnique of slot 3 finds the quarantined owner and gets the line
// poisoned, with OWNER_LOST.
bit [6:0] read_ops[3] = '{`MHN_OP_READ_SHARED, `MHN_OP_READ_UNIQUE, `MHN_OP_READ_NOT_SHARED_DIRTY};

// A later ReadUnique of slot 3 and what it finds
task later_read(string what, int x, laddr_t l, bit owned);
  mhn_txn t;
  int first = log_recs.size();
  req(3, `MHN_OP_READ_UNIQUE, l, t, null, 3000);
  check(t.done && !t.rejected && t.rresperr == `MHN_ERR_OK, $sformatf("%s: a later ReadUnique of slot 3 is served",
                                                                      what));
  check(t.rpoison == (owned ? 8'hFF : 8'h00), $sformatf("%s: it gets the line %s (poison %02h)", what,
                                                         owned ? "poisoned" : "clean", t.rpoison));
  step(100);
  drain_log();
  begin
    log_rec_t found[$];
    records_from(first, `MHN_FC_OWNER_LOST, cfg.slot_nid[x], found);
    check(found.size() == (owned ? 1 : 0) && log_recs.size() == first + (owned ? 1 : 0),
          $sformatf("%s: the later read logs %0d OWNER_LOST of the node and %0d records", what, found.size(),
                    log_recs.size() - first));
  end
  if (!t.done) give_up(3, t);
endtask

task compack_round(bit [6:0] op, int d);
  int x = 2;
  int A = `MHN_TO_COMPACK_DEFAULT;
  nid_t n = cfg.slot_nid[x];
  mhn_agent a = env.agents[x];
  bit exact = take_cause == CAUSE_SNOOP;
  bit taken = d < 0;
  string what = $sformatf("%s CompAck at E%s, %s", req_op_name(op), offset_name(d), cause_name(take_cause));
  mhn_txn t;
  laddr_t l;
  bit owned;
  int g_last;
  int e;
  int p;
  int n_wait = 0;

  take_setup(x, 16);
  l = fresh_line();
  a.hold_compack = 1;
  t = a.issue(op, pa_of(l));
  while (t.beats != 2'b11 && n_wait < 400) begin
    step(1);
    n_wait++;
  end
  g_last = last_port_cycle_of(0, CH_DAT, n, `MHN_DAT_COMP_DATA, t.txnid, take_since);
  check(t.beats == 2'b11 && g_last >= 0 && t.rresperr == `MHN_ERR_OK, $sformatf("%s: the read got its data", what));
  owned = st_owner(a.state(l));
  start_cause(x, 12, e);
  check(e + take_max_d <= g_last + A, $sformatf("%s: the CompAck wait from cycle %0d runs past cycle %0d", what,
                                       g_last, e + take_max_d));

  send_ack_at(x, t, e + d);
  a.hold_compack = 0;
  step(4);
  p = port_cycle_of(1, CH_RSP, n, `MHN_RSP_COMP_ACK, t.rdbid, take_since);
  check(p == e + d, $sformatf("%s: CompAck valid in cycle %0d, expiry cycle %0d", what, p, e));
  mhn_log::info($sformatf("%s: last CompData beat in cycle %0d, expiry cycle %0d, CompAck in %0d", what, g_last, e,
                          p));
  step(100);
  drain_log();
  if (!exact) begin
    taken = refused_in_round(x) == 0;
    note_verdict(req_op_name(op), d, refused_in_round(x));
  end
  expect_round_records(what, x, p, p, taken ? 0 : 1, 0, `MHN_RSP_COMP_ACK);
  check(faults_from(`MHN_FC_COMPACK_TIMEOUT, n) == 0 &&
        faults_from(`MHN_FC_UNEXP_RSP, n) == (take_cause == CAUSE_THRESHOLD ? 1 : 0),
        $sformatf("%s: no COMPACK_TIMEOUT and no UNEXP_RSP of the CompAck", what));
  later_read(what, x, l, owned);
endtask

task test_quar_take_compack();
  for (int d = -4; d <= 4; d++) compack_round(read_ops[(d + 4) % 3], d);
  foreach (read_ops[k]) begin
    compack_round(read_ops[k], -1);
    compack_round(read_ops[k], 0);
  end
  drain();
  check_memory();
endtask

// COMPACK OF A PULL
// Slot 2 is the stashee of a stash request from an I/O node. It pulls, and
// holds its CompAck to the pull until E + d. Taken, the CompAck ends the
// pull. Refused, it is logged QUARANTINED and the quarantine ends the pull
// as if it had been received, with no PULL_TIMEOUT. The Sep forms get
// StashDone after the CompAck taken, or after the quarantine.
bit [6:0] stash_ops[4] = '{`MHN_OP_STASH_ONCE_SEP_UNIQUE, `MHN_OP_STASH_ONCE_SHARED,
                           `MHN_OP_WRITE_UNIQUE_FULL_STASH, `MHN_OP_STASH_ONCE_SEP_SHARED};

task pull_round(bit [6:0] op, int d);
  int x = 2;
  int P = `MHN_TO_PULL_DEFAULT;
  nid_t n = cfg.slot_nid[x];
  mhn_agent a = env.agents[x];
  bit exact = take_cause == CAUSE_SNOOP;
  bit taken = d < 0;
  bit write = op == `MHN_OP_WRITE_UNIQUE_FULL_STASH;
  int r_slot = write ? 17 : 16;
  string what = $sformatf("%s pull CompAck at E%s, %s", req_op_name(op), offset_name(d), cause_name(take_cause));
  mhn_req_opts o = opts();
  mhn_axi_wr_rec w;
  mhn_txn t;
  laddr_t l;
  rsp_t ack = '{default: 0};
  bit owned;
  int g_last;
  int e;
  int p;
  int done_port;
  int n_wait = 0;

  take_setup(x, 16);
  l = fresh_line();
  o.stash_slot = x;
  o.grp = 8'h5C;
  if (write) begin
    o.has_data = 1;
    o.data = env.rng.line();
  end
  a.pull_policy = 1;
  a.hold_pull_ack = 1;
  t = env.agents[r_slot].issue(op, pa_of(l), o);
  while (a.held_pull_acks.size() == 0 && n_wait < 600) begin
    step(1);
    n_wait++;
  end
  g_last = last_port_cycle_of(0, CH_DAT, n, `MHN_DAT_COMP_DATA, -1, take_since);
  check(a.held_pull_acks.size() == 1 && g_last >= 0, $sformatf("%s: the stashee pulled and got its data", what));
  owned = st_owner(a.state(l));
  start_cause(x, 12, e);
  check(e + take_max_d <= g_last + P, $sformatf("%s: the pull wait from cycle %0d runs past cycle %0d", what,
                                       g_last, e + take_max_d));

  wait_cycle(e + d - 2);
  if (a.held_pull_acks.size() != 0) begin
    ack = a.held_pull_acks.pop_front();
    a.send_rsp_home(ack);
  end
  a.hold_pull_ack = 0;
  a.pull_policy = 0;
  step(4);
  p = port_cycle_of(1, CH_RSP, n, `MHN_RSP_COMP_ACK, ack.txn, take_since);
  check(p == e + d, $sformatf("%s: CompAck valid in cycle %0d, expiry cycle %0d", what, p, e));
  mhn_log::info($sformatf("%s: last CompData beat in cycle %0d, expiry cycle %0d, CompAck in %0d", what, g_last, e,
                          p));
  wait_done(t, 2000);
  mem_settle();
  step(100);
  drain_log();
  if (!exact) begin
    taken = refused_in_round(x) == 0;
    note_verdict(req_op_name(op), d, refused_in_round(x));
  end

  // the requester
  check(t.done && t.got_comp && t.comp_err == `MHN_ERR_OK, $sformatf("%s: the requester's Comp carries OK", what));
  if (op_is_stash_sep(op)) begin
    done_port = port_cycle_of(0, CH_RSP, cfg.slot_nid[r_slot], `MHN_RSP_STASH_DONE, t.txnid, take_since);
    check(t.got_stashdone && done_port > (taken ? p : e - 1),
          $sformatf("%s: StashDone in cycle %0d, after the %s", what, done_port,
                    taken ? "CompAck taken" : "expiry cycle"));
  end
  if (write) check(line_writes(l, w) == 0, $sformatf("%s: a pulled write stash writes nothing", what));
  expect_round_records(what, x, p, p, taken ? 0 : 1, 0, `MHN_RSP_COMP_ACK);
  check(faults_from(`MHN_FC_PULL_TIMEOUT, n) == 0 &&
        faults_from(`MHN_FC_UNEXP_RSP, n) == (take_cause == CAUSE_THRESHOLD ? 1 : 0),
        $sformatf("%s: no PULL_TIMEOUT and no UNEXP_RSP of the CompAck", what));
  later_read(what, x, l, owned);
endtask

task test_quar_take_pull();
  for (int d = -4; d <= 4; d++) pull_round(stash_ops[(d + 4) % 4], d);
  foreach (stash_ops[k]) begin
    pull_round(stash_ops[k], -1);
    pull_round(stash_ops[k], 0);
  end
  drain();
  check_memory();
endtask

// SNOOP ANSWERS
// Slot 3 sends a request for a line the node holds, after the cause has
// started, so the line's snoop is sent before the quarantine and its own
// wait runs past the last offset. The node's answer waits at the interconnect and is
// let go so that its last flit is valid in E + d, a data answer's first
// beat in E + d - 1.
//  * SnpResp I from untrusted sharer slot 4 (SnpUnique of a ReadUnique).
//    Refused, the snoop counts as Resp I, and nothing else changes.
//  * SnpResp I from untrusted owner slot 4 in UC (SnpShared of a
//    ReadShared). Taken, slot 3 gets the line from memory and nothing is
//    written. Refused, the owner's data is lost: the line is written with
//    every poison bit set, OWNER_LOST is logged, and slot 3 gets it
//    poisoned.
//  * SnpRespData I_PD from untrusted owner slot 4 in UD (SnpShared of a
//    ReadShared). Taken, the owner's data is written with WUSER clear and
//    sent to slot 3. A refused beat leaves the answer incomplete, so the
//    snoop counts as Resp I without data, with the outcome above.
//  * SnpResp I from untrusted owner slot 4 in UD to the SnpMakeInvalid of a
//    MakeUnique of slot 3 or a MakeInvalid of I/O slot 16, which discard
//    the owner's data. Either way nothing is written and no OWNER_LOST is
//    logged.
//  * SnpRespFwded I/SC and SnpRespDataFwded I_PD/SC from trusted owner
//    slot 2 (SnpSharedFwd of a ReadShared). The forwarding snoop stays open,
//    so its answer is taken in every cycle and is never QUARANTINED, and
//    PD data is written with WUSER clear.
typedef enum int {
  TAKE_RESP = 0,
  TAKE_OWNER_RESP = 1,
  TAKE_DATA = 2,
  TAKE_MAKE_UNIQUE = 3,
  TAKE_MAKE_INVALID = 4,
  TAKE_FWDED = 5,
  TAKE_DATA_FWDED = 6
} take_ans_e;

function string take_ans_name(take_ans_e k);
  case (k)
    TAKE_RESP: return "sharer SnpResp I";
    TAKE_OWNER_RESP: return "owner SnpResp I";
    TAKE_DATA: return "owner SnpRespData I_PD";
    TAKE_MAKE_UNIQUE: return "owner SnpResp I to the SnpMakeInvalid of MakeUnique";
    TAKE_MAKE_INVALID: return "owner SnpResp I to the SnpMakeInvalid of MakeInvalid";
    TAKE_FWDED: return "owner SnpRespFwded I/SC";
    default: return "owner SnpRespDataFwded I_PD/SC";
  endcase
endfunction

task snoop_round(take_ans_e kind, int d);
  bit exact = take_cause == CAUSE_SNOOP;
  bit fwd = kind >= TAKE_FWDED;
  bit data = kind == TAKE_DATA || kind == TAKE_DATA_FWDED;
  bit owner_lost = kind == TAKE_OWNER_RESP || kind == TAKE_DATA;  // when refused
  int x = fwd ? 2 : 4;
  nid_t n = cfg.slot_nid[x];
  mhn_agent a = env.agents[x];
  int link = data ? int'(CH_DAT) : mhn_icn::LANE_SNPRSP;
  int flits = data ? 2 : 1;
  int opcode = data ? (fwd ? `MHN_DAT_SNP_RESP_DATA_FWDED : `MHN_DAT_SNP_RESP_DATA) :
      (fwd ? `MHN_RSP_SNP_RESP_FWDED : `MHN_RSP_SNP_RESP);
  int refused = (fwd || d < 0) ? 0 : (data && d == 0) ? 1 : flits;
  bit [6:0] op = kind == TAKE_RESP ? `MHN_OP_READ_UNIQUE : kind == TAKE_MAKE_UNIQUE ? `MHN_OP_MAKE_UNIQUE :
      kind == TAKE_MAKE_INVALID ? `MHN_OP_MAKE_INVALID : `MHN_OP_READ_SHARED;
  bit dataless = kind == TAKE_MAKE_UNIQUE || kind == TAKE_MAKE_INVALID;
  int r_slot = kind == TAKE_MAKE_INVALID ? 16 : 3;
  string what = $sformatf("%s at E%s, %s", take_ans_name(kind), offset_name(d), cause_name(take_cause));
  bit lost;
  mhn_axi_wr_rec w;
  mhn_txn t;
  laddr_t l;
  line_t v;
  int e;
  int s;
  int i;
  int first_port;
  int last_port;
  int writes;
  int mark;
  int n_wait = 0;

  take_setup(x, exact ? 32 : 64);
  l = fresh_line();
  v = mem_line(l);
  case (kind)
    TAKE_RESP: make_state(x, l, ST_SC);
    TAKE_OWNER_RESP, TAKE_FWDED: make_state(x, l, ST_UC);
    default: begin
      make_state(x, l, ST_UD);
      v = a.line(l).data;
    end
  endcase
  if (kind == TAKE_RESP)
    check(a.state(l) == ST_SC, $sformatf("%s: the untrusted reader holds the line SC, with no owner", what));
  case (kind)
    TAKE_DATA: force_ans(x, l, ST_I, 1, 1);
    TAKE_FWDED: force_ans(x, l, ST_I, 0, 0, 1, `MHN_ST_SC);
    TAKE_DATA_FWDED: force_ans(x, l, ST_I, 1, 1, 1, `MHN_ST_SC);
    default: force_ans(x, l, ST_I, 0, 0);
  endcase
  a.my_snoop_delay = 0;
  step(40);
  drain_log();
  take_first = log_recs.size();
  take_since = mhn_log::cycle;

  // the cause, then the line's snoop, whose answer is held
  take_stray_ack = 1;
  start_cause(x, 30, e);
  mark = mhn_log::cycle;
  if (take_cause == CAUSE_SNOOP) begin
    int i5;
    int s5;
    wait_snoop(cfg.slot_nid[5], expiry_line, take_since, s5, i5, 100);
    while (answer_port(cfg.slot_nid[5], i5, s5) < 0 && n_wait < 100) begin
      step(1);
      n_wait++;
    end
  end
  env.icn.hold_home[link] = 1;
  t = env.agents[r_slot].issue(op, pa_of(l));
  wait_snoop(n, l, mark, s, i, 100);
  n_wait = 0;
  while (env.icn.home_q[link].size() < flits && n_wait < 100) begin
    step(1);
    n_wait++;
  end
  check(s >= 0 && s < e - 4 && s + take_timeout >= e + take_max_d && env.icn.home_q[link].size() == flits,
        $sformatf("%s: the line's snoop in cycle %0d, before cycle %0d, and its answer held", what, s, e - 4));

  // the answer let go, its last flit in E + d
  wait_cycle(e + d - flits - 1);
  env.icn.hold_home[link] = 0;
  step(flits + 3);
  first_port = port_cycle_of(1, data ? CH_DAT : CH_RSP, n, opcode, i, take_since);
  last_port = last_port_cycle_of(1, data ? CH_DAT : CH_RSP, n, opcode, i, take_since);
  check(last_port == e + d && first_port == e + d - flits + 1,
        $sformatf("%s: answer valid in cycles %0d to %0d, E %0d", what, first_port, last_port, e));
  mhn_log::info($sformatf("%s: line's snoop in cycle %0d, E %0d, answer in %0d to %0d", what, s, e, first_port,
                          last_port));
  a.my_snoop_delay = -1;
  wait_done(t, 3000);
  mem_settle();
  step(100);
  drain_log();
  if (!exact) begin
    refused = refused_in_round(x);
    note_verdict(take_ans_name(kind), d, refused);
    check(refused <= flits && !(fwd && refused != 0),
          $sformatf("%s: %0d flits of the answer refused", what, refused));
  end
  lost = owner_lost && refused != 0;

  // what the requester gets
  if (dataless)
    check(t.done && t.got_comp && t.comp_err == `MHN_ERR_OK, $sformatf("%s: the requester gets Comp OK", what));
  else check(t.done && !t.rejected && t.rresperr == `MHN_ERR_OK, $sformatf("%s: slot 3's read completes", what));
  if (fwd) check(t.rsrc == n && t.rresp == `MHN_ST_SC && t.rdata == v && t.rpoison == 0,
                 $sformatf("%s: slot 3 has the owner's CompData SC", what));
  else if (lost) check(t.rsrc == cfg.home_nid && t.rpoison == 8'hFF,
                       $sformatf("%s: refused, so slot 3 gets the line poisoned (poison %02h)", what, t.rpoison));
  else if (!dataless)
    check(t.rsrc == cfg.home_nid && t.rdata == v && t.rpoison == 0,
          $sformatf("%s: slot 3 gets the %s line unpoisoned (poison %02h)", what, data ? "owner's" : "memory",
                    t.rpoison));

  // memory
  writes = line_writes(l, w);
  if (lost)
    check(writes == 1 && w != null && w.user == 8'hFF && w.strb == '1 && env.mem.read_poison(l) == 8'hFF,
          $sformatf("%s: refused, so the line written once with every WUSER and WSTRB bit set (%0d writes)", what,
                    writes));
  else if (data)
    check(writes == 1 && w != null && w.user == 0 && w.data == v && mem_line(l) == v && env.mem.read_poison(l) == 0,
          $sformatf("%s: taken, so the owner's data written once with WUSER clear (%0d writes)", what, writes));
  else check(writes == 0, $sformatf("%s: nothing written (%0d writes)", what, writes));

  expect_round_records(what, x, first_port, last_port, refused, lost ? 1 : 0, opcode);
endtask

task snoop_sweep(int lo, int hi);
  int rounds[$];
  for (int kind = TAKE_RESP; kind <= TAKE_DATA_FWDED; kind++)
    for (int d = lo; d <= hi; d++) rounds.push_back(kind * 100 + d + 50);
  for (int k = rounds.size() - 1; k > 0; k--) begin
    int j = env.rng.range(0, k);
    int y = rounds[k];
    rounds[k] = rounds[j];
    rounds[j] = y;
  end
  foreach (rounds[k]) snoop_round(take_ans_e'(rounds[k] / 100), rounds[k] % 100 - 50);
  if (take_cause != CAUSE_SNOOP)
    for (int kind = TAKE_RESP; kind <= TAKE_DATA_FWDED; kind++) check_sweep(take_ans_name(take_ans_e'(kind)), lo, hi);
endtask

task test_quar_take_snoop();
  take_cause = CAUSE_SNOOP;
  snoop_sweep(-4, 4);
  drain();
  check_memory();
endtask

// The snoop answers around a write data timeout of their node
task test_quar_take_snoop_wdata();
  take_cause = CAUSE_WDATA;
  take_max_d = 8;
  snoop_sweep(-4, 8);
  drain();
  check_memory();
endtask

// Each kind of wait around a threshold fault of its node
task test_quar_take_threshold();
  take_cause = CAUSE_THRESHOLD;
  take_max_d = 12;
  for (int d = -2; d <= 12; d++) begin
    atomic_round(`MHN_OP_ATOMIC_LOAD + `MHN_AOP_EOR, d);
    compack_round(`MHN_OP_READ_UNIQUE, d);
    pull_round(`MHN_OP_STASH_ONCE_SEP_UNIQUE, d);
  end
  check_sweep(req_op_name(`MHN_OP_ATOMIC_LOAD + `MHN_AOP_EOR), -2, 12);
  check_sweep(req_op_name(`MHN_OP_READ_UNIQUE), -2, 12);
  check_sweep(req_op_name(`MHN_OP_STASH_ONCE_SEP_UNIQUE), -2, 12);
  snoop_sweep(-2, 12);
  drain();
  check_memory();
endtask

// DISPATCH
task run_test(string name);
  case (name)
    "quar_take_atomic": test_quar_take_atomic();
    "quar_take_compack": test_quar_take_compack();
    "quar_take_pull": test_quar_take_pull();
    "quar_take_snoop": test_quar_take_snoop();
    "quar_take_snoop_wdata": test_quar_take_snoop_wdata();
    "quar_take_threshold": test_quar_take_threshold();
    default: super.run_test(name);
  endcase
endtask

endclass
