// Cover points of the test plan, judged at the slice ports and the unit interfaces.

`include "mhn_defs.vh"

module mhn_cover_slice (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 s_req_flitv,
    input logic [               `MHN_REQ_W-1:0] s_req_flit,
    input logic                                 s_req_lcrdv,
    input logic                                 s_rsp_ack_flitv,
    input logic [               `MHN_RSP_W-1:0] s_rsp_ack_flit,
    input logic                                 s_rsp_ack_lcrdv,
    input logic                                 s_rsp_snp_flitv,
    input logic [               `MHN_RSP_W-1:0] s_rsp_snp_flit,
    input logic                                 s_rsp_snp_lcrdv,
    input logic                                 s_dat_flitv,
    input logic [               `MHN_DAT_W-1:0] s_dat_flit,
    input logic                                 s_dat_lcrdv,
    input logic                                 m_rsp_flitv,
    input logic [               `MHN_RSP_W-1:0] m_rsp_flit,
    input logic                                 m_rsp_lcrdv,
    input logic                                 m_snp_flitv,
    input logic [               `MHN_SNP_W-1:0] m_snp_flit,
    input logic                                 m_snp_lcrdv,
    input logic                                 m_dat_flitv,
    input logic [               `MHN_DAT_W-1:0] m_dat_flit,
    input logic                                 m_dat_lcrdv,
    input logic                                 m_axi_awvalid,
    input logic                                 m_axi_awready,
    input logic [            `MHN_AXI_ID_W-1:0] m_axi_awid,
    input logic [                `MHN_PA_W-1:0] m_axi_awaddr,
    input logic                                 m_axi_wvalid,
    input logic                                 m_axi_wready,
    input logic [                `MHN_BE_W-1:0] m_axi_wstrb,
    input logic                                 m_axi_wlast,
    input logic [            `MHN_POISON_W-1:0] m_axi_wuser,
    input logic                                 m_axi_bvalid,
    input logic                                 m_axi_bready,
    input logic [            `MHN_AXI_ID_W-1:0] m_axi_bid,
    input logic [                          1:0] m_axi_bresp,
    input logic                                 m_axi_arvalid,
    input logic                                 m_axi_arready,
    input logic [            `MHN_AXI_ID_W-1:0] m_axi_arid,
    input logic [                `MHN_PA_W-1:0] m_axi_araddr,
    input logic                                 m_axi_rvalid,
    input logic                                 m_axi_rready,
    input logic [            `MHN_AXI_ID_W-1:0] m_axi_rid,
    input logic                                 m_axi_rlast,
    input logic [            `MHN_POISON_W-1:0] m_axi_ruser,
    input logic                                 s_apb_psel,
    input logic                                 s_apb_penable,
    input logic                                 s_apb_pwrite,
    input logic                                 s_apb_pready,
    input logic [          `MHN_APB_ADDR_W-1:0] s_apb_paddr,
    input logic                                 ing_req_valid,
    input logic                                 trk_req_retry,
    input logic [                `MHN_TRK_W:0] trk_free_count,
    input logic [                          1:0] ing_pcrd_reserve,
    input logic                                 at_slot_avail,
    input logic                                 sf_init_done,
    input logic                                 sf_pz_valid,
    input logic [              `MHN_LINE_W-1:0] sf_pz_addr,
    input logic                                 trk_pz_ready,
    input logic                                 trk_mw_valid,
    input logic [               `MHN_TRK_W-1:0] trk_mw_trk,
    input logic [              `MHN_LINE_W-1:0] trk_mw_addr,
    input logic                                 mi_mw_done_valid,
    input logic [               `MHN_TRK_W-1:0] mi_mw_done_trk,
    input logic                                 mi_mw_done_cancelled,
    input logic [           `MHN_FLT_PORTS-1:0] flt_valid,
    input logic [`MHN_FLT_PORTS*`MHN_FLT_W-1:0] flt,
    input logic [              `MHN_SLOT_N-1:0] er_quarantined,
    input logic                                 er_rel_valid
);

  typedef logic [`MHN_LINE_W-1:0] line_t;
  typedef logic [`MHN_NID_W+`MHN_TXN_W-1:0] key_t;  // {node, TxnID}
  typedef logic [`MHN_NID_W+`MHN_LINE_W-1:0] node_line_t;

  localparam int SetLsb = 3;  // PA[20:9] within the line address
  localparam int SetW = `MHN_SF_SET_W;

  // POINTS
  typedef enum int {
    CORNER_ROMI_DIRTY,
    CORNER_BACKINV_WB,
    CORNER_STASH_DECLINE,
    CORNER_MRU_AFTER_SNOOP,
    CORNER_CSP_POISON,
    MEET_SAME_LINE,
    MEET_SAME_SET,
    MEET_GRANT_THEN_REQUEST,
    MEET_COMPACK_FIRST,
    MEET_FWD_ANSWER_FIRST,
    MEET_COPYBACK_SNOOPED,
    MEET_ROMI_THEN_READ,
    MEET_DISCARD_POSTED,
    MEET_READ_POSTED,
    MEET_READ_POSTED_PARTIAL,
    MEET_TWO_POSTED,
    MEET_COLLAPSE,
    MEET_PERSIST_POSTED,
    MEET_WRITE_ERROR_LATER,
    MEET_STASH_LATER,
    MEET_QUARANTINE_OPEN,
    MEET_QUARANTINED_REQUEST,
    MEET_SWEEP_SAME_SET,
    MEET_REGISTER_TRAFFIC,
    MEET_DBID_THEN_COMP,
    MEET_COMP_THEN_PERSIST,
    MEET_STASH_DONE,
    QUEUE_REQ_IN_FULL,
    QUEUE_REQ_IN_EMPTY,
    QUEUE_ACK_IN_FULL,
    QUEUE_ACK_IN_EMPTY,
    QUEUE_SNPRSP_IN_FULL,
    QUEUE_SNPRSP_IN_EMPTY,
    QUEUE_DAT_IN_FULL,
    QUEUE_DAT_IN_EMPTY,
    CREDIT_RSP_OUT_NONE,
    CREDIT_RSP_OUT_MAX,
    CREDIT_SNP_OUT_NONE,
    CREDIT_SNP_OUT_MAX,
    CREDIT_DAT_OUT_NONE,
    CREDIT_DAT_OUT_MAX,
    TRACKER_FULL,
    TRACKER_EMPTY,
    PCRD_FULL,
    PCRD_EMPTY,
    OPERAND_SLOTS_FULL,
    AXI_READ_IDS_FULL,
    AXI_READ_IDS_EMPTY,
    AXI_WRITE_IDS_FULL,
    AXI_WRITE_IDS_EMPTY,
    CHAIN_AT_CAP,
    RESET_OPEN_REQUESTS,
    RESET_OPEN_AXI,
    RESET_OPEN_SNOOPS,
    RELEASE_OPEN_REQUESTS,
    POINT_N
  } point_e;

  bit [POINT_N-1:0] hit;  // two-state, so no point shows before the first sample
  bit [`MHN_FC_N-1:0] fault_hit;

  // OPEN REQUESTS
  line_t req_line[key_t];
  logic [`MHN_REQ_OP_W-1:0] req_op[key_t];
  logic dbid_sent[key_t];
  int unsigned line_open[line_t];
  int unsigned set_open[logic [SetW-1:0]];
  int unsigned romi_open[line_t];
  int unsigned read_shared_open[line_t];
  int unsigned stash_open[line_t];
  int unsigned persist_open[line_t];
  int unsigned copyback_open[node_line_t];
  int unsigned read_unique_open[node_line_t];  // MakeReadUnique
  int unsigned open_total;

  // SNOOPS, keyed by their TxnID
  line_t snp_line[logic [`MHN_TXN_W-1:0]];
  logic snp_stash[logic [`MHN_TXN_W-1:0]];
  logic snp_dndp[logic [`MHN_TXN_W-1:0]];
  logic fwd_open[logic [`MHN_TXN_W-1:0]];
  logic fwd_answered[logic [`MHN_TXN_W-1:0]];
  logic fwd_acked[logic [`MHN_TXN_W-1:0]];
  key_t fwd_request[logic [`MHN_TXN_W-1:0]];
  logic snoop_out[node_line_t];
  logic backinv_out[node_line_t];

  // GRANTS AND COPIES HELD
  line_t ack_wait_line[key_t];
  int unsigned ack_wait[line_t];
  logic copy_held[node_line_t];
  logic snooped_away[node_line_t];

  // POSTED AND AXI WRITES
  line_t post_line[int unsigned];
  int unsigned post_open[line_t];
  line_t aw_line[int unsigned];
  logic aw_partial[int unsigned];
  int unsigned aw_order[$];
  line_t ar_line[int unsigned];
  int unsigned reads_out;
  int unsigned writes_out;

  // CREDITS
  int unsigned req_in_credits;
  int unsigned ack_in_credits;
  int unsigned snprsp_in_credits;
  int unsigned dat_in_credits;
  int unsigned rsp_out_credits;
  int unsigned snp_out_credits;
  int unsigned dat_out_credits;
  logic tracker_used;
  logic pcrd_used;
  logic [`MHN_SLOT_N-1:0] quarantined_last;
  // Two-state, so both start clear. Nothing before the first reset counts,
  // because the inputs hold random values until then.
  bit   rst_n_last;
  bit   reset_seen;

  function automatic bit is_read(input logic [`MHN_REQ_OP_W-1:0] op);
    return op inside {`MHN_OP_READ_NO_SNP, `MHN_OP_READ_ONCE, `MHN_OP_READ_ONCE_CLEAN_INV,
                      `MHN_OP_READ_ONCE_MAKE_INV, `MHN_OP_READ_CLEAN,
                      `MHN_OP_READ_NOT_SHARED_DIRTY, `MHN_OP_READ_SHARED, `MHN_OP_READ_UNIQUE,
                      `MHN_OP_READ_PREFER_UNIQUE, `MHN_OP_MAKE_READ_UNIQUE};
  endfunction

  function automatic bit is_copyback(input logic [`MHN_REQ_OP_W-1:0] op);
    return op inside {`MHN_OP_WRITE_BACK_PTL, `MHN_OP_WRITE_BACK_FULL, `MHN_OP_WRITE_CLEAN_FULL,
                      `MHN_OP_WRITE_EVICT_FULL, `MHN_OP_WRITE_EVICT_OR_EVICT};
  endfunction

  function automatic bit is_stash(input logic [`MHN_REQ_OP_W-1:0] op);
    return op inside {`MHN_OP_STASH_ONCE_SHARED, `MHN_OP_STASH_ONCE_UNIQUE,
                      `MHN_OP_STASH_ONCE_SEP_SHARED, `MHN_OP_STASH_ONCE_SEP_UNIQUE,
                      `MHN_OP_WRITE_UNIQUE_PTL_STASH, `MHN_OP_WRITE_UNIQUE_FULL_STASH};
  endfunction

  function automatic bit is_persist(input logic [`MHN_REQ_OP_W-1:0] op);
    return op inside {`MHN_OP_CLEAN_SHARED_PERSIST, `MHN_OP_CLEAN_SHARED_PERSIST_SEP};
  endfunction

  function automatic bit is_invalidating(input logic [`MHN_SNP_OP_W-1:0] op);
    return op inside {`MHN_SNP_UNIQUE, `MHN_SNP_CLEAN_INVALID, `MHN_SNP_MAKE_INVALID,
                      `MHN_SNP_UNIQUE_FWD, `MHN_SNP_UNIQUE_STASH, `MHN_SNP_MAKE_INVALID_STASH};
  endfunction

  function automatic bit is_fwd(input logic [`MHN_SNP_OP_W-1:0] op);
    return op inside {`MHN_SNP_SHARED_FWD, `MHN_SNP_CLEAN_FWD, `MHN_SNP_ONCE_FWD,
                      `MHN_SNP_NOT_SHARED_DIRTY_FWD, `MHN_SNP_PREFER_UNIQUE_FWD,
                      `MHN_SNP_UNIQUE_FWD};
  endfunction

  // A request leaves the table at its last answer from the slice, or at
  // the owner's answer to the forwarding snoop that served it.
  task automatic close_request(input key_t key);
    line_t line;
    logic [`MHN_REQ_OP_W-1:0] op;
    if (!req_line.exists(key)) return;
    line = req_line[key];
    op   = req_op[key];
    line_open[line]--;
    set_open[line[SetLsb+:SetW]]--;
    open_total--;
    if (op == `MHN_OP_READ_ONCE_MAKE_INV) romi_open[line]--;
    if (op == `MHN_OP_READ_SHARED) read_shared_open[line]--;
    if (is_stash(op)) stash_open[line]--;
    if (is_persist(op)) persist_open[line]--;
    if (is_copyback(op)) copyback_open[{key[`MHN_NID_W+`MHN_TXN_W-1:`MHN_TXN_W], line}]--;
    if (op == `MHN_OP_MAKE_READ_UNIQUE) read_unique_open[{key[`MHN_NID_W+`MHN_TXN_W-1:`MHN_TXN_W], line}]--;
    req_line.delete(key);
    req_op.delete(key);
    if (dbid_sent.exists(key)) dbid_sent.delete(key);
  endtask

  function automatic int unsigned get_count(input int unsigned table_value, input bit present);
    return present ? table_value : 0;
  endfunction

  always @(posedge clk) begin
    logic [`MHN_REQ_OP_W-1:0] op;
    logic [`MHN_NID_W-1:0] node;
    logic [`MHN_TXN_W-1:0] txn;
    line_t line;
    key_t key;
    int unsigned port;
    int unsigned id;
    logic [`MHN_FC_W-1:0] fault_class;
    logic [2:0] rsp_fwd_state;  // DataPull in bit 0

    hit       = '0;
    fault_hit = '0;

    // RESETS IN MID-TRAFFIC
    if (!rst_n && rst_n_last && reset_seen) begin
      hit[RESET_OPEN_REQUESTS] = open_total != 0;
      hit[RESET_OPEN_AXI]      = reads_out != 0 || writes_out != 0;
      foreach (snoop_out[i]) if (snoop_out[i]) hit[RESET_OPEN_SNOOPS] = 1'b1;
    end
    rst_n_last = rst_n;

    if (!rst_n) begin
      reset_seen = 1'b1;
      req_line.delete();
      req_op.delete();
      dbid_sent.delete();
      line_open.delete();
      set_open.delete();
      romi_open.delete();
      read_shared_open.delete();
      stash_open.delete();
      persist_open.delete();
      copyback_open.delete();
      read_unique_open.delete();
      snoop_out.delete();
      backinv_out.delete();
      snp_line.delete();
      snp_stash.delete();
      snp_dndp.delete();
      fwd_open.delete();
      fwd_answered.delete();
      fwd_acked.delete();
      fwd_request.delete();
      ack_wait_line.delete();
      ack_wait.delete();
      copy_held.delete();
      snooped_away.delete();
      post_line.delete();
      post_open.delete();
      aw_line.delete();
      aw_partial.delete();
      aw_order.delete();
      ar_line.delete();
      open_total        = 0;
      reads_out         = 0;
      writes_out        = 0;
      req_in_credits    = 0;
      ack_in_credits    = 0;
      snprsp_in_credits = 0;
      dat_in_credits    = 0;
      rsp_out_credits   = 0;
      snp_out_credits   = 0;
      dat_out_credits   = 0;
      tracker_used      = 1'b0;
      pcrd_used         = 1'b0;
      quarantined_last  = '0;
    end else if (reset_seen) begin
      // REQUEST ARRIVAL
      if (s_req_flitv) begin
        op   = s_req_flit[`MHN_REQ_OPCODE];
        node = s_req_flit[`MHN_REQ_SRC];
        line = s_req_flit[`MHN_REQ_ADDR] >> 6;
        key  = {node, s_req_flit[`MHN_REQ_TXN]};
        hit[MEET_SAME_LINE] = line_open.exists(line) && line_open[line] != 0;
        hit[MEET_SAME_SET] = set_open.exists(line[SetLsb+:SetW]) &&
            set_open[line[SetLsb+:SetW]] > get_count(line_open[line], line_open.exists(line));
        hit[MEET_GRANT_THEN_REQUEST] = ack_wait.exists(line) && ack_wait[line] != 0;
        hit[MEET_ROMI_THEN_READ] = is_read(op) && romi_open.exists(line) && romi_open[line] != 0;
        hit[MEET_DISCARD_POSTED] = (op == `MHN_OP_MAKE_INVALID || op == `MHN_OP_MAKE_UNIQUE) &&
            post_open.exists(line) && post_open[line] != 0;
        hit[MEET_READ_POSTED] = is_read(op) && post_open.exists(line) && post_open[line] != 0;
        foreach (aw_line[i]) begin
          if (aw_line[i] == line && aw_partial[i] && is_read(op)) hit[MEET_READ_POSTED_PARTIAL] = 1'b1;
        end
        hit[MEET_PERSIST_POSTED] = is_persist(op) && post_open.exists(line) && post_open[line] != 0;
        hit[MEET_STASH_LATER] = stash_open.exists(line) && stash_open[line] != 0;
        if (is_copyback(op) && snoop_out.exists({node, line}) && snoop_out[{node, line}]) begin
          if (backinv_out[{node, line}]) hit[CORNER_BACKINV_WB] = 1'b1;
          else hit[MEET_COPYBACK_SNOOPED] = 1'b1;
        end
        hit[CORNER_MRU_AFTER_SNOOP] = op == `MHN_OP_MAKE_READ_UNIQUE &&
            snooped_away.exists({node, line}) && snooped_away[{node, line}];
        if (snooped_away.exists({node, line})) snooped_away.delete({node, line});

        if (req_line.exists(key)) close_request(key);
        req_line[key] = line;
        req_op[key]   = op;
        line_open[line]               = get_count(line_open[line], line_open.exists(line)) + 1;
        set_open[line[SetLsb+:SetW]] = get_count(set_open[line[SetLsb+:SetW]],
                                                 set_open.exists(line[SetLsb+:SetW])) + 1;
        open_total++;
        if (op == `MHN_OP_READ_ONCE_MAKE_INV)
          romi_open[line] = get_count(romi_open[line], romi_open.exists(line)) + 1;
        if (op == `MHN_OP_READ_SHARED)
          read_shared_open[line] = get_count(read_shared_open[line], read_shared_open.exists(line)) + 1;
        if (is_stash(op)) stash_open[line] = get_count(stash_open[line], stash_open.exists(line)) + 1;
        if (is_persist(op))
          persist_open[line] = get_count(persist_open[line], persist_open.exists(line)) + 1;
        if (is_copyback(op))
          copyback_open[{node, line}] = get_count(copyback_open[{node, line}],
                                                  copyback_open.exists({node, line})) + 1;
        if (op == `MHN_OP_MAKE_READ_UNIQUE)
          read_unique_open[{node, line}] = get_count(read_unique_open[{node, line}],
                                                     read_unique_open.exists({node, line})) + 1;
      end

      // SNOOPS SENT
      if (m_snp_flitv) begin
        txn  = m_snp_flit[`MHN_SNP_TXN];
        node = m_snp_flit[`MHN_SNP_TGT];
        line = m_snp_flit[`MHN_SNP_ADDR];
        op   = m_snp_flit[`MHN_SNP_OPCODE];
        // A snoop of a line on which no request but the target's own
        // copy-backs is open comes from a back-invalidation
        backinv_out[{node, line}] = op == `MHN_SNP_CLEAN_INVALID &&
            get_count(line_open[line], line_open.exists(line)) ==
            get_count(copyback_open[{node, line}], copyback_open.exists({node, line}));
        snoop_out[{node, line}] = 1'b1;
        if (copyback_open.exists({node, line}) && copyback_open[{node, line}] != 0) begin
          if (backinv_out[{node, line}]) hit[CORNER_BACKINV_WB] = 1'b1;
          else hit[MEET_COPYBACK_SNOOPED] = 1'b1;
        end
        snp_line[txn]  = line;
        snp_stash[txn] = op inside {`MHN_SNP_UNIQUE_STASH, `MHN_SNP_MAKE_INVALID_STASH,
                                    `MHN_SNP_STASH_UNIQUE, `MHN_SNP_STASH_SHARED};
        snp_dndp[txn]  = m_snp_flit[`MHN_SNP_DNDP];
        if (is_invalidating(op[`MHN_SNP_OP_W-1:0]) && copy_held.exists({node, line})) begin
          copy_held.delete({node, line});
          snooped_away[{node, line}] = 1'b1;
          if (read_unique_open.exists({node, line}) && read_unique_open[{node, line}] != 0)
            hit[CORNER_MRU_AFTER_SNOOP] = 1'b1;
        end
        if (is_fwd(op[`MHN_SNP_OP_W-1:0])) begin
          fwd_open[txn]     = 1'b1;
          fwd_answered[txn] = 1'b0;
          fwd_acked[txn]    = 1'b0;
          fwd_request[txn]  = {m_snp_flit[`MHN_SNP_FWDNID], m_snp_flit[`MHN_SNP_FWDTXN]};
        end
      end

      // SNOOP ANSWERS
      if (s_rsp_snp_flitv) begin
        txn           = s_rsp_snp_flit[`MHN_RSP_TXN];
        op            = s_rsp_snp_flit[`MHN_RSP_OPCODE];
        rsp_fwd_state = s_rsp_snp_flit[`MHN_RSP_FWDSTATE];
        if (snp_line.exists(txn)) snoop_out[{s_rsp_snp_flit[`MHN_RSP_SRC], snp_line[txn]}] = 1'b0;
        if (snp_line.exists(txn) && snp_stash[txn] && !snp_dndp[txn] &&
            op == `MHN_RSP_SNP_RESP && !rsp_fwd_state[0]) begin
          hit[CORNER_STASH_DECLINE] = 1'b1;
        end
        if (op == `MHN_RSP_SNP_RESP_FWDED && fwd_open.exists(txn) && fwd_open[txn]) begin
          if (fwd_acked[txn]) hit[MEET_COMPACK_FIRST] = 1'b1;
          fwd_answered[txn] = 1'b1;
          close_request(fwd_request[txn]);
        end
      end

      // SNOOP DATA
      if (s_dat_flitv) begin
        txn = s_dat_flit[`MHN_DAT_TXN];
        op  = s_dat_flit[`MHN_DAT_OPCODE];
        if (snp_line.exists(txn) && op inside {`MHN_DAT_SNP_RESP_DATA, `MHN_DAT_SNP_RESP_DATA_PTL,
                                                `MHN_DAT_SNP_RESP_DATA_FWDED}) begin
          line = snp_line[txn];
          snoop_out[{s_dat_flit[`MHN_DAT_SRC], line}] = 1'b0;
          if (s_dat_flit[`MHN_DAT_RESP] >= `MHN_ST_I_PD && romi_open.exists(line) &&
              romi_open[line] != 0 && read_shared_open.exists(line) && read_shared_open[line] != 0)
            hit[CORNER_ROMI_DIRTY] = 1'b1;
          if (s_dat_flit[`MHN_DAT_POISON] != 0 && persist_open.exists(line) && persist_open[line] != 0)
            hit[CORNER_CSP_POISON] = 1'b1;
        end
        if (op == `MHN_DAT_SNP_RESP_DATA_FWDED && fwd_open.exists(txn) && fwd_open[txn]) begin
          if (fwd_acked[txn] && !fwd_answered[txn]) hit[MEET_COMPACK_FIRST] = 1'b1;
          fwd_answered[txn] = 1'b1;
          close_request(fwd_request[txn]);
        end
      end

      // COMPACK
      if (s_rsp_ack_flitv && s_rsp_ack_flit[`MHN_RSP_OPCODE] == `MHN_RSP_COMP_ACK) begin
        txn = s_rsp_ack_flit[`MHN_RSP_TXN];
        key = {s_rsp_ack_flit[`MHN_RSP_SRC], txn};
        if (fwd_open.exists(txn) && fwd_open[txn] && !fwd_acked[txn]) begin
          if (fwd_answered[txn]) hit[MEET_FWD_ANSWER_FIRST] = 1'b1;
          fwd_acked[txn] = 1'b1;
        end
        if (ack_wait_line.exists(key)) begin
          ack_wait[ack_wait_line[key]]--;
          ack_wait_line.delete(key);
        end
      end

      // ANSWERS TO REQUESTERS
      if (m_rsp_flitv) begin
        op  = m_rsp_flit[`MHN_RSP_OPCODE];
        key = {m_rsp_flit[`MHN_RSP_TGT], m_rsp_flit[`MHN_RSP_TXN]};
        case (op)
          `MHN_RSP_DBID_RESP: if (req_line.exists(key)) dbid_sent[key] = 1'b1;
          `MHN_RSP_COMP: begin
            hit[MEET_DBID_THEN_COMP] = dbid_sent.exists(key);
            close_request(key);
          end
          `MHN_RSP_RETRY_ACK: close_request(key);
          `MHN_RSP_COMP_DBID_RESP: close_request(key);
          `MHN_RSP_PERSIST: hit[MEET_COMP_THEN_PERSIST] = !req_line.exists(key);
          `MHN_RSP_STASH_DONE: hit[MEET_STASH_DONE] = 1'b1;
          default: ;
        endcase
      end

      // DATA TO REQUESTERS
      if (m_dat_flitv && m_dat_flit[`MHN_DAT_OPCODE] == `MHN_DAT_COMP_DATA) begin
        key = {m_dat_flit[`MHN_DAT_TGT], m_dat_flit[`MHN_DAT_TXN]};
        if (req_line.exists(key)) begin
          line = req_line[key];
          if (m_dat_flit[`MHN_DAT_RESP] != `MHN_ST_I)
            copy_held[{m_dat_flit[`MHN_DAT_TGT], line}] = 1'b1;
          if (!ack_wait_line.exists({m_dat_flit[`MHN_DAT_TGT], m_dat_flit[`MHN_DAT_DBID]})) begin
            ack_wait_line[{m_dat_flit[`MHN_DAT_TGT], m_dat_flit[`MHN_DAT_DBID]}] = line;
            ack_wait[line] = get_count(ack_wait[line], ack_wait.exists(line)) + 1;
          end
          close_request(key);
        end
      end

      // POSTED WRITES
      if (trk_mw_valid) begin
        hit[MEET_TWO_POSTED] = post_open.exists(trk_mw_addr) && post_open[trk_mw_addr] != 0;
        post_line[trk_mw_trk] = trk_mw_addr;
        post_open[trk_mw_addr] = get_count(post_open[trk_mw_addr], post_open.exists(trk_mw_addr)) + 1;
      end
      if (mi_mw_done_valid && post_line.exists(mi_mw_done_trk)) begin
        hit[MEET_COLLAPSE] = mi_mw_done_cancelled;
        post_open[post_line[mi_mw_done_trk]]--;
        post_line.delete(mi_mw_done_trk);
      end

      // AXI
      if (m_axi_awvalid && m_axi_awready) begin
        aw_line[m_axi_awid]    = m_axi_awaddr >> 6;
        aw_partial[m_axi_awid] = 1'b0;
        aw_order.push_back(m_axi_awid);
        writes_out++;
      end
      if (m_axi_wvalid && m_axi_wready && aw_order.size() != 0) begin
        id = aw_order[0];
        if (m_axi_wstrb != '1) aw_partial[id] = 1'b1;
        if (m_axi_wuser != 0 && persist_open.exists(aw_line[id]) && persist_open[aw_line[id]] != 0)
          hit[CORNER_CSP_POISON] = 1'b1;
        if (m_axi_wlast) void'(aw_order.pop_front());
      end
      if (m_axi_bvalid && m_axi_bready && aw_line.exists(m_axi_bid)) begin
        line = aw_line[m_axi_bid];
        hit[MEET_WRITE_ERROR_LATER] = m_axi_bresp[1] && post_open.exists(line) && post_open[line] > 1;
        aw_line.delete(m_axi_bid);
        aw_partial.delete(m_axi_bid);
        writes_out--;
      end
      if (m_axi_arvalid && m_axi_arready) begin
        ar_line[m_axi_arid] = m_axi_araddr >> 6;
        reads_out++;
      end
      if (m_axi_rvalid && m_axi_rready && ar_line.exists(m_axi_rid)) begin
        line = ar_line[m_axi_rid];
        if (m_axi_ruser != 0 && persist_open.exists(line) && persist_open[line] != 0)
          hit[CORNER_CSP_POISON] = 1'b1;
        if (m_axi_rlast) begin
          ar_line.delete(m_axi_rid);
          reads_out--;
        end
      end
      hit[AXI_READ_IDS_FULL]   = reads_out == `MHN_AXI_ID_N;
      hit[AXI_WRITE_IDS_FULL]  = writes_out == `MHN_AXI_ID_N;
      hit[AXI_READ_IDS_EMPTY]  = reads_out == 0 && m_axi_rvalid && m_axi_rready && m_axi_rlast;
      hit[AXI_WRITE_IDS_EMPTY] = writes_out == 0 && m_axi_bvalid && m_axi_bready;

      // LINK CREDITS
      req_in_credits    = req_in_credits + s_req_lcrdv - s_req_flitv;
      ack_in_credits    = ack_in_credits + s_rsp_ack_lcrdv - s_rsp_ack_flitv;
      snprsp_in_credits = snprsp_in_credits + s_rsp_snp_lcrdv - s_rsp_snp_flitv;
      dat_in_credits    = dat_in_credits + s_dat_lcrdv - s_dat_flitv;
      rsp_out_credits   = rsp_out_credits + m_rsp_lcrdv - m_rsp_flitv;
      snp_out_credits   = snp_out_credits + m_snp_lcrdv - m_snp_flitv;
      dat_out_credits   = dat_out_credits + m_dat_lcrdv - m_dat_flitv;
      if (sf_init_done) begin
        hit[QUEUE_REQ_IN_FULL]     = req_in_credits == 0 && s_req_flitv;
        hit[QUEUE_REQ_IN_EMPTY]    = req_in_credits == `MHN_REQ_IN_CRD && s_req_lcrdv;
        hit[QUEUE_ACK_IN_FULL]     = ack_in_credits == 0 && s_rsp_ack_flitv;
        hit[QUEUE_ACK_IN_EMPTY]    = ack_in_credits == `MHN_ACK_IN_CRD && s_rsp_ack_lcrdv;
        hit[QUEUE_SNPRSP_IN_FULL]  = snprsp_in_credits == 0 && s_rsp_snp_flitv;
        hit[QUEUE_SNPRSP_IN_EMPTY] = snprsp_in_credits == `MHN_SNPRSP_IN_CRD && s_rsp_snp_lcrdv;
        hit[QUEUE_DAT_IN_FULL]     = dat_in_credits == 0 && s_dat_flitv;
        hit[QUEUE_DAT_IN_EMPTY]    = dat_in_credits == `MHN_DAT_IN_CRD && s_dat_lcrdv;
      end
      hit[CREDIT_RSP_OUT_NONE] = rsp_out_credits == 0 && m_rsp_flitv;
      hit[CREDIT_RSP_OUT_MAX]  = rsp_out_credits == `MHN_OUT_CRD_MAX;
      hit[CREDIT_SNP_OUT_NONE] = snp_out_credits == 0 && m_snp_flitv;
      hit[CREDIT_SNP_OUT_MAX]  = snp_out_credits == `MHN_OUT_CRD_MAX;
      hit[CREDIT_DAT_OUT_NONE] = dat_out_credits == 0 && m_dat_flitv;
      hit[CREDIT_DAT_OUT_MAX]  = dat_out_credits == `MHN_OUT_CRD_MAX;

      // TRACKER, PROTOCOL CREDITS AND OPERAND SLOTS
      if (trk_free_count != `MHN_TRK_N) tracker_used = 1'b1;
      if (ing_pcrd_reserve != 0) pcrd_used = 1'b1;
      hit[TRACKER_FULL]       = trk_free_count == 0;
      hit[TRACKER_EMPTY]      = trk_free_count == `MHN_TRK_N && tracker_used;
      hit[PCRD_FULL]          = ing_pcrd_reserve == `MHN_PCRD_MAX;
      hit[PCRD_EMPTY]         = ing_pcrd_reserve == 0 && pcrd_used;
      hit[OPERAND_SLOTS_FULL] = !at_slot_avail;

      // A retry with entries to spare beyond the reserve is the chain cap's
      hit[CHAIN_AT_CAP] = ing_req_valid && trk_req_retry &&
          trk_free_count > `MHN_TRK_BI_RESERVE + ing_pcrd_reserve;

      // QUARANTINE, RELEASE AND REGISTERS
      hit[MEET_QUARANTINE_OPEN] = (er_quarantined & ~quarantined_last) != 0 && open_total != 0;
      quarantined_last = er_quarantined;
      hit[RELEASE_OPEN_REQUESTS] = er_rel_valid && open_total != 0;
      hit[MEET_SWEEP_SAME_SET] = sf_pz_valid && trk_pz_ready &&
          set_open.exists(sf_pz_addr[SetLsb+:SetW]) && set_open[sf_pz_addr[SetLsb+:SetW]] != 0;
      hit[MEET_REGISTER_TRAFFIC] = s_apb_psel && s_apb_penable && s_apb_pwrite && s_apb_pready &&
          open_total != 0 &&
          (s_apb_paddr inside {[`MHN_REG_SNP_TIMEOUT : `MHN_REG_CREDIT_TIMEOUT]} ||
           s_apb_paddr[11:7] == (`MHN_REG_NODE >> 7));

      // FAULT CLASSES
      for (port = 0; port < `MHN_FLT_PORTS; port++) begin
        if (flt_valid[port]) begin
          fault_class = flt[port*`MHN_FLT_W+:`MHN_FC_W];
          fault_hit[fault_class] = 1'b1;
          if (port == `MHN_FLT_PORT_ING && fault_class == `MHN_FC_QUARANTINED)
            hit[MEET_QUARANTINED_REQUEST] = 1'b1;
        end
      end
      // The QUARANTINE record is the error unit's own, so it is seen as the slot entering quarantine.
      if (hit[MEET_QUARANTINE_OPEN] || (er_quarantined & ~quarantined_last) != 0)
        fault_hit[`MHN_FC_QUARANTINE] = 1'b1;
    end
  end

  // COVER POINTS
  default clocking cb @(posedge clk);
  endclocking

  c_corner_romi_dirty : cover property (hit[CORNER_ROMI_DIRTY]);
  c_corner_backinv_wb : cover property (hit[CORNER_BACKINV_WB]);
  c_corner_stash_decline : cover property (hit[CORNER_STASH_DECLINE]);
  c_corner_mru_after_snoop : cover property (hit[CORNER_MRU_AFTER_SNOOP]);
  c_corner_csp_poison : cover property (hit[CORNER_CSP_POISON]);
  c_meet_same_line : cover property (hit[MEET_SAME_LINE]);
  c_meet_same_set : cover property (hit[MEET_SAME_SET]);
  c_meet_grant_then_request : cover property (hit[MEET_GRANT_THEN_REQUEST]);
  c_meet_compack_first : cover property (hit[MEET_COMPACK_FIRST]);
  c_meet_fwd_answer_first : cover property (hit[MEET_FWD_ANSWER_FIRST]);
  c_meet_copyback_snooped : cover property (hit[MEET_COPYBACK_SNOOPED]);
  c_meet_romi_then_read : cover property (hit[MEET_ROMI_THEN_READ]);
  c_meet_discard_posted : cover property (hit[MEET_DISCARD_POSTED]);
  c_meet_read_posted : cover property (hit[MEET_READ_POSTED]);
  c_meet_read_posted_partial : cover property (hit[MEET_READ_POSTED_PARTIAL]);
  c_meet_two_posted : cover property (hit[MEET_TWO_POSTED]);
  c_meet_collapse : cover property (hit[MEET_COLLAPSE]);
  c_meet_persist_posted : cover property (hit[MEET_PERSIST_POSTED]);
  c_meet_write_error_later : cover property (hit[MEET_WRITE_ERROR_LATER]);
  c_meet_stash_later : cover property (hit[MEET_STASH_LATER]);
  c_meet_quarantine_open : cover property (hit[MEET_QUARANTINE_OPEN]);
  c_meet_quarantined_request : cover property (hit[MEET_QUARANTINED_REQUEST]);
  c_meet_sweep_same_set : cover property (hit[MEET_SWEEP_SAME_SET]);
  c_meet_register_traffic : cover property (hit[MEET_REGISTER_TRAFFIC]);
  c_meet_dbid_then_comp : cover property (hit[MEET_DBID_THEN_COMP]);
  c_meet_comp_then_persist : cover property (hit[MEET_COMP_THEN_PERSIST]);
  c_meet_stash_done : cover property (hit[MEET_STASH_DONE]);
  c_queue_req_in_full : cover property (hit[QUEUE_REQ_IN_FULL]);
  c_queue_req_in_empty : cover property (hit[QUEUE_REQ_IN_EMPTY]);
  c_queue_ack_in_full : cover property (hit[QUEUE_ACK_IN_FULL]);
  c_queue_ack_in_empty : cover property (hit[QUEUE_ACK_IN_EMPTY]);
  c_queue_snprsp_in_full : cover property (hit[QUEUE_SNPRSP_IN_FULL]);
  c_queue_snprsp_in_empty : cover property (hit[QUEUE_SNPRSP_IN_EMPTY]);
  c_queue_dat_in_full : cover property (hit[QUEUE_DAT_IN_FULL]);
  c_queue_dat_in_empty : cover property (hit[QUEUE_DAT_IN_EMPTY]);
  c_credit_rsp_out_none : cover property (hit[CREDIT_RSP_OUT_NONE]);
  c_credit_rsp_out_max : cover property (hit[CREDIT_RSP_OUT_MAX]);
  c_credit_snp_out_none : cover property (hit[CREDIT_SNP_OUT_NONE]);
  c_credit_snp_out_max : cover property (hit[CREDIT_SNP_OUT_MAX]);
  c_credit_dat_out_none : cover property (hit[CREDIT_DAT_OUT_NONE]);
  c_credit_dat_out_max : cover property (hit[CREDIT_DAT_OUT_MAX]);
  c_tracker_full : cover property (hit[TRACKER_FULL]);
  c_tracker_empty : cover property (hit[TRACKER_EMPTY]);
  c_pcrd_full : cover property (hit[PCRD_FULL]);
  c_pcrd_empty : cover property (hit[PCRD_EMPTY]);
  c_operand_slots_full : cover property (hit[OPERAND_SLOTS_FULL]);
  c_axi_read_ids_full : cover property (hit[AXI_READ_IDS_FULL]);
  c_axi_read_ids_empty : cover property (hit[AXI_READ_IDS_EMPTY]);
  c_axi_write_ids_full : cover property (hit[AXI_WRITE_IDS_FULL]);
  c_axi_write_ids_empty : cover property (hit[AXI_WRITE_IDS_EMPTY]);
  c_chain_at_cap : cover property (hit[CHAIN_AT_CAP]);
  c_reset_open_requests : cover property (hit[RESET_OPEN_REQUESTS]);
  c_reset_open_axi : cover property (hit[RESET_OPEN_AXI]);
  c_reset_open_snoops : cover property (hit[RESET_OPEN_SNOOPS]);
  c_release_open_requests : cover property (hit[RELEASE_OPEN_REQUESTS]);

  c_fault_bad_opcode : cover property (fault_hit[`MHN_FC_BAD_OPCODE]);
  c_fault_bad_attr : cover property (fault_hit[`MHN_FC_BAD_ATTR]);
  c_fault_bad_stash : cover property (fault_hit[`MHN_FC_BAD_STASH]);
  c_fault_unknown_src : cover property (fault_hit[`MHN_FC_UNKNOWN_SRC]);
  c_fault_bad_addr : cover property (fault_hit[`MHN_FC_BAD_ADDR]);
  c_fault_no_credit : cover property (fault_hit[`MHN_FC_NO_CREDIT]);
  c_fault_credit_unused : cover property (fault_hit[`MHN_FC_CREDIT_UNUSED]);
  c_fault_quarantined : cover property (fault_hit[`MHN_FC_QUARANTINED]);
  c_fault_unexp_rsp : cover property (fault_hit[`MHN_FC_UNEXP_RSP]);
  c_fault_unexp_dat : cover property (fault_hit[`MHN_FC_UNEXP_DAT]);
  c_fault_dup_compack : cover property (fault_hit[`MHN_FC_DUP_COMPACK]);
  c_fault_dup_snpresp : cover property (fault_hit[`MHN_FC_DUP_SNPRESP]);
  c_fault_dirty_claim : cover property (fault_hit[`MHN_FC_DIRTY_CLAIM]);
  c_fault_bad_datapull : cover property (fault_hit[`MHN_FC_BAD_DATAPULL]);
  c_fault_snp_timeout : cover property (fault_hit[`MHN_FC_SNP_TIMEOUT]);
  c_fault_wdata_timeout : cover property (fault_hit[`MHN_FC_WDATA_TIMEOUT]);
  c_fault_compack_timeout : cover property (fault_hit[`MHN_FC_COMPACK_TIMEOUT]);
  c_fault_pull_timeout : cover property (fault_hit[`MHN_FC_PULL_TIMEOUT]);
  c_fault_axi_rd_err : cover property (fault_hit[`MHN_FC_AXI_RD_ERR]);
  c_fault_axi_wr_err : cover property (fault_hit[`MHN_FC_AXI_WR_ERR]);
  c_fault_axi_wr_lost : cover property (fault_hit[`MHN_FC_AXI_WR_LOST]);
  c_fault_owner_lost : cover property (fault_hit[`MHN_FC_OWNER_LOST]);
  c_fault_quarantine : cover property (fault_hit[`MHN_FC_QUARANTINE]);
  c_fault_wrong_lane : cover property (fault_hit[`MHN_FC_WRONG_LANE]);
  c_fault_bad_tgt : cover property (fault_hit[`MHN_FC_BAD_TGT]);

endmodule

bind mhn_slice mhn_cover_slice u_cover (.*);
