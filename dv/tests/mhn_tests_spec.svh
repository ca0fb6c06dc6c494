// TESTS OF ATOMIC ERRORS, WRITE DATA OPCODES AND THE RELEASE SWEEP
class mhn_tests_spec extends mhn_tests_cover;
  function new(mhn_cfg c);
    super.new(c);
  endfunction

// KNOBS PER TEST
function void configure_test(string name);
  super.configure_test(name);
  if (name == "atomic_error_cases" || name == "atomic_beat_error" || name == "contain_beat_opcode") cfg.n_io = 8;
  if (name == "sweep_follow_owned") begin
    cfg.n_cache = 16;
    cfg.n_io = 0;
  end
endfunction

// HELPERS
// Faults of a class from a slot in the records popped since index first;
// a negative slot counts the records that name no source
function int records_since(int first, int cls, int slot);
  int n = 0;
  for (int i = first; i < log_recs.size(); i++) begin
    if (log_recs[i].cls != cls) continue;
    if (slot < 0 ? log_recs[i].src_valid : !(log_recs[i].src_valid && log_recs[i].src == cfg.slot_nid[slot]))
      continue;
    n += log_recs[i].repeats + 1;
  end
  return n;
endfunction

function int all_records_since(int first);
  int n = 0;
  for (int i = first; i < log_recs.size(); i++) n += log_recs[i].repeats + 1;
  return n;
endfunction

// ATOMICS WITH ERRORS
// Each case runs on a fresh line. The owner is none, node 1 holding the
// line UD, or node 1 holding bytes dirty_first to dirty_first + 19 UDP. The
// operand is sent, never sent, or sent only in a beat with the wrong DataID
// (UNEXP_DAT, dropped). The memory read fails in the beats of rd_err_beats
// (in burst order). An atomic that is not performed writes nothing of its
// own, and only dirty snoop data reaches memory, with only its bytes strobed.
typedef enum int {OWN_NONE = 0, OWN_UD = 1, OWN_UDP = 2} owner_e;
typedef enum int {OPND_SENT = 0, OPND_NEVER = 1, OPND_MISPLACED = 2} operand_e;

int atomic_case_failures;
int dirty_first = 40;

task atomic_error_case(int slot, bit [6:0] op, int off, int bytes, owner_e owner, poison_t opnd_poison,
                       bit [1:0] rd_err, operand_e opnd, bit [1:0] exp_err, bit performed, string what,
                       bit [1:0] rd_err_beats = 2'b11);
  mhn_txn t;
  mhn_txn r;
  mhn_req_opts o = opts();
  laddr_t l = fresh_line();
  line_t mem_old = mem_line(l);
  line_t old_line = mem_old;
  line_t dirty_data;
  line_t expect_mem;
  line_t pay;
  bemask_t be;
  bemask_t dirty = byte_range_mask(dirty_first, 20);
  bemask_t expect_strb;
  int first_write;
  bit [127:0] operand = 128'h0123_4567_89AB_CDEF_FEDC_BA98_7654_3210;
  bit store = op_is_atomic_store(op);
  bit timed_out = opnd != OPND_SENT;
  int first_rec;
  int dbid_port = -1;
  int writes;
  int rd_errs;
  int expect_writes;
  int errors_before = mhn_log::errors;

  // owner setup
  if (owner == OWN_UD) begin
    own_dirty(1, l, old_line);
  end else if (owner == OWN_UDP) begin
    req(1, `MHN_OP_CLEAN_UNIQUE, l, t);
    dirty_data = env.rng.line();
    env.agents[1].store(l, dirty_data, dirty);
    check(env.agents[1].state(l) == ST_UDP, {what, ": node 1 holds the line UDP"});
    old_line = merge_bytes(mem_old, dirty_data, dirty);
  end
  mem_settle();
  writes = env.mem.writes_to(l);
  first_write = env.mem.wr_log.size();
  drain_log();
  first_rec = log_recs.size();
  if (rd_err != 0) env.mem.rd_err_once[l] = rd_err;
  if (rd_err != 0 && rd_err_beats != 2'b11) env.mem.rd_err_beats_once[l] = rd_err_beats;

  // the atomic
  o.atomic_bytes = bytes;
  o.operand = operand;
  o.poison = opnd_poison;
  if (timed_out) env.agents[slot].hold_wdata = 1;
  t = env.agents[slot].issue(op, pa_of(l) + 48'(off), o);
  if (timed_out) begin
    wait_dbid(t);
    take_held(slot, t);
    env.agents[slot].hold_wdata = 0;
    env.leave_checks(env.agents[slot]);
    env.agents[slot].faults_total++;
    dbid_port = port_cycle_of(0, CH_RSP, cfg.slot_nid[slot], `MHN_RSP_DBID_RESP, t.txnid, t.sent_cycle);
    if (opnd == OPND_MISPLACED) begin
      dat_t d = '{default: 0};
      int lane = int'(t.addr[5]);
      d.opcode = `MHN_DAT_NON_COPY_BACK_WR_DATA;
      d.tgt = t.home;
      d.txn = t.dbid;
      d.dataid = !t.addr[5];
      d.be = t.wbe[lane*32+:32];
      d.data = t.wdata[lane*256+:256];
      env.agents[slot].faults_total++;
      env.agents[slot].send_dat(d, 1);
    end
    t.data_sent = 1;
  end
  wait_done(t);

  // response
  check(t.done && !t.rejected && t.got_dbid, {what, ": DBIDResp and completion"});
  if (store) begin
    check(t.comp_err == exp_err, $sformatf("%s: Comp RespErr %0d (expected %0d)", what, t.comp_err, exp_err));
  end else begin
    check(t.rresp == `MHN_ST_I && t.rresperr == exp_err,
          $sformatf("%s: CompData Resp %0d RespErr %0d (expected I, %0d)", what, t.rresp, t.rresperr, exp_err));
    if (rd_err == 0) begin
      expect_data(t, old_line, {what, ": CompData returns the old line"});
      check(t.rpoison == 0, $sformatf("%s: old line returned unpoisoned (%02h)", what, t.rpoison));
    end
  end

  // memory
  mem_settle();
  atomic_fill(op, off, bytes, operand, 0, pay, be);
  if (performed) expect_mem = atomic_result(op, off, bytes, old_line, pay);
  else expect_mem = old_line;
  check(mem_line(l) == expect_mem, $sformatf("%s: memory holds the %s line", what,
                                             performed ? "new" : owner == OWN_NONE ? "old" : "owner's"));
  check(env.mem.read_poison(l) == 0, $sformatf("%s: no chunk poisoned in memory (%02h)", what,
                                               env.mem.read_poison(l)));
  writes = env.mem.writes_to(l) - writes;
  expect_writes = (performed || owner != OWN_NONE) ? 1 : 0;
  check(writes == expect_writes, $sformatf("%s: %0d AXI writes of the line (expected %0d)", what, writes,
                                           expect_writes));
  // after a failed read only the dirty bytes may be strobed, otherwise the
  // posted line may be the whole old line
  expect_strb = (performed || owner == OWN_UD) ? '1 : dirty;
  for (int i = first_write; i < env.mem.wr_log.size(); i++)
    if (env.mem.wr_log[i].addr[47:6] == l) begin
      if (rd_err != 0 && !performed)
        check(env.mem.wr_log[i].strb == expect_strb,
              $sformatf("%s: WSTRB %016h (expected %016h)", what, env.mem.wr_log[i].strb, expect_strb));
      else
        check((env.mem.wr_log[i].strb & expect_strb) == expect_strb,
              $sformatf("%s: WSTRB %016h (expected at least %016h)", what, env.mem.wr_log[i].strb,
                        expect_strb));
    end
  if (owner != OWN_NONE) expect_state(1, l, ST_I, {what, ": the owner was snooped"});

  // records
  step(100);
  drain_log();
  rd_errs = 0;
  if (rd_err != 0) begin
    rd_errs = env.mem.rd_err_once.exists(l) ? 0 : 1;
    env.mem.rd_err_once.delete(l);
    env.mem.rd_err_beats_once.delete(l);
    check(rd_errs == 1 || timed_out, {what, ": the memory read was made"});
  end
  check(records_since(first_rec, `MHN_FC_AXI_RD_ERR, -1) == rd_errs,
        $sformatf("%s: %0d AXI_RD_ERR faults logged (expected %0d)", what,
                  records_since(first_rec, `MHN_FC_AXI_RD_ERR, -1), rd_errs));
  check(records_since(first_rec, `MHN_FC_WDATA_TIMEOUT, slot) == int'(timed_out),
        $sformatf("%s: %0d WDATA_TIMEOUT faults logged", what,
                  records_since(first_rec, `MHN_FC_WDATA_TIMEOUT, slot)));
  check(records_since(first_rec, `MHN_FC_QUARANTINE, slot) == int'(timed_out),
        $sformatf("%s: %0d QUARANTINE faults logged", what, records_since(first_rec, `MHN_FC_QUARANTINE, slot)));
  check(records_since(first_rec, `MHN_FC_UNEXP_DAT, slot) == int'(opnd == OPND_MISPLACED),
        $sformatf("%s: %0d UNEXP_DAT faults logged", what, records_since(first_rec, `MHN_FC_UNEXP_DAT, slot)));
  check(all_records_since(first_rec) == rd_errs + 2 * int'(timed_out) + int'(opnd == OPND_MISPLACED),
        $sformatf("%s: no other fault logged (%0d in all)", what, all_records_since(first_rec)));
  if (timed_out) begin
    log_rec_t found[$];
    void'(records_of(`MHN_FC_WDATA_TIMEOUT, cfg.slot_nid[slot], found));
    if (found.size() != 0)
      check(found[0].cyc >= spec_cycle(dbid_port + 17) - 1 && found[0].cyc <= spec_cycle(dbid_port + 17) + 64,
            $sformatf("%s: WDATA_TIMEOUT logged %0d cycles after the wait expired", what,
                      found[0].cyc - spec_cycle(dbid_port + 17)));
  end
  expect_quarantined(slot, timed_out, what);

  // a later read returns what memory holds
  req(23, `MHN_OP_READ_ONCE, l, r);
  check(r.done && r.rresperr == `MHN_ERR_OK && r.rpoison == 0,
        $sformatf("%s: later ReadOnce OK and unpoisoned (RespErr %0d, poison %02h)", what, r.rresperr,
                  r.rpoison));
  expect_data(r, expect_mem, {what, ": later ReadOnce"});
  $display("%s %s: %s", test_name, what, mhn_log::errors == errors_before ? "as specified" : "FAILED");
  if (mhn_log::errors != errors_before) atomic_case_failures++;
endtask

task test_atomic_error_cases();
  bit [6:0] load_add = `MHN_OP_ATOMIC_LOAD + `MHN_AOP_ADD;
  bit [6:0] store_set = `MHN_OP_ATOMIC_STORE + `MHN_AOP_SET;
  bring_up();
  env.keep_port_log = 1;
  apb_write(`MHN_REG_QUAR_THRESHOLD, 0);
  apb_write(`MHN_REG_WDATA_TIMEOUT, 16);
  atomic_case_failures = 0;

  // operand poison
  atomic_error_case(16, load_add, 8, 8, OWN_NONE, 8'b0000_0010, 0, OPND_SENT, `MHN_ERR_DERR, 0,
                    "AtomicLoad, operand chunk poisoned");
  atomic_error_case(16, load_add, 8, 8, OWN_NONE, 8'b0000_0001, 0, OPND_SENT, `MHN_ERR_OK, 1,
                    "AtomicLoad, poison only on a chunk outside the operand");
  atomic_error_case(17, store_set, 40, 4, OWN_NONE, 8'b0010_0000, 0, OPND_SENT, `MHN_ERR_DERR, 0,
                    "AtomicStore, operand chunk poisoned");
  atomic_error_case(16, load_add, 16, 8, OWN_UD, 8'b0000_0100, 0, OPND_SENT, `MHN_ERR_DERR, 0,
                    "AtomicLoad on a UD line, operand chunk poisoned");
  atomic_error_case(16, load_add, 16, 8, OWN_UDP, 8'b0000_0100, 0, OPND_SENT, `MHN_ERR_DERR, 0,
                    "AtomicLoad on a UDP line, operand chunk poisoned");

  // failed memory read
  atomic_error_case(16, load_add, 8, 8, OWN_NONE, 0, 2'b10, OPND_SENT, `MHN_ERR_DERR, 0,
                    "AtomicLoad, memory read SLVERR");
  atomic_error_case(17, store_set, 8, 8, OWN_NONE, 0, 2'b11, OPND_SENT, `MHN_ERR_NDERR, 0,
                    "AtomicStore, memory read DECERR");
  atomic_error_case(16, `MHN_OP_ATOMIC_SWAP, 0, 4, OWN_NONE, 8'b0000_0001, 2'b10, OPND_SENT, `MHN_ERR_DERR, 0,
                    "AtomicSwap, operand chunk poisoned and memory read SLVERR");
  atomic_error_case(16, load_add, 8, 8, OWN_NONE, 8'b0000_0010, 2'b11, OPND_SENT, `MHN_ERR_NDERR, 0,
                    "AtomicLoad, operand chunk poisoned and memory read DECERR");
  atomic_error_case(16, load_add, 16, 8, OWN_UDP, 0, 2'b10, OPND_SENT, `MHN_ERR_DERR, 0,
                    "AtomicLoad on a UDP line, memory read SLVERR");

  // operand never arrives: one requester each, quarantined by its timeout
  atomic_error_case(18, store_set, 8, 8, OWN_NONE, 0, 0, OPND_NEVER, `MHN_ERR_NDERR, 0,
                    "AtomicStore, operand never sent");
  atomic_error_case(19, store_set, 8, 8, OWN_NONE, 0, 2'b10, OPND_NEVER, `MHN_ERR_NDERR, 0,
                    "AtomicStore, operand never sent and memory read SLVERR");
  atomic_error_case(20, store_set, 40, 8, OWN_NONE, 0, 0, OPND_MISPLACED, `MHN_ERR_NDERR, 0,
                    "AtomicStore, operand only in a beat with the wrong DataID");
  atomic_error_case(21, store_set, 16, 8, OWN_UD, 0, 0, OPND_NEVER, `MHN_ERR_NDERR, 0,
                    "AtomicStore on a UD line, operand never sent");
  atomic_error_case(22, store_set, 16, 8, OWN_UDP, 0, 2'b10, OPND_NEVER, `MHN_ERR_NDERR, 0,
                    "AtomicStore on a UDP line, operand never sent and memory read SLVERR");

  $display("atomic_error_cases: %0d of 15 cases failed", atomic_case_failures);
  drain();
  check_memory();
endtask

// ONE FAILED BEAT OF AN ATOMIC'S MEMORY READ
// A read that fails in either beat has failed: the atomic is not performed,
// its response carries the error of that beat, memory keeps none of the
// other beat's bytes and gets only dirty snoop data, strobed on its own
// bytes, and a later read sees memory as it was under those bytes. The
// dirty bytes sit in beat 1, in beat 0, or across both.
task test_atomic_beat_error();
  bit [6:0] load_add = `MHN_OP_ATOMIC_LOAD + `MHN_AOP_ADD;
  bit [6:0] store_set = `MHN_OP_ATOMIC_STORE + `MHN_AOP_SET;
  bring_up();
  env.keep_port_log = 1;
  apb_write(`MHN_REG_QUAR_THRESHOLD, 0);
  atomic_case_failures = 0;

  atomic_error_case(16, load_add, 8, 8, OWN_NONE, 0, 2'b10, OPND_SENT, `MHN_ERR_DERR, 0,
                    "AtomicLoad, SLVERR on beat 0 only", 2'b01);
  atomic_error_case(16, load_add, 8, 8, OWN_NONE, 0, 2'b10, OPND_SENT, `MHN_ERR_DERR, 0,
                    "AtomicLoad, SLVERR on beat 1 only", 2'b10);
  atomic_error_case(17, store_set, 40, 8, OWN_NONE, 0, 2'b11, OPND_SENT, `MHN_ERR_NDERR, 0,
                    "AtomicStore, DECERR on beat 0 only", 2'b01);
  atomic_error_case(17, store_set, 40, 8, OWN_NONE, 0, 2'b11, OPND_SENT, `MHN_ERR_NDERR, 0,
                    "AtomicStore, DECERR on beat 1 only", 2'b10);
  dirty_first = 40;
  atomic_error_case(16, load_add, 16, 8, OWN_UDP, 0, 2'b10, OPND_SENT, `MHN_ERR_DERR, 0,
                    "AtomicLoad on a UDP line dirty in beat 1, SLVERR on beat 0 only", 2'b01);
  atomic_error_case(16, load_add, 16, 8, OWN_UDP, 0, 2'b10, OPND_SENT, `MHN_ERR_DERR, 0,
                    "AtomicLoad on a UDP line dirty in beat 1, SLVERR on beat 1 only", 2'b10);
  dirty_first = 4;
  atomic_error_case(16, load_add, 16, 8, OWN_UDP, 0, 2'b11, OPND_SENT, `MHN_ERR_NDERR, 0,
                    "AtomicLoad on a UDP line dirty in beat 0, DECERR on beat 0 only", 2'b01);
  atomic_error_case(17, store_set, 16, 8, OWN_UDP, 0, 2'b11, OPND_SENT, `MHN_ERR_NDERR, 0,
                    "AtomicStore on a UDP line dirty in beat 0, DECERR on beat 1 only", 2'b10);
  dirty_first = 24;
  atomic_error_case(16, `MHN_OP_ATOMIC_SWAP, 32, 4, OWN_UDP, 0, 2'b10, OPND_SENT, `MHN_ERR_DERR, 0,
                    "AtomicSwap on a UDP line dirty in both beats, SLVERR on beat 0 only", 2'b01);
  atomic_error_case(16, `MHN_OP_ATOMIC_SWAP, 32, 4, OWN_UDP, 0, 2'b10, OPND_SENT, `MHN_ERR_DERR, 0,
                    "AtomicSwap on a UDP line dirty in both beats, SLVERR on beat 1 only", 2'b10);
  dirty_first = 40;

  $display("atomic_beat_error: %0d of 10 cases failed", atomic_case_failures);
  drain();
  check_memory();
endtask

// WRITE DATA OPCODE AGAINST THE REQUEST
// A copy-back takes CopyBackWrData and every other write NonCopyBackWrData,
// with WriteDataCancel allowed only for WriteNoSnpPtl, WriteUniquePtl and
// WriteUniquePtlStash. Each case sends both beats with a wrong opcode and
// data that differs from the write's own. Both beats are UNEXP_DAT and
// dropped, and the write still waits for its data: the right beats then
// complete it normally, or its write data wait expires.
int beat_case_failures;

function void send_wrong_beat(int slot, mhn_txn t, int beat, int opcode, line_t v);
  dat_t d = '{default: 0};
  d.opcode = 4'(opcode);
  d.tgt = t.home;
  d.txn = t.dbid;
  d.dataid = beat[0];
  d.resp = (opcode == `MHN_DAT_COPY_BACK_WR_DATA) ? `MHN_ST_UC_PD : 3'd0;
  d.be = (opcode == `MHN_DAT_WRITE_DATA_CANCEL) ? 32'h0 : '1;
  d.data = (opcode == `MHN_DAT_WRITE_DATA_CANCEL) ? '0 : v[beat*256+:256];
  env.agents[slot].send_dat(d, 1);
endfunction

// Traffic of two other nodes while the wrong beats are handled
task bystanders(string what);
  mhn_txn tw;
  mhn_txn tr;
  mhn_req_opts o = opts();
  laddr_t lw = fresh_line();
  laddr_t lr = fresh_line();
  line_t v = env.rng.line();
  o.has_data = 1;
  o.data = v;
  tw = env.agents[17].issue(`MHN_OP_WRITE_UNIQUE_FULL, pa_of(lw), o);
  tr = env.agents[2].issue(`MHN_OP_READ_SHARED, pa_of(lr));
  wait_done(tw);
  wait_done(tr);
  check(tw.done && tw.comp_err == `MHN_ERR_OK, {what, ": node 17's WriteUniqueFull completes OK"});
  check(tr.done && tr.rresperr == `MHN_ERR_OK, {what, ": node 2's ReadShared completes OK"});
  mem_settle();
  check(mem_line(lw) == v, {what, ": node 17's line reaches memory"});
endtask

task beat_opcode_case(int slot, bit [6:0] op, int wrong, bit then_right, string what);
  mhn_txn t;
  mhn_req_opts o = opts();
  bit nosnp = op_is_write_nosnp(op);
  bit copyback = op_is_copyback(op);
  laddr_t l = nosnp ? fresh_nosnp_line() : fresh_line();
  line_t mem_old = mem_line(l);
  line_t v;
  line_t expect_mem;
  bemask_t be = '1;
  int first_rec;
  int first_port;
  int dbid_port;
  int errors_before = mhn_log::errors;
  int since;

  // the write, its data held
  if (copyback) begin
    if (op == `MHN_OP_WRITE_BACK_PTL) begin
      mhn_txn tc;
      be = byte_range_mask(8, 30);
      req(slot, `MHN_OP_CLEAN_UNIQUE, l, tc);
      env.agents[slot].store(l, env.rng.line(), be);
      check(env.agents[slot].state(l) == ST_UDP, {what, ": setup leaves the line UDP"});
      v = env.agents[slot].line(l).data;
    end else own_dirty(slot, l, v);
  end else begin
    v = ~mem_old;
    o.has_data = 1;
    o.data = v;
  end
  expect_mem = merge_bytes(mem_old, v, be);
  mem_settle();
  drain_log();
  first_rec = log_recs.size();
  env.agents[slot].hold_wdata = 1;
  t = env.agents[slot].issue(op, pa_of(l), o);
  wait_dbid(t);
  take_held(slot, t);
  env.agents[slot].hold_wdata = 0;
  dbid_port = port_cycle_of(0, CH_RSP, cfg.slot_nid[slot], copyback ? `MHN_RSP_COMP_DBID_RESP : `MHN_RSP_DBID_RESP,
                            t.txnid, t.sent_cycle);

  // both beats with the wrong opcode
  since = mhn_log::cycle;
  send_wrong_beat(slot, t, 0, wrong, ~v);
  send_wrong_beat(slot, t, 1, wrong, ~v);
  env.agents[slot].faults_total += 2;
  if (then_right) begin
    // the right beats go before the bystanders, which wait for memory to
    // settle and would take the write past its data timeout
    env.agents[slot].send_wdata(t);
    bystanders(what);
  end else begin
    env.leave_checks(env.agents[slot]);
    env.agents[slot].faults_total++;
    t.data_sent = 1;
    t.cancel = 1;
  end
  wait_done(t);
  first_port = port_cycle_of(1, CH_DAT, cfg.slot_nid[slot], wrong, t.dbid, since);

  // the write's end
  if (then_right) begin
    check(t.done && t.comp_err == `MHN_ERR_OK, $sformatf("%s: completes with RespErr OK (done %0d, RespErr %0d)",
                                                         what, t.done, t.comp_err));
  end else begin
    check(t.done && t.comp_err == `MHN_ERR_NDERR,
          $sformatf("%s: Comp NDERR after the write data timeout (done %0d, RespErr %0d)", what, t.done, t.comp_err));
    expect_mem = mem_old;
  end
  mem_settle();
  check(mem_line(l) == expect_mem, $sformatf("%s: memory holds %s", what,
                                             then_right ? "the write's own data" : "the old line"));
  check(env.mem.read_poison(l) == 0, $sformatf("%s: no chunk poisoned (%02h)", what, env.mem.read_poison(l)));

  // records
  step(100);
  drain_log();
  check(records_since(first_rec, `MHN_FC_UNEXP_DAT, slot) == 2,
        $sformatf("%s: %0d UNEXP_DAT faults logged (expected 2)", what,
                  records_since(first_rec, `MHN_FC_UNEXP_DAT, slot)));
  begin
    // only this case's records: the node keeps its slot across cases
    log_rec_t all_records[$] = log_recs;
    log_recs = log_recs[first_rec:$];
    expect_entry_records(`MHN_FC_UNEXP_DAT, cfg.slot_nid[slot], 0, wrong, t.dbid, l, first_port, 0, what);
    log_recs = all_records;
  end
  check(records_since(first_rec, `MHN_FC_WDATA_TIMEOUT, slot) == int'(!then_right),
        $sformatf("%s: %0d WDATA_TIMEOUT faults logged", what, records_since(first_rec, `MHN_FC_WDATA_TIMEOUT, slot)));
  if (!then_right) begin
    log_rec_t found[$];
    void'(records_of(`MHN_FC_WDATA_TIMEOUT, cfg.slot_nid[slot], found));
    if (found.size() != 0)
      check(found[0].cyc >= spec_cycle(dbid_port + 17) - 1 && found[0].cyc <= spec_cycle(dbid_port + 17) + 64,
            $sformatf("%s: WDATA_TIMEOUT logged %0d cycles after the wait expired", what,
                      found[0].cyc - spec_cycle(dbid_port + 17)));
  end
  check(all_records_since(first_rec) == 2 + 2 * int'(!then_right),
        $sformatf("%s: no other fault logged (%0d in all)", what, all_records_since(first_rec)));
  expect_quarantined(slot, !then_right, what);
  expect_quarantined(17, 0, {what, ": node 17"});
  expect_quarantined(2, 0, {what, ": node 2"});
  $display("contain_beat_opcode %s: %s", what, mhn_log::errors == errors_before ? "as specified" : "FAILED");
  if (mhn_log::errors != errors_before) beat_case_failures++;
endtask

task test_contain_beat_opcode();
  bring_up();
  env.keep_port_log = 1;
  apb_write(`MHN_REG_QUAR_THRESHOLD, 0);
  apb_write(`MHN_REG_WDATA_TIMEOUT, 16);
  beat_case_failures = 0;
  beat_opcode_case(16, `MHN_OP_WRITE_UNIQUE_FULL, `MHN_DAT_COPY_BACK_WR_DATA, 1,
                   "CopyBackWrData for a WriteUniqueFull");
  beat_opcode_case(16, `MHN_OP_WRITE_UNIQUE_PTL, `MHN_DAT_COPY_BACK_WR_DATA, 1,
                   "CopyBackWrData for a WriteUniquePtl");
  beat_opcode_case(16, `MHN_OP_WRITE_NO_SNP_FULL, `MHN_DAT_COPY_BACK_WR_DATA, 1,
                   "CopyBackWrData for a WriteNoSnpFull");
  beat_opcode_case(0, `MHN_OP_WRITE_BACK_FULL, `MHN_DAT_NON_COPY_BACK_WR_DATA, 1,
                   "NonCopyBackWrData for a WriteBackFull");
  beat_opcode_case(16, `MHN_OP_WRITE_UNIQUE_FULL, `MHN_DAT_WRITE_DATA_CANCEL, 1,
                   "WriteDataCancel for a WriteUniqueFull");
  beat_opcode_case(16, `MHN_OP_WRITE_NO_SNP_FULL, `MHN_DAT_WRITE_DATA_CANCEL, 1,
                   "WriteDataCancel for a WriteNoSnpFull");
  beat_opcode_case(0, `MHN_OP_WRITE_BACK_FULL, `MHN_DAT_WRITE_DATA_CANCEL, 1,
                   "WriteDataCancel for a WriteBackFull");
  beat_opcode_case(0, `MHN_OP_WRITE_BACK_PTL, `MHN_DAT_WRITE_DATA_CANCEL, 1,
                   "WriteDataCancel for a WriteBackPtl");
  beat_opcode_case(18, `MHN_OP_WRITE_UNIQUE_FULL, `MHN_DAT_COPY_BACK_WR_DATA, 0,
                   "CopyBackWrData for a WriteUniqueFull, no right beat");
  $display("contain_beat_opcode: %0d of 9 cases failed", beat_case_failures);
  drain();
  check_memory();
endtask

// RELEASE SWEEP OVER OWNED LINES UNDER A STREAM THAT FOLLOWS ITS BANK
// Node 1 owns 24 lines in 24 sets and holds 8 more shared, so 32 sets change
// in the sweep. The stream is the one of sweep_follow: every lookup goes to
// the bank of the set being swept. A set takes at most 45 cycles, or 78 when
// the sweep changes it, and each owned line adds up to 34 cycles and its
// wait for two free tracker entries. The stream holds at most 84 of the 128
// entries, so that wait is zero here. Each set is timed from the first cycle
// the sweep holds it to the first cycle it holds the next one, from the
// sweep's set register and hold, which the testbench reads. The sweep holds
// a set only once the hand-off buffer is empty, so the time the tracker takes
// to accept a set's owned lines counts against that set and its 34 cycles a
// line, not against the set after it. A set that nothing holds up takes two
// cycles, three when changed, and the quickest sets are checked against that.
int perf_sweep_set;  // set the release sweep is on, written by the testbench top
bit perf_sweep_held;  // the sweep holds that set, written by the testbench top

// sets of node 1's lines, 1 where it owns the line, kept as a class member
// because a task that waits cannot write its own associative array here
int owned_in_set[int];

task test_sweep_follow_owned();
  laddr_t pool[8][$];
  laddr_t owned[$];
  laddr_t shared[$];
  mhn_txn t;
  bit [31:0] w;
  int c0;
  int n;
  int sets_changed;
  int bound;
  int set_worst[2];
  int set_worst_at[2];
  int set_best[2];
  int set_count;
  int poisoned;
  bit watch_stop;
  bring_up();
  for (int b = 0; b < 8; b++)
    while (pool[b].size() < 64) begin
      int set = env.rng.range(0, 4095);
      if (bank_of_set(set) == b) set_lines_of(set, 1, pool[b]);
    end

  // node 1 owns lines in 24 sets and shares lines in 8 others
  for (int i = 0; i < 32; i++) begin
    laddr_t l;
    int set;
    do begin
      l = fresh_line();
      set = int'(sf_set_of(pa_of(l)));
    end while (owned_in_set.exists(set));
    owned_in_set[set] = (i < 24) ? 1 : 0;
    if (i < 24) begin
      req(1, `MHN_OP_READ_UNIQUE, l, t);
      check(t.done && t.rresp == `MHN_ST_UC, "node 1 owns a line UC");
      owned.push_back(l);
    end else begin
      // node 2 reads first and keeps the ownership, because a ReadShared
      // that meets an owner adds the requester and keeps the owner
      req(2, `MHN_OP_READ_SHARED, l, t);
      req(1, `MHN_OP_READ_SHARED, l, t);
      shared.push_back(l);
    end
  end
  sets_changed = owned_in_set.num();
  bound = (4096 - sets_changed) * 45 + sets_changed * 78 + owned.size() * 34;

  // one bad CompAck quarantines node 1
  apb_write(`MHN_REG_QUAR_THRESHOLD, 1);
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
  drain_log();

  // release under the stream
  apb_write(`MHN_REG_QUAR_RELEASE, 1);
  c0 = mhn_log::cycle;
  sweep_stream_stop = 0;
  sweep_stream_sent = 0;
  sweep_stream.delete();
  foreach (sweep_reads[s]) sweep_reads[s] = null;
  set_worst = '{0, 0};
  set_worst_at = '{-1, -1};
  set_best = '{1000000, 1000000};
  set_count = 0;
  watch_stop = 0;
  fork
    while (!sweep_stream_stop) begin
      for (int s = 2; s < 16; s++) begin
        laddr_t l = pool[perf_sweep_bank][env.rng.range(0, 63)];
        bit read = env.rng.range(0, 9) == 0;
        bit reading = sweep_reads[s] != null && !sweep_reads[s].done;
        if (env.agents[s].out.num() < 6 && env.agents[s].state(l) == ST_I && !reading) begin
          mhn_txn x = env.agents[s].issue(read ? `MHN_OP_READ_SHARED : `MHN_OP_CLEAN_SHARED, pa_of(l));
          if (read) sweep_reads[s] = x;
          sweep_stream.push_back(x);
          sweep_stream_sent++;
        end
      end
      step(1);
    end
    // time on each set, from the cycle the sweep starts to hold it, less
    // the cycles in which it waits for tracker entries and holds no set
    begin
      int cur = -1;
      int since = -1;
      int unheld = 0;
      while (!watch_stop) begin
        step(1);
        if (!perf_sweep_held) unheld++;
        if (perf_sweep_held && perf_sweep_set != cur) begin
          if (since >= 0) begin
            int k = owned_in_set.exists(cur) ? 1 : 0;
            int d = mhn_log::cycle - since - unheld;
            if (d < set_best[k]) set_best[k] = d;
            if (d > set_worst[k]) begin
              set_worst[k] = d;
              set_worst_at[k] = cur;
            end
            set_count++;
          end
          cur = perf_sweep_set;
          since = mhn_log::cycle;
          unheld = 0;
        end
      end
    end
  join_none
  do begin
    step(10);
    apb_read(`MHN_REG_QUAR_STATUS, w);
  end while (w[1] && mhn_log::cycle - c0 < bound + 2000);
  n = mhn_log::cycle - c0;
  sweep_stream_stop = 1;
  watch_stop = 1;
  step(2);
  $display("sweep_follow_owned release sweep %0d cycles (%0.1f a set, bound %0d), %0d requests, %0.3f a cycle (make test)",
           n, real'(n) / 4096, bound, sweep_stream_sent, real'(sweep_stream_sent) / n);
  $display("sweep_follow_owned longest set %0d cycles unchanged (set %0d), %0d changed (set %0d), %0d sets timed",
           set_worst[0], set_worst_at[0], set_worst[1], set_worst_at[1], set_count);
  $display("sweep_follow_owned quickest set %0d cycles unchanged, %0d changed", set_best[0], set_best[1]);
  check(!w[1], $sformatf("the sweep ended (%0d cycles)", n));
  check(n <= bound + 20, $sformatf("sweep of %0d cycles within the bound %0d and the 20-cycle poll", n, bound));
  check(set_count >= 4000, $sformatf("the sweep's sets were timed (%0d)", set_count));
  check(set_worst[0] <= 45, $sformatf("every unchanged set within 45 cycles (%0d)", set_worst[0]));
  check(set_worst[1] <= 78, $sformatf("every changed set within 78 cycles (%0d)", set_worst[1]));
  // most sets run ahead of the stream and meet nothing in their way
  check(set_best[0] == 2, $sformatf("the quickest unchanged set took 2 cycles (%0d)", set_best[0]));
  check(set_best[1] == 3, $sformatf("the quickest changed set took 3 cycles (%0d)", set_best[1]));
  check(real'(sweep_stream_sent) / n > 0.5, "the stream offered a lookup in most cycles");
  foreach (sweep_stream[i]) wait_done(sweep_stream[i], 20000);
  foreach (sweep_stream[i]) check(sweep_stream[i].done, "every request of the stream completed");

  // owned lines written poisoned and logged, shared lines untouched
  mem_settle();
  step(100);
  drain_log();
  check(faults_logged(`MHN_FC_OWNER_LOST, cfg.slot_nid[1]) == owned.size(),
        $sformatf("one OWNER_LOST against node 1 per owned line (%0d of %0d)",
                  faults_logged(`MHN_FC_OWNER_LOST, cfg.slot_nid[1]), owned.size()));
  poisoned = 0;
  foreach (owned[i]) if (env.mem.read_poison(owned[i]) == 8'hFF) poisoned++;
  check(poisoned == owned.size(), $sformatf("every owned line poisoned in memory (%0d of %0d)", poisoned,
                                            owned.size()));
  foreach (shared[i]) check(env.mem.read_poison(shared[i]) == 0, "a shared line of node 1 is not poisoned");
  drain();
endtask

// DISPATCH
task run_test(string name);
  case (name)
    "atomic_error_cases": test_atomic_error_cases();
    "atomic_beat_error": test_atomic_beat_error();
    "contain_beat_opcode": test_contain_beat_opcode();
    "sweep_follow_owned": test_sweep_follow_owned();
    default: super.run_test(name);
  endcase
endtask
endclass
