// COVER POINT TESTS
class mhn_tests_cover extends mhn_tests_persist;
  function new(mhn_cfg c);
    super.new(c);
  endfunction

// DISPATCH
task run_test(string name);
  case (name)
    "cover_register_traffic": test_cover_register_traffic();
    "cover_write_ids": test_cover_write_ids();
    "cover_operand_slots": test_cover_operand_slots();
    "cover_dup_snpresp": test_cover_dup_snpresp();
    "cover_release_traffic": test_cover_release_traffic();
    "cover_input_queues": test_cover_input_queues();
    default: super.run_test(name);
  endcase
endtask

// REGISTER WRITES IN MID-TRAFFIC
// Every timeout and the node table are written with the values they hold
// while random traffic runs, which must leave the traffic undisturbed and
// log no fault. The timeouts reset to their largest legal values, so none
// can be raised here.
task test_cover_register_traffic();
  bit [31:0] w;
  int records;
  cfg.issue_pct = 40;
  cfg.max_out = 6;
  cfg.set_all_delays(1, 4);
  bring_up();
  env.add_lines(16, 0);
  env.add_lines(4, 1);
  env.traffic_on = 1;
  step(800);
  check(env.outstanding() > 0, "traffic in flight at the first register write");
  apb_write(`MHN_REG_SNP_TIMEOUT, `MHN_TO_SNP_MAX);
  step(300);
  apb_write(`MHN_REG_COMPACK_TIMEOUT, `MHN_TO_COMPACK_MAX);
  apb_write(`MHN_REG_WDATA_TIMEOUT, `MHN_TO_WDATA_MAX);
  apb_write(`MHN_REG_PULL_TIMEOUT, `MHN_TO_PULL_MAX);
  step(300);
  program_nodes();
  step(800);
  env.traffic_on = 0;
  drain();
  apb_read(`MHN_REG_SNP_TIMEOUT, w);
  check(w == `MHN_TO_SNP_MAX, $sformatf("SNP_TIMEOUT reads the written value (%0d)", w));
  apb_read(`MHN_REG_COMPACK_TIMEOUT, w);
  check(w == `MHN_TO_COMPACK_MAX, $sformatf("COMPACK_TIMEOUT reads the written value (%0d)", w));
  pop_log(records);
  check(records == 0, $sformatf("no fault logged (%0d records)", records));
  check_memory();
  check_lives();
endtask

// EVERY AXI WRITE ID IN USE
// The memory holds every B response and would accept more writes than the
// slice has IDs, so only the slice itself can keep the count at 64. No ID
// may be reused while its write waits for the B.
task test_cover_write_ids();
  mhn_txn writes[$];
  mhn_req_opts o;
  int sources[6] = '{0, 1, 2, 3, 16, 17};
  int outstanding;
  int peak = 0;
  int reused = 0;
  int n = 0;
  int records;
  bring_up();
  env.mem.hold_all_b = 1;
  env.mem.max_writes = 128;
  // One write every eight cycles, so that the DAT link carries every
  // write's data well inside WDATA_TIMEOUT of its DBIDResp.
  for (int i = 0; i < 72; i++) begin
    o = opts();
    o.has_data = 1;
    o.data = env.rng.line();
    writes.push_back(env.agents[sources[i%6]].issue(`MHN_OP_WRITE_UNIQUE_FULL, pa_of(fresh_line()), o));
    step(8);
  end

  while (n < 3000 && env.mem.bq.size() < 72) begin
    bit busy[bit [5:0]];
    busy.delete();
    step(1);
    n++;
    outstanding = env.mem.awq.size() + env.mem.bq.size();
    if (outstanding > peak) peak = outstanding;
    foreach (env.mem.awq[i]) begin
      if (busy.exists(env.mem.awq[i].id)) reused++;
      busy[env.mem.awq[i].id] = 1;
    end
    foreach (env.mem.bq[i]) begin
      if (busy.exists(env.mem.bq[i].id)) reused++;
      busy[env.mem.bq[i].id] = 1;
    end
  end
  check(peak == `MHN_AXI_ID_N, $sformatf("%0d writes wait for their B at most (%0d)", `MHN_AXI_ID_N, peak));
  check(reused == 0, $sformatf("no write ID used twice while outstanding (%0d)", reused));
  check(env.mem.bq.size() == `MHN_AXI_ID_N, $sformatf("no further write on AXI while every ID is held (%0d)",
                                                     env.mem.bq.size()));

  env.mem.hold_all_b = 0;
  foreach (writes[i]) wait_done(writes[i]);
  foreach (writes[i])
    check(writes[i].done && writes[i].comp_err == `MHN_ERR_OK, $sformatf("write %0d completes OK", i));
  mem_settle();
  check(env.mem.n_writes == 72, $sformatf("one AXI write a line (%0d)", env.mem.n_writes));
  pop_log(records);
  check(records == 0, $sformatf("no fault logged (%0d records)", records));
  drain();
  check_memory();
endtask

// EVERY ATOMIC OPERAND SLOT TAKEN
// Nine AtomicStores from six nodes whose operand data is held back. A slot
// is taken before the DBIDResp and holds the operand, so no more than eight
// may have their DBIDResp while no data has been sent. Atomics with
// AllowRetry 1 claim at most six slots, so three are retried and the
// credited resends take the last two slots. The data is let go well inside
// WDATA_TIMEOUT of the first DBIDResp.
task test_cover_operand_slots();
  mhn_txn atomics[$];
  laddr_t lines[$];
  line_t old[$];
  mhn_req_opts o;
  int sources[9] = '{0, 1, 2, 3, 16, 17, 0, 16, 17};
  int first = -1;
  int granted;
  int most = 0;
  int n = 0;
  int records;
  mhn_txn t;
  bring_up();
  foreach (sources[i]) env.agents[sources[i]].hold_wdata = 1;
  foreach (sources[i]) begin
    lines.push_back(fresh_line());
    old.push_back(env.golden.last_value(lines[i]));
    o = opts();
    o.atomic_bytes = 8;
    o.operand = 128'(i + 1);
    atomics.push_back(env.agents[sources[i]].issue(`MHN_OP_ATOMIC_STORE + `MHN_AOP_ADD, pa_of(lines[i]), o));
  end

  do begin
    step(1);
    n++;
    granted = 0;
    foreach (atomics[i]) granted += atomics[i].got_dbid;
    if (granted > most) most = granted;
    if (granted != 0 && first < 0) first = mhn_log::cycle;
  end while (n < 1000 && (first < 0 || mhn_log::cycle - first < 40));
  check(first >= 0, "the atomics get DBIDResp");
  check(most == 8, $sformatf("eight atomics hold an operand slot while no data is sent (%0d)", most));
  foreach (atomics[i]) check(!atomics[i].data_sent, "no operand sent while held");

  foreach (sources[i]) env.agents[sources[i]].hold_wdata = 0;
  foreach (atomics[i]) wait_done(atomics[i]);
  foreach (atomics[i]) begin
    check(atomics[i].done && atomics[i].got_dbid && atomics[i].comp_err == `MHN_ERR_OK,
          $sformatf("atomic %0d completes OK", i));
  end
  begin
    int retried = 0;
    foreach (atomics[i]) if (atomics[i].retries != 0) retried++;
    check(retried == 3, $sformatf("three atomics beyond six claimed slots are retried (%0d)", retried));
  end
  mem_settle();
  foreach (lines[i]) begin
    line_t expect_line = old[i];
    expect_line[63:0] = old[i][63:0] + 64'(i + 1);
    req(16, `MHN_OP_READ_ONCE, lines[i], t);
    expect_data(t, expect_line, $sformatf("line of atomic %0d after the ADD", i));
  end
  pop_log(records);
  check(records == 0, $sformatf("no fault logged (%0d records)", records));
  drain();
  check_memory();
endtask

// SECOND ANSWER TO ONE SNOOP
// Nodes 1 and 2 share a line and a ReadUnique snoops both. Node 2 answers
// late, so the tracker still waits when node 1 sends its answer again. The
// copy is logged as DUP_SNPRESP, counts against node 1 and is dropped.
task test_cover_dup_snpresp();
  mhn_txn t;
  laddr_t l;
  line_t v;
  rsp_t r;
  int since;
  int snp_txn = -1;
  int first;
  int dup;
  int n = 0;
  bring_up();
  env.keep_port_log = 1;
  l = fresh_line();
  make_state(1, l, ST_SC);
  force_ans(1, l, ST_SC, 0, 0);
  make_state(2, l, ST_SC);
  expect_state(1, l, ST_SC, "node 1 shares the line");
  v = env.golden.last_value(l);
  env.agents[2].my_snoop_delay = 40;
  since = mhn_log::cycle;
  t = env.agents[0].issue(`MHN_OP_READ_UNIQUE, pa_of(l));

  while (snp_txn < 0 && n < 400) begin
    foreach (env.agents[1].rx[i])
      if (env.agents[1].rx[i].cycle >= since && env.agents[1].rx[i].ch == CH_SNP && env.agents[1].rx[i].line == l)
        snp_txn = env.agents[1].rx[i].txn;
    step(1);
    n++;
  end
  check(snp_txn >= 0, "node 1 is snooped");
  first = -1;
  while (first < 0 && n < 400) begin
    first = port_cycle_of(1, CH_RSP, cfg.slot_nid[1], `MHN_RSP_SNP_RESP, snp_txn, since);
    step(1);
    n++;
  end
  check(first >= 0, "node 1 answers");
  check(!t.done, "the ReadUnique still waits for node 2");

  r = '{default: 0};
  r.opcode = `MHN_RSP_SNP_RESP;
  r.txn = txn_t'(snp_txn);
  r.resp = env.agents[1].snoop_resp_code(ST_I, 0);
  env.agents[1].send_rsp_home(r, env.agents[1].record_fault(`MHN_FC_DUP_SNPRESP, txn_t'(snp_txn), pa_of(l)));
  wait_done(t);
  dup = last_port_cycle_of(1, CH_RSP, cfg.slot_nid[1], `MHN_RSP_SNP_RESP, snp_txn, since);
  check(dup > first, "the copy reached the slice after the first answer");
  check(t.done && !t.rejected && st_unique(env.agents[0].state(l)), "the ReadUnique completes unique");
  expect_data(t, v, "ReadUnique after the copied answer");
  expect_state(1, l, ST_I, "node 1 after the snoop");
  expect_state(2, l, ST_I, "node 2 after the snoop");

  step(50);
  drain_log();
  expect_record(`MHN_FC_DUP_SNPRESP, cfg.slot_nid[1], dup, "copied SnpResp");
  expect_no_record(`MHN_FC_UNEXP_RSP, cfg.slot_nid[1], "copied SnpResp");
  expect_node_faults(1, 1, "copied SnpResp");
  expect_quarantined(1, 0, "one fault under the threshold");
  drain();
  check_memory();
endtask

// RELEASE SWEEP UNDER TRAFFIC TO THE OWNED LINE'S SET
// Node 1 owns a line and is quarantined. The release is written while four
// nodes keep ReadOnce requests open to other lines of the same filter set,
// and they keep them open until the sweep ends, so the sweep posts the
// owned line poisoned while that set has requests in flight.
// Class members, so that the forked stream and the test share them
bit release_stream_stop;
mhn_txn release_stream[$];
laddr_t release_pool[$];

task test_cover_release_traffic();
  mhn_txn t;
  laddr_t owned;
  rsp_t r;
  bit [31:0] w;
  int open_at_release;
  int n = 0;
  log_rec_t found[$];
  int lost = 0;
  bring_up();
  apb_write(`MHN_REG_QUAR_THRESHOLD, 1);
  owned = fresh_line();
  req(1, `MHN_OP_READ_UNIQUE, owned, t);
  check(t.rresp == `MHN_ST_UC, "node 1 holds the line UC");
  release_pool.delete();
  set_lines_of(sf_set_of(pa_of(owned)), 8, release_pool);

  env.leave_checks(env.agents[1]);
  env.agents[1].faults_total++;
  r = '{default: 0};
  r.opcode = `MHN_RSP_COMP_ACK;
  r.txn = 12'hF22;
  env.agents[1].send_rsp_home(r);
  step(100);
  expect_quarantined(1, 1, "one fault at threshold 1");
  env.agents[1].reset();

  release_stream_stop = 0;
  release_stream.delete();
  fork
    while (!release_stream_stop) begin
      foreach (env.agents[s])
        if ((s == 2 || s == 3 || s == 16 || s == 17) && env.agents[s].out.num() < 4)
          release_stream.push_back(env.agents[s].issue(`MHN_OP_READ_ONCE,
                                                       pa_of(release_pool[env.rng.range(0, 7)])));
      step(1);
    end
  join_none
  step(50);
  open_at_release = env.outstanding();
  apb_write(`MHN_REG_QUAR_RELEASE, 1);
  check(open_at_release > 0, $sformatf("requests open at the release write (%0d)", open_at_release));
  do begin
    step(100);
    apb_read(`MHN_REG_QUAR_STATUS, w);
    n += 100;
  end while (w[1] && n < 40000);
  release_stream_stop = 1;
  step(2);
  check(!w[1], $sformatf("release done under traffic (%0d cycles)", n));
  foreach (release_stream[i]) wait_done(release_stream[i]);
  foreach (release_stream[i])
    check(release_stream[i].done && !release_stream[i].rejected, "every ReadOnce of the set completes");

  env.golden.make_unknown(owned, 1);
  req(2, `MHN_OP_READ_SHARED, owned, t);
  check(t.done && t.rpoison == 8'hFF, $sformatf("the owned line reads poisoned after the sweep (%02h)", t.rpoison));
  drain_log();
  void'(records_of(`MHN_FC_OWNER_LOST, cfg.slot_nid[1], found));
  foreach (found[i]) lost += found[i].repeats + 1;
  check(lost == 1, $sformatf("one OWNER_LOST logged against node 1 (%0d)", lost));
  drain();
  check_memory();
endtask

// SNOOP-RESPONSE LANE FILLED BEHIND FAULT RECORDS
// A stranger sends snoop data every cycle, and every beat becomes a fault
// record of the snoop engine. Its snoop answers, let go three cycles after
// the data, soon find too little room for their own records and wait in the
// input queue until the data stops, so the lane fills and the interconnect
// spends its last credit. Behind them waits the answer of a sharer to a
// ReadUnique, which must complete unique with the line's data. The stranger
// sends more faults than the log holds and nothing is popped until the end,
// so a fault that finds 32 records is counted in OVERFLOW_COUNT instead of
// written. Every other stranger flit must have a record within 64 cycles.
function int stranger_fault(nid_t stranger, txn_t txn);
  mhn_fault_rec f = new;
  f.id = env.faults.size();
  f.fclass = `MHN_FC_UNKNOWN_SRC;
  f.src = stranger;
  f.txn = txn;
  f.made_cycle = mhn_log::cycle;
  env.faults.push_back(f);
  return f.id;
endfunction

task test_cover_input_queues();
  localparam int DataBeats = 24;
  localparam int Answers = 14;
  localparam int SnpLane = CH_SNP;  // the interconnect's index of the snoop-response lane
  nid_t stranger = 11'h5A5;
  mhn_txn t;
  laddr_t l;
  line_t v;
  rsp_t r;
  dat_t d;
  int id;
  int since;
  int fewest = `MHN_SNPRSP_IN_CRD;
  int n = 0;
  bit [31:0] w;
  log_rec_t found[$];
  bring_up();
  env.keep_port_log = 1;
  l = fresh_line();
  make_state(1, l, ST_SC);
  v = env.golden.last_value(l);

  // stranger flits and the sharer's answer wait at the interconnect
  env.icn.hold_home[CH_DAT] = 1;
  env.icn.hold_home[SnpLane] = 1;
  for (int i = 0; i < DataBeats; i++) begin
    d = '{default: 0};
    d.tgt = cfg.home_nid;
    d.src = stranger;
    d.opcode = `MHN_DAT_SNP_RESP_DATA;
    d.txn = txn_t'(12'h200 + i);
    d.dataid = i[0];
    d.be = '1;
    id = stranger_fault(stranger, d.txn);
    env.icn.send(CH_DAT, pack_dat(d), stranger, cfg.home_nid, 1, id, null);
  end
  for (int i = 0; i < Answers; i++) begin
    r = '{default: 0};
    r.tgt = cfg.home_nid;
    r.src = stranger;
    r.opcode = `MHN_RSP_SNP_RESP;
    r.txn = txn_t'(12'h300 + i);
    id = stranger_fault(stranger, r.txn);
    env.icn.send(CH_RSP, dat_flit_t'(pack_rsp(r)), stranger, cfg.home_nid, 1, id, null);
  end
  force_ans(1, l, ST_I, 0, 0);
  since = mhn_log::cycle;
  t = env.agents[0].issue(`MHN_OP_READ_UNIQUE, pa_of(l));
  while (env.icn.home_q[SnpLane].size() < Answers + 1 && n < 400) begin
    step(1);
    n++;
  end
  check(snoops_seen(1, -1, l, since) == 1, "the sharer is snooped");
  check(env.icn.home_q[SnpLane].size() == Answers + 1 &&
        env.icn.home_q[SnpLane][Answers].src == cfg.slot_nid[1],
        "the sharer's answer waits behind the stranger's");
  check(!t.done, "the ReadUnique waits for its answer");

  env.icn.hold_home[CH_DAT] = 0;
  step(3);
  env.icn.hold_home[SnpLane] = 0;
  n = 0;
  while (env.icn.home_q[SnpLane].size() != 0 && n < 200) begin
    step(1);
    n++;
    if (env.icn.crd_in[SnpLane] < fewest) fewest = env.icn.crd_in[SnpLane];
  end
  check(env.icn.home_q[SnpLane].size() == 0, "every answer reached the slice");
  check(fewest == 0, $sformatf("the snoop-response lane used its last credit (fewest held %0d)", fewest));

  wait_done(t);
  check(t.done && !t.rejected && st_unique(env.agents[0].state(l)), "the ReadUnique completes unique");
  expect_data(t, v, "ReadUnique behind the held answers");
  expect_state(1, l, ST_I, "sharer after the ReadUnique");

  step(100);
  log_overflow_ok = 1;
  drain_log();
  match_faults("cover_input_queues", 1);
  check(records_of(`MHN_FC_UNKNOWN_SRC, stranger, found) == log_recs.size(),
        $sformatf("every record is the stranger's UNKNOWN_SRC (%0d of %0d)", found.size(), log_recs.size()));
  check(log_overflow_count == 0 || log_recs.size() == `MHN_LOG_N,
        $sformatf("faults counted as overflow only with a full log (%0d records, %0d counted)",
                  log_recs.size(), log_overflow_count));
  apb_read(`MHN_REG_IRQ_STATUS, w);
  check(w[`MHN_IRQ_LOG_OVERFLOW] == (log_overflow_count != 0),
        $sformatf("IRQ_STATUS.LOG_OVERFLOW %0d with OVERFLOW_COUNT %0d", w[`MHN_IRQ_LOG_OVERFLOW],
                  log_overflow_count));
  apb_read(`MHN_REG_CLASS_COUNT + 12'(4 * `MHN_FC_UNKNOWN_SRC), w);
  check(w == DataBeats + Answers, $sformatf("CLASS_COUNT UNKNOWN_SRC %0d (%0d)", DataBeats + Answers, w));
  expect_quarantined(1, 0, "sharer");
  drain();
  check_memory();
endtask
endclass
