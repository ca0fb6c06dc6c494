// TESTS OF TRACKER LIFE AND GRANTS WHILE A RELEASE SWEEP HANDS OFF LINES
class mhn_tests_sweep extends mhn_tests_quar;
  function new(mhn_cfg c);
    super.new(c);
  endfunction

// KNOBS PER TEST
// Lives are measured at the ports from the REQ flit, so the agents' own
// limit, which counts from the issue, is set out of the way.
function void configure_test(string name);
  super.configure_test(name);
  if (name == "sweep_set_life" || name == "sweep_grant_wait") begin
    cfg.n_cache = 16;
    cfg.n_io = 8;
    cfg.max_life = 1 << 30;
  end
endfunction

// RELEASE UNDER LOAD
// Node 1 owns per_set lines (every other one dirty) in each of n_sets sets
// spread over the filter and is quarantined. Caching nodes 2 to 5 own
// hot_per_set lines in each set after those, which the load reads with
// ReadOnce, and they answer every snoop 10 cycles before SNP_TIMEOUT. The
// other lines the load reads and writes are in the owned sets and the sets
// after them and absent from the filter, each write to a line of its own,
// so the load takes no way of an owned set and looks up no owned line
// before the sweep. Every ReadOnce asks for a CompAck, sent 12 cycles
// before COMPACK_TIMEOUT, and the I/O nodes send write data 40 cycles after
// the DBIDResp, so that entries live long enough for the REQ link to fill
// the tracker. Every load node keeps up to eight requests open, more than
// the tracker holds, so requests are retried and come back credited. From
// 48 sets before an owned set until the sweep leaves the set after it, the
// reads go to those two sets, so that many entries wait for lookups the
// sweep holds. The load runs from before the release until the sweep has
// left the last owned set.
int sweep_node = 1;
int owned_sets[$];
bit owned_set[int];
laddr_t owned_lines[$];
laddr_t hot_lines[$];
laddr_t read_pool[$];
laddr_t pool_of[int][$];  // read pool lines by set
int load_nodes[$];
mhn_txn load_txns[$];
bit load_on;
bit load_running;

// Sweep windows and tracker use, written by the watcher from the sweep's
// set register and the tracker's valid count, which the testbench top
// reads. A window of an owned set runs from the first cycle the set
// register shows it to the first cycle it shows a set other than it and
// the set after it.
bit watch_on;
bit watch_running;
int sweep_start = -1;
int sweep_end = -1;
int window_open[int];
int window_close[int];
longint window_busy;
int window_cycles;
int window_least;

function bit open_on(mhn_agent a, laddr_t l);
  foreach (a.out[k]) if (a.out[k].line == l) return 1;
  return 0;
endfunction

task take_lines(int slot, laddr_t lines[$]);
  mhn_txn batch[$];
  mhn_agent a = env.agents[slot];
  foreach (lines[i]) begin
    batch.push_back(a.issue(`MHN_OP_READ_UNIQUE, pa_of(lines[i])));
    if (batch.size() == 8 || i == lines.size() - 1) begin
      foreach (batch[j]) wait_done(batch[j]);
      batch.delete();
    end
  end
  foreach (lines[i]) begin
    check(st_unique(a.state(lines[i])), $sformatf("node %0d holds line %011h unique (%s)", slot, lines[i],
                                                  st_name(a.state(lines[i]))));
    if (i % 2 == 0) a.store(lines[i], env.rng.line(), '1);
  end
endtask

task sweep_setup(int n_sets, int per_set, int hot_per_set);
  int stride = 4096 / n_sets;
  owned_sets.delete();
  owned_set.delete();
  owned_lines.delete();
  hot_lines.delete();
  read_pool.delete();
  pool_of.delete();
  for (int k = 0; k < n_sets; k++) begin
    int set = k * stride + env.rng.range(1, stride - 3);
    laddr_t lines[$];
    lines.delete();
    owned_sets.push_back(set);
    owned_set[set] = 1;
    set_lines_of(set, per_set, lines);
    take_lines(sweep_node, lines);
    foreach (lines[i]) owned_lines.push_back(lines[i]);
    for (int h = 0; h < hot_per_set; h++) begin
      laddr_t hl[$];
      line_t v;
      hl.delete();
      set_lines_of(set + 1, 1, hl);
      own_dirty(2 + h % 4, hl[0], v);
      hot_lines.push_back(hl[0]);
    end
    for (int d = 0; d < 2; d++) begin
      laddr_t pl[$];
      pl.delete();
      set_lines_of(set + d, 16, pl);
      pool_of[set + d] = pl;
      foreach (pl[i]) read_pool.push_back(pl[i]);
    end
  end
  for (int s = 2; s < 6; s++) env.agents[s].my_snoop_delay = 96 - 10;
  for (int s = 16; s < 24; s++) env.agents[s].wdata_delay = 40;
  cfg.compack_delay = 64 - 12;
  load_nodes.delete();
  for (int s = 0; s < 24; s++) if (s != sweep_node) load_nodes.push_back(s);
endtask

task quarantine_sweep_node();
  apb_write(`MHN_REG_QUAR_THRESHOLD, 1);
  env.leave_checks(env.agents[sweep_node]);
  env.agents[sweep_node].faults_total++;
  send_rsp_now(sweep_node, `MHN_RSP_COMP_ACK, 12'hF51);
  step(100);
  expect_quarantined(sweep_node, 1, "one fault at threshold 1");
  env.agents[sweep_node].reset();
  env.agents[sweep_node].silent = 1;
  foreach (owned_lines[i]) env.golden.make_unknown(owned_lines[i], 1);
  drain_log();
endtask

task start_load();
  load_on = 1;
  load_running = 1;
  fork
    begin
      while (load_on) begin
        int focus = -1;
        if (sweep_start >= 0)
          foreach (owned_sets[k])
            if (perf_sweep_set >= owned_sets[k] - 48 && perf_sweep_set <= owned_sets[k] + 1) focus = owned_sets[k];
        foreach (load_nodes[i]) begin
          mhn_agent a = env.agents[load_nodes[i]];
          int pick = env.rng.range(0, 9);
          bit owner = a.slot >= 2 && a.slot < 6;
          laddr_t l;
          bit [6:0] op;
          if (a.out.num() >= 8) continue;
          op = `MHN_OP_READ_ONCE;
          if (pick < 5 && !owner) l = hot_lines[env.rng.range(0, hot_lines.size() - 1)];
          else if ((pick < 8 || a.caching) && focus >= 0) begin
            int d = env.rng.range(0, 1);
            l = pool_of[focus + d][env.rng.range(0, pool_of[focus + d].size() - 1)];
          end else if (pick < 8 || a.caching) l = read_pool[env.rng.range(0, read_pool.size() - 1)];
          else begin
            env.add_lines(1, 0, owned_sets[env.rng.range(0, owned_sets.size() - 1)] + env.rng.range(0, 1));
            l = env.coh_lines[env.coh_lines.size() - 1];
            op = `MHN_OP_WRITE_UNIQUE_FULL;
          end
          if (!open_on(a, l)) begin
            mhn_req_opts o = opts();
            if (op == `MHN_OP_READ_ONCE) o.expcompack = 1;
            load_txns.push_back(a.issue(op, pa_of(l), o));
          end
        end
        step(1);
      end
      load_running = 0;
    end
  join_none
endtask

task stop_load();
  load_on = 0;
  while (load_running) step(1);
endtask

task start_watch();
  watch_on = 1;
  watch_running = 1;
  window_open.delete();
  window_close.delete();
  window_busy = 0;
  window_cycles = 0;
  window_least = 1 << 20;
  fork
    begin
      int cur = -1;
      longint busy_before = perf_tracker_busy;
      while (watch_on) begin
        int busy;
        int set;
        step(1);
        busy = int'(perf_tracker_busy - busy_before);
        busy_before = perf_tracker_busy;
        set = perf_sweep_set;
        if (sweep_start < 0 || sweep_end >= 0) continue;
        if (set != cur) begin
          foreach (window_open[s])
            if (!window_close.exists(s) && set != s && set != s + 1) window_close[s] = mhn_log::cycle;
          if (owned_set.exists(set) && !window_open.exists(set)) window_open[set] = mhn_log::cycle;
          cur = set;
        end
        foreach (window_open[s])
          if (!window_close.exists(s)) begin
            window_busy += busy;
            window_cycles++;
            if (busy < window_least) window_least = busy;
            break;
          end
      end
      watch_running = 0;
    end
  join_none
endtask

task stop_watch();
  watch_on = 0;
  while (watch_running) step(1);
endtask

// Load first, then the release. The load stops 2,000 cycles after the
// sweep has left the last owned set, and the sweep is then waited for. The
// wait allows the set bound of Release (319,488 cycles) and 34 cycles a
// line, and 100,000 cycles more for the waits for entries, which the
// specification does not bound.
task release_under_load(string what, int warm_up);
  bit [31:0] w;
  int limit = 319488 + 34 * owned_lines.size() + 100000;
  int left_last = -1;
  sweep_start = -1;
  sweep_end = -1;
  load_txns.delete();
  start_watch();
  start_load();
  step(warm_up);
  start_log_popper(0);
  apb_write(`MHN_REG_QUAR_RELEASE, sweep_node);
  sweep_start = mhn_log::cycle;
  do begin
    step(20);
    apb_read(`MHN_REG_QUAR_STATUS, w);
    if (load_on && window_close.num() == owned_sets.size()) begin
      if (left_last < 0) left_last = mhn_log::cycle;
      if (mhn_log::cycle - left_last >= 2000) stop_load();
    end
  end while (w[sweep_node] && mhn_log::cycle - sweep_start < limit);
  if (!w[sweep_node]) sweep_end = mhn_log::cycle;
  stop_load();
  stop_watch();
  stop_log_popper();
  $display("%s: release sweep of %0d owned lines in %0d sets took %0d cycles (sets bound 319,488 and 34 a line %0d, entry waits not bounded), %0d load requests (make test)",
           what, owned_lines.size(), owned_sets.size(), mhn_log::cycle - sweep_start,
           319488 + 34 * owned_lines.size(), load_txns.size());
  $display("%s: %0d of %0d owned-set windows seen, %0d cycles, tracker entries in use %0d on average, %0d at the least",
           what, window_close.num(), owned_sets.size(), window_cycles,
           window_cycles == 0 ? 0 : int'(window_busy / window_cycles), window_least);
  // Release: the sweep always progresses and ends
  check(!w[sweep_node], $sformatf("%s: the sweep ended (%0d cycles)", what, mhn_log::cycle - sweep_start));
  check(window_close.num() == owned_sets.size(), $sformatf("%s: the sweep passed every owned set under load (%0d of %0d)",
                                                            what, window_close.num(), owned_sets.size()));
  // AllowRetry 1 admission stops with four entries beyond the reserve free,
  // so a tracker kept busy by the load holds well over 100 entries
  check(window_cycles > 0 && window_busy >= 100 * longint'(window_cycles),
        $sformatf("%s: the tracker held 100 or more entries on average while the sweep was on an owned set", what));
  foreach (load_txns[i]) wait_done(load_txns[i], 30000);
  mem_settle();
endtask

// Release: every owned line handed to a poisoned write, one OWNER_LOST each
task expect_lines_poisoned(string what);
  int poisoned = 0;
  drain_log();
  check(faults_logged(`MHN_FC_OWNER_LOST, cfg.slot_nid[sweep_node]) == owned_lines.size(),
        $sformatf("%s: one OWNER_LOST against node %0d per owned line (%0d of %0d)", what, sweep_node,
                  faults_logged(`MHN_FC_OWNER_LOST, cfg.slot_nid[sweep_node]), owned_lines.size()));
  foreach (owned_lines[i]) if (env.mem.read_poison(owned_lines[i]) == 8'hFF) poisoned++;
  check(poisoned == owned_lines.size(), $sformatf("%s: every owned line poisoned in memory (%0d of %0d)", what,
                                                  poisoned, owned_lines.size()));
endtask

task sweep_cleanup();
  for (int s = 2; s < 6; s++) env.agents[s].my_snoop_delay = -1;
  for (int s = 16; s < 24; s++) env.agents[s].wdata_delay = 0;
  cfg.compack_delay = 0;
  drain();
  check_memory();
endtask

int met_in_window[int];  // entries open in the window of an owned set, by set

// 1. TRACKER LIFE IN THE SETS BEING HANDED OFF
// Node 1 owns twelve lines, every way, in each of four sets, and every way
// of the sets after them holds a line the load reads. Timeouts and
// tracker life: every entry retires within 4,096 cycles of its REQ flit,
// whatever the other nodes do, its life ending at the later of its last
// flit and the B of a write it posted. The derived 3,812 cycles assume the
// released node owns no line in the entry's set or the set before it, which
// is what this test breaks, so it is printed and not checked. An entry that
// ended with RetryAck is measured from its REQ to the RetryAck, and its
// credited resend as an entry of its own.
task test_sweep_set_life();
  string what = "sweep_set_life";
  mhn_txn ts[$];
  int first_rec;
  int n = 0;
  int open = 0;
  int worst = 0;
  int worst_met = 0;
  int over_derived = 0;
  int retried = 0;
  int credited_met = 0;
  int met_total = 0;
  mhn_txn worst_t;
  bring_up();
  env.keep_port_log = 1;
  sweep_setup(4, 12, 12);
  quarantine_sweep_node();
  first_rec = log_recs.size();
  release_under_load(what, 1500);

  index_ports();
  ts = load_txns;
  met_in_window.delete();
  foreach (owned_sets[k]) met_in_window[owned_sets[k]] = 0;
  foreach (ts[i]) begin
    mhn_txn t = ts[i];
    int set = int'(sf_set_of(t.addr));
    int base = owned_set.exists(set) ? set : owned_set.exists(set - 1) ? set - 1 : -1;
    int life = entry_life(t);
    int lives[$];
    lives.delete();
    if (t.rejected) continue;
    if (life < 0) begin
      open++;
      if (open <= 4) mhn_log::info($sformatf("%s: slot %0d %s sent@%0d has no complete life", what, t.slot,
                                             t.describe(), t.sent_cycle));
      continue;
    end
    lives.push_back(life);
    if (t.retries != 0) begin
      longint k = node_key(env.agents[t.slot].nid, t.txnid);
      int ack = -1;
      retried++;
      if (out_at.exists(k))
        foreach (out_at[k][j])
          if (out_at[k][j] >= t.first_sent_cycle) begin
            ack = out_at[k][j];
            break;
          end
      check(ack >= 0 && ack < t.sent_cycle, $sformatf("%s: slot %0d %s has its RetryAck at the port", what, t.slot,
                                                      t.describe()));
      if (ack >= 0) lives.push_back(ack - t.first_sent_cycle);
    end
    foreach (lives[j]) begin
      n++;
      if (lives[j] > 3812) over_derived++;
      if (lives[j] > worst) begin
        worst = lives[j];
        worst_t = t;
      end
    end
    // the credited entry of a request met the window of its set
    if (base >= 0 && window_open.exists(base) && window_close.exists(base) &&
        t.sent_cycle < window_close[base] && t.sent_cycle + life > window_open[base]) begin
      met_in_window[base]++;
      met_total++;
      if (t.retries != 0) credited_met++;
      if (life > worst_met) worst_met = life;
    end
  end
  $display("%s: %0d entries, longest life %0d cycles%s, %0d past the derived 3,812, %0d not complete, %0d requests retried and sent again with a credit (make test)",
           what, n, worst, worst_t == null ? "" : $sformatf(" (%s from slot %0d, REQ at %0d)",
                                                            req_op_name(worst_t.op), worst_t.slot, worst_t.sent_cycle),
           over_derived, open, retried);
  $display("%s: %0d entries of an owned set or the set after it were open while the sweep was on it, %0d of them credited, longest life %0d",
           what, met_total, credited_met, worst_met);
  foreach (owned_sets[k])
    $display("%s: set %03h window %0d to %0d, %0d entries of it or the set after it open in the window", what,
             owned_sets[k], window_open.exists(owned_sets[k]) ? window_open[owned_sets[k]] : -1,
             window_close.exists(owned_sets[k]) ? window_close[owned_sets[k]] : -1, met_in_window[owned_sets[k]]);
  check(n > 0, $sformatf("%s: entries were measured", what));
  check(open == 0, $sformatf("%s: every request completed (%0d did not)", what, open));
  check(retried > 0, $sformatf("%s: requests were retried and came back credited (%0d)", what, retried));
  foreach (owned_sets[k])
    check(met_in_window[owned_sets[k]] > 0, $sformatf("%s: entries of set %03h or the set after it met its sweep", what,
                                            owned_sets[k]));
  check(worst <= 4096, $sformatf("%s: every entry retired within 4,096 cycles of its REQ flit (%0d)", what, worst));
  expect_lines_poisoned(what);
  expect_no_timeouts(first_rec, what);
  sweep_cleanup();
endtask

// 2. PCrdGrant WHILE THE SWEEP HANDS OFF LINES
// Node 1 owns twelve lines in each of sixteen sets, and the load keeps
// RetryAcks outstanding for every load node before and during the sweep.
// Wait for a grant bounds the wait from a RetryAck to its grant by k x G
// only while no sweep runs, so the waits are printed: before the release,
// during the sweep, and for RetryAcks still owed while the sweep was on an
// owned set. What is checked holds with a sweep too: every RetryAck is
// followed by a PCrdGrant to its source, and a slot is granted only what
// it is owed. Grants answer a slot's RetryAcks in order, so the j-th
// RetryAck to a slot is paired with its j-th grant.
task test_sweep_grant_wait();
  string what = "sweep_grant_wait";
  int first_rec;
  int unpaired = 0;
  int unowed = 0;
  int count[3] = '{0, 0, 0};
  int worst[3] = '{0, 0, 0};
  int worst_owed[3] = '{0, 0, 0};
  string phase[3] = '{"before the release", "during the sweep", "owed while the sweep was on an owned set"};
  bring_up();
  env.keep_port_log = 1;
  sweep_setup(16, 12, 8);
  quarantine_sweep_node();
  first_rec = log_recs.size();
  release_under_load(what, 8000);

  foreach (load_nodes[i]) begin
    nid_t node = cfg.slot_nid[load_nodes[i]];
    int acks[$];
    int grants[$];
    acks.delete();
    grants.delete();
    foreach (env.port_log[j]) begin
      port_rec_t r = env.port_log[j];
      if (r.to_home || r.ch != CH_RSP || r.tgt != node) continue;
      if (r.opcode == `MHN_RSP_RETRY_ACK) acks.push_back(r.cycle);
      if (r.opcode == `MHN_RSP_PCRD_GRANT) begin
        if (grants.size() >= acks.size()) unowed++;
        grants.push_back(r.cycle);
      end
    end
    if (acks.size() > grants.size()) unpaired += acks.size() - grants.size();
    foreach (acks[j]) begin
      int wait_cycles;
      int owed = j + 1;
      int p;
      if (j >= grants.size()) break;
      foreach (grants[g]) if (grants[g] < acks[j]) owed--;
      wait_cycles = grants[j] - acks[j];
      p = acks[j] < sweep_start ? 0 : 1;
      foreach (window_open[s])
        if (window_close.exists(s) && acks[j] < window_close[s] && grants[j] > window_open[s]) p = 2;
      count[p]++;
      if (wait_cycles > worst[p]) begin
        worst[p] = wait_cycles;
        worst_owed[p] = owed;
      end
    end
  end
  for (int p = 0; p < 3; p++)
    $display("%s: %0d PCrdGrants to RetryAcks %s, longest wait %0d cycles with %0d owed (k x G without a sweep %0d) (make test)",
             what, count[p], phase[p], worst[p], worst_owed[p], env.grant_bound(worst_owed[p]));
  check(count[0] > 0, $sformatf("%s: grants were measured before the release", what));
  check(count[2] > 0, $sformatf("%s: RetryAcks were owed while the sweep was on an owned set", what));
  check(unpaired == 0, $sformatf("%s: every RetryAck followed by a PCrdGrant to its node (%0d not)", what, unpaired));
  check(unowed == 0, $sformatf("%s: no PCrdGrant to a node that was owed nothing (%0d)", what, unowed));
  expect_lines_poisoned(what);
  expect_no_timeouts(first_rec, what);
  sweep_cleanup();
endtask

// DISPATCH
task run_test(string name);
  case (name)
    "sweep_set_life": test_sweep_set_life();
    "sweep_grant_wait": test_sweep_grant_wait();
    default: super.run_test(name);
  endcase
endtask
endclass
