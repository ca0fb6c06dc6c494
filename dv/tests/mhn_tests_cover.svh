// COVER POINT TESTS
class mhn_tests_cover extends mhn_tests_persist;
  function new(mhn_cfg c);
    super.new(c);
  endfunction

// KNOBS PER TEST
function void configure_test(string name);
  super.configure_test(name);
  if (name == "cover_input_queues") begin
    cfg.n_cache = 16;
    cfg.n_io = 2;
  end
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
// may have their DBIDResp while no data has been sent. The data is let go
// well inside WDATA_TIMEOUT of the first DBIDResp.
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
    check(atomics[i].retries == 0, $sformatf("atomic %0d is not retried", i));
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

// RSP AND SNOOP RESPONSE LANES WITH THE OUTPUTS STOPPED
// The interconnect stops granting RSP and DAT credits, so the slice fills
// its output queues with read data, while six ReadUniques each snoop
// fifteen sharers. When the credits come back every response leaves and
// the CompAcks of all nodes arrive together. Every request must complete
// with its data and no fault may be logged.
task test_cover_input_queues();
  mhn_txn reads[$];
  mhn_txn uniques[$];
  laddr_t shared[$];
  mhn_txn t;
  int records;
  bring_up();
  for (int i = 0; i < 6; i++) begin
    shared.push_back(fresh_line());
    for (int s = 1; s < 16; s++) req(s, `MHN_OP_READ_SHARED, shared[i], t);
  end

  env.icn.stall[CH_RSP] = 1000000;
  env.icn.stall[CH_DAT] = 1000000;
  for (int i = 0; i < 24; i++) reads.push_back(env.agents[16 + i % 2].issue(`MHN_OP_READ_ONCE, pa_of(fresh_line())));
  for (int s = 1; s < 16; s++) reads.push_back(env.agents[s].issue(`MHN_OP_READ_SHARED, pa_of(fresh_line())));
  step(200);
  foreach (shared[i]) uniques.push_back(env.agents[0].issue(`MHN_OP_READ_UNIQUE, pa_of(shared[i])));
  step(600);
  foreach (uniques[i]) check(!uniques[i].done, "no ReadUnique completes while the outputs are stopped");

  env.icn.stall[CH_RSP] = 0;
  env.icn.stall[CH_DAT] = 0;
  foreach (reads[i]) wait_done(reads[i]);
  foreach (uniques[i]) wait_done(uniques[i]);
  foreach (reads[i]) check(reads[i].done && !reads[i].rejected, $sformatf("read %0d completes", i));
  foreach (uniques[i]) begin
    check(uniques[i].done && st_unique(env.agents[0].state(shared[i])), $sformatf("ReadUnique %0d completes unique", i));
    for (int s = 1; s < 16; s++) expect_state(s, shared[i], ST_I, "sharer after the ReadUnique");
  end
  pop_log(records);
  check(records == 0, $sformatf("no fault logged (%0d records)", records));
  drain();
  check_memory();
endtask
endclass
