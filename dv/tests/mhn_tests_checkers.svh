// TESTS OF BOUND CHECKERS ACROSS RESETS AND DROPPED DATA
class mhn_tests_checkers extends mhn_tests_report;
  function new(mhn_cfg c);
    super.new(c);
  endfunction

// Counted from slice signals by the top module
int chk_merge_reads;  // cycles out of reset with a merge read issued to a bank
int chk_reset_merge_reads;  // reset cycles with a merge read issued to a bank
int chk_release_drops;  // held-beat releases cleared after waiting for their bank
int chk_release_waits;  // cycles a held-beat release waits for its bank
int chk_release_clears;  // held-beat releases cleared while valid
int chk_release_drop_line;  // line of the last such dropped release
int chk_handoff_lines;  // lines in the release sweep's hand-off buffer
int chk_cycle0_access;  // APB transfers set up in the first cycle after a reset
int chk_resets;  // resets after power-on
int chk_last_reset_cycle;  // the first cycle with rst_n low of the last one
int chk_reset_met[9];  // resets whose first cycle met each kind of work in reset_kind
string reset_kind[9] = '{"release", "hand-off take", "tracker entries", "snoop jobs", "AXI reads", "AXI writes",
                         "atomic operation", "fault records", "DAT-in beats"};

// The release is pending or its sweep runs. A hand-off take counts when the
// buffer holds another line. Fault records wait to merge or sit in the log.
function void note_reset_cycle(int at, bit releasing, bit take, bit entries, bit snoops, bit reads, bit writes,
                               bit atomic, bit records, bit beats);
  bit met[9] = '{releasing, take, entries, snoops, reads, writes, atomic, records, beats};
  chk_resets++;
  chk_last_reset_cycle = at;
  foreach (met[k]) if (met[k]) chk_reset_met[k]++;
endfunction

// KNOBS PER TEST
function void configure_test(string name);
  super.configure_test(name);
  if (name == "checker_reset_write_heavy") begin
    cfg.n_cache = 4;
    cfg.n_io = 4;
    cfg.issue_pct = 60;
    cfg.max_out = 6;
    cfg.store_pct = 80;
    cfg.evict_pct = 33;
    cfg.use_stash = 0;
    cfg.use_make_invalid = 0;
    cfg.set_all_delays(1, 3);
  end
  if (name == "checker_writeback_drop") begin
    cfg.n_cache = 4;
    cfg.n_io = 12;
    cfg.set_all_delays(1, 1);
    cfg.rd_lat = 20;
  end
endfunction

// RESET STATE
// Reset values from the register map of the specification, read after a
// reset and before software writes anything. INIT_DONE still reads 0, so
// STATUS goes first.
task expect_reg(bit [11:0] addr, bit [31:0] value, string what);
  bit [31:0] w;
  apb_read(addr, w);
  check(w == value, $sformatf("%s: register %03h reads %08h after the reset (reset value %08h)", what, addr, w,
                              value));
endtask

task check_reset_registers(string what);
  bit [31:0] w;
  int at;
  expect_reg(`MHN_REG_STATUS, 0, what);
  expect_reg(`MHN_REG_IRQ_STATUS, 0, what);
  expect_reg(`MHN_REG_IRQ_ENABLE, 0, what);
  check(!env.p.irq, $sformatf("%s: irq low after the reset", what));
  expect_reg(`MHN_REG_SNP_TIMEOUT, 96, what);
  expect_reg(`MHN_REG_WDATA_TIMEOUT, 64, what);
  expect_reg(`MHN_REG_COMPACK_TIMEOUT, 64, what);
  expect_reg(`MHN_REG_PULL_TIMEOUT, 64, what);
  expect_reg(`MHN_REG_CREDIT_TIMEOUT, 512, what);
  expect_reg(`MHN_REG_QUAR_THRESHOLD, 8, what);
  expect_reg(`MHN_REG_QUAR_STATUS, 0, what);
  expect_reg(`MHN_REG_QUAR_RELEASE, 0, what);
  expect_reg(`MHN_REG_LOG_STATUS, 0, what);
  for (int k = 0; k < 4; k++) expect_reg(`MHN_REG_LOG_W0 + 12'(4 * k), 0, what);
  apb_read(`MHN_REG_CYCLE, w);
  at = spec_cycle(mhn_log::cycle);
  check(w <= at && int'(w) + 4 >= at, $sformatf("%s: CYCLE counts from the reset (%0d in cycle %0d)", what, w, at));
  for (int s = 0; s < 32; s++) expect_reg(`MHN_REG_NODE + 12'(4 * s), 0, what);
endtask

task check_reset_counters(string what);
  for (int c = 0; c < 32; c++) expect_reg(`MHN_REG_CLASS_COUNT + 12'(4 * c), 0, what);
  for (int s = 0; s < 32; s++) expect_reg(`MHN_REG_NODE_FAULTS + 12'(4 * s), 0, what);
endtask

// RESET IN MID-TRAFFIC
// Traffic stops and rst_n is low for the given number of rising edges. The
// requesters, the interconnect and the memory model reset with the slice.
// ID is read from the first cycle after the reset, and every register is
// checked against its reset value before the node table is written again.
// A ReadShared queued before the first REQ credit goes in the cycle after
// it. The caller resumes traffic.
task reset_and_check(int cycles, string what);
  mhn_apb_req r = new;
  mhn_txn t;
  laddr_t fresh;
  int seen = chk_cycle0_access;
  int first;
  bit [31:0] w;
  env.traffic_on = 0;
  r.addr = `MHN_REG_ID;
  do_reset(cycles, r);
  apb_wait(r);
  check(chk_cycle0_access == seen + 1, $sformatf("%s: APB setup phase in the first cycle after the reset", what));
  check(r.rdata == 32'h4D484E01 && !r.slverr, $sformatf("%s: ID readable right after the reset", what));
  check_reset_registers(what);
  program_nodes();

  fresh = fresh_line();
  t = env.agents[0].issue(`MHN_OP_READ_SHARED, pa_of(fresh));
  check_reset_counters(what);
  wait_done(t, 3000);
  first = env.icn.first_credit_cycle[CH_REQ];
  check(spec_cycle(first) >= 512 && spec_cycle(first) <= 520,
        $sformatf("%s: first REQ credit in cycle %0d, within 512 to 520", what, spec_cycle(first)));
  check(t.first_sent_cycle == first + 1,
        $sformatf("%s: request sent in cycle %0d, the cycle after the first credit (%0d)", what,
                  spec_cycle(t.first_sent_cycle), spec_cycle(first)));
  expect_grant(t, `MHN_ST_UC, -1, {what, ": first request after the reset"});
  expect_data(t, mem_line(fresh), {what, ": first request after the reset"});
  apb_read(`MHN_REG_STATUS, w);
  check(w[0], $sformatf("%s: INIT_DONE set after the sweep", what));
  for (int c = CH_REQ; c <= CH_DAT; c++)
    if (c != CH_SNP)
      check(env.icn.first_credit_cycle[c] >= 0, $sformatf("%s: input channel %0d has credits", what, c));
endtask

task test_reset_mid_traffic();
  cfg.issue_pct = 40;
  cfg.max_out = 6;
  cfg.set_all_delays(1, 4);
  bring_up();
  apb_write(`MHN_REG_SNP_TIMEOUT, 32);
  env.add_lines(16, 0);
  env.add_lines(2, 1);
  env.traffic_on = 1;
  step(1500 + env.rng.range(0, 400));
  check(env.outstanding() > 0, "traffic in flight at the reset");
  reset_and_check(3, "reset in mid-traffic");
  env.traffic_on = 1;
  step(2000);
  drain();
  check_memory();
endtask

// RESETS IN WRITE-HEAVY TRAFFIC
// Stores, partial writes, copy-backs and atomics on eight lines, and rst_n
// low for one cycle while they run, again and again. A reset is placed just
// after a merge read, since merges come in runs, until one reset cycle has a
// merge read issued.
task test_checker_reset_write_heavy();
  int rounds = 0;
  int seen;
  int n;
  bring_up();
  env.add_lines(6, 0);
  env.add_lines(2, 1);
  env.hot_n = 6;
  env.hot_pct = 50;
  env.traffic_on = 1;
  while (rounds < 3 || (chk_reset_merge_reads == 0 && rounds < 60)) begin
    step(200 + env.rng.range(0, 400));
    seen = chk_merge_reads;
    n = 0;
    while (chk_merge_reads == seen && n < 2000) begin
      step(1);
      n++;
    end
    check(env.outstanding() > 0, "traffic in flight at the reset");
    reset_and_check(1, $sformatf("one-cycle reset %0d", rounds));
    env.traffic_on = 1;
    rounds++;
  end
  $display("checker_reset_write_heavy resets=%0d reset_cycles_with_merge_read=%0d merge_reads=%0d",
           rounds, chk_reset_merge_reads, chk_merge_reads);
  check(chk_reset_merge_reads > 0, "a one-cycle reset fell on a merge read");
  step(2000);
  env.traffic_on = 0;
  drain();
  check_memory();
endtask

// COPY-BACK DATA DROPPED WHILE ITS RELEASE WAITS
// A WriteBackFull crosses a ReadUnique's snoop, as in wb_cross_snoop, so its
// CopyBackWrData says I, and the writer sends it with every byte enable set.
// Requests are placed so that the WriteBackFull takes entry 0 and two
// atomics take entries 2 and 4, all three holding their data until the test
// lets it go. The second atomic's operand beat follows the copy-back beats
// and takes bank 0 in the cycle before the held beat's release wants it,
// which refuses the first atomic's ALU write there. The ALU write hold and
// then the ALU write's merge keep bank 0 from the release, and a ReadNoSnp
// accepted as entry 0 frees takes the entry and clears the line under the
// waiting release. No other held beat is released nearby, so a checker that
// asks every waiting release to go would fail. Rounds sweep the ALU lead and
// the ReadNoSnp's issue cycle.
laddr_t atomic_lines[8];
laddr_t stream_lines[3];
int writeback_drops;  // rounds whose WriteBackFull release was dropped after waiting
int writeback_placed;  // rounds with the copy-back and both atomics on entries of one parity

task writeback_drop_round(int alu_lead, int req_off);
  mhn_txn tf;
  mhn_txn tb;
  mhn_txn tw;
  mhn_txn ta;
  mhn_txn tx;
  mhn_txn tc;
  mhn_txn tr;
  laddr_t l;
  line_t v;
  nid_t a_nid = cfg.slot_nid[0];
  int drops = chk_release_drops;
  int n = 0;
  int k;
  mhn_req_opts o = opts();
  l = fresh_line();
  own_dirty(0, l, v);
  step(8);  // the ReadUnique's entry frees with its CompAck
  env.agents[0].keep_be_on_i = 1;
  env.agents[0].hold_wdata = 1;
  env.agents[18].hold_wdata = 1;
  env.agents[20].hold_wdata = 1;
  k = env.rng.range(0, 7);

  // entry 0 busy while the ReadUnique takes entry 1
  tf = env.agents[16].issue(`MHN_OP_READ_NO_SNP, pa_of(stream_lines[0]));
  step(1);
  env.icn.hold_node[a_nid] = 1;
  env.icn.hold_node_ch[a_nid] = 1 << CH_SNP;
  tb = env.agents[1].issue(`MHN_OP_READ_UNIQUE, pa_of(l));
  while (snoops_pending(a_nid) == 0 && n < 500) begin
    step(1);
    n++;
  end
  wait_done(tf);

  // WriteBackFull on entry 0, atomics on 2 and 4
  tw = env.agents[0].issue(`MHN_OP_WRITE_BACK_FULL, pa_of(l));
  step(4);
  o.atomic_bytes = 8;
  o.operand = 128'(env.rng.u32());
  ta = env.agents[18].issue(`MHN_OP_ATOMIC_STORE + `MHN_AOP_EOR,
                            pa_of(atomic_lines[k]) + 48'(8 * env.rng.range(0, 3)), o);
  tx = env.agents[19].issue(`MHN_OP_READ_NO_SNP, pa_of(stream_lines[1]));
  tc = env.agents[20].issue(`MHN_OP_ATOMIC_STORE + `MHN_AOP_ADD,
                            pa_of(atomic_lines[(k + 4) % 8]) + 48'(8 * env.rng.range(0, 3)), o);
  step(12);
  env.icn.hold_node[a_nid] = 0;
  wait_done(tb);
  n = 0;
  while (!(tw.got_dbid && ta.got_dbid && tc.got_dbid) && n < 500) begin
    step(1);
    n++;
  end
  if (tw.dbid[0] == ta.dbid[0] && tw.dbid[0] == tc.dbid[0]) writeback_placed++;

  // first atomic once the lines are filled, then the copy-back and second atomic
  while (mhn_log::cycle < ta.issue_cycle + cfg.rd_lat + 24) step(1);
  env.agents[18].hold_wdata = 0;
  step(alu_lead);
  env.agents[0].hold_wdata = 0;
  env.agents[20].hold_wdata = 0;
  step(req_off);
  tr = env.agents[21].issue(`MHN_OP_READ_NO_SNP, pa_of(stream_lines[2]));
  wait_done(tw);
  wait_done(ta);
  wait_done(tx);
  wait_done(tc);
  wait_done(tr);
  check(tw.wresp == `MHN_ST_I, "CopyBackWrData after the snoop says I");
  expect_data(tb, v, "reader gets the writer's dirty data");
  if (chk_release_drops > drops && chk_release_drop_line == int'(tw.dbid)) writeback_drops++;
  wait_quiet(2000, 8);
endtask

task test_checker_writeback_drop();
  int rounds = 0;
  bring_up();
  for (int i = 0; i < 8; i++) atomic_lines[i] = fresh_line();
  for (int i = 0; i < 3; i++) stream_lines[i] = fresh_nosnp_line();
  for (int alu_lead = 0; alu_lead < 12; alu_lead++) begin
    for (int req_off = 2; req_off < 7; req_off++) begin
      writeback_drop_round(alu_lead, req_off);
      rounds++;
    end
  end
  $display("checker_writeback_drop rounds=%0d placed=%0d writeback_releases_dropped=%0d waiting_releases_dropped=%0d release_wait_cycles=%0d releases_cleared=%0d merge_reads=%0d",
           rounds, writeback_placed, writeback_drops, chk_release_drops, chk_release_waits, chk_release_clears,
           chk_merge_reads);
  check(chk_release_drops > 0, "a waiting release was dropped with its line");
  check(writeback_drops > 0, "a WriteBackFull's waiting release was dropped with its line");
  drain();
  check_memory();
endtask

// DISPATCH
task run_test(string name);
  case (name)
    "reset_mid_traffic": test_reset_mid_traffic();
    "checker_reset_write_heavy": test_checker_reset_write_heavy();
    "checker_writeback_drop": test_checker_writeback_drop();
    default: super.run_test(name);
  endcase
endtask

endclass
