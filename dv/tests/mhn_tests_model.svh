// SPECIFICATION CASES SETTLED AGAINST THE MODEL
class mhn_tests_model extends mhn_top_tests;
  function new(mhn_cfg c);
    super.new(c);
  endfunction

// KNOBS PER TEST
function void configure_test(string name);
  super.configure_test(name);
  if (name == "pipe_bi_grant") begin
    cfg.n_cache = 8;
    cfg.n_io = 4;
  end
  if (name == "pipe_chain_worst" || name == "pipe_queue_sets" || name == "pipe_all_pinned" || name == "sweep_follow" ||
      name == "pinned_set_life" || name == "bi_entry_retry") begin
    cfg.n_cache = 16;
    cfg.n_io = 0;
  end
endfunction

// HELPERS
function void set_lines_of(int set, int n, ref laddr_t lines[$]);
  env.add_lines(n, 0, set);
  for (int i = 0; i < n; i++) lines.push_back(env.coh_lines[env.coh_lines.size() - n + i]);
endfunction

// Filter bank of a set: PA[11:9] ^ PA[14:12] ^ PA[17:15] ^ PA[20:18]
function int bank_of_set(int set);
  return (set ^ (set >> 3) ^ (set >> 6) ^ (set >> 9)) & 7;
endfunction

function int life_of(mhn_txn t);
  return t.done_cycle - t.sent_cycle;
endfunction

// Requests of a chain accepted before t and not yet retired when t arrived
function int requests_ahead(mhn_txn t, ref mhn_txn ts[$]);
  int n = 0;
  foreach (ts[j])
    if (ts[j] != t && ts[j].done && ts[j].sent_cycle < t.sent_cycle && ts[j].done_cycle + 1 > t.sent_cycle) n++;
  return n;
endfunction

// Keeps lines first to first+n-1 busy with ReadUniques until stop_at, from
// the slots in slots[], each line from `per_line` of them at once
mhn_txn pin_cur[16][4];
int pin_done;

task keep_pinned(laddr_t lines[$], int first, int n, int slots[$], int per_line, int stop_at);
  pin_done = 0;
  foreach (pin_cur[i, j]) pin_cur[i][j] = null;
  fork
    while (mhn_log::cycle < stop_at) begin
      for (int i = 0; i < n; i++)
        for (int j = 0; j < per_line; j++) begin
          mhn_agent a = env.agents[slots[(i + j) % slots.size()]];
          laddr_t l = lines[first+i];
          if (pin_cur[i][j] != null && pin_cur[i][j].done) begin
            pin_done++;
            pin_cur[i][j] = null;
          end
          if (pin_cur[i][j] == null && a.state(l) == ST_I && a.line(l).busy == null)
            pin_cur[i][j] = a.issue(`MHN_OP_READ_UNIQUE, pa_of(l));
        end
      step(1);
    end
  join_none
endtask

task wait_pinned_done();
  foreach (pin_cur[i, j]) if (pin_cur[i][j] != null) wait_done(pin_cur[i][j], 8000);
endtask

// First snoop of a line to any node since a cycle, or -1
function int first_snoop_of(laddr_t l, int opcode, int since);
  int first = -1;
  for (int s = 0; s < 16; s++)
    foreach (env.agents[s].rx[i]) begin
      rx_rec_t r = env.agents[s].rx[i];
      if (r.ch == CH_SNP && r.line == l && r.cycle >= since && (opcode < 0 || r.opcode == opcode) &&
          (first < 0 || r.cycle < first))
        first = r.cycle;
    end
  return first;
endfunction

// CHAIN WITH THE MOST ENTRIES AHEAD
// Eight slow requesters take ReadUnique of one line: four fill the chain to
// the cap, the others are retried and come back with credits. Every answer
// and CompAck waits just under its timeout. Misses to other lines of the
// same full set meanwhile pick victims, and the line of the chain is one
// whenever its way is free between two heads.
task test_pipe_chain_worst();
  mhn_txn chain[$];
  mhn_txn fill[$];
  laddr_t lines[$];
  laddr_t x;
  int pin_slots[$] = '{8, 9, 10, 11, 12, 13};
  int since;
  int stop_at;
  int worst = 0;
  int worst_ahead = 0;
  int credited = 0;
  int n_bi = 0;
  bring_up();
  env.keep_port_log = 1;
  set_lines_of(12'h1D6, 24, lines);
  x = lines[0];

  // slow answers and acknowledgements, under their timeouts
  cfg.compack_delay = 55;
  for (int s = 0; s < 14; s++) env.agents[s].my_snoop_delay = 85;

  // the other eleven ways pinned by chains of slow ReadUniques
  stop_at = mhn_log::cycle + 3000;
  keep_pinned(lines, 1, 11, pin_slots, 3, stop_at);
  step(200);

  // the chain of the line: four to the cap, four more retried and credited
  since = mhn_log::cycle;
  for (int s = 0; s < 8; s++) begin
    chain.push_back(env.agents[s].issue(`MHN_OP_READ_UNIQUE, pa_of(x)));
    step(2);
  end

  // misses to the set wait for a way and take the line's way between heads
  for (int i = 12; i < 24; i++) begin
    fill.push_back(env.agents[14].issue(`MHN_OP_READ_SHARED, pa_of(lines[i])));
    step(20);
  end
  foreach (chain[i]) wait_done(chain[i], 8000);
  foreach (fill[i]) wait_done(fill[i], 8000);
  while (mhn_log::cycle < stop_at) step(10);
  step(1);
  wait_pinned_done();

  foreach (chain[i]) begin
    int ahead;
    if (!chain[i].done) continue;
    if (chain[i].retries != 0) credited++;
    ahead = requests_ahead(chain[i], chain);
    if (ahead > worst_ahead) worst_ahead = ahead;
    if (life_of(chain[i]) > worst) worst = life_of(chain[i]);
  end
  for (int s = 0; s < 16; s++) n_bi += snoops_seen(s, `MHN_SNP_CLEAN_INVALID, x, since);
  $display("pipe_chain_worst credited %0d, most requests ahead at join %0d, back-invalidations of the line %0d, pinning ReadUniques %0d, longest life %0d cycles (bound 3712)",
           credited, worst_ahead, n_bi, pin_done, worst);
  check(credited > 0, "credited requests joined the chain");
  check(n_bi > 0, "back-invalidations entered the chain of the line");
  check(worst_ahead <= 5, $sformatf("at most five requests ahead of an entry that joins (%0d)", worst_ahead));
  check(worst > 0 && worst <= 3712, $sformatf("every entry of the chain retired within 3,712 cycles (%0d)", worst));
  check(env.max_grants_out <= 2, $sformatf("at most two grants outstanding (%0d)", env.max_grants_out));
  cfg.compack_delay = 0;
  for (int s = 0; s < 14; s++) env.agents[s].my_snoop_delay = -1;
  drain();
  check_memory();
endtask

// BACK-INVALIDATIONS WHILE GRANTS HOLD ENTRIES
// Slow memory fills the tracker so that requests are retried and granted
// credits. Misses to a full set of owned lines then need entries for their
// back-invalidations. A back-invalidation may not take an entry a grant
// reserved, so every credited request is accepted (the model fails a
// RetryAck to one) and completes.
task test_pipe_bi_grant();
  mhn_txn ts[$];
  mhn_txn misses[$];
  laddr_t lines[$];
  int since;
  int retries = 0;
  int credited = 0;
  int n_bi = 0;
  bring_up();
  env.keep_port_log = 1;
  set_lines_of(12'h3B1, 20, lines);
  for (int i = 0; i < 12; i++) begin
    mhn_txn t;
    req(7, `MHN_OP_READ_UNIQUE, lines[i], t);
  end
  since = mhn_log::cycle;

  cfg.rd_lat = 1500;
  for (int k = 0; k < 180; k++) begin
    int s = (k % 10 < 6) ? k % 10 : 16 + k % 10 - 6;
    ts.push_back(env.agents[s].issue(s < 16 ? `MHN_OP_READ_SHARED : `MHN_OP_READ_ONCE, pa_of(fresh_line())));
    if (k % 4 == 3) step(1);
    if (k >= 100 && k % 10 == 0 && misses.size() < 8)
      misses.push_back(env.agents[6].issue(`MHN_OP_READ_SHARED, pa_of(lines[12+misses.size()])));
  end
  while (misses.size() < 8) begin
    misses.push_back(env.agents[6].issue(`MHN_OP_READ_SHARED, pa_of(lines[12+misses.size()])));
    step(3);
  end
  step(400);
  cfg.rd_lat = 40;
  foreach (ts[i]) wait_done(ts[i], 20000);
  foreach (misses[i]) wait_done(misses[i], 20000);

  foreach (env.agents[i]) retries += env.agents[i].n_retry;
  foreach (ts[i]) if (ts[i].retries != 0 && ts[i].done) credited++;
  foreach (misses[i]) if (misses[i].retries != 0 && misses[i].done) credited++;
  for (int i = 0; i < 12; i++) n_bi += snoops_seen(7, `MHN_SNP_CLEAN_INVALID, lines[i], since);
  $display("pipe_bi_grant RetryAcks %0d, credited requests completed %0d, back-invalidations %0d, grants at once %0d",
           retries, credited, n_bi, env.max_grants_out);
  check(retries > 0, "requests were retried");
  check(credited > 0, "credited requests completed");
  check(n_bi >= 8, $sformatf("every miss to the full set took a victim (%0d back-invalidations)", n_bi));
  check(env.max_grants_out <= 2, $sformatf("at most two grants outstanding (%0d)", env.max_grants_out));
  foreach (ts[i]) check(ts[i].done, "every request completed");
  foreach (misses[i]) check(misses[i].done, "every miss to the full set completed");
  drain();
  check_memory();
endtask

// WRITE QUEUE UNDER LOOKUPS OF MANY SETS IN ONE BANK
// Sixty-four misses to sixteen sets of one filter bank arrive back to back,
// so every lookup queues a row and L1 keeps reading the bank the queue
// must drain to. Each line is then taken unique by another node, which
// must snoop exactly the node the first lookup recorded.
task test_pipe_queue_sets();
  int sets[$];
  laddr_t lines[$];
  mhn_txn first[$];
  mhn_txn second[$];
  int since;
  int worst = 0;
  int wrong = 0;
  bring_up();
  env.keep_port_log = 1;
  for (int s = 0; s < 4096 && sets.size() < 16; s += 7) if (bank_of_set(s) == 0) sets.push_back(s);
  foreach (sets[i]) set_lines_of(sets[i], 4, lines);

  for (int k = 0; k < 64; k++) first.push_back(env.agents[k % 16].issue(`MHN_OP_READ_SHARED, pa_of(lines[k])));
  foreach (first[i]) wait_done(first[i], 8000);
  foreach (first[i]) if (first[i].done && life_of(first[i]) > worst) worst = life_of(first[i]);

  since = mhn_log::cycle;
  for (int k = 0; k < 64; k++) second.push_back(env.agents[(k + 1) % 16].issue(`MHN_OP_READ_UNIQUE, pa_of(lines[k])));
  foreach (second[i]) wait_done(second[i], 8000);
  for (int k = 0; k < 64; k++) begin
    int n = 0;
    for (int s = 0; s < 16; s++) if (s != k % 16) n += snoops_seen(s, -1, lines[k], since);
    if (snoops_seen(k % 16, -1, lines[k], since) != 1 || n != 0) wrong++;
  end
  $display("pipe_queue_sets %0d sets in bank 0, longest first read %0d cycles, lines with wrong snoops %0d", sets.size(),
           worst, wrong);
  check(sets.size() == 16, "sixteen sets of one bank");
  check(wrong == 0, $sformatf("each ReadUnique snooped exactly the recorded holder (%0d lines wrong)", wrong));
  check(worst <= 4096, $sformatf("the back-to-back misses completed within 4,096 cycles (%0d)", worst));
  drain();
  check_memory();
endtask

// A SET WITH EVERY WAY PINNED
// Twelve lines of one set are kept busy by chains of slow ReadUniques, so
// every way is pinned nearly all the time. A thirteenth line of the set is
// read in the middle of it. It may be retried at the pinned-way limit, and
// the life of its last entry is measured against 4,096 cycles.
task test_pipe_all_pinned();
  laddr_t lines[$];
  int pin_slots[$] = '{0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11};
  mhn_txn t13;
  int stop_at;
  int life;
  int wait_way;
  bring_up();
  env.keep_port_log = 1;
  set_lines_of(12'h2A7, 13, lines);
  cfg.compack_delay = 55;
  for (int s = 0; s < 12; s++) env.agents[s].my_snoop_delay = 85;

  stop_at = mhn_log::cycle + 5000;
  keep_pinned(lines, 0, 12, pin_slots, 4, stop_at);
  step(400);
  t13 = env.agents[12].issue(`MHN_OP_READ_SHARED, pa_of(lines[12]));
  wait_done(t13, 4600);
  while (mhn_log::cycle < stop_at) step(10);
  step(1);
  wait_pinned_done();

  // the thirteenth line's lookup takes a victim with a back-invalidation
  wait_way = -1;
  for (int i = 0; i < 12; i++) begin
    int c = first_snoop_of(lines[i], `MHN_SNP_CLEAN_INVALID, t13.sent_cycle);
    if (c >= 0 && (wait_way < 0 || c - t13.sent_cycle < wait_way)) wait_way = c - t13.sent_cycle;
  end
  life = t13.done ? life_of(t13) : -1;
  $display("pipe_all_pinned ReadShared of a thirteenth line life %0d cycles (bound 4096), first back-invalidation %0d cycles after its REQ, pinning ReadUniques completed %0d",
           life, wait_way, pin_done);
  check(pin_done > 48, "the twelve lines were kept busy");
  check(wait_way > 0, "the thirteenth line took a victim by back-invalidation");
  check(t13.done && life <= 4096, $sformatf("the thirteenth line completed within 4,096 cycles (%0d)", life));
  cfg.compack_delay = 0;
  for (int s = 0; s < 12; s++) env.agents[s].my_snoop_delay = -1;
  drain();
  check_memory();
endtask

// RELEASES THAT WAIT
// Three nodes own a line each and are quarantined. Releases are asked for
// slots 2, 3 and 1 in that order. Slot 2 is swept first; the others wait
// and are swept in round-robin slot order after it: 3, then 1. While slot
// 1 waits, a read of its line finds the quarantined owner and gets the
// line poisoned (OWNER_LOST). The lines of slots 2 and 3 read poisoned
// once their sweeps have run, whatever other sweeps passed them first.
task test_release_wait_owner();
  mhn_txn t;
  laddr_t l[4];
  rsp_t r;
  bit [31:0] w;
  int done_at[4] = '{-1, -1, -1, -1};
  int n = 0;
  bring_up();
  apb_write(`MHN_REG_QUAR_THRESHOLD, 1);
  for (int s = 1; s <= 3; s++) begin
    l[s] = fresh_line();
    req(s, `MHN_OP_READ_UNIQUE, l[s], t);
    check(t.rresp == `MHN_ST_UC, $sformatf("slot %0d holds its line UC", s));
  end
  for (int s = 1; s <= 3; s++) begin
    env.leave_checks(env.agents[s]);
    env.agents[s].faults_total++;
    r = '{default: 0};
    r.opcode = `MHN_RSP_COMP_ACK;
    r.txn = 12'hF30;
    env.agents[s].send_rsp_home(r);
  end
  step(100);
  for (int s = 1; s <= 3; s++) begin
    expect_quarantined(s, 1, "one fault at threshold 1");
    env.agents[s].reset();
  end
  apb_write(`MHN_REG_QUAR_RELEASE, 2);
  step(20);
  apb_write(`MHN_REG_QUAR_RELEASE, 3);
  step(20);
  apb_write(`MHN_REG_QUAR_RELEASE, 1);
  step(20);

  // the waiting node is still the owner
  req(0, `MHN_OP_READ_SHARED, l[1], t);
  env.golden.make_unknown(l[1], 1);
  check(t.done && t.rpoison == 8'hFF, $sformatf("a read of a line owned by a node waiting for its release is poisoned (%02h)",
                                                t.rpoison));

  do begin
    step(100);
    n += 100;
    apb_read(`MHN_REG_QUAR_STATUS, w);
    for (int s = 1; s <= 3; s++) if (!w[s] && done_at[s] < 0) done_at[s] = n;
  end while ((w[1] || w[2] || w[3]) && n < 60000);
  $display("release_wait_owner releases done after %0d (slot 2), %0d (slot 3), %0d (slot 1) cycles", done_at[2],
           done_at[3], done_at[1]);
  check(done_at[1] > 0 && done_at[2] > 0 && done_at[3] > 0, "every release completed");
  check(done_at[2] <= done_at[3] && done_at[3] <= done_at[1], "releases swept in the order 2, 3, 1");

  // each sweep poisons only its own node's lines, so every line owned at
  // the releases reads poisoned afterwards
  for (int s = 2; s <= 3; s++) begin
    env.golden.make_unknown(l[s], 1);
    req(0, `MHN_OP_READ_SHARED, l[s], t);
    check(t.done && t.rpoison == 8'hFF, $sformatf("the line slot %0d owned at its release reads poisoned (%02h)", s,
                                                  t.rpoison));
  end
  drain_log();
  drain();
endtask

// SWEEP UNDER A STREAM THAT FOLLOWS ITS BANK
// CleanShared requests, one in ten a ReadShared so that lookups also update
// rows, from fourteen models with six outstanding each, always to lines in
// the filter bank of the set the release sweep is on. The specification bounds a sweep by 78 cycles a set when every
// lookup reads that bank, and the quarantined node owns no line here.
// Class members, so that the forked stream and the test share them
bit sweep_stream_stop;
int sweep_stream_sent;
mhn_txn sweep_stream[$];
mhn_txn sweep_reads[16];  // a model's ReadShared in flight; it sends nothing else meanwhile

task test_sweep_follow();
  laddr_t pool[8][$];
  mhn_txn t;
  laddr_t held;
  bit [31:0] w;
  int c0;
  int n;
  int bound = 4096 * 78;
  bring_up();
  for (int b = 0; b < 8; b++) begin
    while (pool[b].size() < 64) begin
      int set = env.rng.range(0, 4095);
      if (bank_of_set(set) == b) set_lines_of(set, 1, pool[b]);
    end
  end

  // node 1 holds a line shared, then one bad CompAck quarantines it
  apb_write(`MHN_REG_QUAR_THRESHOLD, 1);
  held = fresh_line();
  req(1, `MHN_OP_READ_SHARED, held, t);
  check(t.done, "node 1 reads a line");
  env.leave_checks(env.agents[1]);
  env.agents[1].faults_total++;
  begin
    rsp_t r = '{default: 0};
    r.opcode = `MHN_RSP_COMP_ACK;
    r.txn = 12'hF21;
    env.agents[1].send_rsp_home(r);
  end
  step(100);
  expect_quarantined(1, 1, "one fault at threshold 1");
  env.agents[1].reset();

  apb_write(`MHN_REG_QUAR_RELEASE, 1);
  c0 = mhn_log::cycle;
  sweep_stream_stop = 0;
  sweep_stream_sent = 0;
  sweep_stream.delete();
  foreach (sweep_reads[s]) sweep_reads[s] = null;
  fork
    while (!sweep_stream_stop) begin
      for (int s = 2; s < 16; s++) begin
        laddr_t l = pool[perf_sweep_bank][env.rng.range(0, 63)];
        bit read = env.rng.range(0, 9) == 0;
        bit reading = sweep_reads[s] != null && !sweep_reads[s].done;
        if (env.agents[s].out.num() < 6 && env.agents[s].state(l) == ST_I && !reading) begin
          mhn_txn t = env.agents[s].issue(read ? `MHN_OP_READ_SHARED : `MHN_OP_CLEAN_SHARED, pa_of(l));
          if (read) sweep_reads[s] = t;
          sweep_stream.push_back(t);
          sweep_stream_sent++;
        end
      end
      step(1);
    end
  join_none
  do begin
    step(100);
    apb_read(`MHN_REG_QUAR_STATUS, w);
  end while (w[1] && mhn_log::cycle - c0 < bound + 2000);
  n = mhn_log::cycle - c0;
  sweep_stream_stop = 1;
  step(2);
  $display("sweep_follow release sweep %0d cycles (%0.1f a set, bound %0d), %0d requests, %0.3f a cycle (make test)",
           n, real'(n) / 4096, bound, sweep_stream_sent, real'(sweep_stream_sent) / n);
  check(!w[1], $sformatf("the sweep ended within the bound (%0d cycles)", n));
  check(n <= bound + 200, $sformatf("sweep length %0d within %0d cycles and the 200-cycle poll", n, bound));
  check(real'(sweep_stream_sent) / n > 0.5, "the stream offered a lookup in most cycles");
  foreach (sweep_stream[i]) wait_done(sweep_stream[i], 20000);
  foreach (sweep_stream[i]) check(sweep_stream[i].done, "every request of the stream completed");
  drain_log();
  drain();
endtask

// A SET PINNED BY SLOW TRANSACTIONS
// Twelve lines of one set are kept busy by chains of slow ReadUniques at the
// longest timeouts the registers allow, so every way is pinned nearly all
// the time. A chain of ReadUniques to a thirteenth line, misses to eleven
// more lines of the set and a CleanShared to an absent line of the set
// arrive in the middle of it. Requests that would pin an eleventh way come
// back credited. Every entry's life, from its REQ flit to its completion,
// is measured against 4,096 cycles.
mhn_txn pinned_cur[12][3];

task test_pinned_set_life();
  laddr_t lines[$];
  mhn_txn all[$];
  mhn_txn chain[$];
  mhn_txn cs;
  bit [31:0] w;
  int stop_at;
  int worst = 0;
  int worst_chain = 0;
  int credited = 0;
  int retries = 0;
  int open_count = 0;
  bring_up();
  apb_write(`MHN_REG_SNP_TIMEOUT, 4095);
  apb_write(`MHN_REG_COMPACK_TIMEOUT, 4095);
  apb_read(`MHN_REG_SNP_TIMEOUT, w);
  check(w == 96, $sformatf("SNP_TIMEOUT clamped to 96 (%0d)", w));
  apb_read(`MHN_REG_COMPACK_TIMEOUT, w);
  check(w == 64, $sformatf("COMPACK_TIMEOUT clamped to 64 (%0d)", w));
  set_lines_of(12'h35C, 25, lines);

  // slow answers and acknowledgements, under their timeouts
  cfg.compack_delay = 55;
  for (int s = 0; s < 16; s++) env.agents[s].my_snoop_delay = 85;

  // twelve lines pinned by chains of three slow ReadUniques each
  foreach (pinned_cur[i, j]) pinned_cur[i][j] = null;
  stop_at = mhn_log::cycle + 6000;
  fork
    while (mhn_log::cycle < stop_at) begin
      for (int i = 0; i < 12; i++)
        for (int j = 0; j < 3; j++) begin
          mhn_agent a = env.agents[4+(i+j)%12];
          if (pinned_cur[i][j] != null && pinned_cur[i][j].done) pinned_cur[i][j] = null;
          if (pinned_cur[i][j] == null && a.state(lines[i]) == ST_I && a.line(lines[i]).busy == null) begin
            pinned_cur[i][j] = a.issue(`MHN_OP_READ_UNIQUE, pa_of(lines[i]));
            all.push_back(pinned_cur[i][j]);
          end
        end
      step(1);
    end
  join_none
  step(400);

  // the thirteenth line's chain, misses to the set and a request that pins nothing
  for (int round = 0; round < 4; round++) begin
    for (int s = 0; s < 4; s++) begin
      if (env.agents[s].line(lines[12]).busy == null && env.agents[s].state(lines[12]) == ST_I)
        chain.push_back(env.agents[s].issue(`MHN_OP_READ_UNIQUE, pa_of(lines[12])));
      step(2);
    end
    for (int i = 13; i < 24; i++) begin
      mhn_agent a = env.agents[i%4];
      if (a.line(lines[i]).busy == null && a.state(lines[i]) == ST_I)
        all.push_back(a.issue(`MHN_OP_READ_SHARED, pa_of(lines[i])));
      step(3);
    end
    if (round == 1) cs = env.agents[0].issue(`MHN_OP_CLEAN_SHARED, pa_of(lines[24]));
    step(600);
  end
  while (mhn_log::cycle < stop_at) step(10);
  step(1);
  foreach (chain[i]) wait_done(chain[i], 20000);
  foreach (all[i]) wait_done(all[i], 20000);
  wait_done(cs, 20000);

  foreach (all[i]) begin
    if (!all[i].done) open_count++;
    else if (life_of(all[i]) > worst) worst = life_of(all[i]);
    if (all[i].retries != 0) credited++;
  end
  foreach (chain[i]) begin
    if (!chain[i].done) open_count++;
    else if (life_of(chain[i]) > worst_chain) worst_chain = life_of(chain[i]);
    if (chain[i].retries != 0) credited++;
  end
  foreach (env.agents[i]) retries += env.agents[i].n_retry;
  $display("pinned_set_life requests %0d, RetryAcks %0d, credited %0d, longest life %0d, longest life on the thirteenth line %0d, CleanShared to an absent line %0d cycles (bound 4096)",
           all.size() + chain.size() + 1, retries, credited, worst, worst_chain, cs.done ? life_of(cs) : -1);
  check(open_count == 0 && cs.done, $sformatf("every request completed (%0d open)", open_count));
  check(retries > 0 && credited > 0, "requests were retried and came back credited");
  check(worst <= 4096 && worst_chain <= 4096, $sformatf("every entry retired within 4,096 cycles of its REQ (%0d, %0d)",
                                                       worst, worst_chain));
  check(cs.done && life_of(cs) <= 4096, "the CleanShared retired within 4,096 cycles");
  check(env.max_grants_out <= 2, $sformatf("at most two grants outstanding (%0d)", env.max_grants_out));
  cfg.compack_delay = 0;
  for (int s = 0; s < 16; s++) env.agents[s].my_snoop_delay = -1;
  drain();
  check_memory();
endtask

// NO ENTRY FOR A VICTIM'S BACK-INVALIDATION
// Slow memory keeps 114 ReadOnces in the tracker, a means of holding entries
// that lies outside the memory bound M. Five WriteUniqueFulls to absent lines
// of a full set then hold their lines until their data comes, with a
// ReadShared chained behind each, which leaves four entries free. The
// writes post and stay until their slow B, so the five ReadShareds look up
// together and each takes a victim. Four back-invalidations take the free
// entries, and the fifth ReadShared must get RetryAck at its lookup rather
// than wait, then come back credited and complete. Every life, from its
// REQ flit, is held to 4,096 cycles.
//
// Lookups of one set run one at a time, four cycles apart, and a ReadShared
// served from the posted write gets its data within a few cycles of its
// lookup. The ReadShareds' CompAcks are therefore held until every one has
// its data or a RetryAck, because the first miss would otherwise retire
// before the fifth lookup and leave its entry to the fifth victim.
task test_bi_entry_retry();
  laddr_t lines[$];
  mhn_txn fill[$];
  mhn_txn heads[$];
  mhn_txn misses[$];
  int worst = 0;
  int retried = 0;
  int open_count = 0;
  bring_up();
  set_lines_of(12'h2A7, 17, lines);
  for (int i = 0; i < 12; i++) begin
    mhn_txn t;
    req(8, `MHN_OP_READ_SHARED, lines[i], t);
    check(t.done, "node 8 reads a line of the set");
  end
  env.agents[8].my_snoop_delay = 85;

  // entries held by slow reads
  cfg.rd_lat = 900;
  cfg.wr_lat = 900;
  for (int k = 0; k < 114; k++) begin
    fill.push_back(env.agents[10 + k % 6].issue(`MHN_OP_READ_ONCE, pa_of(fresh_line())));
    if (k % 2 == 1) step(1);
  end
  // every fill in the tracker before the heads come
  foreach (fill[i]) while (fill[i].sent_cycle < 0) step(1);
  step(20);

  // chain heads that wait for their data, and a miss behind each
  for (int i = 0; i < 5; i++) begin
    env.agents[i].hold_wdata = 1;
    heads.push_back(env.agents[i].issue(`MHN_OP_WRITE_UNIQUE_FULL, pa_of(lines[12+i])));
    step(2);
  end
  for (int i = 0; i < 5; i++) begin
    env.agents[5+i].hold_compack = 1;
    misses.push_back(env.agents[5+i].issue(`MHN_OP_READ_SHARED, pa_of(lines[12+i])));
    step(2);
  end
  step(30);
  for (int i = 0; i < 5; i++) env.agents[i].hold_wdata = 0;
  cfg.rd_lat = 40;

  // misses keep their entries until all five lookups are past
  begin
    int give_up = mhn_log::cycle + 4096;
    foreach (misses[i])
      while (misses[i].beats != 2'b11 && !misses[i].waiting_credit && misses[i].retries == 0 &&
             mhn_log::cycle < give_up)
        step(1);
  end
  for (int i = 0; i < 5; i++) env.agents[5+i].hold_compack = 0;

  foreach (heads[i]) wait_done(heads[i], 20000);
  foreach (misses[i]) wait_done(misses[i], 20000);
  foreach (fill[i]) wait_done(fill[i], 20000);
  cfg.wr_lat = 40;
  env.agents[8].my_snoop_delay = -1;

  // a RetryAck after the head's Comp can only come from the lookup
  foreach (misses[i]) if (misses[i].retries != 0 && misses[i].retry_cycle > heads[i].done_cycle) retried++;
  begin
    int first_fill_done = 0;
    foreach (fill[i]) if (first_fill_done == 0 || fill[i].done_cycle < first_fill_done) first_fill_done = fill[i].done_cycle;
    $display("bi_entry_retry last fill REQ at %0d, first fill done at %0d", fill[fill.size()-1].sent_cycle,
             first_fill_done);
  end
  foreach (heads[i])
    $display("bi_entry_retry head %0d REQ at %0d done at %0d, miss REQ at %0d done at %0d, retries %0d (RetryAck at %0d)",
             i, heads[i].sent_cycle, heads[i].done_cycle, misses[i].first_sent_cycle, misses[i].done_cycle,
             misses[i].retries, misses[i].retries != 0 ? misses[i].retry_cycle : -1);
  begin
    mhn_txn all[$] = {fill, heads, misses};
    foreach (all[i]) begin
      if (!all[i].done) open_count++;
      else if (life_of(all[i]) > worst) worst = life_of(all[i]);
    end
  end
  $display("bi_entry_retry %0d fill reads, misses retried at their lookup %0d, longest life %0d cycles (bound 4096)",
           fill.size(), retried, worst);
  check(open_count == 0, $sformatf("every request completed (%0d open)", open_count));
  check(retried >= 1, "a ReadShared whose victim found no free entry was retried and came back credited");
  check(worst <= 4096, $sformatf("every entry retired within 4,096 cycles of its REQ (%0d)", worst));
  drain();
  check_memory();
endtask

// ATOMICS BEYOND THE OPERAND SLOTS
// Twenty-four atomics to distinct lines arrive together. Atomics with
// AllowRetry 1 beyond six claimed operand slots are retried at their lookup
// and come back credited, so no atomic waits for a slot: each that is not
// retried gets its DBIDResp within 64 cycles of its REQ flit (O with the
// lookup pipeline and the slot pick), and every life is held to 4,096
// cycles.
task test_atomic_slot_retry();
  int sources[6] = '{0, 1, 2, 3, 16, 17};
  mhn_txn ts[$];
  laddr_t ls[$];
  int worst = 0;
  int worst_dbid = 0;
  int retried = 0;
  int late = 0;
  int open_count = 0;
  bring_up();
  for (int i = 0; i < 24; i++) begin
    bit [6:0] op = (i % 3 == 0) ? `MHN_OP_ATOMIC_STORE + `MHN_AOP_ADD :
        ((i % 3 == 1) ? `MHN_OP_ATOMIC_LOAD + `MHN_AOP_UMAX : `MHN_OP_ATOMIC_SWAP);
    mhn_req_opts o = opts();
    laddr_t l = fresh_line();
    o.atomic_bytes = 8;
    o.operand = {env.rng.next(), env.rng.next()};
    ls.push_back(l);
    ts.push_back(env.agents[sources[i%6]].issue(op, pa_of(l) + 48'(8 * (i % 8)), o));
  end
  foreach (ts[i]) wait_done(ts[i], 20000);
  foreach (ts[i]) begin
    mhn_txn t = ts[i];
    if (!t.done) begin
      open_count++;
      continue;
    end
    if (life_of(t) > worst) worst = life_of(t);
    if (t.retries != 0) retried++;
    if (t.got_dbid) begin
      int dbid_wait = t.dbid_cycle - t.sent_cycle;
      if (dbid_wait > worst_dbid) worst_dbid = dbid_wait;
      if (dbid_wait > 64) late++;
    end
  end
  $display("atomic_slot_retry 24 atomics, retried %0d, longest REQ to DBIDResp %0d cycles, longest life %0d cycles (bound 4096)",
           retried, worst_dbid, worst);
  check(open_count == 0, $sformatf("every atomic completed (%0d open)", open_count));
  check(retried > 0, "atomics beyond six claimed slots were retried and came back credited");
  check(late == 0, $sformatf("every DBIDResp came within 64 cycles of its REQ flit (%0d late, longest %0d)", late,
                             worst_dbid));
  check(worst <= 4096, $sformatf("every entry retired within 4,096 cycles of its REQ (%0d)", worst));
  drain();
  check_memory();
endtask

// WRITE DATA THAT COMES LATE BUT IN TIME
// Node 16 sends the data of each of 40 WriteNoSnpFulls to distinct lines 56
// cycles after its DBIDResp, inside WDATA_TIMEOUT, and node 2 sends a
// WriteUniqueFull behind them. Held DBIDResps leave oldest first, and a
// write with AllowRetry 1 is retried at its lookup while four are held, so
// every DBIDResp comes within 180 cycles of its REQ flit (the hold bound
// 2 x (W + 2) = 132, with O and the pipeline ahead of L4). Every life is
// held to 4,096 cycles.
task test_pace_hold_order();
  mhn_txn ts[$];
  int worst = 0;
  int worst_dbid = 0;
  int late = 0;
  int retried = 0;
  int open_count = 0;
  bring_up();
  env.agents[16].wdata_delay = 56;
  for (int i = 0; i < 40; i++) begin
    ts.push_back(env.agents[16].issue(`MHN_OP_WRITE_NO_SNP_FULL, pa_of(fresh_line())));
    step(1);
  end
  step(20);
  ts.push_back(env.agents[2].issue(`MHN_OP_WRITE_UNIQUE_FULL, pa_of(fresh_line())));
  foreach (ts[i]) wait_done(ts[i], 20000);
  env.agents[16].wdata_delay = 0;
  foreach (ts[i]) begin
    mhn_txn t = ts[i];
    if (!t.done) begin
      open_count++;
      continue;
    end
    if (life_of(t) > worst) worst = life_of(t);
    if (t.retries != 0) retried++;
    if (t.got_dbid) begin
      int dbid_wait = t.dbid_cycle - t.sent_cycle;
      if (dbid_wait > worst_dbid) worst_dbid = dbid_wait;
      if (dbid_wait > 180) late++;
    end
  end
  $display("pace_hold_order 41 writes, retried %0d, longest REQ to DBIDResp %0d cycles (WriteUniqueFull %0d), longest life %0d cycles (bound 4096)",
           retried, worst_dbid, ts[40].got_dbid ? ts[40].dbid_cycle - ts[40].sent_cycle : -1, worst);
  check(open_count == 0, $sformatf("every write completed (%0d open)", open_count));
  check(retried > 0, "writes beyond four held DBIDResps were retried and came back credited");
  check(late == 0, $sformatf("every DBIDResp came within 180 cycles of its REQ flit (%0d late, longest %0d)", late,
                             worst_dbid));
  check(worst <= 4096, $sformatf("every entry retired within 4,096 cycles of its REQ (%0d)", worst));
  drain();
  check_memory();
endtask

// DISPATCH
task run_test(string name);
  case (name)
    "pipe_chain_worst": test_pipe_chain_worst();
    "pipe_bi_grant": test_pipe_bi_grant();
    "pipe_queue_sets": test_pipe_queue_sets();
    "pipe_all_pinned": test_pipe_all_pinned();
    "pinned_set_life": test_pinned_set_life();
    "bi_entry_retry": test_bi_entry_retry();
    "atomic_slot_retry": test_atomic_slot_retry();
    "pace_hold_order": test_pace_hold_order();
    "release_wait_owner": test_release_wait_owner();
    "sweep_follow": test_sweep_follow();
    default: super.run_test(name);
  endcase
endtask
endclass
