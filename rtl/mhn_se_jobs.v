// Snoop job table: one job per tracker index, answer merge and done pick.

`include "mhn_defs.vh"
`include "mhn_se_job.vh"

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
    input  wire [ `MHN_CSLOT_N-1:0] rsp_slot_bit,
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
    output wire [    `MHN_SC_W-1:0] rsp_plain_class,
    output wire [    `MHN_SC_W-1:0] rsp_stash_class,
    output wire                     rsp_stash_here,
    output wire                     rsp_unique_here,
    output wire [  `MHN_LINE_W-1:0] rsp_addr,
    // DAT answer
    input  wire [   `MHN_TRK_W-1:0] dat_trk,
    input  wire [ `MHN_CSLOT_W-1:0] dat_slot,
    input  wire [ `MHN_CSLOT_N-1:0] dat_slot_bit,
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
    output wire [    `MHN_SC_W-1:0] dat_plain_class,
    output wire [    `MHN_SC_W-1:0] dat_stash_class,
    output wire                     dat_stash_here,
    output wire                     dat_unique_here,
    output wire [  `MHN_LINE_W-1:0] dat_addr,
    // timeout
    input  wire [   `MHN_TRK_W-1:0] timer_trk,
    input  wire [ `MHN_CSLOT_W-1:0] timer_slot,
    input  wire [   `MHN_TRK_W-1:0] timer_next_trk,
    input  wire [ `MHN_CSLOT_W-1:0] timer_next_slot,
    input  wire [        SEQ_W-1:0] timer_next_seq,
    input  wire                     timer_fire,
    input  wire [   `MHN_TRK_N-1:0] done_hold,
    output wire                     timer_active,
    output wire                     timer_fwd_job,
    output wire                     timer_waiting,
    output wire                     timer_current,
    output wire [`MHN_REQ_OP_W-1:0] timer_req_opcode,
    output wire [   `MHN_TXN_W-1:0] timer_req_txn,
    output wire [  `MHN_LINE_W-1:0] timer_addr,
    // snoop flit fields of the job in the build stage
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
  localparam integer TXN_W = `MHN_TXN_W;
  localparam integer DOP_W = `MHN_DAT_OP_W;
  localparam integer ST_W = `MHN_ST_W;
  localparam integer ROW_W = CS_N * `MHN_SE_TARGET_W;

  integer idx1;
  integer idx2;
  integer idx3;
  integer idx4;
  integer idx5;
  integer idx6;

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

  // JOB RECORD IN FLOPS
  // Written only with a new job and qualified by active_reg, so no reset.
  // The state update needs these per entry.
  reg [TRK_N*CS_N-1:0] targets_reg;
  reg [TRK_N*CS_N-1:0] presence_reg;
  reg [TRK_N-1:0] fwd_reg;  // forwarding snoop, kept open through quarantine
  reg [TRK_N-1:0] owner_valid_reg;
  reg [TRK_N*CS_W-1:0] owner_reg;

  wire [CS_N-1:0] one = {{(CS_N - 1) {1'b0}}, 1'b1};

  // INDEX DECODE
  reg [TRK_N-1:0] issue_select;
  reg [TRK_N-1:0] rsp_select;
  reg [TRK_N-1:0] dat_select;
  reg [TRK_N-1:0] timer_select;

  // Each select has its own block, so the issue valid, which depends on this
  // cycle's snoop expiry, does not seem to loop back into the timer read.
  always @* begin
    for (idx1 = 0; idx1 < TRK_N; idx1 = idx1 + 1) begin
      issue_select[idx1] = trk_snp_valid && (trk_snp_trk == idx1[TRK_W-1:0]);
    end
  end

  always @* begin
    for (idx1 = 0; idx1 < TRK_N; idx1 = idx1 + 1) begin
      rsp_select[idx1] = (rsp_trk == idx1[TRK_W-1:0]);
    end
  end

  always @* begin
    for (idx1 = 0; idx1 < TRK_N; idx1 = idx1 + 1) begin
      dat_select[idx1] = (dat_trk == idx1[TRK_W-1:0]);
    end
  end

  always @* begin
    for (idx1 = 0; idx1 < TRK_N; idx1 = idx1 + 1) begin
      timer_select[idx1] = (timer_trk == idx1[TRK_W-1:0]);
    end
  end

  // ISSUE DECODE
  // ReadOnceMakeInvalid sends SnpUnique to the owner and SnpMakeInvalid to
  // the other holders, so the owner's dirty data comes back for R.
  wire issue_unique_owner = (trk_snp_req_opcode == `MHN_OP_READ_ONCE_MAKE_INV) &&
      trk_snp_owner_valid;

  // PER-TARGET TABLE
  // A target counts as sent once it leaves unsent_reg, also when a
  // quarantine removed it. A port reads the job's row and then its slot.
  wire [TRK_N*ROW_W-1:0] target_table;

  genvar entry;
  generate
    for (entry = 0; entry < TRK_N; entry = entry + 1) begin : g_target
      assign target_table[entry*ROW_W+:ROW_W] = {
        targets_reg[entry*CS_N+:CS_N] & ~unsent_reg[entry*CS_N+:CS_N],
        waiting_reg[entry*CS_N+:CS_N],
        half_reg[entry*CS_N+:CS_N],
        presence_reg[entry*CS_N+:CS_N]
      };
    end
  endgenerate

  // RSP AND DAT PORTS
  wire [DOP_W-1:0] dat_first_opcode;
  wire             dat_first_dirty;
  wire [ ST_W-1:0] dat_first_fwd;

  mhn_se_job_read u_read (
      .clk                 (clk),
      .trk_snp_valid       (trk_snp_valid),
      .trk_snp_trk         (trk_snp_trk),
      .trk_snp_opcode      (trk_snp_opcode),
      .trk_snp_addr        (trk_snp_addr),
      .trk_snp_dndp        (trk_snp_dndp),
      .trk_snp_owner_valid (trk_snp_owner_valid),
      .trk_snp_owner       (trk_snp_owner),
      .trk_snp_stash       (trk_snp_stash),
      .trk_snp_stash_slot  (trk_snp_stash_slot),
      .trk_snp_stash_opcode(trk_snp_stash_opcode),
      .issue_unique_owner  (issue_unique_owner),
      .active_flat         (active_reg),
      .fwd_flat            (fwd_reg),
      .accepted_flat       (accepted_reg),
      .target_table        (target_table),
      .rsp_trk             (rsp_trk),
      .rsp_slot_bit        (rsp_slot_bit),
      .rsp_active          (rsp_active),
      .rsp_fwd_job         (rsp_fwd_job),
      .rsp_sent            (rsp_sent),
      .rsp_waiting         (rsp_waiting),
      .rsp_half            (rsp_half),
      .rsp_is_owner        (rsp_is_owner),
      .rsp_in_presence     (rsp_in_presence),
      .rsp_dndp            (rsp_dndp),
      .rsp_plain_class     (rsp_plain_class),
      .rsp_stash_class     (rsp_stash_class),
      .rsp_stash_here      (rsp_stash_here),
      .rsp_unique_here     (rsp_unique_here),
      .rsp_addr            (rsp_addr),
      .dat_trk             (dat_trk),
      .dat_slot_bit        (dat_slot_bit),
      .dat_first_ok        (dat_first_ok),
      .dat_opcode          (dat_opcode),
      .dat_resp            (dat_resp),
      .dat_fwd_state       (dat_fwd_state),
      .dat_beat            (dat_beat),
      .dat_active          (dat_active),
      .dat_fwd_job         (dat_fwd_job),
      .dat_sent            (dat_sent),
      .dat_waiting         (dat_waiting),
      .dat_half            (dat_half),
      .dat_is_owner        (dat_is_owner),
      .dat_in_presence     (dat_in_presence),
      .dat_dndp            (dat_dndp),
      .dat_accepted        (dat_accepted),
      .dat_same_header     (dat_same_header),
      .dat_plain_class     (dat_plain_class),
      .dat_stash_class     (dat_stash_class),
      .dat_stash_here      (dat_stash_here),
      .dat_unique_here     (dat_unique_here),
      .dat_addr            (dat_addr),
      .dat_first_opcode    (dat_first_opcode),
      .dat_first_dirty     (dat_first_dirty),
      .dat_first_fwd       (dat_first_fwd)
  );

  // TIMER PORT
  mhn_se_expiry #(
      .SEQ_W(SEQ_W)
  ) u_expiry (
      .clk               (clk),
      .rst_n             (rst_n),
      .quarantined       (quarantined),
      .trk_snp_valid     (trk_snp_valid),
      .trk_snp_trk       (trk_snp_trk),
      .trk_snp_req_opcode(trk_snp_req_opcode),
      .trk_snp_req_txn   (trk_snp_req_txn),
      .trk_snp_addr      (trk_snp_addr),
      .issue_seq         (issue_seq),
      .active_flat       (active_reg),
      .fwd_flat          (fwd_reg),
      .waiting_flat      (waiting_reg),
      .rsp_answer        (rsp_answer),
      .rsp_trk           (rsp_trk),
      .rsp_slot          (rsp_slot),
      .dat_finish        (dat_finish),
      .dat_trk           (dat_trk),
      .dat_slot          (dat_slot),
      .timer_fire        (timer_fire),
      .timer_trk         (timer_trk),
      .timer_slot        (timer_slot),
      .timer_next_trk    (timer_next_trk),
      .timer_next_slot   (timer_next_slot),
      .timer_next_seq    (timer_next_seq),
      .timer_active      (timer_active),
      .timer_fwd_job     (timer_fwd_job),
      .timer_waiting     (timer_waiting),
      .timer_current     (timer_current),
      .timer_req_opcode  (timer_req_opcode),
      .timer_req_txn     (timer_req_txn),
      .timer_addr        (timer_addr)
  );

  // BUILD PORT
  mhn_se_build_fields u_build (
      .clk                 (clk),
      .trk_snp_valid       (trk_snp_valid),
      .trk_snp_trk         (trk_snp_trk),
      .trk_snp_opcode      (trk_snp_opcode),
      .trk_snp_addr        (trk_snp_addr),
      .trk_snp_fwd         (trk_snp_fwd),
      .trk_snp_fwd_nid     (trk_snp_fwd_nid),
      .trk_snp_fwd_txn     (trk_snp_fwd_txn),
      .trk_snp_ret_to_src  (trk_snp_ret_to_src),
      .trk_snp_dngtsd      (trk_snp_dngtsd),
      .trk_snp_dndp        (trk_snp_dndp),
      .trk_snp_lpid        (trk_snp_lpid),
      .trk_snp_lpid_valid  (trk_snp_lpid_valid),
      .trk_snp_owner       (trk_snp_owner),
      .trk_snp_stash       (trk_snp_stash),
      .trk_snp_stash_slot  (trk_snp_stash_slot),
      .trk_snp_stash_opcode(trk_snp_stash_opcode),
      .issue_unique_owner  (issue_unique_owner),
      .send_go             (send_go),
      .send_trk            (send_trk),
      .build_slot          (build_slot),
      .build_opcode        (build_opcode),
      .build_addr          (build_addr),
      .build_fwd_nid       (build_fwd_nid),
      .build_fwd_txn       (build_fwd_txn),
      .build_ret_to_src    (build_ret_to_src),
      .build_dngtsd        (build_dngtsd),
      .build_dndp          (build_dndp),
      .build_lpid          (build_lpid),
      .build_lpid_valid    (build_lpid_valid)
  );

  // SEND PICK
  // unsent_reg already leaves out the targets quarantined in the cycle
  // before, so the pick does not wait for this cycle's quarantine. A target
  // quarantined in the pick cycle is dropped in mhn_se_send's build stage.
  // Each job's first unsent target is found from the registers beside the
  // arbiter, and the one-hot grant selects it, so the pick drives send_slot
  // through an AND-OR and no index decode.
  reg  [     TRK_N-1:0] send_request;
  wire [     TRK_N-1:0] send_grant;
  reg  [TRK_N*CS_N-1:0] first_unsent_flat;
  reg  [TRK_N*CS_W-1:0] first_slot_flat;
  reg  [CS_W*TRK_N-1:0] send_slot_terms;

  always @* begin : comb_first_unsent
    integer slot;
    reg [CS_N-1:0] unsent_row;
    reg [CS_N-1:0] first_unsent;
    for (idx2 = 0; idx2 < TRK_N; idx2 = idx2 + 1) begin
      unsent_row = unsent_reg[idx2*CS_N+:CS_N];
      send_request[idx2] = active_reg[idx2] && |unsent_row;
      first_unsent = unsent_row & (~unsent_row + one);
      first_unsent_flat[idx2*CS_N+:CS_N] = first_unsent;
      first_slot_flat[idx2*CS_W+:CS_W] = {CS_W{1'b0}};
      for (slot = 0; slot < CS_N; slot = slot + 1) begin
        if (first_unsent[slot]) begin
          first_slot_flat[idx2*CS_W+:CS_W] = slot[CS_W-1:0];
        end
      end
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

  always @* begin : comb_send_slot
    integer bit_index;
    for (idx2 = 0; idx2 < TRK_N; idx2 = idx2 + 1) begin
      for (bit_index = 0; bit_index < CS_W; bit_index = bit_index + 1) begin
        send_slot_terms[bit_index*TRK_N+idx2] = send_grant[idx2] &&
            first_slot_flat[idx2*CS_W+bit_index];
      end
    end
    for (bit_index = 0; bit_index < CS_W; bit_index = bit_index + 1) begin
      send_slot[bit_index] = |send_slot_terms[bit_index*TRK_N+:TRK_N];
    end
  end

  // DONE PICK
  reg  [TRK_N-1:0] done_request;
  wire [TRK_N-1:0] done_grant;
  wire             done_any;
  wire [TRK_W-1:0] done_trk;

  always @* begin
    for (idx4 = 0; idx4 < TRK_N; idx4 = idx4 + 1) begin
      done_request[idx4] = active_reg[idx4] && (waiting_reg[idx4*CS_N+:CS_N] == {CS_N{1'b0}}) &&
          !done_hold[idx4];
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
  wire [ CS_N-1:0] timer_onehot = one << timer_slot;
  wire [ CS_N-1:0] issue_quar = trk_snp_targets & quarantined;
  wire [ CS_N-1:0] issue_owner = one << trk_snp_owner;
  wire [TRK_N-1:0] send_select = send_grant & {TRK_N{send_go}};
  wire [TRK_N-1:0] done_select = done_grant & {TRK_N{done_any}};
  wire             dat_second_data = (dat_first_opcode != `MHN_DAT_SNP_RESP_DATA_PTL);
  wire             dat_second_fwded = (dat_first_opcode == `MHN_DAT_SNP_RESP_DATA_FWDED);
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
      if (issue_select[idx3]) begin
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

        if (send_select[idx3]) begin
          unsent_next[idx3*CS_N+:CS_N] = unsent_next[idx3*CS_N+:CS_N] &
              ~first_unsent_flat[idx3*CS_N+:CS_N];
        end

        // the owner's answer fell outside its set
        if ((rsp_lost && rsp_select[idx3]) || (dat_lost && dat_select[idx3])) begin
          out_owner_lost_next[idx3] = 1'b1;
        end

        // RSP answer
        if (rsp_answer && rsp_select[idx3]) begin
          clear = clear | rsp_slot_bit;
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
        if (dat_first && dat_select[idx3]) begin
          half_next[idx3*CS_N+:CS_N] = half_next[idx3*CS_N+:CS_N] | dat_slot_bit;
          if (dat_first_ok) begin
            accepted_next[idx3] = 1'b1;
          end
        end
        if (dat_finish && dat_select[idx3]) begin
          clear = clear | dat_slot_bit;
          if (dat_second_ok) begin
            out_data_next[idx3]  = dat_second_data;
            out_dirty_next[idx3] = dat_first_dirty;
            if (dat_second_fwded) begin
              out_fwded_next[idx3]                = 1'b1;
              out_fwd_state_next[idx3*ST_W+:ST_W] = dat_first_fwd;
            end
          end
        end

        // timeout
        if (timer_fire && timer_select[idx3]) begin
          clear                  = clear | timer_onehot;
          out_timeout_next[idx3] = 1'b1;
          if (owner_valid_reg[idx3] && (owner_reg[idx3*CS_W+:CS_W] == timer_slot)) begin
            out_owner_lost_next[idx3] = 1'b1;
          end
        end

        waiting_next[idx3*CS_N+:CS_N] = waiting_reg[idx3*CS_N+:CS_N] & ~clear;
        half_next[idx3*CS_N+:CS_N]    = half_next[idx3*CS_N+:CS_N] & ~clear;
        unsent_next[idx3*CS_N+:CS_N]  = unsent_next[idx3*CS_N+:CS_N] & ~quarantined;

        if (done_select[idx3]) begin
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
    for (idx6 = 0; idx6 < TRK_N; idx6 = idx6 + 1) begin
      if (issue_select[idx6]) begin
        targets_reg[idx6*CS_N+:CS_N]  <= trk_snp_targets;
        presence_reg[idx6*CS_N+:CS_N] <= trk_snp_presence;
        fwd_reg[idx6]                 <= trk_snp_fwd;
        owner_valid_reg[idx6]         <= trk_snp_owner_valid;
        owner_reg[idx6*CS_W+:CS_W]    <= trk_snp_owner;
      end
    end
  end

endmodule
