// Unit testbench of the tracker's entry fault counts and fault port.

`timescale 1ns / 1ps
`include "mhn_defs.vh"
`include "mhn_tracker_record.vh"

module tb_tracker_fault;

  localparam int N = `MHN_TRK_N;
  localparam int TW = `MHN_TRK_W;
  localparam int ClassN = 7;
  localparam int DrainCycles = 8 * N;

  // class order of the testbench, the order the tracker logs them
  localparam int DirtyClaim = 0;
  localparam int WriteData = 1;
  localparam int Compack = 2;
  localparam int Pull = 3;
  localparam int OwnerLost = 4;
  localparam int LateAck = 5;
  localparam int UnexpAck = 6;  // raised at most once in an entry's life

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT SIGNALS
  logic [`MHN_SLOT_N*`MHN_NID_W-1:0] er_node_nid;
  logic req_accept = 1'b0;
  logic [TW-1:0] alloc_index = '0;
  logic victim_alloc = 1'b0;
  logic sweep_alloc = 1'b0;
  logic [TW-1:0] spare_index = '0;
  logic [N-1:0] dirty_claim_set = '0;
  logic [N-1:0] write_data_timeout_set = '0;
  logic [N-1:0] compack_timeout_set = '0;
  logic [N-1:0] pull_timeout_set = '0;
  logic [N-1:0] unexpected_ack_set = '0;
  logic [N*2-1:0] owner_lost_add_flat = '0;
  logic late_ack_convert = 1'b0;
  logic [TW-1:0] compack_index = '0;
  logic [N-1:0] valid_reg = '0;
  logic [N-1:0] pull_reg;
  logic [N*`MHN_LINE_W-1:0] addr_flat;
  logic [N*`MHN_REQ_OP_W-1:0] opcode_flat;
  logic [N*`MHN_NID_W-1:0] nid_flat;
  logic [N*`MHN_TXN_W-1:0] txn_flat;
  logic [N*`MHN_NID_W-1:0] data_target_nid_flat;
  logic [N*`MHN_TXN_W-1:0] data_target_txn_flat;  // not read by the DUT, drawn to keep the stream
  logic [N*`MHN_CSLOT_W-1:0] recorded_owner_flat;
  logic [TW-1:0] fault_index;
  logic [`MHN_LINE_W-1:0] entry_record_addr;
  logic [`MHN_REQ_OP_W-1:0] entry_record_opcode;
  logic [`MHN_NID_W-1:0] entry_record_nid;
  logic [`MHN_TXN_W-1:0] entry_record_txn;
  logic [`MHN_NID_W-1:0] entry_record_target_nid;
  logic [`MHN_LINE_W-1:0] compack_record_addr;
  logic [`MHN_REQ_OP_W-1:0] compack_record_opcode;
  logic [`MHN_TXN_W-1:0] compack_record_txn;
  logic [`MHN_NID_W-1:0] compack_record_target_nid;
  logic [`MHN_FLT_W-1:0] late_ack_record;
  logic [N-1:0] fault_pending;
  logic [N-1:0] compack_timeout_pending;
  logic [N-1:0] pull_timeout_pending;
  logic trk_flt_valid;
  logic [`MHN_FLT_W-1:0] trk_flt;

  mhn_tracker_fault dut (.*);

  // RECORD READ PORTS
  assign entry_record_addr = addr_flat[fault_index*`MHN_LINE_W+:`MHN_LINE_W];
  assign entry_record_opcode = opcode_flat[fault_index*`MHN_REQ_OP_W+:`MHN_REQ_OP_W];
  assign entry_record_nid = nid_flat[fault_index*`MHN_NID_W+:`MHN_NID_W];
  assign entry_record_txn = txn_flat[fault_index*`MHN_TXN_W+:`MHN_TXN_W];
  assign entry_record_target_nid = data_target_nid_flat[fault_index*`MHN_NID_W+:`MHN_NID_W];

  assign compack_record_addr = addr_flat[compack_index*`MHN_LINE_W+:`MHN_LINE_W];
  assign compack_record_opcode = opcode_flat[compack_index*`MHN_REQ_OP_W+:`MHN_REQ_OP_W];
  assign compack_record_txn = txn_flat[compack_index*`MHN_TXN_W+:`MHN_TXN_W];
  assign compack_record_target_nid = data_target_nid_flat[compack_index*`MHN_NID_W+:`MHN_NID_W];

  // ENTRY RECORDS
  initial begin
    for (int s = 0; s < `MHN_SLOT_N; s++) er_node_nid[s*`MHN_NID_W+:`MHN_NID_W] = 11'h200 + 11'(s);
    void'($urandom(5));
    for (int i = 0; i < N; i++) begin
      addr_flat[i*`MHN_LINE_W+:`MHN_LINE_W] = {10'($urandom), 32'($urandom)};
      opcode_flat[i*`MHN_REQ_OP_W+:`MHN_REQ_OP_W] = 7'($urandom);
      nid_flat[i*`MHN_NID_W+:`MHN_NID_W] = 11'($urandom);
      txn_flat[i*`MHN_TXN_W+:`MHN_TXN_W] = 12'($urandom);
      data_target_nid_flat[i*`MHN_NID_W+:`MHN_NID_W] = 11'($urandom);
      data_target_txn_flat[i*`MHN_TXN_W+:`MHN_TXN_W] = 12'($urandom);
      recorded_owner_flat[i*`MHN_CSLOT_W+:`MHN_CSLOT_W] = 4'($urandom);
      pull_reg[i] = 1'($urandom);
    end
  end

  // BOOKKEEPING
  int pass_n = 0;
  int fail_n = 0;
  int raised[N][ClassN];
  int logged[N][ClassN];
  int records = 0;
  int max_repeat = 0;
  int cyc = 0;

  function automatic void check(bit ok, string msg);
    if (ok) pass_n++;
    else begin
      fail_n++;
      if (fail_n < 30) $display("FAIL cycle %0d: %s", cyc, msg);
    end
  endfunction

  function automatic logic [`MHN_FC_W-1:0] code_of(int k);
    case (k)
      DirtyClaim: return `MHN_FC_DIRTY_CLAIM;
      WriteData: return `MHN_FC_WDATA_TIMEOUT;
      Compack: return `MHN_FC_COMPACK_TIMEOUT;
      Pull: return `MHN_FC_PULL_TIMEOUT;
      OwnerLost: return `MHN_FC_OWNER_LOST;
      UnexpAck: return `MHN_FC_UNEXP_RSP;
      default: return `MHN_FC_QUARANTINED;
    endcase
  endfunction

  function automatic int class_of(logic [`MHN_FC_W-1:0] code);
    for (int k = 0; k < ClassN; k++) if (code_of(k) == code) return k;
    return -1;
  endfunction

  // Fields of a record from the entry record, by the rules of the fault table: write data faults
  // name the requester, OWNER_LOST the recorded owner, the others the data target. Every class
  // but the late and the unexpected CompAck carries the requester's TxnID.
  function automatic void check_record(logic [`MHN_FLT_W-1:0] r);
    int e;
    int k;
    logic [`MHN_NID_W-1:0] nid_exp;
    logic [`MHN_TXN_W-1:0] txn_exp;
    logic [`MHN_REQ_OP_W-1:0] op_exp;
    e = int'(r[`MHN_FLT_TRK]);
    k = class_of(r[`MHN_FLT_CLASS]);
    check(k >= 0, $sformatf("record class %0d", r[`MHN_FLT_CLASS]));
    if (k < 0) return;
    check(r[`MHN_FLT_TRKV] == 1'b1, "record TRK_VALID");
    check(r[`MHN_FLT_ADDR] == {addr_flat[e*`MHN_LINE_W+:`MHN_LINE_W], 6'd0}, "record address");
    op_exp = opcode_flat[e*`MHN_REQ_OP_W+:`MHN_REQ_OP_W];
    if (k == DirtyClaim || k == WriteData) begin
      nid_exp = nid_flat[e*`MHN_NID_W+:`MHN_NID_W];
      txn_exp = txn_flat[e*`MHN_TXN_W+:`MHN_TXN_W];
    end else if (k == OwnerLost) begin
      nid_exp = 11'h200 + 11'(recorded_owner_flat[e*`MHN_CSLOT_W+:`MHN_CSLOT_W]);
      txn_exp = txn_flat[e*`MHN_TXN_W+:`MHN_TXN_W];
    end else if (k == Pull) begin
      nid_exp = data_target_nid_flat[e*`MHN_NID_W+:`MHN_NID_W];
      txn_exp = txn_flat[e*`MHN_TXN_W+:`MHN_TXN_W];
    end else if (k == LateAck || k == UnexpAck) begin
      nid_exp = data_target_nid_flat[e*`MHN_NID_W+:`MHN_NID_W];
      txn_exp = `MHN_TXN_W'(e);
      op_exp  = {2'b00, `MHN_RSP_COMP_ACK};
    end else begin
      nid_exp = data_target_nid_flat[e*`MHN_NID_W+:`MHN_NID_W];
      txn_exp = txn_flat[e*`MHN_TXN_W+:`MHN_TXN_W];
    end
    check(r[`MHN_FLT_NID] == nid_exp, $sformatf(
          "entry %0d class %0d: NID %h, expected %h", e, k, r[`MHN_FLT_NID], nid_exp));
    check(r[`MHN_FLT_TXN] == txn_exp, $sformatf("entry %0d class %0d: TXN", e, k));
    check(r[`MHN_FLT_OPCODE] == op_exp, $sformatf("entry %0d class %0d: opcode", e, k));
    logged[e][k] += int'(r[`MHN_FLT_REPEAT]) + 1;
    if (int'(r[`MHN_FLT_REPEAT]) > max_repeat) max_repeat = int'(r[`MHN_FLT_REPEAT]);
    records++;
  endfunction

  // The late CompAck's record follows the same rules for its entry's timeout, with REPEAT 0.
  int late_records = 0;

  function automatic void check_late_record(logic [`MHN_FLT_W-1:0] r);
    int e;
    bit pull;
    e = int'(compack_index);
    pull = pull_reg[e];
    check(r[`MHN_FLT_CLASS] == (pull ? `MHN_FC_PULL_TIMEOUT : `MHN_FC_COMPACK_TIMEOUT),
          $sformatf("late CompAck of entry %0d: class %0d", e, r[`MHN_FLT_CLASS]));
    check(r[`MHN_FLT_TRK] == TW'(e) && r[`MHN_FLT_TRKV] == 1'b1, "late CompAck: entry");
    check(r[`MHN_FLT_ADDR] == {addr_flat[e*`MHN_LINE_W+:`MHN_LINE_W], 6'd0}, "late CompAck: address");
    check(r[`MHN_FLT_OPCODE] == opcode_flat[e*`MHN_REQ_OP_W+:`MHN_REQ_OP_W], "late CompAck: opcode");
    check(r[`MHN_FLT_NID] == data_target_nid_flat[e*`MHN_NID_W+:`MHN_NID_W], "late CompAck: NID");
    check(r[`MHN_FLT_TXN] == txn_flat[e*`MHN_TXN_W+:`MHN_TXN_W], "late CompAck: TXN");
    check(r[`MHN_FLT_REPEAT] == '0, "late CompAck: REPEAT");
    late_records++;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      cyc <= cyc + 1;
      if (trk_flt_valid) check_record(trk_flt);
      if (late_ack_convert) check_late_record(late_ack_record);
    end
  end

  // DRIVERS
  // Inputs change at the falling edge. A late CompAck takes its entry's timeout to its own
  // record, which the testbench books as logged at once.
  task automatic clear_inputs();
    dirty_claim_set = '0;
    write_data_timeout_set = '0;
    compack_timeout_set = '0;
    pull_timeout_set = '0;
    unexpected_ack_set = '0;
    owner_lost_add_flat = '0;
    late_ack_convert = 1'b0;
  endtask

  task automatic raise(int e, int k, int n = 1);
    case (k)
      DirtyClaim: dirty_claim_set[e] = 1'b1;
      WriteData: write_data_timeout_set[e] = 1'b1;
      Compack: compack_timeout_set[e] = 1'b1;
      Pull: pull_timeout_set[e] = 1'b1;
      OwnerLost: owner_lost_add_flat[e*2+:2] = 2'(n);
      UnexpAck: unexpected_ack_set[e] = 1'b1;
      default: ;
    endcase
    raised[e][k] += n;
  endtask

  // A late CompAck is shown only for an entry whose timeout of its kind is pending or raised in the
  // same cycle, as the tracker's input stage shows it.
  task automatic late_ack(int e);
    int k;
    k = pull_reg[e] ? Pull : Compack;
    if (!(pull_reg[e] ? (pull_timeout_pending[e] || pull_timeout_set[e]) :
          (compack_timeout_pending[e] || compack_timeout_set[e])))
      return;
    late_ack_convert = 1'b1;
    compack_index = TW'(e);
    logged[e][k] += 1;
    raised[e][LateAck] += 1;
  endtask

  // The inputs set at the last falling edge are held for a clock edge first.
  task automatic drain();
    @(negedge clk);
    clear_inputs();
    repeat (DrainCycles) @(negedge clk);
  endtask

  task automatic check_totals(string phase);
    int bad;
    bad = 0;
    for (int e = 0; e < N; e++) begin
      for (int k = 0; k < ClassN; k++) begin
        if (raised[e][k] != logged[e][k]) begin
          bad++;
          if (bad < 10)
            $display(
                "%s: entry %0d class %0d raised %0d, logged %0d",
                phase,
                e,
                k,
                raised[e][k],
                logged[e][k]
            );
        end
      end
    end
    check(bad == 0, $sformatf("%s: %0d entry classes lost or gained faults", phase, bad));
    check(fault_pending == '0, $sformatf("%s: faults still pending", phase));
  endtask

  // TEST SEQUENCE
  initial begin
    int e;
    int k;

    for (int i = 0; i < N; i++)
    for (int j = 0; j < ClassN; j++) begin
      raised[i][j] = 0;
      logged[i][j] = 0;
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    valid_reg = '1;

    // 1. Two OWNER_LOST faults and a DIRTY_CLAIM of one entry in one cycle: the DIRTY_CLAIM is
    // logged first, then one OWNER_LOST record with REPEAT 1.
    $display("test 1: two faults of one class in one cycle");
    @(negedge clk);
    raise(5, OwnerLost, 2);
    raise(5, DirtyClaim);
    @(negedge clk);
    clear_inputs();
    @(posedge clk);
    #1
    check(
        trk_flt_valid && trk_flt[`MHN_FLT_CLASS] == `MHN_FC_DIRTY_CLAIM &&
             trk_flt[`MHN_FLT_REPEAT] == 3'd0,
        "DIRTY_CLAIM record first");
    @(posedge clk);
    #1
    check(
        trk_flt_valid && trk_flt[`MHN_FLT_CLASS] == `MHN_FC_OWNER_LOST &&
             trk_flt[`MHN_FLT_REPEAT] == 3'd1,
        "OWNER_LOST record with REPEAT 1");
    drain();
    check_totals("test 1");

    // 2. A fault raised while the entry's earlier faults wait behind other entries merges into
    // the same record.
    $display("test 2: a fault raised while the first waits");
    max_repeat = 0;
    @(negedge clk);
    for (int i = 0; i < 40; i++) raise(i, WriteData);
    raise(100, OwnerLost);
    @(negedge clk);
    clear_inputs();
    raise(100, OwnerLost);
    @(negedge clk);
    clear_inputs();
    drain();
    check(max_repeat >= 1, "the second OWNER_LOST rode on the first record");
    check_totals("test 2");

    // 3. A fault raised in the cycle its class is taken stays for a record of its own.
    $display("test 3: a fault raised as its class is taken");
    @(negedge clk);
    raise(9, Compack);
    @(negedge clk);
    clear_inputs();
    raise(9, Compack);
    @(negedge clk);
    clear_inputs();
    drain();
    check_totals("test 3");

    // 4. Late CompAcks: the timeout goes to the CompAck's record in the cycle it is raised or
    // later, and the entry logs QUARANTINED afterwards.
    $display("test 4: late CompAcks");
    @(negedge clk);
    pull_reg[20] = 1'b0;
    pull_reg[21] = 1'b1;
    raise(20, Compack);
    raise(21, Pull);
    late_ack(20);
    @(negedge clk);
    clear_inputs();
    late_ack(21);
    @(negedge clk);
    clear_inputs();
    drain();
    check_totals("test 4");

    // 4b. Unexpected CompAcks of two entries meet a DIRTY_CLAIM of one of them and a timeout of
    // the other in one cycle, and each is logged as UNEXP_RSP after the entry's other class.
    $display("test 4b: unexpected CompAcks with other faults");
    @(negedge clk);
    raise(30, UnexpAck);
    raise(30, DirtyClaim);
    raise(31, UnexpAck);
    raise(31, Compack);
    @(negedge clk);
    clear_inputs();
    drain();
    check_totals("test 4b");

    // 5. Every entry times out in one cycle.
    $display("test 5: every entry at once");
    @(negedge clk);
    for (int i = 0; i < N; i++) raise(i, i % 2 ? Compack : WriteData);
    @(negedge clk);
    clear_inputs();
    drain();
    check_totals("test 5");

    // 6. Random faults, some entries hot, with late CompAcks.
    $display("test 6: random faults");
    for (int c = 0; c < 20000; c++) begin
      @(negedge clk);
      clear_inputs();
      if ($urandom_range(99) < 40) begin
        e = $urandom_range(99) < 50 ? $urandom_range(7) : $urandom_range(N - 1);
        k = $urandom_range(OwnerLost);
        raise(e, k, k == OwnerLost ? $urandom_range(1, 2) : 1);
      end
      if ($urandom_range(99) < 2) begin
        e = $urandom_range(N - 1);
        if (raised[e][UnexpAck] == 0) raise(e, UnexpAck);
      end
      if ($urandom_range(99) < 5) late_ack($urandom_range(N - 1));
    end
    drain();
    check_totals("test 6");
    $display("%0d records, largest REPEAT %0d", records, max_repeat);
    check(late_records > 0, "no late CompAck record was checked");

    $display("%0d passed, %0d failed", pass_n, fail_n);
    $finish;
  end

  // The random run must not outlast its budget.
  initial begin
    #2_000_000;
    $display("FAIL: watchdog");
    $display("%0d passed, %0d failed", pass_n, fail_n + 1);
    $finish;
  end

endmodule
