// TESTS OF THE WAIT FOR A PROTOCOL CREDIT
class mhn_tests_credit extends mhn_tests_life;
  function new(mhn_cfg c);
    super.new(c);
  endfunction

// KNOBS PER TEST
function void configure_test(string name);
  super.configure_test(name);
  if (name == "credit_queue_full") begin
    cfg.n_cache = 2;
    cfg.n_io = 8;
  end
  if (name == "credit_unused_quar" || name == "quar_credit_clear" || name == "credit_owed_wide") begin
    cfg.n_cache = 4;
    cfg.n_io = 4;
  end
endfunction

// HELPERS
// Requests of a slot that wait for a PCrdGrant
function int waiting_of(int slot);
  return env.agents[slot].credit_wait.size();
endfunction

task wait_waiting(int slot, int n, int limit = 4000);
  int k = 0;
  while (waiting_of(slot) < n && k < limit) begin
    step(1);
    k++;
  end
  check(waiting_of(slot) >= n, $sformatf("slot %0d has %0d requests retried (expected %0d)", slot,
                                         waiting_of(slot), n));
endtask

task wait_all_done(ref mhn_txn ts[$], input int limit);
  int k = 0;
  bit open;
  do begin
    open = 0;
    foreach (ts[i]) if (!ts[i].done) open = 1;
    if (open) step(1);
    k++;
  end while (open && k < limit);
  foreach (ts[i]) if (!ts[i].done) begin
    mhn_log::error($sformatf("slot %0d %s not complete after %0d cycles", ts[i].slot, ts[i].describe(),
                             limit));
    break;
  end
endtask

// Entries of the I/O nodes that reach the life requirement, with what each
// waits for: the AXI reads of its line, the memory's view of them, and the
// other requests open to the line
int stuck_shown;

function void show_stuck(int life);
  for (int s = 16; s < 24; s++)
    foreach (env.agents[s].out[k]) begin
      mhn_txn t = env.agents[s].out[k];
      string rd = "";
      string mq = "";
      string peers = "";
      int due = 0;
      if (t.waiting_credit || !t.sent || mhn_log::cycle - t.sent_cycle != life + 1) continue;
      stuck_shown++;
      if (stuck_shown > 12) return;
      foreach (env.mem.rd_log[i])
        if (env.mem.rd_log[i].addr[47:6] == t.line && env.mem.rd_log[i].accept_cycle >= t.sent_cycle - 8000)
          rd = {rd, $sformatf(" [AR id %0d valid %0d accepted %0d]", env.mem.rd_log[i].id,
                              env.mem.rd_log[i].valid_cycle, env.mem.rd_log[i].accept_cycle)};
      foreach (env.mem.rq[i]) begin
        if (env.mem.rq[i].ready <= mhn_log::cycle) due++;
        if (env.mem.rq[i].addr[47:6] == t.line)
          mq = {mq, $sformatf(" [id %0d accepted %0d due %0d beat %0d]", env.mem.rq[i].id, env.mem.rq[i].accept_cycle,
                              env.mem.rq[i].ready, env.mem.rq[i].beat)};
      end
      foreach (env.agents[p])
        foreach (env.agents[p].out[j]) begin
          mhn_txn u = env.agents[p].out[j];
          if (u == t || u.line != t.line) continue;
          peers = {peers, $sformatf(" [slot %0d txn %03h sent %0d first %0d retries %0d waiting %0d beats %0d]", p,
                                    u.txnid, u.sent_cycle, u.first_sent_cycle, u.retries, u.waiting_credit, u.beats)};
        end
      $display("stuck %0d: slot %0d %s REQ at %0d (first %0d, retries %0d, beats %0d) line %011h; reads of the line:%s; at memory:%s; memory holds %0d reads, %0d due; other requests to the line:%s",
               mhn_log::cycle, s, t.describe(), t.sent_cycle, t.first_sent_cycle, t.retries, t.beats, t.line,
               rd == "" ? " none" : rd, mq == "" ? " none" : mq, env.mem.rq.size(), due, peers == "" ? " none" : peers);
    end
endfunction

// DRAIN OF THE CREDIT WAITS
// Two grants count at a time, each until its credited request releases its
// line, so n requests waiting for a credit take n grant turns or less, not a
// fixed time. While any request waits, the next PCrdGrant must come within
// one grant turn (see Wait for a grant).
function int credit_waiting(output int deepest);
  int n = 0;
  deepest = 0;
  foreach (env.agents[i])
    if (!env.agents[i].dead) begin
      n += env.agents[i].credit_wait.size();
      if (env.agents[i].credit_wait.size() > deepest) deepest = env.agents[i].credit_wait.size();
    end
  return n;
endfunction

task drain_credit_waits(output int waiting, output int deepest, output int longest_gap, output int cycles);
  int turn = env.grant_turn();
  int now_waiting;
  int now_deepest;
  int mark;
  int gap;
  bit reported = 0;
  longint limit;
  env.traffic_on = 0;
  waiting = credit_waiting(deepest);
  limit = longint'(waiting + 1) * turn;
  longest_gap = 0;
  cycles = 0;
  mark = mhn_log::cycle;
  now_waiting = waiting;
  while (now_waiting != 0 && cycles < limit) begin
    step(1);
    cycles++;
    now_waiting = credit_waiting(now_deepest);
    if (env.last_grant_cycle > mark) mark = env.last_grant_cycle;
    gap = (now_waiting == 0) ? 0 : mhn_log::cycle - mark;
    if (gap > longest_gap) longest_gap = gap;
    if (gap > turn && !reported) begin
      mhn_log::error($sformatf("no PCrdGrant for %0d cycles while %0d requests wait for a credit (one grant turn is %0d)",
                               gap, now_waiting, turn));
      reported = 1;
    end
  end
  check(now_waiting == 0, $sformatf("every request waiting for a credit granted within %0d cycles (%0d left)",
                                    limit, now_waiting));
endtask

// R33: AllowRetry 1 requests keep the REQ queue full while the tracker is full
// Eight I/O nodes keep 24 reads each open, so the tracker stays full and a
// new request waits at the head of the REQ queue in nearly every cycle. Each
// retried request must still get its PCrdGrant within the bound, so the
// stream runs longer than the bound. CREDIT_TIMEOUT stays at its reset
// value (512), because a resend can wait in the interconnect behind the
// other nodes' requests for longer than the smallest setting.
//
// The stream runs on the bench memory (40 cycles unless +MEMLAT is given).
// The 4,096-cycle life is derived for a memory service bound M of 64 cycles
// (3,712 cycles), and every cycle of M above that adds at most 24 (three M
// in each of the six activations, two in each of the two credited waits and
// two in the tail), so the bound holds to M = 80 and no bound is given
// beyond. M counts from the cycle a read may start, so it takes in the wait
// for one of the 64 read IDs and for the R channel, and the text gives no
// order for either wait. A 200-cycle memory is past M = 80 on latency alone,
// so no life bound applies to it, and the grant bound, which is built on
// the 4,096-cycle life, does not either. The 40-cycle memory meets M while
// fewer than 12 reads wait for the R channel, so the test reports the
// deepest such queue it saw.
task test_credit_queue_full();
  int cycles = 180000;
  int next_line = 0;
  int retries = 0;
  int done = 0;
  int r_queue_max = 0;
  int r_queue_long = 0;
  int mem_reads_max = 0;
  laddr_t pool[$];
  bring_up();
  stuck_shown = 0;
  begin
    int lines = 2048;
    void'($value$plusargs("POOL_LINES=%d", lines));
    env.add_lines(lines, 1);
  end
  foreach (env.nosnp_lines[i]) pool.push_back(env.nosnp_lines[i]);
  for (int c = 0; c < cycles; c++) begin
    for (int s = 16; s < 24; s++) begin
      mhn_agent a = env.agents[s];
      if (a.out.num() - a.credit_wait.size() < 24 && a.out.num() < 64) begin
        void'(a.issue(`MHN_OP_READ_NO_SNP, pa_of(pool[next_line])));
        next_line = (next_line + 1) % pool.size();
      end
    end
    show_stuck(4096);
    begin
      int due = 0;
      foreach (env.mem.rq[i]) if (env.mem.rq[i].ready <= mhn_log::cycle) due++;
      if (due > r_queue_max) r_queue_max = due;
      if (due >= 12) r_queue_long++;
      if (env.mem.rq.size() > mem_reads_max) mem_reads_max = env.mem.rq.size();
    end
    step(1);
  end
  $display("credit_queue_full memory latency %0d, most reads at memory %0d, most reads due and waiting for R %0d, cycles with 12 or more waiting %0d",
           cfg.rd_lat, mem_reads_max, r_queue_max, r_queue_long);
  begin
    int waiting;
    int deepest;
    int gap;
    int cycles;
    drain_credit_waits(waiting, deepest, gap, cycles);
    $display("credit_queue_full drain: %0d requests waiting for a PCrdGrant at the end of the stream (at most %0d of one node), all granted in %0d cycles, longest wait for the next grant %0d, bound %0d",
             waiting, deepest, cycles, gap, env.grant_turn());
  end
  wait_quiet(40000);
  flush_caches(40000);
  foreach (env.agents[i]) begin
    retries += env.agents[i].n_retry;
    done += env.agents[i].n_done;
  end
  $display("credit_queue_full requests %0d RetryAcks %0d PCrdGrants measured %0d longest grant wait %0d bound %0d (make test)",
           done, retries, env.grants_checked, env.max_grant_wait, env.grant_bound(1));
  // every node filled its list of requests waiting for a credit
  for (int s = 16; s < 24; s++)
    check(env.agents[s].n_retry >= 40, $sformatf("slot %0d had %0d requests retried (at least 40)", s,
                                                 env.agents[s].n_retry));
  check_grants();
  check_lives();
endtask

// R32: a node never spends its PCrdGrant
// The expiry quarantines the node at once and clears the credits it is
// still owed, so it takes no further grant, while the other node's retried
// requests are granted within the bound.
task test_credit_unused_quar();
  mhn_txn busy[$];
  mhn_txn ts[$];
  laddr_t l;
  int C = 64;
  int first;
  bring_up();
  env.keep_port_log = 1;
  apb_write(`MHN_REG_QUAR_THRESHOLD, 0);
  apb_write(`MHN_REG_CREDIT_TIMEOUT, C);
  cfg.rd_lat = 600;
  l = fresh_line();
  // four entries on one line, so the next requests to it are retried
  for (int s = 0; s < 4; s++) busy.push_back(env.agents[s].issue(`MHN_OP_READ_ONCE, pa_of(l)));
  step(20);
  env.agents[16].drop_next_grant = 1;
  for (int k = 0; k < 3; k++) void'(env.agents[16].issue(`MHN_OP_READ_ONCE, pa_of(l)));
  for (int k = 0; k < 2; k++) ts.push_back(env.agents[17].issue(`MHN_OP_READ_ONCE, pa_of(l)));
  first = -1;
  for (int k = 0; k < 2000 && first < 0; k++) begin
    step(1);
    first = port_cycle_of(0, CH_RSP, cfg.slot_nid[16], `MHN_RSP_PCRD_GRANT, -1, 0);
  end
  check(first >= 0, "the node that keeps its grant was granted a credit");
  step(C + 200);
  cfg.rd_lat = 40;
  foreach (busy[i]) wait_done(busy[i], 4000);
  wait_all_done(ts, 8000);
  step(3 * C);
  drain_log();
  expect_record(`MHN_FC_CREDIT_UNUSED, cfg.slot_nid[16], first + C + 1, "unused grant");
  expect_quarantined(16, 1, "unused grant");
  check(count_port(0, CH_RSP, cfg.slot_nid[16], `MHN_RSP_PCRD_GRANT, -1, first + C + 2) == 0,
        $sformatf("no grant to the node after its quarantine (%0d)",
                  count_port(0, CH_RSP, cfg.slot_nid[16], `MHN_RSP_PCRD_GRANT, -1, first + C + 2)));
  foreach (ts[i]) check(ts[i].done && !ts[i].rejected && ts[i].retries == 1,
                        "the other node's retried requests completed with their credits");
  expect_quarantined(17, 0, "the other node");
  check_grants();
  check_lives();
  drain();
endtask

// R31: a node is quarantined while it holds unused credits and is owed more
// Its unused credits end at once with no fault, so the other node's grant
// follows within the output path, and the node is granted nothing and
// blamed for nothing after its quarantine, also once its release is done.
task test_quar_credit_clear();
  mhn_txn busy[$];
  mhn_txn ts[$];
  mhn_txn tw;
  mhn_txn t;
  mhn_req_opts o;
  laddr_t l;
  bit [31:0] w;
  int W = 16;
  int q;
  int after;
  bring_up();
  env.keep_port_log = 1;
  apb_write(`MHN_REG_QUAR_THRESHOLD, 0);
  apb_write(`MHN_REG_WDATA_TIMEOUT, W);
  cfg.rd_lat = 500;
  l = fresh_line();
  for (int s = 0; s < 4; s++) busy.push_back(env.agents[s].issue(`MHN_OP_READ_ONCE, pa_of(l)));
  step(20);

  // the node holds both grants and is owed a third credit
  env.agents[16].hold_credit = 1;
  for (int k = 0; k < 3; k++) void'(env.agents[16].issue(`MHN_OP_READ_ONCE, pa_of(l)));
  wait_waiting(16, 3);
  while (env.agents[16].pcrd[0] < 2 && mhn_log::cycle < 20000) step(1);
  check(env.agents[16].pcrd[0] == 2, "the node holds two unused credits");
  for (int k = 0; k < 2; k++) ts.push_back(env.agents[17].issue(`MHN_OP_READ_ONCE, pa_of(l)));
  wait_waiting(17, 2);
  step(50);
  check(count_port(0, CH_RSP, cfg.slot_nid[17], `MHN_RSP_PCRD_GRANT, -1, 0) == 0,
        "the other node waits while both grants are held");

  // a write data timeout quarantines the node
  env.agents[16].hold_wdata = 1;
  o = opts();
  o.has_data = 1;
  o.data = '1;
  tw = env.agents[16].issue(`MHN_OP_WRITE_NO_SNP_FULL, pa_of(fresh_nosnp_line()), o);
  wait_dbid(tw);
  take_held(16, tw);
  env.agents[16].hold_wdata = 0;
  env.leave_checks(env.agents[16]);
  q = port_cycle_of(0, CH_RSP, cfg.slot_nid[16], `MHN_RSP_DBID_RESP, tw.txnid, tw.sent_cycle) + W + 1;
  wait_cycle(q + 200);
  after = port_cycle_of(0, CH_RSP, cfg.slot_nid[17], `MHN_RSP_PCRD_GRANT, -1, 0);
  if (after < 0) check(0, "the other node granted within 200 cycles of the quarantine (none seen)");
  else check(after <= q + 128, $sformatf("the other node granted %0d cycles after the quarantine (at most 128)",
                                         after - q));
  expect_quarantined(16, 1, "write data timeout");

  // release; the I/O slot has no sweep, so its release ends at once
  apb_write(`MHN_REG_QUAR_RELEASE, 16);
  step(50);
  expect_quarantined(16, 0, "released");
  env.agents[16].reset();
  env.agents[16].dead = 0;
  env.agents[16].faults_total = 0;
  cfg.rd_lat = 40;
  foreach (busy[i]) wait_done(busy[i], 4000);
  wait_all_done(ts, 8000);
  req(16, `MHN_OP_READ_NO_SNP, fresh_nosnp_line(), t);
  check(t.done && !t.rejected && t.comp_err == `MHN_ERR_OK, "the released node is served again");
  // longer than CREDIT_TIMEOUT, so a credit kept from before would expire now
  step(1100);
  drain_log();
  expect_record(`MHN_FC_WDATA_TIMEOUT, cfg.slot_nid[16], q, "write data timeout");
  expect_no_record(`MHN_FC_CREDIT_UNUSED, cfg.slot_nid[16], "credits of the quarantined node");
  check(count_port(0, CH_RSP, cfg.slot_nid[16], `MHN_RSP_PCRD_GRANT, -1, q) == 0,
        $sformatf("no grant to the node from its quarantine on (%0d)",
                  count_port(0, CH_RSP, cfg.slot_nid[16], `MHN_RSP_PCRD_GRANT, -1, q)));
  apb_read(`MHN_REG_NODE_FAULTS + 12'(4 * 16), w);
  check(w == 0, $sformatf("NODE_FAULTS of the released node stays 0 (%0d)", w));
  expect_quarantined(16, 0, "after the release");
  check_grants();
  check_lives();
  drain();
endtask

// R34: one source has more than 255 requests retried at once
// The tracker is held full by slow reads while the source sends 300
// requests with AllowRetry 1. Each is owed a credit, and every one must be
// granted and complete.
task test_credit_owed_wide();
  mhn_txn fill[$];
  mhn_txn ts[$];
  int n = 300;
  bring_up();
  cfg.rd_lat = 1500;
  for (int k = 0; k < 132; k++) begin
    int s = (k % 6 < 4) ? k % 6 : 17 + k % 6 - 4;
    fill.push_back(env.agents[s].issue(s < 16 ? `MHN_OP_READ_SHARED : `MHN_OP_READ_NO_SNP,
                                       s < 16 ? pa_of(fresh_line()) : pa_of(fresh_nosnp_line())));
    if (k % 4 == 3) step(1);
  end
  step(100);
  for (int k = 0; k < n; k++) ts.push_back(env.agents[16].issue(`MHN_OP_READ_NO_SNP, pa_of(fresh_nosnp_line())));
  wait_waiting(16, n, 1200);
  cfg.rd_lat = 40;
  wait_all_done(fill, 4000);
  wait_all_done(ts, 60000);
  $display("credit_owed_wide retried at once %0d, completed %0d, PCrdGrants measured %0d, longest grant wait %0d",
           n, env.agents[16].n_done, env.grants_checked, env.max_grant_wait);
  foreach (ts[i]) check(ts[i].done && !ts[i].rejected && ts[i].retries == 1,
                        "every retried request completed with its credit");
  check_grants();
  check_lives();
  drain();
endtask

// DISPATCH
task run_test(string name);
  case (name)
    "credit_queue_full": test_credit_queue_full();
    "credit_unused_quar": test_credit_unused_quar();
    "quar_credit_clear": test_quar_credit_clear();
    "credit_owed_wide": test_credit_owed_wide();
    default: super.run_test(name);
  endcase
endtask
endclass
