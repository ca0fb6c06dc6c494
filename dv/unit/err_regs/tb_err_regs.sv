// Unit testbench of the error unit: fault records, merging, counters, quarantine and the log.

`timescale 1ns / 1ps
`include "mhn_defs.vh"

module tb_err_regs;

  localparam int Ports = `MHN_FLT_PORTS;
  localparam int WaitN = `MHN_FLT_WAIT_N;
  localparam int MergeDelay = 3;  // fault port to the earliest record that can hold it
  localparam int RecordBound = WaitN + MergeDelay - 1;  // fault port to record written
  localparam int QuarBound = WaitN + MergeDelay + 2;  // fault that quarantines to its QUARANTINE record
  localparam int LogN = `MHN_LOG_N;
  localparam int FloodCycles = 4000;
  localparam int CycleLimit = 60000;
  localparam logic [10:0] NidBase = 11'h100;
  localparam int NodeA = 1;  // flooding slots
  localparam int NodeB = 2;

  // DUT PORTS
  logic                              clk = 1'b0;
  logic                              rst_n = 1'b0;
  logic                              s_apb_psel = 1'b0;
  logic                              s_apb_penable = 1'b0;
  logic                              s_apb_pwrite = 1'b0;
  logic [       `MHN_APB_ADDR_W-1:0] s_apb_paddr = '0;
  logic [                      31:0] s_apb_pwdata = '0;
  logic [                       3:0] s_apb_pstrb = '0;
  logic [                       2:0] s_apb_pprot = '0;
  logic                              s_apb_pready;
  logic [                      31:0] s_apb_prdata;
  logic                              s_apb_pslverr;
  logic                              irq;
  logic                              sf_init_done = 1'b1;
  logic                              sf_rel_busy = 1'b0;
  logic                              sf_rel_done = 1'b0;
  logic [                 Ports-1:0] flt_valid = '0;
  logic [      Ports*`MHN_FLT_W-1:0] flt = '0;
  logic [`MHN_SLOT_N*`MHN_NID_W-1:0] er_node_nid;
  logic [           `MHN_SLOT_N-1:0] er_node_valid;
  logic [           `MHN_SLOT_N-1:0] er_node_trusted;
  logic [           `MHN_SLOT_N-1:0] er_quarantined;
  logic [             `MHN_TO_W-1:0] er_to_snp;
  logic [             `MHN_TO_W-1:0] er_to_wdata;
  logic [             `MHN_TO_W-1:0] er_to_compack;
  logic [             `MHN_TO_W-1:0] er_to_pull;
  logic [             `MHN_TO_W-1:0] er_to_credit;
  logic                              er_rel_valid;
  logic [          `MHN_CSLOT_W-1:0] er_rel_slot;

  mhn_err_regs dut (.*);

  always #1 clk = ~clk;

  // BOOKKEEPING
  typedef struct {
    int          d;     // port cycle
    logic [4:0]  cls;
    logic [10:0] nid;
    logic [11:0] txn;
    logic [6:0]  op;
    logic [47:0] addr;
    logic [6:0]  trk;
    logic        trkv;
    logic [2:0]  rep;   // further faults of the same class and node the record carries
  } fault_t;

  typedef struct {
    int          d;
    logic [10:0] nid;
  } quar_t;

  int             cyc = 0;
  int             pass_n = 0;
  int             fail_n = 0;
  fault_t         pend                [int][$];
  quar_t          quar_exp            [ $];
  longint         class_exp           [32];
  longint         node_exp            [32];
  logic   [ 31:0] quar_exp_vec = '0;
  int             quar_thr = 8;
  logic   [ 10:0] slot_nid            [32];
  logic   [ 31:0] slot_valid = '0;
  longint         ovf_exp = 0;
  longint         faults_sent = 0;
  longint         faults_recorded = 0;
  int             worst_latency = 0;
  int             max_repeat_seen = 0;
  int             records_seen = 0;
  int             records_lost = 0;

  // expected log contents, oldest first, as the four record words
  logic   [127:0] log_model           [ $];

  function automatic void check(bit ok, string msg);
    if (ok) pass_n++;
    else begin
      fail_n++;
      if (fail_n < 40) $display("FAIL cycle %0d: %s", cyc, msg);
    end
  endfunction

  function automatic bit has_source(logic [4:0] cls);
    return !(cls inside {`MHN_FC_AXI_RD_ERR, `MHN_FC_AXI_WR_ERR, `MHN_FC_AXI_WR_LOST});
  endfunction

  function automatic bit counts(logic [4:0] cls);
    return (cls >= `MHN_FC_BAD_OPCODE && cls <= `MHN_FC_PULL_TIMEOUT && cls != `MHN_FC_UNKNOWN_SRC)
        || cls == `MHN_FC_WRONG_LANE || cls == `MHN_FC_BAD_TGT;
  endfunction

  // An expired protocol credit quarantines at once like the other timeouts
  function automatic bit is_timeout(logic [4:0] cls);
    return (cls >= `MHN_FC_SNP_TIMEOUT && cls <= `MHN_FC_PULL_TIMEOUT) || cls == `MHN_FC_CREDIT_UNUSED;
  endfunction

  function automatic int key_of(logic [4:0] cls, logic [10:0] nid);
    return {cls, has_source(cls) ? nid : 11'd0};
  endfunction

  function automatic int slot_of(logic [10:0] nid);
    for (int s = 0; s < 32; s++) if (slot_valid[s] && slot_nid[s] == nid) return s;
    return -1;
  endfunction

  // Record words from the record layout of the register map.
  function automatic logic [127:0] record_words(fault_t f, int repeat_n, int cycle);
    logic [31:0] w0, w1, w2, w3;
    w0 = {f.addr[47:38], f.op, f.trkv ? f.trk : 7'd0, f.trkv, 2'b00, f.cls};
    w1 = {8'(repeat_n > 255 ? 255 : repeat_n), has_source(f.cls), f.nid, f.txn};
    w2 = f.addr[37:6];
    w3 = cycle;
    return {w3, w2, w1, w0};
  endfunction

  // FAULT PORTS
  function automatic fault_t make_fault(logic [4:0] cls, logic [10:0] nid);
    fault_t f;
    f.d    = cyc;
    f.cls  = cls;
    f.nid  = nid;
    f.txn  = 12'($urandom);
    f.op   = 7'($urandom);
    f.addr = {16'($urandom), 32'($urandom)};
    f.trkv = 1'($urandom);
    f.trk  = 7'($urandom);
    f.rep  = 3'd0;
    return f;
  endfunction

  // Counts the faults a record sends in this cycle, itself and its repeats, and decides quarantine
  // as the register map describes.
  function automatic void book(fault_t f);
    int s;
    int k;
    for (int r = 0; r <= int'(f.rep); r++) begin
      faults_sent++;
      class_exp[f.cls]++;
      k = key_of(f.cls, f.nid);
      pend[k].push_back(f);
      s = slot_of(f.nid);
      if (s >= 0 && counts(f.cls)) begin
        if (node_exp[s] < 65535) node_exp[s]++;
        if (!quar_exp_vec[s] && (is_timeout(
                f.cls
            ) || (quar_thr != 0 && node_exp[s] >= quar_thr))) begin
          quar_t q;
          quar_exp_vec[s] = 1'b1;
          q.d = f.d;
          q.nid = f.nid;
          quar_exp.push_back(q);
          class_exp[`MHN_FC_QUARANTINE]++;
        end
      end
    end
  endfunction

  // MONITOR AT THE LOG WRITE
  // The record written in cycle W holds every fault of its class and node whose port cycle is
  // W - MergeDelay or earlier and that no earlier record took.
  logic         mon_valid = 1'b0;
  logic [127:0] mon_rec;
  bit           pop_now;

  function automatic void take_record(logic [127:0] rec);
    logic [4:0] cls;
    logic [10:0] nid;
    int w;
    int rep;
    int k;
    int n;
    fault_t first;
    cls = rec[4:0];
    nid = rec[54:44];
    w   = rec[127:96];
    rep = rec[63:56];
    check(w == cyc, $sformatf("record CYCLE %0d written in cycle %0d", w, cyc));
    records_seen++;
    if (cls == `MHN_FC_QUARANTINE) begin
      int idx[$];
      idx = quar_exp.find_first_index with (item.nid == nid);
      check(idx.size() == 1, $sformatf("QUARANTINE record for NID %h not expected", nid));
      if (idx.size() == 1) begin
        check(w - quar_exp[idx[0]].d <= QuarBound, $sformatf(
              "QUARANTINE of %h logged %0d cycles after its cause", nid, w - quar_exp[idx[0]].d));
        check(rep == 0 && rec[55] && rec[31:5] == 0 && rec[95:64] == 0 && rec[43:32] == 0,
              "QUARANTINE record fields");
        quar_exp.delete(idx[0]);
      end
      return;
    end
    k = key_of(cls, nid);
    if (!pend.exists(k) || pend[k].size() == 0 || pend[k][0].d > w - MergeDelay) begin
      check(0, $sformatf("record class %0d NID %h with no waiting fault", cls, nid));
      return;
    end
    first = pend[k][0];
    n = 0;
    while (pend[k].size() > 0 && pend[k][0].d <= w - MergeDelay) begin
      void'(pend[k].pop_front());
      n++;
    end
    faults_recorded += n;
    if (n - 1 > max_repeat_seen) max_repeat_seen = n - 1;
    if (w - first.d > worst_latency) worst_latency = w - first.d;
    check(w - first.d <= RecordBound, $sformatf(
          "class %0d NID %h recorded %0d cycles after its port cycle", cls, nid, w - first.d));
    check(rec == record_words(first, n - 1, w), $sformatf(
          "record %h, expected %h (%0d faults)", rec, record_words(first, n - 1, w), n));
    if (log_model.size() == LogN && !pop_now) begin
      ovf_exp += n;
      records_lost++;
    end
  endfunction

  // The log model follows the register map: a record is kept when the log holds fewer than 32, or
  // when a LOG_POP write removes the oldest in the same cycle.
  always @(posedge clk) begin
    if (rst_n) begin
      cyc <= cyc + 1;
    end else begin
      cyc <= 0;
    end
  end

  // The write port is sampled inside the cycle and judged at its closing edge, where the APB
  // signals of that cycle are stable.
  always @(negedge clk) begin
    mon_valid = dut.u_log.wr_valid;
    mon_rec   = dut.u_log.wr_rec;
  end

  always @(posedge clk) begin
    pop_now = s_apb_psel && s_apb_penable && s_apb_pwrite && s_apb_paddr == `MHN_REG_LOG_POP;
    if (rst_n && mon_valid) begin
      take_record(mon_rec);
    end
    if (rst_n && pop_now && log_model.size() > 0) begin
      void'(log_model.pop_front());
    end
    if (rst_n && mon_valid && log_model.size() < LogN) begin
      log_model.push_back(mon_rec);
    end
  end

  // DRIVERS
  logic [4:0] port_classes[Ports][$];

  initial begin
    port_classes[`MHN_FLT_PORT_ING].push_back(`MHN_FC_BAD_OPCODE);
    port_classes[`MHN_FLT_PORT_ING].push_back(`MHN_FC_BAD_ATTR);
    port_classes[`MHN_FLT_PORT_ING].push_back(`MHN_FC_BAD_STASH);
    port_classes[`MHN_FLT_PORT_ING].push_back(`MHN_FC_BAD_ADDR);
    port_classes[`MHN_FLT_PORT_ING].push_back(`MHN_FC_NO_CREDIT);
    port_classes[`MHN_FLT_PORT_ING].push_back(`MHN_FC_BAD_TGT);
    port_classes[`MHN_FLT_PORT_ING].push_back(`MHN_FC_QUARANTINED);
    port_classes[`MHN_FLT_PORT_ING].push_back(`MHN_FC_CREDIT_UNUSED);
    port_classes[`MHN_FLT_PORT_TRK].push_back(`MHN_FC_UNEXP_RSP);
    port_classes[`MHN_FLT_PORT_TRK].push_back(`MHN_FC_DUP_COMPACK);
    port_classes[`MHN_FLT_PORT_TRK].push_back(`MHN_FC_COMPACK_TIMEOUT);
    port_classes[`MHN_FLT_PORT_TRK].push_back(`MHN_FC_WDATA_TIMEOUT);
    port_classes[`MHN_FLT_PORT_TRK].push_back(`MHN_FC_OWNER_LOST);
    port_classes[`MHN_FLT_PORT_TRK].push_back(`MHN_FC_QUARANTINED);
    port_classes[`MHN_FLT_PORT_SE].push_back(`MHN_FC_UNEXP_RSP);
    port_classes[`MHN_FLT_PORT_SE].push_back(`MHN_FC_DUP_SNPRESP);
    port_classes[`MHN_FLT_PORT_SE].push_back(`MHN_FC_DIRTY_CLAIM);
    port_classes[`MHN_FLT_PORT_SE].push_back(`MHN_FC_BAD_DATAPULL);
    port_classes[`MHN_FLT_PORT_SE].push_back(`MHN_FC_WRONG_LANE);
    port_classes[`MHN_FLT_PORT_SE].push_back(`MHN_FC_SNP_TIMEOUT);
    port_classes[`MHN_FLT_PORT_SE].push_back(`MHN_FC_QUARANTINED);
    port_classes[`MHN_FLT_PORT_SE2].push_back(`MHN_FC_DIRTY_CLAIM);
    port_classes[`MHN_FLT_PORT_SE2].push_back(`MHN_FC_BAD_DATAPULL);
    port_classes[`MHN_FLT_PORT_ACK].push_back(`MHN_FC_WRONG_LANE);
    port_classes[`MHN_FLT_PORT_ACK].push_back(`MHN_FC_UNEXP_RSP);
    port_classes[`MHN_FLT_PORT_ACK].push_back(`MHN_FC_QUARANTINED);
    port_classes[`MHN_FLT_PORT_DB].push_back(`MHN_FC_UNEXP_DAT);
    port_classes[`MHN_FLT_PORT_DB].push_back(`MHN_FC_DUP_SNPRESP);
    port_classes[`MHN_FLT_PORT_DB].push_back(`MHN_FC_QUARANTINED);
    port_classes[`MHN_FLT_PORT_MI].push_back(`MHN_FC_AXI_RD_ERR);
    port_classes[`MHN_FLT_PORT_MI].push_back(`MHN_FC_AXI_WR_ERR);
    port_classes[`MHN_FLT_PORT_MI].push_back(`MHN_FC_AXI_WR_LOST);
    port_classes[`MHN_FLT_PORT_SF].push_back(`MHN_FC_OWNER_LOST);
  end

  // Faults are driven at the falling edge and belong to the cycle that follows it.
  task automatic drive(input fault_t f[Ports], input bit v[Ports]);
    for (int p = 0; p < Ports; p++) begin
      flt_valid[p] = v[p];
      flt[p*`MHN_FLT_W+:`MHN_FLT_W] = '0;
      if (v[p]) begin
        fault_t g;
        g = f[p];
        g.d = cyc;
        flt[p*`MHN_FLT_W+:`MHN_FLT_W] = {g.rep, g.trkv, g.trk, g.addr, g.op, g.txn, g.nid, g.cls};
        book(g);
      end
    end
  endtask

  task automatic idle_ports();
    flt_valid = '0;
    flt = '0;
  endtask

  // Flood: both faulty nodes on every port in every cycle.
  task automatic flood(int cycles);
    fault_t f[Ports];
    bit v[Ports];
    for (int c = 0; c < cycles; c++) begin
      @(negedge clk);
      for (int p = 0; p < Ports; p++) begin
        logic [4:0] cls;
        cls  = port_classes[p][$urandom_range(port_classes[p].size()-1)];
        f[p] = make_fault(cls, slot_nid[$urandom_range(1)?NodeA : NodeB]);
        // the tracker's records carry the repeats of one entry
        if (p == `MHN_FLT_PORT_TRK) f[p].rep = 3'($urandom_range(6));
        v[p] = 1'b1;
      end
      drive(f, v);
    end
    @(negedge clk);
    idle_ports();
  endtask

  // APB
  task automatic apb_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = 4'hf);
    @(negedge clk);
    s_apb_psel = 1'b1;
    s_apb_penable = 1'b0;
    s_apb_pwrite = 1'b1;
    s_apb_paddr = addr;
    s_apb_pwdata = data;
    s_apb_pstrb = strb;
    @(negedge clk);
    s_apb_penable = 1'b1;
    @(negedge clk);
    s_apb_psel = 1'b0;
    s_apb_penable = 1'b0;
    s_apb_pwrite = 1'b0;
  endtask

  task automatic apb_read(logic [11:0] addr, output logic [31:0] data);
    @(negedge clk);
    s_apb_psel = 1'b1;
    s_apb_penable = 1'b0;
    s_apb_pwrite = 1'b0;
    s_apb_paddr = addr;
    @(negedge clk);
    s_apb_penable = 1'b1;
    #0.5 data = s_apb_prdata;
    @(negedge clk);
    s_apb_psel = 1'b0;
    s_apb_penable = 1'b0;
  endtask

  // Reads the head record over APB, checks it against the log model and pops it.
  task automatic pop_checked();
    logic [31:0] w[4];
    logic [127:0] exp_rec;
    for (int i = 0; i < 4; i++) apb_read(12'(`MHN_REG_LOG_W0 + 4 * i), w[i]);
    check(log_model.size() > 0, "log read while the model is empty");
    if (log_model.size() > 0) begin
      exp_rec = log_model[0];
      check({w[3], w[2], w[1], w[0]} == exp_rec, $sformatf(
            "log head %h%h%h%h, expected %h", w[3], w[2], w[1], w[0], exp_rec));
    end
    apb_write(`MHN_REG_LOG_POP, 32'd0);
  endtask

  task automatic drain_log();
    logic [31:0] status;
    apb_read(`MHN_REG_LOG_STATUS, status);
    while (status[5:0] != 0) begin
      check(status[5:0] == log_model.size(), $sformatf(
            "LOG_STATUS.COUNT %0d, model %0d", status[5:0], log_model.size()));
      pop_checked();
      apb_read(`MHN_REG_LOG_STATUS, status);
    end
    check(log_model.size() == 0, "log model not empty after drain");
  endtask

  task automatic check_counters(string phase);
    logic [31:0] v;
    for (int c = 0; c < 32; c++) begin
      apb_read(12'(`MHN_REG_CLASS_COUNT + 4 * c), v);
      check(v == class_exp[c], $sformatf(
            "%s: CLASS_COUNT[%0d] %0d, expected %0d", phase, c, v, class_exp[c]));
    end
    for (int s = 0; s < 32; s++) begin
      apb_read(12'(`MHN_REG_NODE_FAULTS + 4 * s), v);
      check(v == node_exp[s], $sformatf(
            "%s: NODE_FAULTS[%0d] %0d, expected %0d", phase, s, v, node_exp[s]));
    end
    apb_read(`MHN_REG_QUAR_STATUS, v);
    check(v == quar_exp_vec, $sformatf("%s: QUAR_STATUS %h, expected %h", phase, v, quar_exp_vec));
    apb_read(`MHN_REG_LOG_STATUS, v);
    check(v[31:16] == (ovf_exp > 65535 ? 65535 : ovf_exp), $sformatf(
          "%s: OVERFLOW_COUNT %0d, expected %0d", phase, v[31:16], ovf_exp));
    check(v[8] == (ovf_exp != 0), $sformatf("%s: OVERFLOW flag %0d", phase, v[8]));
  endtask

  function automatic int pending_count();
    int n = 0;
    foreach (pend[k]) n += pend[k].size();
    return n;
  endfunction

  // Waits until every waiting record has been written.
  task automatic settle();
    repeat (RecordBound + 8) @(negedge clk);
  endtask

  task automatic clear_counters();
    for (int c = 0; c < 32; c++) begin
      apb_write(12'(`MHN_REG_CLASS_COUNT + 4 * c), 32'd0);
      class_exp[c] = 0;
    end
    for (int s = 0; s < 32; s++) begin
      apb_write(12'(`MHN_REG_NODE_FAULTS + 4 * s), 32'd0);
      node_exp[s] = 0;
    end
    apb_write(`MHN_REG_LOG_STATUS, 32'h100);
    ovf_exp = 0;
  endtask

  // TEST SEQUENCE
  initial begin
    logic [31:0] v;
    fault_t f[Ports];
    bit fv[Ports];
    int unaccounted;

    void'($urandom(1));
    for (int c = 0; c < 32; c++) begin
      class_exp[c] = 0;
      node_exp[c]  = 0;
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // node table: slots 0 to 5 and 16 in use
    for (int s = 0; s < 32; s++) slot_nid[s] = NidBase + 11'(s);
    for (int s = 0; s < 32; s++) begin
      if (s <= 5 || s == 16) begin
        apb_write(12'(`MHN_REG_NODE + 4 * s), {14'd0, 1'b0, 1'b1, 5'd0, slot_nid[s]});
        slot_valid[s] = 1'b1;
      end
    end
    quar_thr = 0;
    apb_write(`MHN_REG_QUAR_THRESHOLD, 32'd0);

    // SEVERAL PORTS IN ONE CYCLE
    // Every port shows one class and node, then four keys two ports each.
    for (int p = 0; p < Ports; p++) begin
      f[p]  = make_fault(`MHN_FC_BAD_OPCODE, slot_nid[3]);
      fv[p] = 1'b1;
    end
    @(negedge clk);
    drive(f, fv);
    @(negedge clk);
    for (int p = 0; p < Ports; p++) begin
      f[p] = make_fault(
          p % 4 == 0 ? `MHN_FC_UNEXP_RSP : p % 4 == 1 ? `MHN_FC_UNEXP_DAT :
                        p % 4 == 2 ? `MHN_FC_AXI_RD_ERR : `MHN_FC_WRONG_LANE,
          slot_nid[p%2+4]
      );
    end
    drive(f, fv);
    @(negedge clk);
    idle_ports();
    settle();
    check(max_repeat_seen == 7, $sformatf(
          "eight ports in one cycle merged to REPEAT %0d", max_repeat_seen));
    check(records_seen == 1 + 4, $sformatf("several ports: %0d records, expected 5", records_seen));
    check(pending_count() == 0, "several ports: faults left without a record");
    drain_log();
    check_counters("several ports");
    apb_read(`MHN_REG_IRQ_STATUS, v);
    check(v[`MHN_IRQ_FAULT] && !v[`MHN_IRQ_LOG_OVERFLOW], $sformatf("IRQ_STATUS %h", v));
    apb_write(`MHN_REG_IRQ_STATUS, 32'h3f);

    // REPEATS CARRIED BY A RECORD
    // A tracker record that carries five repeats, and one more fault of its key on another port.
    records_seen    = 0;
    max_repeat_seen = 0;
    for (int p = 0; p < Ports; p++) fv[p] = 1'b0;
    f[`MHN_FLT_PORT_TRK] = make_fault(`MHN_FC_DIRTY_CLAIM, slot_nid[2]);
    f[`MHN_FLT_PORT_TRK].rep = 3'd5;
    f[`MHN_FLT_PORT_SE] = make_fault(`MHN_FC_DIRTY_CLAIM, slot_nid[2]);
    fv[`MHN_FLT_PORT_TRK] = 1'b1;
    fv[`MHN_FLT_PORT_SE] = 1'b1;
    @(negedge clk);
    drive(f, fv);
    @(negedge clk);
    idle_ports();
    settle();
    check(max_repeat_seen == 6, $sformatf("repeats: REPEAT %0d, expected 6", max_repeat_seen));
    check(records_seen == 1, $sformatf("repeats: %0d records, expected 1", records_seen));
    check(pending_count() == 0, "repeats: faults left without a record");
    drain_log();
    check_counters("repeats");
    apb_write(`MHN_REG_IRQ_STATUS, 32'h3f);

    // FLOOD
    // Two nodes on every port in every cycle, quarantine on, software popping the log meanwhile.
    quar_thr = 8;
    apb_write(`MHN_REG_QUAR_THRESHOLD, 32'd8);
    records_seen  = 0;
    worst_latency = 0;
    fork
      flood(FloodCycles);
      begin
        for (int i = 0; i < 60; i++) begin
          apb_read(`MHN_REG_LOG_STATUS, v);
          if (v[5:0] != 0) pop_checked();
        end
      end
    join
    settle();
    check(pending_count() == 0, $sformatf("flood: %0d faults with no record", pending_count()));
    check(quar_exp.size() == 0, $sformatf("flood: %0d QUARANTINE records missing", quar_exp.size()
          ));
    check(faults_recorded == faults_sent, $sformatf(
          "flood: %0d faults sent, %0d in records", faults_sent, faults_recorded));
    check(records_lost > 0, "flood never filled the log");
    $display("flood: %0d faults, %0d records, %0d refused by the full log, worst latency %0d",
             faults_sent, records_seen, records_lost, worst_latency);
    check_counters("flood");
    apb_read(`MHN_REG_IRQ_STATUS, v);
    check(v[5:0] == 6'b011111, $sformatf("flood: IRQ_STATUS %h", v));
    drain_log();
    apb_write(`MHN_REG_IRQ_STATUS, 32'h3f);
    clear_counters();
    check_counters("cleared");

    // REPEAT SATURATION
    // Forty distinct keys go ahead of one key that every port repeats, so its record takes more
    // than 255 further faults. One early pop keeps that record inside the log.
    quar_thr = 0;
    apb_write(`MHN_REG_QUAR_THRESHOLD, 32'd0);
    max_repeat_seen = 0;
    for (int c = 0; c < 5; c++) begin
      @(negedge clk);
      for (int p = 0; p < Ports; p++) begin
        f[p]  = make_fault(`MHN_FC_UNKNOWN_SRC, 11'h400 + 11'(8 * c + p));
        fv[p] = 1'b1;
      end
      drive(f, fv);
    end
    for (int c = 0; c < 60; c++) begin
      @(negedge clk);
      for (int p = 0; p < Ports; p++) begin
        f[p]  = make_fault(`MHN_FC_BAD_ATTR, slot_nid[5]);
        fv[p] = 1'b1;
      end
      drive(f, fv);
      if (c == 2) begin
        fork
          for (int i = 0; i < 9; i++) apb_write(`MHN_REG_LOG_POP, 32'd0);
        join_none
      end
    end
    @(negedge clk);
    idle_ports();
    wait fork;
    settle();
    check(max_repeat_seen > 255, $sformatf(
          "saturation run merged at most %0d faults", max_repeat_seen));
    check(pending_count() == 0, "saturation: faults left without a record");
    begin
      bit seen_saturated = 0;
      while (log_model.size() > 0) begin
        if (log_model[0][4:0] == `MHN_FC_BAD_ATTR && log_model[0][63:56] == 8'd255) begin
          seen_saturated = 1;
        end
        pop_checked();
      end
      check(seen_saturated, "no logged record with REPEAT 255");
    end
    check_counters("saturation");

    // NO FREE WAITING RECORD
    // Fifty-six distinct keys in seven cycles exceed the waiting records, and the excess is
    // counted as overflow at once.
    apb_write(`MHN_REG_LOG_STATUS, 32'h100);
    ovf_exp = 0;
    for (int c = 0; c < 7; c++) begin
      @(negedge clk);
      for (int p = 0; p < Ports; p++) begin
        f[p]  = make_fault(`MHN_FC_UNKNOWN_SRC, 11'h600 + 11'(8 * c + p));
        fv[p] = 1'b1;
      end
      drive(f, fv);
    end
    @(negedge clk);
    idle_ports();
    settle();
    unaccounted = pending_count();
    check(unaccounted > 0, "no fault found the waiting records full");
    ovf_exp += unaccounted;
    $display("no room: %0d faults counted as overflow without a record", unaccounted);
    check_counters("no room");
    apb_read(`MHN_REG_IRQ_STATUS, v);
    check(v[`MHN_IRQ_LOG_OVERFLOW], "no room: LOG_OVERFLOW not set");
    foreach (pend[k]) pend[k].delete();
    drain_log();

    $display("%0d passed, %0d failed", pass_n, fail_n);
    $finish;
  end

  initial begin
    wait (cyc >= CycleLimit);
    $display("FAIL cycle watchdog expired");
    $display("%0d passed, %0d failed", pass_n, fail_n + 1);
    $finish;
  end

endmodule
