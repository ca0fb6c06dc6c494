typedef class mhn_env;

// Answer to one snoop
typedef struct {
  cstate_e fin;
  bit data;  // data to the home
  bit pd;  // passes dirty
  bit ptl;  // partial data of a UDP line
  bit fwd;  // CompData straight to the requester
  bit [2:0] fwd_resp;
  bit pull;
  txn_t pull_txn;
  bit garbage;  // dirty claim with made-up data (fault)
  int fault_id;
} snp_ans_t;

// Record of a received message, for directed tests
typedef struct {
  int cycle;
  chan_e ch;
  int opcode;
  txn_t txn;
  laddr_t line;
  nid_t src;
  bit [2:0] resp;
  bit [1:0] resperr;
  snp_t snp;
  snp_ans_t ans;
} rx_rec_t;

// Fault kinds an agent can inject
typedef enum int {
  F_BAD_OPCODE = 0,
  F_BAD_ATTR = 1,
  F_BAD_STASH = 2,
  F_UNEXP_RSP = 3,
  F_UNEXP_DAT = 4,
  F_DUP_COMPACK = 5,
  F_DIRTY_CLAIM = 6,
  F_BAD_DATAPULL = 7,
  F_SILENT = 8,
  F_CREDIT_UNUSED = 9,
  F_NO_CREDIT = 10,
  F_BAD_ADDR = 11
} fault_e;

// One flit at a slice port
typedef struct {
  int cycle;
  chan_e ch;
  bit to_home;
  nid_t src;
  nid_t tgt;
  int opcode;
  txn_t txn;
  dat_flit_t bits;
} port_rec_t;

class mhn_line;
  cstate_e st = ST_I;
  line_t data;
  bemask_t valid;
  mhn_txn busy;  // own request outstanding on the line
  bit pull_pending;
  bit was_owner;  // may still be the filter owner
  poison_t poison;
endclass

class mhn_pull;
  laddr_t line;
  bit unique_snoop;
  bit write_stash;
  int cycle;
  int golden_lo;
  bit [1:0] beats;
  bit [1:0] resperr;  // an error of either beat, else OK
  line_t data;
  poison_t poison;
endclass

class mhn_agent;
  mhn_env env;
  int slot;
  nid_t nid;
  bit caching;
  bit trusted;
  bit active;
  mhn_rng rng;

  mhn_line lines[laddr_t];
  mhn_txn out[txn_t];
  int next_txnid;
  int pcrd[16];
  int grant_at[$];  // arrival of each PCrdGrant not yet spent
  mhn_txn credit_wait[$];
  mhn_pull pulls[txn_t];

  // delayed snoops and CompAcks
  snp_t snp_wait[$];
  int snp_due[$];
  int snp_born[$];
  mhn_txn ack_wait[$];
  int ack_due[$];
  laddr_t held_list[$];  // lines held, for capacity and CMO picks
  bit ever_owned[laddr_t];  // the filter may still name this node as owner
  bit awaiting_release;  // went silent; the test resets and releases it
  bit release_asked;
  int my_snoop_delay = -1;  // per-node answer delay, overrides the common one

  // directed control
  snp_ans_t forced[laddr_t][$];
  int pull_policy;  // 0 random, 1 always pull, 2 never pull
  bit hold_compack;  // CompAcks wait until released by the test
  bit keep_be_on_i;  // CopyBackWrData with Resp I sets every byte enable, which the home ignores
  bit hold_pull_ack;  // a stashee's CompAck waits for the test to send it
  rsp_t held_pull_acks[$];
  mhn_txn held_acks[$];
  bit hold_wdata;
  mhn_txn held_wdata[$];
  int wdata_delay;  // cycles from a DBIDResp to its write data
  mhn_txn late_wdata[$];
  int late_wdata_due[$];
  bit hold_credit;  // a granted credit waits for the test to spend it
  rsp_t before_answer[$];  // sent ahead of the next snoop answer
  int answer_rsp_delay;  // cycles the RSP part of a snoop answer waits; -1: never sent
  bit wrong_lane_copy;  // a copy of the next RSP answer goes first on the wrong lane
  rsp_t late_rsp[$];
  int late_due[$];

  // faults
  int snp_port_cycle;  // cycle the snoop being handled was valid at m_snp
  int rx_port_cycle;  // cycle the flit being received was valid at its slice output
  bit drop_next_grant;
  bit silent;  // never answers a snoop and sends nothing more
  bit dead;  // left the coherence checks (quarantine expected)
  int fault_budget;
  bit silent_next_snoop;  // the next snoop is never answered
  bit quarantined_once;  // its late flits may be logged QUARANTINED
  bit flood;  // a malformed flit waits on every input all the time
  int flood_fault[4];
  int flood_wait[4][$];  // flood faults not yet at the port, per input
  int flood_next_txn;
  int faults_injected[32];
  int faults_total;

  // records
  rx_rec_t rx[$];
  bit keep_rx = 1;
  mhn_txn finished[$];
  bit keep_finished = 1;
  int n_issued;
  int n_done;
  int n_retry;
  int n_snoops;
  int n_rejected;
  int max_life_seen;
  int stores;

  function new(mhn_env e, int s);
    env = e;
    slot = s;
    caching = s < 16;
  endfunction

  extern function void reset();
  extern function void configure(nid_t n, bit is_trusted, bit on, bit [63:0] seed);
  extern function mhn_line line(laddr_t l);
  extern function cstate_e state(laddr_t l);
  extern function void set_state(laddr_t l, cstate_e s);
  extern function txn_t alloc_txnid();
  extern function mhn_txn issue(bit [6:0] op, bit [47:0] addr, mhn_req_opts o = null);
  extern function void send_req(mhn_txn t);
  extern function void tick();
  extern function bit idle();
  extern function void recv(mhn_flit f);
  extern function void recv_rsp(rsp_t r);
  extern function void recv_dat(dat_t d, nid_t from);
  extern function void recv_comp_data(mhn_txn t, dat_t d);
  extern function void read_done(mhn_txn t);
  extern function void pull_data(txn_t key, dat_t d);
  extern function void send_compack(mhn_txn t);
  extern function void send_wdata(mhn_txn t);
  extern function void finish(mhn_txn t);
  extern function void check_life();
  extern function void spend_grant(mhn_txn t);
  extern function void note(rx_rec_t r);
  extern function void bad(string msg);
  extern function void send_rsp_home(rsp_t r, int fault_id = -1);
  extern function void send_dat(dat_t d, bit to_home, int fault_id = -1);
  extern function void store(laddr_t l, line_t v, bemask_t be);
  extern function void unload(string why);
  extern function void add_forced(laddr_t l, snp_ans_t a);
  // snoops (mhn_tb_agent_snoop.svh)
  extern function void recv_snp(snp_t s);
  extern function void take_snoop(snp_t s);
  extern function void legal_answers(snp_t s, cstate_e st, ref snp_ans_t a[$]);
  extern function void answer_snoop(snp_t s, snp_ans_t a);
  extern function bit [2:0] snoop_resp_code(cstate_e fin, bit pd);
  // traffic and faults (mhn_tb_agent_traffic.svh)
  extern function void random_traffic();
  extern function void tput_traffic();
  extern function void make_room();
  extern function bit msg_fault(int kind_mask, ref int kind);
  extern function bit pick_request(laddr_t l, ref bit [6:0] op, mhn_req_opts o);
  extern function void inject_fault();
  extern function int record_fault(int fclass, txn_t txn, bit [47:0] addr);
  extern function void flush_line(laddr_t l);
  extern function void flood_tick();
  extern function txn_t flood_txn();
endclass

function void mhn_agent::reset();
  foreach (lines[l]) if (lines[l].st != ST_I) env.line_changed(l);
  lines.delete();
  snp_wait.delete();
  snp_due.delete();
  snp_born.delete();
  ack_wait.delete();
  ack_due.delete();
  held_list.delete();
  ever_owned.delete();
  awaiting_release = 0;
  drop_next_grant = 0;
  silent_next_snoop = 0;
  foreach (flood_fault[c]) begin
    flood_fault[c] = -1;
    flood_wait[c].delete();
  end
  out.delete();
  credit_wait.delete();
  grant_at.delete();
  pulls.delete();
  forced.delete();
  held_acks.delete();
  held_pull_acks.delete();
  hold_pull_ack = 0;
  held_wdata.delete();
  late_wdata.delete();
  late_wdata_due.delete();
  wdata_delay = 0;
  before_answer.delete();
  late_rsp.delete();
  late_due.delete();
  answer_rsp_delay = 0;
  wrong_lane_copy = 0;
  hold_credit = 0;
  foreach (pcrd[i]) pcrd[i] = 0;
  silent = 0;
  dead = 0;
  hold_compack = 0;
  hold_wdata = 0;
endfunction

function void mhn_agent::configure(nid_t n, bit is_trusted, bit on, bit [63:0] seed);
  nid = n;
  trusted = is_trusted;
  active = on;
  rng = new(seed ^ (64'(slot) << 40));
  next_txnid = 0;
endfunction

function mhn_line mhn_agent::line(laddr_t l);
  if (!lines.exists(l)) begin
    mhn_line n = new;
    lines[l] = n;
  end
  return lines[l];
endfunction

function cstate_e mhn_agent::state(laddr_t l);
  if (!lines.exists(l)) return ST_I;
  return lines[l].st;
endfunction

function void mhn_agent::set_state(laddr_t l, cstate_e s);
  mhn_line x = line(l);
  if (x.st != s) mhn_log::debug($sformatf("slot %0d line %011h %s -> %s", slot, l, st_name(x.st),
                                          st_name(s)));
  if (x.st == ST_I && s != ST_I) held_list.push_back(l);
  else if (x.st != ST_I && s == ST_I)
    foreach (held_list[i])
      if (held_list[i] == l) begin
        held_list.delete(i);
        break;
      end
  x.st = s;
  if (st_owner(s) && dead) env.golden.make_unknown(l, 1);
  if (st_owner(s)) x.was_owner = 1;
  if (st_owner(s)) ever_owned[l] = 1;
  if (s == ST_I) x.was_owner = 0;
  if (s == ST_I) x.valid = 0;
  else if (st_full_data(s)) x.valid = '1;
  env.line_changed(l);
endfunction

// Requests and DataPull answers share one TxnID space
function txn_t mhn_agent::alloc_txnid();
  for (int i = 0; i < 4096; i++) begin
    txn_t t = txn_t'(next_txnid);
    next_txnid++;
    if (next_txnid > 4095) next_txnid = 0;
    if (!out.exists(t) && !pulls.exists(t)) return t;
  end
  bad("no free TxnID");
  return 0;
endfunction

// A node that has broken the protocol on purpose may lose its own data, so
// what it sees afterwards is reported but not held against the slice.
function void mhn_agent::bad(string msg);
  if (dead || faults_total != 0) mhn_log::warn($sformatf("slot %0d nid %03h: %s", slot, nid, msg));
  else mhn_log::error($sformatf("slot %0d nid %03h: %s", slot, nid, msg));
endfunction

// The next snoop to the line gets this answer
function void mhn_agent::add_forced(laddr_t l, snp_ans_t a);
  snp_ans_t q[$];
  if (forced.exists(l)) q = forced[l];
  q.push_back(a);
  forced[l] = q;
endfunction

// Drops every line, as a reset requester does
function void mhn_agent::unload(string why);
  foreach (lines[l]) if (lines[l].st != ST_I) set_state(l, ST_I);
  mhn_log::debug($sformatf("slot %0d drops its lines: %s", slot, why));
endfunction

function void mhn_agent::note(rx_rec_t r);
  if (keep_rx) rx.push_back(r);
  if (rx.size() > 20000) rx.delete(0);
endfunction

function void mhn_agent::send_rsp_home(rsp_t r, int fault_id = -1);
  r.tgt = env.cfg.home_nid;
  r.src = nid;
  env.icn.send(CH_RSP, dat_flit_t'(pack_rsp(r)), nid, r.tgt, 1, fault_id, null);
endfunction

function void mhn_agent::send_dat(dat_t d, bit to_home, int fault_id = -1);
  d.src = nid;
  if (to_home) d.tgt = env.cfg.home_nid;
  env.icn.send(CH_DAT, pack_dat(d), nid, d.tgt, to_home, fault_id, null);
endfunction

// ISSUE
function mhn_txn mhn_agent::issue(bit [6:0] op, bit [47:0] addr, mhn_req_opts o = null);
  mhn_txn t = new;
  req_t r;
  laddr_t l = line_of(addr);
  mhn_line x;
  if (o == null) o = new;
  t.slot = slot;
  t.op = op;
  t.addr = addr;
  t.line = l;
  t.tag = o.tag;
  t.txnid = alloc_txnid();
  t.issue_cycle = mhn_log::cycle;
  t.life_start = mhn_log::cycle;
  t.expect_reject = o.expect_reject;
  t.fault_class = o.fault_class;
  t.start_state = state(l);
  t.golden_lo = env.golden.version(l);
  t.atomic_bytes = o.atomic_bytes;
  t.cancel = o.cancel;

  r.tgt = env.cfg.home_nid;
  r.src = nid;
  r.txn = t.txnid;
  r.opcode = op;
  r.addr = addr;
  r.size = 3'd6;
  if (op_is_atomic(op)) begin
    int b = o.atomic_bytes;
    r.size = (b <= 1) ? 3'd0 : (b <= 2) ? 3'd1 : (b <= 4) ? 3'd2 : (b <= 8) ? 3'd3 :
        (b <= 16) ? 3'd4 : 3'd5;
  end
  r.memattr = op_nosnp(op) ? 4'b0000 : (4'd1 << `MHN_MA_CACHEABLE);
  r.snpattr = !op_nosnp(op);
  r.expcompack = op_compack_rule(op) == 2;
  r.allowretry = 1;
  if (o.stash_slot >= 0) begin
    r.stashnid = env.cfg.slot_nid[o.stash_slot];
    r.stashnidv = 1;
  end
  if (o.stash_nid_raw_valid) r.stashnid = o.stash_nid_raw;
  r.stashlpid = o.lpid;
  r.stashlpidv = o.lpid_valid;
  r.stashgrp = o.grp;
  if (o.expcompack >= 0) r.expcompack = o.expcompack[0];
  if (o.memattr >= 0) r.memattr = o.memattr[3:0];
  if (o.snpattr >= 0) r.snpattr = o.snpattr[0];
  if (o.size >= 0) r.size = o.size[2:0];
  if (o.allowretry >= 0) r.allowretry = o.allowretry[0];
  if (o.tgt >= 0) r.tgt = nid_t'(o.tgt);
  t.req = r;

  // write payload
  if (op_is_atomic(op)) begin
    bit [127:0] cmp = o.operand;
    if (o.operand_from_line) begin
      line_t lv = env.golden.last_value(l);
      cmp = 128'(lv >> (8 * int'(addr[5:0])));
    end
    atomic_fill(op, int'(addr[5:0]), o.atomic_bytes, cmp, o.swap, t.wdata, t.wbe);
    if (o.has_data) begin
      t.wdata = o.data;
      t.wbe = o.be;
    end
    t.wpoison = o.poison;
  end else if (op_is_noncopyback(op)) begin
    t.wdata = o.has_data ? o.data : rng.line();
    t.wbe = op_is_partial_write(op) ? o.be : '1;
    t.wpoison = o.poison;
  end
  if (o.expect_reject && o.fault_class != 0) begin
    t.fault_id = record_fault(o.fault_class, t.txnid, addr);
  end

  out[t.txnid] = t;
  if (caching) begin
    x = line(l);
    x.busy = t;
    // Evict drops the copy at once; the filter keeps us until it is done
    if (!t.expect_reject && op == `MHN_OP_EVICT) set_state(l, ST_I);
  end

  // Values an outside write may leave behind become legal at once
  if (!t.expect_reject) begin
    if (op_is_write_unique(op) || op_is_write_nosnp(op)) begin
      env.golden.writer_start(l, t.id, t.wdata, t.wbe, 0);
      t.golden_writer = 1;
    end else if (op_is_atomic(op)) begin
      env.golden.writer_start(l, t.id, t.wdata, t.wbe, 1);
      t.golden_writer = 1;
    end else if (op == `MHN_OP_MAKE_INVALID || op == `MHN_OP_READ_ONCE_MAKE_INV) begin
      env.golden.make_unknown(l, env.golden.poison_kept(l, '0));
    end
  end
  n_issued++;
  mhn_log::debug($sformatf("slot %0d issue %s", slot, t.describe()));
  send_req(t);
  return t;
endfunction

function void mhn_agent::send_req(mhn_txn t);
  t.sent = 1;
  t.any_response = 0;
  env.icn.send(CH_REQ, dat_flit_t'(pack_req(t.req)), nid, env.cfg.home_nid, 1, t.fault_id, t);
endfunction

function bit mhn_agent::idle();
  return out.num() == 0 && pulls.num() == 0;
endfunction

function void mhn_agent::tick();
  if (!active) return;

  while (late_due.size() != 0 && late_due[0] <= mhn_log::cycle) begin
    void'(late_due.pop_front());
    send_rsp_home(late_rsp.pop_front());
  end

  // resend retried requests that now hold a credit
  for (int i = 0; i < credit_wait.size() && !hold_credit; i++) begin
    mhn_txn t = credit_wait[i];
    if (pcrd[t.credit_type] > 0) begin
      pcrd[t.credit_type]--;
      credit_wait.delete(i);
      i--;
      t.waiting_credit = 0;
      t.req.allowretry = 0;
      t.req.pcrdtype = t.credit_type;
      t.retries++;
      t.life_start = mhn_log::cycle;
      spend_grant(t);
      send_req(t);
    end
  end

  if (hold_compack == 0)
    while (held_acks.size() != 0) begin
      mhn_txn t = held_acks.pop_front();
      send_compack(t);
    end
  if (hold_wdata == 0)
    while (held_wdata.size() != 0) begin
      mhn_txn t = held_wdata.pop_front();
      send_wdata(t);
    end
  while (late_wdata_due.size() != 0 && late_wdata_due[0] <= mhn_log::cycle) begin
    void'(late_wdata_due.pop_front());
    send_wdata(late_wdata.pop_front());
  end

  // snoops and CompAcks whose delay has run out
  while (snp_due.size() != 0 && snp_due[0] <= mhn_log::cycle) begin
    snp_t s = snp_wait.pop_front();
    void'(snp_due.pop_front());
    snp_port_cycle = snp_born.pop_front();
    if (!silent) take_snoop(s);
  end
  while (ack_due.size() != 0 && ack_due[0] <= mhn_log::cycle) begin
    mhn_txn t = ack_wait.pop_front();
    void'(ack_due.pop_front());
    t.ack_delayed = 1;
    send_compack(t);
  end

  check_life();
  if (flood) flood_tick();
  else if (!silent) begin
    if (env.cfg.tput_mode) tput_traffic();
    else random_traffic();
    inject_fault();
  end
endfunction

// The oldest unspent grant goes with the request resent now
function void mhn_agent::spend_grant(mhn_txn t);
  longint bound;
  if (grant_at.size() == 0 || t.retry_cycle < 0) return;
  t.grant_wait = grant_at.pop_front() - t.retry_cycle;
  if (t.grant_wait < 0) t.grant_wait = 0;
  bound = env.grant_bound(t.retry_rank);
  env.grants_checked++;
  if (t.grant_wait > env.max_grant_wait) env.max_grant_wait = t.grant_wait;
  if (t.grant_wait > bound) begin
    env.grant_late++;
    bad($sformatf("%s granted %0d cycles after its RetryAck, bound %0d with %0d waiting", t.describe(),
                  t.grant_wait, bound, t.retry_rank));
  end
endfunction

function void mhn_agent::check_life();
  if (dead) return;
  foreach (out[k]) begin
    // A resend is a new tracker entry, so its life starts again.
    int life = mhn_log::cycle - out[k].life_start;
    if (out[k].waiting_credit) begin
      // no PCrdGrant yet, and the bound has just run out
      if (pcrd[out[k].credit_type] == 0 && out[k].retry_cycle >= 0 &&
          mhn_log::cycle - out[k].retry_cycle == env.grant_bound(out[k].retry_rank) + 1) begin
        env.grant_late++;
        bad($sformatf("%s has no PCrdGrant %0d cycles after its RetryAck", out[k].describe(),
                      mhn_log::cycle - out[k].retry_cycle));
      end
      continue;
    end
    if (life > max_life_seen) max_life_seen = life;
    if (life == env.cfg.max_life + 1) bad($sformatf("%s still open after %0d cycles",
                                                     out[k].describe(), env.cfg.max_life));
  end
endfunction

// RECEIVE
function void mhn_agent::recv(mhn_flit f);
  if (!active) begin
    bad($sformatf("flit for an inactive node on channel %0d", f.ch));
    return;
  end
  if (silent) return;
  rx_port_cycle = f.born;
  case (f.ch)
    CH_RSP: recv_rsp(unpack_rsp(rsp_flit_t'(f.bits)));
    CH_SNP: recv_snp(unpack_snp(snp_flit_t'(f.bits)));
    CH_DAT: recv_dat(unpack_dat(f.bits), f.src);
    default: bad("REQ flit routed to a node");
  endcase
endfunction

function void mhn_agent::recv_rsp(rsp_t r);
  mhn_txn t;
  rx_rec_t rec;
  string opn = rsp_op_name(r.opcode);
  rec.cycle = mhn_log::cycle;
  rec.ch = CH_RSP;
  rec.opcode = r.opcode;
  rec.txn = r.txn;
  rec.src = r.src;
  rec.resp = r.resp;
  rec.resperr = r.resperr;
  if (r.src != env.cfg.home_nid) bad($sformatf("%s from %03h, not the home", opn, r.src));

  if (r.opcode == `MHN_RSP_PCRD_GRANT) begin
    note(rec);
    if (drop_next_grant) begin
      // fault: the grant is never used. Its expiry quarantines the node at
      // once and clears the credits it is owed, so every request waiting for
      // one is given up and the node leaves the checks.
      int id;
      drop_next_grant = 0;
      id = record_fault(`MHN_FC_CREDIT_UNUSED, 0, 0);
      env.faults[id].port_cycle = rx_port_cycle + env.credit_timeout + 1;
      env.faults[id].timer = 1;
      while (credit_wait.size() != 0) begin
        mhn_txn t = credit_wait.pop_front();
        out.delete(t.txnid);
        if (caching && lines.exists(t.line) && lines[t.line].busy == t) lines[t.line].busy = null;
        if (t.golden_writer) env.golden.writer_done(t.line, t.id, 0, t.wdata);
      end
      awaiting_release = 1;
      env.leave_checks(this);
      return;
    end
    pcrd[r.pcrdtype]++;
    grant_at.push_back(mhn_log::cycle);
    return;
  end
  if (r.opcode == `MHN_RSP_SNP_RESP || r.opcode == `MHN_RSP_COMP_ACK ||
      r.opcode == `MHN_RSP_SNP_RESP_FWDED) begin
    bad($sformatf("%s sent to a requester", opn));
    return;
  end
  if (!out.exists(r.txn)) begin
    bad($sformatf("%s TxnID %03h matches no outstanding request", opn, r.txn));
    return;
  end
  t = out[r.txn];
  rec.line = t.line;
  note(rec);
  if (!t.sent || t.waiting_credit) begin
    bad($sformatf("%s for %s while it waits for a credit", opn, t.describe()));
    return;
  end
  if (t.expect_reject && !t.any_response &&
      !(r.opcode == `MHN_RSP_COMP && r.resperr == `MHN_ERR_NDERR))
    bad($sformatf("malformed %s answered with %s", t.describe(), opn));

  case (r.opcode)
    `MHN_RSP_RETRY_ACK: begin
      if (t.any_response) bad($sformatf("RetryAck after another response for %s", t.describe()));
      if (!t.req.allowretry) bad($sformatf("RetryAck for credited %s", t.describe()));
      t.any_response = 1;
      t.waiting_credit = 1;
      t.credit_type = r.pcrdtype;
      n_retry++;
      credit_wait.push_back(t);
      t.retry_cycle = mhn_log::cycle;
      t.retry_rank = credit_wait.size();
      return;
    end

    `MHN_RSP_COMP: begin
      if (t.got_comp) bad($sformatf("second Comp for %s", t.describe()));
      // A first and only Comp with NDERR is a rejection: no state change
      if (!t.any_response && r.resperr == `MHN_ERR_NDERR) begin
        t.any_response = 1;
        t.got_comp = 1;
        t.comp_err = r.resperr;
        if (!t.expect_reject) bad($sformatf("%s rejected with NDERR", t.describe()));
        t.rejected = 1;
        n_rejected++;
        if (caching && t.op == `MHN_OP_EVICT) set_state(t.line, t.start_state);
        finish(t);
        return;
      end
      t.any_response = 1;
      t.got_comp = 1;
      t.comp_resp = r.resp;
      t.comp_err = r.resperr;
      t.comp_cycle = mhn_log::cycle;
      t.rdbid = r.dbid;
      t.home = r.src;
      if (op_is_read(t.op) && t.op != `MHN_OP_MAKE_READ_UNIQUE) begin
        bad($sformatf("Comp for read %s", t.describe()));
        return;
      end
      if (op_is_copyback(t.op)) begin
        bad($sformatf("Comp without DBID for %s", t.describe()));
        return;
      end
      if ((op_is_noncopyback(t.op)) && !t.got_dbid)
        bad($sformatf("Comp before DBIDResp for %s", t.describe()));
      if (op_is_atomic(t.op) && !op_is_atomic_store(t.op))
        bad($sformatf("Comp instead of CompData for %s", t.describe()));

      case (t.op)
        `MHN_OP_MAKE_READ_UNIQUE: begin
          cstate_e s = state(t.line);
          if (r.resp != `MHN_ST_UC && r.resp != `MHN_ST_UC_PD)
            bad($sformatf("MakeReadUnique Comp resp %s", resp_name(r.resp)));
          if (s == ST_SC && r.resp == `MHN_ST_UC) set_state(t.line, ST_UC);
          else if (s == ST_SC || s == ST_SD) set_state(t.line, ST_UD);
          else if (s == ST_I && r.resp == `MHN_ST_UC) set_state(t.line, ST_UCE);
          else bad($sformatf("dataless MakeReadUnique grant %s while in %s", resp_name(r.resp),
                             st_name(s)));
          if (st_unique(state(t.line)))
            env.golden.holder_value(t.line, line(t.line).data, '1, line(t.line).poison != 0 || dead);
          if (dead) env.golden.make_unknown(t.line, 1);
          send_compack(t);
        end
        `MHN_OP_CLEAN_UNIQUE: begin
          cstate_e s = state(t.line);
          if (r.resp != `MHN_ST_UC) bad($sformatf("CleanUnique Comp resp %s", resp_name(r.resp)));
          if (s == ST_SC) set_state(t.line, ST_UC);
          else if (s == ST_SD) set_state(t.line, ST_UD);
          else if (s == ST_I) set_state(t.line, ST_UCE);
          else bad($sformatf("CleanUnique Comp while in %s", st_name(s)));
          if (state(t.line) == ST_UC || state(t.line) == ST_UD)
            env.golden.holder_value(t.line, line(t.line).data, '1, line(t.line).poison != 0 || dead);
          if (dead) env.golden.make_unknown(t.line, 1);
          send_compack(t);
        end
        `MHN_OP_MAKE_UNIQUE: begin
          if (r.resp != `MHN_ST_UC) bad($sformatf("MakeUnique Comp resp %s", resp_name(r.resp)));
          // The requester writes the whole line
          set_state(t.line, ST_UCE);
          store(t.line, rng.line(), '1);
          send_compack(t);
        end
        default: begin
          if (r.resp != `MHN_ST_I) bad($sformatf("%s Comp resp %s", t.describe(),
                                                resp_name(r.resp)));
        end
      endcase
    end

    `MHN_RSP_COMP_DBID_RESP, `MHN_RSP_DBID_RESP: begin
      bit with_comp = r.opcode == `MHN_RSP_COMP_DBID_RESP;
      if (t.got_dbid) bad($sformatf("second DBID for %s", t.describe()));
      if (!(op_is_copyback(t.op) || op_is_noncopyback(t.op)))
        bad($sformatf("%s for %s", opn, t.describe()));
      if (op_is_copyback(t.op) && !with_comp) bad($sformatf("DBIDResp for %s", t.describe()));
      if (op_is_noncopyback(t.op) && with_comp) bad($sformatf("CompDBIDResp for %s", t.describe()));
      if (with_comp && t.got_comp) bad($sformatf("second Comp for %s", t.describe()));
      t.any_response = 1;
      t.got_dbid = 1;
      t.dbid_cycle = mhn_log::cycle;
      t.dbid = r.dbid;
      t.dbid_err = r.resperr;
      t.home = r.src;
      if (with_comp) begin
        t.got_comp = 1;
        t.comp_err = r.resperr;
      end
      if (hold_wdata) held_wdata.push_back(t);
      else if (wdata_delay > 0) begin
        late_wdata.push_back(t);
        late_wdata_due.push_back(mhn_log::cycle + wdata_delay);
      end else send_wdata(t);
    end

    `MHN_RSP_READ_RECEIPT: bad($sformatf("ReadReceipt for %s, the slice never sends it",
                                         t.describe()));

    `MHN_RSP_STASH_DONE: begin
      if (!op_is_stash_sep(t.op)) bad($sformatf("StashDone for %s", t.describe()));
      if (t.got_stashdone) bad($sformatf("second StashDone for %s", t.describe()));
      if (r.grp != t.req.stashgrp)
        bad($sformatf("StashDone group %02h, request had %02h", r.grp, t.req.stashgrp));
      t.any_response = 1;
      t.got_stashdone = 1;
    end

    `MHN_RSP_PERSIST: begin
      if (t.op != `MHN_OP_CLEAN_SHARED_PERSIST_SEP) bad($sformatf("Persist for %s", t.describe()));
      if (t.got_persist) bad($sformatf("second Persist for %s", t.describe()));
      if (r.grp != t.req.stashgrp)
        bad($sformatf("Persist group %02h, request had %02h", r.grp, t.req.stashgrp));
      t.any_response = 1;
      t.got_persist = 1;
      t.persist_err = r.resperr;
      t.persist_cycle = mhn_log::cycle;
    end

    default: bad($sformatf("unknown RSP opcode %0h", r.opcode));
  endcase
  finish(t);
endfunction

function void mhn_agent::recv_dat(dat_t d, nid_t from);
  rx_rec_t rec;
  rec.cycle = mhn_log::cycle;
  rec.ch = CH_DAT;
  rec.opcode = d.opcode;
  rec.txn = d.txn;
  rec.src = d.src;
  rec.resp = d.resp;
  rec.resperr = d.resperr;
  if (d.opcode != `MHN_DAT_COMP_DATA) begin
    note(rec);
    bad($sformatf("%s sent to a requester", dat_op_name(d.opcode)));
    return;
  end
  if (from != d.src) bad($sformatf("CompData SrcID %03h but sent by %03h", d.src, from));
  if (out.exists(d.txn)) begin
    rec.line = out[d.txn].line;
    note(rec);
    recv_comp_data(out[d.txn], d);
    return;
  end
  if (pulls.exists(d.txn)) begin
    rec.line = pulls[d.txn].line;
    note(rec);
    pull_data(d.txn, d);
    return;
  end
  note(rec);
  bad($sformatf("CompData TxnID %03h from %03h matches no request or DataPull", d.txn, d.src));
endfunction

function void mhn_agent::recv_comp_data(mhn_txn t, dat_t d);
  bit first = t.beats == 0;
  if (!t.sent || t.waiting_credit) begin
    bad($sformatf("CompData for %s before it was accepted", t.describe()));
    return;
  end
  if (!(op_is_read(t.op) || op_is_atomic(t.op) && !op_is_atomic_store(t.op))) begin
    bad($sformatf("CompData for %s", t.describe()));
    return;
  end
  if (t.beats[d.dataid]) begin
    bad($sformatf("CompData beat %0d twice for %s", d.dataid, t.describe()));
    return;
  end
  // RespErr is per beat, so only the other fields must agree
  if (!first) begin
    if (d.resp != t.rresp || d.src != t.rsrc || d.dbid != t.rdbid || d.homenid != t.home)
      bad($sformatf("CompData beats of %s disagree in Resp, SrcID, DBID or HomeNID", t.describe()));
  end
  if (t.expect_reject && first) bad($sformatf("malformed %s answered with CompData", t.describe()));
  t.any_response = 1;
  t.beats[d.dataid] = 1;
  t.rresp = d.resp;
  if (first || d.resperr != `MHN_ERR_OK) t.rresperr = d.resperr;
  t.rresperr_beat[d.dataid] = d.resperr;
  t.rsrc = d.src;
  t.rdbid = d.dbid;
  t.home = (d.src == env.cfg.home_nid) ? d.src : d.homenid;
  if (d.be != '1) bad($sformatf("CompData beat %0d of %s has byte enables %08h", d.dataid,
                                t.describe(), d.be));
  t.rdata[d.dataid*256+:256] = d.data;
  t.rbe[d.dataid*32+:32] = d.be;
  t.rpoison[d.dataid*4+:4] = d.poison;
  if (d.src != env.cfg.home_nid && d.homenid != env.cfg.home_nid)
    bad($sformatf("forwarded CompData HomeNID %03h", d.homenid));
  if (t.beats == 2'b11) read_done(t);
endfunction

// Both beats are in: check the grant, update the line, acknowledge
function void mhn_agent::read_done(mhn_txn t);
  bit fwd = t.rsrc != env.cfg.home_nid;
  bit [2:0] rs = t.rresp;
  bit legal = 0;
  string why;

  if (fwd) begin
    mhn_agent owner = env.agent_by_nid(t.rsrc);
    if (owner == null || !owner.caching)
      bad($sformatf("forwarded CompData for %s from %03h, not a caching node", t.describe(),
                    t.rsrc));
    if (t.op == `MHN_OP_READ_NO_SNP || t.op == `MHN_OP_READ_ONCE_CLEAN_INV ||
        t.op == `MHN_OP_READ_ONCE_MAKE_INV || op_is_atomic(t.op))
      bad($sformatf("%s served by forwarded data", t.describe()));
    if (owner != null && !owner.trusted)
      bad($sformatf("%s forwarded by untrusted node %03h", t.describe(), t.rsrc));
  end

  case (t.op)
    `MHN_OP_READ_NO_SNP, `MHN_OP_READ_ONCE, `MHN_OP_READ_ONCE_CLEAN_INV,
    `MHN_OP_READ_ONCE_MAKE_INV:
    legal = rs == `MHN_ST_I;
    `MHN_OP_READ_CLEAN, `MHN_OP_READ_NOT_SHARED_DIRTY, `MHN_OP_READ_SHARED:
    legal = rs == `MHN_ST_SC || rs == `MHN_ST_UC && trusted;
    `MHN_OP_READ_UNIQUE, `MHN_OP_MAKE_READ_UNIQUE:
    legal = rs == `MHN_ST_UC || rs == `MHN_ST_UC_PD;
    `MHN_OP_READ_PREFER_UNIQUE:
    legal = rs == `MHN_ST_SC || rs == `MHN_ST_UC || rs == `MHN_ST_UC_PD;
    default: legal = rs == `MHN_ST_I;
  endcase
  if (fwd && rs == `MHN_ST_UC_PD && !(t.op == `MHN_OP_READ_UNIQUE ||
                                      t.op == `MHN_OP_MAKE_READ_UNIQUE ||
                                      t.op == `MHN_OP_READ_PREFER_UNIQUE))
    legal = 0;
  if (!legal) bad($sformatf("%s granted %s", t.describe(), resp_name(rs)));

  // data against the line history
  if (t.rresperr == `MHN_ERR_OK && !t.no_data_check && !op_is_atomic(t.op)) begin
    why = env.golden.check_read(t.line, t.golden_lo, t.rdata, '1, t.rpoison, t.poison_expected);
    if (why != "") bad($sformatf("%s data: %s", t.describe(), why));
  end

  // Data with an error is not kept unless it carries the dirty line
  if (caching && op_is_alloc_read(t.op) &&
      (t.rresperr == `MHN_ERR_OK || t.rresperr == `MHN_ERR_EXOK || rs == `MHN_ST_UC_PD)) begin
    cstate_e ns = ST_SC;
    cstate_e cur = state(t.line);
    if (rs == `MHN_ST_UC) ns = ST_UC;
    else if (rs == `MHN_ST_UC_PD) ns = ST_UD;
    else if (rs == `MHN_ST_SD_PD) ns = ST_SD;
    if (cur != ST_I && !(t.op == `MHN_OP_MAKE_READ_UNIQUE || t.op == `MHN_OP_READ_UNIQUE))
      bad($sformatf("%s data arrived while the line is %s", t.describe(), st_name(cur)));
    // A dirty copy the requester kept through MakeReadUnique stays dirty
    if (cur == ST_SD && ns == ST_UC) ns = ST_UD;
    if (env.cfg.tput_mode && cur == ST_I) make_room();
    line(t.line).data = t.rdata;
    line(t.line).poison = t.rpoison;
    if (ns == ST_SC && cur == ST_I) line(t.line).was_owner = 0;
    if (st_unique(ns)) env.golden.holder_value(t.line, t.rdata, '1, t.rpoison != 0 || dead);
    set_state(t.line, ns);
  end
  send_compack(t);
  finish(t);
endfunction

function void mhn_agent::send_compack(mhn_txn t);
  rsp_t r;
  int kind;
  if (!t.req.expcompack) return;
  if (t.compack_sent) return;
  if (env.cfg.compack_delay > 0 && !t.ack_delayed) begin
    ack_wait.push_back(t);
    ack_due.push_back(mhn_log::cycle + env.cfg.compack_delay);
    return;
  end
  if (hold_compack) begin
    held_acks.push_back(t);
    return;
  end
  r.opcode = `MHN_RSP_COMP_ACK;
  r.txn = t.rdbid;
  t.compack_sent = 1;
  send_rsp_home(r);
  if (env.fault_hook(this, F_DUP_COMPACK) ||
      msg_fault((1 << F_DUP_COMPACK) | (1 << F_UNEXP_RSP), kind)) begin
    int id = record_fault(`MHN_FC_DUP_COMPACK, r.txn, t.addr);
    send_rsp_home(r, id);
  end
  finish(t);
endfunction

function void mhn_agent::send_wdata(mhn_txn t);
  dat_t d;
  line_t v;
  bemask_t be;
  poison_t pz = 0;
  bit [2:0] resp = 0;
  if (t.data_sent) return;
  if (op_is_copyback(t.op)) begin
    cstate_e s = state(t.line);
    mhn_line x = line(t.line);
    d.opcode = `MHN_DAT_COPY_BACK_WR_DATA;
    v = x.data;
    be = x.valid;
    pz = x.poison;
    case (t.op)
      `MHN_OP_WRITE_BACK_FULL:
      resp = (s == ST_UD) ? `MHN_ST_UC_PD : (s == ST_SD) ? `MHN_ST_SD_PD : (s == ST_UC) ?
          `MHN_ST_UC : (s == ST_SC) ? `MHN_ST_SC : `MHN_ST_I;
      `MHN_OP_WRITE_BACK_PTL: resp = (s == ST_UDP || s == ST_UD) ? `MHN_ST_UC_PD : `MHN_ST_I;
      `MHN_OP_WRITE_CLEAN_FULL:
      resp = (s == ST_UD) ? `MHN_ST_UC_PD : (s == ST_SD) ? `MHN_ST_SD_PD : `MHN_ST_I;
      default: resp = (s == ST_UC) ? `MHN_ST_UC : `MHN_ST_I;
    endcase
    if (resp == `MHN_ST_I) be = keep_be_on_i ? '1 : '0;
    t.wresp = resp;
    t.wdata = v;
    t.wbe = be;
    // The line leaves the cache when its data goes, except WriteClean
    if (t.op == `MHN_OP_WRITE_CLEAN_FULL) begin
      if (s == ST_UD) set_state(t.line, ST_UC);
      else if (s == ST_SD) set_state(t.line, ST_SC);
    end else set_state(t.line, ST_I);
    if (t.cancel) bad("WriteDataCancel asked for a copy-back");
  end else begin
    d.opcode = t.cancel ? `MHN_DAT_WRITE_DATA_CANCEL : `MHN_DAT_NON_COPY_BACK_WR_DATA;
    v = t.wdata;
    be = t.cancel ? '0 : t.wbe;
    pz = t.wpoison;
  end
  t.data_sent = 1;
  for (int b = 0; b < 2; b++) begin
    // an atomic sends the one beat that holds its operand
    if (op_is_atomic(t.op) && b != int'(t.addr[5])) continue;
    d.tgt = t.home;
    d.txn = t.dbid;
    d.resp = resp;
    d.resperr = 0;
    d.dataid = b[0];
    d.be = be[b*32+:32];
    d.data = v[b*256+:256];
    d.poison = pz[b*4+:4];
    d.homenid = 0;
    d.dbid = 0;
    send_dat(d, 1);
  end
  finish(t);
endfunction

function void mhn_agent::store(laddr_t l, line_t v, bemask_t be);
  mhn_line x = line(l);
  cstate_e s = x.st;
  if (!st_unique(s)) begin
    bad($sformatf("store to line %011h in %s", l, st_name(s)));
    return;
  end
  x.data = merge_bytes(x.data, v, be);
  x.valid |= be;
  for (int c = 0; c < 8; c++) if (be[c*8+:8] == 8'hFF) x.poison[c] = 0;
  if (s == ST_UC || s == ST_UD) set_state(l, ST_UD);
  else set_state(l, x.valid == '1 ? ST_UD : ST_UDP);
  x.valid = (x.st == ST_UD) ? '1 : x.valid;
  stores++;
  env.golden.holder_value(l, x.data, x.valid, x.poison != 0 || dead);
endfunction

// Closes a request when every message it expects has come and gone
function void mhn_agent::finish(mhn_txn t);
  bit fin = 0;
  if (t.done) return;
  if (t.rejected) fin = 1;
  else if (op_is_read(t.op)) begin
    bit data_ok = t.beats == 2'b11 || t.op == `MHN_OP_MAKE_READ_UNIQUE && t.got_comp;
    fin = data_ok && (!t.req.expcompack || t.compack_sent);
  end else if (t.op == `MHN_OP_CLEAN_UNIQUE || t.op == `MHN_OP_MAKE_UNIQUE)
    fin = t.got_comp && t.compack_sent;
  else if (t.op == `MHN_OP_EVICT || op_is_cmo(t.op) && !op_is_persist(t.op))
    fin = t.got_comp;
  else if (t.op == `MHN_OP_CLEAN_SHARED_PERSIST) fin = t.got_comp;
  else if (t.op == `MHN_OP_CLEAN_SHARED_PERSIST_SEP) fin = t.got_comp && t.got_persist;
  else if (op_is_stash_once(t.op)) fin = t.got_comp && (!op_is_stash_sep(t.op) || t.got_stashdone);
  else if (op_is_copyback(t.op)) fin = t.got_comp && t.data_sent;
  else if (op_is_write_unique(t.op) || op_is_write_nosnp(t.op))
    fin = t.got_comp && t.got_dbid && t.data_sent;
  else if (op_is_atomic_store(t.op)) fin = t.got_comp && t.got_dbid && t.data_sent;
  else if (op_is_atomic(t.op)) fin = t.beats == 2'b11 && t.got_dbid && t.data_sent;
  else fin = t.got_comp;
  if (!fin) return;

  t.done = 1;
  t.done_cycle = mhn_log::cycle;
  out.delete(t.txnid);
  n_done++;
  if (caching && lines.exists(t.line) && lines[t.line].busy == t) lines[t.line].busy = null;
  if (t.golden_writer) begin
    bit applied = !t.rejected && !t.cancel && (t.got_comp && t.comp_err == `MHN_ERR_OK ||
                                  op_is_atomic(t.op) && !op_is_atomic_store(t.op) &&
                                  t.rresperr == `MHN_ERR_OK);
    if (op_is_atomic(t.op)) env.atomic_done(this, t, applied);
    else env.golden.writer_done(t.line, t.id, applied, t.wdata);
  end
  if (!t.rejected && (t.op == `MHN_OP_MAKE_INVALID || t.op == `MHN_OP_READ_ONCE_MAKE_INV))
    env.golden.make_unknown(t.line, env.golden.poison_kept(t.line, '0));
  if (keep_finished) finished.push_back(t);
  if (finished.size() > 4000) finished.delete(0);
  mhn_log::debug($sformatf("slot %0d done %s%s comp_err %0d be %016h", slot, t.describe(),
                           t.cancel ? " cancelled" : "", t.comp_err, t.wbe));
endfunction

function void mhn_agent::pull_data(txn_t key, dat_t d);
  mhn_pull p = pulls[key];
  cstate_e ns;
  rsp_t r;
  // the implicit read of a pull may be served by a trusted owner
  if (d.src != env.cfg.home_nid) begin
    mhn_agent owner = env.agent_by_nid(d.src);
    if (owner == null || !owner.caching || !owner.trusted)
      bad($sformatf("DataPull CompData from %03h, neither the home nor a trusted owner", d.src));
    if (d.homenid != env.cfg.home_nid) bad("forwarded DataPull CompData with a wrong HomeNID");
  end
  if (d.be != '1) bad("DataPull CompData with partial byte enables");
  if (p.beats[d.dataid]) begin
    bad("DataPull CompData beat twice");
    return;
  end
  p.beats[d.dataid] = 1;
  if (d.resperr != `MHN_ERR_OK) p.resperr = d.resperr;
  p.data[d.dataid*256+:256] = d.data;
  p.poison[d.dataid*4+:4] = d.poison;
  if (p.beats != 2'b11) return;

  if (p.write_stash) begin
    if (d.resp != `MHN_ST_UC_PD) bad($sformatf("WriteUnique stash pull granted %s",
                                              resp_name(d.resp)));
  end else if (p.unique_snoop) begin
    if (d.resp != `MHN_ST_UC && d.resp != `MHN_ST_UC_PD)
      bad($sformatf("StashUnique pull granted %s", resp_name(d.resp)));
  end else if (d.resp != `MHN_ST_SC && !(d.resp == `MHN_ST_UC && trusted))
    bad($sformatf("StashShared pull granted %s", resp_name(d.resp)));
  ns = d.resp == `MHN_ST_UC_PD ? ST_UD : d.resp == `MHN_ST_UC ? ST_UC : ST_SC;
  if (state(p.line) != ST_I) bad($sformatf("DataPull data while the line is %s",
                                           st_name(state(p.line))));
  // Data with an error is not kept unless it carries the dirty line
  if (p.resperr == `MHN_ERR_OK || d.resp == `MHN_ST_UC_PD) begin
    if (p.resperr == `MHN_ERR_OK) begin
      string why = env.golden.check_read(p.line, p.golden_lo, p.data, '1, p.poison, 0);
      if (why != "") bad($sformatf("DataPull data for %011h: %s", p.line, why));
    end
    line(p.line).data = p.data;
    line(p.line).poison = p.poison;
    if (st_unique(ns)) env.golden.holder_value(p.line, p.data, '1, p.poison != 0 || dead);
    set_state(p.line, ns);
    // bytes of a failed fill read are not the line's
    if (p.resperr != `MHN_ERR_OK) env.golden.make_unknown(p.line, 1);
  end
  line(p.line).pull_pending = 0;
  r.opcode = `MHN_RSP_COMP_ACK;
  r.txn = d.dbid;
  if (hold_pull_ack) held_pull_acks.push_back(r);
  else send_rsp_home(r);
  pulls.delete(key);
  mhn_log::debug($sformatf("slot %0d pull of %011h done, %s", slot, p.line, st_name(ns)));
endfunction
