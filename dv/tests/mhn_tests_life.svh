// TESTS OF THE TRACKER LIFE BOUND UNDER SLOW PARTNERS
class mhn_tests_life extends mhn_tests_spec;
  function new(mhn_cfg c);
    super.new(c);
  endfunction

// KNOBS PER TEST
// These tests measure every entry's life at the ports, from the REQ flit
// that took the entry. The agents' own limit counts from the first issue,
// credit wait included, so it is set out of the way here.
function void configure_test(string name);
  super.configure_test(name);
  if (name.len() > 5 && name.substr(0, 4) == "life_") cfg.max_life = 1 << 30;
  if (name == "life_wdata_pacing") begin
    cfg.n_cache = 4;
    cfg.n_io = 4;
  end
  if (name == "life_owner_chain") begin
    cfg.n_cache = 10;
    cfg.n_io = 6;
  end
  if (name == "life_pinned_chain") begin
    cfg.n_cache = 16;
    cfg.n_io = 8;
  end
  if (name == "life_credit_hog") begin
    cfg.n_cache = 8;
    cfg.n_io = 2;
  end
  if (name == "read_stream_order") begin
    cfg.n_cache = 2;
    cfg.n_io = 8;
  end
endfunction

// PORT INDEX
// Port cycles of the slice's RSP and DAT flits to a node, by target and
// TxnID, and of a node's CompAck and write data, by source and TxnID.
// PCrdGrant and snoop answers are left out, because their TxnID names no
// request of the node.
int out_at[longint][$];
int in_at[longint][$];
int answer_at[longint][$];
int fwd_snoops[longint][$];  // port log index of forwarding snoops, by FwdNID and FwdTxnID

function longint node_key(nid_t node, txn_t txn);
  return (longint'(node) << 12) | longint'(txn);
endfunction

function void index_ports();
  out_at.delete();
  in_at.delete();
  answer_at.delete();
  fwd_snoops.delete();
  foreach (env.port_log[i]) begin
    port_rec_t r = env.port_log[i];
    longint k;
    if (r.ch == CH_SNP && !r.to_home) begin
      snp_t q = unpack_snp(snp_flit_t'(r.bits));
      if (snp_is_fwd(q.opcode)) fwd_snoops[node_key(q.fwdnid, q.fwdtxn)].push_back(i);
    end
    if (r.ch == CH_REQ || r.ch == CH_SNP) continue;
    if (!r.to_home) begin
      k = node_key(r.tgt, r.txn);
      if (!(r.ch == CH_RSP && r.opcode == `MHN_RSP_PCRD_GRANT)) out_at[k].push_back(r.cycle);
      continue;
    end
    k = node_key(r.src, r.txn);
    if (r.ch == CH_RSP && r.opcode == `MHN_RSP_COMP_ACK) in_at[k].push_back(r.cycle);
    else if (r.ch == CH_RSP) answer_at[k].push_back(r.cycle);
    else if (r.opcode == `MHN_DAT_SNP_RESP_DATA || r.opcode == `MHN_DAT_SNP_RESP_DATA_PTL ||
             r.opcode == `MHN_DAT_SNP_RESP_DATA_FWDED)
      answer_at[k].push_back(r.cycle);
    else in_at[k].push_back(r.cycle);
  end
endfunction

// ENTRY LIFE
// From the REQ flit that took the entry to the later of the last flit of the
// transaction at the ports and the B response of the write it posted, or -1
// while it is not complete. A write goes to a line of its own, so its B is
// the first of the line after its REQ. An atomic's B is taken as the first B
// of its line whose data reached memory after its last flit, which on a line
// with several atomics can be a B of the write before it.
function int entry_life(mhn_txn t);
  nid_t node = env.agents[t.slot].nid;
  longint k = node_key(node, t.txnid);
  int fin = -1;
  if (!t.done || t.sent_cycle < 0) return -1;
  if (out_at.exists(k))
    foreach (out_at[k][i]) if (out_at[k][i] >= t.sent_cycle && out_at[k][i] > fin) fin = out_at[k][i];
  if (t.got_dbid || t.compack_sent) begin
    k = node_key(node, t.got_dbid ? t.dbid : t.rdbid);
    if (in_at.exists(k))
      foreach (in_at[k][i])
        if (in_at[k][i] >= t.sent_cycle && in_at[k][i] <= t.done_cycle + 16 && in_at[k][i] > fin) fin = in_at[k][i];
  end
  // a forwarding snoop's answer, which may come after R's last flit
  k = node_key(node, t.txnid);
  if (op_is_read(t.op) && fwd_snoops.exists(k))
    foreach (fwd_snoops[k][i]) begin
      port_rec_t r = env.port_log[fwd_snoops[k][i]];
      longint ka = node_key(r.tgt, r.txn);
      if (r.cycle < t.sent_cycle || !answer_at.exists(ka)) continue;
      foreach (answer_at[ka][j])
        if (answer_at[ka][j] >= r.cycle) begin
          if (answer_at[ka][j] > fin) fin = answer_at[ka][j];
          break;
        end
    end
  if (fin < 0) return -1;
  if (op_is_write_unique(t.op) || op_is_write_nosnp(t.op) || op_is_atomic(t.op)) begin
    int after = op_is_atomic(t.op) ? fin : t.sent_cycle;
    int b = -2;
    foreach (env.mem.wr_log[i])
      if (env.mem.wr_log[i].addr[47:6] == t.line && env.mem.wr_log[i].cycle >= after) begin
        b = env.mem.wr_log[i].b_cycle;
        break;
      end
    // a write with no B yet is not complete; an atomic that wrote nothing has none
    if (b == -1 || b == -2 && !op_is_atomic(t.op)) return -1;
    if (b > fin) fin = b;
  end
  return fin - t.sent_cycle;
endfunction

int life_worst;
mhn_txn life_worst_t;

// Lives of a set of requests against the derived bound (3,712) and the
// requirement (4,096). Rejected requests took no entry.
function void measure_lives(string what, mhn_txn ts[$]);
  int open = 0;
  int n = 0;
  int over_bound = 0;
  int over_req = 0;
  longint sum = 0;
  life_worst = 0;
  life_worst_t = null;
  foreach (ts[i]) begin
    int life;
    if (ts[i].rejected) continue;
    life = entry_life(ts[i]);
    if (life < 0) begin
      open++;
      if (open <= 4) mhn_log::info($sformatf("%s: slot %0d %s sent@%0d has no complete life", what, ts[i].slot,
                                             ts[i].describe(), ts[i].sent_cycle));
      continue;
    end
    n++;
    sum += life;
    if (life > 3712) over_bound++;
    if (life > 4096) over_req++;
    if (life > life_worst) begin
      life_worst = life;
      life_worst_t = ts[i];
    end
  end
  $display("%s: %0d entries, mean life %0d, longest %0d cycles%s, %0d past 3,712, %0d past 4,096, %0d not complete (make test)",
           what, n, n == 0 ? 0 : int'(sum / n), life_worst,
           life_worst_t == null ? "" : $sformatf(" (%s from slot %0d, REQ at %0d)", req_op_name(life_worst_t.op),
                                                  life_worst_t.slot, life_worst_t.sent_cycle),
           over_bound, over_req, open);
  check(n > 0, $sformatf("%s: entries were measured", what));
  check(open == 0, $sformatf("%s: every request completed (%0d did not)", what, open));
  check(life_worst <= 3712, $sformatf("%s: every entry retired within the derived 3,712 cycles (%0d)", what, life_worst));
  check(life_worst <= 4096, $sformatf("%s: every entry retired within 4,096 cycles (%0d)", what, life_worst));
endfunction

// Smallest margin of the snoop answers from a cycle on: SNP_TIMEOUT less the
// cycles from the snoop to its answer. A snoop with no answer counts -1.
function int snoop_margin(int since, int S, output int n);
  int worst = 1 << 20;
  n = 0;
  foreach (env.port_log[i]) begin
    port_rec_t r = env.port_log[i];
    longint k;
    int ans = -1;
    if (r.cycle < since || r.to_home || r.ch != CH_SNP) continue;
    k = node_key(r.tgt, r.txn);
    if (answer_at.exists(k))
      foreach (answer_at[k][j])
        if (answer_at[k][j] >= r.cycle) begin
          ans = answer_at[k][j];
          break;
        end
    n++;
    if (ans < 0) worst = -1;
    else if (S - (ans - r.cycle) < worst) worst = S - (ans - r.cycle);
  end
  return worst;
endfunction

// Smallest margin of the CompAcks of reads served by the slice: A less the
// cycles from the last CompData beat to the CompAck
function int compack_margin(mhn_txn ts[$], int A);
  int worst = 1 << 20;
  foreach (ts[i]) begin
    mhn_txn t = ts[i];
    nid_t node = env.agents[t.slot].nid;
    longint ko = node_key(node, t.txnid);
    longint ki;
    int last = -1;
    int ack = -1;
    if (!t.done || !op_is_read(t.op) || !t.req.expcompack || t.rsrc != cfg.home_nid) continue;
    if (out_at.exists(ko)) foreach (out_at[ko][j]) if (out_at[ko][j] >= t.sent_cycle) last = out_at[ko][j];
    ki = node_key(node, t.rdbid);
    if (in_at.exists(ki))
      foreach (in_at[ki][j])
        if (in_at[ki][j] >= last && in_at[ki][j] <= t.done_cycle + 16) begin
          ack = in_at[ki][j];
          break;
        end
    if (last >= 0 && ack >= 0 && A - (ack - last) < worst) worst = A - (ack - last);
  end
  return worst;
endfunction

// No node was quarantined and no timeout was logged since a record index
task expect_no_timeouts(int first_rec, string what);
  bit [31:0] w;
  int n = 0;
  drain_log();
  for (int i = first_rec; i < log_recs.size(); i++)
    if (log_recs[i].cls == `MHN_FC_SNP_TIMEOUT || log_recs[i].cls == `MHN_FC_WDATA_TIMEOUT ||
        log_recs[i].cls == `MHN_FC_COMPACK_TIMEOUT || log_recs[i].cls == `MHN_FC_PULL_TIMEOUT ||
        log_recs[i].cls == `MHN_FC_QUARANTINE)
      n += log_recs[i].repeats + 1;
  apb_read(`MHN_REG_QUAR_STATUS, w);
  check(n == 0, $sformatf("%s: no timeout or quarantine logged (%0d)", what, n));
  check(w == 0, $sformatf("%s: no node quarantined (%08h)", what, w));
endtask

// Sets the next answer of every holder of a line other than a requester to
// Resp I without data, so an owner never passes data and the slice reads
// memory after its answer
function void answer_without_data(laddr_t l, int except);
  for (int s = 0; s < 16; s++) begin
    mhn_agent a = env.agents[s];
    if (!a.active) continue;
    if (a.forced.exists(l)) a.forced.delete(l);
    if (s != except && a.state(l) != ST_I) a.add_forced(l, mk_ans(ST_I, 0, 0));
  end
endfunction

// WRITE DATA PLACED BY THE TEST
// The test plays the interconnect for the write data of the slots in
// place_late. Every beat gets a cycle of its own on the DAT input link. A
// late slot's last beat goes as close to its deadline as the link allows,
// a prompt slot's beats as early as it allows.
typedef struct {
  int port;
  int slot;
  mhn_txn t;
  int beat;
} beat_plan_t;

bit link_taken[int];
beat_plan_t beat_plans[$];
bit place_late[int];  // slot: 1 late, 0 prompt
int beats_left[int];  // by request id
int place_w;
int place_margin = 1;
bit placer_on;
bit placer_running;
int placed_beats;
int placed_slips;  // beats sent after their planned cycle
int late_margin_worst;  // deadline less the planned port cycle of a late last beat
int dbid_wait_worst[int];  // by slot: DBIDResp port cycle less REQ port cycle

function int recent_dbid_port(mhn_txn t, nid_t node);
  for (int i = env.port_log.size() - 1; i >= 0 && i >= env.port_log.size() - 6000; i--) begin
    port_rec_t r = env.port_log[i];
    if (!r.to_home && r.ch == CH_RSP && r.tgt == node && r.txn == t.txnid &&
        (r.opcode == `MHN_RSP_DBID_RESP || r.opcode == `MHN_RSP_COMP_DBID_RESP))
      return r.cycle;
  end
  return -1;
endfunction

// DBIDResp of a write from its REQ flit on, from the port index
function int recent_dbid_after(mhn_txn t);
  longint k = node_key(env.agents[t.slot].nid, t.txnid);
  if (out_at.exists(k)) foreach (out_at[k][i]) if (out_at[k][i] >= t.sent_cycle) return out_at[k][i];
  return -1;
endfunction

function void plan_beat(int c, int slot, mhn_txn t, int beat);
  beat_plan_t p;
  p.port = c;
  p.slot = slot;
  p.t = t;
  p.beat = beat;
  link_taken[c] = 1;
  beat_plans.push_back(p);
endfunction

function void place_write(int slot, mhn_txn t);
  nid_t node = env.agents[slot].nid;
  int s = recent_dbid_port(t, node);
  int earliest = mhn_log::cycle + 2;
  int beats[$];
  int c;
  if (op_is_atomic(t.op)) beats.push_back(int'(t.addr[5]));
  else beats = '{0, 1};
  beats_left[t.id] = beats.size();
  if (s < 0) begin
    mhn_log::error($sformatf("slot %0d %s: no DBIDResp at the port", slot, t.describe()));
    s = mhn_log::cycle - 1;
  end
  if (!dbid_wait_worst.exists(slot) || s - t.sent_cycle > dbid_wait_worst[slot]) dbid_wait_worst[slot] = s - t.sent_cycle;
  if (place_late.exists(slot) && place_late[slot]) begin
    c = s + place_w - place_margin;
    for (int b = beats.size() - 1; b >= 0; b--) begin
      while (c >= earliest && link_taken.exists(c)) c--;
      if (c < earliest) begin
        c = earliest;
        while (link_taken.exists(c)) c++;
      end
      if (b == beats.size() - 1 && s + place_w - c < late_margin_worst) late_margin_worst = s + place_w - c;
      plan_beat(c, slot, t, beats[b]);
      c--;
    end
  end else begin
    c = earliest;
    foreach (beats[b]) begin
      while (link_taken.exists(c)) c++;
      plan_beat(c, slot, t, beats[b]);
      c++;
    end
  end
endfunction

task start_placer();
  link_taken.delete();
  beat_plans.delete();
  beats_left.delete();
  dbid_wait_worst.delete();
  placed_beats = 0;
  placed_slips = 0;
  late_margin_worst = 1 << 20;
  placer_on = 1;
  placer_running = 1;
  fork
    begin
      while (placer_on || beat_plans.size() != 0) begin
        foreach (place_late[s]) begin
          mhn_agent a = env.agents[s];
          while (a.held_wdata.size() != 0) place_write(s, a.held_wdata.pop_front());
        end
        for (int i = 0; i < beat_plans.size(); i++) begin
          beat_plan_t p = beat_plans[i];
          if (p.port - 2 > mhn_log::cycle) continue;
          if (p.port - 2 < mhn_log::cycle) placed_slips++;
          send_beat_now(p.slot, p.t, p.beat);
          placed_beats++;
          beats_left[p.t.id]--;
          if (beats_left[p.t.id] == 0) env.agents[p.slot].finish(p.t);
          beat_plans.delete(i);
          i--;
        end
        step(1);
      end
      placer_running = 0;
    end
  join_none
endtask

task stop_placer();
  placer_on = 0;
  while (placer_running) step(1);
  foreach (place_late[s]) env.agents[s].hold_wdata = 0;
  place_late.delete();
endtask

// Beats whose port cycle differs from the plan, counted from the port log
function int beats_off_plan(int since);
  int n = 0;
  int sent[longint];
  foreach (env.port_log[i]) begin
    port_rec_t r = env.port_log[i];
    if (r.cycle >= since && r.to_home && r.ch == CH_DAT) sent[longint'(r.cycle)] = 1;
  end
  foreach (link_taken[c]) if (c >= since && !sent.exists(longint'(c))) n++;
  return n;
endfunction

// 1. WRITE DATA PACING
// Six nodes keep 24 WriteUniqueFulls each outstanding to lines of their own,
// more than the tracker holds, so some are retried and come back credited.
// Their data comes as late as WDATA_TIMEOUT allows: the last beat one cycle
// before its deadline, each beat in a link cycle of its own. The slice holds
// a DBIDResp while more than eight beats are owed, so about four writes
// pass per W + 1 cycles. A seventh node sends one write every 400 cycles
// with its data as early as the link allows. Every entry's life is
// measured, at the largest and then the smallest WDATA_TIMEOUT.
task pacing_round(int W, int cycles, string what);
  int writers[$] = '{0, 1, 2, 3, 16, 17};
  int good_slot = 18;
  mhn_txn ts[$];
  mhn_txn good[$];
  mhn_txn all[$];
  int start;
  int stop_at;
  int first_rec;
  int off_plan;
  int retried = 0;
  drain_log();
  first_rec = log_recs.size();
  apb_write(`MHN_REG_WDATA_TIMEOUT, W);
  place_w = W;
  place_late.delete();
  foreach (writers[i]) begin
    place_late[writers[i]] = 1;
    env.agents[writers[i]].hold_wdata = 1;
  end
  place_late[good_slot] = 0;
  env.agents[good_slot].hold_wdata = 1;
  start_placer();
  start = mhn_log::cycle;
  stop_at = start + cycles;
  while (mhn_log::cycle < stop_at) begin
    foreach (writers[i]) begin
      mhn_agent a = env.agents[writers[i]];
      if (a.out.num() < 24) ts.push_back(a.issue(`MHN_OP_WRITE_UNIQUE_FULL, pa_of(fresh_line())));
    end
    if ((mhn_log::cycle - start) % 400 == 200)
      good.push_back(env.agents[good_slot].issue(`MHN_OP_WRITE_UNIQUE_FULL, pa_of(fresh_line())));
    step(1);
  end
  foreach (ts[i]) wait_done(ts[i], 30000);
  foreach (good[i]) wait_done(good[i], 30000);
  stop_placer();
  mem_settle();
  off_plan = beats_off_plan(start);

  foreach (ts[i]) begin
    all.push_back(ts[i]);
    if (ts[i].retries != 0) retried++;
    check(ts[i].done && ts[i].comp_err == `MHN_ERR_OK, $sformatf("%s: write %0d Comp OK", what, i));
  end
  foreach (good[i]) begin
    all.push_back(good[i]);
    check(good[i].done && good[i].comp_err == `MHN_ERR_OK, $sformatf("%s: prompt write %0d Comp OK", what, i));
  end
  index_ports();
  $display("%s: %0d late writes (%0d retried), %0d prompt writes, %0d beats placed, %0d sent late, %0d not at their planned cycle, last beat %0d cycles before its deadline at the latest",
           what, ts.size(), retried, good.size(), placed_beats, placed_slips, off_plan, late_margin_worst);
  // The hold R = 2 x (W + 2) of the derivation, with O and the lookup
  // pipeline ahead of L4, as in pace_hold_order
  begin
    int wl = 0;
    int bound = 2 * (W + 2) + 48;
    int wg = dbid_wait_worst.exists(good_slot) ? dbid_wait_worst[good_slot] : -1;
    foreach (writers[i]) if (dbid_wait_worst.exists(writers[i]) && dbid_wait_worst[writers[i]] > wl) wl = dbid_wait_worst[writers[i]];
    $display("%s: longest wait from REQ to DBIDResp %0d cycles for the late writers, %0d for the prompt node (bound %0d)",
             what, wl, wg, bound);
    check(wl <= bound && wg <= bound, $sformatf("%s: every DBIDResp within %0d cycles of its REQ flit (%0d, %0d)", what,
                                                bound, wl, wg));
  end
  // DBIDResps that left after one of a write whose REQ came later
  begin
    int dport[$];
    int passed = 0;
    int most = 0;
    foreach (all[i]) dport.push_back(recent_dbid_after(all[i]));
    foreach (all[i]) begin
      int n = 0;
      foreach (all[j])
        if (all[j].sent_cycle > all[i].sent_cycle && dport[j] >= 0 && dport[j] < dport[i]) n++;
      if (n != 0) passed++;
      if (n > most) most = n;
    end
    $display("%s: %0d writes got their DBIDResp after a write whose REQ came later, one after %0d such writes",
             what, passed, most);
  end
  check(placed_slips == 0 && off_plan == 0, $sformatf("%s: every beat at the port in its planned cycle (%0d, %0d)", what,
                                                      placed_slips, off_plan));
  check(late_margin_worst >= 0, $sformatf("%s: no last beat planned past its deadline", what));
  measure_lives({what, ", prompt node"}, good);
  measure_lives({what, ", every node"}, all);
  expect_no_timeouts(first_rec, what);
endtask

// +PACING_CYCLES= sets the length of the first round
task test_life_wdata_pacing();
  int cycles = 16000;
  void'($value$plusargs("PACING_CYCLES=%d", cycles));
  bring_up();
  env.keep_port_log = 1;
  pacing_round(64, cycles, "life_wdata_pacing WDATA_TIMEOUT 64");
  pacing_round(16, 3000, "life_wdata_pacing WDATA_TIMEOUT 16");
  drain();
  check_memory();
endtask

// 2. A CHAIN AT THE CAP BEHIND SLOW OWNERS
// Eight caching nodes take one line with ReadUnique over and over, and two
// I/O nodes send AtomicLoads to it. Every owner answers its snoop five
// cycles before SNP_TIMEOUT with Resp I and no data, so each read waits for
// the answer and then for memory. Every CompAck comes five cycles before
// COMPACK_TIMEOUT and every operand one cycle before WDATA_TIMEOUT. Four
// more I/O nodes keep atomics to other lines in the ALU. The line's chain
// stays at the cap, and the requests beyond it are retried and come back
// credited.
task test_life_owner_chain();
  int readers[$] = '{0, 1, 2, 3, 4, 5, 6, 7};
  int hot_atomics[$] = '{16, 17};
  int side_atomics[$] = '{18, 19, 20, 21};
  int S = 96;
  int A = 64;
  int W = 64;
  mhn_txn ts[$];
  mhn_txn chain[$];
  laddr_t x;
  int start;
  int stop_at;
  int first_rec;
  int worst_ahead = 0;
  int credited = 0;
  int n_snoops;
  int sm;
  int cm;
  bring_up();
  env.keep_port_log = 1;
  drain_log();
  first_rec = log_recs.size();
  cfg.rd_lat = 48;
  cfg.wr_lat = 48;
  x = fresh_line();
  for (int s = 0; s < 10; s++) env.agents[s].my_snoop_delay = S - 5;
  cfg.compack_delay = A - 5;
  place_w = W;
  place_late.delete();
  foreach (hot_atomics[i]) begin
    place_late[hot_atomics[i]] = 1;
    env.agents[hot_atomics[i]].hold_wdata = 1;
  end
  foreach (side_atomics[i]) begin
    place_late[side_atomics[i]] = 0;
    env.agents[side_atomics[i]].hold_wdata = 1;
  end
  start_placer();
  start = mhn_log::cycle;
  stop_at = start + 8000;
  while (mhn_log::cycle < stop_at) begin
    foreach (readers[i]) begin
      mhn_agent a = env.agents[readers[i]];
      if (a.out.num() == 0 && a.state(x) == ST_I && a.line(x).busy == null) begin
        mhn_txn t;
        answer_without_data(x, readers[i]);
        t = a.issue(`MHN_OP_READ_UNIQUE, pa_of(x));
        ts.push_back(t);
        chain.push_back(t);
      end
    end
    foreach (hot_atomics[i]) begin
      mhn_agent a = env.agents[hot_atomics[i]];
      if (a.out.num() == 0) begin
        mhn_req_opts o = opts();
        mhn_txn t;
        o.atomic_bytes = 8;
        o.operand = {env.rng.next(), env.rng.next()};
        answer_without_data(x, -1);
        t = a.issue(`MHN_OP_ATOMIC_LOAD + `MHN_AOP_ADD, pa_of(x) + 48'(8 * i + 32 * (i % 2)), o);
        ts.push_back(t);
        chain.push_back(t);
      end
    end
    foreach (side_atomics[i]) begin
      mhn_agent a = env.agents[side_atomics[i]];
      if (a.out.num() < 3) begin
        mhn_req_opts o = opts();
        o.atomic_bytes = 8;
        o.operand = {env.rng.next(), env.rng.next()};
        ts.push_back(a.issue(`MHN_OP_ATOMIC_LOAD + `MHN_AOP_ADD, pa_of(fresh_line()) + 48'(8 * i), o));
      end
    end
    step(1);
  end
  foreach (ts[i]) wait_done(ts[i], 30000);
  stop_placer();
  mem_settle();

  index_ports();
  foreach (chain[i]) begin
    int ahead;
    if (!chain[i].done) continue;
    if (chain[i].retries != 0) credited++;
    ahead = requests_ahead(chain[i], chain);
    if (ahead > worst_ahead) worst_ahead = ahead;
  end
  sm = snoop_margin(start, S, n_snoops);
  cm = compack_margin(ts, A);
  $display("life_owner_chain %0d requests to the line (%0d credited), most requests ahead at join %0d, %0d snoops answered %0d cycles before the deadline at the latest, CompAcks %0d before, operands %0d before, %0d beats off their planned cycle",
           chain.size(), credited, worst_ahead, n_snoops, sm, cm, late_margin_worst, beats_off_plan(start));
  check(credited > 0, "credited requests joined the line's chain");
  check(worst_ahead >= 4, $sformatf("the chain reached the cap (%0d ahead at join)", worst_ahead));
  check(n_snoops > 0 && sm >= 0, $sformatf("every snoop answered by its deadline (%0d)", sm));
  check(cm >= 0 && cm <= 8, $sformatf("CompAcks within 8 cycles of their deadline (%0d)", cm));
  measure_lives("life_owner_chain, line at the cap", chain);
  measure_lives("life_owner_chain, every node", ts);
  expect_no_timeouts(first_rec, "life_owner_chain");
  cfg.compack_delay = 0;
  for (int s = 0; s < 10; s++) env.agents[s].my_snoop_delay = -1;
  cfg.rd_lat = 40;
  cfg.wr_lat = 40;
  drain();
  check_memory();
endtask

// 3. A CHAIN WHOSE ENTRIES MEET A PINNED SET
// Eighteen lines share one filter set. Six are held by StashOnceSepUnique
// offers that are pulled: the stashee answers five cycles before
// SNP_TIMEOUT, the implicit ReadUnique snoops the last stashee, which also
// answers late and without data, and the stashee's CompAck comes two cycles
// before PULL_TIMEOUT. Six more are held by ReadUniques of pairs of nodes
// with late answers and late CompAcks. These fills and stash reservations
// keep the set at or near every way pinned, or at the pinned-way limit
// where requests are retried there. Six nodes then take a
// thirteenth line with ReadUnique over and over, so its chain stays at the
// cap and its later entries come back credited, two I/O nodes read a
// fourteenth line with ReadOnce, and the four stashees take four more lines
// with ReadUnique in pairs, so more lines ask for a way than the set has.
// Every entry's life is measured.
int pin_count;
bit pull_ack_on;
bit pull_ack_running;

task start_pull_acks(int stashees[$], int P);
  int due[$];
  int slot_of[$];
  rsp_t held[$];
  pull_ack_on = 1;
  pull_ack_running = 1;
  fork
    begin
      while (pull_ack_on || held.size() != 0) begin
        foreach (stashees[k]) begin
          mhn_agent a = env.agents[stashees[k]];
          while (a.held_pull_acks.size() != 0) begin
            held.push_back(a.held_pull_acks.pop_front());
            slot_of.push_back(stashees[k]);
            // the CompData's last beat was at the port in the cycle before
            due.push_back(mhn_log::cycle + P - 5);
          end
        end
        for (int i = 0; i < held.size(); i++)
          if (due[i] <= mhn_log::cycle) begin
            env.agents[slot_of[i]].send_rsp_home(held[i]);
            held.delete(i);
            due.delete(i);
            slot_of.delete(i);
            i--;
          end
        step(1);
      end
      pull_ack_running = 0;
    end
  join_none
endtask

task test_life_pinned_chain();
  int set = 12'h2C5;
  int stashers[$] = '{16, 17, 18, 19, 20, 21};
  int stashees[$] = '{12, 13, 14, 15};
  int chain_nodes[$] = '{6, 7, 8, 9, 10, 11};
  int once_nodes[$] = '{22, 23};
  int S = 96;
  int A = 64;
  int P = 64;
  laddr_t lines[$];
  mhn_txn ts[$];
  mhn_txn chain[$];
  mhn_txn pins[$];
  int pinned_hist[13];
  int start;
  int stop_at;
  int first_rec;
  int credited = 0;
  int retry_acks = 0;
  int n_snoops;
  int sm;
  int cycles = 0;
  bring_up();
  env.keep_port_log = 1;
  drain_log();
  first_rec = log_recs.size();
  set_lines_of(set, 18, lines);
  cfg.rd_lat = 48;
  for (int s = 0; s < 16; s++) env.agents[s].my_snoop_delay = S - 5;
  cfg.compack_delay = A - 5;
  foreach (stashees[k]) begin
    env.agents[stashees[k]].pull_policy = 1;
    env.agents[stashees[k]].hold_pull_ack = 1;
  end
  start_pull_acks(stashees, P);
  foreach (pinned_hist[i]) pinned_hist[i] = 0;
  start = mhn_log::cycle;
  stop_at = start + 10000;
  while (mhn_log::cycle < stop_at) begin
    int busy = 0;
    // stash offers on lines 0 to 5
    foreach (stashers[i]) begin
      mhn_agent a = env.agents[stashers[i]];
      laddr_t l = lines[i];
      if (a.out.num() == 0) begin
        int target = -1;
        for (int k = 0; k < stashees.size() && target < 0; k++) begin
          mhn_agent s = env.agents[stashees[(i + k + mhn_log::cycle) % stashees.size()]];
          if (s.state(l) == ST_I && s.line(l).busy == null && !s.line(l).pull_pending) target = s.slot;
        end
        if (target >= 0) begin
          mhn_req_opts o = opts();
          mhn_txn t;
          o.stash_slot = target;
          answer_without_data(l, target);
          t = a.issue(`MHN_OP_STASH_ONCE_SEP_UNIQUE, pa_of(l), o);
          ts.push_back(t);
          pins.push_back(t);
        end
      end
    end
    // fills on lines 6 to 11, two nodes a line
    for (int j = 0; j < 6; j++) begin
      laddr_t l = lines[6+j];
      for (int k = 0; k < 2; k++) begin
        int node = (j + k) % 6;
        mhn_agent a = env.agents[node];
        if (a.state(l) == ST_I && a.line(l).busy == null) begin
          mhn_txn t;
          answer_without_data(l, node);
          t = a.issue(`MHN_OP_READ_UNIQUE, pa_of(l));
          ts.push_back(t);
          pins.push_back(t);
        end
      end
    end
    // the chain on line 12
    foreach (chain_nodes[i]) begin
      mhn_agent a = env.agents[chain_nodes[i]];
      if (a.state(lines[12]) == ST_I && a.line(lines[12]).busy == null) begin
        mhn_txn t;
        answer_without_data(lines[12], chain_nodes[i]);
        t = a.issue(`MHN_OP_READ_UNIQUE, pa_of(lines[12]));
        ts.push_back(t);
        chain.push_back(t);
      end
    end
    // more fills on lines 14 to 17 from the stashees, two a line
    for (int j = 0; j < 4; j++) begin
      laddr_t l = lines[14+j];
      for (int k = 0; k < 2; k++) begin
        int node = stashees[(j + k) % 4];
        mhn_agent a = env.agents[node];
        if (a.state(l) == ST_I && a.line(l).busy == null) begin
          answer_without_data(l, node);
          ts.push_back(a.issue(`MHN_OP_READ_UNIQUE, pa_of(l)));
        end
      end
    end
    // reads that need no way on line 13
    foreach (once_nodes[i]) begin
      mhn_agent a = env.agents[once_nodes[i]];
      if (a.out.num() == 0) ts.push_back(a.issue(`MHN_OP_READ_ONCE, pa_of(lines[13])));
    end
    step(1);
    // accepted pinning transactions not yet complete
    foreach (pins[i]) if (!pins[i].done && !pins[i].waiting_credit && pins[i].sent_cycle >= 0) busy++;
    pinned_hist[busy > 12 ? 12 : busy]++;
    cycles++;
    for (int i = 0; i < pins.size(); i++)
      if (pins[i].done) begin
        pins.delete(i);
        i--;
      end
  end
  foreach (ts[i]) wait_done(ts[i], 30000);
  pull_ack_on = 0;
  while (pull_ack_running) step(1);
  mem_settle();

  index_ports();
  foreach (chain[i]) if (chain[i].done && chain[i].retries != 0) credited++;
  foreach (env.agents[s]) retry_acks += env.agents[s].n_retry;
  sm = snoop_margin(start, S, n_snoops);
  $display("life_pinned_chain cycles with 10 or more pinning transactions open %0d of %0d, with 12 or more %0d; %0d RetryAcks, %0d credited entries in the chain of the thirteenth line, %0d snoops answered %0d cycles before the deadline at the latest",
           pinned_hist[10] + pinned_hist[11] + pinned_hist[12], cycles, pinned_hist[12], retry_acks, credited,
           n_snoops, sm);
  check(pinned_hist[10] + pinned_hist[11] + pinned_hist[12] > cycles / 10,
        "ten or more pinning transactions open in a tenth of the cycles or more");
  check(credited > 0, "credited requests joined the chain of the thirteenth line");
  check(n_snoops > 0 && sm >= 0, $sformatf("every snoop answered by its deadline (%0d)", sm));
  measure_lives("life_pinned_chain, chain of the thirteenth line", chain);
  measure_lives("life_pinned_chain, every node", ts);
  expect_no_timeouts(first_rec, "life_pinned_chain");
  cfg.compack_delay = 0;
  for (int s = 0; s < 16; s++) env.agents[s].my_snoop_delay = -1;
  foreach (stashees[k]) begin
    env.agents[stashees[k]].pull_policy = 0;
    env.agents[stashees[k]].hold_pull_ack = 0;
  end
  cfg.rd_lat = 40;
  drain();
  check_memory();
endtask

// 4. A NODE THAT NEVER SPENDS ITS CREDITS AND ONE RETRIED OVER AND OVER
// Four nodes keep one line at the cap with slow ReadUniques. Node 4 sends
// ten ReadOnces to the line, 600 cycles apart, and never spends a credit.
// Node 5 sends a ReadOnce to the line again with AllowRetry 1 as soon as
// each is retried, so newer requests of the other nodes pass it, and spends
// every credit it is granted on a credited ReadOnce. Two caching and two I/O
// nodes send reads to other lines and to the line. QUAR_THRESHOLD is 0, so
// only a timeout quarantines a node.
//
// Expected at the ports, with X the cycle after node 4's first PCrdGrant
// plus CREDIT_TIMEOUT (its expiry): one CREDIT_UNUSED and one QUARANTINE
// record for node 4, each logged within 64 cycles of X, QUAR_STATUS clear
// before X and showing node 4 from X + 64, and no grant to node 4 after X.
// Every REQ of node 4 valid at the port from X on gets one Comp NDERR and is
// logged QUARANTINED. NODE_FAULTS of node 4 counts the CREDIT_UNUSED and
// the QUARANTINED faults. Every RetryAck of the other nodes is followed by
// the grant it is owed within the grant bound, every entry of theirs
// retires within the bound, and none of them has a fault.
bit spender_on;
bit spender_running;

// A node drops a request that waits for its credit
function void give_up(int slot, mhn_txn t);
  mhn_agent a = env.agents[slot];
  foreach (a.credit_wait[k])
    if (a.credit_wait[k] == t) begin
      a.credit_wait.delete(k);
      break;
    end
  a.out.delete(t.txnid);
  if (a.caching && a.lines.exists(t.line) && a.lines[t.line].busy == t) a.lines[t.line].busy = null;
endfunction

// RetryAcks without their grant yet, summed over every slot but one, and
// the grants sent to those slots, from a cycle on
function int owed_grants(int except, int since, output int granted);
  int owed = 0;
  granted = 0;
  foreach (env.port_log[i]) begin
    port_rec_t r = env.port_log[i];
    if (r.cycle < since || r.to_home || r.ch != CH_RSP || r.tgt == cfg.slot_nid[except]) continue;
    if (r.opcode == `MHN_RSP_RETRY_ACK) owed++;
    if (r.opcode == `MHN_RSP_PCRD_GRANT) begin
      owed--;
      granted++;
    end
  end
  return owed;
endfunction

// RetryAcks of a slot without the grant owed to them within the bound
// A RetryAck that leaves its slot owed k credits is followed by the slot's
// k-th grant within k x G. Grants answer RetryAcks in order, so the j-th
// RetryAck from a cycle on is paired with the j-th grant.
function int late_grants(int slot, int since, output int worst, output int unpaired);
  int acks[$];
  int grants[$];
  int late = 0;
  worst = 0;
  foreach (env.port_log[i]) begin
    port_rec_t r = env.port_log[i];
    if (r.cycle < since || r.to_home || r.ch != CH_RSP || r.tgt != cfg.slot_nid[slot]) continue;
    if (r.opcode == `MHN_RSP_RETRY_ACK) acks.push_back(r.cycle);
    if (r.opcode == `MHN_RSP_PCRD_GRANT) grants.push_back(r.cycle);
  end
  unpaired = acks.size() - grants.size();
  foreach (acks[j]) begin
    int owed = j + 1;
    foreach (grants[g]) if (grants[g] < acks[j]) owed--;
    if (j >= grants.size()) break;
    if (grants[j] - acks[j] > worst) worst = grants[j] - acks[j];
    if (longint'(grants[j] - acks[j]) > env.grant_bound(owed)) late++;
  end
  return late;
endfunction

int impatient_spent;

task test_life_credit_hog();
  int readers[$] = '{0, 1, 2, 3};
  int hog = 4;
  int impatient = 5;
  int others[$] = '{6, 7, 16, 17};
  int S = 96;
  int A = 64;
  int C = 1024;
  mhn_txn ts[$];
  mhn_txn hog_ts[$];
  mhn_txn imp_ts[$];
  laddr_t h;
  nid_t hn;
  int start;
  int stop_at;
  int first_rec;
  int hog_sent = 0;
  int impatient_retried = 0;
  int grants[32];
  int acks[32];
  int first_grant = -1;
  int expiry = -1;
  bit [31:0] quar_before = '1;
  bit [31:0] quar_after = 0;
  int unused_hog;
  int refused = 0;
  int nearby = 0;
  int quarantined_hog;
  int unused_other = 0;
  int no_credit = 0;
  int quarantined_other = 0;
  int grants_late = 0;
  int unpaired = 0;
  int wait_worst = 0;
  log_rec_t found[$];
  bit [31:0] w;
  mhn_txn imp;
  bring_up();
  env.keep_port_log = 1;
  drain_log();
  first_rec = log_recs.size();
  apb_write(`MHN_REG_QUAR_THRESHOLD, 0);
  apb_write(`MHN_REG_CREDIT_TIMEOUT, C);
  h = fresh_line();
  hn = cfg.slot_nid[hog];
  foreach (readers[i]) env.agents[readers[i]].my_snoop_delay = S - 5;
  cfg.compack_delay = A - 5;
  env.agents[hog].hold_credit = 1;
  env.agents[impatient].hold_credit = 1;
  start_log_popper(0);

  // node 5 spends each credit it holds on a credited ReadOnce
  impatient_spent = 0;
  spender_on = 1;
  spender_running = 1;
  fork
    begin
      while (spender_on) begin
        mhn_agent a = env.agents[impatient];
        if (a.pcrd[0] > 0) begin
          mhn_req_opts o = opts();
          a.pcrd[0]--;
          o.allowretry = 0;
          ts.push_back(a.issue(`MHN_OP_READ_ONCE, pa_of(h), o));
          impatient_spent++;
        end
        step(1);
      end
      spender_running = 0;
    end
  join_none

  start = mhn_log::cycle;
  stop_at = start + 8000;
  while (mhn_log::cycle < stop_at) begin
    foreach (readers[i]) begin
      mhn_agent a = env.agents[readers[i]];
      if (a.state(h) == ST_I && a.line(h).busy == null) begin
        answer_without_data(h, readers[i]);
        ts.push_back(a.issue(`MHN_OP_READ_UNIQUE, pa_of(h)));
      end
    end
    if (hog_sent < 10 && (mhn_log::cycle - start) % 600 == 100) begin
      hog_ts.push_back(env.agents[hog].issue(`MHN_OP_READ_ONCE, pa_of(h)));
      hog_sent++;
    end

    // node 4's first grant sets its expiry; the node then leaves the
    // agent's own checks, and the test checks its answers below
    if (first_grant < 0 && env.agents[hog].pcrd[0] > 0) begin
      first_grant = port_cycle_of(0, CH_RSP, hn, `MHN_RSP_PCRD_GRANT, -1, start);
      expiry = first_grant + C + 1;
      fork
        begin
          wait_cycle(expiry - 40);
          apb_read(`MHN_REG_QUAR_STATUS, quar_before);
          wait_cycle(expiry + 64);
          apb_read(`MHN_REG_QUAR_STATUS, quar_after);
        end
      join_none
    end
    if (expiry >= 0 && mhn_log::cycle == expiry) begin
      env.leave_checks(env.agents[hog]);
      env.agents[hog].faults_total++;
    end

    // node 5 gives up a retried request and sends it again at once
    if (imp != null && imp.waiting_credit) begin
      give_up(impatient, imp);
      impatient_retried++;
      imp = null;
    end
    if ((imp == null || imp.done) && impatient_retried < 150) begin
      imp = env.agents[impatient].issue(`MHN_OP_READ_ONCE, pa_of(h));
      imp_ts.push_back(imp);
    end
    foreach (others[i]) begin
      mhn_agent a = env.agents[others[i]];
      if (a.out.num() < 3) ts.push_back(a.issue(a.caching ? `MHN_OP_READ_SHARED : `MHN_OP_READ_ONCE,
                                                 pa_of(fresh_line())));
      if (!a.caching && a.out.num() < 4 && (mhn_log::cycle - start) % 50 == 7)
        ts.push_back(a.issue(`MHN_OP_READ_ONCE, pa_of(h)));
    end
    step(1);
  end
  if (imp != null && imp.waiting_credit) begin
    give_up(impatient, imp);
    impatient_retried++;
  end

  // owed grants arrive
  // Node 5's credited ReadOnces meet on one line, so the slice grants them
  // about one per life of such a read, and the grants owed at the end of
  // the stream can take longer than any fixed drain. The wait ends when
  // every RetryAck of every node but node 4 has its grant, and fails when
  // no grant comes for G cycles while one is owed.
  begin
    longint bound = env.grant_bound(1);
    int granted;
    int owed = owed_grants(hog, start, granted);
    int seen = granted;
    int mark = mhn_log::cycle;
    while (owed != 0 || (expiry >= 0 && mhn_log::cycle <= expiry + 200)) begin
      if (mhn_log::cycle - mark > bound) begin
        mhn_log::error($sformatf("no PCrdGrant for %0d cycles while %0d grants are owed (G %0d)",
                                 mhn_log::cycle - mark, owed, bound));
        break;
      end
      step(100);
      owed = owed_grants(hog, start, granted);
      if (granted != seen) begin
        seen = granted;
        mark = mhn_log::cycle;
      end
    end
    grants[impatient] = count_port(0, CH_RSP, cfg.slot_nid[impatient], `MHN_RSP_PCRD_GRANT, -1, start);
    acks[impatient] = count_port(0, CH_RSP, cfg.slot_nid[impatient], `MHN_RSP_RETRY_ACK, -1, start);
  end
  // a grant seen at the port still crosses the interconnect to node 5
  for (int n = 0; n < 200 && (impatient_spent < grants[impatient] || env.agents[impatient].pcrd[0] > 0);
       n++)
    step(1);
  spender_on = 0;
  while (spender_running) step(1);
  foreach (ts[i]) wait_done(ts[i], 20000);
  foreach (imp_ts[i]) if (imp_ts[i].done) ts.push_back(imp_ts[i]);
  step(200);
  stop_log_popper();
  drain_log();
  index_ports();

  // NODE 4: EXPIRY AND QUARANTINE
  check(first_grant >= 0, "node 4 was retried and granted a credit");
  grants[hog] = count_port(0, CH_RSP, hn, `MHN_RSP_PCRD_GRANT, -1, start);
  acks[hog] = count_port(0, CH_RSP, hn, `MHN_RSP_RETRY_ACK, -1, start);
  unused_hog = faults_logged(`MHN_FC_CREDIT_UNUSED, hn);
  check(unused_hog == 1, $sformatf("node 4: one CREDIT_UNUSED, for its first grant (%0d)", unused_hog));
  if (records_of(`MHN_FC_CREDIT_UNUSED, hn, found) != 0)
    check(found[0].cyc >= spec_cycle(expiry) && found[0].cyc <= spec_cycle(expiry) + 64,
          $sformatf("node 4: CREDIT_UNUSED logged %0d cycles after the expiry", found[0].cyc - spec_cycle(expiry)));
  check(records_of(`MHN_FC_QUARANTINE, hn, found) == 1 && found[0].repeats == 0,
        $sformatf("node 4: one QUARANTINE record (%0d)", found.size()));
  if (found.size() != 0)
    check(found[0].cyc >= spec_cycle(expiry) && found[0].cyc <= spec_cycle(expiry) + 64,
          $sformatf("node 4: QUARANTINE logged %0d cycles after the expiry", found[0].cyc - spec_cycle(expiry)));
  check(quar_before == 0, $sformatf("QUAR_STATUS clear 40 cycles before the expiry (%08h)", quar_before));
  check(quar_after == (32'd1 << hog), $sformatf("QUAR_STATUS shows node 4 alone 64 cycles after the expiry (%08h)",
                                                quar_after));
  check(count_port(0, CH_RSP, hn, `MHN_RSP_PCRD_GRANT, -1, expiry + 1) == 0,
        $sformatf("node 4: no grant after its expiry (%0d)", count_port(0, CH_RSP, hn, `MHN_RSP_PCRD_GRANT, -1,
                                                                       expiry + 1)));
  check(grants[hog] <= acks[hog], $sformatf("node 4: no more grants than RetryAcks (%0d, %0d)", grants[hog], acks[hog]));

  // NODE 4: ITS REQUESTS
  // A REQ valid from the expiry on is refused. One valid shortly before may
  // wait in the REQ queue past the expiry and be refused too, and one taken
  // before it may reach L4 after it, where it ends with Comp NDERR and no
  // record. Earlier ones are retried or served.
  foreach (hog_ts[i]) begin
    mhn_txn t = hog_ts[i];
    int comps = count_port(0, CH_RSP, hn, `MHN_RSP_COMP, t.txnid, t.sent_cycle);
    int datas = count_port(0, CH_DAT, hn, -1, t.txnid, t.sent_cycle);
    if (t.sent_cycle >= expiry) begin
      refused++;
      check(t.done && t.rejected && t.comp_err == `MHN_ERR_NDERR && comps == 1 && datas == 0,
            $sformatf("node 4: ReadOnce valid %0d cycles after its expiry gets one Comp NDERR alone", t.sent_cycle - expiry));
    end else begin
      if (t.sent_cycle >= expiry - 16) nearby++;
      check(t.waiting_credit || t.done && !t.rejected && t.rresperr == `MHN_ERR_OK ||
            t.done && t.rejected && t.done_cycle > expiry,
            $sformatf("node 4: ReadOnce valid %0d cycles before its expiry retried, served, or refused after it",
                      expiry - t.sent_cycle));
    end
  end
  quarantined_hog = faults_logged(`MHN_FC_QUARANTINED, hn);
  check(refused > 0, "node 4 sent requests after its expiry");
  check(quarantined_hog >= refused && quarantined_hog <= refused + nearby,
        $sformatf("node 4: one QUARANTINED per REQ from its expiry on (%0d for %0d, %0d near it)", quarantined_hog,
                  refused, nearby));
  foreach (log_recs[i])
    if (i >= first_rec && log_recs[i].src_valid && log_recs[i].src == hn)
      check(log_recs[i].cls == `MHN_FC_CREDIT_UNUSED || log_recs[i].cls == `MHN_FC_QUARANTINE ||
            log_recs[i].cls == `MHN_FC_QUARANTINED,
            $sformatf("node 4: record of class %s", fault_name(log_recs[i].cls)));
  apb_read(`MHN_REG_NODE_FAULTS + 12'(4 * hog), w);
  check(w == unused_hog + quarantined_hog, $sformatf("NODE_FAULTS of node 4 counts its CREDIT_UNUSED and QUARANTINED (%0d)", w));

  // THE OTHER NODES
  for (int s = 0; s < 32; s++) begin
    int late;
    int worst;
    int open;
    if (s == hog || !env.agents[s].active) continue;
    unused_other += faults_logged(`MHN_FC_CREDIT_UNUSED, cfg.slot_nid[s]);
    no_credit += faults_logged(`MHN_FC_NO_CREDIT, cfg.slot_nid[s]);
    quarantined_other += faults_logged(`MHN_FC_QUARANTINED, cfg.slot_nid[s]);
    late = late_grants(s, start, worst, open);
    grants_late += late;
    unpaired += open;
    if (worst > wait_worst) wait_worst = worst;
  end
  apb_read(`MHN_REG_QUAR_STATUS, w);
  $display("life_credit_hog node 4: %0d requests, %0d RetryAcks, %0d grants, first at %0d, expiry %0d, %0d requests refused, %0d QUARANTINED logged, NODE_FAULTS %0d",
           hog_sent, acks[hog], grants[hog], first_grant, expiry, refused, quarantined_hog, unused_hog + quarantined_hog);
  $display("life_credit_hog node 5: retried and sent again %0d times, %0d grants, %0d credited requests sent; other nodes CREDIT_UNUSED %0d, NO_CREDIT %0d, QUARANTINED %0d; longest wait from a RetryAck to its PCrdGrant %0d cycles, bound %0d (make test)",
           impatient_retried, grants[impatient], impatient_spent, unused_other, no_credit, quarantined_other,
           wait_worst, env.grant_bound(1));
  check(impatient_retried >= 20, $sformatf("node 5 was retried again and again (%0d)", impatient_retried));
  check(grants[impatient] == acks[impatient] && impatient_spent == grants[impatient],
        $sformatf("node 5 got and spent one grant per RetryAck (%0d, %0d, %0d)", acks[impatient], grants[impatient],
                  impatient_spent));
  check(unused_other == 0 && no_credit == 0 && quarantined_other == 0, "no credit or quarantine fault for any other node");
  check(w == (32'd1 << hog), $sformatf("QUAR_STATUS shows node 4 alone at the end (%08h)", w));
  check(unpaired == 0, $sformatf("every RetryAck of the other nodes followed by its grant (%0d without)", unpaired));
  check(grants_late == 0, $sformatf("every grant of the other nodes within k x G of its RetryAck (%0d late)", grants_late));
  measure_lives("life_credit_hog, every node but node 4", ts);

  // node 4's requests that still wait for a credit are given up
  begin
    mhn_agent a = env.agents[hog];
    a.hold_credit = 0;
    foreach (hog_ts[i]) if (hog_ts[i].waiting_credit) give_up(hog, hog_ts[i]);
    a.pcrd[0] = 0;
    a.grant_at.delete();
    env.agents[impatient].hold_credit = 0;
  end
  check_grants();
  cfg.compack_delay = 0;
  foreach (readers[i]) env.agents[readers[i]].my_snoop_delay = -1;
  drain();
endtask

// READS BEHIND A FULL READ QUEUE
// Eight I/O nodes keep the tracker full of ReadNoSnps to lines never used
// twice, with a 200-cycle memory, so every read ID is busy, reads wait in
// the head queue and the read table, and each retirement brings a new read
// in the rhythm of the R beats. Reads must take the AR in their order, so a
// read's wait from its REQ flit to its AR is bounded:
//   hold  = lat + 2 x 64 + 4   an ID's hold: latency, the R beats of every
//                              other ID ahead on R, the AR and R stages
//   bound = 8 + hold + 64      L0 to L5, then each of the 64 busy IDs frees
//                              once for the 63 or fewer reads ahead and this
//                              one, with one AR a cycle
// No read's wait depends on the length of the stream.
task test_read_stream_order();
  int cycles = 9000;
  int lat = 200;
  int hold = lat + 2 * `MHN_AXI_ID_N + 4;
  int bound = 8 + hold + `MHN_AXI_ID_N;
  int worst = 0;
  int measured = 0;
  int late = 0;
  int ar_of[laddr_t];
  mhn_txn ts[$];
  mhn_txn worst_t;
  bring_up();
  cfg.rd_lat = lat;
  for (int c = 0; c < cycles; c++) begin
    for (int s = 16; s < 24; s++) begin
      mhn_agent a = env.agents[s];
      if (a.out.num() - a.credit_wait.size() < 16 && a.out.num() < 32)
        ts.push_back(a.issue(`MHN_OP_READ_NO_SNP, pa_of(fresh_nosnp_line())));
    end
    step(1);
  end
  cfg.rd_lat = 40;
  for (int k = 0; k < 40000; k++) begin
    bit open = 0;
    foreach (ts[i]) if (!ts[i].done) open = 1;
    if (!open) break;
    step(1);
  end
  foreach (ts[i]) check(ts[i].done, $sformatf("slot %0d %s completed", ts[i].slot, ts[i].describe()));

  // AR of each line; every line is read once
  foreach (env.mem.rd_log[i]) begin
    laddr_t l = env.mem.rd_log[i].addr[47:6];
    check(!ar_of.exists(l), $sformatf("line %011h read once", l));
    ar_of[l] = env.mem.rd_log[i].accept_cycle;
  end
  foreach (ts[i]) begin
    int wait_ar;
    if (!ts[i].done || ts[i].rejected) continue;
    if (!ar_of.exists(ts[i].line)) begin
      mhn_log::error($sformatf("slot %0d %s completed with no AR of its line", ts[i].slot, ts[i].describe()));
      continue;
    end
    wait_ar = ar_of[ts[i].line] - ts[i].sent_cycle;
    measured++;
    if (wait_ar > bound) late++;
    if (wait_ar > worst) begin
      worst = wait_ar;
      worst_t = ts[i];
    end
  end
  $display("read_stream_order reads %0d, longest REQ-to-AR wait %0d cycles%s, %0d past the bound %0d, reads queued per cycle %0.1f (make test)",
           measured, worst, worst_t == null ? "" : $sformatf(" (slot %0d, REQ at %0d)", worst_t.slot, worst_t.sent_cycle),
           late, bound, real'(perf_read_queue) / real'(cycles));
  check(rd_log_complete(), "the memory log holds every read of the test");
  check(measured > 4 * `MHN_TRK_N, $sformatf("reads were measured (%0d)", measured));
  check(perf_read_queue > 0, "reads waited in the read table");
  check(late == 0, $sformatf("every read took its AR within %0d cycles of its REQ flit (longest %0d, %0d late)",
                             bound, worst, late));
  check_lives();
  drain();
endtask

function bit rd_log_complete();
  return env.mem.n_reads <= 20000;
endfunction

// DISPATCH
task run_test(string name);
  case (name)
    "read_stream_order": test_read_stream_order();
    "life_wdata_pacing": test_life_wdata_pacing();
    "life_owner_chain": test_life_owner_chain();
    "life_pinned_chain": test_life_pinned_chain();
    "life_credit_hog": test_life_credit_hog();
    default: super.run_test(name);
  endcase
endtask
endclass
