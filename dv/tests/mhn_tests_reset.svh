// TESTS OF ONE-CYCLE RESETS DURING A RELEASE SWEEP AND IN MIXED TRAFFIC
class mhn_tests_reset extends mhn_tests_compack;
  function new(mhn_cfg c);
    super.new(c);
  endfunction

// KNOBS PER TEST
function void configure_test(string name);
  super.configure_test(name);
  if (name == "reset_release_sweep") begin
    cfg.issue_pct = 30;
    cfg.max_out = 4;
    cfg.set_all_delays(1, 3);
  end
  if (name == "reset_cycle_outputs") begin
    cfg.issue_pct = 40;
    cfg.max_out = 6;
    cfg.set_all_delays(1, 4);
  end
  if (name == "reset_one_cycle_sweep" || name == "rand_faults_quar_owner") begin
    rand_knobs();
    fault_knobs();
  end
endfunction

// RESET DURING A RELEASE SWEEP
// Slot 2 owns eight lines of one of the first sets, every other one dirty,
// and is quarantined by one fault at QUAR_THRESHOLD 1. Software resets the
// node and writes QUAR_RELEASE, and rst_n is low for one rising edge the
// given number of cycles after the access phase of that write. With a
// negative count the reset is placed on the hand-off of the set's lines to
// the tracker, with more lines still in the buffer. The reset abandons the
// release, so after it the state is the reset state, the slot serves its
// old lines, and no release completes.
int release_slot = 2;

task release_reset_round(int at, string what);
  laddr_t lines[$];
  mhn_txn t;
  int written;
  int n = 0;
  int release_seen = chk_reset_met[0];
  int take_seen = chk_reset_met[1];
  bit [31:0] w;

  set_lines_of(env.rng.range(1, 6), 8, lines);
  take_lines(release_slot, lines);
  sweep_node = release_slot;
  owned_lines = lines;
  quarantine_sweep_node();
  apb_write(`MHN_REG_QUAR_RELEASE, release_slot);
  written = mhn_log::cycle - 1;
  if (at < 0) begin
    while (chk_handoff_lines < 4 && n < 4000) begin
      step(1);
      n++;
    end
    check(chk_handoff_lines >= 4, $sformatf("%s: the sweep loads the owned lines into its hand-off buffer", what));
  end else begin
    if (at >= 20) begin
      apb_read(`MHN_REG_STATUS, w);
      check(w[1], $sformatf("%s: STATUS.RELEASE_BUSY set after the release write", what));
    end
    // a reset asked for in cycle c holds rst_n low in cycle c + 1
    wait_cycle(written + at - 1);
  end
  reset_and_check(1, what);
  env.traffic_on = 1;
  check(chk_reset_met[0] == release_seen + 1, $sformatf("%s: the reset fell in the release", what));
  if (at < 0)
    check(chk_reset_met[1] == take_seen + 1,
          $sformatf("%s: the reset fell on a hand-off take with more lines in the buffer", what));
  else
    check(chk_last_reset_cycle == written + at,
          $sformatf("%s: rst_n low %0d cycles after the release write", what, chk_last_reset_cycle - written));
  mhn_log::info($sformatf("%s: rst_n low %0d cycles after the release write", what, chk_last_reset_cycle - written));

  // the released node and the others serve again; traffic may have given
  // the node a line already
  foreach (lines[i]) begin
    if (env.agents[release_slot].state(lines[i]) != ST_I || open_on(env.agents[release_slot], lines[i])) continue;
    req(release_slot, `MHN_OP_READ_UNIQUE, lines[i], t);
    check(t.done && !t.rejected, $sformatf("%s: slot %0d reads line %011h again", what, release_slot, lines[i]));
  end
  step(1500);
  drain();
  check_memory();
  expect_reg(`MHN_REG_IRQ_STATUS, 0, {what, ": no fault and no release after the reset"});
  expect_reg(`MHN_REG_LOG_STATUS, 0, {what, ": no record after the reset"});
  expect_reg(`MHN_REG_QUAR_STATUS, 0, {what, ": no slot quarantined after the reset"});
endtask

task test_reset_release_sweep();
  int points[6] = '{5, 60, 3000, 8100, 2, 20};
  bring_up();
  env.add_lines(16, 0);
  env.add_lines(2, 1);
  foreach (points[i]) release_reset_round(points[i], $sformatf("reset %0d cycles into the release", points[i]));
  release_reset_round(-1, "reset on a hand-off take");
  $display("reset_release_sweep resets=%0d in_release=%0d on_handoff_take=%0d", chk_resets,
           chk_reset_met[0], chk_reset_met[1]);
endtask

// ONE-CYCLE RESETS IN MIXED TRAFFIC
// The traffic and faults of rand_faults, and rst_n low for one rising edge
// again and again at random points. Caching slot 3 holds no line after a
// reset, so before traffic resumes one fault at QUAR_THRESHOLD 1
// quarantines it, and its release runs a sweep that finds no owned line.
// QUAR_THRESHOLD is then 0, as in rand_faults. The log is read while
// traffic runs and left alone across each reset, so no APB transfer is cut
// by one. Resets go on until the units have met one while busy.
int reset_required[7] = '{0, 2, 3, 4, 5, 6, 7};  // kinds of reset_kind a run must meet

function bit resets_met_all();
  foreach (reset_required[i]) if (chk_reset_met[reset_required[i]] == 0) return 0;
  return 1;
endfunction

task quarantine_slot_3();
  sweep_node = 3;
  owned_lines.delete();
  quarantine_sweep_node();
  apb_write(`MHN_REG_QUAR_THRESHOLD, 0);
endtask

task quarantine_and_release();
  quarantine_slot_3();
  apb_write(`MHN_REG_QUAR_RELEASE, sweep_node);
endtask

task start_sweep_traffic(bit with_release);
  bring_up();
  env.add_lines(30, 0);
  env.add_lines(4, 1);
  quarantine_and_release();
  env.agents[sweep_node].awaiting_release = with_release;
  env.agents[sweep_node].release_asked = with_release;
  env.traffic_on = 1;
  start_log_popper(with_release);
endtask

task test_reset_one_cycle_sweep();
  int rounds = 0;
  start_sweep_traffic(0);
  while (rounds < 12 || (!resets_met_all() && rounds < 40)) begin
    step(env.rng.range(150, 1200));
    stop_log_popper();
    reset_and_check(1, $sformatf("one-cycle reset %0d", rounds));
    quarantine_and_release();
    env.traffic_on = 1;
    start_log_popper(0);
    rounds++;
  end
  $display("reset_one_cycle_sweep resets=%0d", chk_resets);
  foreach (reset_kind[k]) $display("  resets that met %s: %0d", reset_kind[k], chk_reset_met[k]);
  foreach (reset_required[i])
    check(chk_reset_met[reset_required[i]] > 0,
          $sformatf("a one-cycle reset met %s", reset_kind[reset_required[i]]));
  step(2000);
  stop_log_popper();
  drain(40000);
  drain_log();
  check_memory();
  check_lives();
endtask

// QUARANTINED OWNERS IN RANDOM FAULTY TRAFFIC
// reset_one_cycle_sweep without its resets. Each round waits for slot 3's
// release to end, lets it take lines, and quarantines it in mid-traffic by
// one fault at QUAR_THRESHOLD 1. The log service of flt_mixed_1pct then
// resets the node and releases it, so the sweep and the lookups find lines
// it still owns. Faults of the other slots are held off while the
// threshold is 1, so that none of them is quarantined by a count. Slot 3
// injects no malformed message of its own, because a model that has
// injected one leaves the checks and stops issuing, and would own nothing.
// Slot 17 stays faulty.
int owner_rounds;  // rounds whose quarantine found slot 3 owning a line

function int lines_owned(int slot);
  int n = 0;
  foreach (env.agents[slot].lines[l]) if (st_owner(env.agents[slot].lines[l].st)) n++;
  return n;
endfunction

task wait_release(string what);
  int n = 0;
  while ((env.agents[sweep_node].awaiting_release || env.agents[sweep_node].release_asked) && n < 20000) begin
    step(100);
    n += 100;
  end
  check(!env.agents[sweep_node].awaiting_release, $sformatf("%s: slot 3 released", what));
endtask

task test_rand_faults_quar_owner();
  int pm = cfg.fault_pm;
  int n;
  log_rec_t found[$];

  cfg.faulty[3] = 0;
  start_sweep_traffic(1);
  owner_rounds = 0;
  for (int round = 0; round < 4; round++) begin
    wait_release($sformatf("round %0d", round));
    step(env.rng.range(1000, 3000));
    stop_log_popper();
    n = lines_owned(sweep_node);
    if (n > 0) owner_rounds++;
    mhn_log::info($sformatf("round %0d: slot 3 quarantined owning %0d lines", round, n));
    cfg.fault_pm = 0;
    quarantine_slot_3();
    cfg.fault_pm = pm;
    env.agents[sweep_node].awaiting_release = 1;
    start_log_popper(1);
  end
  wait_release("after the rounds");
  step(2000);
  finish_fault_traffic("quarantined owners");
  $display("rand_faults_quar_owner rounds with owned lines %0d of 4, OWNER_LOST records %0d, releases %0d",
           owner_rounds, records_of(`MHN_FC_OWNER_LOST, cfg.slot_nid[sweep_node], found), releases_done);
  check(owner_rounds > 0, "slot 3 owned a line when it was quarantined");
  check(found.size() > 0, "an OWNER_LOST record against slot 3");
endtask

// OUTPUTS IN THE CYCLE OF A ONE-CYCLE RESET
// The ports must be quiet in every cycle with rst_n low, which for a reset
// of one rising edge is that edge's cycle alone. The testbench checks the
// outputs from the second cycle of a reset otherwise, so here every reset
// of random traffic is checked from its first.
task test_reset_cycle_outputs();
  bring_up();
  env.add_lines(16, 0);
  env.add_lines(2, 1);
  env.quiet_from_first_reset_cycle = 1;
  env.traffic_on = 1;
  for (int i = 0; i < 6; i++) begin
    step(env.rng.range(200, 600));
    check(env.outstanding() > 0, "traffic in flight at the reset");
    reset_and_check(1, $sformatf("one-cycle reset %0d", i));
    env.traffic_on = 1;
  end
  step(1000);
  drain();
  check_memory();
endtask

// DISPATCH
task run_test(string name);
  case (name)
    "reset_release_sweep": test_reset_release_sweep();
    "reset_one_cycle_sweep": test_reset_one_cycle_sweep();
    "reset_cycle_outputs": test_reset_cycle_outputs();
    "rand_faults_quar_owner": test_rand_faults_quar_owner();
    default: super.run_test(name);
  endcase
endtask

endclass
