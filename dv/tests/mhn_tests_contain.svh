// CONTAINMENT CASES FROM THE SPECIFICATION
class mhn_tests_contain extends mhn_tests_mutants;
  function new(mhn_cfg c);
    super.new(c);
  endfunction

// KNOBS PER TEST
function void configure_test(string name);
  super.configure_test(name);
  if (name == "contain_entry_repeat") begin
    cfg.n_cache = 8;
    cfg.untrusted = 32'h0000_0070;
  end
  if (name == "contain_write_burst" || name == "contain_snp_queue_full") begin
    cfg.n_cache = 6;
  end
  if (name == "contain_snp_queue_full") cfg.untrusted = 32'h0000_000E;
  if (name == "contain_sweep_backinv" || name == "contain_sweep_wait" || name == "contain_backinv_quar") begin
    cfg.n_cache = 8;
    cfg.untrusted = 32'h0000_000C;
  end
  if (name == "sweep_entry_room") begin
    cfg.n_cache = 16;
    cfg.n_io = 0;
  end
endfunction

// HELPERS
// Faults of a class from a node, merged ones included, over the records
// popped so far
function int fault_total(int cls, nid_t src);
  log_rec_t found[$];
  int n = 0;
  void'(records_of(cls, src, found));
  foreach (found[i]) n += found[i].repeats + 1;
  return n;
endfunction

task class_count_of(int cls, output int n);
  bit [31:0] w;
  apb_read(`MHN_REG_CLASS_COUNT + 12'(4 * cls), w);
  n = w;
endtask

task node_faults_of(int slot, output int n);
  bit [31:0] w;
  apb_read(`MHN_REG_NODE_FAULTS + 12'(4 * slot), w);
  n = w;
endtask

task expect_class_count(int cls, int n, string what);
  int w;
  class_count_of(cls, w);
  check(w == n, $sformatf("%s: CLASS_COUNT of %s is %0d (%0d)", what, fault_name(cls), n, w));
endtask

task expect_node_faults(int slot, int n, string what);
  int w;
  node_faults_of(slot, w);
  check(w == n, $sformatf("%s: NODE_FAULTS of slot %0d is %0d (%0d)", what, slot, n, w));
endtask

// Every record of a class from a node shows the flit of its first fault
// and is written within 64 cycles of it. With names_entry the record names
// the entry and its line, as a CompAck fault on an active entry does.
// Otherwise it names no entry and shows address 0, as a fault of a write
// data beat does.
function void expect_entry_records(int cls, nid_t src, int trk, int opcode, txn_t txn, laddr_t l,
                                   int first_port, bit names_entry, string what);
  log_rec_t found[$];
  void'(records_of(cls, src, found));
  foreach (found[i]) begin
    log_rec_t r = found[i];
    if (names_entry) begin
      check(r.trk_valid && r.trk == trk, $sformatf("%s: %s record names entry %0d (valid %0d, entry %0d)", what,
                                                   fault_name(cls), trk, r.trk_valid, r.trk));
      check(r.addr == pa_of(l), $sformatf("%s: %s record shows the entry's line (%012h)", what, fault_name(cls),
                                          r.addr));
    end else
      check(!r.trk_valid && r.trk == 0 && r.addr == 0,
            $sformatf("%s: %s record names no entry and shows address 0 (valid %0d, entry %0d, %012h)", what,
                      fault_name(cls), r.trk_valid, r.trk, r.addr));
    check(r.opcode == opcode && r.txn == txn,
          $sformatf("%s: %s record shows the flit's opcode %02h and TxnID %03h (%02h, %03h)", what,
                    fault_name(cls), opcode, txn, r.opcode, r.txn));
    check(r.cyc >= spec_cycle(first_port) && r.cyc <= spec_cycle(first_port) + 64,
          $sformatf("%s: %s record written %0d cycles after the first fault's flit", what, fault_name(cls),
                    r.cyc - spec_cycle(first_port)));
  end
endfunction

// One NonCopyBackWrData beat of a held write, sent now
function void send_beat_now(int slot, mhn_txn t, int beat);
  dat_t d = '{default: 0};
  d.opcode = `MHN_DAT_NON_COPY_BACK_WR_DATA;
  d.tgt = t.home;
  d.txn = t.dbid;
  d.dataid = beat[0];
  d.be = t.wbe[beat*32+:32];
  d.data = t.wdata[beat*256+:256];
  d.poison = t.wpoison[beat*4+:4];
  t.data_sent = 1;
  env.agents[slot].send_dat(d, 1);
endfunction

function void send_rsp_now(int slot, bit [4:0] opcode, txn_t txn);
  rsp_t r = '{default: 0};
  r.opcode = opcode;
  r.txn = txn;
  env.agents[slot].send_rsp_home(r);
endfunction

// A write from a slot whose data the test sends beat by beat
task held_write(int slot, laddr_t l, line_t v, output mhn_txn t);
  mhn_req_opts o = opts();
  o.has_data = 1;
  o.data = v;
  env.agents[slot].hold_wdata = 1;
  t = env.agents[slot].issue(`MHN_OP_WRITE_UNIQUE_FULL, pa_of(l), o);
  wait_dbid(t);
  take_held(slot, t);
  env.agents[slot].hold_wdata = 0;
  step(2);
endtask

// REPEATED FAULTS IN ONE TRACKER ENTRY
// Logging: a fault of the class and node of a waiting record merges into it,
// and counters count every fault. Whether the first record was already
// written when the second fault came is not visible, so each case checks
// that the records of its class and node hold exactly its faults, and
// CLASS_COUNT and NODE_FAULTS count each one. Faults of one class and node
// in the same port cycle must share one record.
task test_contain_entry_repeat();
  mhn_txn t;
  mhn_txn ta;
  mhn_txn tb;
  mhn_txn tc;
  laddr_t la;
  laddr_t lb;
  laddr_t lc;
  line_t vb;
  line_t vc;
  int snp;
  int ack;
  int dup[2];
  int fwded;
  int beat_port[4];
  int same_port[3];
  bring_up();
  env.keep_port_log = 1;
  apb_write(`MHN_REG_QUAR_THRESHOLD, 0);

  // two duplicate CompAcks while the entry waits for the owner's SnpRespFwded
  la = fresh_line();
  req(1, `MHN_OP_READ_UNIQUE, la, t);
  check(t.done && t.rresp == `MHN_ST_UC, "trusted owner holds the line UC");
  force_ans(1, la, ST_SC, 0, 0, 1, `MHN_ST_SC);
  env.agents[1].answer_rsp_delay = 60;
  env.agents[4].faults_total++;
  ta = env.agents[4].issue(`MHN_OP_READ_SHARED, pa_of(la));
  wait_done(ta);
  check(ta.done && ta.rsrc == cfg.slot_nid[1] && ta.rresp == `MHN_ST_SC,
        "untrusted requester gets the owner's forwarded CompData SC");
  send_rsp_now(4, `MHN_RSP_COMP_ACK, ta.rdbid);
  step(1);
  send_rsp_now(4, `MHN_RSP_COMP_ACK, ta.rdbid);
  step(120);
  env.agents[1].answer_rsp_delay = 0;
  snp = port_cycle_of(0, CH_SNP, cfg.slot_nid[1], `MHN_SNP_SHARED_FWD, -1, ta.sent_cycle);
  ack = port_cycle_of(1, CH_RSP, cfg.slot_nid[4], `MHN_RSP_COMP_ACK, ta.rdbid, ta.sent_cycle);
  dup[0] = port_cycle_of(1, CH_RSP, cfg.slot_nid[4], `MHN_RSP_COMP_ACK, ta.rdbid, ack + 1);
  dup[1] = port_cycle_of(1, CH_RSP, cfg.slot_nid[4], `MHN_RSP_COMP_ACK, ta.rdbid, dup[0] + 1);
  fwded = port_cycle_of(1, CH_RSP, cfg.slot_nid[1], `MHN_RSP_SNP_RESP_FWDED, -1, snp);
  check(snp >= 0, "stimulus: SnpSharedFwd sent to the trusted owner");
  check(ack >= 0 && dup[0] > ack && dup[1] > dup[0] && dup[1] - ack <= 3,
        $sformatf("stimulus: CompAck and two duplicates within three cycles (%0d, %0d, %0d)", ack, dup[0], dup[1]));
  check(fwded > dup[1], $sformatf("stimulus: the entry still waits for SnpRespFwded (%0d) after both duplicates",
                                  fwded));

  // two repeated DataID 0 beats of one WriteUniqueFull
  lb = fresh_line();
  vb = env.rng.line();
  env.agents[5].faults_total++;
  held_write(5, lb, vb, tb);
  for (int k = 0; k < 3; k++) begin
    send_beat_now(5, tb, 0);
    step(1);
  end
  send_beat_now(5, tb, 1);
  wait_done(tb);
  check(tb.done && tb.comp_err == `MHN_ERR_OK, "the write with repeated beats completes OK");
  for (int k = 0; k < 4; k++)
    beat_port[k] = port_cycle_of(1, CH_DAT, cfg.slot_nid[5], `MHN_DAT_NON_COPY_BACK_WR_DATA, tb.dbid,
                                 k == 0 ? tb.sent_cycle : beat_port[k-1] + 1);
  check(beat_port[1] == beat_port[0] + 1 && beat_port[2] == beat_port[0] + 2 && beat_port[3] == beat_port[0] + 3,
        "stimulus: the four beats in consecutive cycles");

  // two classes in one entry, and two faults of one class in one cycle: a
  // repeated beat, a CompAck to a write and a SnpResp from a node the
  // entry never snooped, all in the same cycle
  lc = fresh_line();
  vc = env.rng.line();
  env.agents[6].faults_total++;
  held_write(6, lc, vc, tc);
  send_beat_now(6, tc, 0);
  step(2);
  send_beat_now(6, tc, 0);
  send_rsp_now(6, `MHN_RSP_COMP_ACK, tc.dbid);
  send_rsp_now(6, `MHN_RSP_SNP_RESP, tc.dbid);
  step(2);
  send_beat_now(6, tc, 1);
  wait_done(tc);
  check(tc.done && tc.comp_err == `MHN_ERR_OK, "the write with the faulty flits completes OK");
  begin
    int first = port_cycle_of(1, CH_DAT, cfg.slot_nid[6], `MHN_DAT_NON_COPY_BACK_WR_DATA, tc.dbid, tc.sent_cycle);
    same_port[0] = port_cycle_of(1, CH_DAT, cfg.slot_nid[6], `MHN_DAT_NON_COPY_BACK_WR_DATA, tc.dbid, first + 1);
  end
  same_port[1] = port_cycle_of(1, CH_RSP, cfg.slot_nid[6], `MHN_RSP_COMP_ACK, tc.dbid, tc.sent_cycle);
  same_port[2] = port_cycle_of(1, CH_RSP, cfg.slot_nid[6], `MHN_RSP_SNP_RESP, tc.dbid, tc.sent_cycle);
  check(same_port[0] >= 0 && same_port[1] == same_port[0] && same_port[2] == same_port[0],
        $sformatf("stimulus: repeated beat, CompAck and SnpResp in one cycle (%0d, %0d, %0d)", same_port[0],
                  same_port[1], same_port[2]));

  step(150);
  drain_log();
  mem_settle();
  check(mem_line(lb) == vb && env.mem.read_poison(lb) == 0, "memory holds the write with repeated beats");
  check(mem_line(lc) == vc && env.mem.read_poison(lc) == 0, "memory holds the write with the faulty flits");

  // duplicate CompAcks: two faults, DUP_COMPACK, on the active entry
  check(fault_total(`MHN_FC_DUP_COMPACK, cfg.slot_nid[4]) == 2,
        $sformatf("two duplicate CompAcks logged as DUP_COMPACK, merged or not (%0d)",
                  fault_total(`MHN_FC_DUP_COMPACK, cfg.slot_nid[4])));
  check(fault_total(`MHN_FC_UNEXP_RSP, cfg.slot_nid[4]) == 0, "no duplicate CompAck of the active entry is UNEXP_RSP");
  expect_entry_records(`MHN_FC_DUP_COMPACK, cfg.slot_nid[4], int'(ta.rdbid), `MHN_RSP_COMP_ACK, ta.rdbid, la, dup[0], 1,
                       "duplicate CompAcks");
  expect_node_faults(4, 2, "duplicate CompAcks");

  // repeated beats: two UNEXP_DAT faults
  check(fault_total(`MHN_FC_UNEXP_DAT, cfg.slot_nid[5]) == 2,
        $sformatf("two repeated beats logged as UNEXP_DAT, merged or not (%0d)",
                  fault_total(`MHN_FC_UNEXP_DAT, cfg.slot_nid[5])));
  expect_entry_records(`MHN_FC_UNEXP_DAT, cfg.slot_nid[5], int'(tb.dbid), `MHN_DAT_NON_COPY_BACK_WR_DATA, tb.dbid, lb,
                       beat_port[1], 0, "repeated beats");
  expect_node_faults(5, 2, "repeated beats");

  // one cycle: UNEXP_DAT alone, and the two UNEXP_RSP in one record
  begin
    log_rec_t found[$];
    int n;
    check(fault_total(`MHN_FC_UNEXP_DAT, cfg.slot_nid[6]) == 1 && records_of(`MHN_FC_UNEXP_DAT, cfg.slot_nid[6], found) == 1,
          $sformatf("the repeated beat beside other classes has its own UNEXP_DAT record (%0d faults)",
                    fault_total(`MHN_FC_UNEXP_DAT, cfg.slot_nid[6])));
    expect_entry_records(`MHN_FC_UNEXP_DAT, cfg.slot_nid[6], int'(tc.dbid), `MHN_DAT_NON_COPY_BACK_WR_DATA, tc.dbid,
                         lc, same_port[0], 0, "repeated beat beside other classes");
    // The two lanes are checked by different units, so the faults merge only
    // if the first record still waits when the second is reported.
    n = records_of(`MHN_FC_UNEXP_RSP, cfg.slot_nid[6], found);
    check((n == 1 && found[0].repeats == 1) ||
              (n == 2 && found[0].repeats == 0 && found[1].repeats == 0 && found[0].opcode != found[1].opcode),
          $sformatf("CompAck to a write and SnpResp to an entry that never snooped the node, in one cycle: one UNEXP_RSP record with REPEAT 1 or one record each (%0d records, %0d faults)",
                    n, fault_total(`MHN_FC_UNEXP_RSP, cfg.slot_nid[6])));
    // the CompAck names its active entry, the SnpResp of a node never snooped names none
    foreach (found[i])
      if (found[i].opcode == `MHN_RSP_COMP_ACK)
        check(found[i].trk_valid && found[i].trk == int'(tc.dbid) && found[i].addr == pa_of(lc),
              $sformatf("UNEXP_RSP record of the CompAck names entry %0d and its line (valid %0d, entry %0d, %012h)",
                        tc.dbid, found[i].trk_valid, found[i].trk, found[i].addr));
      else
        check(!found[i].trk_valid && found[i].trk == 0 && found[i].addr == 0,
              $sformatf("UNEXP_RSP record of the SnpResp names no entry (valid %0d, entry %0d, %012h)",
                        found[i].trk_valid, found[i].trk, found[i].addr));
    foreach (found[i]) begin
      check(found[i].txn == tc.dbid && (found[i].opcode == `MHN_RSP_COMP_ACK || found[i].opcode == `MHN_RSP_SNP_RESP),
            $sformatf("UNEXP_RSP record shows one of the two flits (opcode %02h, TxnID %03h)", found[i].opcode,
                      found[i].txn));
      check(found[i].cyc >= spec_cycle(same_port[0]) && found[i].cyc <= spec_cycle(same_port[0]) + 64,
            $sformatf("UNEXP_RSP record written %0d cycles after its flits", found[i].cyc - spec_cycle(same_port[0])));
    end
  end
  expect_node_faults(6, 3, "two classes in one entry");

  // nothing else, and the counters count every fault
  expect_class_count(`MHN_FC_DUP_COMPACK, 2, "all cases");
  expect_class_count(`MHN_FC_UNEXP_DAT, 3, "all cases");
  expect_class_count(`MHN_FC_UNEXP_RSP, 2, "all cases");
  begin
    int others = 0;
    foreach (log_recs[i])
      if (!(log_recs[i].cls inside {`MHN_FC_DUP_COMPACK, `MHN_FC_UNEXP_DAT, `MHN_FC_UNEXP_RSP})) others++;
    check(others == 0, $sformatf("no record of another class (%0d)", others));
  end
  expect_quarantined(4, 0, "threshold off");
  drain();
  check_memory();
endtask

// RELEASE SWEEP AGAINST BACK-INVALIDATIONS
// Slot 2 owns dirty lines in four sets and slot 3 in a fifth, and both are
// quarantined. Slot 3's release runs first, so slot 2's release waits for a
// whole sweep. Meanwhile the good nodes read far more lines of those sets
// than a set has ways, so the filter evicts slot 2's lines with
// back-invalidations, and a good node reads some of slot 2's lines itself.
// Whichever path hands a line over (the lookup, a back-invalidation or the
// sweep), the line is posted poisoned once and logged OWNER_LOST against
// its owner once. A line that loses its owner record without that reads
// clean, and the test names it. Without the fills (contain_sweep_wait) only
// the sweeps and the two reads hand the lines over. With the fills before
// any release is asked (contain_backinv_quar) the back-invalidations and
// the two reads hand them over before the sweeps start.
laddr_t q_lines[$];
int q_slot_of[laddr_t];
laddr_t shared_lines[$];

task read_fill(laddr_t fill[$], int good[$], ref mhn_txn ts[$]);
  foreach (fill[i]) begin
    ts.push_back(env.agents[good[i % good.size()]].issue(`MHN_OP_READ_SHARED, pa_of(fill[i])));
    step(3);
  end
endtask

task check_owned_read(int slot, laddr_t l, string when);
  mhn_txn t;
  req(slot, `MHN_OP_READ_SHARED, l, t, null, 8000);
  check(t.done && !t.rejected && t.rresperr == `MHN_ERR_OK && t.rpoison == 8'hFF,
        $sformatf("line %011h owned by quarantined slot %0d, read %s: every chunk poisoned with RespErr OK (poison %02h, RespErr %0d)%s",
                  l, q_slot_of[l], when, t.rpoison, t.rresperr,
                  t.rpoison == 0 ? "; the owner record was lost without a poisoned write" : ""));
  if (t.done) req(slot, `MHN_OP_EVICT, l, t);
endtask

task sweep_case(bit with_fill, bit fill_first, string name);
  int sets[5] = '{12'h0A3, 12'h1C5, 12'h2E9, 12'h35B, 12'h471};
  int good[$] = '{0, 1, 4, 5, 6, 7};
  laddr_t fill[5][$];
  laddr_t lines[$];
  mhn_txn ts[$];
  mhn_txn t;
  line_t v;
  bit [31:0] w;
  int n;
  int n_bi = 0;
  int since;
  int rel_since;
  int q_done = -1;
  int q2_done = -1;
  bring_up();
  env.keep_port_log = 1;
  apb_write(`MHN_REG_QUAR_THRESHOLD, 1);

  // owners: slot 2 three lines in each of sets 0 to 3, slot 3 two in set 4;
  // each of sets 0 to 3 also has a line slot 2 holds shared under a good owner
  for (int s = 0; s < 5; s++) begin
    int owner = (s < 4) ? 2 : 3;
    lines.delete();
    set_lines_of(sets[s], (s < 4) ? 4 : 2, lines);
    foreach (lines[i]) begin
      if (s < 4 && i == 3) begin
        req(0, `MHN_OP_READ_SHARED, lines[i], t);
        req(2, `MHN_OP_READ_SHARED, lines[i], t);
        check(env.agents[2].state(lines[i]) == ST_SC, "slot 2 holds a good owner's line shared");
        shared_lines.push_back(lines[i]);
        continue;
      end
      own_dirty(owner, lines[i], v);
      q_lines.push_back(lines[i]);
      q_slot_of[lines[i]] = owner;
    end
    set_lines_of(sets[s], 20, fill[s]);
  end

  // both quarantined by one counted fault at threshold 1, then reset
  for (int s = 2; s <= 3; s++) begin
    env.leave_checks(env.agents[s]);
    env.agents[s].faults_total++;
    send_rsp_now(s, `MHN_RSP_COMP_ACK, 12'hF40);
  end
  step(100);
  for (int s = 2; s <= 3; s++) begin
    expect_quarantined(s, 1, "one fault at threshold 1");
    env.agents[s].reset();
    env.agents[s].silent = 1;
  end
  start_log_popper(0);
  since = mhn_log::cycle;

  // every set filled before any release is asked
  if (fill_first) begin
    foreach (fill[s]) read_fill(fill[s], good, ts);
    foreach (ts[i]) wait_done(ts[i], 8000);
    check_owned_read(0, q_lines[0], "after the fills, no release asked");
    check_owned_read(1, q_lines[6], "after the fills, no release asked");
  end

  // slot 3's sweep runs while slot 2's release waits
  apb_write(`MHN_REG_QUAR_RELEASE, 3);
  step(4);
  apb_write(`MHN_REG_QUAR_RELEASE, 2);
  step(4);
  apb_read(`MHN_REG_STATUS, w);
  check(w[1], "STATUS.RELEASE_BUSY while the releases wait and run");
  rel_since = mhn_log::cycle;

  // fill sets 0 and 1 while slot 2's release waits, and read one of its lines
  if (with_fill) begin
    read_fill(fill[0], good, ts);
    read_fill(fill[1], good, ts);
  end else step(120);
  check_owned_read(0, q_lines[0], "while its release waits");
  foreach (ts[i]) wait_done(ts[i], 8000);
  apb_read(`MHN_REG_QUAR_STATUS, w);
  check(w[2], "slot 2 still quarantined after the first fills");
  if (!w[3]) mhn_log::info("slot 3's sweep ended before the first fills completed");

  // wait for slot 3's sweep to end, then fill sets 2 and 3 while slot 2's runs
  n = 0;
  do begin
    step(50);
    n += 50;
    apb_read(`MHN_REG_QUAR_STATUS, w);
  end while (w[3] && n < 80000);
  q2_done = mhn_log::cycle - rel_since;
  check(!w[3], $sformatf("slot 3's release done (%0d cycles after the request)", q2_done));
  check(w[2], "slot 2's release still running when slot 3's ends");
  if (with_fill) begin
    read_fill(fill[2], good, ts);
    read_fill(fill[3], good, ts);
    read_fill(fill[4], good, ts);
  end
  check_owned_read(1, q_lines[6], "while its sweep runs");
  foreach (ts[i]) wait_done(ts[i], 8000);
  n = 0;
  do begin
    step(50);
    n += 50;
    apb_read(`MHN_REG_QUAR_STATUS, w);
  end while (w[2] && n < 80000);
  q_done = mhn_log::cycle - rel_since;
  check(!w[2], $sformatf("slot 2's release done (%0d cycles after the request)", q_done));

  // the fills took victims with back-invalidations
  foreach (fill[s]) foreach (fill[s][i]) for (int g = 0; g < 8; g++)
    n_bi += snoops_seen(g, `MHN_SNP_CLEAN_INVALID, fill[s][i], since);
  $display("%s releases done %0d (slot 3) and %0d (slot 2) cycles after the requests, back-invalidations of filler lines %0d",
           name, q2_done, q_done, n_bi);
  if (with_fill || fill_first) check(n_bi > 0, "the fills evicted lines of the full sets");
  foreach (ts[i]) check(ts[i].done && ts[i].rpoison == 0 && ts[i].rresperr == `MHN_ERR_OK,
                        $sformatf("good node's read of a line no faulty node owned is clean (%011h poison %02h)",
                                  ts[i].line, ts[i].rpoison));

  // every owned line reads poisoned, a shared one clean
  foreach (q_lines[i]) if (i != 0 && i != 6) check_owned_read(good[i % good.size()], q_lines[i], "after the releases");
  foreach (shared_lines[i]) begin
    req(4, `MHN_OP_READ_ONCE, shared_lines[i], t);
    check(t.done && t.rpoison == 0 && t.rresperr == `MHN_ERR_OK,
          $sformatf("line %011h that slot 2 held only shared reads clean (poison %02h)", shared_lines[i], t.rpoison));
  end
  mem_settle();
  foreach (q_lines[i])
    check(env.mem.read_poison(q_lines[i]) == 8'hFF,
          $sformatf("memory holds line %011h of slot %0d with every chunk poisoned (%02h)", q_lines[i],
                    q_slot_of[q_lines[i]], env.mem.read_poison(q_lines[i])));

  // one OWNER_LOST a line, against its owner
  step(100);
  stop_log_popper();
  drain_log();
  check(fault_total(`MHN_FC_OWNER_LOST, cfg.slot_nid[2]) == 12,
        $sformatf("twelve OWNER_LOST faults against slot 2, one a line (%0d)", fault_total(`MHN_FC_OWNER_LOST,
                                                                                       cfg.slot_nid[2])));
  check(fault_total(`MHN_FC_OWNER_LOST, cfg.slot_nid[3]) == 2,
        $sformatf("two OWNER_LOST faults against slot 3, one a line (%0d)", fault_total(`MHN_FC_OWNER_LOST,
                                                                                     cfg.slot_nid[3])));
  n = 0;
  foreach (log_recs[i]) if (log_recs[i].cls == `MHN_FC_OWNER_LOST) n += log_recs[i].repeats + 1;
  check(n == 14, $sformatf("no other OWNER_LOST (%0d in all)", n));
  drain();
endtask

// ATOMICS AFTER A FAILED WRITE OF THEIR LINE
// A WriteUniqueFull posts line v and its B comes back SLVERR. An atomic
// whose request arrives after that B sees every chunk poisoned, so it is
// not performed and answers DERR, and memory keeps every chunk poisoned. An
// atomic whose request arrived before the B may take v or the poisoned
// line, and memory ends with what it then posts. With a newer write that
// rewrote the target chunk after the failure, the atomic is performed on
// that chunk and every chunk it did not write stays poisoned.
task failed_write(laddr_t l, line_t v, bit release_b);
  mhn_txn tw;
  mhn_req_opts o = opts();
  int n = 0;
  o.has_data = 1;
  o.data = v;
  env.mem.wr_err_once[l] = 2'b10;
  env.mem.hold_b[l] = 1;
  req(17, `MHN_OP_WRITE_UNIQUE_FULL, l, tw, o);
  check(tw.done && tw.comp_err == `MHN_ERR_OK, "the write is posted while its B is held");
  while (env.mem.writes_to(l) == 0 && n < 1000) begin
    step(1);
    n++;
  end
  check(env.mem.writes_to(l) == 1, "the write is on AXI");
  env.golden.make_unknown(l, 1);
  if (!release_b) return;
  step(cfg.wr_lat + 4);
  env.mem.hold_b.delete(l);
  n = 0;
  while (b_cycle_of(l, 0) < 0 && n < 1000) begin
    step(1);
    n++;
  end
  check(b_cycle_of(l, 0) >= 0, "the SLVERR B is back");
endtask

task read_back(laddr_t l, poison_t pz, line_t v, line_t known, string what);
  mhn_txn t;
  env.golden.make_unknown(l, 1);
  req(17, `MHN_OP_READ_ONCE, l, t);
  check(t.done && t.rresperr == `MHN_ERR_OK && t.rpoison == pz,
        $sformatf("%s: a later read gets poison %02h with RespErr OK (%02h, RespErr %0d)", what, pz, t.rpoison,
                  t.rresperr));
  check((t.rdata & known) == (v & known), $sformatf("%s: a later read gets the expected bytes", what));
  mem_settle();
  check(env.mem.read_poison(l) == pz, $sformatf("%s: memory poison %02h (%02h)", what, pz, env.mem.read_poison(l)));
  check((mem_line(l) & known) == (v & known), $sformatf("%s: memory holds the expected bytes", what));
endtask

function line_t chunk_bits(poison_t keep);
  line_t m = 0;
  for (int c = 0; c < 8; c++) if (keep[c]) m[c*64+:64] = '1;
  return m;
endfunction

task test_contain_atomic_wr_err();
  mhn_txn t;
  mhn_txn tw;
  mhn_req_opts o;
  laddr_t l;
  line_t v;
  line_t w2;
  line_t pay;
  bemask_t be;
  bit [6:0] op = `MHN_OP_ATOMIC_LOAD + `MHN_AOP_ADD;
  bring_up();
  apb_write(`MHN_REG_QUAR_THRESHOLD, 0);

  // request after the failing B, the poisoned rewrite's B held
  l = fresh_line();
  v = env.rng.line();
  failed_write(l, v, 1);
  env.mem.hold_b[l] = 1;
  o = opts();
  o.atomic_bytes = 8;
  o.operand = 128'h1111_2222_3333_4444;
  t = env.agents[16].issue(op, pa_of(l) + 48'd8, o);
  step(80);
  env.mem.hold_b.delete(l);
  wait_done(t);
  check(t.done && t.got_dbid && t.rresperr == `MHN_ERR_DERR && t.rpoison == 8'hFF,
        $sformatf("AtomicLoad after the SLVERR B: old line every chunk poisoned, DERR (poison %02h, RespErr %0d)",
                  t.rpoison, t.rresperr));
  read_back(l, 8'hFF, 0, 0, "AtomicLoad after the SLVERR B");
  check(env.mem.writes_to(l) == 2, $sformatf("the write and its poisoned rewrite only (%0d AXI writes)",
                                             env.mem.writes_to(l)));

  // the same with AtomicStore
  l = fresh_line();
  v = env.rng.line();
  failed_write(l, v, 1);
  o = opts();
  o.atomic_bytes = 4;
  o.operand = 128'h5555_6666;
  t = env.agents[16].issue(`MHN_OP_ATOMIC_STORE + `MHN_AOP_EOR, pa_of(l) + 48'd36, o);
  wait_done(t);
  check(t.done && t.got_comp && t.comp_err == `MHN_ERR_DERR,
        $sformatf("AtomicStore after the SLVERR B: Comp DERR (%0d)", t.comp_err));
  read_back(l, 8'hFF, 0, 0, "AtomicStore after the SLVERR B");

  // request before the failing B: the old line is v or every chunk poisoned
  l = fresh_line();
  v = env.rng.line();
  failed_write(l, v, 0);
  o = opts();
  o.atomic_bytes = 8;
  o.operand = 128'h0123_4567_89AB_CDEF;
  t = env.agents[16].issue(op, pa_of(l) + 48'd8, o);
  begin
    int n = 0;
    while (!t.done && n < 400) begin
      step(1);
      n++;
    end
  end
  env.mem.hold_b.delete(l);
  wait_done(t);
  atomic_fill(op, 8, 8, o.operand, 0, pay, be);
  $display("contain_atomic_wr_err AtomicLoad before the SLVERR B: old line poison %02h, RespErr %0d", t.rpoison,
           t.rresperr);
  if (t.rresperr == `MHN_ERR_OK && t.rpoison == 0) begin
    expect_data(t, v, "AtomicLoad before the SLVERR B takes the written line");
    read_back(l, 8'h00, atomic_result(op, 8, 8, v, pay), '1, "AtomicLoad performed on the written line");
  end else begin
    check(t.rresperr == `MHN_ERR_DERR && t.rpoison == 8'hFF,
          $sformatf("AtomicLoad before the SLVERR B gets v or every chunk poisoned with DERR (poison %02h, RespErr %0d)",
                    t.rpoison, t.rresperr));
    read_back(l, 8'hFF, 0, 0, "AtomicLoad refused on the poisoned line");
  end

  // a newer write rewrites chunk 1 after the failure; the atomic on chunk 1
  // is performed and the chunks it did not write stay poisoned
  l = fresh_line();
  v = env.rng.line();
  failed_write(l, v, 1);
  w2 = env.rng.line();
  o = opts();
  o.has_data = 1;
  o.data = w2;
  o.be = byte_range_mask(8, 8);
  req(17, `MHN_OP_WRITE_UNIQUE_PTL, l, tw, o);
  check(tw.done && tw.comp_err == `MHN_ERR_OK, "partial write of chunk 1 after the failure");
  env.golden.make_unknown(l, 1);
  o = opts();
  o.atomic_bytes = 8;
  o.operand = 128'h0F0F_0F0F_0F0F_0F0F;
  t = env.agents[16].issue(op, pa_of(l) + 48'd8, o);
  wait_done(t);
  check(t.done && t.rresperr == `MHN_ERR_OK && t.rpoison == 8'b1111_1101,
        $sformatf("AtomicLoad on the rewritten chunk is performed, old line poisoned outside chunk 1 (poison %02h, RespErr %0d)",
                  t.rpoison, t.rresperr));
  check(t.rdata[127:64] == w2[127:64], "AtomicLoad returns the newer write's chunk 1");
  atomic_fill(op, 8, 8, o.operand, 0, pay, be);
  read_back(l, 8'b1111_1101, atomic_result(op, 8, 8, w2, pay), chunk_bits(8'b0000_0010),
            "atomic on a chunk rewritten after the failure");
  drain();
endtask

// PULLED WRITEUNIQUEPTLSTASH AFTER A FAILED WRITE
// The offer writes chunks 2 to 4. A pull is never written to memory, so the
// stashee holds the line and memory keeps the poisoned rewrite until a
// later read takes the stashee's dirty data and writes it. When the offer
// arrived after the SLVERR B, every chunk it did not write is poisoned.
task stash_after_error(bit after_b, string what);
  mhn_txn t;
  mhn_txn tr;
  mhn_req_opts o;
  laddr_t l = fresh_line();
  line_t v = env.rng.line();
  line_t w = env.rng.line();
  bemask_t be = byte_range_mask(16, 24);
  line_t whole = merge_bytes(v, w, be);
  line_t sdata;
  poison_t pz;
  int n = 0;
  failed_write(l, v, after_b);
  env.agents[2].pull_policy = 1;
  o = opts();
  o.stash_slot = 2;
  o.has_data = 1;
  o.data = w;
  o.be = be;
  t = env.agents[16].issue(`MHN_OP_WRITE_UNIQUE_PTL_STASH, pa_of(l), o);
  while (env.agents[2].state(l) == ST_I && n < 600) begin
    step(1);
    n++;
  end
  check(env.agents[2].state(l) == ST_UD, $sformatf("%s: the stashee pulls the offer (%s)", what,
                                                  st_name(env.agents[2].state(l))));
  pz = env.agents[2].line(l).poison;
  $display("contain_stash_wr_err %s: the stashee's line poison %02h", what, pz);
  if (after_b)
    check(pz == 8'b1110_0011, $sformatf("%s: the stashee's line is poisoned outside chunks 2 to 4 (%02h)", what, pz));
  else
    check(pz == 8'b1110_0011 || pz == 0 && env.agents[2].line(l).data == whole,
          $sformatf("%s: the stashee's line is the offer over v, or poisoned outside chunks 2 to 4 (%02h)", what, pz));
  check((env.agents[2].line(l).data & chunk_bits(8'b0001_1100)) == (w & chunk_bits(8'b0001_1100)),
        $sformatf("%s: the stashee's chunks 2 to 4 are the offered bytes", what));
  env.mem.hold_b.delete(l);
  wait_done(t);
  check(t.done && t.comp_err == `MHN_ERR_OK, $sformatf("%s: the offer's requester gets Comp OK", what));
  mem_settle();
  check(env.mem.writes_to(l) == 2 && env.mem.read_poison(l) == 8'hFF,
        $sformatf("%s: memory holds only the poisoned rewrite while the stashee owns the line (%0d writes, poison %02h)",
                  what, env.mem.writes_to(l), env.mem.read_poison(l)));

  // a later read takes the stashee's dirty line and writes it
  sdata = env.agents[2].line(l).data;
  env.golden.make_unknown(l, 1);
  force_ans(2, l, ST_I, 1, 1);
  req(3, `MHN_OP_READ_SHARED, l, tr);
  check(tr.done && tr.rresperr == `MHN_ERR_OK && tr.rpoison == pz,
        $sformatf("%s: the later read gets the stashee's poison %02h (%02h)", what, pz, tr.rpoison));
  check((tr.rdata & chunk_bits(~pz)) == (sdata & chunk_bits(~pz)),
        $sformatf("%s: the later read gets the stashee's clean chunks", what));
  mem_settle();
  check(env.mem.read_poison(l) == pz, $sformatf("%s: memory poison %02h (%02h)", what, pz, env.mem.read_poison(l)));
  check((mem_line(l) & chunk_bits(8'b0001_1100)) == (w & chunk_bits(8'b0001_1100)),
        $sformatf("%s: memory holds the offered chunks 2 to 4", what));
  if (pz == 0) check(mem_line(l) == whole, $sformatf("%s: memory holds the offer over v", what));
  req(3, `MHN_OP_EVICT, l, tr);
endtask

task test_contain_stash_wr_err();
  bring_up();
  apb_write(`MHN_REG_QUAR_THRESHOLD, 0);
  stash_after_error(1, "offer after the SLVERR B");
  stash_after_error(0, "offer before the SLVERR B");
  drain();
endtask

// WRITE DATA AND PULL TIMERS AT THEIR DEADLINES
// A wait of T cycles that starts in cycle s is met by a flit valid at the
// port in cycle s + T. The last write beat lands exactly then; a stashee's
// CompAck lands exactly then, and for a second stashee one cycle later.
task send_pull_ack_at(int slot, int port);
  mhn_agent a = env.agents[slot];
  int n = 0;
  while (a.held_pull_acks.size() == 0 && n < 400) begin
    step(1);
    n++;
  end
  check(a.held_pull_acks.size() == 1, $sformatf("slot %0d holds its pull CompAck", slot));
  wait_cycle(port - 2);
  if (a.held_pull_acks.size() != 0) a.send_rsp_home(a.held_pull_acks.pop_front());
endtask

task pull_edge(int slot, int late, int P);
  mhn_txn ts;
  mhn_req_opts o;
  laddr_t l = fresh_line();
  int last;
  int ack;
  int n = 0;
  string what = late ? "pull CompAck one cycle late" : "pull CompAck at the deadline";
  env.agents[slot].pull_policy = 1;
  env.agents[slot].hold_pull_ack = 1;
  if (late) begin
    env.leave_checks(env.agents[slot]);
    env.agents[slot].faults_total++;
  end
  o = opts();
  o.stash_slot = slot;
  o.grp = 8'h21;
  ts = env.agents[16].issue(`MHN_OP_STASH_ONCE_SEP_SHARED, pa_of(l), o);
  while (env.agents[slot].held_pull_acks.size() == 0 && n < 400) begin
    step(1);
    n++;
  end
  last = last_port_cycle_of(0, CH_DAT, cfg.slot_nid[slot], `MHN_DAT_COMP_DATA, -1, ts.sent_cycle);
  check(last >= 0, $sformatf("%s: the stashee got its CompData", what));
  send_pull_ack_at(slot, last + P + late);
  env.agents[slot].hold_pull_ack = 0;
  wait_done(ts);
  check(ts.done && ts.got_comp && ts.got_stashdone, $sformatf("%s: Comp and StashDone", what));
  ack = port_cycle_of(1, CH_RSP, cfg.slot_nid[slot], `MHN_RSP_COMP_ACK, -1, last);
  check(ack == last + P + late, $sformatf("%s: stimulus CompAck valid %0d cycles after the last CompData beat",
                                          what, ack - last));
endtask

task test_contain_timer_edges();
  mhn_txn tw;
  mhn_req_opts o;
  laddr_t l;
  line_t v;
  int s;
  int W = 16;
  int P = 16;
  int last_pull;
  bring_up();
  env.keep_port_log = 1;
  apb_write(`MHN_REG_WDATA_TIMEOUT, W);
  apb_write(`MHN_REG_PULL_TIMEOUT, P);

  // last write beat at the deadline
  l = fresh_line();
  v = env.rng.line();
  held_write(17, l, v, tw);
  s = port_cycle_of(0, CH_RSP, cfg.slot_nid[17], `MHN_RSP_DBID_RESP, tw.txnid, tw.sent_cycle);
  send_beat_at(17, tw, 0, s + W - 1);
  send_beat_at(17, tw, 1, s + W);
  wait_done(tw);
  check(last_port_cycle_of(1, CH_DAT, cfg.slot_nid[17], `MHN_DAT_NON_COPY_BACK_WR_DATA, tw.dbid, s) == s + W,
        "stimulus: last write beat valid W cycles after the DBIDResp");
  check(tw.done && tw.comp_err == `MHN_ERR_OK, $sformatf("write with its last beat at the deadline: Comp OK (%0d)",
                                                         tw.comp_err));
  mem_settle();
  check(mem_line(l) == v && env.mem.read_poison(l) == 0, "write with its last beat at the deadline reaches memory");

  // stashee CompAck at the deadline, then one cycle late
  pull_edge(1, 0, P);
  pull_edge(2, 1, P);
  step(100);
  drain_log();
  expect_no_record(`MHN_FC_WDATA_TIMEOUT, cfg.slot_nid[17], "last write beat at the deadline");
  expect_quarantined(17, 0, "last write beat at the deadline");
  expect_no_record(`MHN_FC_PULL_TIMEOUT, cfg.slot_nid[1], "pull CompAck at the deadline");
  expect_quarantined(1, 0, "pull CompAck at the deadline");
  last_pull = last_port_cycle_of(0, CH_DAT, cfg.slot_nid[2], `MHN_DAT_COMP_DATA, -1, 0);
  expect_record(`MHN_FC_PULL_TIMEOUT, cfg.slot_nid[2], last_pull + P + 1, "pull CompAck one cycle late");
  expect_record(`MHN_FC_QUARANTINED, cfg.slot_nid[2], last_pull + P + 1, "pull CompAck one cycle late");
  expect_quarantined(2, 1, "pull CompAck one cycle late");
  drain();
endtask

// WRITE DATA OF A BURST ON THE ONE DAT INPUT LINK
// Six well-behaved nodes send 72 WriteUniqueFulls at once, first with the
// default WDATA_TIMEOUT and then with the smallest. Their 144 write beats
// share the DAT input link, which brings one a cycle, so the slice must pace
// its DBIDResps. No node may be timed out or quarantined, and every line
// must reach memory. The round also reports the write beats a cycle on the
// link from the first write beat to the last.
task burst_round(int W, string what);
  mhn_txn ts[$];
  laddr_t ls[$];
  line_t vs[$];
  int first = -1;
  int last = -1;
  int start = mhn_log::cycle;
  int beats = 0;
  if (W != 0) apb_write(`MHN_REG_WDATA_TIMEOUT, W);
  for (int k = 0; k < 12; k++)
    for (int slot = 0; slot < 6; slot++) begin
      mhn_req_opts o = opts();
      laddr_t l = fresh_line();
      o.has_data = 1;
      o.data = env.rng.line();
      ls.push_back(l);
      vs.push_back(o.data);
      ts.push_back(env.agents[slot].issue(`MHN_OP_WRITE_UNIQUE_FULL, pa_of(l), o));
    end
  foreach (ts[i]) wait_done(ts[i]);
  foreach (ts[i])
    check(ts[i].done && ts[i].comp_err == `MHN_ERR_OK,
          $sformatf("%s: write %0d from slot %0d completes with Comp OK (done %0d, RespErr %0d)", what, i,
                    ts[i].slot, ts[i].done, ts[i].comp_err));

  for (int slot = 0; slot < 6; slot++) begin
    int f = port_cycle_of(1, CH_DAT, cfg.slot_nid[slot], `MHN_DAT_NON_COPY_BACK_WR_DATA, -1, start);
    int e = last_port_cycle_of(1, CH_DAT, cfg.slot_nid[slot], `MHN_DAT_NON_COPY_BACK_WR_DATA, -1, start);
    beats += count_port(1, CH_DAT, cfg.slot_nid[slot], `MHN_DAT_NON_COPY_BACK_WR_DATA, -1, start);
    if (f >= 0 && (first < 0 || f < first)) first = f;
    if (e > last) last = e;
  end
  check(beats == 144, $sformatf("%s: 144 write beats at the DAT input (%0d)", what, beats));
  if (first >= 0)
    $display("%s: %0d write beats in %0d cycles, %0.3f beats a cycle", what, beats, last - first + 1,
             real'(beats) / real'(last - first + 1));

  mem_settle();
  foreach (ls[i])
    check(mem_line(ls[i]) == vs[i] && env.mem.read_poison(ls[i]) == 0,
          $sformatf("%s: write %0d reaches memory unpoisoned", what, i));
  step(100);
  drain_log();
  for (int slot = 0; slot < 6; slot++) begin
    expect_no_record(`MHN_FC_WDATA_TIMEOUT, cfg.slot_nid[slot], what);
    expect_no_record(`MHN_FC_QUARANTINED, cfg.slot_nid[slot], what);
    expect_quarantined(slot, 0, what);
  end
endtask

task test_contain_write_burst();
  bring_up();
  env.keep_port_log = 1;
  burst_round(0, "write burst, default WDATA_TIMEOUT");
  burst_round(16, "write burst, WDATA_TIMEOUT 16");
  drain();
  check_memory();
endtask

// WRITE BEATS THAT DISAGREE
// The second beat of a WriteUniquePtl differs in opcode from the first: a
// WriteDataCancel then data, and data then a WriteDataCancel. The second beat
// is UNEXP_DAT, the write counts as cancelled, so memory keeps its old
// line, and R gets a normal Comp.
function void send_write_beat(int slot, mhn_txn t, int beat, bit cancel);
  dat_t d = '{default: 0};
  d.opcode = cancel ? `MHN_DAT_WRITE_DATA_CANCEL : `MHN_DAT_NON_COPY_BACK_WR_DATA;
  d.tgt = t.home;
  d.txn = t.dbid;
  d.dataid = beat[0];
  d.be = cancel ? '0 : t.wbe[beat*32+:32];
  d.data = cancel ? '0 : t.wdata[beat*256+:256];
  t.data_sent = 1;
  env.agents[slot].send_dat(d, 1);
endfunction

task disagree_case(int slot, bit cancel_first, string what);
  mhn_txn t;
  mhn_req_opts o = opts();
  laddr_t l = fresh_line();
  line_t old = mem_line(l);
  int second;
  o.has_data = 1;
  o.data = ~old;
  o.be = '1;
  env.agents[slot].hold_wdata = 1;
  t = env.agents[slot].issue(`MHN_OP_WRITE_UNIQUE_PTL, pa_of(l), o);
  wait_dbid(t);
  take_held(slot, t);
  env.agents[slot].hold_wdata = 0;
  // nothing of R's may be written, as the golden model must know
  t.cancel = 1;
  send_write_beat(slot, t, 0, cancel_first);
  step(3);
  send_write_beat(slot, t, 1, !cancel_first);
  wait_done(t);
  check(t.done && t.comp_err == `MHN_ERR_OK, $sformatf("%s: Comp OK (done %0d, RespErr %0d)", what, t.done,
                                                       t.comp_err));
  mem_settle();
  check(mem_line(l) == old && env.mem.read_poison(l) == 0, $sformatf("%s: memory keeps the old line", what));
  second = last_port_cycle_of(1, CH_DAT, cfg.slot_nid[slot], -1, t.dbid, t.sent_cycle);
  step(100);
  drain_log();
  expect_record(`MHN_FC_UNEXP_DAT, cfg.slot_nid[slot], second, what);
  expect_entry_records(`MHN_FC_UNEXP_DAT, cfg.slot_nid[slot], 0,
                       cancel_first ? `MHN_DAT_NON_COPY_BACK_WR_DATA : `MHN_DAT_WRITE_DATA_CANCEL, t.dbid, l,
                       second, 0, what);
  expect_no_record(`MHN_FC_WDATA_TIMEOUT, cfg.slot_nid[slot], what);
  expect_quarantined(slot, 0, what);
endtask

task test_contain_beats_disagree();
  bring_up();
  env.keep_port_log = 1;
  disagree_case(16, 1, "WriteDataCancel, then a data beat");
  disagree_case(17, 0, "data beat, then WriteDataCancel");
  drain();
  check_memory();
endtask

// SNOOP DATA BEHIND A FULL DAT INPUT QUEUE
// A stream of R beats takes the data buffer banks, and slot 5 sends stray
// DAT flits toward bank 0 every cycle, so the DAT input drains more slowly
// than the link brings flits and its queue fills. An untrusted dirty owner
// then answers with data: at the deadline behind the full queue, one cycle
// late, and at the deadline with the queue drained.
bit flood_on;
int full_cycles[$];

task flood_dat();
  int k = 0;
  while (flood_on) begin
    if (env.icn.home_q[CH_DAT].size() < 2) begin
      dat_t d = '{default: 0};
      d.opcode = `MHN_DAT_NON_COPY_BACK_WR_DATA;
      d.txn = txn_t'(12'hE00 + ((k % 16) * 2));
      d.be = '1;
      env.agents[5].send_dat(d, 1);
      k++;
    end
    if (env.icn.crd_in[CH_DAT] == 0) full_cycles.push_back(mhn_log::cycle);
    step(1);
  end
endtask

task owner_answer(int slot, int delay, string what, output int s, output int ans, output mhn_txn t);
  laddr_t l = fresh_line();
  line_t v;
  own_dirty(slot, l, v);
  force_ans(slot, l, ST_I, 1, 1);
  env.agents[slot].my_snoop_delay = delay;
  t = env.agents[0].issue(`MHN_OP_READ_UNIQUE, pa_of(l));
  s = -1;
  while (s < 0 && mhn_log::cycle < t.issue_cycle + 400) begin
    step(1);
    s = port_cycle_of(0, CH_SNP, cfg.slot_nid[slot], -1, -1, t.issue_cycle);
  end
  wait_done(t);
  ans = last_port_cycle_of(1, CH_DAT, cfg.slot_nid[slot], `MHN_DAT_SNP_RESP_DATA, -1, s);
  check(t.done && !t.rejected, $sformatf("%s: ReadUnique done", what));
endtask

task test_contain_snp_queue_full();
  mhn_txn reads[$];
  mhn_txn t;
  int T = 32;
  int s;
  int ans;
  int late;
  int full_before;
  bring_up();
  env.keep_port_log = 1;
  apb_write(`MHN_REG_SNP_TIMEOUT, T);
  apb_write(`MHN_REG_QUAR_THRESHOLD, 0);
  env.snp_timeout = T;
  env.leave_checks(env.agents[5]);
  env.agents[5].faults_total++;

  // Answer behind the full queue. The interconnect holds its beats while
  // the partner has no credit, so the owner answers eight cycles early to
  // stay within the deadline at the port.
  log_overflow_ok = 1;
  start_log_popper(0);
  for (int i = 0; i < 96; i++)
    reads.push_back(env.agents[16+i%2].issue(`MHN_OP_READ_NO_SNP, pa_of(fresh_nosnp_line())));
  flood_on = 1;
  fork
    flood_dat();
  join_none
  step(60);
  full_before = full_cycles.size();
  owner_answer(3, T - 12, "answer behind a full queue", s, ans, t);
  check(s >= 0 && ans >= 0 && ans - s <= T, $sformatf("full queue: last data beat %0d cycles after the snoop", ans - s));
  check(full_cycles.size() > full_before,
        $sformatf("the DAT input queue was full while the answer waited (%0d full cycles)", full_cycles.size()));
  begin
    int in_queue = 0;
    foreach (full_cycles[i]) if (full_cycles[i] >= ans - 8 && full_cycles[i] <= ans) in_queue++;
    check(in_queue > 0, $sformatf("the queue was full within 8 cycles before the answer's last beat (%0d)", in_queue));
  end
  flood_on = 0;
  foreach (reads[i]) wait_done(reads[i]);
  step(200);
  stop_log_popper();
  drain_log();
  expect_no_record(`MHN_FC_SNP_TIMEOUT, cfg.slot_nid[3], "answer behind a full queue");
  expect_quarantined(3, 0, "answer behind a full queue");

  // one cycle late, with the queue drained
  env.leave_checks(env.agents[1]);
  owner_answer(1, T - 3, "answer one cycle late", s, ans, t);
  late = s + T + 1;
  check(ans - s == T + 1, $sformatf("late answer's last beat %0d cycles after the snoop (stimulus %0d)", ans - s,
                                    T + 1));
  step(200);
  drain_log();
  expect_record(`MHN_FC_SNP_TIMEOUT, cfg.slot_nid[1], late, "answer one cycle late");
  expect_quarantined(1, 1, "answer one cycle late");

  // at the deadline, with the queue drained
  owner_answer(2, T - 4, "answer at the deadline", s, ans, t);
  check(ans - s == T, $sformatf("last data beat %0d cycles after the snoop (stimulus %0d)", ans - s, T));
  step(200);
  drain_log();
  expect_no_record(`MHN_FC_SNP_TIMEOUT, cfg.slot_nid[2], "answer at the deadline");
  expect_quarantined(2, 0, "answer at the deadline");
  drain();
endtask


// WRITE BEATS WHOSE OPCODE THE REQUEST DOES NOT ALLOW
// Both beats of a write carry an opcode its request does not allow. Each
// is UNEXP_DAT, names no entry and shows the flit's opcode and TxnID, and
// neither is a beat of the write. With no further beat the write ends at its
// write data timeout. In the first case the right beats follow, and the
// write completes with them. Other nodes read and write beside it.
function void send_op_beat(int slot, mhn_txn t, int beat, bit [3:0] opcode, bit [2:0] resp, line_t v);
  dat_t d = '{default: 0};
  d.opcode = opcode;
  d.tgt = t.home;
  d.txn = t.dbid;
  d.dataid = beat[0];
  d.resp = resp;
  d.be = (opcode == `MHN_DAT_WRITE_DATA_CANCEL) ? '0 : '1;
  d.data = (opcode == `MHN_DAT_WRITE_DATA_CANCEL) ? '0 : v[beat*256+:256];
  env.agents[slot].send_dat(d, 1);
endfunction

task bystanders(string what);
  mhn_txn tr;
  mhn_txn tw;
  mhn_req_opts o = opts();
  laddr_t lr = fresh_line();
  laddr_t lw = fresh_line();
  o.has_data = 1;
  o.data = env.rng.line();
  o.be = '1;
  tr = env.agents[2].issue(`MHN_OP_READ_SHARED, pa_of(lr));
  tw = env.agents[17].issue(`MHN_OP_WRITE_UNIQUE_FULL, pa_of(lw), o);
  wait_done(tr);
  wait_done(tw);
  check(tr.done && tr.rresperr == `MHN_ERR_OK, $sformatf("%s: another node's ReadShared completes", what));
  check(tw.done && tw.comp_err == `MHN_ERR_OK, $sformatf("%s: another node's WriteUniqueFull completes", what));
endtask

task beat_opcode_case(int slot, bit [6:0] op, bit [3:0] wrong, bit resend, string what);
  mhn_txn t;
  mhn_req_opts o = opts();
  laddr_t l = (op == `MHN_OP_WRITE_NO_SNP_FULL) ? fresh_nosnp_line() : fresh_line();
  line_t old;
  line_t v;
  bit copy_back = (op >= `MHN_OP_WRITE_BACK_PTL);
  int W = 64;
  int s;
  int first;
  apb_write(`MHN_REG_WDATA_TIMEOUT, W);
  if (copy_back) own_dirty(slot, l, v);
  else v = ~mem_line(l);
  old = mem_line(l);
  o.has_data = 1;
  o.data = v;
  o.be = '1;
  env.agents[slot].hold_wdata = 1;
  t = env.agents[slot].issue(op, pa_of(l), o);
  wait_dbid(t);
  take_held(slot, t);
  env.agents[slot].hold_wdata = 0;
  s = port_cycle_of(0, CH_RSP, cfg.slot_nid[slot], -1, t.txnid, t.sent_cycle);
  if (!resend) begin
    env.leave_checks(env.agents[slot]);
    env.agents[slot].faults_total++;
    t.cancel = 1;
  end
  send_op_beat(slot, t, 0, wrong, copy_back ? 3'(`MHN_ST_UC_PD) : 3'd0, v);
  send_op_beat(slot, t, 1, wrong, copy_back ? 3'(`MHN_ST_UC_PD) : 3'd0, v);
  t.data_sent = 1;
  if (copy_back) begin
    env.agents[slot].finish(t);
    env.agents[slot].set_state(l, ST_I);
  end
  step(4);
  first = port_cycle_of(1, CH_DAT, cfg.slot_nid[slot], wrong, t.dbid, t.sent_cycle);
  if (resend) begin
    send_beat_now(slot, t, 0);
    send_beat_now(slot, t, 1);
  end
  bystanders(what);
  wait_done(t);
  if (copy_back) begin
    check(t.done, $sformatf("%s: the copy-back got its CompDBIDResp", what));
  end else if (resend) begin
    check(t.done && t.comp_err == `MHN_ERR_OK, $sformatf("%s: Comp OK after the right beats (RespErr %0d)", what,
                                                         t.comp_err));
  end else begin
    check(t.done && t.comp_err == `MHN_ERR_NDERR, $sformatf("%s: Comp NDERR after the write data timeout (RespErr %0d)",
                                                            what, t.comp_err));
  end
  step(copy_back ? W + 40 : 10);
  mem_settle();
  if (resend) begin
    check(mem_line(l) == v && env.mem.read_poison(l) == 0, $sformatf("%s: memory holds the right beats", what));
  end else if (copy_back) begin
    env.golden.make_unknown(l, 1);
    check(env.mem.read_poison(l) == 8'hFF, $sformatf("%s: the owner's line is posted poisoned (%02h)", what,
                                                     env.mem.read_poison(l)));
  end else begin
    check(mem_line(l) == old && env.mem.read_poison(l) == 0, $sformatf("%s: memory keeps the old line", what));
  end
  step(100);
  drain_log();
  check(first >= 0, $sformatf("%s: the wrong beats reached the slice", what));
  check(fault_total(`MHN_FC_UNEXP_DAT, cfg.slot_nid[slot]) == 2, $sformatf("%s: two UNEXP_DAT faults (%0d)", what,
        fault_total(`MHN_FC_UNEXP_DAT, cfg.slot_nid[slot])));
  expect_entry_records(`MHN_FC_UNEXP_DAT, cfg.slot_nid[slot], 0, wrong, t.dbid, l, first, 0, what);
  if (resend) begin
    expect_no_record(`MHN_FC_WDATA_TIMEOUT, cfg.slot_nid[slot], what);
    expect_quarantined(slot, 0, what);
  end else begin
    expect_record(`MHN_FC_WDATA_TIMEOUT, cfg.slot_nid[slot], s + W + 1, what);
    expect_quarantined(slot, 1, what);
    if (copy_back) expect_record(`MHN_FC_OWNER_LOST, cfg.slot_nid[slot], s + W + 1, what);
  end
  expect_quarantined(2, 0, what);
  expect_quarantined(17, 0, what);
  drain();
  check_memory();
endtask

task test_beat_opcode(string name);
  bring_up();
  env.keep_port_log = 1;
  case (name)
    "beat_op_cb_for_wu":
    beat_opcode_case(16, `MHN_OP_WRITE_UNIQUE_PTL, `MHN_DAT_COPY_BACK_WR_DATA, 1,
                     "CopyBackWrData for a WriteUniquePtl, then the right beats");
    "beat_op_cb_for_wns":
    beat_opcode_case(16, `MHN_OP_WRITE_NO_SNP_FULL, `MHN_DAT_COPY_BACK_WR_DATA, 0,
                     "CopyBackWrData for a WriteNoSnpFull");
    "beat_op_ncb_for_wb":
    beat_opcode_case(1, `MHN_OP_WRITE_BACK_FULL, `MHN_DAT_NON_COPY_BACK_WR_DATA, 0,
                     "NonCopyBackWrData for a WriteBackFull");
    "beat_op_cancel_for_full":
    beat_opcode_case(16, `MHN_OP_WRITE_UNIQUE_FULL, `MHN_DAT_WRITE_DATA_CANCEL, 0,
                     "WriteDataCancel for a WriteUniqueFull");
    default:
    beat_opcode_case(1, `MHN_OP_WRITE_BACK_FULL, `MHN_DAT_WRITE_DATA_CANCEL, 0,
                     "WriteDataCancel for a WriteBackFull");
  endcase
endtask

// QUARANTINED NODE'S PRESENCE BITS
// Slot 1 shares line A with slot 2 and line B with slot 3, then is
// quarantined. Lookups of A by slot 3 drop slot 1's bit and never snoop it.
// Once slot 1 is reset and released, a lookup of B snoops nobody, and slot
// 1 reading A again is tracked and snooped as before. The filter-cover
// check of the testbench top runs on every lookup.
task test_quar_presence();
  mhn_txn t;
  laddr_t la;
  laddr_t lb;
  rsp_t r;
  bit [31:0] w;
  int since;
  int n = 0;
  int checks0;
  bring_up();
  checks0 = env.filter_cover_checks;
  apb_write(`MHN_REG_QUAR_THRESHOLD, 1);
  la = fresh_line();
  lb = fresh_line();
  req(2, `MHN_OP_READ_SHARED, la, t);
  req(1, `MHN_OP_READ_SHARED, la, t);
  expect_state(1, la, ST_SC, "slot 1 shares line A");
  req(3, `MHN_OP_READ_SHARED, lb, t);
  req(1, `MHN_OP_READ_SHARED, lb, t);
  expect_state(1, lb, ST_SC, "slot 1 shares line B");
  env.leave_checks(env.agents[1]);
  env.agents[1].faults_total++;
  r = '{default: 0};
  r.opcode = `MHN_RSP_COMP_ACK;
  r.txn = 12'hF20;
  env.agents[1].send_rsp_home(r);
  step(100);
  expect_quarantined(1, 1, "one fault at threshold 1");

  since = mhn_log::cycle;
  req(3, `MHN_OP_READ_SHARED, la, t);
  check(t.done && !t.rejected, "slot 3 reads line A while slot 1 is quarantined");
  req(3, `MHN_OP_READ_UNIQUE, la, t);
  check(t.done && t.rresp == `MHN_ST_UC, "slot 3 takes line A unique");
  check(snoops_seen(1, -1, la, since) == 0, "the quarantined slot is never snooped for line A");
  check(snoops_seen(2, -1, la, since) > 0, "the other sharer of line A is snooped");

  env.agents[1].reset();
  apb_write(`MHN_REG_QUAR_RELEASE, 1);
  do begin
    step(200);
    apb_read(`MHN_REG_QUAR_STATUS, w);
    n += 200;
  end while (w[1] && n < 25000);
  check(!w[1], $sformatf("release done (%0d cycles)", n));

  since = mhn_log::cycle;
  req(2, `MHN_OP_READ_UNIQUE, lb, t);
  check(t.done && t.rresp == `MHN_ST_UC, "slot 2 takes line B unique after the release");
  check(snoops_seen(1, -1, lb, since) == 0, "the sweep cleared slot 1's bit of line B");
  check(snoops_seen(3, -1, lb, since) > 0, "the other sharer of line B is snooped");
  req(1, `MHN_OP_READ_SHARED, la, t);
  check(t.done && env.agents[1].state(la) != ST_I, "slot 1 reads line A again after its release");
  since = mhn_log::cycle;
  req(2, `MHN_OP_READ_UNIQUE, la, t);
  check(t.done && snoops_seen(1, -1, la, since) > 0, "slot 1 is tracked and snooped again");
  drain_log();
  expect_no_record(`MHN_FC_OWNER_LOST, cfg.slot_nid[1], "slot 1 owned no line");
  check(env.filter_cover_checks > checks0, $sformatf("the filter-cover check ran (%0d lookups)",
                                                 env.filter_cover_checks - checks0));
  drain();
endtask

// RELEASE SWEEP SHORT OF TRACKER ENTRIES
// Slot 2 owns 40 dirty lines in distinct sets and is quarantined and reset.
// Slow reads from six nodes fill most of the tracker, and the poisoned
// writes of the sweep get their B only after 600 cycles, so the sweep takes
// the last free entries and its next line waits for two. Meanwhile six
// nodes send ReadShareds to fresh lines, which are retried while the
// tracker is full and come back credited. A line that waits for entries
// holds no lookup, so the slice goes on, the release ends, every request
// completes and every life, from its REQ flit, is held to 4,096 cycles.
task test_sweep_entry_room();
  laddr_t owned[$];
  mhn_txn fill[$];
  mhn_txn probes[$];
  line_t v;
  bit [31:0] w;
  int n = 0;
  int worst = 0;
  int retried = 0;
  int open_count = 0;
  bring_up();
  apb_write(`MHN_REG_QUAR_THRESHOLD, 1);
  for (int i = 0; i < 40; i++) begin
    laddr_t l = fresh_line();
    own_dirty(2, l, v);
    owned.push_back(l);
  end
  env.leave_checks(env.agents[2]);
  env.agents[2].faults_total++;
  send_rsp_now(2, `MHN_RSP_COMP_ACK, 12'hF40);
  step(100);
  expect_quarantined(2, 1, "one fault at threshold 1");
  env.agents[2].reset();
  env.agents[2].silent = 1;
  foreach (owned[i]) env.golden.make_unknown(owned[i], 1);

  // slow reads hold most entries
  cfg.rd_lat = 900;
  cfg.wr_lat = 600;
  for (int k = 0; k < 110; k++) begin
    fill.push_back(env.agents[10 + k % 6].issue(`MHN_OP_READ_ONCE, pa_of(fresh_line())));
    if (k % 2 == 1) step(1);
  end
  foreach (fill[i]) while (fill[i].sent_cycle < 0) step(1);
  step(20);
  cfg.rd_lat = 40;

  // the sweep runs while new reads keep coming
  apb_write(`MHN_REG_QUAR_RELEASE, 2);
  for (int k = 0; k < 60; k++) begin
    probes.push_back(env.agents[4 + k % 6].issue(`MHN_OP_READ_SHARED, pa_of(fresh_line())));
    step(10);
  end
  do begin
    step(200);
    n += 200;
    apb_read(`MHN_REG_QUAR_STATUS, w);
  end while (w[2] && n < 60000);
  check(!w[2], $sformatf("release done (%0d cycles after the probes)", n));
  foreach (probes[i]) wait_done(probes[i], 20000);
  foreach (fill[i]) wait_done(fill[i], 20000);
  cfg.wr_lat = 40;

  begin
    mhn_txn all[$] = {fill, probes};
    foreach (all[i]) begin
      if (!all[i].done) open_count++;
      else if (all[i].done_cycle - all[i].sent_cycle > worst) worst = all[i].done_cycle - all[i].sent_cycle;
      if (all[i].retries != 0) retried++;
    end
  end
  $display("sweep_entry_room 40 swept lines, %0d fill reads, %0d probes, retried %0d, longest life %0d cycles (bound 4096)",
           fill.size(), probes.size(), retried, worst);
  check(open_count == 0, $sformatf("every request completed (%0d open)", open_count));
  check(retried > 0, "requests were retried while the sweep held entries, and came back credited");
  check(worst <= 4096, $sformatf("every entry retired within 4,096 cycles of its REQ (%0d)", worst));
  check_lives();
  drain();
  check_memory();
endtask

// DISPATCH
task run_test(string name);
  case (name)
    "sweep_entry_room": test_sweep_entry_room();
    "contain_write_burst": test_contain_write_burst();
    "contain_beats_disagree": test_contain_beats_disagree();
    "contain_snp_queue_full": test_contain_snp_queue_full();
    "contain_entry_repeat": test_contain_entry_repeat();
    "contain_sweep_backinv": sweep_case(1, 0, name);
    "contain_sweep_wait": sweep_case(0, 0, name);
    "contain_backinv_quar": sweep_case(0, 1, name);
    "contain_atomic_wr_err": test_contain_atomic_wr_err();
    "contain_stash_wr_err": test_contain_stash_wr_err();
    "contain_timer_edges": test_contain_timer_edges();
    "beat_op_cb_for_wu", "beat_op_cb_for_wns", "beat_op_ncb_for_wb", "beat_op_cancel_for_full",
        "beat_op_cancel_for_wb":
    test_beat_opcode(name);
    "quar_presence": test_quar_presence();
    default: super.run_test(name);
  endcase
endtask
endclass
