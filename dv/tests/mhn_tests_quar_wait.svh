// TESTS OF WRITE DATA THAT MEETS ITS NODE'S QUARANTINE
class mhn_tests_quar_wait extends mhn_tests_reset;
  function new(mhn_cfg c);
    super.new(c);
  endfunction

// WRITE KINDS
typedef enum int {
  WK_NOSNP_FULL = 0,
  WK_NOSNP_PTL = 1,
  WK_NOSNP_CANCEL = 2,  // WriteNoSnpPtl answered with two WriteDataCancel beats
  WK_UNIQUE_FULL = 3,
  WK_UNIQUE_PTL = 4,
  WK_BACK_UD = 5,  // WriteBackFull from UD, CopyBackWrData UC_PD
  WK_BACK_UC = 6,  // WriteBackFull from UC, clean data
  WK_CLEAN_UD = 7,  // WriteCleanFull from UD, CopyBackWrData UC_PD
  WK_EVICT_UC = 8  // WriteEvictFull from UC
} write_kind_e;

localparam int WriteKinds = 9;

// What ends R's wait: its own snoop timeout, a count fault at
// QUAR_THRESHOLD 1, a write data timeout of an earlier write, a CompAck
// timeout
typedef enum int {
  QC_SNOOP = 0,
  QC_THRESHOLD = 1,
  QC_WDATA = 2,
  QC_COMPACK = 3
} quar_cause_e;

// Verdict on a round's two beats
typedef enum int {
  V_TAKEN = 0,  // every beat is taken
  V_REFUSED = 1,  // a beat is refused
  V_EITHER = 2  // the boundary cycle is the slice's choice
} verdict_e;

function string write_kind_name(write_kind_e k);
  case (k)
    WK_NOSNP_FULL: return "WriteNoSnpFull";
    WK_NOSNP_PTL: return "WriteNoSnpPtl";
    WK_NOSNP_CANCEL: return "WriteNoSnpPtl cancelled";
    WK_UNIQUE_FULL: return "WriteUniqueFull";
    WK_UNIQUE_PTL: return "WriteUniquePtl";
    WK_BACK_UD: return "WriteBackFull UC_PD";
    WK_BACK_UC: return "WriteBackFull UC";
    WK_CLEAN_UD: return "WriteCleanFull UC_PD";
    default: return "WriteEvictFull UC";
  endcase
endfunction

function string cause_name(quar_cause_e c);
  case (c)
    QC_SNOOP: return "snoop timeout";
    QC_THRESHOLD: return "threshold";
    QC_WDATA: return "write data timeout";
    default: return "CompAck timeout";
  endcase
endfunction

function string offset_name(int x);
  return x < 0 ? $sformatf("%0d", x) : $sformatf("+%0d", x);
endfunction

function bit kind_copyback(write_kind_e k);
  return k >= WK_BACK_UD;
endfunction

// A copy-back from the owner that is taken as Resp I loses the owner's data
function bit kind_owner_loss(write_kind_e k);
  return k == WK_BACK_UD || k == WK_BACK_UC || k == WK_CLEAN_UD;
endfunction

// ONE WRITE OF R
// Slot 2 is R. Its write has its DBIDResp or CompDBIDResp and its data is
// held, so that the test places each beat on its own port cycle.
mhn_txn wr;  // R's write
write_kind_e wr_kind;
laddr_t wr_line;
line_t wr_old;  // memory before the write
int wr_dbid_port;  // port cycle of the DBIDResp

// The line and R's state for a write kind
task prepare_write(write_kind_e kind);
  wr_kind = kind;
  case (kind)
    WK_NOSNP_FULL, WK_NOSNP_PTL, WK_NOSNP_CANCEL: wr_line = fresh_nosnp_line();
    default: wr_line = fresh_line();
  endcase
  case (kind)
    WK_BACK_UD, WK_CLEAN_UD: make_state(2, wr_line, ST_UD);
    WK_BACK_UC, WK_EVICT_UC: make_state(2, wr_line, ST_UC);
    default: ;
  endcase
  wr_old = mem_line(wr_line);
endtask

// The write up to its DBIDResp or CompDBIDResp
task issue_write();
  mhn_agent r = env.agents[2];
  mhn_req_opts o = opts();
  bit [6:0] op;
  mhn_txn t;
  case (wr_kind)
    WK_NOSNP_FULL: op = `MHN_OP_WRITE_NO_SNP_FULL;
    WK_NOSNP_PTL, WK_NOSNP_CANCEL: op = `MHN_OP_WRITE_NO_SNP_PTL;
    WK_UNIQUE_FULL: op = `MHN_OP_WRITE_UNIQUE_FULL;
    WK_UNIQUE_PTL: op = `MHN_OP_WRITE_UNIQUE_PTL;
    WK_BACK_UD, WK_BACK_UC: op = `MHN_OP_WRITE_BACK_FULL;
    WK_CLEAN_UD: op = `MHN_OP_WRITE_CLEAN_FULL;
    default: op = `MHN_OP_WRITE_EVICT_FULL;
  endcase
  o.has_data = 1;
  o.data = env.rng.line();
  // some bytes of each beat, never none and never all
  o.be = {32'(env.rng.u32()) | 32'h0000_0101, 32'(env.rng.u32()) | 32'h0001_0001} & ~64'h8000_0000_8000_0000;
  o.cancel = wr_kind == WK_NOSNP_CANCEL;
  r.hold_wdata = 1;
  t = r.issue(op, pa_of(wr_line), o);
  wait_dbid(t);
  take_held(2, t);
  r.hold_wdata = 0;
  wr = t;
  wr_dbid_port = port_cycle_of(0, CH_RSP, cfg.slot_nid[2], kind_copyback(wr_kind) ? `MHN_RSP_COMP_DBID_RESP :
                               `MHN_RSP_DBID_RESP, t.txnid, t.issue_cycle);

  // the copy-back data is R's line as it stands
  if (kind_copyback(wr_kind)) begin
    mhn_line x = r.line(wr_line);
    t.wdata = x.data;
    t.wbe = '1;
    t.wpoison = x.poison;
    t.wresp = (wr_kind == WK_BACK_UD || wr_kind == WK_CLEAN_UD) ? `MHN_ST_UC_PD : `MHN_ST_UC;
  end
endtask

function bit [3:0] write_beat_opcode();
  if (kind_copyback(wr_kind)) return `MHN_DAT_COPY_BACK_WR_DATA;
  if (wr_kind == WK_NOSNP_CANCEL) return `MHN_DAT_WRITE_DATA_CANCEL;
  return `MHN_DAT_NON_COPY_BACK_WR_DATA;
endfunction

// One beat of R's write, valid at s_dat in the given cycle
task write_beat_at(int beat, int port);
  dat_t d = '{default: 0};
  wait_cycle(port - 2);
  d.opcode = write_beat_opcode();
  d.tgt = wr.home;
  d.txn = wr.dbid;
  d.resp = kind_copyback(wr_kind) ? wr.wresp : 3'd0;
  d.dataid = beat[0];
  d.be = (wr_kind == WK_NOSNP_CANCEL) ? 32'd0 : wr.wbe[beat*32+:32];
  d.data = wr.wdata[beat*256+:256];
  d.poison = wr.wpoison[beat*4+:4];
  wr.data_sent = 1;
  env.agents[2].send_dat(d, 1);
endtask

// Both beats, first_id first; a copy-back then leaves R's cache, a
// WriteClean leaves it clean
task place_beats(int first_port, int second_port, int first_id);
  mhn_agent r = env.agents[2];
  write_beat_at(first_id, first_port);
  write_beat_at(1 - first_id, second_port);
  if (kind_copyback(wr_kind)) begin
    if (wr_kind == WK_CLEAN_UD) r.set_state(wr_line, ST_UC);
    else r.set_state(wr_line, ST_I);
  end
  // a Comp that came before the beats left the write open
  r.finish(wr);
endtask

// AXI writes of a line whose AW was taken from a cycle on
function void writes_since(laddr_t l, int since, ref mhn_axi_wr_rec found[$]);
  found.delete();
  foreach (env.mem.wr_log[i])
    if (env.mem.wr_log[i].addr[47:6] == l && env.mem.wr_log[i].aw_cycle >= since) found.push_back(env.mem.wr_log[i]);
endfunction

// Faults of a class from R whose record names the line, merged ones included
function int line_faults(int cls, laddr_t l, int first);
  log_rec_t found[$];
  int n = 0;
  records_from(first, cls, cfg.slot_nid[2], found);
  foreach (found[k]) if (found[k].addr[47:6] == l) n += found[k].repeats + 1;
  return n;
endfunction

// QUARANTINED faults of R's write beats: the write data opcode and the DBID
function int refused_beats(int first);
  log_rec_t found[$];
  int n = 0;
  records_from(first, `MHN_FC_QUARANTINED, cfg.slot_nid[2], found);
  foreach (found[k])
    if (found[k].opcode == int'(write_beat_opcode()) && found[k].txn == wr.dbid) n += found[k].repeats + 1;
  return n;
endfunction

// THE OUTCOME OF ONE ROUND
// A write at its node's quarantine has one of two outcomes. With every beat
// taken it completes as usual: Comp OK, R's enabled bytes written once
// with WUSER 0, a copy-back's dirty data written and no OWNER_LOST. With a
// beat refused it ends as a write data timeout: a WriteNoSnp or
// WriteUnique gets Comp NDERR and writes nothing, a copy-back from the owner
// is posted with every WUSER bit set and logs OWNER_LOST, and a WriteEvict
// writes nothing. The checks below take the outcome the verdict gives, and
// the one the refused beats show when the verdict leaves the choice.
int round_fails;
int outcome_taken;
int outcome_refused;

task judge_write(string what, verdict_e verdict, bit late[2], int first, int since);
  mhn_axi_wr_rec w[$];
  line_t now = mem_line(wr_line);
  poison_t pz = env.mem.read_poison(wr_line);
  int refused = refused_beats(first);
  int lost = line_faults(`MHN_FC_OWNER_LOST, wr_line, first);
  int errors = mhn_log::errors;
  bit taken;
  bit posted;
  bit cancelled;
  line_t want;

  // the beats
  if (verdict == V_EITHER) taken = refused == 0;
  else taken = verdict == V_TAKEN;
  if (verdict == V_TAKEN) check(refused == 0, $sformatf("%s: no beat of R logged QUARANTINED (%0d)", what, refused));
  else if (verdict == V_REFUSED)
    check(refused == int'(late[0]) + int'(late[1]),
          $sformatf("%s: %0d beats of R logged QUARANTINED, expected %0d", what, refused,
                    int'(late[0]) + int'(late[1])));
  else check(refused <= 2, $sformatf("%s: at most two beats refused (%0d)", what, refused));
  if (taken) outcome_taken++;
  else outcome_refused++;
  begin
    string result = taken ? "completed" : "cancelled";
    mhn_log::info($sformatf("%s: %0d beats refused, so the write is %s", what, refused, result));
  end

  // the two outcomes exclude each other
  writes_since(wr_line, since, w);
  posted = 0;
  foreach (w[k]) if (w[k].user == 0) posted = 1;
  cancelled = wr.comp_err == `MHN_ERR_NDERR || lost != 0;
  foreach (w[k]) if (w[k].user != 0) cancelled = 1;
  check(!(posted && cancelled), $sformatf("%s: the write is not both posted and cancelled (%0d writes, Comp %0d, OWNER_LOST %0d)",
                                          what, w.size(), wr.comp_err, lost));

  // R's response
  if (!kind_copyback(wr_kind)) begin
    string err = taken ? "OK" : "NDERR";
    check(wr.done && wr.comp_err == (taken ? `MHN_ERR_OK : `MHN_ERR_NDERR),
          $sformatf("%s: R's Comp carries %s (done %0d, RespErr %0d)", what, err, wr.done, wr.comp_err));
    check(count_port(0, CH_RSP, cfg.slot_nid[2], `MHN_RSP_COMP, wr.txnid, since) == 1,
          $sformatf("%s: R gets one Comp", what));
  end

  // memory and OWNER_LOST
  case (wr_kind)
    WK_NOSNP_FULL, WK_UNIQUE_FULL, WK_BACK_UD, WK_CLEAN_UD, WK_EVICT_UC: want = wr.wdata;
    WK_NOSNP_PTL, WK_UNIQUE_PTL: want = merge_bytes(wr_old, wr.wdata, wr.wbe);
    default: want = wr_old;
  endcase
  if (taken) begin
    int n = (wr_kind == WK_NOSNP_CANCEL || wr_kind == WK_BACK_UC) ? 0 : 1;
    check(w.size() == n, $sformatf("%s: %0d AXI writes of the line, expected %0d", what, w.size(), n));
    foreach (w[k]) begin
      bemask_t strb = (wr_kind == WK_NOSNP_PTL || wr_kind == WK_UNIQUE_PTL) ? wr.wbe : '1;
      check(w[k].strb == strb && w[k].user == 0,
            $sformatf("%s: WSTRB %016h and WUSER %02h, expected %016h and 00", what, w[k].strb, w[k].user, strb));
    end
    check(now == want && pz == 0, $sformatf("%s: memory holds R's data unpoisoned (poison %02h)", what, pz));
    check(lost == 0, $sformatf("%s: no OWNER_LOST for the line (%0d)", what, lost));
  end else if (kind_owner_loss(wr_kind)) begin
    check(w.size() == 1, $sformatf("%s: one AXI write of the line (%0d)", what, w.size()));
    foreach (w[k])
      check(w[k].strb == '1 && w[k].user == '1,
            $sformatf("%s: the write sets every strobe and WUSER bit (%016h, %02h)", what, w[k].strb, w[k].user));
    check(pz == '1, $sformatf("%s: memory holds the line poisoned (%02h)", what, pz));
    check(lost == 1, $sformatf("%s: one OWNER_LOST of R for the line (%0d)", what, lost));
  end else begin
    check(w.size() == 0, $sformatf("%s: no AXI write of the line (%0d)", what, w.size()));
    check(now == wr_old && pz == 0, $sformatf("%s: memory unchanged (poison %02h)", what, pz));
    check(lost == 0, $sformatf("%s: no OWNER_LOST for the line (%0d)", what, lost));
  end
  if (mhn_log::errors != errors) begin
    round_fails++;
    $display("quar_write_data round failed: %s", what);
    show_records(what, first);
  end
endtask

// The records since index first: the cause's own and QUARANTINE of R, the
// refused beats and R's OWNER_LOST of the written line or of line y judged
// elsewhere, and no other
task judge_records(string what, int cause_cls, laddr_t y, int first);
  log_rec_t found[$];
  int n = 0;
  nid_t r_nid = cfg.slot_nid[2];
  records_from(first, cause_cls, r_nid, found);
  check(found.size() == 1, $sformatf("%s: one %s of R (%0d)", what, fault_name(cause_cls), found.size()));
  records_from(first, `MHN_FC_QUARANTINE, r_nid, found);
  check(found.size() == 1, $sformatf("%s: one QUARANTINE of R (%0d)", what, found.size()));
  for (int k = first; k < log_recs.size(); k++) begin
    log_rec_t x = log_recs[k];
    bit of_r = x.src_valid && x.src == r_nid;
    if (of_r && (x.cls == cause_cls || x.cls == `MHN_FC_QUARANTINE)) continue;
    if (of_r && x.cls == `MHN_FC_QUARANTINED && x.opcode == int'(write_beat_opcode()) && x.txn == wr.dbid) continue;
    if (of_r && x.cls == `MHN_FC_OWNER_LOST && (x.addr[47:6] == wr_line || x.addr[47:6] == y)) continue;
    n++;
    mhn_log::info($sformatf("%s: record %s src %03h", what, fault_name(x.cls), x.src));
  end
  check(n == 0, $sformatf("%s: no other record (%0d)", what, n));
  expect_quarantined(2, 1, what);
endtask

// THE RULE AT A SNOOP EXPIRY
// The snoop to R is valid at m_snp in cycle s and its deadline is D = s + T.
// A beat valid at the port by D is at the DAT input head no earlier than
// D + 1 and holds the expiry while it is there, so it is always taken. With
// no such beat at the head in D + 1, nothing holds the expiry, which is
// then E = D + 1, and a beat valid in E or later is refused. A beat valid
// at D holds E to D + 2 at least, and a beat valid in D + 1 right behind it
// is shown in that cycle and taken. Offsets count from D.
function bit late_at_snoop_expiry(int offset, int other);
  if (offset <= 0) return 0;
  return !(offset == 1 && other == 0);
endfunction

// SNOOP TIMEOUT ROUNDS
// R owns line Y in UC and never answers. Its write has its DBIDResp, then
// slot 0's ReadOnce of Y snoops R, whose SNP_TIMEOUT expires and
// quarantines it. R's two beats are valid at D + a and D + b. In the
// sharer variant R and slot 0 hold Y shared and slot 1's ReadUnique sends
// R SnpUnique, so the expiry poisons nothing.
task snoop_round(write_kind_e kind, int a, int b, bit owner = 1);
  int T = 24;
  nid_t r_nid = cfg.slot_nid[2];
  int first_id = env.rng.range(0, 1);
  string role = owner ? "owner" : "sharer";
  string what = $sformatf("%s, %s snoop timeout, beats at D%s and D%s", write_kind_name(kind), role,
                          offset_name(a), offset_name(b));
  bit late[2];
  verdict_e verdict;
  mhn_txn tr;
  laddr_t y;
  bit [31:0] w;
  int since;
  int first;
  int s;
  int i;
  int p0;
  int p1;

  early_setup();
  apb_write(`MHN_REG_SNP_TIMEOUT, T);
  apb_write(`MHN_REG_WDATA_TIMEOUT, 600);
  env.snp_timeout = T;
  apb_read(`MHN_REG_WDATA_TIMEOUT, w);
  check(w == 64, $sformatf("%s: WDATA_TIMEOUT 600 reads as its maximum 64 (%0d)", what, w));
  y = fresh_line();
  if (owner) make_state(2, y, ST_UC);
  else begin
    make_state(0, y, ST_SC);
    make_state(2, y, ST_SC);
  end
  prepare_write(kind);
  issue_write();
  drain_log();
  first = log_recs.size();
  since = mhn_log::cycle;
  env.leave_checks(env.agents[2]);
  env.agents[2].faults_total++;
  env.agents[2].silent_next_snoop = 1;

  tr = owner ? env.agents[0].issue(`MHN_OP_READ_ONCE, pa_of(y)) : env.agents[1].issue(`MHN_OP_READ_UNIQUE, pa_of(y));
  tr.no_data_check = 1;
  wait_snoop(r_nid, y, since, s, i, 200);
  if (s < 0) begin
    check(0, $sformatf("%s: R was snooped", what));
    return;
  end
  place_beats(s + T + a, s + T + b, first_id);
  step(6);
  p0 = port_cycle_of(1, CH_DAT, r_nid, write_beat_opcode(), wr.dbid, since);
  p1 = last_port_cycle_of(1, CH_DAT, r_nid, write_beat_opcode(), wr.dbid, since);
  check(p0 == s + T + a && p1 == s + T + b,
        $sformatf("%s: snoop in cycle %0d, beats valid in %0d and %0d", what, s, p0, p1));
  check(s + T + b < wr_dbid_port + 64,
        $sformatf("%s: the beats are in R's own write data wait (DBIDResp in %0d)", what, wr_dbid_port));
  mhn_log::info($sformatf("%s: DBIDResp in CYCLE %0d, snoop %0d, beats %0d and %0d", what, spec_cycle(wr_dbid_port),
                          spec_cycle(s), spec_cycle(p0), spec_cycle(p1)));
  wait_done(tr, 3000);
  if (!kind_copyback(kind)) wait_done(wr, 3000);
  mem_settle();
  step(100);
  drain_log();

  late[0] = late_at_snoop_expiry(a, b);
  late[1] = late_at_snoop_expiry(b, a);
  verdict = (late[0] || late[1]) ? V_REFUSED : V_TAKEN;
  judge_write(what, verdict, late, first, since);
  // the snoop's own records: SNP_TIMEOUT, and OWNER_LOST of Y from the owner
  check(line_faults(`MHN_FC_OWNER_LOST, y, first) == (owner ? 1 : 0),
        $sformatf("%s: %0d OWNER_LOST of R for Y", what, owner ? 1 : 0));
  check(line_faults(`MHN_FC_SNP_TIMEOUT, y, first) == 1, $sformatf("%s: SNP_TIMEOUT names Y", what));
  judge_records(what, `MHN_FC_SNP_TIMEOUT, y, first);
  check(tr.done && !tr.rejected, $sformatf("%s: the other node's read of Y completes", what));
endtask

// ROUNDS OF OTHER CAUSES
// The cause's own cycle gives D: the port cycle of R's faulty CompAck
// (threshold), or the deadline of the earlier write's data or of R's
// CompAck. A beat that is in well ahead of it is taken and a beat valid
// 100 cycles after it finds R quarantined, because QUAR_STATUS shows a
// quarantine within 64 cycles of its fault. Between them the quarantine's
// cycle is the slice's, so only an outcome that agrees with the beats
// refused passes. A write data expiry waits for a beat valid by D at the
// DAT head, so beats valid by D are taken. A beat valid after D can be
// held in the expiry cycle and then refused, as the specification allows
// for a flit that waits in an input queue past that cycle, so it is judged
// as between.
task other_round(quar_cause_e cause, write_kind_e kind, int a, int b);
  nid_t r_nid = cfg.slot_nid[2];
  int first_id = env.rng.range(0, 1);
  string what = $sformatf("%s, %s, beats at D%s and D%s", write_kind_name(kind), cause_name(cause), offset_name(a),
                          offset_name(b));
  int W = 64;
  int A = 16;
  bit late[2];
  verdict_e verdict;
  mhn_txn t1;
  mhn_txn tx;
  laddr_t l1;
  int since;
  int first;
  int d;
  int p0;
  int p1;
  int cause_cls;

  early_setup();
  cfg.rd_lat = 20;
  prepare_write(kind);
  case (cause)
    QC_THRESHOLD: begin
      issue_write();
      cause_cls = `MHN_FC_UNEXP_RSP;
    end
    QC_WDATA: begin
      apb_write(`MHN_REG_WDATA_TIMEOUT, W);
      env.agents[2].hold_wdata = 1;
      t1 = env.agents[2].issue(`MHN_OP_WRITE_NO_SNP_FULL, pa_of(fresh_nosnp_line()));
      wait_dbid(t1);
      take_held(2, t1);
      env.agents[2].hold_wdata = 0;
      l1 = t1.line;
      step(20);
      issue_write();
      cause_cls = `MHN_FC_WDATA_TIMEOUT;
    end
    default: begin
      apb_write(`MHN_REG_COMPACK_TIMEOUT, A);
      issue_write();
      env.agents[2].hold_compack = 1;
      tx = env.agents[2].issue(`MHN_OP_READ_SHARED, pa_of(fresh_line()));
      cause_cls = `MHN_FC_COMPACK_TIMEOUT;
    end
  endcase
  drain_log();
  first = log_recs.size();
  since = wr.issue_cycle;
  env.leave_checks(env.agents[2]);
  env.agents[2].faults_total++;

  // D of each cause
  case (cause)
    QC_THRESHOLD: begin
      apb_write(`MHN_REG_QUAR_THRESHOLD, 1);
      d = mhn_log::cycle + 20;
      // a CompAck of no transaction, UNEXP_RSP, valid at D
      fork
        begin
          rsp_t r = '{default: 0};
          wait_cycle(d - 2);
          r.opcode = `MHN_RSP_COMP_ACK;
          r.txn = txn_t'(12'hE40);
          env.agents[2].send_rsp_home(r);
        end
      join_none
    end
    QC_WDATA: begin
      int s1 = port_cycle_of(0, CH_RSP, r_nid, `MHN_RSP_DBID_RESP, t1.txnid, t1.issue_cycle);
      d = s1 + W;
      check(s1 >= 0 && wr_dbid_port > s1, $sformatf("%s: the first write's DBIDResp in %0d, R's in %0d", what, s1,
                                                  wr_dbid_port));
    end
    default: begin
      int n = 0;
      while (tx.beats != 2'b11 && n < 1000) begin
        step(1);
        n++;
      end
      d = last_port_cycle_of(0, CH_DAT, r_nid, `MHN_DAT_COMP_DATA, tx.txnid, tx.issue_cycle) + A;
      check(tx.beats == 2'b11 && d - A > wr_dbid_port,
            $sformatf("%s: R's CompData ends in %0d, its write's DBIDResp in %0d", what, d - A, wr_dbid_port));
    end
  endcase
  if (mhn_log::cycle > d + a - 3) begin
    check(0, $sformatf("%s: the first beat can still be placed (cycle %0d, D %0d)", what, mhn_log::cycle, d));
    return;
  end
  place_beats(d + a, d + b, first_id);
  step(6);
  p0 = port_cycle_of(1, CH_DAT, r_nid, write_beat_opcode(), wr.dbid, since);
  p1 = last_port_cycle_of(1, CH_DAT, r_nid, write_beat_opcode(), wr.dbid, since);
  check(p0 == d + a && p1 == d + b, $sformatf("%s: D %0d, beats valid in %0d and %0d", what, d, p0, p1));
  mhn_log::info($sformatf("%s: DBIDResp in CYCLE %0d, D %0d, beats %0d and %0d", what, spec_cycle(wr_dbid_port),
                          spec_cycle(d), spec_cycle(p0), spec_cycle(p1)));
  if (!kind_copyback(kind)) wait_done(wr, 3000);
  if (cause == QC_WDATA) begin
    int n = 0;
    while (!t1.got_comp && n < 3000) begin
      step(1);
      n++;
    end
  end
  mem_settle();
  step(100);
  drain_log();

  // the verdict
  late[0] = a >= 100;
  late[1] = b >= 100;
  if (b < 0 && cause != QC_COMPACK || b <= -8) verdict = V_TAKEN;
  else if (cause == QC_WDATA && a <= 0 && b <= 0) verdict = V_TAKEN;
  else if (late[1]) verdict = V_REFUSED;
  else verdict = V_EITHER;
  judge_write(what, verdict, late, first, since);
  judge_records(what, cause_cls, wr_line, first);

  // the first write gets Comp NDERR and writes nothing
  if (cause == QC_WDATA) begin
    check(t1.got_comp && t1.comp_err == `MHN_ERR_NDERR,
          $sformatf("%s: the timed-out write gets Comp NDERR (%0d)", what, t1.comp_err));
    check(env.mem.writes_to(l1) == 0, $sformatf("%s: the timed-out write writes nothing", what));
    give_up(2, t1);
  end
  if (cause == QC_COMPACK) give_up(2, tx);
  env.agents[2].hold_compack = 0;
endtask

// QUARANTINE SWEEP OF WRITE DATA
// Every write kind meets each placement of its beats around a snoop
// expiry, and a few placements around the other causes of a quarantine.
// Each round starts from reset.
int snoop_pairs[$] = '{-5, -4, -2, -1, -4, 0, -1, 0, 0, 1, -1, 1, -3, 1, 0, 2, -4, 4, -2, 3, 1, 2, 2, 3, 1, 4};
int threshold_pairs[$] = '{-8, -6, 0, 1, 1, 2, 3, 4, -1, 6, 100, 101};
int wdata_pairs[$] = '{-3, -2, 0, 1, -1, 1, 1, 2, 2, 3, -2, 4, 100, 101};
int compack_pairs[$] = '{-10, -9, -1, 0, 0, 1, 1, 2, -2, 2, 100, 101};

task test_quar_write_data_sweep();
  int rounds[$];
  int n_snoop = snoop_pairs.size() / 2;
  // every round is judged on its own, so a failing one must not end the run
  mhn_log::max_errors = 100000;
  round_fails = 0;
  outcome_taken = 0;
  outcome_refused = 0;
  for (int k = 0; k < WriteKinds; k++)
    for (int p = 0; p < n_snoop; p++) rounds.push_back(k * 100 + p);
  for (int k = rounds.size() - 1; k > 0; k--) begin
    int j = env.rng.range(0, k);
    int x = rounds[k];
    rounds[k] = rounds[j];
    rounds[j] = x;
  end
  foreach (rounds[k]) begin
    int p = rounds[k] % 100;
    snoop_round(write_kind_e'(rounds[k] / 100), snoop_pairs[2 * p], snoop_pairs[2 * p + 1]);
  end
  for (int p = 0; p < n_snoop; p++)
    snoop_round(write_kind_e'(env.rng.range(0, WriteKinds - 1)), snoop_pairs[2 * p], snoop_pairs[2 * p + 1], 0);
  for (int p = 0; p < threshold_pairs.size() / 2; p++)
    other_round(QC_THRESHOLD, write_kind_e'(env.rng.range(0, WriteKinds - 1)), threshold_pairs[2 * p],
                threshold_pairs[2 * p + 1]);
  for (int p = 0; p < wdata_pairs.size() / 2; p++)
    other_round(QC_WDATA, write_kind_e'(env.rng.range(0, WriteKinds - 1)), wdata_pairs[2 * p],
                wdata_pairs[2 * p + 1]);
  for (int p = 0; p < compack_pairs.size() / 2; p++)
    other_round(QC_COMPACK, write_kind_e'(env.rng.range(0, WriteKinds - 1)), compack_pairs[2 * p],
                compack_pairs[2 * p + 1]);
  $display("quar_write_data_sweep: %0d rounds, %0d completed, %0d cancelled, %0d failed", outcome_taken +
           outcome_refused, outcome_taken, outcome_refused, round_fails);
  early_setup();
  drain();
  check_memory();
endtask

// DISPATCH
task run_test(string name);
  case (name)
    "quar_write_data_sweep": test_quar_write_data_sweep();
    default: super.run_test(name);
  endcase
endtask

endclass
