// TESTS OF MEMORY READ ERRORS
class mhn_tests_errors extends mhn_tests_checkers;
  function new(mhn_cfg c);
    super.new(c);
  endfunction

// KNOBS PER TEST
function void configure_test(string name);
  super.configure_test(name);
  // slot 2 is untrusted, so its ReadShared leaves the line SC with no owner
  if (name == "stashonce_pull_beat_err") cfg.untrusted = 32'h0000_0004;
  // each case quarantines a stashee of its own
  if (name == "pull_refused_after_failed_read") cfg.n_cache = 16;
endfunction

function string rresp_name(bit [1:0] rresp);
  case (rresp)
    2'b00: return "OKAY";
    2'b10: return "SLVERR";
    2'b11: return "DECERR";
    default: return "EXOKAY";
  endcase
endfunction

// STASHONCE PULL WITH A FAILED BEAT
// Slot 16 stashes a line to slot 1, which pulls it. The line is absent from
// the filter, or held SC by the untrusted slot 2 with no owner, and in both
// rows the pull's implicit read takes the line from memory. The read gets
// the RRESP pair given, beat 0 in bits 1:0. Memory holds poison in chunks 1
// and 6, so RUSER carries poison on both beats.
task stash_beat_err_case(bit [6:0] op, bit held, bit [3:0] rresp);
  poison_t mem_poison = 8'b0100_0010;
  mhn_txn t;
  mhn_txn th;
  mhn_req_opts o;
  port_rec_t cd[$];
  laddr_t l = fresh_line();
  line_t m;
  bit unique_pull = op == `MHN_OP_STASH_ONCE_UNIQUE;
  bit [2:0] grant = (unique_pull || !held) ? `MHN_ST_UC : `MHN_ST_SC;
  txn_t txn = txn_t'(12'h3C0 + env.rng.range(0, 63));
  txn_t pull_txn = 0;
  int trk = -1;
  int since;
  int first;
  int n_err = env.mem.rd_err_cycles.size();
  int beat0 = -1;
  int reads = 0;
  int comps = 0;
  int comp_port = -1;
  bit [1:0] beats = 0;
  int n = 0;
  bit got_snoop = 0;
  int class_count;
  string row = "absent";
  string what;

  if (held) row = "held SC by slot 2";
  what = $sformatf("%s, line %s, RRESP %s on beat 0 and %s on beat 1", req_op_name(op), row, rresp_name(rresp[1:0]),
                   rresp_name(rresp[3:2]));
  env.mem.write_line(l, env.mem.read_line(l), '1, mem_poison);
  m = mem_line(l);
  if (held) begin
    make_state(2, l, ST_SC);
    check(env.agents[2].state(l) == ST_SC, $sformatf("%s: slot 2 holds the line SC", what));
    // the sharer answers SnpUnique without data, so memory gives the line
    if (unique_pull) force_ans(2, l, ST_I, 0, 0);
  end
  drain_log();
  first = log_recs.size();
  class_count_of(`MHN_FC_AXI_RD_ERR, class_count);

  env.mem.rd_pair_once[l] = rresp;
  env.agents[1].pull_policy = 1;
  env.agents[16].next_txnid = txn;
  o = opts();
  o.stash_slot = 1;
  since = mhn_log::cycle;
  req(16, op, l, t, o);
  while (comp_data_count(1, since) < 2 && n < 2000) begin
    step(1);
    n++;
  end
  step(40);

  // stash snoop, pull and the implicit read
  foreach (env.agents[1].rx[i]) begin
    rx_rec_t r = env.agents[1].rx[i];
    if (r.ch == CH_SNP && r.line == l && r.cycle >= since && !got_snoop) begin
      got_snoop = 1;
      trk = int'(r.txn);
      pull_txn = r.ans.pull_txn;
      check(r.opcode == (unique_pull ? `MHN_SNP_STASH_UNIQUE : `MHN_SNP_STASH_SHARED) && r.ans.pull,
            $sformatf("%s: slot 1 gets %s and pulls (%s, pull %0d)", what,
                      unique_pull ? "SnpStashUnique" : "SnpStashShared", snp_op_name(5'(r.opcode)), r.ans.pull));
    end
  end
  check(got_snoop, $sformatf("%s: slot 1 gets a stash snoop", what));
  if (held && unique_pull) expect_snoops(2, `MHN_SNP_UNIQUE, l, since, 1, what);
  else if (held) expect_snoops(2, -1, l, since, 0, what);
  foreach (env.mem.rd_log[i])
    if (env.mem.rd_log[i].addr[47:6] == l && env.mem.rd_log[i].accept_cycle >= since) reads++;
  check(reads == 1, $sformatf("%s: one memory read of the line (%0d)", what, reads));
  check(!env.mem.rd_pair_once.exists(l), $sformatf("%s: the read got the RRESP pair", what));
  check(env.mem.rd_err_cycles.size() == n_err + 1, $sformatf("%s: the memory read failed", what));
  if (env.mem.rd_err_cycles.size() > n_err) beat0 = env.mem.rd_err_cycles[n_err] - 1;

  // CompData to the stashee, beat by beat
  comp_data_beats(1, since, cd);
  check(cd.size() == 2, $sformatf("%s: slot 1 gets two CompData beats (%0d)", what, cd.size()));
  foreach (cd[i]) begin
    dat_t d = unpack_dat(cd[i].bits);
    bit [1:0] rr = rresp[2*d.dataid+:2];
    bit [1:0] err = resperr_of(rr);
    bit [3:0] pz = mem_poison[4*d.dataid+:4];
    string beat = $sformatf("%s: CompData beat %0d", what, d.dataid);
    check(!beats[d.dataid], $sformatf("%s sent once", beat));
    beats[d.dataid] = 1;
    check(d.txn == pull_txn, $sformatf("%s TxnID %03h, the stashee's DBID %03h", beat, d.txn, pull_txn));
    check(int'(d.dbid) == trk, $sformatf("%s DBID %0d, the stash snoop's entry %0d", beat, d.dbid, trk));
    check(d.resp == grant, $sformatf("%s Resp %s (expected %s)", beat, resp_name(d.resp), resp_name(grant)));
    check(d.resperr == err, $sformatf("%s RespErr %0d for RRESP %s (expected %0d)", beat, d.resperr,
                                      rresp_name(rr), err));
    check(d.poison == pz, $sformatf("%s poison %h, RUSER %h", beat, d.poison, pz));
    // the memory model drives this pattern on a failed beat
    if (err == `MHN_ERR_OK)
      check(d.data == m[256*d.dataid+:256], $sformatf("%s carries the memory data", beat));
    else check(d.data == {4{64'hDEAD_BEEF_BAD0_0BAD}}, $sformatf("%s carries the failed beat as received", beat));
  end

  // R's Comp left at L4 and carries nothing of the read
  foreach (env.port_log[i]) begin
    port_rec_t r = env.port_log[i];
    if (r.to_home || r.ch != CH_RSP || r.tgt != cfg.slot_nid[16] || r.cycle < since) continue;
    if (r.opcode == `MHN_RSP_COMP && r.txn == txn) begin
      comps++;
      comp_port = r.cycle;
    end
    check(r.opcode != `MHN_RSP_STASH_DONE, $sformatf("%s: no StashDone for the non-Sep form", what));
  end
  check(comps == 1, $sformatf("%s: one Comp to slot 16 (%0d)", what, comps));
  check(t.done && !t.rejected && t.got_comp && t.comp_err == `MHN_ERR_OK && t.comp_resp == `MHN_ST_I,
        $sformatf("%s: Comp I OK to slot 16 (Resp %s RespErr %0d)", what, resp_name(t.comp_resp), t.comp_err));
  foreach (cd[i])
    check(comp_port >= 0 && comp_port < cd[i].cycle, $sformatf("%s: Comp (port cycle %0d) before the CompData (%0d)",
                                                              what, comp_port, cd[i].cycle));
  check(env.agents[1].state(l) == ST_I, $sformatf("stimulus: %s: slot 1 drops the failed line", what));

  // one AXI_RD_ERR naming the stash's entry with R's opcode and TxnID
  step(100);
  drain_log();
  expect_axi_record(what, first, `MHN_FC_AXI_RD_ERR, trk, op, txn, l, beat0, beat0 + 1);
  expect_class_count(`MHN_FC_AXI_RD_ERR, class_count + 1, what);

  // a read after the pull gets the line from memory unharmed
  req(3, `MHN_OP_READ_ONCE, l, th);
  check(th.done && th.rresperr == `MHN_ERR_OK && th.rpoison == mem_poison && th.rdata == m,
        $sformatf("%s: a later ReadOnce gets the memory line OK (RespErr %0d poison %02h)", what, th.rresperr,
                  th.rpoison));
endtask

function int comp_data_count(int slot, int since);
  port_rec_t cd[$];
  comp_data_beats(slot, since, cd);
  return cd.size();
endfunction

// CompData flits the slice sent to a slot from a cycle on. The port log
// does not name the line, so the slot must have nothing else open.
function void comp_data_beats(int slot, int since, ref port_rec_t found[$]);
  found.delete();
  foreach (env.port_log[i]) begin
    port_rec_t r = env.port_log[i];
    if (r.to_home || r.ch != CH_DAT || r.tgt != cfg.slot_nid[slot] || r.cycle < since) continue;
    if (r.opcode == `MHN_DAT_COMP_DATA) found.push_back(r);
  end
endfunction

task test_stashonce_pull_beat_err();
  bit [3:0] pairs[8] = '{4'b0010, 4'b1000, 4'b1010, 4'b0011, 4'b1100, 4'b1111, 4'b1110, 4'b1011};
  bit [6:0] ops[2] = '{`MHN_OP_STASH_ONCE_UNIQUE, `MHN_OP_STASH_ONCE_SHARED};
  bring_up();
  env.keep_port_log = 1;
  foreach (ops[k])
    for (int h = 0; h < 2; h++) foreach (pairs[p]) stash_beat_err_case(ops[k], h[0], pairs[p]);
  drain();
  check_memory();
endtask

// PULL REFUSED AT ITS SECOND LOOKUP
// Slot 16 offers a line absent from the filter to a stashee, which pulls
// it, and R's data follows at once. The make-whole read answers 150 cycles
// after its AR, with SLVERR on beat err_beat (none when -1), and one stray
// CompAck quarantines the stashee while that read is out. The pull's second
// lookup then finds the stashee quarantined, so the offer is posted as the
// plain WriteUniquePtl would post it. Memory holds its own bytes and
// poison, chunks 1, 3, 4 and 6 poisoned, so the test sees whether they
// survive where R enabled nothing. R's data carries the poison r_poison.
function mhn_axi_rd_rec first_read_of(laddr_t l, int since);
  foreach (env.mem.rd_log[i])
    if (env.mem.rd_log[i].addr[47:6] == l && env.mem.rd_log[i].accept_cycle >= since) return env.mem.rd_log[i];
  return null;
endfunction

task pull_refused_case(int stashee, bemask_t be, poison_t r_poison, int err_beat, string what);
  poison_t mem_poison = 8'b0101_1010;
  mhn_txn tw;
  mhn_txn t;
  mhn_req_opts o;
  mhn_axi_wr_rec w[$];
  mhn_axi_rd_rec rd;
  log_rec_t axi_recs[$];
  rsp_t comps[$];
  laddr_t l = fresh_line();
  line_t old = env.rng.line();
  line_t v = env.rng.line();
  line_t expect_line = merge_bytes(old, v, be);
  poison_t posted_pz = r_poison & touched_chunks(be);
  poison_t expect_pz = (mem_poison & ~full_chunks(be)) | posted_pz;
  nid_t sn = cfg.slot_nid[stashee];
  txn_t stray = 12'hF30;
  bit [31:0] threshold;
  int saved_lat = cfg.rd_lat;
  int since;
  int first;
  int pull;
  int ack_port;
  int req_port;
  int dbid_port;
  int comp_port;
  int data_first;
  int data_last;
  int pull_comp;
  int reads = 0;
  int others = 0;
  int rd_errs0;
  int unexp0;
  int n = 0;

  // memory's own line
  env.mem.write_line(l, old, '1, mem_poison);
  check(mem_line(l) == old && env.mem.read_poison(l) == mem_poison,
        $sformatf("stimulus: %s: memory seeded with poison %02h", what, mem_poison));
  drain_log();
  first = log_recs.size();
  class_count_of(`MHN_FC_AXI_RD_ERR, rd_errs0);
  class_count_of(`MHN_FC_UNEXP_RSP, unexp0);
  apb_read(`MHN_REG_QUAR_THRESHOLD, threshold);
  apb_write(`MHN_REG_QUAR_THRESHOLD, 1);

  // the offer, its DataPull, R's data and the make-whole read
  if (err_beat >= 0) begin
    env.mem.rd_err_once[l] = 2'b10;
    env.mem.rd_err_beats_once[l] = 2'b01 << err_beat;
  end
  cfg.rd_lat = 150;
  env.agents[stashee].pull_policy = 1;
  o = opts();
  o.stash_slot = stashee;
  o.has_data = 1;
  o.data = v;
  o.be = be;
  o.poison = r_poison;
  since = mhn_log::cycle;
  tw = env.agents[16].issue(`MHN_OP_WRITE_UNIQUE_PTL_STASH, pa_of(l), o);
  while ((pull_txn_of(stashee, l) < 0 || !tw.data_sent || first_read_of(l, since) == null) && n < 2000) begin
    step(1);
    n++;
  end
  cfg.rd_lat = saved_lat;
  pull = pull_txn_of(stashee, l);
  rd = first_read_of(l, since);
  check(pull >= 0, $sformatf("%s: the stashee pulled the line", what));
  check(tw.data_sent, $sformatf("stimulus: %s: R sent its data", what));
  check(rd != null, $sformatf("%s: the make-whole read is on AXI", what));
  if (rd == null) return;

  // one stray CompAck quarantines the stashee while the read is out
  env.leave_checks(env.agents[stashee]);
  env.agents[stashee].faults_total++;
  send_rsp_now(stashee, `MHN_RSP_COMP_ACK, stray);
  wait_quarantined(stashee);
  check(rd.last_cycle < 0 && rd.beat_cycle[0] < 0,
        $sformatf("stimulus: %s: the stashee shows in QUAR_STATUS before the make-whole read returns", what));
  apb_write(`MHN_REG_QUAR_THRESHOLD, threshold);
  wait_done(tw, 3000);
  mem_settle();
  ack_port = port_cycle_of(1, CH_RSP, sn, `MHN_RSP_COMP_ACK, stray, since);

  // the stash snoop and the one memory read
  expect_snoops(stashee, `MHN_SNP_UNIQUE_STASH, l, since, 1, what);
  check(any_snoops(l, since) == 1, $sformatf("%s: the stash snoop is the only snoop of the line (%0d)", what,
                                             any_snoops(l, since)));
  foreach (env.mem.rd_log[i])
    if (env.mem.rd_log[i].addr[47:6] == l && env.mem.rd_log[i].accept_cycle >= since) reads++;
  check(reads == 1, $sformatf("%s: one memory read of the line (%0d)", what, reads));
  check(rd.resp == (err_beat >= 0 ? 2'b10 : 2'b00), $sformatf("stimulus: %s: the read got RRESP %b", what, rd.resp));

  // the stashee gets one Comp NDERR with the DBID of its answer
  check(rsp_to_node(sn, `MHN_RSP_COMP, pull, since, comps) == 1,
        $sformatf("%s: one Comp to the stashee for its pull (%0d)", what, comps.size()));
  foreach (comps[i])
    check(comps[i].resperr == `MHN_ERR_NDERR, $sformatf("%s: the stashee's Comp RespErr %0d (expected NDERR)", what,
                                                        comps[i].resperr));
  check(count_port(0, CH_RSP, sn, -1, -1, since) == 1 && count_port(0, CH_DAT, sn, -1, -1, since) == 0 &&
        count_port(0, CH_SNP, sn, -1, -1, since) == 1,
        $sformatf("%s: the stashee gets its stash snoop and the Comp only (RSP %0d, DAT %0d, SNP %0d)", what,
                  count_port(0, CH_RSP, sn, -1, -1, since), count_port(0, CH_DAT, sn, -1, -1, since),
                  count_port(0, CH_SNP, sn, -1, -1, since)));
  pull_comp = port_cycle_of(0, CH_RSP, sn, `MHN_RSP_COMP, pull, since);
  check(pull_comp > rd.last_cycle, $sformatf("%s: the stashee's Comp in cycle %0d after the read's RLAST in %0d", what,
                                             spec_cycle(pull_comp), spec_cycle(rd.last_cycle)));

  // R's responses carry nothing of the read, and its Comp follows the post
  check_write_responses(tw, since, req_port, dbid_port, comp_port, data_first, data_last, what);
  check(comp_port > rd.last_cycle, $sformatf("%s: R's Comp in cycle %0d after the read's RLAST in %0d", what,
                                             spec_cycle(comp_port), spec_cycle(rd.last_cycle)));

  // The post of the plain WriteUniquePtl: R's enables, and on every chunk
  // R wrote R's own poison, since no other source has bytes in that line.
  // WUSER of a chunk with no strobe is not looked at.
  logged_line_writes(l, since, w, what);
  check(w.size() == 1, $sformatf("%s: one AXI write of the line (%0d)", what, w.size()));
  foreach (w[i])
    for (int b = 0; b < 2; b++) begin
      bit [3:0] written = touched_chunks(be) >> (4 * b);
      bit [3:0] want = posted_pz >> (4 * b);
      check(w[i].strb[32*b+:32] == be[32*b+:32],
            $sformatf("%s: beat %0d WSTRB %08h (R's enables %08h)", what, b, w[i].strb[32*b+:32], be[32*b+:32]));
      check((w[i].user[4*b+:4] & written) == want,
            $sformatf("%s: beat %0d WUSER %h on the chunks R wrote (%h), R's poison %h", what, b, w[i].user[4*b+:4],
                      written, want));
    end
  if (w.size() != 0) check(same_bytes(w[0].data, v, be), $sformatf("%s: the write carries R's bytes", what));
  check(line_overlaps(l, since, what) == 0, $sformatf("%s: no two AXI accesses of the line outstanding together",
                                                      what));

  // memory and a later read: memory's bytes and poison where R wrote none
  check(mem_line(l) == expect_line, $sformatf("%s: memory holds R's bytes over its own", what));
  check(env.mem.read_poison(l) == expect_pz, $sformatf("%s: memory poison %02h (expected %02h)", what,
                                                       env.mem.read_poison(l), expect_pz));
  // The golden line keeps one poison flag per version, so a partial write
  // over memory's poisoned chunks is legal poison here, checked exactly below.
  t = env.agents[17].issue(`MHN_OP_READ_ONCE, pa_of(l));
  t.poison_expected = 1;
  wait_done(t);
  check(t.done && t.rresperr == `MHN_ERR_OK && t.rsrc == cfg.home_nid,
        $sformatf("%s: ReadOnce gets CompData OK from the home (RespErr %0d)", what, t.rresperr));
  check(t.rdata == expect_line, $sformatf("%s: ReadOnce returns memory's bytes and R's", what));
  check(t.rpoison == expect_pz, $sformatf("%s: ReadOnce poison %02h (expected %02h)", what, t.rpoison, expect_pz));

  // records: the stray CompAck, the quarantine, and the read's error
  step(100);
  drain_log();
  expect_record(`MHN_FC_UNEXP_RSP, sn, ack_port, what);
  expect_entry_records(`MHN_FC_UNEXP_RSP, sn, 0, `MHN_RSP_COMP_ACK, stray, l, ack_port, 0, what);
  expect_record(`MHN_FC_QUARANTINE, sn, ack_port, what);
  for (int k = first; k < log_recs.size(); k++)
    if (log_recs[k].cls == `MHN_FC_AXI_RD_ERR) axi_recs.push_back(log_recs[k]);
    else if (!(log_recs[k].cls inside {`MHN_FC_UNEXP_RSP, `MHN_FC_QUARANTINE})) begin
      others++;
      mhn_log::info($sformatf("%s: unexpected %s record", what, fault_name(log_recs[k].cls)));
    end
  check(others == 0, $sformatf("%s: no record of another class (%0d)", what, others));
  check(axi_recs.size() == (err_beat >= 0), $sformatf("%s: %0d AXI_RD_ERR records (expected %0d)", what,
                                                      axi_recs.size(), err_beat >= 0));
  foreach (axi_recs[k])
    check_axi_record({what, ": AXI_RD_ERR"}, axi_recs[k], `MHN_FC_AXI_RD_ERR, int'(tw.dbid),
                     `MHN_OP_WRITE_UNIQUE_PTL_STASH, tw.txnid, l, rd.beat_cycle[0], rd.last_cycle);
  expect_class_count(`MHN_FC_AXI_RD_ERR, rd_errs0 + (err_beat >= 0), what);
  expect_class_count(`MHN_FC_UNEXP_RSP, unexp0 + 1, what);
  expect_node_faults(stashee, 1, what);
  env.agents[stashee].reset();
  env.golden.make_unknown(l, 1);
endtask

// The enables 0x00000000FFFF00FF shifted by 0 to 3 bytes leave chunks
// unwritten on both beats. The partial pattern writes chunks 1, 2 and 6 in
// part, over poisoned and clean memory chunks, and R poisons its whole
// chunk 0 and its part of chunk 2.
task test_pull_refused_after_failed_read();
  bemask_t base = 64'h0000_0000_FFFF_00FF;
  bemask_t ptl = byte_range_mask(0, 8) | byte_range_mask(12, 2) | byte_range_mask(20, 2) | byte_range_mask(32, 8) |
      byte_range_mask(50, 3);
  int stashee = 3;
  bring_up();
  env.keep_port_log = 1;
  for (int k = 0; k < 4; k++)
    for (int b = 0; b < 2; b++) begin
      bemask_t be = base << (8 * k);
      pull_refused_case(stashee, be, 0, b, $sformatf("enables %016h, SLVERR on beat %0d", be, b));
      stashee++;
    end
  pull_refused_case(stashee, base, 0, -1, $sformatf("enables %016h, good read", base));
  pull_refused_case(stashee + 1, ptl, 8'h05, -1, $sformatf("enables %016h, R's poison 05, good read", ptl));
  pull_refused_case(stashee + 2, ptl, 8'h05, 0, $sformatf("enables %016h, R's poison 05, SLVERR on beat 0", ptl));
  pull_refused_case(stashee + 3, ptl, 8'h05, 1, $sformatf("enables %016h, R's poison 05, SLVERR on beat 1", ptl));
  drain();
  check_memory();
endtask

// DISPATCH
task run_test(string name);
  case (name)
    "stashonce_pull_beat_err": test_stashonce_pull_beat_err();
    "pull_refused_after_failed_read": test_pull_refused_after_failed_read();
    default: super.run_test(name);
  endcase
endtask

endclass
