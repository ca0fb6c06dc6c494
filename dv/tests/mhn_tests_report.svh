// TESTS OF RESPONSE PHASES, RESPERR AND FAULT RECORD FIELDS
class mhn_tests_report extends mhn_tests_poison;
  function new(mhn_cfg c);
    super.new(c);
  endfunction

// KNOBS PER TEST
function void configure_test(string name);
  super.configure_test(name);
  if (name == "compack_before_grant") cfg.untrusted = 32'h0000_0002;
  if (name == "axi_record_fields" || name == "fault_at_release" || name == "buffered_beat_resp_err") cfg.n_io = 4;
endfunction

// HELPERS
// First snoop of a line to a node from a cycle on: its port cycle and TxnID
function int snoop_port(nid_t node, laddr_t l, int since, output int txn);
  txn = -1;
  foreach (env.port_log[i]) begin
    port_rec_t r = env.port_log[i];
    if (r.cycle < since || r.to_home || r.ch != CH_SNP || r.tgt != node) continue;
    if (unpack_snp(snp_flit_t'(r.bits)).addr != l) continue;
    txn = r.txn;
    return r.cycle;
  end
  return -1;
endfunction

task wait_snoop(nid_t node, laddr_t l, int since, output int port, output int txn, input int limit = 1000);
  int n = 0;
  port = snoop_port(node, l, since, txn);
  while (port < 0 && n < limit) begin
    step(1);
    n++;
    port = snoop_port(node, l, since, txn);
  end
endtask

// First flit of a node's answer to snoop txn, on RSP or DAT
function int answer_port(nid_t node, int txn, int since);
  int r = port_cycle_of(1, CH_RSP, node, -1, txn, since);
  int d = port_cycle_of(1, CH_DAT, node, -1, txn, since);
  if (r < 0) return d;
  if (d < 0) return r;
  return (r < d) ? r : d;
endfunction

// First AXI read of a line accepted from a cycle on
function mhn_axi_rd_rec read_of(laddr_t l, int since);
  foreach (env.mem.rd_log[k])
    if (env.mem.rd_log[k].addr[47:6] == l && env.mem.rd_log[k].accept_cycle >= since) return env.mem.rd_log[k];
  return null;
endfunction

// The records of a class from a node popped since index first
function void records_from(int first, int cls, nid_t src, ref log_rec_t found[$]);
  found.delete();
  for (int i = first; i < log_recs.size(); i++)
    if (log_recs[i].cls == cls && log_recs[i].src_valid && log_recs[i].src == src) found.push_back(log_recs[i]);
endfunction

// COMPACK BEFORE THE GRANT
// Slot 2 is R in every case. Each case finds the entry index i from the
// first SNP (its TxnID) or from the DBIDResp, sends CompAck i on the
// acknowledgement lane in the phase named, and then lets R go on as a
// well-behaved requester, which sends its real CompAck after the grant.
typedef enum int {
  EARLY_OWNER = 0,  // the owner's non-forwarding snoop is unanswered
  EARLY_SHARERS = 1,  // snoops to sharers are unanswered
  EARLY_MEMORY = 2,  // every answer and the AXI read are out, the R beats are not
  EARLY_ANSWERS = 5,  // every answer is in, three cycles before the CompAck
  EARLY_WDATA = 3,  // a write waits for its data
  EARLY_FWD = 4  // a trusted owner forwarded, its SnpRespFwded is not in
} early_e;

int early_faults;  // UNEXP_RSP faults of slot 2 so far

task early_ack(string what, early_e phase, mhn_txn t, int snooped[$]);
  nid_t r_nid = cfg.slot_nid[2];
  int since = mhn_log::cycle;
  int first = log_recs.size();
  int s = -1;
  int i = -1;
  int ack;
  int grant;
  int acks;
  log_rec_t found[$];
  laddr_t l = t.line;

  // the entry index
  if (phase == EARLY_WDATA) begin
    wait_dbid(t);
    i = t.dbid;
    s = port_cycle_of(0, CH_RSP, r_nid, `MHN_RSP_DBID_RESP, t.txnid, since);
  end else if (phase != EARLY_FWD) wait_snoop(cfg.slot_nid[snooped[0]], l, since, s, i);
  check(phase == EARLY_FWD || i >= 0 && i < `MHN_TRK_N,
        $sformatf("%s: entry index %0d seen at the port in cycle %0d", what, i, s));

  // the early CompAck
  if (phase == EARLY_MEMORY || phase == EARLY_ANSWERS) begin
    int n = 0;
    bit all_in;
    do begin
      step(1);
      n++;
      all_in = 1;
      foreach (snooped[k]) if (answer_port(cfg.slot_nid[snooped[k]], i, since) < 0) all_in = 0;
      if (phase == EARLY_MEMORY && read_of(l, since) == null) all_in = 0;
    end while (!all_in && n < 400);
    if (phase == EARLY_MEMORY) step(4);
  end
  if (phase != EARLY_FWD && i >= 0) begin
    send_rsp_now(2, `MHN_RSP_COMP_ACK, txn_t'(i));
    step(4);
    if (phase == EARLY_WDATA) env.agents[2].hold_wdata = 0;
  end
  wait_done(t, 3000);
  if (!t.done) give_up(2, t);
  step(100);
  drain_log();

  // the phase in which the CompAck arrived
  if (phase == EARLY_FWD) begin
    int fwded;
    i = t.rdbid;
    ack = port_cycle_of(1, CH_RSP, r_nid, `MHN_RSP_COMP_ACK, i, since);
    fwded = port_cycle_of(1, CH_RSP, cfg.slot_nid[snooped[0]], `MHN_RSP_SNP_RESP_FWDED, i, since);
    check(t.done && t.rsrc == cfg.slot_nid[snooped[0]], $sformatf("%s: the owner forwarded CompData to R", what));
    check(ack >= 0 && fwded > ack, $sformatf("%s: CompAck in cycle %0d, before SnpRespFwded in cycle %0d", what, ack,
                                             fwded));
  end else begin
    ack = port_cycle_of(1, CH_RSP, r_nid, `MHN_RSP_COMP_ACK, i, since);
    check(ack > s, $sformatf("%s: early CompAck %0d in cycle %0d, after its entry showed in cycle %0d", what, i, ack,
                             s));
    if (phase == EARLY_WDATA) grant = port_cycle_of(1, CH_DAT, r_nid, -1, i, since);
    else if (op_is_read(t.op)) grant = port_cycle_of(0, CH_DAT, r_nid, `MHN_DAT_COMP_DATA, t.txnid, since);
    else grant = port_cycle_of(0, CH_RSP, r_nid, `MHN_RSP_COMP, t.txnid, since);
    check(grant < 0 || grant > ack, $sformatf("%s: CompAck in cycle %0d, before the %s in cycle %0d", what, ack,
                                             phase == EARLY_WDATA ? "write data" : "grant", grant));
    foreach (snooped[k]) begin
      int a = answer_port(cfg.slot_nid[snooped[k]], i, since);
      if (phase == EARLY_MEMORY || phase == EARLY_ANSWERS)
        check(a >= 0 && a < ack, $sformatf("%s: slot %0d answered in cycle %0d, before the CompAck", what, snooped[k],
                                          a));
      else
        check(a > ack, $sformatf("%s: slot %0d answered in cycle %0d, after the CompAck", what, snooped[k], a));
    end
    if (phase == EARLY_MEMORY) begin
      mhn_axi_rd_rec rd = read_of(l, since);
      check(rd != null && rd.accept_cycle < ack && rd.beat_cycle[0] > ack,
            $sformatf("%s: the memory read went out before the CompAck, its data came after", what));
    end
  end

  // R is served and acknowledges
  check(t.done && !t.rejected, $sformatf("%s: %s completes", what, t.describe()));
  if (phase == EARLY_WDATA)
    check(t.got_comp && t.comp_err == `MHN_ERR_OK, $sformatf("%s: the write gets Comp OK", what));
  else if (op_is_read(t.op))
    check(t.beats == 2'b11 && t.rresperr == `MHN_ERR_OK, $sformatf("%s: R gets its CompData", what));
  else check(t.got_comp && t.comp_resp == `MHN_ST_UC, $sformatf("%s: R gets Comp UC", what));
  acks = count_port(1, CH_RSP, r_nid, `MHN_RSP_COMP_ACK, i, since);
  check(acks == (phase == EARLY_FWD || phase == EARLY_WDATA ? 1 : 2),
        $sformatf("%s: %0d CompAcks %0d at the port", what, acks, i));

  // the record
  records_from(first, `MHN_FC_UNEXP_RSP, r_nid, found);
  if (phase == EARLY_FWD) begin
    check(found.size() == 0, $sformatf("%s: the CompAck is taken with no record (%0d UNEXP_RSP)", what, found.size()));
  end else begin
    early_faults++;
    check(found.size() == 1, $sformatf("%s: one UNEXP_RSP record for the early CompAck (%0d)", what, found.size()));
    foreach (found[k]) begin
      check(found[k].trk_valid && found[k].trk == i,
            $sformatf("%s: UNEXP_RSP names entry %0d (valid %0d, entry %0d)", what, i, found[k].trk_valid,
                      found[k].trk));
      check(found[k].opcode == `MHN_RSP_COMP_ACK && found[k].txn == i,
            $sformatf("%s: UNEXP_RSP shows the CompAck's opcode and TxnID (%02h, %03h)", what, found[k].opcode,
                      found[k].txn));
      check(found[k].addr == pa_of(l), $sformatf("%s: UNEXP_RSP shows the entry's line (%012h)", what,
                                                 found[k].addr));
      check(found[k].repeats == 0 && found[k].chan == 0, $sformatf("%s: UNEXP_RSP REPEAT %0d, reserved bits %0d", what,
                                                                   found[k].repeats, found[k].chan));
      check(found[k].cyc >= spec_cycle(ack) && found[k].cyc <= spec_cycle(ack) + 64,
            $sformatf("%s: UNEXP_RSP written %0d cycles after the CompAck", what, found[k].cyc - spec_cycle(ack)));
    end
  end
  records_from(first, `MHN_FC_DUP_COMPACK, r_nid, found);
  check(found.size() == 0, $sformatf("%s: no DUP_COMPACK for R's real CompAck", what));
  records_from(first, `MHN_FC_COMPACK_TIMEOUT, r_nid, found);
  check(found.size() == 0, $sformatf("%s: no COMPACK_TIMEOUT, R acknowledged its grant", what));
  expect_class_count(`MHN_FC_UNEXP_RSP, early_faults, what);
  expect_node_faults(2, early_faults, what);
  expect_quarantined(2, 0, what);

  // the line was released
  begin
    mhn_txn t2;
    req(16, `MHN_OP_READ_ONCE, l, t2, null, 2000);
    check(t2.done && !t2.rejected, $sformatf("%s: a later ReadOnce of the line is served", what));
    if (!t2.done) give_up(16, t2);
  end
endtask

// Each case starts from reset, so that a CompAck taken in the wrong phase
// leaves nothing behind for the next case.
task early_setup();
  bring_up();
  env.keep_port_log = 1;
  apb_write(`MHN_REG_QUAR_THRESHOLD, 0);
  early_faults = 0;
  for (int s = 0; s < 4; s++) begin
    env.agents[s].my_snoop_delay = -1;
    env.agents[s].answer_rsp_delay = 0;
  end
endtask

task test_compack_before_grant();
  mhn_txn t;
  laddr_t l;
  line_t v;
  int none[$];

  // the untrusted owner gets SnpShared and answers 30 cycles later
  early_setup();
  cfg.rd_lat = 150;
  l = fresh_line();
  make_state(1, l, ST_UC);
  env.agents[1].my_snoop_delay = 30;
  t = env.agents[2].issue(`MHN_OP_READ_SHARED, pa_of(l));
  early_ack("ReadShared, owner snoop open", EARLY_OWNER, t, '{1});
  check(snoops_seen(1, `MHN_SNP_SHARED, l, t.issue_cycle) == 1, "the untrusted owner got SnpShared");

  // ReadUnique, SnpUnique to two sharers
  early_setup();
  cfg.rd_lat = 40;
  l = fresh_line();
  make_state(1, l, ST_SC);
  make_state(0, l, ST_SC);
  env.agents[0].my_snoop_delay = 30;
  env.agents[1].my_snoop_delay = 30;
  t = env.agents[2].issue(`MHN_OP_READ_UNIQUE, pa_of(l));
  early_ack("ReadUnique, sharer snoops open", EARLY_SHARERS, t, '{1, 0});

  // CleanUnique and MakeUnique, one sharer snooped
  early_setup();
  l = fresh_line();
  make_state(1, l, ST_SC);
  make_state(2, l, ST_SC);
  expect_state(2, l, ST_SC, "CleanUnique setup");
  env.agents[1].my_snoop_delay = 30;
  t = env.agents[2].issue(`MHN_OP_CLEAN_UNIQUE, pa_of(l));
  early_ack("CleanUnique, sharer snoop open", EARLY_SHARERS, t, '{1});
  early_setup();
  l = fresh_line();
  make_state(1, l, ST_SC);
  env.agents[1].my_snoop_delay = 30;
  t = env.agents[2].issue(`MHN_OP_MAKE_UNIQUE, pa_of(l));
  early_ack("MakeUnique, sharer snoop open", EARLY_SHARERS, t, '{1});

  // every answer in, the memory read outstanding
  early_setup();
  cfg.rd_lat = 150;
  l = fresh_line();
  make_state(1, l, ST_SC);
  make_state(0, l, ST_SC);
  t = env.agents[2].issue(`MHN_OP_READ_UNIQUE, pa_of(l));
  early_ack("ReadUnique, memory read open", EARLY_MEMORY, t, '{1, 0});

  // every answer just in, nothing sent yet
  early_setup();
  l = fresh_line();
  make_state(1, l, ST_SC);
  make_state(0, l, ST_SC);
  t = env.agents[2].issue(`MHN_OP_READ_UNIQUE, pa_of(l));
  early_ack("ReadUnique, answers just in", EARLY_ANSWERS, t, '{1, 0});
  cfg.rd_lat = 40;

  // a write waiting for its data
  early_setup();
  env.agents[2].hold_wdata = 1;
  t = env.agents[2].issue(`MHN_OP_WRITE_UNIQUE_FULL, pa_of(fresh_line()));
  early_ack("WriteUniqueFull, data open", EARLY_WDATA, t, none);

  // allowed: a trusted owner forwarded and its SnpRespFwded comes late
  early_setup();
  l = fresh_line();
  own_dirty(3, l, v);
  force_ans(3, l, ST_SD, 0, 0, 1, `MHN_ST_SC);
  env.agents[3].answer_rsp_delay = 30;
  t = env.agents[2].issue(`MHN_OP_READ_SHARED, pa_of(l));
  early_ack("ReadShared, SnpRespFwded open", EARLY_FWD, t, '{3});
  env.agents[3].answer_rsp_delay = 0;
  check(snoops_seen(3, `MHN_SNP_SHARED_FWD, l, t.issue_cycle) == 1, "the trusted owner got SnpSharedFwd");
  drain();
  check_memory();
endtask

// AXI FAULT RECORD FIELDS
// Every field of one AXI fault record: no source, the entry of the access
// with its request's opcode and TxnID, the line, REPEAT 0, and a CYCLE
// within 64 cycles of the AXI response (from the first beat of a read).
function void expect_axi_record(string what, int first, int cls, int trk, int opcode, int txn, laddr_t l, int from,
                                int to);
  log_rec_t found[$];
  for (int k = first; k < log_recs.size(); k++) found.push_back(log_recs[k]);
  check(found.size() == 1, $sformatf("%s: one record (%0d)", what, found.size()));
  foreach (found[k]) check_axi_record(what, found[k], cls, trk, opcode, txn, l, from, to);
endfunction

function void check_axi_record(string what, log_rec_t r, int cls, int trk, int opcode, int txn, laddr_t l, int from,
                               int to);
  check(r.cls == cls, $sformatf("%s: CLASS %s (%s)", what, fault_name(cls), fault_name(r.cls)));
  check(!r.src_valid, $sformatf("%s: SRC_VALID 0 for an AXI fault (%0d)", what, r.src_valid));
  check(r.chan == 0, $sformatf("%s: reserved bits 6:5 read 0 (%0d)", what, r.chan));
  check(r.trk_valid && r.trk == trk, $sformatf("%s: TRK_VALID 1 and TRK %0d (%0d, %0d)", what, trk, r.trk_valid,
                                               r.trk));
  check(r.opcode == opcode, $sformatf("%s: OPCODE %02h (%02h)", what, opcode, r.opcode));
  check(r.txn == txn, $sformatf("%s: TXNID %03h (%03h)", what, txn, r.txn));
  check(r.addr == pa_of(l), $sformatf("%s: LINE %012h (%012h)", what, pa_of(l), r.addr));
  check(r.repeats == 0, $sformatf("%s: REPEAT 0 (%0d)", what, r.repeats));
  check(r.cyc >= spec_cycle(from) && r.cyc <= spec_cycle(to) + 64,
        $sformatf("%s: CYCLE %0d within 64 cycles of the response in cycles %0d to %0d", what, r.cyc,
                  spec_cycle(from), spec_cycle(to)));
endfunction

task axi_read_case(int slot, bit [6:0] op, int txn);
  mhn_txn t;
  laddr_t l = (op == `MHN_OP_READ_NO_SNP) ? fresh_nosnp_line() : fresh_line();
  mhn_req_opts o = opts();
  string what = $sformatf("%s with SLVERR on beat 0", req_op_name(op));
  int first;
  int n_err = env.mem.rd_err_cycles.size();
  int beat0 = -1;
  int trk;
  drain_log();
  first = log_recs.size();
  env.mem.rd_err_once[l] = 2'b10;
  env.mem.rd_err_beats_once[l] = 2'b01;
  env.agents[slot].next_txnid = txn;
  if (op == `MHN_OP_ATOMIC_COMPARE) o.atomic_bytes = 8;
  req(slot, op, l, t, o);
  check(t.txnid == txn, $sformatf("%s: TxnID %03h", what, t.txnid));
  check(t.done && !t.rejected, $sformatf("%s: completes", what));
  trk = op_is_atomic(op) ? t.dbid : t.rdbid;
  if (op_is_atomic(op) && !op_is_atomic_store(op))
    check(t.rdbid == t.dbid, $sformatf("%s: CompData DBID %0d is the DBIDResp's %0d", what, t.rdbid, t.dbid));
  check(env.mem.rd_err_cycles.size() == n_err + 1, $sformatf("%s: the memory read failed", what));
  if (env.mem.rd_err_cycles.size() > n_err) beat0 = env.mem.rd_err_cycles[n_err] - 1;
  step(100);
  drain_log();
  expect_axi_record(what, first, `MHN_FC_AXI_RD_ERR, trk, op, txn, l, beat0, beat0 + 1);
endtask

task axi_write_case(int slot, bit [6:0] op, int txn);
  mhn_txn t;
  line_t v;
  laddr_t l = (op == `MHN_OP_WRITE_NO_SNP_FULL) ? fresh_nosnp_line() : fresh_line();
  string what = $sformatf("%s with SLVERR on its B", req_op_name(op));
  int first;
  int n_err = env.mem.wr_err_cycles.size();
  int b = -1;
  if (op_is_copyback(op)) own_dirty(slot, l, v);
  drain_log();
  first = log_recs.size();
  env.mem.wr_err_once[l] = 2'b10;
  env.agents[slot].next_txnid = txn;
  req(slot, op, l, t);
  env.golden.make_unknown(l, 1);
  check(t.txnid == txn, $sformatf("%s: TxnID %03h", what, t.txnid));
  check(t.done && !t.rejected && t.got_dbid, $sformatf("%s: completes", what));
  mem_settle();
  check(env.mem.wr_err_cycles.size() == n_err + 1, $sformatf("%s: the write failed once", what));
  if (env.mem.wr_err_cycles.size() > n_err) b = env.mem.wr_err_cycles[n_err];
  step(100);
  drain_log();
  expect_axi_record(what, first, `MHN_FC_AXI_WR_ERR, t.dbid, op, txn, l, b, b);
endtask

// A back-invalidation's write fails: its record shows OPCODE and TXNID 0
task axi_backinv_case();
  laddr_t set_lines[$];
  mhn_txn t;
  int victim = -1;
  int bi_txn = -1;
  int since;
  int first;
  int n_err;
  int b = -1;
  int n = 0;
  string what = "back-invalidation write with SLVERR on its B";
  set_lines_of(12'h1A7, 13, set_lines);
  for (int k = 0; k < 12; k++) begin
    line_t v;
    own_dirty(0, set_lines[k], v);
  end
  drain_log();
  first = log_recs.size();
  n_err = env.mem.wr_err_cycles.size();
  for (int k = 0; k < 12; k++) env.mem.wr_err_once[set_lines[k]] = 2'b10;
  since = mhn_log::cycle;
  t = env.agents[1].issue(`MHN_OP_READ_SHARED, pa_of(set_lines[12]));
  wait_done(t);
  while (env.mem.wr_err_cycles.size() == n_err && n < 2000) begin
    step(1);
    n++;
  end
  for (int k = 0; k < 12; k++) begin
    int txn;
    int s = snoop_port(cfg.slot_nid[0], set_lines[k], since, txn);
    if (s >= 0) begin
      victim = k;
      bi_txn = txn;
    end
    env.mem.wr_err_once.delete(set_lines[k]);
  end
  check(victim >= 0 && snoops_seen(0, `MHN_SNP_CLEAN_INVALID, set_lines[victim], since) == 1,
        $sformatf("%s: one SnpCleanInvalid to the victim's owner", what));
  check(env.mem.wr_err_cycles.size() == n_err + 1, $sformatf("%s: the victim's write failed", what));
  if (victim < 0 || env.mem.wr_err_cycles.size() == n_err) return;
  env.golden.make_unknown(set_lines[victim], 1);
  b = env.mem.wr_err_cycles[n_err];
  mem_settle();
  step(100);
  drain_log();
  expect_axi_record(what, first, `MHN_FC_AXI_WR_ERR, bi_txn, 0, 0, set_lines[victim], b, b);
endtask

task test_axi_record_fields();
  int txn = 12'h101;
  bring_up();
  env.keep_port_log = 1;
  axi_read_case(16, `MHN_OP_READ_NO_SNP, txn);
  axi_read_case(16, `MHN_OP_READ_ONCE, txn + 12'h011);
  axi_read_case(0, `MHN_OP_READ_SHARED, txn + 12'h022);
  axi_read_case(0, `MHN_OP_READ_CLEAN, txn + 12'h033);
  axi_read_case(0, `MHN_OP_READ_UNIQUE, txn + 12'h044);
  axi_read_case(17, `MHN_OP_ATOMIC_LOAD, txn + 12'h055);
  axi_read_case(17, `MHN_OP_ATOMIC_SWAP, txn + 12'h066);
  axi_read_case(18, `MHN_OP_ATOMIC_COMPARE, txn + 12'h077);
  axi_read_case(18, `MHN_OP_ATOMIC_STORE, txn + 12'h088);
  axi_write_case(19, `MHN_OP_WRITE_NO_SNP_FULL, txn + 12'h099);
  axi_write_case(19, `MHN_OP_WRITE_UNIQUE_FULL, txn + 12'h0AA);
  axi_write_case(1, `MHN_OP_WRITE_BACK_FULL, txn + 12'h0BB);
  axi_backinv_case();
  drain();
  check_memory();
endtask

// A FAULT AT A RELEASE
// A node quarantined by one UNEXP_DAT sends a DAT flit to no write, valid
// at s_dat in cycle p, while its release write has its access phase in
// cycle a. The flit falls on one side of the release end: refused as
// QUARANTINED, which the release clears from NODE_FAULTS, or taken after it
// as UNEXP_DAT and counted. The end shows as irq, with only
// IRQ_STATUS.RELEASE_DONE enabled.
int rel_sides[2];  // cases whose flit came before, after the end

function void send_stray_dat(int slot, txn_t txn);
  dat_t d = '{default: 0};
  d.opcode = `MHN_DAT_NON_COPY_BACK_WR_DATA;
  d.txn = txn;
  d.be = '1;
  env.agents[slot].send_dat(d, 1);
endfunction

task quarantine_by_dat(int slot, txn_t txn);
  apb_write(`MHN_REG_QUAR_THRESHOLD, 1);
  send_stray_dat(slot, txn);
  wait_quarantined(slot);
  step(80);
endtask

// Queues the release write and the flit for their cycles and runs until
// the release has ended
task release_race(int slot, int a, int p, txn_t txn, output int access, output int irq_at);
  mhn_apb_req r = new;
  bit apb_sent = 0;
  bit flit_sent = p < 0;
  int n = 0;
  r.write = 1;
  r.addr = `MHN_REG_QUAR_RELEASE;
  r.wdata = slot;
  access = -1;
  irq_at = -1;
  while (!(apb_sent && flit_sent && r.done && irq_at >= 0) && n < 400000) begin
    if (!apb_sent && mhn_log::cycle >= a - 3) begin
      apb_queue.push_back(r);
      apb_sent = 1;
    end
    if (!flit_sent && mhn_log::cycle >= p - 2) begin
      send_stray_dat(slot, txn);
      flit_sent = 1;
    end
    step(1);
    n++;
    if (r.done && access < 0) access = mhn_log::cycle;
    if (env.p.irq && irq_at < 0) irq_at = mhn_log::cycle;
  end
endtask

task release_case(int slot, int off, int thr, int sweep, string what);
  nid_t node = cfg.slot_nid[slot];
  txn_t txn = txn_t'(12'hE80 + slot);
  int first;
  int a;
  int p;
  int access;
  int irq_at;
  int port;
  int qd;
  int ud;
  bit [31:0] w;
  log_rec_t found[$];
  quarantine_by_dat(slot, txn_t'(12'hE70 + slot));
  drain_log();
  apb_write(`MHN_REG_QUAR_THRESHOLD, thr);
  apb_write(`MHN_REG_CLASS_COUNT + 12'(4 * `MHN_FC_UNEXP_DAT), 0);
  apb_write(`MHN_REG_CLASS_COUNT + 12'(4 * `MHN_FC_QUARANTINED), 0);
  apb_write(`MHN_REG_CLASS_COUNT + 12'(4 * `MHN_FC_QUARANTINE), 0);
  apb_write(`MHN_REG_IRQ_STATUS, 32'h3F);
  step(4);
  first = log_recs.size();
  a = mhn_log::cycle + 20;
  p = a + sweep + off;
  release_race(slot, a, p, txn, access, irq_at);
  step(100);
  drain_log();

  // the case
  port = port_cycle_of(1, CH_DAT, node, `MHN_DAT_NON_COPY_BACK_WR_DATA, txn, a - 40);
  check(access == a, $sformatf("%s: release write access phase in cycle %0d (%0d)", what, a, access));
  check(port == p, $sformatf("%s: flit valid at s_dat in cycle %0d (%0d)", what, p, port));
  check(irq_at >= 0, $sformatf("%s: IRQ_STATUS.RELEASE_DONE raised irq", what));
  mhn_log::info($sformatf("%s: flit %0d cycles after the release write, %0d after irq shows the end", what, port - access,
                          port - irq_at));

  // one record for the flit, on one side of the end
  records_from(first, `MHN_FC_QUARANTINED, node, found);
  qd = found.size();
  foreach (found[k]) qd += found[k].repeats;
  records_from(first, `MHN_FC_UNEXP_DAT, node, found);
  ud = found.size();
  foreach (found[k]) ud += found[k].repeats;
  check(qd + ud == 1, $sformatf("%s: the flit is logged once (QUARANTINED %0d, UNEXP_DAT %0d)", what, qd, ud));
  if (port > irq_at && irq_at >= 0)
    check(ud == 1, $sformatf("%s: a flit after the release end is taken as UNEXP_DAT", what));
  if (qd + ud == 1) rel_sides[ud]++;
  for (int k = first; k < log_recs.size(); k++) begin
    log_rec_t r = log_recs[k];
    if (!r.src_valid || r.src != node || !(r.cls inside {`MHN_FC_QUARANTINED, `MHN_FC_UNEXP_DAT})) continue;
    check(!r.trk_valid && r.addr == 0 && r.opcode == `MHN_DAT_NON_COPY_BACK_WR_DATA && r.txn == txn,
          $sformatf("%s: %s record shows the beat and names no entry", what, fault_name(r.cls)));
    check(r.cyc >= spec_cycle(port) && r.cyc <= spec_cycle(port) + 64,
          $sformatf("%s: %s written %0d cycles after the flit", what, fault_name(r.cls), r.cyc - spec_cycle(port)));
  end

  // the release stands, and the counters agree with the record
  records_from(first, `MHN_FC_QUARANTINE, node, found);
  if (thr == 1 && ud == 1) begin
    check(found.size() == 1, $sformatf("%s: UNEXP_DAT after the release reaches threshold 1 and quarantines", what));
    expect_quarantined(slot, 1, what);
  end else begin
    check(found.size() == 0, $sformatf("%s: no QUARANTINE record follows the release (%0d)", what, found.size()));
    expect_quarantined(slot, 0, what);
  end
  apb_read(`MHN_REG_STATUS, w);
  check(!w[1], $sformatf("%s: STATUS.RELEASE_BUSY clear", what));
  expect_node_faults(slot, ud, what);
  expect_class_count(`MHN_FC_QUARANTINED, qd, what);
  expect_class_count(`MHN_FC_UNEXP_DAT, ud, what);
  if (thr == 1 && ud == 1) begin
    int ignored;
    apb_write(`MHN_REG_IRQ_STATUS, 32'h3F);
    step(4);
    release_race(slot, mhn_log::cycle + 10, -1, 0, ignored, irq_at);
    step(10);
    expect_quarantined(slot, 0, {what, ", released again"});
  end
  apb_write(`MHN_REG_IRQ_STATUS, 32'h3F);
  step(10);
endtask

task test_fault_at_release();
  int io = 19;
  int caching = 3;
  int access;
  int irq_at;
  int sweep;
  bring_up();
  env.keep_port_log = 1;
  env.agents[io].faults_total++;
  env.agents[caching].faults_total++;
  apb_write(`MHN_REG_IRQ_ENABLE, 1 << `MHN_IRQ_RELEASE_DONE);
  rel_sides = '{0, 0};

  // the reported case, at threshold 1
  release_case(io, -3, 1, 0, "I/O slot 19, flit 3 cycles before its release, threshold 1");

  // the I/O release completes at once: around the release write
  for (int off = -8; off <= 4; off++)
    release_case(io, off, 2, 0, $sformatf("I/O slot 19, flit at release write %0d", off));
  check(rel_sides[0] != 0 && rel_sides[1] != 0,
        $sformatf("I/O flits fell on both sides of the release (%0d before, %0d after)", rel_sides[0], rel_sides[1]));

  // the caching sweep: its length at the registers, then around its end
  quarantine_by_dat(caching, 12'hE70);
  drain_log();
  apb_write(`MHN_REG_IRQ_STATUS, 32'h3F);
  step(4);
  release_race(caching, mhn_log::cycle + 20, -1, 0, access, irq_at);
  sweep = irq_at - access;
  check(access >= 0 && irq_at > access, $sformatf("caching slot release sweep takes %0d cycles", sweep));
  expect_quarantined(caching, 0, "caching slot released");
  apb_write(`MHN_REG_IRQ_STATUS, 32'h3F);
  step(10);
  rel_sides = '{0, 0};
  for (int off = -8; off <= 4; off++)
    release_case(caching, off, 2, sweep, $sformatf("caching slot 3, flit at sweep end %0d", off));
  check(rel_sides[0] != 0 && rel_sides[1] != 0,
        $sformatf("caching flits fell on both sides of the sweep end (%0d before, %0d after)", rel_sides[0],
                  rel_sides[1]));
  drain();
endtask

// RESPERR OF BUFFERED BEATS
// Six reads at a time, each with its own RRESP on each beat, R beats of
// different IDs interleaved with gaps, and DAT out short of credits, so
// that some beats wait in the buffer. A beat is counted as buffered when it
// leaves m_dat later after its R beat than the unloaded cut-through read.
function bit [1:0] resperr_of(bit [1:0] rresp);
  return (rresp == 2'b10) ? `MHN_ERR_DERR : (rresp == 2'b11) ? `MHN_ERR_NDERR : `MHN_ERR_OK;
endfunction

// CompData beat of a request at m_dat, by DataID
function int compdata_port(mhn_txn t, int dataid);
  foreach (env.port_log[k]) begin
    port_rec_t r = env.port_log[k];
    if (r.to_home || r.ch != CH_DAT || r.tgt != cfg.slot_nid[t.slot] || r.txn != t.txnid) continue;
    if (r.cycle < t.sent_cycle || r.opcode != `MHN_DAT_COMP_DATA) continue;
    if (unpack_dat(r.bits).dataid == dataid[0]) return r.cycle;
  end
  return -1;
endfunction

int beats_buffered;
int error_beats_buffered;

task beat_err_batch(bit [6:0] op, int slots[$], bit [3:0] pairs[$], int cut);
  mhn_txn ts[$];
  laddr_t ls[$];
  foreach (pairs[k]) begin
    laddr_t l = (op == `MHN_OP_READ_NO_SNP) ? fresh_nosnp_line() : fresh_line();
    env.mem.rd_pair_once[l] = pairs[k];
    ls.push_back(l);
    ts.push_back(env.agents[slots[k%slots.size()]].issue(op, pa_of(l)));
  end
  foreach (ts[k]) wait_done(ts[k], 4000);
  foreach (ts[k]) begin
    mhn_txn t = ts[k];
    mhn_axi_rd_rec rd = read_of(ls[k], t.sent_cycle);
    string what = $sformatf("%s with RRESP %0d/%0d", t.describe(), pairs[k][1:0], pairs[k][3:2]);
    check(t.done && !t.rejected && t.beats == 2'b11, $sformatf("%s: both CompData beats", what));
    check(rd != null, $sformatf("%s: one memory read", what));
    for (int b = 0; b < 2; b++) begin
      bit [1:0] want = resperr_of(pairs[k][2*b+:2]);
      int out = compdata_port(t, b);
      check(t.rresperr_beat[b] == want, $sformatf("%s: CompData beat %0d RespErr %0d, its R beat gives %0d", what, b,
                                               t.rresperr_beat[b], want));
      if (rd != null && out >= 0 && rd.beat_cycle[b] >= 0 && out - rd.beat_cycle[b] > cut) begin
        beats_buffered++;
        if (pairs[k] != 0) error_beats_buffered++;
      end
    end
  end
  step(50);
  drain_log();
endtask

task test_buffered_beat_resp_err();
  bit [6:0] ops[3] = '{`MHN_OP_READ_NO_SNP, `MHN_OP_READ_ONCE, `MHN_OP_READ_SHARED};
  bit [1:0] codes[3] = '{2'b00, 2'b10, 2'b11};
  bit [3:0] pairs[$];
  int cut = 1 << 20;
  mhn_txn t;
  mhn_axi_rd_rec rd;
  bring_up();
  env.keep_port_log = 1;
  beats_buffered = 0;
  error_beats_buffered = 0;

  // cut-through latency of an unloaded read
  begin
    laddr_t l = fresh_nosnp_line();
    req(16, `MHN_OP_READ_NO_SNP, l, t);
    rd = read_of(l, t.sent_cycle);
    check(rd != null, "unloaded ReadNoSnp reads memory");
    if (rd != null)
      for (int b = 0; b < 2; b++) begin
        int lat = compdata_port(t, b) - rd.beat_cycle[b];
        if (lat < cut) cut = lat;
      end
    mhn_log::info($sformatf("cut-through from R beat to m_dat takes %0d cycles", cut));
  end

  // interleaved R beats with gaps, scarce DAT out credits
  cfg.mem_interleave = 1;
  cfg.rgap_pct = 30;
  cfg.out_slots[CH_DAT] = 2;
  cfg.bp_pct[CH_DAT] = 50;

  // every pair of RRESP, twice, in a shuffled order
  for (int r = 0; r < 2; r++)
    foreach (codes[i]) foreach (codes[j]) pairs.push_back({codes[j], codes[i]});
  foreach (ops[o]) begin
    int slots[$];
    bit [3:0] order[$] = pairs;
    for (int k = order.size() - 1; k > 0; k--) begin
      int j = env.rng.range(0, k);
      bit [3:0] x = order[k];
      order[k] = order[j];
      order[j] = x;
    end
    if (ops[o] == `MHN_OP_READ_SHARED) slots = '{0, 1, 2, 3};
    else slots = '{16, 17, 18, 19};
    for (int k = 0; k < order.size(); k += 6) begin
      bit [3:0] batch[$];
      for (int j = k; j < k + 6 && j < order.size(); j++) batch.push_back(order[j]);
      beat_err_batch(ops[o], slots, batch, cut);
    end
  end
  mhn_log::info($sformatf("%0d CompData beats left from the buffer, %0d of them of reads with an error", beats_buffered,
                          error_beats_buffered));
  check(error_beats_buffered != 0, $sformatf("beats of failing reads were sent from the buffer (%0d)",
                                             error_beats_buffered));
  cfg.out_slots[CH_DAT] = 15;
  cfg.bp_pct[CH_DAT] = 0;
  drain();
endtask

// DISPATCH
task run_test(string name);
  case (name)
    "compack_before_grant": test_compack_before_grant();
    "axi_record_fields": test_axi_record_fields();
    "fault_at_release": test_fault_at_release();
    "buffered_beat_resp_err": test_buffered_beat_resp_err();
    default: super.run_test(name);
  endcase
endtask

endclass
