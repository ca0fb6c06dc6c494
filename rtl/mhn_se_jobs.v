// Snoop job table: one job per tracker index, answer merge and done pick.

`include "mhn_defs.vh"

module mhn_se_jobs #(
    parameter integer SEQ_W = 13
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire [ `MHN_CSLOT_N-1:0] quarantined,
    // new job
    input  wire                     trk_snp_valid,
    input  wire [   `MHN_TRK_W-1:0] trk_snp_trk,
    input  wire [`MHN_SNP_OP_W-1:0] trk_snp_opcode,
    input  wire [ `MHN_CSLOT_N-1:0] trk_snp_targets,
    input  wire [  `MHN_LINE_W-1:0] trk_snp_addr,
    input  wire                     trk_snp_fwd,
    input  wire [   `MHN_NID_W-1:0] trk_snp_fwd_nid,
    input  wire [   `MHN_TXN_W-1:0] trk_snp_fwd_txn,
    input  wire                     trk_snp_ret_to_src,
    input  wire                     trk_snp_dngtsd,
    input  wire                     trk_snp_dndp,
    input  wire [  `MHN_LPID_W-1:0] trk_snp_lpid,
    input  wire                     trk_snp_lpid_valid,
    input  wire [ `MHN_CSLOT_N-1:0] trk_snp_presence,
    input  wire                     trk_snp_owner_valid,
    input  wire [ `MHN_CSLOT_W-1:0] trk_snp_owner,
    input  wire                     trk_snp_stash,
    input  wire [ `MHN_CSLOT_W-1:0] trk_snp_stash_slot,
    input  wire [`MHN_SNP_OP_W-1:0] trk_snp_stash_opcode,
    input  wire [`MHN_REQ_OP_W-1:0] trk_snp_req_opcode,
    input  wire [   `MHN_TXN_W-1:0] trk_snp_req_txn,
    input  wire [        SEQ_W-1:0] issue_seq,
    // send pick
    output wire                     send_any,
    output wire [   `MHN_TRK_W-1:0] send_trk,
    output reg  [ `MHN_CSLOT_W-1:0] send_slot,
    input  wire                     send_go,
    // RSP answer
    input  wire [   `MHN_TRK_W-1:0] rsp_trk,
    input  wire [ `MHN_CSLOT_W-1:0] rsp_slot,
    input  wire                     rsp_answer,
    input  wire                     rsp_accept,
    input  wire                     rsp_fwded,
    input  wire [    `MHN_ST_W-1:0] rsp_fwd_state,
    input  wire                     rsp_pull,
    input  wire [   `MHN_TXN_W-1:0] rsp_pull_txn,
    input  wire                     rsp_lost,
    output wire                     rsp_active,
    output wire                     rsp_fwd_job,
    output wire                     rsp_sent,
    output wire                     rsp_waiting,
    output wire                     rsp_half,
    output wire                     rsp_is_owner,
    output wire                     rsp_in_presence,
    output wire                     rsp_dndp,
    output wire [`MHN_SNP_OP_W-1:0] rsp_snp_opcode,
    output wire [  `MHN_LINE_W-1:0] rsp_addr,
    // DAT answer
    input  wire [   `MHN_TRK_W-1:0] dat_trk,
    input  wire [ `MHN_CSLOT_W-1:0] dat_slot,
    input  wire                     dat_first,
    input  wire                     dat_first_ok,
    input  wire [`MHN_DAT_OP_W-1:0] dat_opcode,
    input  wire [    `MHN_ST_W-1:0] dat_resp,
    input  wire [    `MHN_ST_W-1:0] dat_fwd_state,
    input  wire                     dat_beat,
    input  wire                     dat_finish,
    input  wire                     dat_second_ok,
    input  wire                     dat_lost,
    output wire                     dat_active,
    output wire                     dat_fwd_job,
    output wire                     dat_sent,
    output wire                     dat_waiting,
    output wire                     dat_half,
    output wire                     dat_is_owner,
    output wire                     dat_in_presence,
    output wire                     dat_dndp,
    output wire                     dat_accepted,
    output wire                     dat_same_header,
    output wire [`MHN_SNP_OP_W-1:0] dat_snp_opcode,
    output wire [  `MHN_LINE_W-1:0] dat_addr,
    // timeout
    input  wire [   `MHN_TRK_W-1:0] timer_trk,
    input  wire [ `MHN_CSLOT_W-1:0] timer_slot,
    input  wire                     timer_fire,
    output wire                     timer_active,
    output wire                     timer_fwd_job,
    output wire                     timer_waiting,
    output wire [        SEQ_W-1:0] timer_issue_seq,
    output wire [`MHN_REQ_OP_W-1:0] timer_req_opcode,
    output wire [   `MHN_TXN_W-1:0] timer_req_txn,
    output wire [  `MHN_LINE_W-1:0] timer_addr,
    // snoop flit fields of the job in the build stage
    input  wire [   `MHN_TRK_W-1:0] build_trk,
    input  wire [ `MHN_CSLOT_W-1:0] build_slot,
    output wire [`MHN_SNP_OP_W-1:0] build_opcode,
    output wire [  `MHN_LINE_W-1:0] build_addr,
    output wire [   `MHN_NID_W-1:0] build_fwd_nid,
    output wire [   `MHN_TXN_W-1:0] build_fwd_txn,
    output wire                     build_ret_to_src,
    output wire                     build_dngtsd,
    output wire                     build_dndp,
    output wire [  `MHN_LPID_W-1:0] build_lpid,
    output wire                     build_lpid_valid,
    // done
    output wire                     se_done_valid,
    output wire [   `MHN_TRK_W-1:0] se_done_trk,
    output wire                     se_done_data,
    output wire                     se_done_dirty,
    output wire                     se_done_fwded,
    output wire [    `MHN_ST_W-1:0] se_done_fwd_state,
    output wire                     se_done_pull,
    output wire [   `MHN_TXN_W-1:0] se_done_pull_txn,
    output wire                     se_done_timeout,
    output wire                     se_done_owner_lost
);

  localparam integer TRK_N = `MHN_TRK_N;
  localparam integer TRK_W = `MHN_TRK_W;
  localparam integer CS_N = `MHN_CSLOT_N;
  localparam integer CS_W = `MHN_CSLOT_W;
  localparam integer NID_W = `MHN_NID_W;
  localparam integer TXN_W = `MHN_TXN_W;
  localparam integer LPID_W = `MHN_LPID_W;
  localparam integer OP_W = `MHN_SNP_OP_W;
  localparam integer DOP_W = `MHN_DAT_OP_W;
  localparam integer LINE_W = `MHN_LINE_W;
  localparam integer ST_W = `MHN_ST_W;
  localparam integer HEAD_W = DOP_W + 2 * ST_W;
  localparam integer RQOP_W = `MHN_REQ_OP_W;

  integer idx1;
  integer idx2;
  integer idx3;
  integer idx4;
  integer idx5;
  integer idx6;
  integer idx7;

  // JOB STATE
  reg [TRK_N-1:0] active_reg;
  reg [TRK_N*CS_N-1:0] unsent_reg;  // targets still to send
  reg [TRK_N*CS_N-1:0] waiting_reg;  // targets not yet finished
  reg [TRK_N*CS_N-1:0] half_reg;  // one data beat of two received
  reg [TRK_N-1:0] accepted_reg;  // owner's first data beat in its set
  reg [TRK_N-1:0] out_data_reg;
  reg [TRK_N-1:0] out_dirty_reg;
  reg [TRK_N-1:0] out_fwded_reg;
  reg [TRK_N*ST_W-1:0] out_fwd_state_reg;
  reg [TRK_N-1:0] out_pull_reg;
  reg [TRK_N*TXN_W-1:0] out_pull_txn_reg;  // stashee's TxnID for the pulled data
  reg [TRK_N-1:0] out_timeout_reg;
  reg [TRK_N-1:0] out_owner_lost_reg;

  reg [TRK_N-1:0] active_next;
  reg [TRK_N*CS_N-1:0] unsent_next;
  reg [TRK_N*CS_N-1:0] waiting_next;
  reg [TRK_N*CS_N-1:0] half_next;
  reg [TRK_N-1:0] accepted_next;
  reg [TRK_N-1:0] out_data_next;
  reg [TRK_N-1:0] out_dirty_next;
  reg [TRK_N-1:0] out_fwded_next;
  reg [TRK_N*ST_W-1:0] out_fwd_state_next;
  reg [TRK_N-1:0] out_pull_next;
  reg [TRK_N*TXN_W-1:0] out_pull_txn_next;
  reg [TRK_N-1:0] out_timeout_next;
  reg [TRK_N-1:0] out_owner_lost_next;

  // JOB RECORD
  // Written only with a new job and qualified by active_reg, so no reset.
  reg [TRK_N*OP_W-1:0] opcode_reg;
  reg [TRK_N*CS_N-1:0] targets_reg;
  reg [TRK_N*CS_N-1:0] presence_reg;
  reg [TRK_N-1:0] owner_valid_reg;
  reg [TRK_N-1:0] fwd_reg;  // forwarding snoop, kept open through quarantine
  reg [TRK_N*CS_W-1:0] owner_reg;
  reg [TRK_N-1:0] do_not_pull_reg;
  reg [TRK_N*SEQ_W-1:0] seq_reg;  // timer sequence number at issue
  reg [TRK_N*LINE_W-1:0] addr_reg;
  reg [TRK_N*NID_W-1:0] fwd_nid_reg;
  reg [TRK_N*TXN_W-1:0] fwd_txn_reg;
  reg [TRK_N-1:0] ret_to_src_reg;
  reg [TRK_N-1:0] do_not_go_sd_reg;
  reg [TRK_N*LPID_W-1:0] lpid_reg;
  reg [TRK_N-1:0] lpid_valid_reg;
  reg [TRK_N-1:0] stash_reg;  // one target takes the stash opcode
  reg [TRK_N*CS_W-1:0] stash_slot_reg;
  reg [TRK_N*OP_W-1:0] stash_op_reg;
  reg [TRK_N*RQOP_W-1:0] req_op_reg;  // request opcode and TxnID for fault records
  reg [TRK_N*TXN_W-1:0] req_txn_reg;

  // First beat of the owner's data answer, qualified by accepted_reg.
  reg [TRK_N*HEAD_W-1:0] head_reg;
  reg [TRK_N-1:0] head_beat_reg;

  wire [CS_N-1:0] one = {{(CS_N - 1) {1'b0}}, 1'b1};

  // DAT RECORD READ
  // The DAT answer reads the address and the opcode fields of its job by a
  // decoded index and an AND-OR, which is shallower than a shifter select.
  localparam integer DAT_READ_W = LINE_W + 2 * OP_W + RQOP_W + 2 * CS_W + 2;
  wire [     TRK_N-1:0] dat_select = {{(TRK_N - 1) {1'b0}}, 1'b1} << dat_trk;
  reg  [DAT_READ_W-1:0] dat_read;

  always @* begin
    dat_read = {DAT_READ_W{1'b0}};
    for (idx7 = 0; idx7 < TRK_N; idx7 = idx7 + 1) begin
      dat_read = dat_read | ({DAT_READ_W{dat_select[idx7]}} & {
        addr_reg[idx7*LINE_W+:LINE_W],
        opcode_reg[idx7*OP_W+:OP_W],
        stash_op_reg[idx7*OP_W+:OP_W],
        req_op_reg[idx7*RQOP_W+:RQOP_W],
        owner_reg[idx7*CS_W+:CS_W],
        stash_slot_reg[idx7*CS_W+:CS_W],
        owner_valid_reg[idx7],
        stash_reg[idx7]
      });
    end
  end

  wire [LINE_W-1:0] dat_read_addr = dat_read[DAT_READ_W-1-:LINE_W];
  wire [OP_W-1:0] dat_read_opcode = dat_read[DAT_READ_W-LINE_W-1-:OP_W];
  wire [OP_W-1:0] dat_read_stash_op = dat_read[DAT_READ_W-LINE_W-OP_W-1-:OP_W];
  wire [RQOP_W-1:0] dat_read_req_op = dat_read[2*CS_W+2+:RQOP_W];
  wire [CS_W-1:0] dat_read_owner = dat_read[CS_W+2+:CS_W];
  wire [CS_W-1:0] dat_read_stash_slot = dat_read[2+:CS_W];
  wire dat_read_owner_valid = dat_read[1];
  wire dat_read_stash = dat_read[0];

  // PER-TARGET OPCODE
  // A job may carry one stash target beside its other targets. That target
  // gets the stash opcode, DoNotDataPull 0 and the StashLPID fields.
  wire rsp_stash = stash_reg[rsp_trk] && (stash_slot_reg[rsp_trk*CS_W+:CS_W] == rsp_slot);
  wire dat_stash = dat_read_stash && (dat_read_stash_slot == dat_slot);
  wire build_stash = stash_reg[build_trk] && (stash_slot_reg[build_trk*CS_W+:CS_W] == build_slot);

  // ReadOnceMakeInvalid sends SnpUnique to the owner and SnpMakeInvalid to
  // the other holders, so the owner's dirty data comes back for R.
  wire rsp_make_inv_owner = (req_op_reg[rsp_trk*RQOP_W+:RQOP_W] == `MHN_OP_READ_ONCE_MAKE_INV) &&
      owner_valid_reg[rsp_trk] && (owner_reg[rsp_trk*CS_W+:CS_W] == rsp_slot);
  wire dat_make_inv_owner = (dat_read_req_op == `MHN_OP_READ_ONCE_MAKE_INV) &&
      dat_read_owner_valid && (dat_read_owner == dat_slot);
  wire build_make_inv_owner = (req_op_reg[build_trk*RQOP_W+:RQOP_W] == `MHN_OP_READ_ONCE_MAKE_INV) &&
      owner_valid_reg[build_trk] && (owner_reg[build_trk*CS_W+:CS_W] == build_slot);
  wire [OP_W-1:0] rsp_plain_op = rsp_make_inv_owner ? `MHN_SNP_UNIQUE : opcode_reg[rsp_trk*OP_W+:OP_W];
  wire [OP_W-1:0] dat_plain_op = dat_make_inv_owner ? `MHN_SNP_UNIQUE : dat_read_opcode;
  wire [OP_W-1:0] build_plain_op = build_make_inv_owner ? `MHN_SNP_UNIQUE : opcode_reg[build_trk*OP_W+:OP_W];

  // READ PORTS
  assign rsp_active = active_reg[rsp_trk];
  assign rsp_fwd_job = fwd_reg[rsp_trk];
  assign rsp_sent = targets_reg[{rsp_trk, rsp_slot}] && !unsent_reg[{rsp_trk, rsp_slot}];
  assign rsp_waiting = waiting_reg[{rsp_trk, rsp_slot}];
  assign rsp_half = half_reg[{rsp_trk, rsp_slot}];
  assign rsp_is_owner = owner_valid_reg[rsp_trk] && (owner_reg[rsp_trk*CS_W+:CS_W] == rsp_slot);
  assign rsp_in_presence = presence_reg[{rsp_trk, rsp_slot}];
  assign rsp_dndp = do_not_pull_reg[rsp_trk] && !rsp_stash;
  assign rsp_snp_opcode = rsp_stash ? stash_op_reg[rsp_trk*OP_W+:OP_W] : rsp_plain_op;
  assign rsp_addr = addr_reg[rsp_trk*LINE_W+:LINE_W];

  assign dat_active = active_reg[dat_trk];
  assign dat_fwd_job = fwd_reg[dat_trk];
  assign dat_sent = targets_reg[{dat_trk, dat_slot}] && !unsent_reg[{dat_trk, dat_slot}];
  assign dat_waiting = waiting_reg[{dat_trk, dat_slot}];
  assign dat_half = half_reg[{dat_trk, dat_slot}];
  assign dat_is_owner = dat_read_owner_valid && (dat_read_owner == dat_slot);
  assign dat_in_presence = presence_reg[{dat_trk, dat_slot}];
  assign dat_dndp = do_not_pull_reg[dat_trk] && !dat_stash;
  assign dat_accepted = accepted_reg[dat_trk];
  assign dat_snp_opcode = dat_stash ? dat_read_stash_op : dat_plain_op;
  assign dat_addr = dat_read_addr;

  // The second beat must repeat the first beat's Opcode, Resp and FwdState
  // and carry the other DataID.
  wire [HEAD_W-1:0] dat_head = {dat_opcode, dat_resp, dat_fwd_state};
  wire [HEAD_W-1:0] dat_first_head = head_reg[dat_trk*HEAD_W+:HEAD_W];
  assign dat_same_header = (dat_head == dat_first_head) && (dat_beat != head_beat_reg[dat_trk]);

  assign timer_active = active_reg[timer_trk];
  assign timer_fwd_job = fwd_reg[timer_trk];
  assign timer_waiting = waiting_reg[{timer_trk, timer_slot}];
  assign timer_issue_seq = seq_reg[timer_trk*SEQ_W+:SEQ_W];
  assign timer_req_opcode = req_op_reg[timer_trk*RQOP_W+:RQOP_W];
  assign timer_req_txn = req_txn_reg[timer_trk*TXN_W+:TXN_W];
  assign timer_addr = addr_reg[timer_trk*LINE_W+:LINE_W];

  assign build_opcode = build_stash ? stash_op_reg[build_trk*OP_W+:OP_W] : build_plain_op;
  assign build_addr = addr_reg[build_trk*LINE_W+:LINE_W];
  assign build_fwd_nid = fwd_nid_reg[build_trk*NID_W+:NID_W];
  assign build_fwd_txn = fwd_txn_reg[build_trk*TXN_W+:TXN_W];
  assign build_ret_to_src = ret_to_src_reg[build_trk];
  assign build_dngtsd = do_not_go_sd_reg[build_trk];
  assign build_dndp = do_not_pull_reg[build_trk] && !build_stash;
  assign build_lpid = build_dndp ? {LPID_W{1'b0}} : lpid_reg[build_trk*LPID_W+:LPID_W];
  assign build_lpid_valid = !build_dndp && lpid_valid_reg[build_trk];

  // SEND PICK
  // unsent_reg already leaves out the targets quarantined in the cycle
  // before, so the pick does not wait for this cycle's quarantine. A target
  // quarantined in the pick cycle is dropped in mhn_se_send's build stage.
  reg  [TRK_N-1:0] send_request;
  wire [TRK_N-1:0] send_grant;
  reg  [ CS_N-1:0] send_unsent;

  always @* begin
    for (idx1 = 0; idx1 < TRK_N; idx1 = idx1 + 1) begin
      send_request[idx1] = active_reg[idx1] && |unsent_reg[idx1*CS_N+:CS_N];
    end
  end

  mhn_rr_arbiter #(
      .N(TRK_N),
      .W(TRK_W)
  ) u_send_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (send_request),
      .take       (send_go),
      .grant_valid(send_any),
      .grant      (send_grant),
      .grant_index(send_trk)
  );

  // The one-hot grant selects the winner's targets by AND-OR.
  always @* begin
    send_unsent = {CS_N{1'b0}};
    for (idx6 = 0; idx6 < TRK_N; idx6 = idx6 + 1) begin
      send_unsent = send_unsent | ({CS_N{send_grant[idx6]}} & unsent_reg[idx6*CS_N+:CS_N]);
    end
    send_slot = {CS_W{1'b0}};
    for (idx2 = CS_N - 1; idx2 >= 0; idx2 = idx2 - 1) begin
      if (send_unsent[idx2]) begin
        send_slot = idx2[CS_W-1:0];
      end
    end
  end

  // DONE PICK
  reg  [TRK_N-1:0] done_request;
  wire [TRK_N-1:0] done_grant;
  wire             done_any;
  wire [TRK_W-1:0] done_trk;

  always @* begin
    for (idx4 = 0; idx4 < TRK_N; idx4 = idx4 + 1) begin
      done_request[idx4] = active_reg[idx4] && (waiting_reg[idx4*CS_N+:CS_N] == {CS_N{1'b0}});
    end
  end

  mhn_rr_arbiter #(
      .N(TRK_N),
      .W(TRK_W)
  ) u_done_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (done_request),
      .take       (done_any),
      .grant_valid(done_any),
      .grant      (done_grant),
      .grant_index(done_trk)
  );

  // DONE OUTCOME
  reg             pick_data;
  reg             pick_dirty;
  reg             pick_fwded;
  reg [ ST_W-1:0] pick_fwd_state;
  reg             pick_pull;
  reg [TXN_W-1:0] pick_pull_txn;
  reg             pick_timeout;
  reg             pick_owner_lost;

  always @* begin
    pick_data       = |(out_data_reg & done_grant);
    pick_dirty      = |(out_dirty_reg & done_grant);
    pick_fwded      = |(out_fwded_reg & done_grant);
    pick_pull       = |(out_pull_reg & done_grant);
    pick_timeout    = |(out_timeout_reg & done_grant);
    pick_owner_lost = |(out_owner_lost_reg & done_grant);
    pick_fwd_state  = {ST_W{1'b0}};
    pick_pull_txn   = {TXN_W{1'b0}};
    for (idx5 = 0; idx5 < TRK_N; idx5 = idx5 + 1) begin
      pick_fwd_state = pick_fwd_state | ({ST_W{done_grant[idx5]}} & out_fwd_state_reg[idx5*ST_W+:ST_W]);
      pick_pull_txn  = pick_pull_txn | ({TXN_W{done_grant[idx5]}} & out_pull_txn_reg[idx5*TXN_W+:TXN_W]);
    end
  end

  reg             done_valid_reg;
  reg [TRK_W-1:0] done_trk_reg;
  reg             done_data_reg;
  reg             done_dirty_reg;
  reg             done_fwded_reg;
  reg [ ST_W-1:0] done_fwd_state_reg;
  reg             done_pull_reg;
  reg [TXN_W-1:0] done_pull_txn_reg;
  reg             done_timeout_reg;
  reg             done_owner_lost_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      done_valid_reg      <= 1'b0;
      done_trk_reg        <= {TRK_W{1'b0}};
      done_data_reg       <= 1'b0;
      done_dirty_reg      <= 1'b0;
      done_fwded_reg      <= 1'b0;
      done_fwd_state_reg  <= {ST_W{1'b0}};
      done_pull_reg       <= 1'b0;
      done_pull_txn_reg   <= {TXN_W{1'b0}};
      done_timeout_reg    <= 1'b0;
      done_owner_lost_reg <= 1'b0;
    end else begin
      done_valid_reg <= done_any;
      if (done_any) begin
        done_trk_reg        <= done_trk;
        done_data_reg       <= pick_data;
        done_dirty_reg      <= pick_dirty;
        done_fwded_reg      <= pick_fwded;
        done_fwd_state_reg  <= pick_fwd_state;
        done_pull_reg       <= pick_pull;
        done_pull_txn_reg   <= pick_pull_txn;
        done_timeout_reg    <= pick_timeout;
        done_owner_lost_reg <= pick_owner_lost;
      end
    end
  end

  assign se_done_valid      = done_valid_reg;
  assign se_done_trk        = done_trk_reg;
  assign se_done_data       = done_data_reg;
  assign se_done_dirty      = done_dirty_reg;
  assign se_done_fwded      = done_fwded_reg;
  assign se_done_fwd_state  = done_fwd_state_reg;
  assign se_done_pull       = done_pull_reg;
  assign se_done_pull_txn   = done_pull_txn_reg;
  assign se_done_timeout    = done_timeout_reg;
  assign se_done_owner_lost = done_owner_lost_reg;

  // STATE UPDATE
  wire [ CS_N-1:0] send_onehot = one << send_slot;
  wire [ CS_N-1:0] rsp_onehot = one << rsp_slot;
  wire [ CS_N-1:0] dat_onehot = one << dat_slot;
  wire [ CS_N-1:0] timer_onehot = one << timer_slot;
  wire [ CS_N-1:0] issue_quar = trk_snp_targets & quarantined;
  wire [ CS_N-1:0] issue_owner = one << trk_snp_owner;
  wire [DOP_W-1:0] dat_first_opcode = dat_first_head[HEAD_W-1-:DOP_W];
  wire             dat_first_dirty = dat_first_head[2*ST_W-1];  // Resp bit 2, PassDirty
  wire [ ST_W-1:0] dat_first_fwd = dat_first_head[0+:ST_W];
  reg  [ CS_N-1:0] clear;
  reg  [ CS_N-1:0] owner_bit;
  reg  [ CS_N-1:0] quar_end;

  always @* begin
    active_next         = active_reg;
    unsent_next         = unsent_reg;
    waiting_next        = waiting_reg;
    half_next           = half_reg;
    accepted_next       = accepted_reg;
    out_data_next       = out_data_reg;
    out_dirty_next      = out_dirty_reg;
    out_fwded_next      = out_fwded_reg;
    out_fwd_state_next  = out_fwd_state_reg;
    out_pull_next       = out_pull_reg;
    out_pull_txn_next   = out_pull_txn_reg;
    out_timeout_next    = out_timeout_reg;
    out_owner_lost_next = out_owner_lost_reg;
    clear               = {CS_N{1'b0}};
    owner_bit           = {CS_N{1'b0}};
    quar_end            = {CS_N{1'b0}};

    for (idx3 = 0; idx3 < TRK_N; idx3 = idx3 + 1) begin
      if (trk_snp_valid && (trk_snp_trk == idx3[TRK_W-1:0])) begin
        // quarantined targets count as answered I at once
        active_next[idx3]                    = 1'b1;
        unsent_next[idx3*CS_N+:CS_N]         = trk_snp_targets & ~quarantined;
        waiting_next[idx3*CS_N+:CS_N]        = trk_snp_targets & ~quarantined;
        half_next[idx3*CS_N+:CS_N]           = {CS_N{1'b0}};
        accepted_next[idx3]                  = 1'b0;
        out_data_next[idx3]                  = 1'b0;
        out_dirty_next[idx3]                 = 1'b0;
        out_fwded_next[idx3]                 = 1'b0;
        out_fwd_state_next[idx3*ST_W+:ST_W]  = {ST_W{1'b0}};
        out_pull_next[idx3]                  = 1'b0;
        out_pull_txn_next[idx3*TXN_W+:TXN_W] = {TXN_W{1'b0}};
        out_timeout_next[idx3]               = 1'b0;
        out_owner_lost_next[idx3]            = trk_snp_owner_valid && |(issue_quar & issue_owner);
      end else if (active_reg[idx3]) begin
        // A quarantined target counts as answered I, except a target that was
        // sent a forwarding snoop, which waits for its answer or its timeout.
        quar_end = quarantined;
        if (fwd_reg[idx3]) begin
          quar_end = quarantined & ~(targets_reg[idx3*CS_N+:CS_N] & ~unsent_reg[idx3*CS_N+:CS_N]);
        end
        clear     = quar_end;
        owner_bit = one << owner_reg[idx3*CS_W+:CS_W];

        // owner dropped by quarantine before it finished its answer
        if (owner_valid_reg[idx3] && |(waiting_reg[idx3*CS_N+:CS_N] & quar_end & owner_bit)) begin
          out_owner_lost_next[idx3] = 1'b1;
        end

        if (send_go && (send_trk == idx3[TRK_W-1:0])) begin
          unsent_next[idx3*CS_N+:CS_N] = unsent_next[idx3*CS_N+:CS_N] & ~send_onehot;
        end

        // the owner's answer fell outside its set
        if ((rsp_lost && (rsp_trk == idx3[TRK_W-1:0])) ||
            (dat_lost && (dat_trk == idx3[TRK_W-1:0]))) begin
          out_owner_lost_next[idx3] = 1'b1;
        end

        // RSP answer
        if (rsp_answer && (rsp_trk == idx3[TRK_W-1:0])) begin
          clear = clear | rsp_onehot;
          if (rsp_accept && rsp_fwded) begin
            out_fwded_next[idx3]                = 1'b1;
            out_fwd_state_next[idx3*ST_W+:ST_W] = rsp_fwd_state;
          end
          if (rsp_accept && rsp_pull) begin
            out_pull_next[idx3]                  = 1'b1;
            out_pull_txn_next[idx3*TXN_W+:TXN_W] = rsp_pull_txn;
          end
        end

        // DAT answer
        if (dat_first && (dat_trk == idx3[TRK_W-1:0])) begin
          half_next[idx3*CS_N+:CS_N] = half_next[idx3*CS_N+:CS_N] | dat_onehot;
          if (dat_first_ok) begin
            accepted_next[idx3] = 1'b1;
          end
        end
        if (dat_finish && (dat_trk == idx3[TRK_W-1:0])) begin
          clear = clear | dat_onehot;
          if (dat_second_ok) begin
            out_data_next[idx3]  = (dat_first_opcode != `MHN_DAT_SNP_RESP_DATA_PTL);
            out_dirty_next[idx3] = dat_first_dirty;
            if (dat_first_opcode == `MHN_DAT_SNP_RESP_DATA_FWDED) begin
              out_fwded_next[idx3]                = 1'b1;
              out_fwd_state_next[idx3*ST_W+:ST_W] = dat_first_fwd;
            end
          end
        end

        // timeout
        if (timer_fire && (timer_trk == idx3[TRK_W-1:0])) begin
          clear                  = clear | timer_onehot;
          out_timeout_next[idx3] = 1'b1;
          if (owner_valid_reg[idx3] && (owner_reg[idx3*CS_W+:CS_W] == timer_slot)) begin
            out_owner_lost_next[idx3] = 1'b1;
          end
        end

        waiting_next[idx3*CS_N+:CS_N] = waiting_reg[idx3*CS_N+:CS_N] & ~clear;
        half_next[idx3*CS_N+:CS_N]    = half_next[idx3*CS_N+:CS_N] & ~clear;
        unsent_next[idx3*CS_N+:CS_N]  = unsent_next[idx3*CS_N+:CS_N] & ~quarantined;

        if (done_any && (done_trk == idx3[TRK_W-1:0])) begin
          active_next[idx3] = 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg         <= {TRK_N{1'b0}};
      unsent_reg         <= {(TRK_N * CS_N) {1'b0}};
      waiting_reg        <= {(TRK_N * CS_N) {1'b0}};
      half_reg           <= {(TRK_N * CS_N) {1'b0}};
      accepted_reg       <= {TRK_N{1'b0}};
      out_data_reg       <= {TRK_N{1'b0}};
      out_dirty_reg      <= {TRK_N{1'b0}};
      out_fwded_reg      <= {TRK_N{1'b0}};
      out_fwd_state_reg  <= {(TRK_N * ST_W) {1'b0}};
      out_pull_reg       <= {TRK_N{1'b0}};
      out_pull_txn_reg   <= {(TRK_N * TXN_W) {1'b0}};
      out_timeout_reg    <= {TRK_N{1'b0}};
      out_owner_lost_reg <= {TRK_N{1'b0}};
    end else begin
      active_reg         <= active_next;
      unsent_reg         <= unsent_next;
      waiting_reg        <= waiting_next;
      half_reg           <= half_next;
      accepted_reg       <= accepted_next;
      out_data_reg       <= out_data_next;
      out_dirty_reg      <= out_dirty_next;
      out_fwded_reg      <= out_fwded_next;
      out_fwd_state_reg  <= out_fwd_state_next;
      out_pull_reg       <= out_pull_next;
      out_pull_txn_reg   <= out_pull_txn_next;
      out_timeout_reg    <= out_timeout_next;
      out_owner_lost_reg <= out_owner_lost_next;
    end
  end

  // RECORD WRITE
  always @(posedge clk) begin
    if (trk_snp_valid) begin
      opcode_reg[trk_snp_trk*OP_W+:OP_W] <= trk_snp_opcode;
      targets_reg[trk_snp_trk*CS_N+:CS_N] <= trk_snp_targets;
      presence_reg[trk_snp_trk*CS_N+:CS_N] <= trk_snp_presence;
      owner_valid_reg[trk_snp_trk] <= trk_snp_owner_valid;
      fwd_reg[trk_snp_trk] <= trk_snp_fwd;
      owner_reg[trk_snp_trk*CS_W+:CS_W] <= trk_snp_owner;
      do_not_pull_reg[trk_snp_trk] <= trk_snp_dndp;
      seq_reg[trk_snp_trk*SEQ_W+:SEQ_W] <= issue_seq;
      addr_reg[trk_snp_trk*LINE_W+:LINE_W] <= trk_snp_addr;
      fwd_nid_reg[trk_snp_trk*NID_W+:NID_W] <= trk_snp_fwd ? trk_snp_fwd_nid : {NID_W{1'b0}};
      fwd_txn_reg[trk_snp_trk*TXN_W+:TXN_W] <= trk_snp_fwd ? trk_snp_fwd_txn : {TXN_W{1'b0}};
      ret_to_src_reg[trk_snp_trk] <= trk_snp_ret_to_src;
      do_not_go_sd_reg[trk_snp_trk] <= trk_snp_dngtsd;
      lpid_reg[trk_snp_trk*LPID_W+:LPID_W] <= trk_snp_lpid;
      lpid_valid_reg[trk_snp_trk] <= trk_snp_lpid_valid;
      stash_reg[trk_snp_trk] <= trk_snp_stash;
      stash_slot_reg[trk_snp_trk*CS_W+:CS_W] <= trk_snp_stash_slot;
      stash_op_reg[trk_snp_trk*OP_W+:OP_W] <= trk_snp_stash_opcode;
      req_op_reg[trk_snp_trk*RQOP_W+:RQOP_W] <= trk_snp_req_opcode;
      req_txn_reg[trk_snp_trk*TXN_W+:TXN_W] <= trk_snp_req_txn;
    end
    if (dat_first_ok) begin
      head_reg[dat_trk*HEAD_W+:HEAD_W] <= dat_head;
      head_beat_reg[dat_trk]           <= dat_beat;
    end
  end

endmodule
