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

// DISPATCH
task run_test(string name);
  case (name)
    "stashonce_pull_beat_err": test_stashonce_pull_beat_err();
    default: super.run_test(name);
  endcase
endtask

endclass
