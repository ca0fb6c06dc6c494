`timescale 1ns / 1ps

`include "mhn_defs.vh"

// Self-tests of the testbench models without the slice: a scripted home
// plays the slice side of the interconnect, and a small AXI master drives
// the memory model.
package mhn_selftest_pkg;
  import mhn_tb_pkg::*;

  // SCRIPTED HOME
  // Grants input credits like the slice, keeps what it receives, and sends
  // queued flits on the credits the interconnect grants.
  class mhn_fake_home;
    mhn_env env;
    int given[4];
    int out_crd[4];
    req_t got_req[$];
    rsp_t got_rsp[$];
    dat_t got_dat[$];
    rsp_t rsp_q[$];
    snp_t snp_q[$];
    dat_t dat_q[$];
    int max_out_crd;

    function new(mhn_env e);
      env = e;
    endfunction

    function void clear();
      got_req.delete();
      got_rsp.delete();
      got_dat.delete();
    endfunction

    function void tick(mhn_ports p);
      int lim[4] = '{`MHN_REQ_IN_CRD, `MHN_ACK_IN_CRD, `MHN_SNPRSP_IN_CRD, `MHN_DAT_IN_CRD};
      // flits the interconnect drove in this cycle, each returns its slot
      if (p.s_req_flitv) begin
        got_req.push_back(unpack_req(p.s_req_flit));
        if (given[CH_REQ] == 0) mhn_log::error("REQ flit without a credit");
        given[CH_REQ]--;
      end
      if (p.s_rsp_ack_flitv) begin
        rsp_t r = unpack_rsp(p.s_rsp_ack_flit);
        got_rsp.push_back(r);
        if (r.opcode != `MHN_RSP_COMP_ACK) mhn_log::error("RSP flit on the acknowledgement lane");
        if (given[mhn_icn::LANE_ACK] == 0) mhn_log::error("RSP flit without an acknowledgement-lane credit");
        given[mhn_icn::LANE_ACK]--;
      end
      if (p.s_rsp_snp_flitv) begin
        rsp_t r = unpack_rsp(p.s_rsp_snp_flit);
        got_rsp.push_back(r);
        if (r.opcode == `MHN_RSP_COMP_ACK) mhn_log::error("CompAck on the snoop-response lane");
        if (given[mhn_icn::LANE_SNPRSP] == 0) mhn_log::error("RSP flit without a snoop-response-lane credit");
        given[mhn_icn::LANE_SNPRSP]--;
      end
      if (p.s_dat_flitv) begin
        got_dat.push_back(unpack_dat(p.s_dat_flit));
        if (given[CH_DAT] == 0) mhn_log::error("DAT flit without a credit");
        given[CH_DAT]--;
      end
      if (p.m_rsp_lcrdv) out_crd[CH_RSP]++;
      if (p.m_snp_lcrdv) out_crd[CH_SNP]++;
      if (p.m_dat_lcrdv) out_crd[CH_DAT]++;
      foreach (out_crd[c]) if (out_crd[c] > max_out_crd) max_out_crd = out_crd[c];

      p.s_req_lcrdv = given[CH_REQ] < lim[CH_REQ];
      if (p.s_req_lcrdv) given[CH_REQ]++;
      p.s_rsp_ack_lcrdv = given[mhn_icn::LANE_ACK] < lim[mhn_icn::LANE_ACK];
      if (p.s_rsp_ack_lcrdv) given[mhn_icn::LANE_ACK]++;
      p.s_rsp_snp_lcrdv = given[mhn_icn::LANE_SNPRSP] < lim[mhn_icn::LANE_SNPRSP];
      if (p.s_rsp_snp_lcrdv) given[mhn_icn::LANE_SNPRSP]++;
      p.s_dat_lcrdv = given[CH_DAT] < lim[CH_DAT];
      if (p.s_dat_lcrdv) given[CH_DAT]++;

      p.m_rsp_flitv = rsp_q.size() != 0 && out_crd[CH_RSP] != 0;
      if (p.m_rsp_flitv) begin
        rsp_t r = rsp_q.pop_front();
        r.src = env.cfg.home_nid;
        p.m_rsp_flit = pack_rsp(r);
        out_crd[CH_RSP]--;
      end
      p.m_snp_flitv = snp_q.size() != 0 && out_crd[CH_SNP] != 0;
      if (p.m_snp_flitv) begin
        snp_t s = snp_q.pop_front();
        s.src = env.cfg.home_nid;
        p.m_snp_flit = pack_snp(s);
        out_crd[CH_SNP]--;
      end
      p.m_dat_flitv = dat_q.size() != 0 && out_crd[CH_DAT] != 0;
      if (p.m_dat_flitv) begin
        dat_t d = dat_q.pop_front();
        d.src = env.cfg.home_nid;
        p.m_dat_flit = pack_dat(d);
        out_crd[CH_DAT]--;
      end
    endfunction

    function void send_rsp(nid_t tgt, txn_t txn, bit [4:0] op, bit [2:0] resp, txn_t dbid,
                           bit [1:0] err = 0);
      rsp_t r = '{default: 0};
      r.tgt = tgt;
      r.txn = txn;
      r.opcode = op;
      r.resp = resp;
      r.dbid = dbid;
      r.resperr = err;
      rsp_q.push_back(r);
    endfunction

    function void send_data(nid_t tgt, txn_t txn, bit [2:0] resp, txn_t dbid, line_t v,
                            bit reverse = 0);
      for (int i = 0; i < 2; i++) begin
        int b = reverse ? 1 - i : i;
        dat_t d = '{default: 0};
        d.tgt = tgt;
        d.txn = txn;
        d.opcode = `MHN_DAT_COMP_DATA;
        d.resp = resp;
        d.homenid = env.cfg.home_nid;
        d.dbid = dbid;
        d.dataid = b[0];
        d.be = '1;
        d.data = v[b*256+:256];
        dat_q.push_back(d);
      end
    endfunction

    function void send_snp(nid_t tgt, txn_t txn, bit [4:0] op, laddr_t l, nid_t fwdnid = 0,
                           txn_t fwdtxn = 0);
      snp_t s = '{default: 0};
      s.tgt = tgt;
      s.txn = txn;
      s.opcode = op;
      s.addr = l;
      s.fwdnid = fwdnid;
      s.fwdtxn = fwdtxn;
      s.dndp = !(op == `MHN_SNP_STASH_SHARED || op == `MHN_SNP_STASH_UNIQUE ||
                 op == `MHN_SNP_MAKE_INVALID_STASH || op == `MHN_SNP_UNIQUE_STASH);
      snp_q.push_back(s);
    endfunction
  endclass

  // OWNER ANSWER SETS, AS THE SPECIFICATION LISTS THEM
  function automatic bit answer_allowed(bit [4:0] op, string a, bit owner);
    string once[$] = '{"Resp I", "Resp SC", "Resp UC", "Data I", "Data SC", "Data UC", "Data SD",
                       "Data I_PD", "Data SC_PD", "Ptl I_PD"};
    string once_fwd[$] = '{"Fwded I/I", "Fwded SC/I", "Fwded UC/I", "Fwded SD/I",
                           "DataFwded I_PD/I", "DataFwded SC_PD/I"};
    string shared[$] = '{"Resp I", "Resp SC", "Data I", "Data SC", "Data SD", "Data I_PD",
                         "Data SC_PD", "Ptl I_PD"};
    string shared_fwd[$] = '{"Fwded I/SC", "Fwded SC/SC", "Fwded SD/SC", "DataFwded I_PD/SC",
                             "DataFwded SC_PD/SC"};
    string uniq[$] = '{"Resp I", "Data I", "Data I_PD", "Ptl I_PD"};
    string uniq_fwd[$] = '{"Fwded I/UC", "Fwded I/UC_PD"};
    string clean_shared[$] = '{"Resp I", "Resp SC", "Resp UC", "Data I", "Data SC", "Data UC",
                               "Data I_PD", "Data SC_PD", "Data UC_PD", "Ptl I_PD"};
    string set[$];
    if (!owner) return a == "Resp I" || op == `MHN_SNP_CLEAN_SHARED && a == "Resp SC";
    case (op)
      `MHN_SNP_ONCE: set = once;
      `MHN_SNP_ONCE_FWD: set = {once, once_fwd};
      `MHN_SNP_CLEAN, `MHN_SNP_SHARED, `MHN_SNP_NOT_SHARED_DIRTY: set = shared;
      `MHN_SNP_CLEAN_FWD, `MHN_SNP_SHARED_FWD, `MHN_SNP_NOT_SHARED_DIRTY_FWD:
      set = {shared, shared_fwd};
      `MHN_SNP_UNIQUE, `MHN_SNP_PREFER_UNIQUE, `MHN_SNP_CLEAN_INVALID: set = uniq;
      `MHN_SNP_UNIQUE_FWD, `MHN_SNP_PREFER_UNIQUE_FWD: set = {uniq, uniq_fwd};
      `MHN_SNP_MAKE_INVALID: set = '{"Resp I"};
      `MHN_SNP_CLEAN_SHARED: set = clean_shared;
      default: return 0;
    endcase
    foreach (set[i]) if (set[i] == a) return 1;
    return 0;
  endfunction
endpackage

module mhn_tb_selftest;
  import mhn_tb_pkg::*;
  import mhn_selftest_pkg::*;

  bit clk;
  int cycle;
  mhn_cfg cfg;
  mhn_env env;
  mhn_fake_home home;
  bit ready;
  bit axi_mode;
  string test_name;
  int n_checks;

  always #1.25 clk = ~clk;
  always @(negedge clk) if (ready) ->tb_negedge;

  // AXI MASTER FOR THE MEMORY SELF-TEST
  typedef struct {
    bit write;
    bit [5:0] id;
    bit [47:0] addr;
    line_t data;
    bemask_t strb;
    poison_t user;
    int issue;
  } axi_op_t;
  axi_op_t ar_q[$];
  axi_op_t aw_q[$];
  axi_op_t w_q[$];
  axi_op_t rd_wait[$];
  axi_op_t wr_wait[$];
  line_t shadow[laddr_t];
  poison_t shadow_p[laddr_t];
  int w_beat;
  int r_beat[bit [5:0]];
  line_t r_data[bit [5:0]];
  poison_t r_user[bit [5:0]];
  int n_rd_done;
  int n_wr_done;
  int n_ooo;
  int n_interleave;
  int last_rid = -1;
  int rready_pct = 100;

  function automatic void check(bit ok, string what);
    n_checks++;
    if (!ok) mhn_log::error({"check failed: ", what});
  endfunction

  function automatic void axi_tick(mhn_ports p);
    bit ar_hs = p.arvalid && p.arready;
    bit aw_hs = p.awvalid && p.awready;
    bit w_hs = p.wvalid && p.wready;
    bit r_hs = p.rvalid && p.rready;
    bit b_hs = p.bvalid && p.bready;

    // R beats against the shadow store at issue
    if (r_hs) begin
      int idx = -1;
      foreach (rd_wait[i]) if (rd_wait[i].id == p.rid && idx < 0) idx = i;
      if (idx < 0) mhn_log::error($sformatf("R beat for ID %0d with no read", p.rid));
      else begin
        int b = r_beat.exists(p.rid) ? r_beat[p.rid] : 0;
        if (idx != 0) n_ooo++;
        if (last_rid >= 0 && last_rid != p.rid && b == 1) n_interleave++;
        last_rid = p.rid;
        r_data[p.rid][b*256+:256] = p.rdata;
        r_user[p.rid][b*4+:4] = p.ruser;
        check(p.rlast == (b == 1), "RLAST on the second beat");
        if (b == 1) begin
          axi_op_t o = rd_wait[idx];
          check(mhn_log::cycle - o.issue >= env.cfg.rd_lat, "read latency at least the setting");
          if (p.rresp == 0) begin
            check(r_data[p.rid] == o.data, $sformatf("read data of %012h", o.addr));
            check(r_user[p.rid] == o.user, "read poison");
          end
          rd_wait.delete(idx);
          r_beat[p.rid] = 0;
          n_rd_done++;
        end else r_beat[p.rid] = 1;
      end
    end
    if (b_hs) begin
      int idx = -1;
      foreach (wr_wait[i]) if (wr_wait[i].id == p.bid && idx < 0) idx = i;
      if (idx < 0) mhn_log::error("B with no write");
      else begin
        check(mhn_log::cycle - wr_wait[idx].issue >= env.cfg.wr_lat, "B latency at least the setting");
        wr_wait.delete(idx);
        n_wr_done++;
      end
    end
    env.mem.tick(p);

    // next outputs
    if (ar_hs) void'(ar_q.pop_front());
    if (aw_hs) begin
      axi_op_t o = aw_q.pop_front();
      o.issue = mhn_log::cycle;
      wr_wait.push_back(o);
    end
    if (w_hs) begin
      if (w_beat == 1) begin
        void'(w_q.pop_front());
        w_beat = 0;
      end else w_beat = 1;
    end
    p.arvalid = ar_q.size() != 0;
    if (p.arvalid) begin
      p.arid = ar_q[0].id;
      p.araddr = ar_q[0].addr;
      p.arlen = 1;
      p.arsize = 5;
      p.arburst = 1;
    end
    p.awvalid = aw_q.size() != 0;
    if (p.awvalid) begin
      p.awid = aw_q[0].id;
      p.awaddr = aw_q[0].addr;
      p.awlen = 1;
      p.awsize = 5;
      p.awburst = 1;
    end
    p.wvalid = w_q.size() != 0;
    if (p.wvalid) begin
      p.wdata = w_q[0].data[w_beat*256+:256];
      p.wstrb = w_q[0].strb[w_beat*32+:32];
      p.wuser = w_q[0].user[w_beat*4+:4];
      p.wlast = w_beat == 1;
    end
    p.rready = env.rng.pct(rready_pct);
    p.bready = env.rng.pct(rready_pct);
  endfunction

  always @(posedge clk) begin
    if (ready) begin
      cycle <= cycle + 1;
      mhn_log::cycle = cycle;
      if (axi_mode) axi_tick(env.p);
      else begin
        home.tick(env.p);
        env.tick(1'b1);
      end
      if (mhn_log::stop_request) finish();
    end
  end

  task automatic step(int n = 1);
    repeat (n) @(tb_negedge);
  endtask

  function automatic void finish();
    if (mhn_log::errors == 0 && n_checks > 0)
      $display("PASS %s seed=%0d cycles=%0d checks=%0d", test_name, cfg.seed, cycle, n_checks);
    else $display("FAIL %s seed=%0d errors=%0d checks=%0d", test_name, cfg.seed, mhn_log::errors,
                  n_checks);
    $finish;
  endfunction

  // AXI MEMORY: random line reads and writes, with shadow contents
  task automatic st_axi_mem();
    int n = 0;
    axi_mode = 1;
    cfg.rd_lat = 40;
    cfg.wr_lat = 40;
    cfg.mem_ooo = 1;
    cfg.mem_interleave = 1;
    cfg.arready_pct = 70;
    cfg.awready_pct = 70;
    cfg.wready_pct = 70;
    rready_pct = 80;
    for (int k = 0; k < 400; k++) begin
      bit [47:0] a = fix_slice(pa_of(42'(env.rng.range(0, 31) * 8 + 42'h1000)), cfg.slice_id);
      laddr_t l = a[47:6];
      axi_op_t o;
      o.addr = a;
      if (!shadow.exists(l)) begin
        shadow[l] = mhn_golden::init_value(l);
        shadow_p[l] = 0;
      end
      if (env.rng.pct(50) && rd_wait.size() + ar_q.size() < 60) begin
        bit busy = 0;
        foreach (wr_wait[i]) if (wr_wait[i].addr[47:6] == l) busy = 1;
        foreach (aw_q[i]) if (aw_q[i].addr[47:6] == l) busy = 1;
        if (busy) continue;
        o.write = 0;
        o.id = 6'(env.rng.range(0, 63));
        o.data = shadow[l];
        o.user = shadow_p[l];
        o.issue = mhn_log::cycle;
        ar_q.push_back(o);
        rd_wait.push_back(o);
      end else if (wr_wait.size() + aw_q.size() < 60) begin
        bit busy = 0;
        foreach (rd_wait[i]) if (rd_wait[i].addr[47:6] == l) busy = 1;
        foreach (wr_wait[i]) if (wr_wait[i].addr[47:6] == l) busy = 1;
        foreach (aw_q[i]) if (aw_q[i].addr[47:6] == l) busy = 1;
        if (busy) continue;
        o.write = 1;
        o.id = 6'(env.rng.range(0, 63));
        o.data = env.rng.line();
        o.strb = env.rng.pct(50) ? '1 : {env.rng.u32(), env.rng.u32()};
        o.user = 8'(env.rng.range(0, 255)) & (env.rng.pct(30) ? 8'hFF : 8'h00);
        for (int c = 0; c < 8; c++) begin
          if (o.strb[c*8+:8] == 0) continue;
          if (o.user[c]) shadow_p[l][c] = 1;
          else if (o.strb[c*8+:8] == 8'hFF) shadow_p[l][c] = 0;
        end
        shadow[l] = merge_bytes(shadow[l], o.data, o.strb);
        aw_q.push_back(o);
        w_q.push_back(o);
      end
      step(env.rng.range(0, 3));
    end
    while ((rd_wait.size() != 0 || wr_wait.size() != 0 || ar_q.size() != 0) && n < 20000) begin
      step(1);
      n++;
    end
    check(rd_wait.size() == 0 && wr_wait.size() == 0, "every access completed");
    check(n_ooo > 0, $sformatf("reads returned out of order across IDs (%0d)", n_ooo));
    check(n_interleave > 0, $sformatf("read beats interleaved across IDs (%0d)", n_interleave));
    foreach (shadow[l]) begin
      check(env.mem.read_line(l) == shadow[l], $sformatf("backing store of %011h", l));
      check(env.mem.read_poison(l) == shadow_p[l], $sformatf("poison of %011h", l));
    end
    $display("axi self-test: %0d reads, %0d writes", n_rd_done, n_wr_done);

    // error injection
    begin
      axi_op_t o;
      bit [47:0] a = fix_slice(48'h7_0000_0040, cfg.slice_id);
      env.mem.rd_err_once[a[47:6]] = 2'b10;
      o.addr = a;
      o.id = 3;
      o.data = env.mem.read_line(a[47:6]);
      o.issue = mhn_log::cycle;
      ar_q.push_back(o);
      rd_wait.push_back(o);
      n = 0;
      while (rd_wait.size() != 0 && n < 500) begin
        step(1);
        n++;
      end
      check(env.mem.rd_log[env.mem.rd_log.size()-1].resp == 2'b10, "injected SLVERR on the read");
    end

    // the model flags a master that changes AR while waiting
    begin
      int errors_before = mhn_log::errors;
      cfg.arready_pct = 0;
      ar_q.push_back('{write: 0, id: 1, addr: fix_slice(48'h40, cfg.slice_id), data: 0, strb: 0,
                       user: 0, issue: 0});
      step(3);
      ar_q[0].addr = fix_slice(48'h1_0000_0080, cfg.slice_id);
      step(3);
      check(mhn_log::errors > errors_before, "changed AR payload flagged");
      mhn_log::errors = errors_before;
      ar_q.delete();
      cfg.arready_pct = 100;
      step(5);
      mhn_log::errors = errors_before;
    end
  endtask

  // AGENT SELF-TESTS
  function automatic nid_t nid(int s);
    return cfg.slot_nid[s];
  endfunction

  task automatic wait_for(ref int n, input int want, input int limit = 200);
    int k = 0;
    while (n < want && k < limit) begin
      step(1);
      k++;
    end
  endtask

  task automatic st_agent_read();
    mhn_txn t;
    laddr_t l = line_of(fix_slice(48'h12_3456_7000, cfg.slice_id));
    line_t v = env.golden.last_value(l);
    t = env.agents[0].issue(`MHN_OP_READ_SHARED, pa_of(l));
    step(6);
    check(home.got_req.size() == 1, "one REQ flit");
    if (home.got_req.size() != 0) begin
      req_t r = home.got_req[0];
      check(r.opcode == `MHN_OP_READ_SHARED && r.size == 6 && r.snpattr && r.expcompack &&
            r.allowretry && r.memattr[`MHN_MA_CACHEABLE] && !r.memattr[`MHN_MA_DEVICE] &&
            r.pcrdtype == 0 && !r.stashnidv && !r.stashlpidv && r.src == nid(0) &&
            r.tgt == cfg.home_nid, "ReadShared fields");
    end
    home.send_data(nid(0), t.txnid, `MHN_ST_SC, 12'd37, v, 1);
    step(8);
    check(t.done && env.agents[0].state(l) == ST_SC, "SC after CompData beats in reverse order");
    check(home.got_rsp.size() == 1 && home.got_rsp[0].opcode == `MHN_RSP_COMP_ACK &&
          home.got_rsp[0].txn == 12'd37, "CompAck carries the DBID");

    // rejection: no state change, no CompAck
    home.clear();
    l = line_of(fix_slice(48'h12_3456_8000, cfg.slice_id));
    t = env.agents[0].issue(`MHN_OP_READ_UNIQUE, pa_of(l));
    t.expect_reject = 1;
    step(4);
    home.send_rsp(nid(0), t.txnid, `MHN_RSP_COMP, `MHN_ST_I, 0, `MHN_ERR_NDERR);
    step(8);
    check(t.done && t.rejected && env.agents[0].state(l) == ST_I && home.got_rsp.size() == 0,
          "rejected request: no state change and no CompAck");

    // retry, then the credited request
    home.clear();
    l = line_of(fix_slice(48'h12_3456_9000, cfg.slice_id));
    t = env.agents[16].issue(`MHN_OP_READ_ONCE, pa_of(l));
    step(4);
    home.send_rsp(nid(16), t.txnid, `MHN_RSP_RETRY_ACK, 0, 0);
    step(4);
    home.send_rsp(nid(16), 0, `MHN_RSP_PCRD_GRANT, 0, 0);
    step(8);
    check(home.got_req.size() == 2 && !home.got_req[1].allowretry && home.got_req[1].txn == t.txnid,
          "retried request sent again with AllowRetry 0");
    home.send_data(nid(16), t.txnid, `MHN_ST_I, 12'd3, env.golden.last_value(l));
    step(8);
    check(t.done && t.retries == 1, "credited request completes");

    // a grant that breaks the rules is flagged
    begin
      int errors_before = mhn_log::errors;
      home.clear();
      l = line_of(fix_slice(48'h12_3456_A000, cfg.slice_id));
      t = env.agents[1].issue(`MHN_OP_READ_SHARED, pa_of(l));
      env.agents[1].trusted = 0;
      step(4);
      home.send_data(nid(1), t.txnid, `MHN_ST_UC, 12'd9, env.golden.last_value(l));
      step(8);
      check(mhn_log::errors > errors_before, "UC on a shared read to an untrusted node flagged");
      mhn_log::errors = errors_before;
      env.agents[1].trusted = 1;
      env.agents[1].set_state(l, ST_I);
    end
  endtask

  // Every snoop against every state: the answer must be in the set
  task automatic st_snoop_sets();
    bit [4:0] ops[19] = '{`MHN_SNP_ONCE, `MHN_SNP_ONCE_FWD, `MHN_SNP_CLEAN, `MHN_SNP_SHARED,
                          `MHN_SNP_NOT_SHARED_DIRTY, `MHN_SNP_CLEAN_FWD, `MHN_SNP_SHARED_FWD,
                          `MHN_SNP_NOT_SHARED_DIRTY_FWD, `MHN_SNP_UNIQUE, `MHN_SNP_PREFER_UNIQUE,
                          `MHN_SNP_CLEAN_INVALID, `MHN_SNP_UNIQUE_FWD,
                          `MHN_SNP_PREFER_UNIQUE_FWD, `MHN_SNP_MAKE_INVALID,
                          `MHN_SNP_CLEAN_SHARED, `MHN_SNP_ONCE, `MHN_SNP_SHARED, `MHN_SNP_UNIQUE,
                          `MHN_SNP_CLEAN_SHARED};
    cstate_e states[7] = '{ST_UC, ST_UD, ST_SD, ST_SC, ST_UCE, ST_UDP, ST_I};
    int seen[string];
    int k = 0;
    foreach (ops[oi])
      foreach (states[si])
        for (int rep = 0; rep < 6; rep++) begin
          cstate_e st = states[si];
          bit [4:0] op = ops[oi];
          bit fwd = op >= 5'h11;
          laddr_t l = line_of(fix_slice(48'h20_0000_0000 + 48'(k) * 64 * 8, cfg.slice_id));
          mhn_txn rt;
          string ans = "none";
          string fwd_seen = "";
          mhn_line x;
          k++;
          home.clear();
          x = env.agents[0].line(l);
          x.data = env.golden.last_value(l);
          env.agents[0].set_state(l, st);
          if (st == ST_UDP) x.valid = byte_range_mask(0, 20);
          if (fwd) begin
            bit [6:0] rop = (op == `MHN_SNP_ONCE_FWD) ? `MHN_OP_READ_ONCE :
                (op == `MHN_SNP_UNIQUE_FWD || op == `MHN_SNP_PREFER_UNIQUE_FWD) ?
                `MHN_OP_READ_UNIQUE : `MHN_OP_READ_SHARED;
            rt = env.agents[1].issue(rop, pa_of(l));
            step(4);
            home.clear();
            home.send_snp(nid(0), txn_t'(k % 128), op, l, nid(1), rt.txnid);
          end else home.send_snp(nid(0), txn_t'(k % 128), op, l);
          step(10);
          foreach (home.got_rsp[i]) begin
            rsp_t r = home.got_rsp[i];
            if (r.opcode == `MHN_RSP_SNP_RESP) ans = {"Resp ", resp_name(r.resp)};
            if (r.opcode == `MHN_RSP_SNP_RESP_FWDED)
              ans = {"Fwded ", resp_name(r.resp), "/", resp_name(r.fwdstate)};
            if (r.opcode == `MHN_RSP_SNP_RESP) check(r.fwdstate == 0, "no DataPull on a plain snoop");
          end
          foreach (home.got_dat[i]) begin
            dat_t d = home.got_dat[i];
            string pre = (d.opcode == `MHN_DAT_SNP_RESP_DATA_PTL) ? "Ptl " :
                (d.opcode == `MHN_DAT_SNP_RESP_DATA_FWDED) ? "DataFwded " : "Data ";
            ans = {pre, resp_name(d.resp)};
            if (d.opcode == `MHN_DAT_SNP_RESP_DATA_FWDED) ans = {ans, "/", resp_name(d.fwdstate)};
          end
          if (fwd && rt != null && rt.beats == 2'b11) fwd_seen = resp_name(rt.rresp);
          if (fwd && rt != null && rt.done) env.agents[1].set_state(l, ST_I);
          seen[$sformatf("%s %s: %s", snp_op_name(op), st_name(st), ans)]++;
          check(answer_allowed(op, ans, st_owner(st) || st == ST_SC),
                $sformatf("%s to %s answered %s", snp_op_name(op), st_name(st), ans));
          // snoops sent to every holder: a clean sharer may not be the owner
          if (st == ST_SC && (op == `MHN_SNP_UNIQUE || op == `MHN_SNP_PREFER_UNIQUE ||
                              op == `MHN_SNP_CLEAN_INVALID || op == `MHN_SNP_MAKE_INVALID ||
                              op == `MHN_SNP_CLEAN_SHARED))
            check(answer_allowed(op, ans, 0),
                  $sformatf("%s to a clean sharer answered %s", snp_op_name(op), ans));
          if (ans.substr(0, 4) == "Fwded" || ans.substr(0, 8) == "DataFwded")
            check(fwd_seen != "" && ans.substr(ans.len() - fwd_seen.len(), ans.len() - 1) == fwd_seen,
                  $sformatf("%s: requester got CompData %s", ans, fwd_seen));
          if (st_dirty(st) && op != `MHN_SNP_MAKE_INVALID)
            check(ans.substr(0, 3) != "Resp" && !(ans == "Fwded I/UC" || ans == "Fwded I/I" ||
                                                   ans == "Fwded SC/I" || ans == "Fwded SC/SC" ||
                                                   ans == "Fwded I/SC"),
                  $sformatf("dirty %s keeps or passes its data (%s)", st_name(st), ans));
          env.agents[0].set_state(l, ST_I);
          if (rt != null && !rt.done) begin
            // the forwarded read had no data; the home serves it
            home.send_data(nid(1), rt.txnid, rt.op == `MHN_OP_READ_ONCE ? `MHN_ST_I :
                           rt.op == `MHN_OP_READ_UNIQUE ? `MHN_ST_UC : `MHN_ST_SC, 12'd1,
                           env.golden.last_value(l));
            step(10);
            env.agents[1].set_state(l, ST_I);
          end
        end
    foreach (seen[s]) mhn_log::debug($sformatf("%0d x %s", seen[s], s));
  endtask

  // Writeback crossing a snoop, DataPull, one-beat atomic data
  task automatic st_agent_flows();
    mhn_txn t;
    laddr_t l = line_of(fix_slice(48'h30_0000_0000, cfg.slice_id));
    mhn_line x = env.agents[0].line(l);
    x.data = env.golden.last_value(l);
    env.agents[0].set_state(l, ST_UD);
    t = env.agents[0].issue(`MHN_OP_WRITE_BACK_FULL, pa_of(l));
    step(4);
    home.clear();
    home.send_snp(nid(0), 12'd4, `MHN_SNP_UNIQUE, l);
    step(8);
    check(home.got_dat.size() == 2 && home.got_dat[0].resp == `MHN_ST_I_PD,
          "writer answers the snoop with its dirty data");
    home.clear();
    home.send_rsp(nid(0), t.txnid, `MHN_RSP_COMP_DBID_RESP, 0, 12'd6);
    step(8);
    check(home.got_dat.size() == 2 && home.got_dat[0].opcode == `MHN_DAT_COPY_BACK_WR_DATA &&
          home.got_dat[0].resp == `MHN_ST_I && home.got_dat[0].txn == 12'd6 &&
          home.got_dat[0].dataid != home.got_dat[1].dataid,
          "CopyBackWrData after the snoop says I, two beats with the DBID");
    check(t.done, "writeback done");

    // stash pull
    l = line_of(fix_slice(48'h30_0000_1000, cfg.slice_id));
    env.agents[2].pull_policy = 1;
    home.clear();
    home.send_snp(nid(2), 12'd8, `MHN_SNP_STASH_SHARED, l);
    step(8);
    check(home.got_rsp.size() == 1 && home.got_rsp[0].opcode == `MHN_RSP_SNP_RESP &&
          home.got_rsp[0].resp == `MHN_ST_I && home.got_rsp[0].fwdstate[0],
          "stashee answers Resp I with DataPull");
    if (home.got_rsp.size() != 0) begin
      txn_t want = home.got_rsp[0].dbid;
      home.clear();
      home.send_data(nid(2), want, `MHN_ST_SC, 12'd8, env.golden.last_value(l));
      step(8);
      check(env.agents[2].state(l) == ST_SC, "stashee SC after the pull");
      check(home.got_rsp.size() == 1 && home.got_rsp[0].opcode == `MHN_RSP_COMP_ACK &&
            home.got_rsp[0].txn == 12'd8, "stashee CompAck with the DBID");
    end
    env.agents[3].pull_policy = 2;
    home.clear();
    home.send_snp(nid(3), 12'd9, `MHN_SNP_STASH_UNIQUE, l);
    step(8);
    check(home.got_rsp.size() == 1 && !home.got_rsp[0].fwdstate[0], "declining stashee");

    // atomic: one beat at PA[5], enables on the operand only
    begin
      mhn_req_opts o = new;
      l = line_of(fix_slice(48'h30_0000_2000, cfg.slice_id));
      o.atomic_bytes = 8;
      o.operand = 128'h1111_2222_3333_4444;
      o.swap = 128'h5555_6666_7777_8888;
      home.clear();
      t = env.agents[16].issue(`MHN_OP_ATOMIC_COMPARE, pa_of(l) + 48'd40, o);
      step(4);
      check(home.got_req.size() == 1 && home.got_req[0].size == 3, "AtomicCompare Size 3");
      home.send_rsp(nid(16), t.txnid, `MHN_RSP_DBID_RESP, 0, 12'd11);
      step(8);
      check(home.got_dat.size() == 1, "atomic sends one beat");
      if (home.got_dat.size() == 1) begin
        dat_t d = home.got_dat[0];
        check(d.dataid == 1 && d.be == 32'h0000_FF00, $sformatf("beat 1, BE %08h", d.be));
        check(d.data[64+:32] == 32'h3333_4444 && d.data[96+:32] == 32'h7777_8888,
              "compare value low, swap value high");
      end
    end

    // the single-writer check over all agents fires
    begin
      int errors_before = mhn_log::errors;
      l = line_of(fix_slice(48'h30_0000_3000, cfg.slice_id));
      env.agents[0].set_state(l, ST_UC);
      env.agents[1].set_state(l, ST_SC);
      step(2);
      check(mhn_log::errors > errors_before, "two holders with one unique flagged");
      mhn_log::errors = errors_before;
      env.agents[0].set_state(l, ST_I);
      env.agents[1].set_state(l, ST_I);
    end

    // the line history rejects stale data and accepts racing writes
    begin
      string why;
      l = line_of(fix_slice(48'h30_0000_4000, cfg.slice_id));
      env.golden.push(l, env.rng.line(), '1, 0);
      why = env.golden.check_read(l, env.golden.version(l), mhn_golden::init_value(l), '1, 0, 0);
      check(why != "", "stale data rejected");
      env.golden.writer_start(l, 99999, {64{8'h5A}}, '1, 0);
      why = env.golden.check_read(l, env.golden.version(l), {64{8'h5A}}, '1, 0, 0);
      check(why == "", "data of a write in flight accepted");
      why = env.golden.check_read(l, 0, env.golden.last_value(l), '1, 8'h01, 0);
      check(why != "", "unexpected poison rejected");
    end
  endtask

  // INTERCONNECT: credits and delay skew
  task automatic st_icn();
    mhn_txn ts[$];
    laddr_t l;
    cfg.set_backpressure(60);
    cfg.node_dly_min[CH_SNP] = 1;
    cfg.node_dly_max[CH_SNP] = 1;
    cfg.node_dly_min[CH_RSP] = 20;
    cfg.node_dly_max[CH_RSP] = 20;
    for (int i = 0; i < 30; i++) begin
      l = line_of(fix_slice(48'h40_0000_0000 + 48'(i) * 4096, cfg.slice_id));
      ts.push_back(env.agents[16 + i % 2].issue(`MHN_OP_READ_ONCE, pa_of(l)));
    end
    step(200);
    check(home.got_req.size() == 30, $sformatf("every REQ reached the home (%0d)",
                                              home.got_req.size()));
    check(home.max_out_crd <= 15, "the home never holds more than 15 output credits");
    foreach (ts[i]) home.send_data(ts[i].slot == 16 ? nid(16) : nid(17), ts[i].txnid, `MHN_ST_I,
                                   12'(i), env.golden.last_value(ts[i].line));
    step(400);
    foreach (ts[i]) check(ts[i].done, "read done under backpressure");
    begin
      int t_snp;
      int t_rsp;
      l = line_of(fix_slice(48'h40_1000_0000, cfg.slice_id));
      home.send_snp(nid(0), 12'd1, `MHN_SNP_ONCE, l);
      home.send_rsp(nid(0), 12'h3FF, `MHN_RSP_PCRD_GRANT, 0, 0);
      step(40);
      t_snp = -1;
      t_rsp = -1;
      foreach (env.agents[0].rx[i]) begin
        if (env.agents[0].rx[i].ch == CH_SNP && env.agents[0].rx[i].line == l) t_snp = env.agents[0].rx[i].cycle;
        if (env.agents[0].rx[i].ch == CH_RSP && env.agents[0].rx[i].opcode == `MHN_RSP_PCRD_GRANT)
          t_rsp = env.agents[0].rx[i].cycle;
      end
      check(t_snp >= 0 && t_rsp >= 0 && t_rsp - t_snp >= 15, "SNP delivered faster than RSP");
    end
  endtask

  initial begin
    cfg = new;
    cfg.plusargs();
    cfg.init_cycles = 0;
    cfg.n_cache = 4;
    cfg.n_io = 2;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "st_agent_read";
    env = new(cfg);
    home = new(env);
    ready = 1;
    step(20);
    case (test_name)
      "st_axi_mem": st_axi_mem();
      "st_agent_read": st_agent_read();
      "st_snoop_sets": st_snoop_sets();
      "st_agent_flows": st_agent_flows();
      "st_icn": st_icn();
      default: mhn_log::error({"unknown test ", test_name});
    endcase
    step(10);
    finish();
  end
endmodule
