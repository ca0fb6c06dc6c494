// TEST SUPPORT
// Helpers the tests share. They run as class methods so that the simulator
// keeps one copy of each, and they reach the clock, APB and reset through
// the top module's processes.
class mhn_test_base;
  mhn_env env;
  mhn_cfg cfg;
  string test_name;
  int n_checks;

  function new(mhn_cfg c);
    cfg = c;
  endfunction

function void check(bit ok, string what);
  n_checks++;
  if (!ok) mhn_log::error({"check failed: ", what});
  else mhn_log::debug({"check ok: ", what});
endfunction

// Stimulus and checks run between clock edges, after the models have
// updated, so they never race with the edge.
task step(int n = 1);
  repeat (n) @(tb_negedge);
endtask


// APB4
task apb_wait(mhn_apb_req r);
  int n = 0;
  while (!r.done && n < 200) begin
    step(1);
    n++;
  end
  if (!r.done) mhn_log::error($sformatf("APB access to %03h never completed", r.addr));
endtask

task apb_access(bit write, bit [11:0] addr, bit [31:0] wdata, output bit [31:0] rdata,
                output bit slverr);
  mhn_apb_req r = new;
  r.write = write;
  r.addr = addr;
  r.wdata = wdata;
  apb_queue.push_back(r);
  apb_wait(r);
  rdata = r.rdata;
  slverr = r.slverr;
endtask

task apb_write(bit [11:0] addr, bit [31:0] data);
  bit [31:0] r;
  bit e;
  if (addr == `MHN_REG_CREDIT_TIMEOUT) env.credit_timeout = (data < 16) ? 16 : (data > 1024) ? 1024 : int'(data);
  apb_access(1, addr, data, r, e);
  if (e) mhn_log::error($sformatf("APB write to %03h got PSLVERR", addr));
endtask

task apb_read(bit [11:0] addr, output bit [31:0] data);
  bit e;
  apb_access(0, addr, 0, data, e);
  if (e) mhn_log::error($sformatf("APB read of %03h got PSLVERR", addr));
endtask

// RESET AND BRING-UP
// rst_n is low for n rising edges. An APB transfer given as first is held
// until the reset ends, so its setup phase is the first cycle after it.
task do_reset(int n = 8, mhn_apb_req first = null);
  reset_request = n;
  if (first != null) apb_queue.push_back(first);
  while (reset_request != 0) step(1);
  step(1);
  env.credit_timeout = `MHN_TO_CREDIT_DEFAULT;
endtask

function bit [31:0] node_word(int slot);
  bit [31:0] w = 0;
  mhn_agent a = env.agents[slot];
  w[`MHN_NODE_NID] = a.nid;
  w[`MHN_NODE_VALID] = a.active;
  w[`MHN_NODE_TRUSTED] = a.trusted;
  return w;
endfunction

task program_nodes();
  for (int i = 0; i < 32; i++) if (env.agents[i].active) apb_write(`MHN_REG_NODE + 12'(4 * i), node_word(i));
endtask

// Waits for the first REQ credit after reset
task wait_credits(int limit = 2000);
  int n = 0;
  while (env.icn.first_credit_cycle[CH_REQ] < 0 && n < limit) begin
    step(1);
    n++;
  end
  check(env.icn.first_credit_cycle[CH_REQ] >= 0, "REQ credits granted after reset");
endtask

task bring_up();
  do_reset(8);
  program_nodes();
  wait_credits();
  step(4);
endtask

// WAITING
task wait_done(mhn_txn t, int limit = 5000);
  int n = 0;
  while (!t.done && n < limit) begin
    step(1);
    n++;
  end
  if (!t.done) mhn_log::error($sformatf("slot %0d %s not complete after %0d cycles", t.slot,
                                        t.describe(), limit));
endtask

// Waits until every agent, the interconnect and the memory are idle for a while
task wait_quiet(int limit = 20000, int settle = 64);
  int n = 0;
  int calm = 0;
  while (calm < settle && n < limit) begin
    step(1);
    n++;
    if (env.all_idle()) calm++;
    else calm = 0;
  end
  if (calm < settle) begin
    mhn_log::error($sformatf("traffic did not drain within %0d cycles (%0d requests open)", limit,
                             env.outstanding()));
    foreach (env.agents[i])
      foreach (env.agents[i].out[k])
        mhn_log::info($sformatf("  slot %0d open: %s sent@%0d%s", i, env.agents[i].out[k].describe(),
                                env.agents[i].out[k].sent_cycle,
                                env.agents[i].out[k].waiting_credit ?
                                $sformatf(", waiting for a PCrdGrant since its RetryAck at %0d",
                                          env.agents[i].out[k].retry_cycle) : ""));
  end
endtask

// Every caching agent gives up its lines, dirty ones by writeback
task flush_caches(int limit = 20000);
  for (int round = 0; round < 3; round++) begin
    foreach (env.agents[i]) begin
      mhn_agent a = env.agents[i];
      if (!a.active || !a.caching || a.dead) continue;
      foreach (a.lines[l]) if (a.lines[l].st != ST_I && a.lines[l].busy == null) a.flush_line(l);
    end
    wait_quiet(limit);
  end
endtask

task drain(int limit = 20000);
  env.traffic_on = 0;
  wait_quiet(limit);
  flush_caches(limit);
endtask

// After a drain memory must hold the newest value of every known byte
function void check_memory();
  int bad_lines = 0;
  foreach (env.golden.h[l]) begin
    line_t m = env.mem.read_line(l);
    poison_t pz = env.mem.read_poison(l);
    line_t g = env.golden.last_value(l);
    bemask_t k = env.golden.last_known(l);
    mhn_line_hist x = env.golden.h[l];
    for (int b = 0; b < 64; b++) begin
      if (k[b] && !pz[b/8] && m[b*8+:8] != g[b*8+:8]) begin
        if (bad_lines < 8)
          mhn_log::error($sformatf("memory line %011h byte %0d is %02h, expected %02h", l, b,
                                   m[b*8+:8], g[b*8+:8]));
        bad_lines++;
        break;
      end
    end
    if (pz != 0 && !x.poison_ok[x.poison_ok.size()-1] && k != 0)
      mhn_log::error($sformatf("memory line %011h poisoned (%02h) with no cause", l, pz));
  end
  check(bad_lines == 0, $sformatf("memory holds the newest data of %0d lines", env.golden.h.num()));
endfunction

// Every agent's requests completed within the tracker-life bound
function void check_lives();
  int worst = 0;
  foreach (env.agents[i]) if (env.agents[i].max_life_seen > worst) worst = env.agents[i].max_life_seen;
  mhn_log::info($sformatf("longest request life %0d cycles", worst));
  check(worst <= cfg.max_life, $sformatf("every request completed within %0d cycles", cfg.max_life));
endfunction

// Every retried request of a node still in the checks was granted within the bound
function void check_grants();
  int waiting = 0;
  foreach (env.agents[i]) if (!env.agents[i].dead) waiting += env.agents[i].credit_wait.size();
  mhn_log::info($sformatf("%0d PCrdGrants measured, longest wait from RetryAck %0d cycles, bound %0d for the first waiting",
                          env.grants_checked, env.max_grant_wait, env.grant_bound(1)));
  check(env.grant_late == 0, $sformatf("every retried request granted within the bound (%0d late)", env.grant_late));
  check(waiting == 0, $sformatf("no retried request left without its PCrdGrant (%0d waiting)", waiting));
endfunction

// DIRECTED HELPERS
function mhn_req_opts opts();
  mhn_req_opts o = new;
  return o;
endfunction

function laddr_t fresh_line();
  env.add_lines(1, 0);
  return env.coh_lines[env.coh_lines.size()-1];
endfunction

function laddr_t fresh_nosnp_line();
  env.add_lines(1, 1);
  return env.nosnp_lines[env.nosnp_lines.size()-1];
endfunction

task req(input int slot, input bit [6:0] op, input laddr_t l, output mhn_txn t,
                   input mhn_req_opts o = null, input int limit = 5000);
  t = env.agents[slot].issue(op, pa_of(l), o);
  wait_done(t, limit);
endtask

// Brings a line into a state at one agent through real transactions
task make_state(int slot, laddr_t l, cstate_e s);
  mhn_txn t;
  mhn_agent a = env.agents[slot];
  case (s)
    ST_SC: req(slot, `MHN_OP_READ_SHARED, l, t);
    ST_UC: req(slot, `MHN_OP_READ_UNIQUE, l, t);
    ST_UD: begin
      req(slot, `MHN_OP_READ_UNIQUE, l, t);
      if (st_unique(a.state(l))) a.store(l, env.rng.line(), '1);
    end
    default: ;
  endcase
  check(a.state(l) == s || s == ST_SC && a.state(l) == ST_UC,
        $sformatf("slot %0d holds line %011h in %s (has %s)", slot, l, st_name(s),
                  st_name(a.state(l))));
endtask

function int snoops_seen(int slot, int opcode, laddr_t l, int since);
  int n = 0;
  foreach (env.agents[slot].rx[i]) begin
    rx_rec_t r = env.agents[slot].rx[i];
    if (r.ch == CH_SNP && r.line == l && r.cycle >= since && (opcode < 0 || r.opcode == opcode)) n++;
  end
  return n;
endfunction

function int any_snoops(laddr_t l, int since);
  int n = 0;
  for (int s = 0; s < 16; s++) n += snoops_seen(s, -1, l, since);
  return n;
endfunction

function int rx_count(int slot, chan_e ch, int opcode, int since);
  int n = 0;
  foreach (env.agents[slot].rx[i]) begin
    rx_rec_t r = env.agents[slot].rx[i];
    if (r.ch == ch && r.opcode == opcode && r.cycle >= since) n++;
  end
  return n;
endfunction
endclass
