// Unit testbench of the snoop engine: directed answer checks, fault latency and a random run.

`timescale 1ns / 1ps
`include "mhn_defs.vh"

module tb_snoop_engine;

  localparam int ToSnp = 60;
  localparam int Home = 11'h7f0;
  localparam int SilentSlot = 15;  // never answers in the random run
  localparam int SeFaultBudget = 40;  // cycles left to the error unit is 64 minus this
  localparam int LiveSlack = 40;
  localparam int CycleLimit = 200000;

  // ANSWER KINDS
  localparam int KResp = 0;
  localparam int KFwded = 1;
  localparam int KData = 2;
  localparam int KPtl = 3;
  localparam int KDataFwded = 4;

  // DUT PORTS
  logic                              clk = 1'b0;
  logic                              rst_n = 1'b0;
  logic [            `MHN_NID_W-1:0] home_nid = Home;
  logic                              sf_init_done = 1'b0;
  logic [`MHN_SLOT_N*`MHN_NID_W-1:0] er_node_nid;
  logic [           `MHN_SLOT_N-1:0] er_node_valid = 32'h7fff_ffff;
  logic [           `MHN_SLOT_N-1:0] er_quarantined = '0;
  // The slice gives every unit the engine's pending timeouts with QUAR_STATUS.
  logic [          `MHN_CSLOT_N-1:0] se_timed_out;
  wire  [           `MHN_SLOT_N-1:0] quarantine_view = er_quarantined |
      {{(`MHN_SLOT_N - `MHN_CSLOT_N) {1'b0}}, se_timed_out};
  logic [             `MHN_TO_W-1:0] er_to_snp = ToSnp;
  logic                              s_rsp_snp_flitv = 1'b0;
  logic [            `MHN_RSP_W-1:0] s_rsp_snp_flit = '0;
  logic                              s_rsp_snp_lcrdv;
  logic                              m_snp_flitv;
  logic [            `MHN_SNP_W-1:0] m_snp_flit;
  logic                              m_snp_lcrdv = 1'b0;
  logic                              trk_snp_valid = 1'b0;
  logic [            `MHN_TRK_W-1:0] trk_snp_trk = '0;
  logic [         `MHN_SNP_OP_W-1:0] trk_snp_opcode = '0;
  logic [          `MHN_CSLOT_N-1:0] trk_snp_targets = '0;
  logic [           `MHN_LINE_W-1:0] trk_snp_addr = '0;
  logic                              trk_snp_fwd = 1'b0;
  logic [            `MHN_NID_W-1:0] trk_snp_fwd_nid = '0;
  logic [            `MHN_TXN_W-1:0] trk_snp_fwd_txn = '0;
  logic                              trk_snp_ret_to_src = 1'b0;
  logic                              trk_snp_dngtsd = 1'b0;
  logic                              trk_snp_dndp = 1'b0;
  logic [           `MHN_LPID_W-1:0] trk_snp_lpid = '0;
  logic                              trk_snp_lpid_valid = 1'b0;
  logic [          `MHN_CSLOT_N-1:0] trk_snp_presence = '0;
  logic                              trk_snp_owner_valid = 1'b0;
  logic [          `MHN_CSLOT_W-1:0] trk_snp_owner = '0;
  logic                              trk_snp_stash = 1'b0;
  logic [          `MHN_CSLOT_W-1:0] trk_snp_stash_slot = '0;
  logic [         `MHN_SNP_OP_W-1:0] trk_snp_stash_opcode = '0;
  logic [         `MHN_REQ_OP_W-1:0] trk_snp_req_opcode = '0;
  logic [            `MHN_TXN_W-1:0] trk_snp_req_txn = '0;
  logic                              se_done_valid;
  logic [            `MHN_TRK_W-1:0] se_done_trk;
  logic                              se_done_data;
  logic                              se_done_dirty;
  logic                              se_done_fwded;
  logic [             `MHN_ST_W-1:0] se_done_fwd_state;
  logic                              se_done_pull;
  logic [            `MHN_TXN_W-1:0] se_done_pull_txn;
  logic                              se_done_timeout;
  logic                              se_done_owner_lost;
  logic                              se_fwd_expiry_valid;
  logic [            `MHN_TRK_W-1:0] se_fwd_expiry_trk;
  logic [            `MHN_TRK_N-1:0] trk_done_hold = '0;
  logic                              db_din_head = 1'b0;
  logic                              db_din_valid;
  logic [            `MHN_DAT_W-1:0] db_din_flit = '0;
  logic [               `MHN_TO_W:0] db_din_age = '0;
  logic                              se_din_hold;
  logic                              se_din_take;
  logic                              se_din_write;
  logic                              se_flt_valid;
  logic [            `MHN_FLT_W-1:0] se_flt;
  logic                              se_flt2_valid;
  logic [            `MHN_FLT_W-1:0] se_flt2;

  // NODE TABLE: caching slots NID 0x100+s, I/O slots 0x200+s, slot 31 unused
  for (genvar s = 0; s < `MHN_SLOT_N; s++) begin : g_nid
    assign er_node_nid[s*`MHN_NID_W+:`MHN_NID_W] = (s < 16) ? 11'h100 + s : 11'h200 + s;
  end
  function automatic int nid(int slot);
    return (slot < 16) ? 'h100 + slot : 'h200 + slot;
  endfunction
  localparam int UnknownNid = 'h555;
  // request opcode and TxnID handed over with every job
  localparam logic [`MHN_REQ_OP_W-1:0] ReqOp = 7'h07;
  localparam int ReqTxnBase = 'h900;

  always #1 clk = ~clk;

  mhn_snoop_engine dut (.*);

  // SCORE
  int cyc = 0;
  int pass_n = 0;
  int fail_n = 0;
  function automatic void check(bit ok, string msg);
    if (ok) pass_n++;
    else begin
      fail_n++;
      $display("FAIL cycle %0d: %s", cyc, msg);
    end
  endfunction

  // MONITORS
  typedef struct {
    logic [`MHN_SNP_W-1:0] f;
    int t;
  } snp_t;
  typedef struct {
    logic [`MHN_FLT_W-1:0] f;
    int t;
  } flt_t;
  typedef struct {
    int trk;
    bit data, dirty, fwded;
    logic [2:0] fs;
    bit pull, to, lost;
    int t;
    logic [`MHN_TXN_W-1:0] pull_txn;
  } done_t;

  snp_t snps[$];
  flt_t flts[$];
  flt_t flts2[$];  // second fault port
  done_t dones[$];
  int rsp_credits = 0;
  int snp_credits = 0;  // credits the engine holds, as pulsed here
  bit credit_on = 1'b0;
  bit random_mode = 1'b0;

  // A DAT beat shown to the engine with what the spec expects of take and write.
  // It sits in the DAT input queue from the cycle after its port cycle and is
  // shown at the earliest in its show cycle; -1 means the cycle it reaches the
  // queue head.
  typedef struct {
    logic [`MHN_DAT_W-1:0] f;
    bit take, write;
    int tag;
    int port;
    int show;
  } dat_item_t;
  typedef struct {
    logic [`MHN_RSP_W-1:0] f;
    int tag;
  } rsp_item_t;
  rsp_item_t rsp_q[$];
  dat_item_t dat_q[$];
  dat_item_t dat_now;
  int port_cycle[int];  // tag -> cycle the flit was valid at the port
  int fwd_expiry_cycles[$];  // cycles the forwarding-snoop expiry is shown to the tracker
  int fwd_expiry_trks[$];
  int next_tag = 1;

  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (rst_n) begin
      if (m_snp_flitv) begin
        snps.push_back('{m_snp_flit, cyc});
        snp_credits--;
        check(snp_credits >= 0, "SNP flit sent without a credit");
      end
      if (m_snp_lcrdv) snp_credits++;
      if (se_flt_valid) flts.push_back('{se_flt, cyc});
      if (se_flt2_valid) flts2.push_back('{se_flt2, cyc});
      if (se_done_valid)
        dones.push_back('{se_done_trk, se_done_data, se_done_dirty, se_done_fwded,
                        se_done_fwd_state, se_done_pull, se_done_timeout, se_done_owner_lost, cyc,
                        se_done_pull_txn});
      if (s_rsp_snp_lcrdv) rsp_credits++;
      if (se_fwd_expiry_valid) begin
        fwd_expiry_cycles.push_back(cyc);
        fwd_expiry_trks.push_back(int'(se_fwd_expiry_trk));
      end
      if (db_din_valid) begin
        check(se_din_take == dat_now.take && se_din_write == dat_now.write, $sformatf(
              "DAT beat tag %0d: take %0b write %0b, spec wants %0b %0b",
              dat_now.tag,
              se_din_take,
              se_din_write,
              dat_now.take,
              dat_now.write
              ));
        port_cycle[dat_now.tag] = cyc;
        void'(dat_q.pop_front());
      end
    end
  end

  // DRIVERS
  // Inputs change on the falling edge. The RSP driver spends one credit a flit.
  // The DAT queue head is shown unless the engine holds it.
  rsp_item_t rsp_now;
  logic din_ready = 1'b0;
  assign db_din_valid = db_din_head && din_ready && !se_din_hold;

  always @(negedge clk) begin
    s_rsp_snp_flitv  <= 1'b0;
    db_din_head  <= 1'b0;
    din_ready    <= 1'b0;
    m_snp_lcrdv  <= 1'b0;
    if (rst_n) begin
      if (rsp_q.size() > 0 && rsp_credits > 0) begin
        rsp_now = rsp_q.pop_front();
        rsp_credits--;
        s_rsp_snp_flit  <= rsp_now.f;
        s_rsp_snp_flitv <= 1'b1;
        port_cycle[rsp_now.tag] = cyc;
      end
      if (dat_q.size() > 0 && dat_q[0].port < 0) begin
        dat_q[0].port = cyc - 1;
        dat_q[0].show = cyc;
      end
      if (dat_q.size() > 0 && cyc > dat_q[0].port) begin
        dat_now = dat_q[0];
        db_din_flit <= dat_now.f;
        db_din_age  <= (`MHN_TO_W + 1)'(cyc - dat_now.port);
        db_din_head <= 1'b1;
        din_ready   <= (cyc >= dat_now.show);
      end
      if (credit_on && snp_credits + (m_snp_lcrdv ? 1 : 0) < 14) m_snp_lcrdv <= 1'b1;
    end
  end

  task automatic tick(int n = 1);
    repeat (n) @(posedge clk);
  endtask

  // FLIT BUILDERS
  function automatic logic [`MHN_RSP_W-1:0] rsp_flit(int src, int txn, logic [4:0] op,
                                                     logic [2:0] resp, logic [2:0] fs = 0,
                                                     logic [`MHN_TXN_W-1:0] dbid = '0);
    logic [`MHN_RSP_W-1:0] f = '0;
    f[`MHN_RSP_DBID]     = dbid;
    f[`MHN_RSP_TGT]      = Home;
    f[`MHN_RSP_SRC]      = src;
    f[`MHN_RSP_TXN]      = txn;
    f[`MHN_RSP_OPCODE]   = op;
    f[`MHN_RSP_RESP]     = resp;
    f[`MHN_RSP_FWDSTATE] = fs;
    return f;
  endfunction

  function automatic logic [`MHN_DAT_W-1:0] dat_flit(
      int src, int txn, logic [3:0] op, logic [2:0] resp, bit beat, logic [2:0] fs = 0);
    logic [`MHN_DAT_W-1:0] f = '0;
    f[`MHN_DAT_TGT]      = Home;
    f[`MHN_DAT_SRC]      = src;
    f[`MHN_DAT_TXN]      = txn;
    f[`MHN_DAT_OPCODE]   = op;
    f[`MHN_DAT_RESP]     = resp;
    f[`MHN_DAT_FWDSTATE] = fs;
    f[`MHN_DAT_DATAID]   = beat;
    f[`MHN_DAT_DATA]     = {8{$urandom()}};
    return f;
  endfunction

  function automatic int push_rsp(logic [`MHN_RSP_W-1:0] f);
    int tag = next_tag++;
    rsp_q.push_back('{f, tag});
    return tag;
  endfunction

  function automatic int push_dat(logic [`MHN_DAT_W-1:0] f, bit take, bit write, int port = -1,
                                  int show = -1);
    int tag = next_tag++;
    dat_q.push_back('{f, take, write, tag, port, show});
    return tag;
  endfunction

  logic [`MHN_FLT_W-1:0] last_flt;

  // DIRECTED HELPERS
  task automatic issue(int trk, logic [4:0] op, logic [15:0] tgt, logic [15:0] pres, bit ov,
                       int own, bit fwd = 0, bit dndp = 0, bit stash = 0, int stash_slot = 0,
                       logic [4:0] stash_op = '0, logic [`MHN_REQ_OP_W-1:0] req_op = ReqOp);
    @(negedge clk);
    trk_snp_valid        <= 1'b1;
    trk_snp_stash        <= stash;
    trk_snp_stash_slot   <= stash_slot;
    trk_snp_stash_opcode <= stash_op;
    trk_snp_req_opcode   <= req_op;
    trk_snp_req_txn      <= ReqTxnBase + trk;
    trk_snp_trk          <= trk;
    trk_snp_opcode       <= op;
    trk_snp_targets      <= tgt;
    trk_snp_addr         <= 42'h123_4567_89A + trk;
    trk_snp_fwd          <= fwd;
    trk_snp_fwd_nid      <= fwd ? 11'h155 : 11'h0;
    trk_snp_fwd_txn      <= fwd ? 12'hABC : 12'h0;
    trk_snp_dngtsd       <= 1'b1;
    trk_snp_dndp         <= dndp;
    trk_snp_presence     <= pres;
    trk_snp_owner_valid  <= ov;
    trk_snp_owner        <= own;
    trk_snp_lpid         <= 5'd3;
    trk_snp_lpid_valid   <= 1'b1;
    @(negedge clk);
    trk_snp_valid <= 1'b0;
  endtask

  task automatic send_rsp(int slot, int txn, logic [4:0] op, logic [2:0] resp, logic [2:0] fs = 0,
                          logic [`MHN_TXN_W-1:0] dbid = '0);
    void'(push_rsp(rsp_flit(nid(slot), txn, op, resp, fs, dbid)));
    while (rsp_q.size() > 0) tick();
    tick();
  endtask

  task automatic send_dat(int slot, int txn, logic [3:0] op, logic [2:0] resp, bit beat, bit take,
                          bit write, logic [2:0] fs = 0, int src = -1);
    void'(push_dat(dat_flit(src < 0 ? nid(slot) : src, txn, op, resp, beat, fs), take, write));
    while (dat_q.size() > 0) tick();
    tick();
  endtask

  task automatic expect_fault(int cls, int src, int txn, string msg, bit trkv = 0, int trk = 0);
    int n = 0;
    while (flts.size() == 0 && n < 70) begin
      tick();
      n++;
    end
    if (flts.size() == 0) begin
      check(0, {msg, ": no fault record"});
      return;
    end
    begin
      flt_t r = flts.pop_front();
      last_flt = r.f;
      check(r.f[`MHN_FLT_CLASS] == cls, $sformatf(
            "%s: class %0d, spec wants %0d", msg, r.f[`MHN_FLT_CLASS], cls));
      check(r.f[`MHN_FLT_NID] == src, $sformatf(
            "%s: source %0h, spec wants %0h", msg, r.f[`MHN_FLT_NID], src));
      check(r.f[`MHN_FLT_TXN] == txn, $sformatf(
            "%s: TxnID %0h, spec wants %0h", msg, r.f[`MHN_FLT_TXN], txn));
      if (trkv) begin
        check(r.f[`MHN_FLT_TRKV] && r.f[`MHN_FLT_TRK] == trk, {msg, ": tracker index"});
        check(r.f[`MHN_FLT_ADDR] == {42'h123_4567_89A + trk, 6'd0}, {msg, ": line address"});
      end
    end
  endtask

  task automatic expect_fault2(int cls, int src, int txn, string msg, int trk);
    int n = 0;
    while (flts2.size() == 0 && n < 70) begin
      tick();
      n++;
    end
    if (flts2.size() == 0) begin
      check(0, {msg, ": no record on the second fault port"});
      return;
    end
    begin
      flt_t r = flts2.pop_front();
      check(r.f[`MHN_FLT_CLASS] == cls && r.f[`MHN_FLT_NID] == src && r.f[`MHN_FLT_TXN] == txn &&
            r.f[`MHN_FLT_TRKV] && r.f[`MHN_FLT_TRK] == trk, $sformatf(
            "%s: second port class %0d NID %0h TxnID %0h", msg, r.f[`MHN_FLT_CLASS],
            r.f[`MHN_FLT_NID], r.f[`MHN_FLT_TXN]));
    end
  endtask

  task automatic expect_no_fault(string msg, int n = 20);
    tick(n);
    check(flts2.size() == 0, $sformatf("%s: %0d stray records on the second fault port", msg,
                                       flts2.size()));
    flts2.delete();
    check(flts.size() == 0, $sformatf(
          "%s: %0d stray fault records (first class %0d)",
          msg,
          flts.size(),
          flts.size() ? flts[0].f[`MHN_FLT_CLASS] : 0
          ));
    flts.delete();
  endtask

  done_t last_done;

  task automatic expect_done(int trk, bit data, bit dirty, bit fwded, logic [2:0] fs, bit pull,
                             bit to, bit lost, string msg, int wait_max = 30);
    int n = 0;
    while (dones.size() == 0 && n < wait_max) begin
      tick();
      n++;
    end
    if (dones.size() == 0) begin
      check(0, {msg, ": no done"});
      return;
    end
    begin
      done_t d = dones.pop_front();
      last_done = d;
      check(d.trk == trk, $sformatf("%s: done for %0d", msg, d.trk));
      check(
          d.data == data && d.dirty == dirty && d.fwded == fwded && d.pull == pull && d.to == to &&
            d.lost == lost && (!fwded || d.fs == fs),
          $sformatf(
          "%s: done data %0b dirty %0b fwded %0b/%0d pull %0b timeout %0b lost %0b",
          msg,
          d.data,
          d.dirty,
          d.fwded,
          d.fs,
          d.pull,
          d.to,
          d.lost
          ));
    end
  endtask

  task automatic expect_snp(int slot, int trk, logic [4:0] op, string msg);
    int n = 0;
    while (snps.size() == 0 && n < 20) begin
      tick();
      n++;
    end
    if (snps.size() == 0) begin
      check(0, {msg, ": no snoop"});
      return;
    end
    begin
      snp_t s = snps.pop_front();
      check(s.f[`MHN_SNP_TGT] == nid(slot), $sformatf("%s: TgtID %0h", msg, s.f[`MHN_SNP_TGT]));
      check(
          s.f[`MHN_SNP_SRC] == Home && s.f[`MHN_SNP_TXN] == trk &&
            s.f[`MHN_SNP_OPCODE] == op && s.f[`MHN_SNP_ADDR] == 42'h123_4567_89A + trk,
          {msg, ": SNP fields"});
    end
  endtask

  // Wait for the engine to send every queued snoop, then drop the record.
  task automatic drain_snps(int n = 8);
    tick(n);
    snps.delete();
  endtask

  // DIRECTED TESTS
  task automatic directed();
    int t0;

    // no SNP credit: nothing is sent
    issue(5, `MHN_SNP_SHARED, 16'h000A, 16'h000A, 1, 3);
    tick(6);
    check(snps.size() == 0, "no snoop without a credit");
    credit_on = 1'b1;

    // shared snoop, sharer answers I, owner passes dirty data
    expect_snp(1, 5, `MHN_SNP_SHARED, "shared slot1");
    expect_snp(3, 5, `MHN_SNP_SHARED, "shared slot3");
    send_rsp(1, 5, `MHN_RSP_SNP_RESP, `MHN_ST_I);
    send_dat(3, 5, `MHN_DAT_SNP_RESP_DATA, `MHN_ST_SC_PD, 0, 1, 1);
    tick(3);
    check(dones.size() == 0, "no done before the second beat");
    send_dat(3, 5, `MHN_DAT_SNP_RESP_DATA, `MHN_ST_SC_PD, 1, 1, 1);
    expect_done(5, 1, 1, 0, 0, 0, 0, 0, "shared with dirty data");
    expect_no_fault("shared with dirty data");

    // dirty claim by a non-owner: one record, second beat taken silently
    issue(6, `MHN_SNP_UNIQUE, 16'h0006, 16'h0006, 1, 2);
    drain_snps();
    send_dat(1, 6, `MHN_DAT_SNP_RESP_DATA, `MHN_ST_I_PD, 1, 1, 0);
    expect_fault(`MHN_FC_DIRTY_CLAIM, nid(1), 6, "non-owner data", 1, 6);
    send_dat(1, 6, `MHN_DAT_SNP_RESP_DATA, `MHN_ST_I_PD, 0, 1, 0);
    send_rsp(2, 6, `MHN_RSP_SNP_RESP, `MHN_ST_I);
    expect_done(6, 0, 0, 0, 0, 0, 0, 0, "non-owner data");
    expect_no_fault("second beat of a rejected answer");

    // owner's two beats disagree in Resp: claim at the second beat, owner's data lost
    issue(7, `MHN_SNP_CLEAN_INVALID, 16'h0010, 16'h0010, 1, 4);
    drain_snps();
    send_dat(4, 7, `MHN_DAT_SNP_RESP_DATA, `MHN_ST_I_PD, 0, 1, 1);
    send_dat(4, 7, `MHN_DAT_SNP_RESP_DATA, `MHN_ST_I, 1, 1, 0);
    expect_fault(`MHN_FC_DIRTY_CLAIM, nid(4), 7, "beats disagree in Resp", 1, 7);
    expect_done(7, 0, 0, 0, 0, 0, 0, 1, "beats disagree in Resp");
    // in Opcode
    issue(8, `MHN_SNP_UNIQUE, 16'h0010, 16'h0010, 1, 4);
    drain_snps();
    send_dat(4, 8, `MHN_DAT_SNP_RESP_DATA_PTL, `MHN_ST_I_PD, 1, 1, 1);
    send_dat(4, 8, `MHN_DAT_SNP_RESP_DATA, `MHN_ST_I_PD, 0, 1, 0);
    expect_fault(`MHN_FC_DIRTY_CLAIM, nid(4), 8, "beats disagree in Opcode", 1, 8);
    expect_done(8, 0, 0, 0, 0, 0, 0, 1, "beats disagree in Opcode");
    // in DataID
    issue(9, `MHN_SNP_ONCE, 16'h0010, 16'h0010, 1, 4);
    drain_snps();
    send_dat(4, 9, `MHN_DAT_SNP_RESP_DATA, `MHN_ST_UC, 0, 1, 1);
    send_dat(4, 9, `MHN_DAT_SNP_RESP_DATA, `MHN_ST_UC, 0, 1, 0);
    expect_fault(`MHN_FC_DIRTY_CLAIM, nid(4), 9, "repeated DataID", 1, 9);
    expect_done(9, 0, 0, 0, 0, 0, 0, 1, "repeated DataID");
    // in FwdState of a forwarded data answer
    issue(10, `MHN_SNP_SHARED_FWD, 16'h0010, 16'h0010, 1, 4, 1);
    drain_snps();
    send_dat(4, 10, `MHN_DAT_SNP_RESP_DATA_FWDED, `MHN_ST_SC_PD, 0, 1, 1, `MHN_ST_SC);
    send_dat(4, 10, `MHN_DAT_SNP_RESP_DATA_FWDED, `MHN_ST_SC_PD, 1, 1, 0, `MHN_ST_I);
    expect_fault(`MHN_FC_DIRTY_CLAIM, nid(4), 10, "beats disagree in FwdState", 1, 10);
    expect_done(10, 0, 0, 0, 0, 0, 0, 1, "beats disagree in FwdState");
    // matching forwarded data answer
    issue(11, `MHN_SNP_SHARED_FWD, 16'h0010, 16'h0010, 1, 4, 1);
    drain_snps();
    send_dat(4, 11, `MHN_DAT_SNP_RESP_DATA_FWDED, `MHN_ST_I_PD, 1, 1, 1, `MHN_ST_SC);
    send_dat(4, 11, `MHN_DAT_SNP_RESP_DATA_FWDED, `MHN_ST_I_PD, 0, 1, 1, `MHN_ST_SC);
    expect_done(11, 1, 1, 1, `MHN_ST_SC, 0, 0, 0, "forwarded dirty data");
    expect_no_fault("forwarded dirty data");
    // partial dirty data: not a whole line
    issue(12, `MHN_SNP_UNIQUE, 16'h0010, 16'h0010, 1, 4);
    drain_snps();
    send_dat(4, 12, `MHN_DAT_SNP_RESP_DATA_PTL, `MHN_ST_I_PD, 0, 1, 1);
    send_dat(4, 12, `MHN_DAT_SNP_RESP_DATA_PTL, `MHN_ST_I_PD, 1, 1, 1);
    expect_done(12, 0, 1, 0, 0, 0, 0, 0, "partial dirty data");
    expect_no_fault("partial dirty data");

    // DataPull on the first data beat: logged, data still counts
    issue(13, `MHN_SNP_SHARED, 16'h0010, 16'h0010, 1, 4);
    drain_snps();
    send_dat(4, 13, `MHN_DAT_SNP_RESP_DATA, `MHN_ST_SC_PD, 0, 1, 1, 3'b001);
    send_dat(4, 13, `MHN_DAT_SNP_RESP_DATA, `MHN_ST_SC_PD, 1, 1, 1, 3'b001);
    expect_fault(`MHN_FC_BAD_DATAPULL, nid(4), 13, "DataPull in snoop data", 1, 13);
    expect_done(13, 1, 1, 0, 0, 0, 0, 0, "DataPull in snoop data");
    expect_no_fault("DataPull in snoop data, one record");

    // DataPull from a node that was not snooped by that tracker: dropped
    issue(14, `MHN_SNP_CLEAN_SHARED, 16'h0012, 16'h0012, 0, 0);
    drain_snps();
    send_rsp(6, 14, `MHN_RSP_SNP_RESP, `MHN_ST_I, 3'b001);
    expect_fault(`MHN_FC_BAD_DATAPULL, nid(6), 14, "DataPull from a non-target");
    send_rsp(6, 'h80 + 14, `MHN_RSP_SNP_RESP, `MHN_ST_I, 3'b001);
    expect_fault(`MHN_FC_BAD_DATAPULL, nid(6), 'h80 + 14, "DataPull to no tracker");
    send_rsp(6, 99, `MHN_RSP_SNP_RESP, `MHN_ST_I, 3'b001);
    expect_fault(`MHN_FC_BAD_DATAPULL, nid(6), 99, "DataPull to an idle tracker");
    send_rsp(6, 99, `MHN_RSP_SNP_RESP, `MHN_ST_I);
    expect_fault(`MHN_FC_UNEXP_RSP, nid(6), 99, "answer to an idle tracker");
    send_rsp(20, 14, `MHN_RSP_SNP_RESP, `MHN_ST_I);
    expect_fault(`MHN_FC_UNEXP_RSP, nid(20), 14, "answer from an I/O slot");
    check(dones.size() == 0, "strays do not end the job");
    // reserved bits 46:45 of SnpResp are ignored; SC is allowed to SnpCleanShared
    send_rsp(1, 14, `MHN_RSP_SNP_RESP, `MHN_ST_SC, 3'b110);
    send_rsp(1, 14, `MHN_RSP_SNP_RESP, `MHN_ST_SC);
    expect_fault(`MHN_FC_DUP_SNPRESP, nid(1), 14, "second answer", 1, 14);
    send_rsp(4, 14, `MHN_RSP_SNP_RESP, `MHN_ST_I);
    expect_done(14, 0, 0, 0, 0, 0, 0, 0, "reserved bits ignored");
    send_rsp(4, 14, `MHN_RSP_SNP_RESP, `MHN_ST_I);
    expect_fault(`MHN_FC_UNEXP_RSP, nid(4), 14, "answer after the job ended");
    send_rsp(9, 14, `MHN_RSP_COMP, `MHN_ST_I);
    expect_fault(`MHN_FC_WRONG_LANE, nid(9), 14, "opcode neither lane carries");
    check(last_flt[`MHN_FLT_OPCODE] == `MHN_RSP_COMP && !last_flt[`MHN_FLT_TRKV],
          "wrong lane record: flit opcode, no tracker entry");
    send_rsp(9, 14, `MHN_RSP_COMP_ACK, `MHN_ST_I);
    expect_fault(`MHN_FC_WRONG_LANE, nid(9), 14, "CompAck on the snoop-response lane");
    void'(push_rsp(rsp_flit(UnknownNid, 14, `MHN_RSP_COMP_ACK, `MHN_ST_I)));
    expect_fault(`MHN_FC_WRONG_LANE, UnknownNid, 14, "lane checked before the source");
    check(dones.size() == 0, "wrong-lane flits do not end the job");

    // DataPull on a non-stash snoop: logged, the rest of the answer counts
    issue(15, `MHN_SNP_CLEAN, 16'h0040, 16'h0040, 0, 0);
    drain_snps();
    send_rsp(6, 15, `MHN_RSP_SNP_RESP, `MHN_ST_I, 3'b001);
    expect_fault(`MHN_FC_BAD_DATAPULL, nid(6), 15, "DataPull told DoNotDataPull", 1, 15);
    expect_done(15, 0, 0, 0, 0, 0, 0, 0, "DataPull on a non-stash snoop");
    // the same answer outside its set leaves one record per fault
    issue(16, `MHN_SNP_CLEAN, 16'h0040, 16'h0040, 0, 0);
    drain_snps();
    send_rsp(6, 16, `MHN_RSP_SNP_RESP, `MHN_ST_SC, 3'b001);
    expect_fault(`MHN_FC_DIRTY_CLAIM, nid(6), 16, "non-owner keeps SC", 1, 16);
    expect_fault2(`MHN_FC_BAD_DATAPULL, nid(6), 16, "non-owner keeps SC with DataPull", 16);
    expect_done(16, 0, 0, 0, 0, 0, 0, 0, "non-owner keeps SC");
    expect_no_fault("two records for two faults");
    // and in snoop data: the owner passes SC to SnpUnique with DataPull set
    issue(16, `MHN_SNP_UNIQUE, 16'h0040, 16'h0040, 1, 6);
    drain_snps();
    send_dat(6, 16, `MHN_DAT_SNP_RESP_DATA, `MHN_ST_SC, 0, 1, 0, 3'b001);
    expect_fault(`MHN_FC_DIRTY_CLAIM, nid(6), 16, "owner keeps SC after SnpUnique", 1, 16);
    expect_fault2(`MHN_FC_BAD_DATAPULL, nid(6), 16, "owner data with DataPull", 16);
    send_dat(6, 16, `MHN_DAT_SNP_RESP_DATA, `MHN_ST_SC, 1, 1, 0, 3'b001);
    expect_done(16, 0, 0, 0, 0, 0, 0, 1, "owner data outside its set");
    expect_no_fault("two records for two faults in snoop data");
    // a stashee that claims a state but may pull leaves one record
    issue(16, `MHN_SNP_STASH_SHARED, 16'h0040, 16'h0000, 0, 0);
    drain_snps();
    send_rsp(6, 16, `MHN_RSP_SNP_RESP, `MHN_ST_SC, 3'b001);
    expect_fault(`MHN_FC_DIRTY_CLAIM, nid(6), 16, "stashee claims SC with an allowed pull", 1, 16);
    expect_done(16, 0, 0, 0, 0, 0, 0, 0, "stashee claim is a decline");
    expect_no_fault("allowed DataPull in a bad answer");

    // stash: allowed pull, pull with DoNotDataPull, stashee with a state
    issue(17, `MHN_SNP_STASH_SHARED, 16'h0040, 16'h0000, 0, 0);
    drain_snps();
    send_rsp(6, 17, `MHN_RSP_SNP_RESP, `MHN_ST_I, 3'b001, 12'h5A3);
    expect_done(17, 0, 0, 0, 0, 1, 0, 0, "stash pull");
    check(last_done.pull_txn == 12'h5A3, $sformatf(
          "stash pull: done TxnID %0h, spec wants the answer's DBID 5a3", last_done.pull_txn));
    // a second pull on another index carries its own DBID
    issue(20, `MHN_SNP_MAKE_INVALID_STASH, 16'h0100, 16'h0000, 0, 0);
    drain_snps();
    send_rsp(8, 20, `MHN_RSP_SNP_RESP, `MHN_ST_I, 3'b001, 12'h0C4);
    expect_done(20, 0, 0, 0, 0, 1, 0, 0, "stash pull, second index");
    check(last_done.pull_txn == 12'h0C4, $sformatf(
          "stash pull, second index: done TxnID %0h, spec wants 0c4", last_done.pull_txn));
    // a WriteUnique*Stash job: invalidating snoops plus one stash target
    issue(21, `MHN_SNP_MAKE_INVALID, 16'h0804, 16'h0004, 0, 0, 0, 1, 1, 11,
          `MHN_SNP_MAKE_INVALID_STASH);
    begin
      int n = 0;
      while (snps.size() < 2 && n < 20) begin
        tick();
        n++;
      end
      check(snps.size() == 2, "stash job: two snoops");
      if (snps.size() == 2) begin
        check(snps[0].f[`MHN_SNP_TGT] == nid(2
              ) && snps[0].f[`MHN_SNP_OPCODE] == `MHN_SNP_MAKE_INVALID &&
                  snps[0].f[`MHN_SNP_DNDP] == 1'b1 && snps[0].f[`MHN_SNP_STASHLPIDV] == 1'b0,
              "stash job: sharer gets SnpMakeInvalid with DoNotDataPull");
        check(snps[1].f[`MHN_SNP_TGT] == nid(11
              ) && snps[1].f[`MHN_SNP_OPCODE] == `MHN_SNP_MAKE_INVALID_STASH &&
                  snps[1].f[`MHN_SNP_DNDP] == 1'b0 && snps[1].f[`MHN_SNP_STASHLPIDV] == 1'b1 &&
                  snps[1].f[`MHN_SNP_STASHLPID] == 5'd3,
              "stash job: stashee gets SnpMakeInvalidStash with its LPID");
      end
      snps.delete();
    end
    send_rsp(2, 21, `MHN_RSP_SNP_RESP, `MHN_ST_I, 3'b001);
    expect_fault(`MHN_FC_BAD_DATAPULL, nid(2), 21, "DataPull from the sharer of a stash job", 1,
                 21);
    send_rsp(11, 21, `MHN_RSP_SNP_RESP, `MHN_ST_I, 3'b001, 12'h0E7);
    expect_done(21, 0, 0, 0, 0, 1, 0, 0, "stash job pulled");
    check(last_done.pull_txn == 12'h0E7, $sformatf(
          "stash job: done TxnID %0h, spec wants 0e7", last_done.pull_txn));
    issue(18, `MHN_SNP_STASH_UNIQUE, 16'h0040, 16'h0000, 0, 0, 0, 1);
    drain_snps();
    send_rsp(6, 18, `MHN_RSP_SNP_RESP, `MHN_ST_I, 3'b001);
    expect_fault(`MHN_FC_BAD_DATAPULL, nid(6), 18, "stash pull with DoNotDataPull", 1, 18);
    expect_done(18, 0, 0, 0, 0, 0, 0, 0, "stash pull ignored");
    issue(19, `MHN_SNP_UNIQUE_STASH, 16'h0040, 16'h0000, 0, 0);
    drain_snps();
    send_rsp(6, 19, `MHN_RSP_SNP_RESP, `MHN_ST_SC, 3'b001);
    expect_fault(`MHN_FC_DIRTY_CLAIM, nid(6), 19, "stashee claims a state", 1, 19);
    expect_done(19, 0, 0, 0, 0, 0, 0, 0, "stashee claim is a decline");

    // forwarding snoops
    issue(20, `MHN_SNP_UNIQUE_FWD, 16'h0008, 16'h0008, 1, 3, 1);
    drain_snps();
    send_rsp(3, 20, `MHN_RSP_SNP_RESP_FWDED, `MHN_ST_I, `MHN_ST_UC_PD);
    expect_done(20, 0, 0, 1, `MHN_ST_UC_PD, 0, 0, 0, "unique forward");
    issue(21, `MHN_SNP_SHARED_FWD, 16'h0008, 16'h0008, 1, 3, 1);
    drain_snps();
    send_rsp(3, 21, `MHN_RSP_SNP_RESP_FWDED, `MHN_ST_UC, `MHN_ST_SC);
    expect_fault(`MHN_FC_DIRTY_CLAIM, nid(3), 21, "owner keeps UC after a shared forward", 1, 21);
    expect_done(21, 0, 0, 0, 0, 0, 0, 1, "owner answer outside its set");

    // snoop data with no job or from a non-target is left to the data buffer
    send_dat(2, 22, `MHN_DAT_SNP_RESP_DATA, `MHN_ST_I_PD, 0, 0, 0);
    issue(23, `MHN_SNP_MAKE_INVALID, 16'h0001, 16'h0001, 0, 0);
    drain_snps();
    send_dat(2, 23, `MHN_DAT_SNP_RESP_DATA, `MHN_ST_I_PD, 0, 0, 0);
    send_dat(2, 'h800 + 23, `MHN_DAT_SNP_RESP_DATA, `MHN_ST_I_PD, 0, 0, 0);
    send_dat(20, 23, `MHN_DAT_SNP_RESP_DATA, `MHN_ST_I_PD, 0, 0, 0);
    expect_no_fault("untaken snoop data");
    // write data is never taken here
    send_dat(0, 23, `MHN_DAT_COPY_BACK_WR_DATA, `MHN_ST_UC_PD, 0, 0, 0);
    send_rsp(0, 23, `MHN_RSP_SNP_RESP, `MHN_ST_I);
    expect_done(23, 0, 0, 0, 0, 0, 0, 0, "make invalid");

    // unknown and quarantined sources
    void'(push_rsp(rsp_flit(UnknownNid, 23, `MHN_RSP_SNP_RESP, `MHN_ST_I)));
    expect_fault(`MHN_FC_UNKNOWN_SRC, UnknownNid, 23, "RSP from an unknown source");
    send_dat(0, 23, `MHN_DAT_SNP_RESP_DATA, `MHN_ST_I, 0, 1, 0, 0, UnknownNid);
    expect_fault(`MHN_FC_UNKNOWN_SRC, UnknownNid, 23, "snoop data from an unknown source");
    er_quarantined = 32'h0000_0080;
    issue(24, `MHN_SNP_UNIQUE, 16'h0081, 16'h0081, 1, 7);
    expect_snp(0, 24, `MHN_SNP_UNIQUE, "quarantined slot not snooped");
    send_rsp(7, 24, `MHN_RSP_SNP_RESP, `MHN_ST_I);
    expect_fault(`MHN_FC_QUARANTINED, nid(7), 24, "RSP from a quarantined node");
    send_dat(7, 24, `MHN_DAT_SNP_RESP_DATA, `MHN_ST_I_PD, 0, 1, 0);
    expect_fault(`MHN_FC_QUARANTINED, nid(7), 24, "DAT from a quarantined node");
    send_rsp(0, 24, `MHN_RSP_SNP_RESP, `MHN_ST_I);
    expect_done(24, 0, 0, 0, 0, 0, 0, 1, "quarantined owner");
    tick(2);
    check(snps.size() == 0, "no snoop to a quarantined slot");
    er_quarantined = '0;

    // timeout: answer on the last cycle of the wait counts, one cycle later is late
    issue(25, `MHN_SNP_CLEAN_INVALID, 16'h0020, 16'h0020, 0, 0);
    @(posedge clk);
    while (snps.size() == 0) @(posedge clk);
    t0 = snps[0].t;
    snps.delete();
    while (cyc < t0 + ToSnp - 1) tick();
    void'(push_rsp(rsp_flit(nid(5), 25, `MHN_RSP_SNP_RESP, `MHN_ST_I)));
    tick(4);
    check(port_cycle[next_tag-1] == t0 + ToSnp, $sformatf(
          "answer valid at send + %0d", port_cycle[next_tag-1] - t0));
    expect_done(25, 0, 0, 0, 0, 0, 0, 0, "answer in the last cycle of the wait");
    expect_no_fault("answer in the last cycle of the wait");
    issue(26, `MHN_SNP_CLEAN_INVALID, 16'h0030, 16'h0030, 1, 5);
    @(posedge clk);
    while (snps.size() < 2) @(posedge clk);
    t0 = snps[1].t;
    snps.delete();
    send_rsp(4, 26, `MHN_RSP_SNP_RESP, `MHN_ST_I);
    while (cyc < t0 + ToSnp) tick();
    void'(push_rsp(rsp_flit(nid(5), 26, `MHN_RSP_SNP_RESP, `MHN_ST_I)));
    tick(2);
    check(port_cycle[next_tag-1] == t0 + ToSnp + 1, $sformatf(
          "late answer valid at send + %0d", port_cycle[next_tag-1] - t0));
    expect_fault(`MHN_FC_SNP_TIMEOUT, nid(5), ReqTxnBase + 26, "owner timeout", 1, 26);
    check(last_flt[`MHN_FLT_OPCODE] == ReqOp, $sformatf(
          "owner timeout: opcode %0h, spec wants the request opcode %0h",
          last_flt[`MHN_FLT_OPCODE],
          ReqOp
          ));
    expect_done(26, 0, 0, 0, 0, 0, 1, 1, "owner timeout");
    expect_fault(`MHN_FC_QUARANTINED, nid(5), 26, "late answer finds the node quarantined");
    // the slot stays blocked until the error unit shows the quarantine
    issue(27, `MHN_SNP_CLEAN_INVALID, 16'h0020, 16'h0020, 0, 0);
    expect_done(27, 0, 0, 0, 0, 0, 0, 0, "timed-out slot counts as I at once");
    check(snps.size() == 0, "no snoop to a timed-out slot");
    er_quarantined = 32'h0000_0020;
    tick(3);
    er_quarantined = '0;
    tick(2);
    issue(28, `MHN_SNP_CLEAN_INVALID, 16'h0020, 16'h0020, 0, 0);
    expect_snp(5, 28, `MHN_SNP_CLEAN_INVALID, "released slot snooped again");
    send_rsp(5, 28, `MHN_RSP_SNP_RESP, `MHN_ST_I);
    expect_done(28, 0, 0, 0, 0, 0, 0, 0, "released slot");

    // owner sends one beat and stops: timed out, its data not counted
    issue(29, `MHN_SNP_UNIQUE, 16'h0002, 16'h0002, 1, 1);
    drain_snps();
    send_dat(1, 29, `MHN_DAT_SNP_RESP_DATA, `MHN_ST_I_PD, 0, 1, 1);
    tick(20);
    expect_fault(`MHN_FC_SNP_TIMEOUT, nid(1), ReqTxnBase + 29, "half answer timeout", 1, 29);
    expect_done(29, 0, 0, 0, 0, 0, 1, 1, "half answer timeout");
    er_quarantined = 32'h0000_0002;
    tick(3);
    er_quarantined = '0;

    // round robin between two jobs
    issue(30, `MHN_SNP_MAKE_INVALID, 16'h0007, 16'h0007, 0, 0);
    issue(31, `MHN_SNP_MAKE_INVALID, 16'h0007, 16'h0007, 0, 0);
    tick(8);
    check(snps.size() == 6, $sformatf("six snoops, %0d seen", snps.size()));
    // once both jobs have snoops to send, the engine alternates between them
    if (snps.size() == 6) begin
      int left[2] = '{3, 3};
      bit seen31 = 0;
      for (int k = 0; k < 6; k++) begin
        int x = snps[k].f[`MHN_SNP_TXN] - 30;
        if (k > 0 && seen31 && left[0] > 0 && left[1] > 0)
          check(snps[k].f[`MHN_SNP_TXN] != snps[k-1].f[`MHN_SNP_TXN], "round robin");
        if (x == 1) seen31 = 1;
        left[x]--;
      end
    end
    snps.delete();
    for (int s = 0; s < 3; s++) begin
      void'(push_rsp(rsp_flit(nid(s), 30, `MHN_RSP_SNP_RESP, `MHN_ST_I)));
      void'(push_rsp(rsp_flit(nid(s), 31, `MHN_RSP_SNP_RESP, `MHN_ST_I)));
    end
    expect_done(30, 0, 0, 0, 0, 0, 0, 0, "round robin job 30");
    expect_done(31, 0, 0, 0, 0, 0, 0, 0, "round robin job 31");
    expect_no_fault("round robin", 80);

    // ReadOnceMakeInvalid: SnpMakeInvalid to the sharer, SnpUnique to the owner,
    // whose dirty data comes back
    issue(12, `MHN_SNP_MAKE_INVALID, 16'h000A, 16'h000A, 1, 3, 0, 0, 0, 0, '0,
          `MHN_OP_READ_ONCE_MAKE_INV);
    expect_snp(1, 12, `MHN_SNP_MAKE_INVALID, "read once make invalid sharer");
    expect_snp(3, 12, `MHN_SNP_UNIQUE, "read once make invalid owner");
    send_rsp(1, 12, `MHN_RSP_SNP_RESP, `MHN_ST_I);
    send_dat(3, 12, `MHN_DAT_SNP_RESP_DATA, `MHN_ST_I_PD, 0, 1, 1);
    send_dat(3, 12, `MHN_DAT_SNP_RESP_DATA, `MHN_ST_I_PD, 1, 1, 1);
    expect_done(12, 1, 1, 0, 0, 0, 0, 0, "read once make invalid");
    expect_no_fault("directed end", 80);
    check(dones.size() == 0 && snps.size() == 0, "no stray done or snoop");
  endtask

  // Wait for the single snoop of a job and return the cycle it was at the port.
  task automatic snoop_cycle(output int t);
    int n = 0;
    while (snps.size() == 0 && n < 20) begin
      tick();
      n++;
    end
    check(snps.size() == 1, "one snoop for the job");
    t = (snps.size() > 0) ? snps[0].t : cyc;
    snps.delete();
  endtask

  // Queue a snoop data beat valid at the port in cycle port, which the data
  // buffer shows no earlier than cycle show. Beats are queued in port order.
  task automatic dat_at(int show, int port, int slot, int txn, logic [2:0] resp, bit beat,
                        bit take, bit write);
    while (cyc < port) tick();
    void'(push_dat(dat_flit(nid(slot), txn, `MHN_DAT_SNP_RESP_DATA, resp, beat), take, write, port,
                   show));
  endtask

  // Wait until the queued beats are shown; the last one must be shown in cycle show.
  task automatic dat_shown(int show);
    int n = 0;
    while (dat_q.size() > 0 && n < 200) begin
      tick();
      n++;
    end
    tick();
    check(port_cycle[next_tag-1] == show, $sformatf("last beat shown in cycle %0d, wanted %0d",
                                                    port_cycle[next_tag-1], show));
  endtask

  // CONTAINMENT
  task automatic containment();
    int t0;
    int t1;

    // Snoop data is judged by its port cycle. Both beats met the deadline
    // but were shown after it, having waited in the DAT input queue.
    issue(50, `MHN_SNP_UNIQUE, 16'h0004, 16'h0004, 1, 2);
    snoop_cycle(t0);
    dat_at(t0 + ToSnp + 4, t0 + ToSnp - 1, 2, 50, `MHN_ST_I_PD, 0, 1, 1);
    dat_at(t0 + ToSnp + 12, t0 + ToSnp, 2, 50, `MHN_ST_I_PD, 1, 1, 1);
    dat_shown(t0 + ToSnp + 12);
    expect_done(50, 1, 1, 0, 0, 0, 0, 0, "data that met the deadline in the DAT queue");
    expect_no_fault("data that met the deadline in the DAT queue");

    // The second beat reached the port one cycle late: the snoop times out
    // and the beat finds its node quarantined.
    issue(51, `MHN_SNP_UNIQUE, 16'h0004, 16'h0004, 1, 2);
    snoop_cycle(t0);
    dat_at(t0 + ToSnp - 3, t0 + ToSnp - 5, 2, 51, `MHN_ST_I_PD, 0, 1, 1);
    dat_shown(t0 + ToSnp - 3);
    dat_at(t0 + ToSnp + 6, t0 + ToSnp + 1, 2, 51, `MHN_ST_I_PD, 1, 1, 0);
    // the DAT queue holds nothing from before the deadline, so the timeout
    // comes first
    expect_fault(`MHN_FC_SNP_TIMEOUT, nid(2), ReqTxnBase + 51, "beat one cycle late", 1, 51);
    check(last_flt[`MHN_FLT_OPCODE] == ReqOp, "timeout record carries the request opcode");
    expect_fault(`MHN_FC_QUARANTINED, nid(2), 51, "late beat finds its node quarantined");
    expect_done(51, 0, 0, 0, 0, 0, 1, 1, "beat one cycle late");
    expect_no_fault("beat one cycle late");
    er_quarantined = 32'h0000_0004;
    tick(3);
    er_quarantined = '0;
    tick(2);

    // A late answer to a younger snoop waits behind a beat that met the oldest
    // snoop's deadline. It is judged against its own snoop's deadline, so
    // both snoops time out and the late beats find their node quarantined.
    issue(55, `MHN_SNP_UNIQUE, 16'h0004, 16'h0004, 1, 2);
    snoop_cycle(t0);
    issue(56, `MHN_SNP_UNIQUE, 16'h0008, 16'h0008, 1, 3);
    snoop_cycle(t1);
    dat_at(t0 + ToSnp + 10, t0 + ToSnp, 2, 55, `MHN_ST_I_PD, 0, 1, 1);
    dat_at(-1, t1 + ToSnp + 2, 3, 56, `MHN_ST_I_PD, 0, 1, 0);
    dat_at(-1, t1 + ToSnp + 3, 3, 56, `MHN_ST_I_PD, 1, 1, 0);
    expect_fault(`MHN_FC_SNP_TIMEOUT, nid(2), ReqTxnBase + 55, "oldest snoop, one beat in time", 1,
                 55);
    expect_fault(`MHN_FC_SNP_TIMEOUT, nid(3), ReqTxnBase + 56, "younger snoop answered late", 1, 56);
    expect_fault(`MHN_FC_QUARANTINED, nid(3), 56, "late beat 0 of the younger snoop");
    expect_fault(`MHN_FC_QUARANTINED, nid(3), 56, "late beat 1 of the younger snoop");
    expect_done(55, 0, 0, 0, 0, 0, 1, 1, "oldest snoop, one beat in time");
    expect_done(56, 0, 0, 0, 0, 0, 1, 1, "younger snoop answered late");
    expect_no_fault("younger snoop answered late");
    er_quarantined = 32'h0000_000C;
    tick(3);
    er_quarantined = '0;
    tick(2);

    // The same for a late SnpResp: it waits while the oldest snoop is settled
    // and while an expired entry already answered leaves the queue, and
    // then finds its own snoop timed out.
    issue(57, `MHN_SNP_UNIQUE, 16'h0004, 16'h0004, 1, 2);
    snoop_cycle(t0);
    issue(58, `MHN_SNP_UNIQUE, 16'h0020, 16'h0020, 0, 0);
    snoop_cycle(t1);
    issue(59, `MHN_SNP_UNIQUE, 16'h0040, 16'h0040, 0, 0);
    snoop_cycle(t1);
    send_rsp(5, 58, `MHN_RSP_SNP_RESP, `MHN_ST_I);
    expect_done(58, 0, 0, 0, 0, 0, 0, 0, "sharer answered in time");
    dat_at(t0 + ToSnp + 14, t0 + ToSnp, 2, 57, `MHN_ST_I_PD, 0, 1, 1);
    while (cyc < t1 + ToSnp + 2) tick();
    void'(push_rsp(rsp_flit(nid(6), 59, `MHN_RSP_SNP_RESP, `MHN_ST_I)));
    check(t1 + ToSnp + 2 < t0 + ToSnp + 14, "late SnpResp arrives while the oldest snoop waits");
    expect_fault(`MHN_FC_SNP_TIMEOUT, nid(2), ReqTxnBase + 57, "oldest snoop, one beat in time", 1,
                 57);
    expect_fault(`MHN_FC_SNP_TIMEOUT, nid(6), ReqTxnBase + 59, "SnpResp one snoop behind, late", 1,
                 59);
    expect_fault(`MHN_FC_QUARANTINED, nid(6), 59, "late SnpResp finds its node quarantined");
    expect_done(57, 0, 0, 0, 0, 0, 1, 1, "oldest snoop, one beat in time");
    expect_done(59, 0, 0, 0, 0, 0, 1, 0, "SnpResp one snoop behind, late");
    expect_no_fault("SnpResp one snoop behind, late");
    er_quarantined = 32'h0000_0044;
    tick(3);
    er_quarantined = '0;
    tick(2);

    // No beat at all: the timeout carries the request's opcode and the
    // requester's TxnID.
    issue(52, `MHN_SNP_CLEAN_INVALID, 16'h0008, 16'h0008, 0, 0, 0, 0, 0, 0, '0,
          `MHN_OP_READ_UNIQUE);
    snoop_cycle(t0);
    tick(ToSnp - 20);
    expect_fault(`MHN_FC_SNP_TIMEOUT, nid(3), ReqTxnBase + 52, "silent target", 1, 52);
    check(last_flt[`MHN_FLT_OPCODE] == `MHN_OP_READ_UNIQUE, $sformatf(
          "silent target: opcode %0h, spec wants ReadUnique", last_flt[`MHN_FLT_OPCODE]));
    check(flts.size() == 0, "one timeout record");
    expect_done(52, 0, 0, 0, 0, 0, 1, 0, "silent target");
    er_quarantined = 32'h0000_0008;
    tick(3);
    er_quarantined = '0;
    tick(2);

    // A forwarding snoop stays open when its target is quarantined after it
    // was sent, and its answer still counts.
    issue(53, `MHN_SNP_SHARED_FWD, 16'h0010, 16'h0010, 1, 4, 1);
    snoop_cycle(t0);
    er_quarantined = 32'h0000_0010;
    tick(6);
    check(dones.size() == 0, "forwarding snoop open while its target is quarantined");
    send_rsp(4, 53, `MHN_RSP_SNP_RESP_FWDED, `MHN_ST_SC, `MHN_ST_SC);
    expect_done(53, 0, 0, 1, `MHN_ST_SC, 0, 0, 0, "forwarded answer from a quarantined owner");
    expect_no_fault("forwarded answer from a quarantined owner");
    // a second answer from the quarantined node is dropped as QUARANTINED
    send_rsp(4, 53, `MHN_RSP_SNP_RESP_FWDED, `MHN_ST_SC, `MHN_ST_SC);
    expect_fault(`MHN_FC_QUARANTINED, nid(4), 53, "second answer of a quarantined owner");
    // other snoops to the node end at once
    issue(54, `MHN_SNP_SHARED, 16'h0010, 16'h0010, 1, 4);
    expect_done(54, 0, 0, 0, 0, 0, 0, 1, "plain snoop to a quarantined owner");
    check(snps.size() == 0, "no snoop to a quarantined node");
    er_quarantined = '0;
    tick(2);

    // the same snoop, quarantined mid-wait and then silent, times out
    issue(55, `MHN_SNP_UNIQUE_FWD, 16'h0010, 16'h0010, 1, 4, 1);
    snoop_cycle(t0);
    er_quarantined = 32'h0000_0010;
    tick(ToSnp - 20);
    check(dones.size() == 0, "silent forwarding snoop open while its target is quarantined");
    fwd_expiry_cycles.delete();
    fwd_expiry_trks.delete();
    expect_fault(`MHN_FC_SNP_TIMEOUT, nid(4), ReqTxnBase + 55, "forwarding snoop timeout", 1, 55);
    expect_done(55, 0, 0, 0, 0, 0, 1, 1, "forwarding snoop timeout");
    // the tracker sees the expiry in the cycle after it, and the job waits a
    // cycle more for the tracker's own hold
    check(fwd_expiry_cycles.size() == 1 && fwd_expiry_trks[0] == 55,
          "one forwarding expiry shown for the timed-out job");
    if (fwd_expiry_cycles.size() == 1)
      check(last_done.t >= fwd_expiry_cycles[0] + 2, $sformatf(
            "forwarding timeout completes after the expiry's hold: expiry shown %0d, done %0d",
            fwd_expiry_cycles[0], last_done.t));
    // its late answer is then dropped
    send_rsp(4, 55, `MHN_RSP_SNP_RESP_FWDED, `MHN_ST_I, `MHN_ST_UC);
    expect_fault(`MHN_FC_QUARANTINED, nid(4), 55, "answer after the forwarding timeout");
    expect_no_fault("forwarding snoop timeout");
    er_quarantined = '0;
    tick(4);

    // The tracker's completion hold keeps an answered job from completing.
    fwd_expiry_cycles.delete();
    issue(56, `MHN_SNP_SHARED_FWD, 16'h0010, 16'h0010, 1, 4, 1);
    snoop_cycle(t0);
    trk_done_hold[56] = 1'b1;
    send_rsp(4, 56, `MHN_RSP_SNP_RESP, `MHN_ST_I);
    tick(6);
    check(dones.size() == 0, "held job does not complete");
    @(negedge clk);
    trk_done_hold[56] = 1'b0;
    expect_done(56, 0, 0, 0, 0, 0, 0, 0, "job completes once its hold drops");
    expect_no_fault("completion hold");
    check(fwd_expiry_cycles.size() == 0, "no forwarding expiry for an answered snoop");

    // A target quarantined in the cycle its snoop would be picked gets no
    // snoop, and the other target still gets its own.
    issue(60, `MHN_SNP_SHARED, 16'h0006, 16'h0006, 0, 0);
    er_quarantined = 32'h0000_0002;
    expect_snp(2, 60, `MHN_SNP_SHARED, "target beside one quarantined at its pick");
    tick(4);
    check(snps.size() == 0, "no snoop to a target quarantined at its pick");
    send_rsp(2, 60, `MHN_RSP_SNP_RESP, `MHN_ST_I);
    expect_done(60, 0, 0, 0, 0, 0, 0, 0, "target quarantined at its pick");
    expect_no_fault("target quarantined at its pick");
    er_quarantined = '0;
    tick(2);
  endtask

  // WAIT ENDS THAT MEET AN ANSWER
  // A quarantine ends every wait on its node at once, and an answer taken in
  // the same cycle must not also count. Each case places the quarantine at,
  // or one cycle after, the cycle the answer is shown, and expects exactly
  // one outcome: taken (no record and no OWNER_LOST) or refused
  // (QUARANTINED, and OWNER_LOST for the owner).

  // Queue a beat of any snoop data opcode, as dat_at does.
  task automatic dat_op_at(int show, int port, int slot, int txn, logic [3:0] op,
                           logic [2:0] resp, bit beat, bit take, bit write, logic [2:0] fs = 0);
    while (cyc < port) tick();
    void'(push_dat(dat_flit(nid(slot), txn, op, resp, beat, fs), take, write, port, show));
  endtask

  // Quarantine a slot from cycle at on, set before that cycle's clock edge.
  task automatic quarantine_from(int slot, int at);
    check(cyc < at, $sformatf("quarantine of slot %0d placed in the past", slot));
    do @(negedge clk); while (cyc < at);
    er_quarantined[slot] = 1'b1;
  endtask

  // Pulse QUAR_STATUS so that the engine's pending timeouts of a slot end.
  task automatic release_slots(logic [31:0] slots);
    er_quarantined = er_quarantined | slots;
    tick(3);
    er_quarantined = '0;
    tick(2);
  endtask

  // The done of one tracker index, in whatever order the dones come.
  task automatic expect_done_of(int trk, bit data, bit dirty, bit fwded, logic [2:0] fs, bit pull,
                                bit to, bit lost, string msg);
    int n = 0;
    int at = -1;
    while (at < 0 && n < 60) begin
      foreach (dones[k]) if (at < 0 && dones[k].trk == trk) at = k;
      if (at < 0) begin
        tick();
        n++;
      end
    end
    if (at > 0) begin
      done_t d = dones[at];
      dones.delete(at);
      dones.push_front(d);
    end
    expect_done(trk, data, dirty, fwded, fs, pull, to, lost, msg, 1);
  endtask

  // Owner's two data beats, quarantine from cycle t0 + quar_at.
  task automatic owner_data_case(int trk, int slot, int quar_at, bit first_taken,
                                 bit second_taken, string msg);
    int t0;
    issue(trk, `MHN_SNP_UNIQUE, 16'h0001 << slot, 16'h0001 << slot, 1, slot);
    snoop_cycle(t0);
    void'(push_dat(dat_flit(nid(slot), trk, `MHN_DAT_SNP_RESP_DATA, `MHN_ST_I_PD, 0), 1,
                   first_taken, t0 + 3, t0 + 5));
    void'(push_dat(dat_flit(nid(slot), trk, `MHN_DAT_SNP_RESP_DATA, `MHN_ST_I_PD, 1), 1,
                   first_taken && second_taken, t0 + 7, t0 + 9));
    quarantine_from(slot, t0 + quar_at);
    dat_shown(t0 + 9);
    if (first_taken && second_taken) begin
      expect_done(trk, 1, 1, 0, 0, 0, 0, 0, msg);
    end else begin
      if (!first_taken) expect_fault(`MHN_FC_QUARANTINED, nid(slot), trk, {msg, ", first beat"});
      expect_fault(`MHN_FC_QUARANTINED, nid(slot), trk, {msg, ", second beat"});
      expect_done(trk, 0, 0, 0, 0, 0, 0, 1, msg);
    end
    expect_no_fault(msg);
    check(dones.size() == 0, {msg, ": one done"});
    er_quarantined = '0;
    tick(2);
  endtask

  // Owner's SnpResp I, shown in the cycle after its port cycle, with the
  // quarantine from that many cycles after the port cycle.
  task automatic owner_rsp_case(int trk, int slot, int quar_after, bit taken, string msg);
    int tag;
    int port;
    issue(trk, `MHN_SNP_CLEAN_INVALID, 16'h0001 << slot, 16'h0001 << slot, 1, slot);
    drain_snps();
    tick();
    tag = push_rsp(rsp_flit(nid(slot), trk, `MHN_RSP_SNP_RESP, `MHN_ST_I));
    @(negedge clk);
    port = cyc;
    quarantine_from(slot, port + quar_after);
    tick(2);
    check(port_cycle[tag] == port, $sformatf("%s: SnpResp at the port in cycle %0d, wanted %0d",
                                             msg, port_cycle[tag], port));
    if (taken) begin
      expect_done(trk, 0, 0, 0, 0, 0, 0, 0, msg);
    end else begin
      expect_fault(`MHN_FC_QUARANTINED, nid(slot), trk, msg);
      expect_done(trk, 0, 0, 0, 0, 0, 0, 1, msg);
    end
    expect_no_fault(msg);
    check(dones.size() == 0, {msg, ": one done"});
    er_quarantined = '0;
    tick(2);
  endtask

  task automatic wait_overlap();
    int t0;
    int t1;
    int checks_before = pass_n + fail_n;
    int fails_before = fail_n;

    // A quarantine from the fault count, against the owner's data beats.
    // Shown in the first quarantined cycle, the second beat is refused.
    owner_data_case(70, 2, 9, 1, 0, "second beat shown in the quarantine's first cycle");
    owner_data_case(71, 2, 10, 1, 1, "quarantine in the cycle after the second beat");
    // the first beat was taken, the second is refused: the answer is not in
    owner_data_case(72, 2, 6, 1, 0, "quarantine between the two beats");
    owner_data_case(73, 2, 5, 0, 0, "first beat shown in the quarantine's first cycle");

    // The same for the owner's SnpResp, shown one cycle after its port cycle.
    owner_rsp_case(74, 8, 1, 0, "SnpResp shown in the quarantine's first cycle");
    owner_rsp_case(75, 8, 2, 1, "quarantine in the cycle after the SnpResp");

    // A forwarding snoop already sent stays open, so its answer still counts
    // when its target is quarantined in the cycle the last beat is shown.
    issue(76, `MHN_SNP_SHARED_FWD, 16'h0200, 16'h0200, 1, 9, 1);
    snoop_cycle(t0);
    dat_op_at(t0 + 5, t0 + 3, 9, 76, `MHN_DAT_SNP_RESP_DATA_FWDED, `MHN_ST_SC_PD, 0, 1, 1,
              `MHN_ST_SC);
    dat_op_at(t0 + 9, t0 + 7, 9, 76, `MHN_DAT_SNP_RESP_DATA_FWDED, `MHN_ST_SC_PD, 1, 1, 1,
              `MHN_ST_SC);
    quarantine_from(9, t0 + 9);
    dat_shown(t0 + 9);
    expect_done(76, 1, 1, 1, `MHN_ST_SC, 0, 0, 0, "forwarded data, quarantine at the last beat");
    expect_no_fault("forwarded data, quarantine at the last beat");
    er_quarantined = '0;
    tick(2);

    // Another job's snoop timeout quarantines the owner. Its last beat at
    // the port by that snoop's deadline is taken before the expiry, and
    // one cycle later it is refused and the owner's data is lost.
    issue(77, `MHN_SNP_CLEAN_INVALID, 16'h0040, 16'h0040, 0, 0);
    snoop_cycle(t0);
    issue(78, `MHN_SNP_UNIQUE, 16'h0040, 16'h0040, 1, 6);
    snoop_cycle(t1);
    dat_at(-1, t0 + ToSnp - 4, 6, 78, `MHN_ST_I_PD, 0, 1, 1);
    dat_at(-1, t0 + ToSnp, 6, 78, `MHN_ST_I_PD, 1, 1, 1);
    expect_fault(`MHN_FC_SNP_TIMEOUT, nid(6), ReqTxnBase + 77, "silent job beside the owner's data",
                 1, 77);
    expect_done_of(78, 1, 1, 0, 0, 0, 0, 0, "last beat by the other snoop's deadline");
    expect_done_of(77, 0, 0, 0, 0, 0, 1, 0, "silent job beside the owner's data");
    expect_no_fault("last beat by the other snoop's deadline");
    release_slots(32'h0000_0040);

    issue(79, `MHN_SNP_CLEAN_INVALID, 16'h0040, 16'h0040, 0, 0);
    snoop_cycle(t0);
    issue(80, `MHN_SNP_UNIQUE, 16'h0040, 16'h0040, 1, 6);
    snoop_cycle(t1);
    dat_at(-1, t0 + ToSnp - 4, 6, 80, `MHN_ST_I_PD, 0, 1, 1);
    dat_at(-1, t0 + ToSnp + 1, 6, 80, `MHN_ST_I_PD, 1, 1, 0);
    expect_fault(`MHN_FC_SNP_TIMEOUT, nid(6), ReqTxnBase + 79, "silent job, owner's last beat late",
                 1, 79);
    expect_fault(`MHN_FC_QUARANTINED, nid(6), 80, "last beat in the other snoop's expiry cycle");
    expect_done_of(80, 0, 0, 0, 0, 0, 0, 1, "last beat in the other snoop's expiry cycle");
    expect_done_of(79, 0, 0, 0, 0, 0, 1, 0, "silent job, owner's last beat late");
    expect_no_fault("last beat in the other snoop's expiry cycle");
    release_slots(32'h0000_0040);

    // The same for the owner's SnpResp.
    issue(81, `MHN_SNP_CLEAN_INVALID, 16'h0080, 16'h0080, 0, 0);
    snoop_cycle(t0);
    issue(82, `MHN_SNP_CLEAN_INVALID, 16'h0080, 16'h0080, 1, 7);
    snoop_cycle(t1);
    while (cyc < t0 + ToSnp - 1) tick();
    void'(push_rsp(rsp_flit(nid(7), 82, `MHN_RSP_SNP_RESP, `MHN_ST_I)));
    tick(2);
    check(port_cycle[next_tag-1] == t0 + ToSnp, $sformatf(
          "owner SnpResp at the other snoop's send + %0d", port_cycle[next_tag-1] - t0));
    expect_fault(`MHN_FC_SNP_TIMEOUT, nid(7), ReqTxnBase + 81, "silent job beside the owner's SnpResp",
                 1, 81);
    expect_done_of(82, 0, 0, 0, 0, 0, 0, 0, "SnpResp by the other snoop's deadline");
    expect_done_of(81, 0, 0, 0, 0, 0, 1, 0, "silent job beside the owner's SnpResp");
    expect_no_fault("SnpResp by the other snoop's deadline");
    release_slots(32'h0000_0080);

    issue(83, `MHN_SNP_CLEAN_INVALID, 16'h0080, 16'h0080, 0, 0);
    snoop_cycle(t0);
    issue(84, `MHN_SNP_CLEAN_INVALID, 16'h0080, 16'h0080, 1, 7);
    snoop_cycle(t1);
    while (cyc < t0 + ToSnp) tick();
    void'(push_rsp(rsp_flit(nid(7), 84, `MHN_RSP_SNP_RESP, `MHN_ST_I)));
    tick(2);
    check(port_cycle[next_tag-1] == t0 + ToSnp + 1, $sformatf(
          "late owner SnpResp at the other snoop's send + %0d", port_cycle[next_tag-1] - t0));
    expect_fault(`MHN_FC_SNP_TIMEOUT, nid(7), ReqTxnBase + 83, "silent job, owner's SnpResp late", 1,
                 83);
    expect_fault(`MHN_FC_QUARANTINED, nid(7), 84, "SnpResp in the other snoop's expiry cycle");
    expect_done_of(84, 0, 0, 0, 0, 0, 0, 1, "SnpResp in the other snoop's expiry cycle");
    expect_done_of(83, 0, 0, 0, 0, 0, 1, 0, "silent job, owner's SnpResp late");
    expect_no_fault("SnpResp in the other snoop's expiry cycle");
    release_slots(32'h0000_0080);

    // A forwarding snoop sent before another job's timeout quarantined its
    // target stays open, and its answer after that expiry still counts.
    issue(85, `MHN_SNP_CLEAN_INVALID, 16'h0400, 16'h0400, 0, 0);
    snoop_cycle(t0);
    issue(86, `MHN_SNP_UNIQUE_FWD, 16'h0400, 16'h0400, 1, 10, 1);
    snoop_cycle(t1);
    while (cyc < t0 + ToSnp) tick();
    void'(push_rsp(rsp_flit(nid(10), 86, `MHN_RSP_SNP_RESP_FWDED, `MHN_ST_I, `MHN_ST_UC)));
    tick(2);
    check(port_cycle[next_tag-1] == t0 + ToSnp + 1, $sformatf(
          "forwarded answer at the other snoop's send + %0d", port_cycle[next_tag-1] - t0));
    expect_fault(`MHN_FC_SNP_TIMEOUT, nid(10), ReqTxnBase + 85, "silent job beside a forward", 1,
                 85);
    expect_done_of(86, 0, 0, 1, `MHN_ST_UC, 0, 0, 0, "forwarded answer after the other expiry");
    expect_done_of(85, 0, 0, 0, 0, 0, 1, 0, "silent job beside a forward");
    expect_no_fault("forwarded answer after the other expiry");
    release_slots(32'h0000_0400);
    $display("wait overlap: %0d checks, %0d failed", pass_n + fail_n - checks_before,
             fail_n - fails_before);
  endtask

  // FAULT LATENCY
  // RSP faults every cycle the credits allow, unknown-source snoop data every
  // second cycle and snoop timeouts together. Every flit gets exactly one
  // record, within SeFaultBudget cycles of its port cycle.
  task automatic fault_latency();
    int tags[int];
    int worst = 0;
    int seen = 0;
    int want = 0;
    int tmo = 0;
    flts.delete();
    for (int j = 0; j < 6; j++) issue(40 + j, `MHN_SNP_MAKE_INVALID, 16'h0100 << j, 16'h0000, 0, 0);
    tick(ToSnp - 20);
    snps.delete();
    for (int i = 0; i < 240; i++) begin
      int tg;
      if (rsp_q.size() < 2) begin
        tg = push_rsp(rsp_flit(nid(2), 'h800 + i, `MHN_RSP_SNP_RESP, `MHN_ST_I));
        tags[tg] = 'h800 + i;
        want++;
      end
      if (i % 2 == 0) begin
        tg = push_dat(dat_flit(UnknownNid, 'h800 + i, `MHN_DAT_SNP_RESP_DATA, `MHN_ST_I, 0), 1, 0);
        tags[tg] = 'h800 + i;
        want++;
      end
      tick();
    end
    while (rsp_q.size() > 0 || dat_q.size() > 0) tick();
    tick(80);
    foreach (flts[i]) begin
      int cls = flts[i].f[`MHN_FLT_CLASS];
      if (cls == `MHN_FC_SNP_TIMEOUT) begin
        tmo++;
        continue;
      end
      // find the flit by TxnID and class
      begin
        int found = -1;
        foreach (tags[t]) begin
          if (found < 0 && tags[t] == flts[i].f[`MHN_FLT_TXN] &&
              ((cls == `MHN_FC_UNEXP_RSP && flts[i].f[`MHN_FLT_NID] == nid(
                  2
              )) || (cls == `MHN_FC_UNKNOWN_SRC && flts[i].f[`MHN_FLT_NID] == UnknownNid)))
            found = t;
        end
        check(
            found >= 0, $sformatf(
            "latency run: record class %0d TxnID %0h matches no flit", cls, flts[i].f[`MHN_FLT_TXN]
            ));
        if (found >= 0) begin
          int lat = flts[i].t - port_cycle[found];
          if (lat > worst) worst = lat;
          tags.delete(found);
          seen++;
        end
      end
    end
    check(seen == want, $sformatf("latency run: %0d of %0d flits logged", seen, want));
    check(tmo == 6, $sformatf("latency run: %0d of 6 timeouts logged", tmo));
    check(worst <= SeFaultBudget, $sformatf("latency run: worst port-to-record latency %0d", worst
          ));
    $display("fault latency: %0d records, worst %0d cycles from the port", seen, worst);
    flts.delete();
    while (dones.size() < 6) tick();
    dones.delete();
    er_quarantined = 32'h0000_3f00;
    tick(3);
    er_quarantined = '0;
  endtask

  // RANDOM RUN
  // The testbench keeps its own model of each job: the answer it makes each
  // target send, and from the spec the outcome and fault records that follow.
  typedef struct {
    int kind;
    logic [2:0] resp;
    logic [2:0] fs;
  } ans_t;

  class job_c;
    int trk;
    int gen;
    logic [4:0] op;
    logic [15:0] targets;
    logic [15:0] pres;
    bit ov;
    int own;
    bit fwd;
    bit dndp;
    int issued;
    int last_send;
    int pending_at_issue;
    logic [15:0] sent;
    bit data, dirty, fwded, pull, lost;
    logic [2:0] fs;
    bit maybe_lost;  // silent owner
    string log;
  endclass

  job_c jobs[int];  // by tracker index
  int timeouts_of[int];  // timeout records per tracker index since its job was issued
  bit silent_quar = 0;
  int silent_quar_at = 0;
  int recent_done[int];  // tracker index -> cycle its job ended
  int gen = 0;
  int jobs_done = 0;
  int class_seen[int];
  int done_with[string];

  typedef struct {
    int cls;
    int nid;
    int txn;
    int t;
  } exp_flt_t;
  exp_flt_t exp_flts[$];
  int exp_flt_tag[$];

  typedef struct {
    int due;
    bit is_dat;
    logic [`MHN_RSP_W-1:0] r;
    dat_item_t d;
    int cls;  // expected fault class, 0 for none
    int fnid;
    int ftxn;
  } ev_t;
  ev_t evs[$];

  function automatic bit is_fwd_op(logic [4:0] op);
    case (op)
      `MHN_SNP_SHARED_FWD, `MHN_SNP_CLEAN_FWD, `MHN_SNP_ONCE_FWD, `MHN_SNP_NOT_SHARED_DIRTY_FWD,
      `MHN_SNP_PREFER_UNIQUE_FWD, `MHN_SNP_UNIQUE_FWD:
      return 1;
      default: return 0;
    endcase
  endfunction

  function automatic bit is_stash_op(logic [4:0] op);
    case (op)
      `MHN_SNP_STASH_SHARED, `MHN_SNP_STASH_UNIQUE, `MHN_SNP_UNIQUE_STASH,
      `MHN_SNP_MAKE_INVALID_STASH:
      return 1;
      default: return 0;
    endcase
  endfunction

  // Every snoop opcode a job can carry
  function automatic logic [4:0] snoop_op(int k);
    case (k)
      0: return `MHN_SNP_SHARED;
      1: return `MHN_SNP_CLEAN;
      2: return `MHN_SNP_ONCE;
      3: return `MHN_SNP_NOT_SHARED_DIRTY;
      4: return `MHN_SNP_UNIQUE;
      5: return `MHN_SNP_CLEAN_SHARED;
      6: return `MHN_SNP_CLEAN_INVALID;
      7: return `MHN_SNP_MAKE_INVALID;
      8: return `MHN_SNP_PREFER_UNIQUE;
      9: return `MHN_SNP_SHARED_FWD;
      10: return `MHN_SNP_CLEAN_FWD;
      11: return `MHN_SNP_ONCE_FWD;
      12: return `MHN_SNP_NOT_SHARED_DIRTY_FWD;
      13: return `MHN_SNP_PREFER_UNIQUE_FWD;
      14: return `MHN_SNP_UNIQUE_FWD;
      15: return `MHN_SNP_STASH_SHARED;
      16: return `MHN_SNP_STASH_UNIQUE;
      17: return `MHN_SNP_UNIQUE_STASH;
      default: return `MHN_SNP_MAKE_INVALID_STASH;
    endcase
  endfunction

  // Owner answer sets, from the answer table of the spec.
  function automatic ans_t mk(int kind, logic [2:0] resp, logic [2:0] fs = 0);
    ans_t a;
    a.kind = kind;
    a.resp = resp;
    a.fs   = fs;
    return a;
  endfunction

  function automatic void owner_set(logic [4:0] op, ref ans_t set[$]);
    logic [2:0] i = `MHN_ST_I, sc = `MHN_ST_SC, uc = `MHN_ST_UC, sd = `MHN_ST_SD;
    logic [2:0] ipd = `MHN_ST_I_PD, scpd = `MHN_ST_SC_PD, ucpd = `MHN_ST_UC_PD;
    set.delete();
    case (op)
      `MHN_SNP_ONCE, `MHN_SNP_ONCE_FWD: begin
        set.push_back(mk(KResp, i));
        set.push_back(mk(KResp, sc));
        set.push_back(mk(KResp, uc));
        set.push_back(mk(KData, i));
        set.push_back(mk(KData, sc));
        set.push_back(mk(KData, uc));
        set.push_back(mk(KData, sd));
        set.push_back(mk(KData, ipd));
        set.push_back(mk(KData, scpd));
        set.push_back(mk(KPtl, ipd));
        if (op == `MHN_SNP_ONCE_FWD) begin
          set.push_back(mk(KFwded, i, i));
          set.push_back(mk(KFwded, sc, i));
          set.push_back(mk(KFwded, uc, i));
          set.push_back(mk(KFwded, sd, i));
          set.push_back(mk(KDataFwded, ipd, i));
          set.push_back(mk(KDataFwded, scpd, i));
        end
      end
      `MHN_SNP_CLEAN, `MHN_SNP_SHARED, `MHN_SNP_NOT_SHARED_DIRTY, `MHN_SNP_CLEAN_FWD,
      `MHN_SNP_SHARED_FWD, `MHN_SNP_NOT_SHARED_DIRTY_FWD: begin
        set.push_back(mk(KResp, i));
        set.push_back(mk(KResp, sc));
        set.push_back(mk(KData, i));
        set.push_back(mk(KData, sc));
        set.push_back(mk(KData, sd));
        set.push_back(mk(KData, ipd));
        set.push_back(mk(KData, scpd));
        set.push_back(mk(KPtl, ipd));
        if (is_fwd_op(op)) begin
          set.push_back(mk(KFwded, i, sc));
          set.push_back(mk(KFwded, sc, sc));
          set.push_back(mk(KFwded, sd, sc));
          set.push_back(mk(KDataFwded, ipd, sc));
          set.push_back(mk(KDataFwded, scpd, sc));
        end
      end
      `MHN_SNP_UNIQUE, `MHN_SNP_PREFER_UNIQUE, `MHN_SNP_CLEAN_INVALID, `MHN_SNP_UNIQUE_FWD,
      `MHN_SNP_PREFER_UNIQUE_FWD: begin
        set.push_back(mk(KResp, i));
        set.push_back(mk(KData, i));
        set.push_back(mk(KData, ipd));
        set.push_back(mk(KPtl, ipd));
        if (is_fwd_op(op)) begin
          set.push_back(mk(KFwded, i, uc));
          set.push_back(mk(KFwded, i, ucpd));
        end
      end
      `MHN_SNP_CLEAN_SHARED: begin
        set.push_back(mk(KResp, i));
        set.push_back(mk(KResp, sc));
        set.push_back(mk(KResp, uc));
        set.push_back(mk(KData, i));
        set.push_back(mk(KData, sc));
        set.push_back(mk(KData, uc));
        set.push_back(mk(KData, ipd));
        set.push_back(mk(KData, scpd));
        set.push_back(mk(KData, ucpd));
        set.push_back(mk(KPtl, ipd));
      end
      default: set.push_back(mk(KResp, i));
    endcase
  endfunction

  function automatic bit in_set(ans_t a, ans_t set[$]);
    foreach (set[k]) if (set[k] == a) return 1;
    return 0;
  endfunction

  function automatic ans_t random_answer();
    ans_t a;
    a.kind = $urandom_range(0, 4);
    a.resp = $urandom_range(0, 7);
    a.fs   = (a.kind == KFwded || a.kind == KDataFwded) ? $urandom_range(0, 7) : 0;
    return a;
  endfunction

  function automatic logic [3:0] dat_op(int kind);
    return (kind == KPtl) ? `MHN_DAT_SNP_RESP_DATA_PTL :
        (kind == KDataFwded) ? `MHN_DAT_SNP_RESP_DATA_FWDED : `MHN_DAT_SNP_RESP_DATA;
  endfunction

  function automatic void expect_flt(int cls, int fnid, int txn);
    exp_flts.push_back('{cls, fnid, txn, cyc});
  endfunction

  // Plan the answer of one target to a snoop seen at the port in cycle t.
  function automatic void plan_answer(job_c j, int slot, int t);
    ans_t set[$];
    ans_t a;
    bit ok;
    bit owner = j.ov && j.own == slot;
    bit pull = 0;
    int due = t + $urandom_range(2, ToSnp / 2);
    int txn = j.trk;
    int r = $urandom_range(0, 99);
    if (slot == SilentSlot) return;
    if (is_stash_op(j.op)) begin
      a = mk(KResp, `MHN_ST_I);
      pull = $urandom_range(0, 1);
      if (r < 10) a.resp = `MHN_ST_SC;
    end else if (owner) begin
      owner_set(j.op, set);
      a = set[$urandom_range(0, set.size()-1)];
      if (r < 10) a = random_answer();
    end else begin
      a = mk(KResp,
             (j.op == `MHN_SNP_CLEAN_SHARED && j.pres[slot] && r < 50) ? `MHN_ST_SC : `MHN_ST_I);
      if (r >= 90) a = random_answer();
      if (r < 5) pull = 1;
    end
    if (owner) owner_set(j.op, set);
    else begin
      set.delete();
      set.push_back(mk(KResp, `MHN_ST_I));
      if (!is_stash_op(j.op) && j.op == `MHN_SNP_CLEAN_SHARED && j.pres[slot])
        set.push_back(mk(KResp, `MHN_ST_SC));
    end
    ok = in_set(a, set);
    if (a.kind != KResp) pull = 0;
    j.log = {
      j.log,
      $sformatf(
          " [slot %0d owner %0b kind %0d resp %0d fs %0d pull %0b ok %0b]",
          slot,
          owner,
          a.kind,
          a.resp,
          a.fs,
          pull,
          ok
      )
    };

    // outcome and records, from the answer rules
    if (!ok) begin
      expect_flt(`MHN_FC_DIRTY_CLAIM, nid(slot), txn);
      if (owner) j.lost = 1;
      if (pull && (!is_stash_op(j.op) || j.dndp)) expect_flt(`MHN_FC_BAD_DATAPULL, nid(slot), txn);
    end else if (pull && (!is_stash_op(j.op) || j.dndp)) begin
      expect_flt(`MHN_FC_BAD_DATAPULL, nid(slot), txn);
    end else if (pull) begin
      j.pull = 1;
    end
    if (a.kind == KResp || a.kind == KFwded) begin
      ev_t e;
      e.due = due;
      e.is_dat = 0;
      e.r = rsp_flit(
          nid(
              slot
          ),
          txn,
          (a.kind == KFwded) ? `MHN_RSP_SNP_RESP_FWDED : `MHN_RSP_SNP_RESP,
          a.resp,
          (a.kind == KFwded) ? a.fs : {2'b00, pull}
      );
      evs.push_back(e);
      if (ok && a.kind == KFwded) begin
        j.fwded = 1;
        j.fs    = a.fs;
      end
    end else begin
      bit   b0 = $urandom_range(0, 1);
      bit   bad2 = ok && ($urandom_range(0, 99) < 15);
      ev_t  e;
      ans_t a2 = a;
      bit   b1 = !b0;
      if (bad2) begin
        case ($urandom_range(
            0, 2
        ))
          0: a2.resp = a.resp ^ 3'b001;
          1: a2.kind = (a.kind == KPtl) ? KData : KPtl;
          default: b1 = b0;
        endcase
        if (a2.kind == KDataFwded) a2.kind = KData;
      end
      e.due = due;
      e.is_dat = 1;
      e.d = '{dat_flit(nid(slot), txn, dat_op(a.kind), a.resp, b0, a.fs), 1, ok, 0, -1, -1};
      evs.push_back(e);
      e.due = due + $urandom_range(0, 5);
      e.d   = '{dat_flit(nid(slot), txn, dat_op(a2.kind), a2.resp, b1, a2.fs), 1, ok && !bad2, 0, -1, -1};
      evs.push_back(e);
      if (bad2) begin
        expect_flt(`MHN_FC_DIRTY_CLAIM, nid(slot), txn);
        j.lost = 1;
      end else if (ok) begin
        j.data  = (a.kind != KPtl);
        j.dirty = a.resp[2];
        if (a.kind == KDataFwded) begin
          j.fwded = 1;
          j.fs    = a.fs;
        end
      end
    end
  endfunction

  // Stray traffic whose record class does not depend on timing.
  function automatic void plan_stray(int t);
    ev_t e;
    int  r = $urandom_range(0, 5);
    int  txn = 'h80 | $urandom_range(0, 'hf7f);
    e.due = t + 1;
    e.is_dat = 0;
    case (r)
      0: begin
        e.r = rsp_flit(nid($urandom_range(0, 14)), txn, `MHN_RSP_SNP_RESP, `MHN_ST_I);
        expect_flt(`MHN_FC_UNEXP_RSP, e.r[`MHN_RSP_SRC], txn);
      end
      1: begin
        e.r = rsp_flit(nid($urandom_range(0, 14)), txn, `MHN_RSP_SNP_RESP, `MHN_ST_I, 3'b001);
        expect_flt(`MHN_FC_BAD_DATAPULL, e.r[`MHN_RSP_SRC], txn);
      end
      2: begin
        e.r = rsp_flit(UnknownNid, txn, `MHN_RSP_SNP_RESP_FWDED, `MHN_ST_I);
        expect_flt(`MHN_FC_UNKNOWN_SRC, UnknownNid, txn);
      end
      3: begin
        e.r = rsp_flit(nid($urandom_range(16, 30)), txn & 'h7f, `MHN_RSP_SNP_RESP, `MHN_ST_I);
        expect_flt(`MHN_FC_UNEXP_RSP, e.r[`MHN_RSP_SRC], txn & 'h7f);
      end
      4: begin
        e.is_dat = 1;
        e.d = '{dat_flit(UnknownNid, txn, `MHN_DAT_SNP_RESP_DATA, `MHN_ST_I_PD, 0), 1, 0, 0, -1, -1};
        expect_flt(`MHN_FC_UNKNOWN_SRC, UnknownNid, txn);
      end
      default: begin
        e.is_dat = 1;
        e.d = '{
            dat_flit(nid($urandom_range(0, 14)), txn, `MHN_DAT_SNP_RESP_DATA, `MHN_ST_I_PD, 1),
            0,
            0,
            0,
            -1,
            -1
        };
      end
    endcase
    evs.push_back(e);
  endfunction

  function automatic int unsent_total();
    int n = 0;
    foreach (jobs[k]) n += $countones(jobs[k].targets & ~jobs[k].sent);
    return n;
  endfunction

  task automatic new_job(int trk);
    job_c j = new;
    int   r = $urandom_range(0, 99);
    j.trk = trk;
    j.gen = gen++;
    j.op  = snoop_op($urandom_range(0, 18));
    j.fwd = is_fwd_op(j.op);
    if (is_stash_op(j.op)) begin
      int s = $urandom_range(0, 15);
      j.pres = $urandom() & ~(16'h1 << s);
      j.targets = 16'h1 << s;
      j.ov = 0;
      j.own = 0;
      j.dndp = ($urandom_range(0, 4) == 0);
    end else begin
      j.pres = $urandom() | (16'h1 << $urandom_range(0, 15));
      j.ov   = $urandom_range(0, 1);
      do j.own = $urandom_range(0, 15); while (!j.pres[j.own]);
      if (j.fwd) begin
        j.ov = 1;
        j.targets = 16'h1 << j.own;
      end else begin
        j.targets = j.pres & $urandom();
        if (j.targets == 0) j.targets = j.pres;
      end
      j.dndp = 1;
    end
    j.maybe_lost = j.ov && j.own == SilentSlot && j.targets[SilentSlot];
    j.sent = '0;
    j.pending_at_issue = unsent_total() + $countones(j.targets);
    @(negedge clk);
    trk_snp_valid       <= 1'b1;
    trk_snp_trk         <= trk;
    trk_snp_opcode      <= j.op;
    trk_snp_targets     <= j.targets;
    trk_snp_addr        <= {$urandom(), $urandom()};
    trk_snp_fwd         <= j.fwd;
    trk_snp_fwd_nid     <= j.fwd ? 11'h155 : 11'h0;
    trk_snp_fwd_txn     <= j.fwd ? 12'h123 : 12'h0;
    trk_snp_dndp        <= j.dndp;
    trk_snp_stash       <= 1'b0;
    trk_snp_req_opcode  <= ReqOp;
    trk_snp_req_txn     <= ReqTxnBase + trk;
    trk_snp_presence    <= j.pres;
    trk_snp_owner_valid <= j.ov;
    trk_snp_owner       <= j.own;
    j.issued = cyc;
    j.last_send = cyc;
    timeouts_of[trk] = 0;
    jobs[trk] = j;
    @(negedge clk);
    trk_snp_valid <= 1'b0;
  endtask

  // Match a record against the expected list; SNP_TIMEOUT is matched to a job.
  function automatic void take_record(flt_t r);
    int cls = r.f[`MHN_FLT_CLASS];
    int trk = r.f[`MHN_FLT_TRK];
    class_seen[cls]++;
    if (cls == `MHN_FC_SNP_TIMEOUT) begin
      check(r.f[`MHN_FLT_NID] == nid(SilentSlot), $sformatf(
            "timeout of slot NID %0h that answers", r.f[`MHN_FLT_NID]));
      check(jobs.exists(trk) || (recent_done.exists(trk) && cyc - recent_done[trk] < 30), $sformatf(
            "timeout record for idle tracker %0d", trk));
      timeouts_of[trk]++;
      return;
    end
    foreach (exp_flts[k]) begin
      if (exp_flts[k].cls == cls && exp_flts[k].nid == r.f[`MHN_FLT_NID] &&
          exp_flts[k].txn == r.f[`MHN_FLT_TXN]) begin
        exp_flts.delete(k);
        return;
      end
    end
    check(0, $sformatf(
          "record class %0d NID %0h TxnID %0h not expected by the spec",
          cls,
          r.f[`MHN_FLT_NID],
          r.f[`MHN_FLT_TXN]
          ));
  endfunction

  function automatic void take_done(done_t d);
    job_c j;
    if (!jobs.exists(d.trk)) begin
      check(0, $sformatf("done for tracker %0d with no job", d.trk));
      return;
    end
    j = jobs[d.trk];
    check(
        d.data == j.data && d.dirty == j.dirty && d.fwded == j.fwded && (!j.fwded || d.fs == j.fs)
          && d.pull == j.pull && (d.lost == (j.lost || j.maybe_lost)),
        $sformatf(
        "job %0d op %0h targets %h owner %0b/%0d answers%s: done d%0b y%0b f%0b/%0d p%0b l%0b, spec d%0b y%0b f%0b/%0d p%0b l%0b",
        d.trk,
        j.op,
        j.targets,
        j.ov,
        j.own,
        j.log,
        d.data,
        d.dirty,
        d.fwded,
        d.fs,
        d.pull,
        d.lost,
        j.data,
        j.dirty,
        j.fwded,
        j.fs,
        j.pull,
        j.lost || j.maybe_lost
        ));
    check(d.t - j.last_send <= ToSnp + 1 + LiveSlack, $sformatf(
          "job %0d done %0d cycles after its last snoop", d.trk, d.t - j.last_send));
    check(d.t - j.issued <= ToSnp + 1 + LiveSlack + j.pending_at_issue, $sformatf(
          "job %0d done %0d cycles after issue, bound %0d",
          d.trk,
          d.t - j.issued,
          ToSnp + 1 + LiveSlack + j.pending_at_issue
          ));
    if (d.data) done_with["data"]++;
    if (d.dirty) done_with["dirty"]++;
    if (d.fwded) done_with["fwded"]++;
    if (d.pull) done_with["pull"]++;
    if (d.to) done_with["timeout"]++;
    if (d.lost) done_with["owner_lost"]++;
    jobs.delete(d.trk);
    recent_done[d.trk] = d.t;
    jobs_done++;
  endfunction

  // Timeout records arrive a few cycles after the done they belong to.
  typedef struct {
    int trk;
    int t;
    bit to;
    bit silent_sent;
  } to_check_t;
  to_check_t to_checks[$];

  task automatic random_run(int n_cycles, int reset_at);
    int end_cycle = cyc + n_cycles;
    bit did_reset = 0;
    random_mode = 1;
    while (cyc < end_cycle || jobs.size() > 0 || evs.size() > 0 || rsp_q.size() > 0) begin
      @(posedge clk);
      #0.1;
      // reset in mid-traffic
      if (!did_reset && cyc >= reset_at) begin
        did_reset = 1;
        // records owed well before the reset must have been logged
        foreach (exp_flts[k])
        check(cyc - exp_flts[k].t < ToSnp + 100, $sformatf(
              "record class %0d NID %0h TxnID %0h owed since cycle %0d not logged",
              exp_flts[k].cls,
              exp_flts[k].nid,
              exp_flts[k].txn,
              exp_flts[k].t
              ));
        @(negedge clk);
        rst_n = 1'b0;
        tick(4);
        jobs.delete();
        evs.delete();
        rsp_q.delete();
        dat_q.delete();
        exp_flts.delete();
        flts.delete();
        flts2.delete();
        dones.delete();
        snps.delete();
        to_checks.delete();
        recent_done.delete();
        rsp_credits = 0;
        snp_credits = 0;
        er_quarantined = '0;
        silent_epoch++;
        silent_windows = 0;
        silent_quar = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
        tick(2);
        check(!se_done_valid && !se_flt_valid && !m_snp_flitv, "outputs quiet after reset");
        continue;
      end
      // snoops seen: plan the answers
      while (snps.size() > 0) begin
        snp_t s = snps.pop_front();
        int   trk = s.f[`MHN_SNP_TXN];
        int   slot = s.f[`MHN_SNP_TGT] - 'h100;
        check(jobs.exists(trk
              ) && slot >= 0 && slot < 16 && jobs[trk].targets[slot] && !jobs[trk].sent[slot],
              $sformatf("snoop to slot %0d for tracker %0d not asked for", slot, trk));
        check(slot != SilentSlot || !silent_quar || s.t - silent_quar_at < 3,
              "snoop to a slot quarantined for three cycles");
        if (jobs.exists(trk) && slot >= 0 && slot < 16) begin
          check(s.f[`MHN_SNP_OPCODE] == jobs[trk].op && s.f[`MHN_SNP_DNDP] == jobs[trk].dndp,
                "snoop opcode and DoNotDataPull");
          jobs[trk].sent[slot] = 1;
          jobs[trk].last_send  = s.t;
          plan_answer(jobs[trk], slot, s.t);
        end
      end
      // due answers to the drivers, DAT one a cycle
      for (int k = 0; k < evs.size(); k++) begin
        if (evs[k].due <= cyc) begin
          if (evs[k].is_dat) begin
            // valid at the port now, shown once it reaches the queue head
            evs[k].d.tag  = next_tag++;
            evs[k].d.port = cyc;
            dat_q.push_back(evs[k].d);
          end else begin
            rsp_q.push_back('{evs[k].r, next_tag++});
          end
          evs.delete(k);
          k--;
        end
      end
      while (flts.size() > 0) take_record(flts.pop_front());
      while (flts2.size() > 0) take_record(flts2.pop_front());
      while (dones.size() > 0) begin
        done_t d = dones.pop_front();
        if (jobs.exists(d.trk))
          to_checks.push_back('{d.trk, d.t, d.to, jobs[d.trk].sent[SilentSlot]});
        take_done(d);
      end
      // a done's timeout bit agrees with the timeout records of its job
      while (to_checks.size() > 0 && cyc - to_checks[0].t > 20) begin
        to_check_t c = to_checks.pop_front();
        check(!c.to || c.silent_sent, $sformatf("tracker %0d timed out with no silent target", c.trk
              ));
        check(c.to == (timeouts_of[c.trk] > 0), $sformatf(
              "tracker %0d: done timeout %0b with %0d timeout records",
              c.trk,
              c.to,
              timeouts_of[c.trk]
              ));
      end
      // new jobs on free tracker indices, not reused for 40 cycles
      if (cyc < end_cycle && $urandom_range(0, 7) == 0) begin
        int trk = $urandom_range(0, `MHN_TRK_N - 1);
        if (!jobs.exists(
                trk
            ) && (!recent_done.exists(
                trk
            ) || cyc - recent_done[trk] > 40) && jobs.size() < 100)
          new_job(trk);
      end
      if (cyc < end_cycle && $urandom_range(0, 24) == 0) plan_stray(cyc);
      if (cyc > end_cycle + 20 * ToSnp) begin
        check(0, $sformatf("random run did not drain: %0d jobs left", jobs.size()));
        break;
      end
    end
    tick(80);
    while (flts.size() > 0) take_record(flts.pop_front());
    while (flts2.size() > 0) take_record(flts2.pop_front());
    check(dones.size() == 0, "stray done at the end");
    check(exp_flts.size() == 0, $sformatf(
          "%0d fault records the spec wants were not logged", exp_flts.size()));
    foreach (exp_flts[k])
      $display(
          "  missing class %0d NID %0h TxnID %0h", exp_flts[k].cls, exp_flts[k].nid, exp_flts[k].txn
      );
    $display("random run: %0d jobs done", jobs_done);
    foreach (done_with[k]) $display("  done with %s: %0d", k, done_with[k]);
    foreach (class_seen[k]) $display("  fault class %0d: %0d records", k, class_seen[k]);
    random_mode = 0;
  endtask

  // A timeout quarantines the silent slot for a while, as the error unit does.
  // Windows of several timeouts overlap, the slot leaves quarantine when the
  // last one ends, and a reset ends them all.
  int silent_windows = 0;
  int silent_epoch = 0;
  always @(posedge clk) begin
    if (rst_n && random_mode && se_flt_valid && se_flt[`MHN_FLT_CLASS] == `MHN_FC_SNP_TIMEOUT) begin
      fork
        begin
          int epoch = silent_epoch;
          repeat (4) @(negedge clk);
          if (epoch == silent_epoch) begin
            er_quarantined[SilentSlot] = 1'b1;
            if (!silent_quar) silent_quar_at = cyc;
            silent_quar = 1'b1;
            silent_windows++;
            repeat (50) @(negedge clk);
            if (epoch == silent_epoch) begin
              silent_windows--;
              if (silent_windows == 0) begin
                er_quarantined[SilentSlot] = 1'b0;
                silent_quar = 1'b0;
              end
            end
          end
        end
      join_none
    end
  end

  // MAIN
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    tick(3);
    @(negedge clk);
    rst_n = 1'b1;
    tick(5);
    check(rsp_credits == 0, "no RSP credit before the filter is ready");
    @(negedge clk);
    sf_init_done = 1'b1;
    tick(12);
    check(rsp_credits == `MHN_SNPRSP_IN_CRD, $sformatf("%0d RSP credits granted", rsp_credits));
    directed();
    containment();
    wait_overlap();
    fault_latency();
    random_run(20000, 9000);
    $display("%0d passed, %0d failed", pass_n, fail_n);
    if (fail_n == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

  // CYCLE WATCHDOG
  initial begin
    wait (cyc >= CycleLimit);
    $display("FAIL cycle watchdog expired");
    $display("%0d passed, %0d failed", pass_n, fail_n + 1);
    $finish;
  end

endmodule
