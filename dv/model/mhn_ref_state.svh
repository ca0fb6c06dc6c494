// BOUNDS
localparam int LOG_WINDOW = 64;
localparam int LIFE_MAX = 4096;
localparam int RETRY_SLACK = 24;  // entries the model cannot see: fresh back-invalidations, release lag
localparam int SWEEP_ADMIT = 21;  // F above C by more than this admits a request while a sweep runs
localparam int RELEASE_LAG = 16;
localparam int WD_BUDGET = 8;  // write beats owed at most, those of a new DBIDResp included
localparam int ATOMIC_LAG = 137;  // cycles from an atomic's last CompData beat to the end of its operation
localparam int RELEASE_KEEP = 16;
localparam int PIN_LIMIT = `MHN_SF_WAYS - `MHN_PCRD_MAX;  // pins of other lines at which a lookup may retry
localparam int Q_RACE = 16;  // cycles from an L4 decision to its first port message
localparam int HELD_PLAIN = 4;  // DBIDResps waiting at which a write with AllowRetry 1 may retry
localparam int HELD_KEEP = 64;  // cycles a DBIDResp seen at the port may have counted at a lookup
localparam int SLOT_PLAIN = 6;  // operand slot claims at which an atomic with AllowRetry 1 may retry
localparam int SLOT_KEEP = ATOMIC_LAG + 128;  // cycles an ended atomic may still hold its claim, RetryAck lag included

// INPUT LINKS
// REQ, RSP as one link, DAT, and the two RSP lanes
localparam int IN_REQ = 0;
localparam int IN_RSP = 1;
localparam int IN_DAT = 2;
localparam int IN_ACK = 3;
localparam int IN_SNPRSP = 4;

// CONFIGURATION SEEN ON APB
rm_nid_t nt_nid[32];
bit nt_valid[32];
bit nt_trusted[32];
int to_snp;
int to_wdata;
int to_compack;
int to_pull;
int c_wdata_set;  // last change of WDATA_TIMEOUT
int c_compack_set;
int c_pull_set;
int to_credit;
int quar_thr;
bit quar[32];
bit quar_fz[32];
bit releasing[32];
int unsigned c_quar[32];
int c_quar_shown[32];  // QUAR_STATUS first showed the quarantine, -1 before
int c_snp_quar[32];  // cycle of a quarantine by snoop timeout, -1 before
bit snp_quar_exact[32];  // that snoop expired at its deadline plus one for certain
int c_snp_dat_held[32];  // cycle of such a quarantine held back by a DAT flit at the deadline, -1 before
int c_dat_in = -1;  // last cycle a credited flit was valid at s_dat
bit snp_expiry_quiet;  // nothing could hold back a snoop expiry of this cycle
int node_fault_n[32];
int class_n[32];

// MODEL STATE
rm_line lines[rm_line_t];
rm_txn by_key[bit [22:0]];
rm_txn pull_key[bit [22:0]];
rm_txn trk[128];
rm_txn active[int];
int next_id;
int n_ver_open;  // posted versions without B
int unsigned c_busy;  // last cycle with anything outstanding
int unsigned cyc;
bit in_reset;

// protocol credits
int owed[rm_nid_t];
int unsigned grant_c[rm_nid_t][$];

// recent releases, whose pins the slice may still hold
rm_line_t pin_rel_line[$];
int unsigned pin_rel_until[$];

// atomics that ended recently, whose operand slot claims the slice may still hold
int unsigned slot_rel_until[$];

// faults the slice must log
rm_fault faults[$];
// OWNER_LOST records of victims read before the poisoned write that shows
// the eviction at the ports
rm_early_lost early_lost[$];
int log_seen;
int log_unpredicted;

// errors
int n_err;
int err_kind[string];

// statistics
int unsigned lat_n;
int unsigned lat_min;
int unsigned lat_max;
longint lat_sum;
int unsigned lat_all_n;
int unsigned lat_all_max;
bit win_on;
int unsigned win_beats;
int unsigned win_cycles;
int unsigned n_req;
int unsigned n_done;
int unsigned n_retry;
int unsigned n_reject;
int unsigned n_cdata;
int unsigned n_axi_w;
int unsigned n_axi_r;

// ERRORS
function automatic void fail(string kind, string msg);
  n_err++;
  if (err_kind.exists(kind)) err_kind[kind]++;
  else err_kind[kind] = 1;
  $error("mhn_ref_checker cycle %0d %s: %s", cyc, kind, msg);
endfunction

function automatic string tname(rm_txn t);
  if (t == null) return "<none>";
  if (t.bi) return $sformatf("back-invalidation #%0d line %h trk %0d", t.id, t.line, t.trk);
  if (t.pull)
    return $sformatf("DataPull read #%0d line %h for %0h trk %0d", t.id, t.line, t.r.src, t.trk);
  return $sformatf(
      "%s #%0d src %0h txn %0h line %h (REQ at %0d)",
      rm_req_name(
          t.r.op
      ),
      t.id,
      t.r.src,
      t.r.txn,
      t.line,
      t.c_req
  );
endfunction

function automatic string chain_str(rm_line L);
  string s = "";
  foreach (L.q[i])
  s = {
    s,
    $sformatf(
        "\n    %s st %0d planned %0d q_reject %0d need_data %0d",
        tname(
            L.q[i]
        ),
        L.q[i].st,
        L.q[i].planned,
        L.q[i].q_reject,
        L.q[i].need_data
    )
  };
  return s == "" ? " (chain empty)" : s;
endfunction

// NODES
function automatic int slot_of(rm_nid_t nid);
  for (int s = 0; s < 32; s++) if (nt_valid[s] && nt_nid[s] == nid) return s;
  return -1;
endfunction

// Slots whose quarantine a lookup in progress may not have seen
bit [15:0] q_unseen;

function automatic bit [15:0] qmask();
  bit [15:0] m = '0;
  for (int s = 0; s < 16; s++) m[s] = quar[s] && !q_unseen[s];
  return m;
endfunction

function automatic bit quar_at_l4(int s);
  return quar[s] && !(s < 16 && q_unseen[s]);
endfunction

function automatic bit quar_now(int s);
  return s >= 0 && quar[s];
endfunction

// A node whose quarantine the slice may not have applied yet, or whose
// release may have ended. A sweep visits every set once, one at a time, so
// no release ends within MHN_SF_SETS cycles of its request.
//
// A snoop expiry comes after the deadline while an answer that met its
// deadline waits at an input head, an older expired snoop is settled, or the
// snoop engine has no room for the fault record. The ports do not show all
// of these, so unless the expiry was quiet a flit of the node valid at the
// port in the model's quarantine cycle may be shown in the expiry cycle and
// taken.
function automatic bit quar_fuzzy(int s);
  return s >= 0 && quar[s] && ((quar_fz[s] && cyc <= c_quar[s] + LOG_WINDOW) ||
                               (releasing[s] && cyc >= c_rel_ask[s] + `MHN_SF_SETS) ||
                               (c_snp_quar[s] == int'(cyc) && c_quar[s] == cyc && !snp_quar_exact[s]));
endfunction

// Quarantined for certain: the quarantine has landed; a release sweep may
// be running, and the node stays quarantined until it ends
function automatic bit quar_sure(int s);
  return s >= 0 && quar[s] && !(quar_fz[s] && cyc <= c_quar[s] + LOG_WINDOW);
endfunction

// Quarantined for certain, or shown in QUAR_STATUS since it began
function automatic bit quar_shown(int s);
  return quar_sure(s) || (s >= 0 && quar[s] && c_quar_shown[s] >= int'(c_quar[s]));
endfunction

// LINES
function automatic rm_line get_line(rm_line_t l);
  if (!lines.exists(l)) lines[l] = new(l);
  return lines[l];
endfunction

// Poison every chunk of a line whose newest data is lost
function automatic void lose_line(rm_line L, string why);
  rm_wver v = new;
  L.wseq++;
  v.seq = L.wseq;
  v.any_data = 1;
  v.k = '0;
  v.p = '1;
  v.need = '1;
  v.c_made = cyc;
  L.wq.push_back(v);
  n_ver_open++;
  L.val = '0;
  L.vk = '0;
  L.vp = '1;
  L.ms = '0;
  L.msk = '0;
  L.msp = '1;
  L.newer = 0;
endfunction

// Add a version the slice owes memory; the line's values follow it
function automatic rm_wver post_version(rm_line L, rm_data_t d, rm_mask_t k, rm_pois_t p,
                                        rm_mask_t need, bit coherent_too);
  rm_wver v = new;
  L.wseq++;
  v.seq = L.wseq;
  v.d = d;
  v.k = k;
  v.p = p;
  v.need = need;
  v.c_made = cyc;
  L.wq.push_back(v);
  n_ver_open++;
  L.ms  = d;
  L.msk = k;
  L.msp = p;
  if (coherent_too) begin
    L.val = d;
    L.vk  = k;
    L.vp  = p;
  end
  return v;
endfunction

// Versions not yet acknowledged by B, other than those of request own_id
function automatic bit posted_open(rm_line L, int own_id = -1);
  foreach (L.wq[i]) if (!L.wq[i].b_done && L.wq[i].owner_id != own_id) return 1;
  return 0;
endfunction

// Merge a write into a line value. A chunk wholly written takes the
// writer's poison; a chunk partly written is poisoned when either side is.
function automatic void merge_into(ref rm_data_t d, ref rm_mask_t k, ref rm_pois_t p,
                                   input rm_data_t nd, input rm_mask_t be, input rm_chunk_t np);
  for (int c = 0; c < 8; c++) begin
    bit [7:0] b = be[c*8+:8];
    if (b == 8'hFF) begin
      p[c]   = np[c];
      p[8+c] = 1'b1;
    end else if (b != 0 && np[c]) rm_set_pois(p, c);
  end
  d = rm_merge(d, nd, be);
  k = k | be;
endfunction

// FAULT PREDICTION

function automatic bit fc_counts(int fc);
  return !(fc inside {`MHN_FC_UNKNOWN_SRC, `MHN_FC_AXI_RD_ERR, `MHN_FC_AXI_WR_ERR, `MHN_FC_AXI_WR_LOST,
                        `MHN_FC_OWNER_LOST, `MHN_FC_QUARANTINE});
endfunction

// A fault the slice must log. Fields the caller does not fill are not
// compared with the log record.
function automatic rm_fault predict(int fc, int chan, rm_nid_t nid, bit src_valid, string why);
  rm_fault f = new;
  int s;
  f.fc = fc;
  f.chan = chan;
  f.nid = nid;
  f.src_valid = src_valid;
  f.nid_known = 1;
  f.trk = -1;
  f.c_fault = cyc;
  f.window = LOG_WINDOW;
  f.why = why;
  faults.push_back(f);
  if (trace) $display("mhn_ref %0d predicts %s of %0h: %s", cyc, rm_fc_name(fc), nid, why);
  if (fc != `MHN_FC_QUARANTINE) c_last_fault = cyc;
  if (class_n[fc] < 32'hFFFF_FFFF) class_n[fc]++;
  s = src_valid ? slot_of(nid) : -1;
  if (s >= 0 && fc_counts(fc)) begin
    if (node_fault_n[s] < 16'hFFFF) node_fault_n[s]++;
    if (!quar[s] && quar_thr > 0 && node_fault_n[s] >= quar_thr)
      quarantine(s, 1, "fault count at threshold");
  end
  return f;
endfunction

// Fields of the entry a fault belongs to
function automatic void fault_entry(rm_fault f, rm_txn t, bit from_flit);
  rm_txn root = (t != null && t.pull && t.parent != null) ? t.parent : t;
  f.trk_known  = 1;
  f.line_known = 1;
  if (t == null) begin
    f.trk  = -1;
    f.addr = 0;
    if (!from_flit) begin
      f.op = 0;
      f.txn = 0;
      f.op_known = 1;
      f.txn_known = 1;
    end
    return;
  end
  f.trk  = t.trk;
  f.tx   = t;
  f.addr = {t.line, 6'd0};
  if (!from_flit && !root.bi) begin
    f.op = root.r.op;
    f.txn = root.r.txn;
    f.op_known = 1;
    f.txn_known = 1;
  end
endfunction

// A fault of a received flit
function automatic rm_fault flit_fault(int fc, int chan, rm_nid_t src, rm_txn_t txn, bit [6:0] op,
                                       string why);
  rm_fault f = predict(fc, chan, src, 1, why);
  f.txn = txn;
  f.op = op;
  f.txn_known = 1;
  f.op_known = 1;
  return f;
endfunction

// A fault found by a timer or by a lookup, belonging to entry t
function automatic rm_fault entry_fault(int fc, rm_nid_t nid, bit src_valid, rm_txn t, string why);
  rm_fault f = predict(fc, 0, nid, src_valid, why);
  fault_entry(f, t, 0);
  return f;
endfunction

// Timeout quarantines act at once; a threshold quarantine lands within
// the log window of its last fault.
function automatic void quarantine(int s, bit fuzzy, string why);
  rm_fault f;
  if (quar[s]) return;
  quar[s] = 1;
  quar_fz[s] = fuzzy;
  c_quar[s] = cyc;
  releasing[s] = 0;
  f = predict(`MHN_FC_QUARANTINE, 0, nt_nid[s], 1, why);
  f.chan = 0;
  if (!fuzzy) begin
    end_waits_on(s);
    drop_credits(s);
  end
endfunction

// A quarantined node is owed nothing, and its unused credits end with no fault
function automatic void drop_credits(int s);
  rm_nid_t n = nt_nid[s];
  if (owed.exists(n)) owed[n] = 0;
  if (grant_c.exists(n)) grant_c[n].delete();
endfunction

function automatic void snoop_quarantine(int s, string why);
  if (!quar[s]) begin
    c_snp_quar[s] = int'(cyc);
    snp_quar_exact[s] = snp_expiry_quiet;
    // A DAT flit valid at the deadline is at the DAT head in this cycle and
    // holds the slice's expiry back to the next cycle at least. The slice
    // shows write data in its expiry cycle, so write data valid now is taken
    // and the node's write data waits end a cycle later.
    c_snp_dat_held[s] = (c_dat_in == int'(cyc) - 1) ? int'(cyc) : -1;
  end
  quarantine(s, 0, why);
endfunction

// RESET
function automatic void model_reset();
  foreach (lines[l]) begin
    rm_line L = lines[l];
    // posted data not yet written is lost with the slice state
    L.wq.delete();
    L.q.delete();
    L.pres  = '0;
    L.own_v = 0;
    L.own_unsure = 0;
    foreach (L.cst[i]) L.cst[i] = RM_I;
    L.val = L.mem;
    L.vk = L.memk;
    L.vp = L.memp;
    L.ms = L.mem;
    L.msk = L.memk;
    L.msp = L.memp;
    L.newer = 0;
    L.aw_open = 0;
    L.ar_open = 0;
    L.hist.delete();
  end
  n_ver_open = 0;
  by_key.delete();
  pull_key.delete();
  active.delete();
  foreach (trk[i]) trk[i] = null;
  owed.delete();
  grant_c.delete();
  pin_rel_line.delete();
  pin_rel_until.delete();
  slot_rel_until.delete();
  // the log and its counters are slice state, and so are the writes a
  // record read early still waits for
  faults.delete();
  early_lost.delete();
  for (int s = 0; s < 32; s++) begin
    nt_nid[s] = '0;
    nt_valid[s] = 0;
    nt_trusted[s] = 0;
    quar[s] = 0;
    quar_fz[s] = 0;
    c_quar_shown[s] = -1;
    c_snp_quar[s] = -1;
    snp_quar_exact[s] = 0;
    c_snp_dat_held[s] = -1;
    releasing[s] = 0;
    node_fault_n[s] = 0;
    class_n[s] = 0;
  end
  to_snp = `MHN_TO_SNP_DEFAULT;
  to_wdata = `MHN_TO_WDATA_DEFAULT;
  to_compack = `MHN_TO_COMPACK_DEFAULT;
  to_pull = `MHN_TO_PULL_DEFAULT;
  c_wdata_set = -2;
  c_compack_set = -2;
  c_pull_set = -2;
  to_credit = `MHN_TO_CREDIT_DEFAULT;
  quar_thr = `MHN_QUAR_THRESHOLD_DEFAULT;
  axi_reset();
  apb_reset();
endfunction
