// PERSIST TESTS
class mhn_tests_persist extends mhn_tests_contain;
  function new(mhn_cfg c);
    super.new(c);
  endfunction

// KNOBS PER TEST
function void configure_test(string name);
  super.configure_test(name);
endfunction

// DISPATCH
task run_test(string name);
  case (name)
    "persist_after_atomic": test_persist_after_atomic();
    default: super.run_test(name);
  endcase
endtask

// PERSIST BEHIND AN ATOMIC
// The owner holds the line dirty, in part or whole, and a partial line makes
// the AtomicCompare read memory under the snoop data. A compare that does
// not match, or whose memory read fails, still posts the dirty snoop data as
// it came. The persist CMO arrives while the atomic is in progress and takes
// the line after it, so it waits for the B of the atomic's write, which we
// hold for a while.
task persist_behind_atomic(string what, bit match, bit between, bit sep, bit whole, bit rd_err, int gap);
  mhn_txn t;
  mhn_txn ta;
  mhn_txn tm;
  mhn_txn tc;
  mhn_txn tp;
  mhn_req_opts o;
  laddr_t l = fresh_line();
  line_t d = env.rng.line();
  line_t mem_old;
  line_t old_line;
  bemask_t dirty = whole ? '1 : byte_range_mask(12, 21);
  bit [63:0] target;
  bit [63:0] swap_value = 64'h0123_4567_89AB_CDEF;
  line_t swapped;
  int n0;
  int b_last = -1;
  int resp_cycle;

  // dirty owner
  req(1, `MHN_OP_CLEAN_UNIQUE, l, t);
  env.agents[1].store(l, d, dirty);
  check(env.agents[1].state(l) == (whole ? ST_UD : ST_UDP), {what, ": setup leaves the owner dirty"});
  mem_old = mem_line(l);
  old_line = merge_bytes(mem_old, d, dirty);
  target = old_line[16*8+:64];
  swapped = old_line;
  swapped[16*8+:64] = swap_value;
  n0 = env.mem.wr_log.size();
  env.mem.hold_b[l] = 1;
  if (rd_err) env.mem.rd_err_once[l] = 2'b10;

  // atomic, then the persist CMO while it is in progress
  o = opts();
  o.atomic_bytes = 16;
  o.operand = 128'(match ? target : ~target);
  o.swap = 128'(swap_value);
  ta = env.agents[16].issue(`MHN_OP_ATOMIC_COMPARE, pa_of(l) + 48'd16, o);
  step(2);
  if (between) begin
    tm = env.agents[17].issue(`MHN_OP_MAKE_INVALID, pa_of(l));
    step(4);
    tc = env.agents[17].issue(`MHN_OP_CLEAN_INVALID, pa_of(l));
  end
  step(gap);
  o = opts();
  o.grp = 8'h5A;
  tp = env.agents[17].issue(sep ? `MHN_OP_CLEAN_SHARED_PERSIST_SEP : `MHN_OP_CLEAN_SHARED_PERSIST, pa_of(l), o);
  step(300);

  // held B: the persist response must not have gone out
  check(ta.done && !ta.rejected, {what, ": AtomicCompare completes while the B is held"});
  if (rd_err) check(ta.rresperr == `MHN_ERR_DERR, {what, ": AtomicCompare answers DERR"});
  else expect_data(ta, old_line, {what, ": AtomicCompare returns the dirty line"});
  check(env.mem.writes_to(l) != 0, {what, ": the atomic's line was written to AXI while the B is held"});
  check(sep ? (tp.got_comp && !tp.got_persist) : !tp.got_comp,
        {what, ": the persist response waits for the B of the atomic's write"});
  env.mem.hold_b.delete(l);
  wait_done(tp);
  if (between) begin
    wait_done(tm);
    wait_done(tc);
  end
  mem_settle();

  // every write of the line has its B before the persist response
  for (int i = n0; i < env.mem.wr_log.size(); i++)
    if (env.mem.wr_log[i].addr[47:6] == l && env.mem.wr_log[i].b_cycle > b_last)
      b_last = env.mem.wr_log[i].b_cycle;
  resp_cycle = sep ? tp.persist_cycle : tp.comp_cycle;
  check(tp.done && b_last >= 0 && resp_cycle > b_last,
        $sformatf("%s: persist response in cycle %0d after the last B of the line (cycle %0d)", what, resp_cycle,
                  b_last));
  check((sep ? tp.persist_err : tp.comp_err) == `MHN_ERR_OK, {what, ": persist response OK"});
  if (match && !rd_err) check(mem_line(l) == swapped, {what, ": memory holds the swap value over the dirty bytes"});
  else check(mem_line(l) == old_line, {what, ": memory holds the dirty bytes"});
endtask

task test_persist_after_atomic();
  bring_up();
  for (int k = 0; k < 8; k++) begin
    bit match = k[0];
    bit between = k[1];
    bit sep = k[2];
    string what = "CleanSharedPersist";
    if (sep) what = {what, "Sep"};
    if (match) what = {what, " after an AtomicCompare match"};
    else what = {what, " after an AtomicCompare miss"};
    if (between) what = {what, ", MakeInvalid and CleanInvalid"};
    persist_behind_atomic(what, match, between, sep, 0, 0, 2);
  end

  // whole dirty line
  persist_behind_atomic("CleanSharedPersist after an AtomicCompare miss over a whole dirty line", 0, 0, 0, 1, 0, 2);
  persist_behind_atomic("CleanSharedPersistSep after an AtomicCompare miss over a whole dirty line", 0, 0, 1, 1, 0,
                        2);

  // memory read error under the dirty bytes
  persist_behind_atomic("CleanSharedPersistSep after an AtomicCompare whose memory read fails", 1, 0, 1, 0, 1, 2);

  // arrival swept over the atomic
  for (int gap = 0; gap <= 60; gap += 12)
    persist_behind_atomic($sformatf("CleanSharedPersistSep %0d cycles after an AtomicCompare miss", gap), 0, 0, 1, 0,
                          0, gap);
  drain();
  check_memory();
endtask
endclass
