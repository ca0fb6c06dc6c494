// TESTS OF THE QUARANTINE VIEW AT A TIMEOUT
class mhn_tests_quar extends mhn_tests_credit;
  function new(mhn_cfg c);
    super.new(c);
  endfunction

// KNOBS PER TEST
function void configure_test(string name);
  super.configure_test(name);
  if (name == "quar_expiry_view") begin
    cfg.n_cache = 6;
    cfg.n_io = 2;
  end
endfunction

// FLITS OF A NODE AROUND ITS SNOOP EXPIRY
// A sharer never answers a SnpUnique. In a quiet slice no wait of the
// Timeouts rules holds the expiry back, so the expiry cycle is E = s + T + 1.
// In one cycle, E + offset, the node puts a flit on every input: a ReadNoSnp
// on REQ, a CompAck of no transaction on the acknowledgement lane, a SnpResp
// to no snoop on the snoop-response lane and a write beat of no write on
// DAT. Offset -1 puts them at the deadline, so every input shows its flit in
// the expiry cycle and takes it: the two RSP flits are UNEXP_RSP, the beat
// UNEXP_DAT, and the ReadNoSnp, which reaches L4 after the quarantine, ends
// with one Comp NDERR and no record. From offset 0 every flit is refused and
// logged QUARANTINED, and the ReadNoSnp gets one Comp NDERR.
task expiry_edge(int slot, int offset, int T);
  mhn_txn tr;
  mhn_txn tq;
  int port[4];  // REQ, acknowledgement lane, snoop-response lane, DAT
  laddr_t l = fresh_line();
  laddr_t n = fresh_nosnp_line();
  nid_t node = cfg.slot_nid[slot];
  string what = $sformatf("flits %0d cycles after the expiry", offset);
  int s = -1;
  int e;
  int mark;
  int refused;
  int first_rec;
  int q;
  bit [31:0] w;
  rsp_t r;
  dat_t d;
  log_rec_t found[$];

  // a sharer that is not the owner, so the expiry poisons nothing
  make_state(5, l, ST_SC);
  make_state(slot, l, ST_SC);
  expect_state(slot, l, ST_SC, $sformatf("%s: setup sharer", what));
  step(50);
  drain_log();
  first_rec = log_recs.size();
  mark = mhn_log::cycle;
  env.agents[slot].silent_next_snoop = 1;
  tr = env.agents[0].issue(`MHN_OP_READ_UNIQUE, pa_of(l));
  while (s < 0 && mhn_log::cycle < mark + 200) begin
    step(1);
    s = port_cycle_of(0, CH_SNP, node, -1, -1, mark);
  end
  check(s >= 0, $sformatf("%s: the sharer was snooped", what));
  e = s + T + 1;

  // one flit on every input, valid at the port in E + offset
  wait_cycle(e + offset - 2);
  env.agents[slot].faults_total++;
  tq = env.agents[slot].issue(`MHN_OP_READ_NO_SNP, pa_of(n));
  r = '{default: 0};
  r.opcode = `MHN_RSP_COMP_ACK;
  r.txn = txn_t'(12'hE40 + slot);
  env.agents[slot].send_rsp_home(r);
  r = '{default: 0};
  r.opcode = `MHN_RSP_SNP_RESP;
  r.resp = `MHN_ST_I;
  r.txn = txn_t'(12'hE50 + slot);
  env.agents[slot].send_rsp_home(r);
  d = '{default: 0};
  d.opcode = `MHN_DAT_NON_COPY_BACK_WR_DATA;
  d.txn = txn_t'(12'hE60 + slot);
  d.be = '1;
  env.agents[slot].send_dat(d, 1);
  step(4);
  port[0] = tq.sent_cycle;
  port[1] = port_cycle_of(1, CH_RSP, node, `MHN_RSP_COMP_ACK, 12'hE40 + slot, mark);
  port[2] = port_cycle_of(1, CH_RSP, node, `MHN_RSP_SNP_RESP, 12'hE50 + slot, mark);
  port[3] = port_cycle_of(1, CH_DAT, node, `MHN_DAT_NON_COPY_BACK_WR_DATA, 12'hE60 + slot, mark);
  foreach (port[i])
    check(port[i] == e + offset, $sformatf("%s: stimulus on input %0d valid at %0d, expiry cycle %0d", what, i,
                                             port[i], e));
  check(port_cycle_of(1, CH_RSP, node, `MHN_RSP_SNP_RESP, -1, mark) == port[2],
        $sformatf("%s: the sharer sent no answer of its own", what));

  wait_done(tq, 2000);
  wait_done(tr, 4000);
  step(150);
  drain_log();

  // the request of another node is served without the sharer
  check(tr.done && !tr.rejected, $sformatf("%s: the ReadUnique of slot 0 completes", what));

  // the node's ReadNoSnp: one Comp NDERR and nothing else in every case
  check(tq.done && tq.rejected && tq.comp_err == `MHN_ERR_NDERR, $sformatf("%s: ReadNoSnp gets Comp NDERR", what));
  check(count_port(0, CH_RSP, node, -1, tq.txnid, port[0]) == 1 &&
        count_port(0, CH_DAT, node, -1, tq.txnid, port[0]) == 0,
        $sformatf("%s: ReadNoSnp gets one response and no data", what));
  check(env.mem.reads_to(n) == 0, $sformatf("%s: no memory read for the ReadNoSnp", what));

  // the expiry and the quarantine
  expect_record(`MHN_FC_SNP_TIMEOUT, node, e, what);
  if (records_of(`MHN_FC_SNP_TIMEOUT, node, found) != 0)
    check(found[0].cyc >= spec_cycle(e), $sformatf("%s: SNP_TIMEOUT logged in cycle %0d, the wait expired after %0d",
                                                   what, found[0].cyc, spec_cycle(e - 1)));
  expect_record(`MHN_FC_QUARANTINE, node, e, what);
  expect_quarantined(slot, 1, what);

  // the verdict on each flit
  refused = offset >= 0 ? 4 : 0;
  q = faults_logged(`MHN_FC_QUARANTINED, node);
  check(q == refused, $sformatf("%s: %0d flits logged QUARANTINED (expected %0d)", what, q, refused));
  q = faults_logged(`MHN_FC_UNEXP_RSP, node);
  check(q == (offset < 0 ? 2 : 0), $sformatf("%s: %0d UNEXP_RSP (expected %0d)", what, q, offset < 0 ? 2 : 0));
  q = faults_logged(`MHN_FC_UNEXP_DAT, node);
  check(q == (offset < 0 ? 1 : 0), $sformatf("%s: %0d UNEXP_DAT (expected %0d)", what, q, offset < 0 ? 1 : 0));
  for (int i = first_rec; i < log_recs.size(); i++) begin
    log_rec_t x = log_recs[i];
    if (!x.src_valid || x.src != node) continue;
    if (x.cls == `MHN_FC_QUARANTINED || x.cls == `MHN_FC_UNEXP_RSP || x.cls == `MHN_FC_UNEXP_DAT)
      check(x.cyc >= spec_cycle(e + offset) && x.cyc <= spec_cycle(e + offset) + 64,
            $sformatf("%s: %s logged %0d cycles after the flits", what, fault_name(x.cls), x.cyc - spec_cycle(e + offset)));
    else
      check(x.cls == `MHN_FC_SNP_TIMEOUT || x.cls == `MHN_FC_QUARANTINE,
            $sformatf("%s: record of class %s", what, fault_name(x.cls)));
  end
  apb_read(`MHN_REG_NODE_FAULTS + 12'(4 * slot), w);
  check(w == (offset < 0 ? 4 : 5), $sformatf("%s: NODE_FAULTS counts the timeout and the flit faults (%0d, expected %0d)",
                                             what, w, offset < 0 ? 4 : 5));
endtask

task test_quar_expiry_view();
  int T = 32;
  bring_up();
  env.keep_port_log = 1;
  apb_write(`MHN_REG_SNP_TIMEOUT, T);
  apb_write(`MHN_REG_QUAR_THRESHOLD, 0);
  env.snp_timeout = T;
  expiry_edge(1, -1, T);
  expiry_edge(2, 0, T);
  expiry_edge(3, 1, T);
  drain();
endtask

// DISPATCH
task run_test(string name);
  case (name)
    "quar_expiry_view": test_quar_expiry_view();
    default: super.run_test(name);
  endcase
endtask
endclass
