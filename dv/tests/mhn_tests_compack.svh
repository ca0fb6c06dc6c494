// TESTS OF THE COMPACK PHASE OF A FORWARDING SNOOP
class mhn_tests_compack extends mhn_tests_errors;
  function new(mhn_cfg c);
    super.new(c);
  endfunction

// OWNER ANSWER KINDS
typedef enum int {
  ANS_DATA = 0,  // SnpRespData I, two beats on DAT
  ANS_RESP = 1,  // SnpResp on the snoop-response lane
  ANS_FWDED = 2  // SnpRespFwded I/SC after CompData to R
} owner_ans_e;

function string ans_name(owner_ans_e kind);
  case (kind)
    ANS_DATA: return "SnpRespData I";
    ANS_RESP: return "SnpResp";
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
  log_rec_t found[$];

  // the fault log
  if (!(early || refused)) check(records == 0, $sformatf("%s: no fault record (%0d)", what, records));
  else begin
    records_from(first, `MHN_FC_UNEXP_RSP, r_nid, found);
    check(found.size() == 1 && records == 1,
          $sformatf("%s: one record, UNEXP_RSP of R (%0d UNEXP_RSP of %0d)", what, found.size(), records));
    foreach (found[k]) begin
      log_rec_t r = found[k];
      check(r.trk_valid && r.trk == i && r.txn == i,
            $sformatf("%s: TRK_VALID 1, TRK and TXNID the entry %0d (%0d, %0d, %03h)", what, i, r.trk_valid, r.trk,
                      r.txn));
      check(r.opcode == `MHN_RSP_COMP_ACK && r.addr == t.addr && r.repeats == 0,
            $sformatf("%s: OPCODE CompAck, the line, REPEAT 0 (%02h, %012h, %0d)", what, r.opcode, r.addr,
                      r.repeats));
      check(r.cyc >= spec_cycle(from) && r.cyc <= spec_cycle(from) + 64,
            $sformatf("%s: CYCLE %0d within 64 cycles of the %s in cycle %0d", what, r.cyc,
                      early ? "answer" : "CompAck", spec_cycle(from)));
    end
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

// R's own CompAck is held until the grant shows whether it is owed. A
// grant whose last beat left by the cycle of the CompAck the test sent
// took that CompAck as its acknowledgement.
task settle_round(owner_ans_e kind, mhn_txn t, int a, int ack, int since);
  mhn_agent r = env.agents[2];
  int limit = (kind == ANS_RESP) ? 3000 : 1500;
  int n = 0;
  int g_last;
  if (kind == ANS_FWDED) wait_done(t, limit);
  else if (ack > a)
    while (t.beats != 2'b11 && n < limit) begin
      step(1);
      n++;
    end
  else step(300);
  g_last = last_port_cycle_of(0, CH_DAT, cfg.slot_nid[2], `MHN_DAT_COMP_DATA, t.txnid, since);
  if (kind != ANS_FWDED && t.beats == 2'b11 && g_last <= ack) begin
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

// The line serves a unique read from slot 0 and then R again
task line_after(string what, laddr_t l);
  int first = log_recs.size();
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
  check(log_recs.size() == first, $sformatf("%s: the later requests log nothing (%0d records)", what,
                                            log_recs.size() - first));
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
    default: force_ans(1, l, ST_I, 0, 0, 1, `MHN_ST_SC);
  endcase
  drain_log();
  first = log_recs.size();
  since = mhn_log::cycle;

  // the answer and the CompAck wait at the interconnect
  env.icn.hold_home[link] = 1;
  env.icn.hold_home[AckLane] = 1;
  t = env.agents[2].issue(`MHN_OP_READ_SHARED, pa_of(l));
  env.agents[2].hold_compack = kind != ANS_FWDED;
  wait_snoop(o_nid, l, since, s, i, 200);
  if (kind != ANS_FWDED && i >= 0) send_rsp_now(2, `MHN_RSP_COMP_ACK, txn_t'(i));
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
      port_cycle_of(1, CH_RSP, o_nid, kind == ANS_FWDED ? `MHN_RSP_SNP_RESP_FWDED : `MHN_RSP_SNP_RESP, i, since);
  ack = port_cycle_of(1, CH_RSP, r_nid, `MHN_RSP_COMP_ACK, i, since);
  check(a >= 0 && ack >= 0 && ack - a == d,
        $sformatf("%s: answer in cycle %0d, CompAck in cycle %0d, SnpSharedFwd in cycle %0d", what, a, ack, s));
  mhn_log::info($sformatf("%s: SnpSharedFwd in cycle %0d, answer %0d, CompAck %0d", what, s, a, ack));

  settle_round(kind, t, a, ack, since);
  check(i >= 0 && snoops_seen(1, `MHN_SNP_SHARED_FWD, l, since) == 1,
        $sformatf("%s: the owner got SnpSharedFwd (entry %0d)", what, i));
  judge_compack(what, kind, 1, t, i, a, ack, since, first);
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
    default: super.run_test(name);
  endcase
endtask

endclass
