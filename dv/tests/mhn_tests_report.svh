// TESTS OF RESPONSE PHASES, RESPERR AND FAULT RECORD FIELDS
class mhn_tests_report extends mhn_tests_poison;
  function new(mhn_cfg c);
    super.new(c);
  endfunction

// KNOBS PER TEST
function void configure_test(string name);
  super.configure_test(name);
  if (name == "axi_record_fields") cfg.n_io = 4;
endfunction

// HELPERS
// First snoop of a line to a node from a cycle on: its port cycle and TxnID
function int snoop_port(nid_t node, laddr_t l, int since, output int txn);
  txn = -1;
  foreach (env.port_log[i]) begin
    port_rec_t r = env.port_log[i];
    if (r.cycle < since || r.to_home || r.ch != CH_SNP || r.tgt != node) continue;
    if (unpack_snp(snp_flit_t'(r.bits)).addr != l) continue;
    txn = r.txn;
    return r.cycle;
  end
  return -1;
endfunction

task wait_snoop(nid_t node, laddr_t l, int since, output int port, output int txn, input int limit = 1000);
  int n = 0;
  port = snoop_port(node, l, since, txn);
  while (port < 0 && n < limit) begin
    step(1);
    n++;
    port = snoop_port(node, l, since, txn);
  end
endtask

// First flit of a node's answer to snoop txn, on RSP or DAT
function int answer_port(nid_t node, int txn, int since);
  int r = port_cycle_of(1, CH_RSP, node, -1, txn, since);
  int d = port_cycle_of(1, CH_DAT, node, -1, txn, since);
  if (r < 0) return d;
  if (d < 0) return r;
  return (r < d) ? r : d;
endfunction

// The records of a class from a node popped since index first
function void records_from(int first, int cls, nid_t src, ref log_rec_t found[$]);
  found.delete();
  for (int i = first; i < log_recs.size(); i++)
    if (log_recs[i].cls == cls && log_recs[i].src_valid && log_recs[i].src == src) found.push_back(log_recs[i]);
endfunction

// AXI FAULT RECORD FIELDS
// Every field of one AXI fault record: no source, the entry of the access
// with its request's opcode and TxnID, the line, REPEAT 0, and a CYCLE
// within 64 cycles of the AXI response (from the first beat of a read).
function void expect_axi_record(string what, int first, int cls, int trk, int opcode, int txn, laddr_t l, int from,
                                int to);
  log_rec_t found[$];
  for (int k = first; k < log_recs.size(); k++) found.push_back(log_recs[k]);
  check(found.size() == 1, $sformatf("%s: one record (%0d)", what, found.size()));
  foreach (found[k]) begin
    log_rec_t r = found[k];
    check(r.cls == cls, $sformatf("%s: CLASS %s (%s)", what, fault_name(cls), fault_name(r.cls)));
    check(!r.src_valid, $sformatf("%s: SRC_VALID 0 for an AXI fault (%0d)", what, r.src_valid));
    check(r.chan == 0, $sformatf("%s: reserved bits 6:5 read 0 (%0d)", what, r.chan));
    check(r.trk_valid && r.trk == trk, $sformatf("%s: TRK_VALID 1 and TRK %0d (%0d, %0d)", what, trk, r.trk_valid,
                                                 r.trk));
    check(r.opcode == opcode, $sformatf("%s: OPCODE %02h (%02h)", what, opcode, r.opcode));
    check(r.txn == txn, $sformatf("%s: TXNID %03h (%03h)", what, txn, r.txn));
    check(r.addr == pa_of(l), $sformatf("%s: LINE %012h (%012h)", what, pa_of(l), r.addr));
    check(r.repeats == 0, $sformatf("%s: REPEAT 0 (%0d)", what, r.repeats));
    check(r.cyc >= spec_cycle(from) && r.cyc <= spec_cycle(to) + 64,
          $sformatf("%s: CYCLE %0d within 64 cycles of the response in cycles %0d to %0d", what, r.cyc,
                    spec_cycle(from), spec_cycle(to)));
  end
endfunction

task axi_read_case(int slot, bit [6:0] op, int txn);
  mhn_txn t;
  laddr_t l = (op == `MHN_OP_READ_NO_SNP) ? fresh_nosnp_line() : fresh_line();
  mhn_req_opts o = opts();
  string what = $sformatf("%s with SLVERR on beat 0", req_op_name(op));
  int first;
  int n_err = env.mem.rd_err_cycles.size();
  int beat0 = -1;
  int trk;
  drain_log();
  first = log_recs.size();
  env.mem.rd_err_once[l] = 2'b10;
  env.mem.rd_err_beats_once[l] = 2'b01;
  env.agents[slot].next_txnid = txn;
  if (op == `MHN_OP_ATOMIC_COMPARE) o.atomic_bytes = 8;
  req(slot, op, l, t, o);
  check(t.txnid == txn, $sformatf("%s: TxnID %03h", what, t.txnid));
  check(t.done && !t.rejected, $sformatf("%s: completes", what));
  trk = op_is_atomic(op) ? t.dbid : t.rdbid;
  if (op_is_atomic(op) && !op_is_atomic_store(op))
    check(t.rdbid == t.dbid, $sformatf("%s: CompData DBID %0d is the DBIDResp's %0d", what, t.rdbid, t.dbid));
  check(env.mem.rd_err_cycles.size() == n_err + 1, $sformatf("%s: the memory read failed", what));
  if (env.mem.rd_err_cycles.size() > n_err) beat0 = env.mem.rd_err_cycles[n_err] - 1;
  step(100);
  drain_log();
  expect_axi_record(what, first, `MHN_FC_AXI_RD_ERR, trk, op, txn, l, beat0, beat0 + 1);
endtask

task axi_write_case(int slot, bit [6:0] op, int txn);
  mhn_txn t;
  line_t v;
  laddr_t l = (op == `MHN_OP_WRITE_NO_SNP_FULL) ? fresh_nosnp_line() : fresh_line();
  string what = $sformatf("%s with SLVERR on its B", req_op_name(op));
  int first;
  int n_err = env.mem.wr_err_cycles.size();
  int b = -1;
  if (op_is_copyback(op)) own_dirty(slot, l, v);
  drain_log();
  first = log_recs.size();
  env.mem.wr_err_once[l] = 2'b10;
  env.agents[slot].next_txnid = txn;
  req(slot, op, l, t);
  env.golden.make_unknown(l, 1);
  check(t.txnid == txn, $sformatf("%s: TxnID %03h", what, t.txnid));
  check(t.done && !t.rejected && t.got_dbid, $sformatf("%s: completes", what));
  mem_settle();
  check(env.mem.wr_err_cycles.size() == n_err + 1, $sformatf("%s: the write failed once", what));
  if (env.mem.wr_err_cycles.size() > n_err) b = env.mem.wr_err_cycles[n_err];
  step(100);
  drain_log();
  expect_axi_record(what, first, `MHN_FC_AXI_WR_ERR, t.dbid, op, txn, l, b, b);
endtask

// A back-invalidation's write fails: its record shows OPCODE and TXNID 0
task axi_backinv_case();
  laddr_t set_lines[$];
  mhn_txn t;
  int victim = -1;
  int bi_txn = -1;
  int since;
  int first;
  int n_err;
  int b = -1;
  int n = 0;
  string what = "back-invalidation write with SLVERR on its B";
  set_lines_of(12'h1A7, 13, set_lines);
  for (int k = 0; k < 12; k++) begin
    line_t v;
    own_dirty(0, set_lines[k], v);
  end
  drain_log();
  first = log_recs.size();
  n_err = env.mem.wr_err_cycles.size();
  for (int k = 0; k < 12; k++) env.mem.wr_err_once[set_lines[k]] = 2'b10;
  since = mhn_log::cycle;
  t = env.agents[1].issue(`MHN_OP_READ_SHARED, pa_of(set_lines[12]));
  wait_done(t);
  while (env.mem.wr_err_cycles.size() == n_err && n < 2000) begin
    step(1);
    n++;
  end
  for (int k = 0; k < 12; k++) begin
    int txn;
    int s = snoop_port(cfg.slot_nid[0], set_lines[k], since, txn);
    if (s >= 0) begin
      victim = k;
      bi_txn = txn;
    end
    env.mem.wr_err_once.delete(set_lines[k]);
  end
  check(victim >= 0 && snoops_seen(0, `MHN_SNP_CLEAN_INVALID, set_lines[victim], since) == 1,
        $sformatf("%s: one SnpCleanInvalid to the victim's owner", what));
  check(env.mem.wr_err_cycles.size() == n_err + 1, $sformatf("%s: the victim's write failed", what));
  if (victim < 0 || env.mem.wr_err_cycles.size() == n_err) return;
  env.golden.make_unknown(set_lines[victim], 1);
  b = env.mem.wr_err_cycles[n_err];
  mem_settle();
  step(100);
  drain_log();
  expect_axi_record(what, first, `MHN_FC_AXI_WR_ERR, bi_txn, 0, 0, set_lines[victim], b, b);
endtask

task test_axi_record_fields();
  int txn = 12'h101;
  bring_up();
  env.keep_port_log = 1;
  axi_read_case(16, `MHN_OP_READ_NO_SNP, txn);
  axi_read_case(16, `MHN_OP_READ_ONCE, txn + 12'h011);
  axi_read_case(0, `MHN_OP_READ_SHARED, txn + 12'h022);
  axi_read_case(0, `MHN_OP_READ_CLEAN, txn + 12'h033);
  axi_read_case(0, `MHN_OP_READ_UNIQUE, txn + 12'h044);
  axi_read_case(17, `MHN_OP_ATOMIC_LOAD, txn + 12'h055);
  axi_read_case(17, `MHN_OP_ATOMIC_SWAP, txn + 12'h066);
  axi_read_case(18, `MHN_OP_ATOMIC_COMPARE, txn + 12'h077);
  axi_read_case(18, `MHN_OP_ATOMIC_STORE, txn + 12'h088);
  axi_write_case(19, `MHN_OP_WRITE_NO_SNP_FULL, txn + 12'h099);
  axi_write_case(19, `MHN_OP_WRITE_UNIQUE_FULL, txn + 12'h0AA);
  axi_write_case(1, `MHN_OP_WRITE_BACK_FULL, txn + 12'h0BB);
  axi_backinv_case();
  drain();
  check_memory();
endtask

// DISPATCH
task run_test(string name);
  case (name)
    "axi_record_fields": test_axi_record_fields();
    default: super.run_test(name);
  endcase
endtask

endclass
