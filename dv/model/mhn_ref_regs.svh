// REGISTER STATE
bit [31:0] log_w[4];
bit [3:0] log_w_read;
int unsigned c_drain;  // last cycle LOG_STATUS.COUNT read 0
bit drained;
int unsigned n_log_unread_pop;
int unsigned overflow_seen;
int unsigned c_class_clear[32];
int unsigned c_node_clear[32];
int unsigned c_node_wclear[32];  // NODE_FAULTS writes only
int unsigned c_rel_done[32];
bit rel_done_v[32];
bit [5:0] irq_en;
int unsigned c_irq_en;
int unsigned c_fault_clear;
bit init_done;
localparam int RELEASE_MAX = 4096 * 78;  // sweep bound over the sets, before owned lines
int unsigned c_rel_ask[32];

function automatic void apb_reset();
  log_w_read = '0;
  drained = 0;
  irq_en = '0;
  c_irq_en = 0;
  c_fault_clear = 0;
  init_done = 0;
  for (int i = 0; i < 32; i++) begin
    c_class_clear[i] = 0;
    c_node_clear[i]  = 0;
    c_node_wclear[i] = 0;
    rel_done_v[i] = 0;
  end
endfunction

function automatic bit apb_mapped(bit [11:0] a);
  if (a[1:0] != 0) return 0;
  if (a inside {`MHN_REG_ID, `MHN_REG_STATUS, `MHN_REG_IRQ_STATUS, `MHN_REG_IRQ_ENABLE, `MHN_REG_SNP_TIMEOUT,
                  `MHN_REG_WDATA_TIMEOUT, `MHN_REG_COMPACK_TIMEOUT, `MHN_REG_PULL_TIMEOUT, `MHN_REG_CREDIT_TIMEOUT,
                  `MHN_REG_QUAR_THRESHOLD, `MHN_REG_QUAR_STATUS, `MHN_REG_QUAR_RELEASE, `MHN_REG_LOG_STATUS,
                  `MHN_REG_LOG_POP, `MHN_REG_LOG_W0, `MHN_REG_LOG_W1, `MHN_REG_LOG_W2, `MHN_REG_LOG_W3,
                  `MHN_REG_CYCLE})
    return 1;
  return a >= `MHN_REG_CLASS_COUNT && a < `MHN_REG_NODE_FAULTS + 12'h80;
endfunction

function automatic int clamp_to(bit [31:0] v, int mx);
  int c = v[11:0];
  if (c < `MHN_TO_MIN) c = `MHN_TO_MIN;
  if (c > mx) c = mx;
  return c;
endfunction

function automatic bit [31:0] strb_merge(bit [31:0] old_v, bit [31:0] new_v, bit [3:0] strb);
  bit [31:0] r = old_v;
  for (int i = 0; i < 4; i++) if (strb[i]) r[i*8+:8] = new_v[i*8+:8];
  return r;
endfunction

function automatic bit [31:0] node_word(int s);
  return {14'd0, nt_trusted[s], nt_valid[s], 5'd0, nt_nid[s]};
endfunction

// Release of a quarantined caching slot. Releases wait their turn and one
// sweep runs at a time, so the ports show only the request and the end.
// Until the end a lookup may still find the node as owner (OWNER_LOST of
// the lookup); at the end every line it still owns has been posted
// poisoned by the sweep.
function automatic void release_slot(int s);
  releasing[s] = 1;
  c_rel_ask[s] = cyc;
  if (s >= 16) begin
    release_done(s);
    return;
  end
  if (trace) $display("mhn_ref %0d release of slot %0d asked", cyc, s);
  // Each line the node owns now is lost once, by a lookup or by the sweep,
  // and either logs the one OWNER_LOST predicted here. A sweep under any
  // traffic ends within RELEASE_MAX, and at most fifteen others go first.
  foreach (lines[l]) begin
    rm_line L = lines[l];
    L.cst[s] = RM_I;
    if (L.own_v && L.own == s) begin
      rm_fault f = predict(`MHN_FC_OWNER_LOST, 0, nt_nid[s], 1, "owner waiting for its release sweep");
      f.addr = {L.line, 6'd0};
      f.line_known = 1;
      f.window = 16 * RELEASE_MAX + LOG_WINDOW;
      f.at_release = 1;
      f.optional = L.own_unsure;
      // a waiting request of the line may have looked it up before the ask
      foreach (L.q[i])
        if (!(L.q[i].st inside {TS_DONE, TS_RETRIED, TS_REJECT}) && !L.q[i].bi && L.q[i].c_req < f.c_fault) begin
          f.window += f.c_fault - L.q[i].c_req;
          f.c_fault = L.q[i].c_req;
        end
    end
  end
endfunction

// The sweep has ended: the node's presence is cleared everywhere and the
// lines it still owned are lost
function automatic void release_done(int s);
  if (trace) $display("mhn_ref %0d release of slot %0d seen done", cyc, s);
  if (s < 16)
    foreach (lines[l]) begin
      rm_line L = lines[l];
      if (L.own_v && L.own == s && L.own_unsure) begin
        // a kept record was written poisoned by the sweep, if at all, as a
        // second write of the line's newest poisoned value
        L.own_v = 0;
        L.own_unsure = 0;
      end else if (L.own_v && L.own == s) begin
        // A request whose lookup came before the sweep and whose memory
        // read has already gone out gets the line from before the poisoning.
        foreach (L.q[i])
          if (L.q[i].planned && !L.q[i].released && L.q[i].need_data && L.q[i].ar_seen && !L.q[i].exp_fixed &&
              !L.q[i].pull && !rm_op_atomic(L.q[i].r.op))
            fix_expect(L.q[i]);
        lose_line(L, "release sweep");
        L.own_v = 0;
      end
      L.pres[s] = 0;
    end
  quar[s] = 0;
  releasing[s] = 0;
  node_fault_n[s] = 0;
  c_node_clear[s] = cyc;
  c_rel_done[s] = cyc;
  rel_done_v[s] = 1;
  release_edge_before(s);
  foreach (faults[i])
    if (faults[i].rel_edge && !faults[i].edge_rel_v && faults[i].src_valid && faults[i].nid == nt_nid[s]) begin
      faults[i].edge_rel_v = 1;
      faults[i].c_edge_rel = cyc;
    end
endfunction

// RELEASE EDGE
// An input judges a flit some cycles after its port cycle, and the ports
// do not show when a release takes effect (a caching slot's sweep end is
// seen only at a register read). A flit of the node valid at the port
// within LOG_WINDOW cycles of the release end may therefore fall on either
// side: refused as QUARANTINED, which the release clears from NODE_FAULTS,
// or taken under its own class, which counts after the release.

// A flit refused just before the end may have been taken after it instead
function automatic void release_edge_before(int s);
  foreach (faults[i]) begin
    rm_fault f = faults[i];
    if (f.matched || f.fc != `MHN_FC_QUARANTINED || !f.src_valid || f.nid != nt_nid[s]) continue;
    if (f.chan < 2 || f.c_fault + LOG_WINDOW < cyc) continue;
    f.rel_edge = 1;
    if (f.chan == 3 && f.op inside {`MHN_DAT_COPY_BACK_WR_DATA, `MHN_DAT_NON_COPY_BACK_WR_DATA,
                                    `MHN_DAT_WRITE_DATA_CANCEL})
      f.alt[`MHN_FC_UNEXP_DAT] = 1;
    else begin
      // a late snoop answer taken after the end is dropped with no fault
      f.alt |= (32'd1 << `MHN_FC_UNEXP_RSP) | (32'd1 << `MHN_FC_DUP_COMPACK) | (32'd1 << `MHN_FC_UNEXP_DAT) |
          (32'd1 << `MHN_FC_DUP_SNPRESP);
      f.optional = 1;
    end
  end
endfunction

// A flit taken just after the end may have been refused before it
function automatic bit released_lately(int s);
  return s >= 0 && !quar[s] && rel_done_v[s] && cyc <= c_rel_done[s] + LOG_WINDOW;
endfunction

function automatic void apb_write(bit [11:0] a, bit [31:0] wd, bit [3:0] strb);
  int s;
  if (a >= `MHN_REG_NODE && a < `MHN_REG_NODE + 12'h80) begin
    bit [31:0] nw;
    s  = (a - `MHN_REG_NODE) >> 2;
    nw = strb_merge(node_word(s), wd, strb);
    if ((nw[10:0] != nt_nid[s] || nw[16] != nt_valid[s]) && nt_valid[s] && !quar[s])
      fail("STIMULUS", $sformatf(
           "NODE[%0d] NID or VALID changed while the slot is valid and not quarantined", s));
    nt_nid[s] = nw[10:0];
    nt_valid[s] = nw[16];
    nt_trusted[s] = nw[17];
    return;
  end
  if (a >= `MHN_REG_CLASS_COUNT && a < `MHN_REG_NODE) begin
    s = (a - `MHN_REG_CLASS_COUNT) >> 2;
    class_n[s] = 0;
    c_class_clear[s] = cyc;
    return;
  end
  if (a >= `MHN_REG_NODE_FAULTS) begin
    s = (a - `MHN_REG_NODE_FAULTS) >> 2;
    node_fault_n[s] = 0;
    c_node_clear[s] = cyc;
    c_node_wclear[s] = cyc;
    return;
  end
  case (a)
    `MHN_REG_SNP_TIMEOUT:
    if (strb[0] || strb[1]) to_snp = clamp_to(strb_merge(to_snp, wd, strb), `MHN_TO_SNP_MAX);
    `MHN_REG_WDATA_TIMEOUT:
    if (strb[0] || strb[1]) begin
      int v = clamp_to(strb_merge(to_wdata, wd, strb), `MHN_TO_WDATA_MAX);
      if (v != to_wdata) c_wdata_set = int'(cyc);
      to_wdata = v;
    end
    `MHN_REG_COMPACK_TIMEOUT:
    if (strb[0] || strb[1]) begin
      int v = clamp_to(strb_merge(to_compack, wd, strb), `MHN_TO_COMPACK_MAX);
      if (v != to_compack) c_compack_set = int'(cyc);
      to_compack = v;
    end
    `MHN_REG_PULL_TIMEOUT:
    if (strb[0] || strb[1]) begin
      int v = clamp_to(strb_merge(to_pull, wd, strb), `MHN_TO_PULL_MAX);
      if (v != to_pull) c_pull_set = int'(cyc);
      to_pull = v;
    end
    `MHN_REG_CREDIT_TIMEOUT:
    if (strb[0] || strb[1])
      to_credit = clamp_to(strb_merge(to_credit, wd, strb), `MHN_TO_CREDIT_MAX);
    `MHN_REG_QUAR_THRESHOLD: if (strb[0]) quar_thr = wd[7:0];
    `MHN_REG_QUAR_RELEASE: begin
      s = wd[4:0];
      if (strb[0] && quar[s] && !releasing[s]) release_slot(s);
    end
    `MHN_REG_LOG_POP: log_pop();
    `MHN_REG_IRQ_STATUS: if (strb[0] && wd[`MHN_IRQ_FAULT]) c_fault_clear = cyc;
    `MHN_REG_IRQ_ENABLE:
    if (strb[0]) begin
      irq_en   = wd[5:0];
      c_irq_en = cyc;
    end
    `MHN_REG_LOG_STATUS: ;
    default: ;
  endcase
endfunction

// Bounds on a counter read at this cycle: faults logged for certain, and
// faults that may have been logged
function automatic void count_bounds(bit by_class, int idx, output int lo, output int hi);
  lo = 0;
  hi = 0;
  foreach (faults[i]) begin
    rm_fault f = faults[i];
    bit mine;
    bit maybe;
    if (by_class) begin
      if (f.c_fault < c_class_clear[idx]) continue;
      mine  = f.fc == idx && f.alt == 0;
      maybe = f.fc == idx || f.alt[idx];
    end else if (f.rel_edge) begin
      // cleared by a NODE_FAULTS write after it, or by a later release
      if (f.c_fault < c_node_wclear[idx] || !f.src_valid || slot_of(f.nid) != idx) continue;
      if (f.edge_rel_v && c_node_clear[idx] > f.c_edge_rel) continue;
      mine  = f.matched && f.matched_fc != `MHN_FC_QUARANTINED && fc_counts(f.matched_fc);
      maybe = mine || !f.matched;
    end else begin
      if (f.c_fault < c_node_clear[idx] || !fc_counts(
              f.fc
          ) || !f.src_valid || slot_of(
              f.nid
          ) != idx)
        continue;
      mine  = 1;
      maybe = 1;
    end
    if (maybe) hi++;
    if (mine && !f.optional && cyc > f.c_fault + f.window) lo++;
  end
endfunction

function automatic void apb_read(bit [11:0] a, bit [31:0] rd);
  int s;
  int lo;
  int hi;
  if (a >= `MHN_REG_NODE && a < `MHN_REG_NODE + 12'h80) begin
    s = (a - `MHN_REG_NODE) >> 2;
    if (rd != node_word(s))
      fail("REGISTER", $sformatf("NODE[%0d] reads %h, written %h", s, rd, node_word(s)));
    return;
  end
  if (a >= `MHN_REG_CLASS_COUNT && a < `MHN_REG_NODE) begin
    s = (a - `MHN_REG_CLASS_COUNT) >> 2;
    count_bounds(1, s, lo, hi);
    if (s == 0 || s > `MHN_FC_BAD_TGT) begin
      if (rd != 0) fail("REGISTER", $sformatf("CLASS_COUNT[%0d] reads %0d, must read 0", s, rd));
    end else if (rd < lo || rd > hi)
      fail("COUNTER", $sformatf(
           "CLASS_COUNT[%0d] (%s) reads %0d, model expects %0d to %0d", s, rm_fc_name(s), rd, lo, hi
           ));
    return;
  end
  if (a >= `MHN_REG_NODE_FAULTS) begin
    s = (a - `MHN_REG_NODE_FAULTS) >> 2;
    if (releasing[s]) return;
    count_bounds(0, s, lo, hi);
    if (rd[31:16] != 0 || rd < lo || rd > hi)
      fail("COUNTER", $sformatf(
           "NODE_FAULTS[%0d] reads %0d, model expects %0d to %0d", s, rd, lo, hi));
    return;
  end
  case (a)
    `MHN_REG_ID: if (rd != `MHN_ID_VALUE) fail("REGISTER", $sformatf("ID reads %h", rd));
    `MHN_REG_STATUS: begin
      if (rd[0] != init_done)
        fail("REGISTER", $sformatf("STATUS.INIT_DONE reads %0d, model %0d", rd[0], init_done));
      if (!rd[1]) for (int i = 0; i < 32; i++) if (releasing[i]) release_done(i);
    end
    `MHN_REG_SNP_TIMEOUT:
    if (rd != to_snp)
      fail("REGISTER", $sformatf("SNP_TIMEOUT reads %0d, expected %0d", rd, to_snp));
    `MHN_REG_WDATA_TIMEOUT:
    if (rd != to_wdata)
      fail("REGISTER", $sformatf("WDATA_TIMEOUT reads %0d, expected %0d", rd, to_wdata));
    `MHN_REG_COMPACK_TIMEOUT:
    if (rd != to_compack)
      fail("REGISTER", $sformatf("COMPACK_TIMEOUT reads %0d, expected %0d", rd, to_compack));
    `MHN_REG_PULL_TIMEOUT:
    if (rd != to_pull)
      fail("REGISTER", $sformatf("PULL_TIMEOUT reads %0d, expected %0d", rd, to_pull));
    `MHN_REG_CREDIT_TIMEOUT:
    if (rd != to_credit)
      fail("REGISTER", $sformatf("CREDIT_TIMEOUT reads %0d, expected %0d", rd, to_credit));
    `MHN_REG_QUAR_THRESHOLD:
    if (rd != quar_thr)
      fail("REGISTER", $sformatf("QUAR_THRESHOLD reads %0d, expected %0d", rd, quar_thr));
    `MHN_REG_IRQ_ENABLE:
    if (rd != irq_en) fail("REGISTER", $sformatf("IRQ_ENABLE reads %h, expected %h", rd, irq_en));
    `MHN_REG_QUAR_STATUS: begin
      for (int i = 0; i < 32; i++) begin
        if (releasing[i]) begin
          if (!rd[i]) release_done(i);
        end else if (!quar[i] && rd[i])
          fail("QUARANTINE", $sformatf(
               "QUAR_STATUS shows slot %0d, which the model never quarantined", i));
        else if (quar[i] && !rd[i] && cyc > c_quar[i] + LOG_WINDOW)
          fail("QUARANTINE", $sformatf(
               "QUAR_STATUS misses slot %0d, quarantined at cycle %0d", i, c_quar[i]));
        if (quar[i] && rd[i] && c_quar_shown[i] < int'(c_quar[i])) c_quar_shown[i] = cyc;
      end
    end
    `MHN_REG_LOG_STATUS: begin
      if (rd[5:0] > `MHN_LOG_N || rd[15:9] != 0 || rd[7:6] != 0)
        fail("REGISTER", $sformatf("LOG_STATUS reads %h", rd));
      if (rd[5:0] == 0) begin
        drained = 1;
        c_drain = cyc;
      end
      if (rd[31:16] > overflow_seen) overflow_seen = rd[31:16];
    end
    `MHN_REG_LOG_W0: begin
      log_w[0] = rd;
      log_w_read[0] = 1;
    end
    `MHN_REG_LOG_W1: begin
      log_w[1] = rd;
      log_w_read[1] = 1;
    end
    `MHN_REG_LOG_W2: begin
      log_w[2] = rd;
      log_w_read[2] = 1;
    end
    `MHN_REG_LOG_W3: begin
      log_w[3] = rd;
      log_w_read[3] = 1;
    end
    `MHN_REG_CYCLE:
    if (rd > cyc || rd + 2 < cyc)
      fail("REGISTER", $sformatf("CYCLE reads %0d in cycle %0d", rd, cyc));
    default: ;
  endcase
endfunction

function automatic void apb_step(bit psel, bit penable, bit pwrite, bit [11:0] paddr,
                                 bit [31:0] pwdata, bit [3:0] pstrb, bit pready, bit [31:0] prdata,
                                 bit pslverr);
  bit [11:0] a = paddr;
  if (!(psel && penable && pready)) return;
  if (!apb_mapped(a)) begin
    if (!pslverr)
      fail("REGISTER", $sformatf("APB access to unmapped address %h without PSLVERR", a));
    if (!pwrite && prdata != 0)
      fail("REGISTER", $sformatf("APB read of unmapped address %h returns %h", a, prdata));
    return;
  end
  if (pslverr) begin
    if (!(pwrite && pstrb != 4'hF))
      fail("REGISTER", $sformatf("PSLVERR on a %s of %h", pwrite ? "write" : "read", a));
    return;
  end
  if (pwrite) apb_write(a, pwdata, pstrb);
  else apb_read(a, prdata);
endfunction

// LOG RECORDS

function automatic bit rec_match(rm_fault f, int cls, int chan, bit trkv, int trk_i, bit [6:0] op,
                                 rm_line_t line, rm_txn_t txn, rm_nid_t nid, bit srcv,
                                 int unsigned rc, output string diff);
  diff = "";
  if (!(f.fc == cls || f.alt[cls])) diff = {diff, " class"};
  // bits 6:5 of word 0 are reserved and read 0
  if (chan != 0) diff = {diff, " reserved bits"};
  if (f.nid_known && (f.src_valid != srcv || (srcv && f.nid != nid))) diff = {diff, " source"};
  if (f.txn_known && f.txn != txn) diff = {diff, " TxnID"};
  if (f.op_known && f.op != op) diff = {diff, " opcode"};
  if (f.trk_known) begin
    int et = (f.tx != null) ? f.tx.trk : f.trk;
    if (f.tx != null && et < 0) et = -2;  // tracker never seen: not compared
    if (et == -1 && trkv) diff = {diff, " tracker"};
    if (et >= 0 && (!trkv || trk_i != et)) diff = {diff, " tracker"};
  end
  if (f.line_known && line != f.addr[47:6]) diff = {diff, " line"};
  if (rc < f.c_fault || rc > f.c_fault + f.window) diff = {diff, " cycle"};
  return diff == "";
endfunction

function automatic void log_pop();
  int cls;
  int chan;
  bit trkv;
  int trk_i;
  bit [6:0] op;
  rm_line_t line;
  rm_txn_t txn;
  rm_nid_t nid;
  bit srcv;
  int unsigned rc;
  string best_diff;
  int best = -1;
  int best_n = 99;
  int repeat_n;
  if (log_w_read != 4'hF) begin
    if (log_w_read != 0 || log_w[0] != 0) n_log_unread_pop++;
    log_w_read = '0;
    return;
  end
  log_w_read = '0;
  if (log_w[0] == 0 && log_w[1] == 0 && log_w[2] == 0 && log_w[3] == 0) return;  // empty log
  cls = log_w[0][4:0];
  chan = log_w[0][6:5];
  trkv = log_w[0][7];
  trk_i = log_w[0][14:8];
  op = log_w[0][21:15];
  line = {log_w[0][31:22], log_w[2]};
  txn = log_w[1][11:0];
  nid = log_w[1][22:12];
  srcv = log_w[1][23];
  rc = log_w[3];
  log_seen++;
  repeat_n = log_w[1][31:24];
  if (trace)
    $display("mhn_ref %0d LOG record %s src %0h/%0d TxnID %0h opcode %0h trk %0d/%0d line %h CYCLE %0d REPEAT %0d", cyc,
             rm_fc_name(cls), nid, srcv, txn, op, trk_i, trkv, line, rc, repeat_n);
  if (!trkv && trk_i != 0)
    fail(
        "LOG", $sformatf(
        "record %h %h %h %h has reserved or unused bits set", log_w[0], log_w[1], log_w[2], log_w[3]
        ));
  if (rc > cyc)
    fail("LOG", $sformatf("record CYCLE %0d is later than the read in cycle %0d", rc, cyc));
  foreach (faults[i]) begin
    string d;
    int n;
    if (faults[i].matched) continue;
    if (rec_match(faults[i], cls, chan, trkv, trk_i, op, line, txn, nid, srcv, rc, d)) begin
      faults[i].matched = 1;
      faults[i].matched_fc = cls;
      take_repeats(repeat_n, cls, nid, srcv, rc);
      return;
    end
    n = 0;
    foreach (d[j]) if (d[j] == " ") n++;
    if (faults[i].fc == cls && n < best_n) begin
      best_n = n;
      best = i;
      best_diff = d;
    end
  end
  if (swap_merged(cls, chan, trkv, trk_i, op, line, txn, nid, srcv, rc)) begin
    take_repeats(repeat_n, cls, nid, srcv, rc);
    return;
  end
  if (early_victim(cls, chan, trkv, trk_i, op, line, txn, nid, srcv, rc, repeat_n)) return;
  log_unpredicted++;
  fail("LOG", $sformatf(
       "record %s channel %0d src %0h/%0d TxnID %0h opcode %0h trk %0d/%0d line %h cycle %0d matches no predicted fault%s",
       rm_fc_name(
           cls
       ),
       chan,
       nid,
       srcv,
       txn,
       op,
       trk_i,
       trkv,
       line,
       rc,
       best < 0 ? "" : $sformatf(
           "; nearest (%s, cycle %0d, %s) differs in%s",
           rm_fc_name(
               faults[best].fc
           ),
           faults[best].c_fault,
           faults[best].why,
           best_diff
       )
       ));
endfunction

// MERGED RECORDS
// A fault of the class and node of a record still waiting is merged into
// it and counted in REPEAT. Which faults merged is not visible, so the
// oldest unmatched ones that the record's CYCLE allows are taken.

function automatic bit merge_fits(rm_fault f, int cls, rm_nid_t nid, bit srcv, int unsigned rc);
  if (f.matched || !(f.fc == cls || f.alt[cls])) return 0;
  if (f.src_valid != srcv || (srcv && f.nid != nid)) return 0;
  return f.c_fault <= rc && rc <= f.c_fault + f.window;
endfunction

function automatic void take_repeats(int repeat_n, int cls, rm_nid_t nid, bit srcv, int unsigned rc);
  int got = 0;
  int want = repeat_n;
  // a saturated count stands for 255 or more
  if (repeat_n == 255) want = faults.size();
  for (int pass = 0; pass < 2 && got < want; pass++)
    foreach (faults[i]) begin
      rm_fault f = faults[i];
      if (got >= want) break;
      if (f.optional != pass || !merge_fits(f, cls, nid, srcv, rc)) continue;
      f.matched = 1;
      f.matched_fc = cls;
      f.merged = 1;
      f.merged_rc = rc;
      got++;
    end
  if (got < repeat_n && cls == `MHN_FC_OWNER_LOST && srcv && owns_quarantined(nid)) begin
    rm_early_lost e = new;
    e.nid = nid;
    e.rc = rc;
    e.left = repeat_n - got;
    early_lost.push_back(e);
    got = repeat_n;
  end
  if (got < repeat_n)
    fail("LOG", $sformatf("record %s of %0h/%0d at cycle %0d has REPEAT %0d, but only %0d such faults were due",
                          rm_fc_name(cls), nid, srcv, rc, repeat_n, got));
endfunction

// A record whose fields match a fault already taken as merged into an
// earlier record: that fault has its own record after all, and another
// fault that fits the earlier record takes its place there
function automatic bit swap_merged(int cls, int chan, bit trkv, int trk_i, bit [6:0] op, rm_line_t line,
                                   rm_txn_t txn, rm_nid_t nid, bit srcv, int unsigned rc);
  foreach (faults[i]) begin
    rm_fault f = faults[i];
    string d;
    if (!f.merged) continue;
    f.matched = 0;
    if (rec_match(f, cls, chan, trkv, trk_i, op, line, txn, nid, srcv, rc, d)) begin
      foreach (faults[j]) begin
        rm_fault g = faults[j];
        if (j == i || !merge_fits(g, cls, nid, srcv, f.merged_rc)) continue;
        g.matched = 1;
        g.matched_fc = cls;
        g.merged = 1;
        g.merged_rc = f.merged_rc;
        f.matched = 1;
        f.matched_fc = cls;
        f.merged = 0;
        return 1;
      end
    end
    f.matched = 1;
  end
  return 0;
endfunction

// EARLY VICTIM RECORDS
// A back-invalidation logs OWNER_LOST for a victim of a quarantined owner
// when its lookup takes the way, which the ports show only with the
// poisoned write of the victim. A record read before that write is held
// when the model has the named line owned by that quarantined node, and
// each fault it stands for must then be met by such a write within
// LIFE_MAX cycles of the record, since the back-invalidation retires
// within LIFE_MAX of its lookup.
//
// A request whose lookup finds the owner quarantined can leave the same
// trace. The slice may read the line from memory for the poisoned write,
// which the model takes as a fill read, so the model plans the request
// only at that write, and the record can be read first. The lookup's own
// fault then takes the held record when its fields match.

function automatic bit owns_quarantined(rm_nid_t nid);
  int s = slot_of(nid);
  if (s < 0 || s >= 16 || !quar[s]) return 0;
  foreach (lines[l]) if (lines[l].own_v && lines[l].own == s) return 1;
  return 0;
endfunction

function automatic bit early_victim(int cls, int chan, bit trkv, int trk_i, bit [6:0] op, rm_line_t line,
                                    rm_txn_t txn, rm_nid_t nid, bit srcv, int unsigned rc, int repeat_n);
  rm_early_lost e;
  rm_line L;
  if (cls != `MHN_FC_OWNER_LOST || chan != 0 || !trkv || !srcv || !lines.exists(line)) return 0;
  L = lines[line];
  if (!L.own_v || !quar[L.own] || nt_nid[L.own] != nid) return 0;
  e = new;
  e.line = line;
  e.line_open = 1;
  e.nid = nid;
  e.rc = rc;
  e.left = repeat_n + 1;
  e.trk = trk_i;
  e.op = op;
  e.txn = txn;
  early_lost.push_back(e);
  if (trace) $display("mhn_ref %0d holds OWNER_LOST record of %0h for line %h (CYCLE %0d, REPEAT %0d)", cyc, nid,
                      line, rc, repeat_n);
  return 1;
endfunction

// Takes the held record that a poisoned victim write of a line nid owned
// belongs to
function automatic bit take_early_victim(rm_line_t line, rm_nid_t nid);
  int pick = -1;
  foreach (early_lost[i]) begin
    rm_early_lost e = early_lost[i];
    if (e.nid != nid || e.rc + LIFE_MAX < cyc || e.rc > cyc + LOG_WINDOW) continue;
    if (e.line_open && e.line == line) begin
      pick = i;
      break;
    end
    if (pick < 0 && e.left > int'(e.line_open)) pick = i;
  end
  if (pick < 0) return 0;
  if (early_lost[pick].line_open && early_lost[pick].line == line) early_lost[pick].line_open = 0;
  early_lost[pick].left--;
  if (early_lost[pick].left == 0) early_lost.delete(pick);
  return 1;
endfunction

// Takes the held record that the OWNER_LOST fault f of a lookup stands for:
// the record of its own line first, else one with faults merged into it
function automatic bit take_early_lookup(rm_fault f);
  int pick = -1;
  bit named = 0;
  foreach (early_lost[i]) begin
    rm_early_lost e = early_lost[i];
    string d;
    if (e.nid != f.nid) continue;
    if (e.line_open && rec_match(f, `MHN_FC_OWNER_LOST, 0, 1, e.trk, e.op, e.line, e.txn, e.nid, 1, e.rc, d)) begin
      pick = i;
      named = 1;
      break;
    end
    if (pick < 0 && e.left > int'(e.line_open) && e.rc >= f.c_fault && e.rc <= f.c_fault + f.window) pick = i;
  end
  if (pick < 0) return 0;
  if (trace) $display("mhn_ref %0d OWNER_LOST of %0h for line %h takes the record held since CYCLE %0d", cyc, f.nid,
                      f.addr[47:6], early_lost[pick].rc);
  if (named) early_lost[pick].line_open = 0;
  early_lost[pick].left--;
  if (early_lost[pick].left == 0) early_lost.delete(pick);
  f.matched = 1;
  f.matched_fc = `MHN_FC_OWNER_LOST;
  return 1;
endfunction

// Takes the fault predicted at the release ask for a line nid owned
function automatic void take_release_fault(rm_line_t line, rm_nid_t nid);
  foreach (faults[i]) begin
    rm_fault f = faults[i];
    if (f.matched || !f.at_release || f.nid != nid || f.addr[47:6] != line) continue;
    f.matched = 1;
    return;
  end
endfunction

// Held records whose writes never came
function automatic void early_victims_unmet();
  foreach (early_lost[i])
    fail("LOG", $sformatf(
         "OWNER_LOST record of %0h at cycle %0d (line %h) read before its victim write, and %0d of its faults were never shown by a poisoned write of a line that node owned",
         early_lost[i].nid, early_lost[i].rc, early_lost[i].line, early_lost[i].left));
  early_lost.delete();
endfunction

// Faults that must have been logged, counted after the log was drained
function automatic int missing_faults(bit report);
  int n = 0;
  if (!drained) return 0;
  foreach (faults[i]) begin
    rm_fault f = faults[i];
    if (f.matched || f.optional || f.c_fault + f.window >= c_drain) continue;
    n++;
    if (report && n > overflow_seen) begin
      fail("LOG_MISSING", $sformatf(
           "%s of %0h at cycle %0d (%s) was never read from the log",
           rm_fc_name(
               f.fc
           ),
           f.nid,
           f.c_fault,
           f.why
           ));
      f.optional = 1;
    end
  end
  return n;
endfunction
