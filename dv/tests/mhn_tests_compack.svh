// TESTS OF THE COMPACK PHASE OF A FORWARDING SNOOP
class mhn_tests_compack extends mhn_tests_errors;
  function new(mhn_cfg c);
    super.new(c);
  endfunction

// OWNER ANSWER KINDS
typedef enum int {
  ANS_DATA = 0,  // SnpRespData I, two beats on DAT
  ANS_RESP = 1,  // SnpResp on the snoop-response lane
  ANS_FWDED = 2,  // SnpRespFwded I/SC after CompData to R
  ANS_BAD_FWDED = 3  // SnpRespFwded I/UC after CompData UC to R, outside the set of SnpSharedFwd
} owner_ans_e;

function string ans_name(owner_ans_e kind);
  case (kind)
    ANS_DATA: return "SnpRespData I";
    ANS_RESP: return "SnpResp";
    ANS_BAD_FWDED: return "SnpRespFwded I/UC";
    default: return "SnpRespFwded I/SC";
  endcase
endfunction

// JUDGING ONE COMPACK
// R is slot 2 and sends a CompAck to entry i of its ReadShared, whose
// forwarding snoop went to the owner. The owner's answer is in in port
// cycle a and the CompAck is valid in cycle ack. Every expectation comes
// from the CompAck phases. A CompAck up to the answer's cycle is taken, and
// it leaves R owed nothing. After a plain answer it is UNEXP_RSP, logged
// once the answer is checked when it was taken and at once otherwise,
// unless the grant's last beat has already left, which makes it R's
// acknowledgement of that grant.
task judge_compack(string what, owner_ans_e kind, int owner, mhn_txn t, int i, int a, int ack, int since,
                   int first);
  nid_t r_nid = cfg.slot_nid[2];
  int grant = port_cycle_of(0, CH_DAT, r_nid, `MHN_DAT_COMP_DATA, t.txnid, since);
  int g_last = last_port_cycle_of(0, CH_DAT, r_nid, `MHN_DAT_COMP_DATA, t.txnid, since);
  bit early = kind != ANS_FWDED && ack <= a;
  bit acked = kind != ANS_FWDED && !early && g_last >= 0 && ack >= g_last;
  bit refused = kind != ANS_FWDED && !early && !acked;
  int from = early ? a : ack;
  int records = log_recs.size() - first;
  int acks = count_port(1, CH_RSP, r_nid, `MHN_RSP_COMP_ACK, i, since);

  // the fault log
  if (!(early || refused)) check(records == 0, $sformatf("%s: no fault record (%0d)", what, records));
  else begin
    unexp_compack_record(what, t, i, from, early ? "answer" : "CompAck", first);
    check(records == 1, $sformatf("%s: UNEXP_RSP of R is the one record (%0d)", what, records));
  end

  // what R gets
  if (kind == ANS_FWDED) begin
    check(t.done && t.rsrc == cfg.slot_nid[owner] && t.rresp == `MHN_ST_SC,
          $sformatf("%s: R has the owner's CompData SC", what));
    check(grant < 0 && count_port(0, CH_RSP, r_nid, -1, t.txnid, since) == 0,
          $sformatf("%s: R gets nothing from the slice", what));
    check(acks == 1, $sformatf("%s: R sends one CompAck, with the snoop's TxnID (%0d)", what, acks));
  end else if (early) begin
    check(!t.done && grant < 0 && count_port(0, CH_RSP, r_nid, -1, t.txnid, since) == 0,
          $sformatf("%s: taken, so R gets nothing more", what));
    give_up(2, t);
  end else begin
    check(t.done && t.rsrc == cfg.home_nid && t.beats == 2'b11 && t.rresp == `MHN_ST_SC &&
          t.rresperr == `MHN_ERR_OK, $sformatf("%s: R gets CompData SC from the slice", what));
    if (acked) mhn_log::info($sformatf("%s: the grant left in cycles %0d to %0d, so the CompAck acknowledged it",
                                       what, grant, g_last));
    check(acks == (acked ? 1 : 2), $sformatf("%s: R %s (%0d CompAcks)", what,
                                             acked ? "sends no other CompAck" : "acknowledges the grant again",
                                             acks));
    if (!t.done) give_up(2, t);
  end

  // no timeout, and neither node quarantined
  expect_quarantined(2, 0, what);
  expect_quarantined(owner, 0, what);
endtask

// One UNEXP_RSP of R among the records popped since index first, for
// CompAck i, within 64 cycles of port cycle from
task unexp_compack_record(string what, mhn_txn t, int i, int from, string from_what, int first);
  log_rec_t found[$];
  records_from(first, `MHN_FC_UNEXP_RSP, cfg.slot_nid[2], found);
  check(found.size() == 1, $sformatf("%s: one UNEXP_RSP of R (%0d)", what, found.size()));
  foreach (found[k]) begin
    log_rec_t r = found[k];
    check(r.trk_valid && r.trk == i && r.txn == i,
          $sformatf("%s: TRK_VALID 1, TRK and TXNID the entry %0d (%0d, %0d, %03h)", what, i, r.trk_valid, r.trk,
                    r.txn));
    check(r.opcode == `MHN_RSP_COMP_ACK && r.addr == t.addr && r.repeats == 0,
          $sformatf("%s: OPCODE CompAck, the line, REPEAT 0 (%02h, %012h, %0d)", what, r.opcode, r.addr,
                    r.repeats));
    check(r.cyc >= spec_cycle(from) && r.cyc <= spec_cycle(from) + 64,
          $sformatf("%s: CYCLE %0d within 64 cycles of the %s in cycle %0d", what, r.cyc, from_what,
                    spec_cycle(from)));
  end
endtask

// One entry fault of the owner among the records popped since index first:
// its class, entry i, the line and OPCODE, within 64 cycles of port cycle
// from
task owner_fault_record(string what, int cls, int owner, mhn_txn t, int i, int opcode, int from, int first);
  log_rec_t found[$];
  records_from(first, cls, cfg.slot_nid[owner], found);
  check(found.size() == 1, $sformatf("%s: one %s of the owner (%0d)", what, fault_name(cls), found.size()));
  foreach (found[k]) begin
    log_rec_t r = found[k];
    check(r.trk_valid && r.trk == i && r.addr == t.addr && r.opcode == opcode,
          $sformatf("%s: %s names entry %0d, the line and OPCODE %02h (%0d, %0d, %012h, %02h)", what,
                    fault_name(cls), i, opcode, r.trk_valid, r.trk, r.addr, r.opcode));
    check(r.cyc >= spec_cycle(from) && r.cyc <= spec_cycle(from) + 64,
          $sformatf("%s: %s CYCLE %0d within 64 cycles of cycle %0d", what, fault_name(cls), r.cyc,
                    spec_cycle(from)));
  end
endtask

// The owner's SnpRespFwded carries FwdState UC, which SnpSharedFwd does not
// allow. It is DIRTY_CLAIM and counts as Resp I without data, so the
// owner's data is lost (OWNER_LOST). It still starts R's CompAck wait, so
// R's CompAck is taken before or after it with no UNEXP_RSP, and R, which
// has acknowledged the owner's CompData, gets nothing from the slice.
task judge_bad_fwded(string what, int owner, mhn_txn t, int i, int a, int ack, int since, int first);
  nid_t r_nid = cfg.slot_nid[2];
  int records = log_recs.size() - first;
  int acks = count_port(1, CH_RSP, r_nid, `MHN_RSP_COMP_ACK, i, since);
  owner_fault_record(what, `MHN_FC_DIRTY_CLAIM, owner, t, i, `MHN_RSP_SNP_RESP_FWDED, a, first);
  owner_fault_record(what, `MHN_FC_OWNER_LOST, owner, t, i, `MHN_OP_READ_SHARED, a, first);
  check(records == 2, $sformatf("%s: DIRTY_CLAIM and OWNER_LOST are the only records (%0d)", what, records));
  check(t.done && t.rsrc == cfg.slot_nid[owner] && t.rresp == `MHN_ST_UC,
        $sformatf("%s: R has the owner's CompData UC", what));
  check(count_port(0, CH_DAT, r_nid, -1, t.txnid, since) == 0 && count_port(0, CH_RSP, r_nid, -1, t.txnid, since) == 0,
        $sformatf("%s: R gets nothing from the slice", what));
  check(acks == 1, $sformatf("%s: R's one CompAck is taken (%0d sent)", what, acks));
  expect_quarantined(2, 0, what);
  expect_quarantined(owner, 0, what);
endtask

task show_records(string what, int first);
  for (int k = first; k < log_recs.size(); k++)
    mhn_log::info($sformatf("%s: record %s chan %0d src %03h/%0d trk %0d/%0d opcode %02h txn %03h cycle %0d", what,
                            fault_name(log_recs[k].cls), log_recs[k].chan, log_recs[k].src, log_recs[k].src_valid,
                            log_recs[k].trk, log_recs[k].trk_valid, log_recs[k].opcode, log_recs[k].txn,
                            log_recs[k].cyc));
endtask

// R's own CompAck is held until the grant shows whether it is owed. A
// grant whose last beat left by the cycle of the CompAck the test sent
// took that CompAck as its acknowledgement.
task settle_round(owner_ans_e kind, mhn_txn t, int a, int ack, int since);
  mhn_agent r = env.agents[2];
  int limit = (kind == ANS_RESP) ? 3000 : 1500;
  int n = 0;
  int g_last;
  if (kind >= ANS_FWDED) wait_done(t, limit);
  else if (ack > a)
    while (t.beats != 2'b11 && n < limit) begin
      step(1);
      n++;
    end
  else step(300);
  g_last = last_port_cycle_of(0, CH_DAT, cfg.slot_nid[2], `MHN_DAT_COMP_DATA, t.txnid, since);
  if (kind < ANS_FWDED && t.beats == 2'b11 && g_last <= ack) begin
    r.held_acks.delete();
    t.compack_sent = 1;
    r.finish(t);
  end
  r.hold_compack = 0;
  step(100);
  drain_log();
endtask

// The rounds share one run, so that the reference model judges them all at
// its end-of-test checks. A quarantine that a failed round leaves behind
// would fail every round after it, so the next round then starts from reset.
task restart_if_quarantined();
  bit [31:0] w;
  apb_read(`MHN_REG_QUAR_STATUS, w);
  if (w != 0) early_setup();
endtask

// The line serves a unique read from slot 0 and then R again. When the
// owner at slot lost_owner was quarantined, the read's lookup still finds
// it as the owner and logs its one OWNER_LOST.
task line_after(string what, laddr_t l, int lost_owner = -1);
  int first = log_recs.size();
  int expected = lost_owner >= 0 ? 1 : 0;
  mhn_txn t;
  req(0, `MHN_OP_READ_UNIQUE, l, t, null, 2000);
  check(t.done && !t.rejected && st_unique(env.agents[0].state(l)),
        $sformatf("%s: a later ReadUnique of slot 0 is served", what));
  if (!t.done) give_up(0, t);
  req(2, `MHN_OP_READ_SHARED, l, t, null, 2000);
  check(t.done && !t.rejected, $sformatf("%s: then R's ReadShared is served", what));
  if (!t.done) give_up(2, t);
  step(100);
  drain_log();
  check(log_recs.size() == first + expected, $sformatf("%s: the later requests log %0d records, expected %0d", what,
                                                       log_recs.size() - first, expected));
  if (lost_owner >= 0) begin
    log_rec_t found[$];
    records_from(first, `MHN_FC_OWNER_LOST, cfg.slot_nid[lost_owner], found);
    check(found.size() == 1 && found[0].opcode == `MHN_OP_READ_UNIQUE,
          $sformatf("%s: the later ReadUnique logs OWNER_LOST of the quarantined owner (%0d)", what, found.size()));
  end
  if (log_recs.size() != first + expected) show_records(what, first);
endtask

// OWNER ANSWER SWEEP
// Slot 1 is trusted and owns the line in UC after a ReadUnique. R's
// ReadShared sends it SnpSharedFwd, and it answers without forwarding
// (SnpRespData I or SnpResp I) or forwards (SnpRespFwded). The answer's
// input link and the acknowledgement lane are held until both the answer
// and R's CompAck wait there, and are then let go so that the CompAck is
// valid d cycles after the answer is in.
task owner_answer_round(owner_ans_e kind, int d);
  localparam int AckLane = mhn_icn::LANE_ACK;
  nid_t r_nid = cfg.slot_nid[2];
  nid_t o_nid = cfg.slot_nid[1];
  int link = (kind == ANS_DATA) ? int'(CH_DAT) : mhn_icn::LANE_SNPRSP;
  int flits = (kind == ANS_DATA) ? 2 : 1;
  int gap = d + flits - 1;  // release of the CompAck after the answer's
  string what = $sformatf("%s, CompAck at d %0d", ans_name(kind), d);
  mhn_txn t;
  laddr_t l;
  int since;
  int first;
  int s;
  int i;
  int a;
  int ack;
  int n = 0;

  cfg.rd_lat = env.rng.range(20, 120);
  env.agents[1].my_snoop_delay = env.rng.range(0, 12);
  l = fresh_line();
  make_state(1, l, ST_UC);
  case (kind)
    ANS_DATA: force_ans(1, l, ST_I, 1, 0);
    ANS_RESP: force_ans(1, l, ST_I, 0, 0);
    ANS_BAD_FWDED: force_ans(1, l, ST_I, 0, 0, 1, `MHN_ST_UC);
    default: force_ans(1, l, ST_I, 0, 0, 1, `MHN_ST_SC);
  endcase
  // the owner's data is lost and the line posted poisoned
  if (kind == ANS_BAD_FWDED) env.golden.make_unknown(l, 1);
  drain_log();
  first = log_recs.size();
  since = mhn_log::cycle;

  // the answer and the CompAck wait at the interconnect
  env.icn.hold_home[link] = 1;
  env.icn.hold_home[AckLane] = 1;
  t = env.agents[2].issue(`MHN_OP_READ_SHARED, pa_of(l));
  env.agents[2].hold_compack = kind < ANS_FWDED;
  wait_snoop(o_nid, l, since, s, i, 200);
  if (kind < ANS_FWDED && i >= 0) send_rsp_now(2, `MHN_RSP_COMP_ACK, txn_t'(i));
  while ((env.icn.home_q[link].size() < flits || env.icn.home_q[AckLane].size() < 1) && n < 200) begin
    step(1);
    n++;
  end
  check(env.icn.home_q[link].size() == flits && env.icn.home_q[AckLane].size() == 1,
        $sformatf("%s: the answer and the CompAck wait to be let go", what));

  // let them go gap cycles apart
  env.icn.hold_home[gap >= 0 ? link : AckLane] = 0;
  step(gap >= 0 ? gap : -gap);
  env.icn.hold_home[link] = 0;
  env.icn.hold_home[AckLane] = 0;
  step(4);

  // the port cycles
  a = (kind == ANS_DATA) ? last_port_cycle_of(1, CH_DAT, o_nid, -1, i, since) :
      port_cycle_of(1, CH_RSP, o_nid, kind >= ANS_FWDED ? `MHN_RSP_SNP_RESP_FWDED : `MHN_RSP_SNP_RESP, i, since);
  ack = port_cycle_of(1, CH_RSP, r_nid, `MHN_RSP_COMP_ACK, i, since);
  check(a >= 0 && ack >= 0 && ack - a == d,
        $sformatf("%s: answer in cycle %0d, CompAck in cycle %0d, SnpSharedFwd in cycle %0d", what, a, ack, s));
  mhn_log::info($sformatf("%s: SnpSharedFwd in cycle %0d, answer %0d, CompAck %0d", what, s, a, ack));

  settle_round(kind, t, a, ack, since);
  check(i >= 0 && snoops_seen(1, `MHN_SNP_SHARED_FWD, l, since) == 1,
        $sformatf("%s: the owner got SnpSharedFwd (entry %0d)", what, i));
  if (kind == ANS_BAD_FWDED) begin
    judge_bad_fwded(what, 1, t, i, a, ack, since, first);
    // R believed the owner's UC, which the filter does not record. It drops
    // the clean line silently, as a requester may, so that later snoops
    // find it in a state the filter allows.
    env.agents[2].set_state(l, ST_I);
    env.golden.make_unknown(l, 1);
  end else judge_compack(what, kind, 1, t, i, a, ack, since, first);
  line_after(what, l);
  env.agents[1].my_snoop_delay = -1;
endtask

task test_compack_owner_answer_sweep();
  int rounds[$];
  early_setup();
  check(env.agents[1].trusted && env.agents[1].caching, "slot 1 is a trusted caching node");
  for (int kind = ANS_DATA; kind <= ANS_FWDED; kind++)
    for (int d = -9; d <= 9; d++) rounds.push_back(kind * 100 + d + 50);
  for (int k = rounds.size() - 1; k > 0; k--) begin
    int j = env.rng.range(0, k);
    int x = rounds[k];
    rounds[k] = rounds[j];
    rounds[j] = x;
  end
  foreach (rounds[k]) begin
    owner_answer_round(owner_ans_e'(rounds[k] / 100), rounds[k] % 100 - 50);
    restart_if_quarantined();
  end
  cfg.rd_lat = 40;
  drain();
  check_memory();
  step(100);
  drain_log();
endtask

// One QUARANTINED of the owner among the records popped since index first,
// for the late data beat of entry i valid in port cycle from. It may name
// the entry or no entry.
task late_beat_record(string what, int owner, mhn_txn t, int i, int from, int first);
  log_rec_t found[$];
  records_from(first, `MHN_FC_QUARANTINED, cfg.slot_nid[owner], found);
  check(found.size() == 1, $sformatf("%s: one QUARANTINED of the owner (%0d)", what, found.size()));
  foreach (found[k]) begin
    log_rec_t r = found[k];
    check(r.opcode == `MHN_DAT_SNP_RESP_DATA && r.txn == i && r.repeats == 0,
          $sformatf("%s: QUARANTINED OPCODE SnpRespData, TXNID %0d, REPEAT 0 (%02h, %03h, %0d)", what, i, r.opcode,
                    r.txn, r.repeats));
    check(r.trk_valid ? (r.trk == i && r.addr == t.addr) : (r.trk == 0 && r.addr == 0),
          $sformatf("%s: QUARANTINED names entry %0d and its line, or no entry (%0d, %0d, %012h)", what, i,
                    r.trk_valid, r.trk, r.addr));
    check(r.cyc >= spec_cycle(from) && r.cyc <= spec_cycle(from) + 64,
          $sformatf("%s: QUARANTINED CYCLE %0d within 64 cycles of the late beat in cycle %0d", what, r.cyc,
                    spec_cycle(from)));
  end
endtask

// LATE OWNER ANSWER
// Slot 1 owns the line in UC and answers R's SnpSharedFwd with SnpRespData
// I, its first beat at the deadline (the snoop's port cycle s plus T) and
// its last in s + T + 1. The last beat is late and logged as QUARANTINED.
// The first beat waits at the DAT input head in s + T + 1, which holds the
// expiry back, so the answer still ends the CompAck phase with its last
// beat, and the snoop times out. R's CompAck is valid d cycles after the
// last beat. Up to that cycle it is taken, R gets nothing more and no
// UNEXP_RSP is logged. After it the CompAck is UNEXP_RSP, R gets the
// poisoned line and acknowledges it.
task late_answer_round(int d);
  nid_t r_nid = cfg.slot_nid[2];
  nid_t o_nid = cfg.slot_nid[1];
  int T = env.snp_timeout;
  bit taken = d <= 0;
  string what = $sformatf("SnpRespData I a cycle late, CompAck at d %0d", d);
  mhn_txn t;
  laddr_t l;
  int since;
  int first;
  int s;
  int i;
  int b0;
  int a;
  int ack;
  int acks;
  int records;

  l = fresh_line();
  make_state(1, l, ST_UC);
  force_ans(1, l, ST_I, 1, 0);
  env.golden.make_unknown(l, 1);
  drain_log();
  first = log_recs.size();
  since = mhn_log::cycle;
  env.leave_checks(env.agents[1]);
  env.agents[1].my_snoop_delay = T - 3;
  env.agents[2].hold_compack = 1;
  t = env.agents[2].issue(`MHN_OP_READ_SHARED, pa_of(l));
  wait_snoop(o_nid, l, since, s, i, 200);
  if (s >= 0 && i >= 0) begin
    wait_cycle(s + T + 1 + d - 2);
    send_rsp_now(2, `MHN_RSP_COMP_ACK, txn_t'(i));
  end
  step(8);
  b0 = port_cycle_of(1, CH_DAT, o_nid, `MHN_DAT_SNP_RESP_DATA, i, since);
  a = last_port_cycle_of(1, CH_DAT, o_nid, `MHN_DAT_SNP_RESP_DATA, i, since);
  ack = port_cycle_of(1, CH_RSP, r_nid, `MHN_RSP_COMP_ACK, i, since);
  check(s >= 0 && b0 == s + T && a == s + T + 1 && ack == a + d,
        $sformatf("%s: SnpSharedFwd in cycle %0d, data beats in %0d and %0d, CompAck in %0d", what, s, b0, a, ack));
  mhn_log::info($sformatf("%s: SnpSharedFwd in CYCLE %0d, data beats in %0d and %0d, CompAck in %0d", what,
                          spec_cycle(s), spec_cycle(b0), spec_cycle(a), spec_cycle(ack)));
  settle_round(ANS_DATA, t, a, ack, since);
  env.agents[1].my_snoop_delay = -1;

  // the owner's timeout, its late beat, and UNEXP_RSP only for a CompAck
  // after the answer
  records = log_recs.size() - first;
  owner_fault_record(what, `MHN_FC_SNP_TIMEOUT, 1, t, i, `MHN_OP_READ_SHARED, s + T + 1, first);
  owner_fault_record(what, `MHN_FC_OWNER_LOST, 1, t, i, `MHN_OP_READ_SHARED, s + T + 1, first);
  begin
    log_rec_t found[$];
    records_from(first, `MHN_FC_QUARANTINE, o_nid, found);
    check(found.size() == 1, $sformatf("%s: one QUARANTINE of the owner (%0d)", what, found.size()));
  end
  late_beat_record(what, 1, t, i, a, first);
  if (!taken) unexp_compack_record(what, t, i, ack, "CompAck", first);
  check(records == (taken ? 4 : 5), $sformatf("%s: %0d records, expected %0d", what, records, taken ? 4 : 5));
  if (records != (taken ? 4 : 5)) show_records(what, first);

  // what R gets
  acks = count_port(1, CH_RSP, r_nid, `MHN_RSP_COMP_ACK, i, since);
  if (taken) begin
    check(!t.done && count_port(0, CH_DAT, r_nid, -1, t.txnid, since) == 0 &&
          count_port(0, CH_RSP, r_nid, -1, t.txnid, since) == 0,
          $sformatf("%s: taken, so R gets nothing more", what));
    check(acks == 1, $sformatf("%s: R sends one CompAck (%0d)", what, acks));
    give_up(2, t);
  end else begin
    check(t.done && t.rsrc == cfg.home_nid && t.rresp == `MHN_ST_SC && t.rpoison == 8'hFF,
          $sformatf("%s: R gets the poisoned line from the slice (Resp %0d, poison %02h)", what, t.rresp,
                    t.rpoison));
    check(acks == 2, $sformatf("%s: R acknowledges the grant (%0d CompAcks)", what, acks));
    if (!t.done) give_up(2, t);
  end
  expect_quarantined(2, 0, what);
  expect_quarantined(1, 1, what);
  env.golden.make_unknown(l, 1);
  line_after(what, l, 1);
endtask

int bad_fwded_gaps[$] = '{-5, 0, 1};

task test_compack_answer_kinds();
  early_setup();
  check(env.agents[1].trusted && env.agents[1].caching && env.agents[2].trusted,
        "slots 1 and 2 are trusted caching nodes");
  foreach (bad_fwded_gaps[k]) begin
    owner_answer_round(ANS_BAD_FWDED, bad_fwded_gaps[k]);
    restart_if_quarantined();
  end
  for (int d = -1; d <= 1; d++) begin
    late_answer_round(d);
    early_setup();
  end
  cfg.rd_lat = 40;
  drain();
  check_memory();
  step(100);
  drain_log();
endtask

// COMPACK AROUND A PLAIN ANSWER
// Slot 3 is trusted and owns the line in UC, so R's ReadShared sends it
// SnpSharedFwd, and it answers SnpResp SC. R sends CompAck with the entry
// index of the snoop: long before the answer, long after it with memory
// slow to answer, and as soon as the answer shows at the port.
task fwd_plain_round(string what, int lead, int lag);
  nid_t r_nid = cfg.slot_nid[2];
  nid_t o_nid = cfg.slot_nid[3];
  mhn_txn t;
  laddr_t l;
  int since;
  int first;
  int s;
  int i;
  int a;
  int ack;
  int n = 0;

  l = fresh_line();
  make_state(3, l, ST_UC);
  force_ans(3, l, ST_SC, 0, 0);
  if (lead > 0) env.agents[3].my_snoop_delay = lead;
  if (lag > 0) cfg.rd_lat = 400;
  drain_log();
  first = log_recs.size();
  since = mhn_log::cycle;
  env.agents[2].hold_compack = 1;
  t = env.agents[2].issue(`MHN_OP_READ_SHARED, pa_of(l));
  wait_snoop(o_nid, l, since, s, i);
  if (lead <= 0) begin
    while (answer_port(o_nid, i, since) < 0 && n < 400) begin
      step(1);
      n++;
    end
    step(lag);
  end
  if (i >= 0) send_rsp_now(2, `MHN_RSP_COMP_ACK, txn_t'(i));
  step(4);
  while (answer_port(o_nid, i, since) < 0 && n < 400) begin
    step(1);
    n++;
  end
  a = port_cycle_of(1, CH_RSP, o_nid, `MHN_RSP_SNP_RESP, i, since);
  ack = port_cycle_of(1, CH_RSP, r_nid, `MHN_RSP_COMP_ACK, i, since);
  mhn_log::info($sformatf("%s: SnpSharedFwd in cycle %0d, answer %0d, CompAck %0d", what, s, a, ack));
  settle_round(ANS_RESP, t, a, ack, since);
  cfg.rd_lat = 40;
  env.agents[3].my_snoop_delay = -1;
  check(i >= 0 && snoops_seen(3, `MHN_SNP_SHARED_FWD, l, since) == 1,
        $sformatf("%s: the trusted owner got SnpSharedFwd (entry %0d)", what, i));
  check(a >= 0 && ack >= 0 && (lead > 0 ? a >= ack + lead / 2 : ack >= a + lag),
        $sformatf("%s: answer in cycle %0d, CompAck in cycle %0d", what, a, ack));
  judge_compack(what, ANS_RESP, 3, t, i, a, ack, since, first);
  line_after(what, l);
endtask

task test_compack_forward_window();
  early_setup();
  fwd_plain_round("CompAck before a plain owner answer", 40, 0);
  restart_if_quarantined();
  fwd_plain_round("CompAck after a plain owner answer", 0, 20);
  restart_if_quarantined();
  fwd_plain_round("CompAck just after a plain owner answer", 0, 0);
  drain();
  check_memory();
  step(100);
  drain_log();
endtask

// DISPATCH
task run_test(string name);
  case (name)
    "compack_owner_answer_sweep": test_compack_owner_answer_sweep();
    "compack_forward_window": test_compack_forward_window();
    "compack_answer_kinds": test_compack_answer_kinds();
    default: super.run_test(name);
  endcase
endtask

endclass
