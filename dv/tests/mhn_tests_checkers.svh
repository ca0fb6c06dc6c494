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
    cfg.set_all_delays(1, 2);
  end
endfunction

// RESETS IN WRITE-HEAVY TRAFFIC
// Stores, partial writes, copy-backs and atomics on eight lines, and rst_n
// low for one cycle while they run, again and again. A reset is placed just
// after a merge read, since merges come in runs, until one reset cycle has a
// merge read issued. The first APB access follows each reset at once, and
// traffic resumes once the node table is written again.
task test_checker_reset_write_heavy();
  int rounds = 0;
  int seen;
  int n;
  bit [31:0] w;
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
    env.traffic_on = 0;
    do_reset(1);
    step(1);
    apb_read(`MHN_REG_ID, w);
    check(w == `MHN_ID_VALUE, "ID readable right after reset");
    program_nodes();
    wait_credits();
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
// A WriteBackFull whose CopyBackWrData says I, as in wb_cross_snoop, sent
// with its byte enables set, so the held beat's release needs its bank. Eight
// atomics on lines of both parities and both beats are issued off cycles
// after the snoop is let go, so their ALU writes and merges fall on every
// bank, and a stream of ReadNoSnps takes every tracker entry as it frees.
// Rounds step off until a held beat's release has waited for its bank and
// then been dropped with its line.
laddr_t atomic_lines[8];
laddr_t stream_lines[8];

task writeback_drop_round(int off);
  mhn_txn tb;
  mhn_txn tw;
  mhn_txn ta[$];
  laddr_t l;
  line_t v;
  nid_t a_nid = cfg.slot_nid[0];
  int n = 0;
  bit stop = 0;
  l = fresh_line();
  own_dirty(0, l, v);
  env.agents[0].keep_be_on_i = 1;
  env.icn.hold_node[a_nid] = 1;
  env.icn.hold_node_ch[a_nid] = 1 << CH_SNP;
  tb = env.agents[1].issue(`MHN_OP_READ_UNIQUE, pa_of(l));
  while (snoops_pending(a_nid) == 0 && n < 500) begin
    step(1);
    n++;
  end
  tw = env.agents[0].issue(`MHN_OP_WRITE_BACK_FULL, pa_of(l));
  step(20);
  fork
    begin
      step(off);
      for (int i = 0; i < 8; i++) begin
        mhn_req_opts o = opts();
        o.atomic_bytes = 8;
        o.operand = 128'h5A + i;
        ta.push_back(env.agents[16 + i % 4].issue(`MHN_OP_ATOMIC_STORE + `MHN_AOP_EOR,
                                                  pa_of(atomic_lines[i]) + 48'(i[1] ? 32 : 0), o));
      end
    end
    begin
      while (!stop) begin
        for (int i = 4; i < cfg.n_io; i++)
          if (env.agents[16 + i].out.num() < 8)
            void'(env.agents[16 + i].issue(`MHN_OP_READ_NO_SNP,
                                           pa_of(stream_lines[env.rng.range(0, 7)])));
        step(1);
      end
    end
    begin
      env.icn.hold_node[a_nid] = 0;
      wait_done(tb);
      wait_done(tw);
      step(40);
      stop = 1;
    end
  join
  foreach (ta[i]) wait_done(ta[i]);
  check(tw.wresp == `MHN_ST_I, "CopyBackWrData after the snoop says I");
endtask

task test_checker_writeback_drop();
  int rounds = 0;
  bring_up();
  for (int i = 0; i < 8; i++) atomic_lines[i] = fresh_line();
  for (int i = 0; i < 8; i++) stream_lines[i] = fresh_nosnp_line();
  while (rounds < 240 && chk_release_drops == 0) begin
    writeback_drop_round(rounds % 80);
    rounds++;
  end
  $display("checker_writeback_drop rounds=%0d waiting_releases_dropped=%0d release_wait_cycles=%0d releases_cleared=%0d merge_reads=%0d",
           rounds, chk_release_drops, chk_release_waits, chk_release_clears, chk_merge_reads);
  check(chk_release_drops > 0, "a waiting release was dropped with its line");
  drain();
  check_memory();
endtask

// DISPATCH
task run_test(string name);
  case (name)
    "checker_reset_write_heavy": test_checker_reset_write_heavy();
    "checker_writeback_drop": test_checker_writeback_drop();
    default: super.run_test(name);
  endcase
endtask

endclass
