// Tracker waits on other nodes: snoop jobs, CompAck, write data and stash offers, with timers and the faults they raise.

`include "mhn_defs.vh"

module mhn_tracker_wait (
    input  wire                               clk,
    input  wire                               rst_n,
    // entry allocation
    input  wire                               req_accept,
    input  wire [             `MHN_TRK_W-1:0] alloc_index,
    input  wire                               victim_alloc,
    input  wire                               victim_owner_lost,
    input  wire                               sweep_alloc,
    input  wire [             `MHN_TRK_W-1:0] spare_index,
    input  wire [           `MHN_CSLOT_N-1:0] sf_res_victim_presence,
    input  wire                               sf_res_victim_owner_valid,
    input  wire [           `MHN_CSLOT_W-1:0] sf_res_victim_owner,
    // L4 decision
    input  wire                               l4,
    input  wire                               l4_go,
    input  wire [             `MHN_TRK_W-1:0] l4_trk,
    input  wire                               l4_requester_quarantined,
    input  wire                               l4_pull_quarantined,
    input  wire                               l4_redo,
    input  wire                               l4_engine_go,
    input  wire                               l4_owner_quarantined,
    input  wire                               l4_snoop,
    input  wire                               l4_expect_compack,
    input  wire                               stash_path,
    input  wire                               sf_res_hit,
    input  wire                               sf_res_owner_valid,
    input  wire [           `MHN_CSLOT_W-1:0] sf_res_owner,
    input  wire                               sf_res_owner_quar,
    input  wire                               pe_wd_valid,
    input  wire [                        1:0] pe_wd_mode,
    input  wire                               pe_r_owner,
    input  wire                               pe_stash,
    input  wire                               pe_l4_valid,
    input  wire                               pe_l4_pz,
    // completion after snoops
    input  wire                               pe_cmp_valid,
    input  wire [             `MHN_TRK_W-1:0] pe_cmp_trk,
    input  wire                               pe_cmp_pz,
    input  wire                               se_done_valid,
    input  wire [             `MHN_TRK_W-1:0] se_done_trk,
    input  wire                               se_done_data,
    input  wire                               se_done_dirty,
    input  wire                               se_done_owner_lost,
    input  wire                               se_done_pull,
    input  wire                               se_done_fwded,
    input  wire                               se_done_timeout,
    input  wire                               pull_lookup_fire,
    input  wire [             `MHN_TRK_N-1:0] pull_lookup_grant,
    // scheduler and input events
    input  wire                               back_invalidation_fire,
    input  wire [             `MHN_TRK_N-1:0] back_invalidation_grant,
    input  wire                               line_clear_fire,
    input  wire [             `MHN_TRK_N-1:0] line_clear_grant,
    input  wire                               compack_take,
    input  wire [             `MHN_TRK_W-1:0] compack_index,
    input  wire                               snp_out_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // only opcode and TxnID of a snoop are used
    input  wire [             `MHN_SNP_W-1:0] snp_out_flit,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                               db_ds_done_valid,
    input  wire [             `MHN_TRK_W-1:0] db_ds_done_trk,
    input  wire                               mi_mr_done_valid,
    input  wire [             `MHN_TRK_W-1:0] mi_mr_done_trk,
    input  wire [                        1:0] mi_mr_done_sent,
    input  wire                               response_take,
    input  wire [             `MHN_TRK_N-1:0] response_grant,
    input  wire                               write_data_take,
    input  wire [             `MHN_TRK_W-1:0] write_data_index,
    input  wire [                        1:0] write_data_beat_bit,
    input  wire                               write_data_last,
    input  wire                               write_data_write,
    input  wire                               write_data_claim,
    input  wire                               write_data_full,
    input  wire [             `MHN_TRK_N-1:0] quarantine_wait_end,
    input  wire [             `MHN_TRK_N-1:0] timer_run,
    input  wire [             `MHN_TRK_N-1:0] timer_expired,
    input  wire [             `MHN_TRK_N-1:0] timer_write_data,
    input  wire [             `MHN_TRK_N-1:0] timer_pull,
    // owner's answer and expiry of a forwarding snoop, judged at the ports
    input  wire [             `MHN_TRK_N-1:0] forward_close,
    input  wire [             `MHN_TRK_N-1:0] forward_answer_fwded,
    // entry record and action state
    input  wire [             `MHN_TRK_N-1:0] is_atomic_reg,
    input  wire [             `MHN_TRK_N-1:0] pull_reg,
    input  wire [             `MHN_TRK_N-1:0] atomic_slot_wanted_reg,
    // wait state
    output reg  [             `MHN_TRK_N-1:0] compack_expected_reg,
    output reg  [             `MHN_TRK_N-1:0] compack_received_reg,
    output reg  [             `MHN_TRK_N-1:0] compack_timer_started_reg,
    output reg  [             `MHN_TRK_N-1:0] compack_open_reg,
    output reg  [             `MHN_TRK_N-1:0] forward_open_reg,
    output wire [             `MHN_TRK_N-1:0] timer_head_start,
    // CompAck phase events in the cycle they move the flag
    output wire                               forward_send,
    output wire [             `MHN_TRK_W-1:0] forward_send_index,
    output wire                               grant_start,
    output wire [             `MHN_TRK_W-1:0] grant_start_index,
    output wire                               send_start,
    output wire                               read_start,
    output reg  [             `MHN_TRK_N-1:0] snoop_outstanding_reg,
    output reg  [             `MHN_TRK_N-1:0] back_invalidation_queued_reg,
    output reg  [             `MHN_TRK_N-1:0] line_clear_queued_reg,
    output reg  [             `MHN_TRK_N-1:0] write_data_expected_reg,
    output wire [           `MHN_TRK_N*2-1:0] write_beats_flat,
    output wire [           `MHN_TRK_N*2-1:0] write_mode_flat,
    output reg  [             `MHN_TRK_N-1:0] requester_owner_reg,
    output reg  [             `MHN_TRK_N-1:0] write_waits_snoop_reg,
    output reg  [             `MHN_TRK_N-1:0] write_without_data_reg,
    output reg  [             `MHN_TRK_N-1:0] dirty_snoop_data_reg,
    output wire [             `MHN_TRK_N-1:0] line_whole,
    output reg  [             `MHN_TRK_N-1:0] forward_blocked_reg,
    output reg  [             `MHN_TRK_N-1:0] pull_lookup_wanted_reg,
    output reg  [             `MHN_TRK_N-1:0] pulled_write_reg,
    output wire [   `MHN_TRK_N*`MHN_TO_W-1:0] timer_flat,
    output reg  [             `MHN_TRK_N-1:0] dirty_claim_set,
    output reg  [             `MHN_TRK_N-1:0] write_data_timeout_set,
    output reg  [             `MHN_TRK_N-1:0] compack_timeout_set,
    output reg  [             `MHN_TRK_N-1:0] pull_timeout_set,
    output reg  [             `MHN_TRK_N-1:0] unexpected_ack_set,
    output wire [           `MHN_TRK_N*2-1:0] owner_lost_add_flat,
    output wire [`MHN_TRK_N*`MHN_CSLOT_W-1:0] recorded_owner_flat
);

  localparam integer N = `MHN_TRK_N;
  localparam integer TW = `MHN_TRK_W;

  // STATE
  reg [N-1:0] compack_expected_next;
  reg [N-1:0] compack_received_next;
  reg [N-1:0] compack_timer_started_next;
  reg [N-1:0] compack_open_next;
  reg [N-1:0] forward_open_next;  // forwarding snoop sent, its answer not yet in
  reg [N-1:0] snoop_outstanding_next;
  reg [N-1:0] back_invalidation_queued_next;
  reg [N-1:0] line_clear_queued_next;
  reg [N-1:0] write_data_expected_next;
  reg [1:0] write_beats_reg[0:N-1];
  reg [1:0] write_beats_next[0:N-1];
  reg [1:0] write_mode_reg[0:N-1];
  reg [1:0] write_mode_next[0:N-1];
  reg [N-1:0] requester_owner_next;
  reg [N-1:0] write_waits_snoop_next;
  reg [N-1:0] write_without_data_next;
  reg [N-1:0] dirty_snoop_data_next;
  reg [N-1:0] snoop_line_whole_reg;
  reg [N-1:0] snoop_line_whole_next;
  reg [1:0] write_beats_full_reg[0:N-1];  // R beats written with every byte enabled
  reg [1:0] write_beats_full_next[0:N-1];
  reg [N-1:0] forward_blocked_next;  // partial snoop data in the line, so memory must merge
  reg [N-1:0] stash_offer_pending_reg;
  reg [N-1:0] stash_offer_pending_next;
  reg [N-1:0] pull_lookup_wanted_next;
  reg [N-1:0] pulled_write_next;  // the line goes to the stashee, never to memory
  reg [N-1:0] write_written_reg;  // R's last beat carried data, not a cancel
  reg [N-1:0] write_written_next;
  reg [`MHN_TO_W-1:0] timer_reg[0:N-1];
  reg [`MHN_TO_W-1:0] timer_next[0:N-1];
  reg [1:0] owner_lost_add[0:N-1];  // OWNER_LOST faults raised this cycle
  reg [N-1:0] recorded_owner_valid_reg;
  reg [N-1:0] recorded_owner_valid_next;
  reg [`MHN_CSLOT_W-1:0] recorded_owner_reg[0:N-1];  // owner recorded at L4
  reg [`MHN_CSLOT_W-1:0] recorded_owner_next[0:N-1];

  // FLAT OUTPUTS
  genvar g;
  generate
    for (g = 0; g < N; g = g + 1) begin : g_flat
      assign write_beats_flat[g*2+:2] = write_beats_reg[g];
      assign write_mode_flat[g*2+:2] = write_mode_reg[g];
      assign timer_flat[g*`MHN_TO_W+:`MHN_TO_W] = timer_reg[g];

      assign recorded_owner_flat[g*`MHN_CSLOT_W+:`MHN_CSLOT_W] = recorded_owner_reg[g];
      assign owner_lost_add_flat[g*2+:2] = owner_lost_add[g];
      assign line_whole[g] = snoop_line_whole_reg[g] | (write_beats_full_reg[g] == 2'b11);
    end
  endgenerate

  // WRITES ENDING WITHOUT R'S DATA
  // A cancelled, timed-out or abandoned non-copy-back write still waits for
  // its snoops, and then posts the line when an owner passed dirty data.
  reg [N-1:0] write_keeps_snoop_data;
  always @(*) begin : comb_0
    integer k;
    for (k = 0; k < N; k = k + 1) begin
      write_keeps_snoop_data[k] = (write_mode_reg[k] == `MHN_WD_ALWAYS) & ~is_atomic_reg[k];
    end
  end

  // A response taken by the RSP output arbiter is valid at m_rsp in the next
  // cycle, when a dataless grant starts the CompAck wait.
  reg          grant_left_valid_reg;
  reg [TW-1:0] grant_left_index_reg;
  reg [TW-1:0] response_index;
  always @(*) begin : comb_grant_index
    integer ig;
    response_index = {TW{1'b0}};
    for (ig = 0; ig < N; ig = ig + 1) begin
      response_index = response_index | ({TW{response_grant[ig]}} & ig[TW-1:0]);
    end
  end
  always @(posedge clk) begin
    if (!rst_n) begin
      grant_left_valid_reg <= 1'b0;
      grant_left_index_reg <= {TW{1'b0}};
    end else begin
      grant_left_valid_reg <= response_take;
      grant_left_index_reg <= response_index;
    end
  end

  // FORWARDING SNOOP AT M_SNP
  wire [`MHN_SNP_OP_W-1:0] snp_out_opcode = snp_out_flit[`MHN_SNP_OPCODE];
  /* verilator lint_off UNUSEDSIGNAL */  // a snoop's TxnID is its entry index
  wire [`MHN_TXN_W-1:0] snp_out_txn = snp_out_flit[`MHN_SNP_TXN];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [TW-1:0] snp_out_index = snp_out_txn[TW-1:0];
  wire snp_out_forward;
  assign forward_send = snp_out_forward;
  assign forward_send_index = snp_out_index;
  assign snp_out_forward = snp_out_valid & ((snp_out_opcode == `MHN_SNP_SHARED_FWD) |
      (snp_out_opcode == `MHN_SNP_CLEAN_FWD) | (snp_out_opcode == `MHN_SNP_ONCE_FWD) |
      (snp_out_opcode == `MHN_SNP_NOT_SHARED_DIRTY_FWD) |
      (snp_out_opcode == `MHN_SNP_PREFER_UNIQUE_FWD) | (snp_out_opcode == `MHN_SNP_UNIQUE_FWD));

  // WAIT STARTS
  // Only a start of a CompAck wait that was not running moves the phase.
  wire [N-1:0] wait_idle = compack_expected_reg & ~compack_timer_started_reg;
  reg  [N-1:0] grant_start_entry;
  reg  [N-1:0] send_start_entry;
  reg  [N-1:0] read_start_entry;
  always @(*) begin : comb_starts
    integer is;
    for (is = 0; is < N; is = is + 1) begin
      grant_start_entry[is] = grant_left_valid_reg && (grant_left_index_reg == is[TW-1:0]) && !pull_reg[is];
      send_start_entry[is] = db_ds_done_valid && (db_ds_done_trk == is[TW-1:0]);
      read_start_entry[is] = mi_mr_done_valid && (mi_mr_done_trk == is[TW-1:0]) && (mi_mr_done_sent == 2'b11);
    end
  end
  assign grant_start       = |(grant_start_entry & wait_idle);
  assign grant_start_index = grant_left_index_reg;
  assign send_start        = |(send_start_entry & wait_idle);
  assign read_start        = |(read_start_entry & wait_idle);
  // The owner's forwarded answer starts the wait in its port cycle, which
  // was the cycle before, so the timer starts at one.
  assign timer_head_start  = forward_answer_fwded & wait_idle;

  // POISON ACTION OF THE REQUEST OR COMPLETION TABLE
  wire action_l4 = l4_go & pe_l4_valid;
  reg  action_from_l4;
  reg  action_poison;

  // NEXT STATE
  always @(*) begin : comb_1
    integer i;
    compack_expected_next         = compack_expected_reg;
    compack_received_next         = compack_received_reg;
    compack_timer_started_next    = compack_timer_started_reg;
    forward_open_next             = forward_open_reg;
    snoop_outstanding_next        = snoop_outstanding_reg;
    back_invalidation_queued_next = back_invalidation_queued_reg;
    line_clear_queued_next        = line_clear_queued_reg;
    write_data_expected_next      = write_data_expected_reg;
    requester_owner_next          = requester_owner_reg;
    write_waits_snoop_next        = write_waits_snoop_reg;
    write_without_data_next       = write_without_data_reg;
    dirty_snoop_data_next         = dirty_snoop_data_reg;
    snoop_line_whole_next         = snoop_line_whole_reg;
    forward_blocked_next          = forward_blocked_reg;
    stash_offer_pending_next      = stash_offer_pending_reg;
    pull_lookup_wanted_next       = pull_lookup_wanted_reg;
    pulled_write_next             = pulled_write_reg;
    write_written_next            = write_written_reg;
    dirty_claim_set               = {N{1'b0}};
    write_data_timeout_set        = {N{1'b0}};
    compack_timeout_set           = {N{1'b0}};
    pull_timeout_set              = {N{1'b0}};
    unexpected_ack_set            = {N{1'b0}};
    recorded_owner_valid_next     = recorded_owner_valid_reg;
    action_from_l4                = 1'b0;
    action_poison                 = 1'b0;

    for (i = 0; i < N; i = i + 1) begin
      write_beats_next[i] = write_beats_reg[i];
      write_mode_next[i] = write_mode_reg[i];
      write_beats_full_next[i] = write_beats_full_reg[i];

      recorded_owner_next[i] = recorded_owner_reg[i];
      owner_lost_add[i] = 2'd0;
      timer_next[i] = timer_run[i] ? ((&timer_reg[i]) ? timer_reg[i] : timer_reg[i] + 1'b1) :
          {{(`MHN_TO_W - 1) {1'b0}}, timer_head_start[i]};

      // a new entry starts with nothing outstanding
      if ((req_accept && (alloc_index == i[TW-1:0])) ||
          ((victim_alloc || sweep_alloc) && (spare_index == i[TW-1:0]))) begin
        compack_expected_next[i]         = 1'b0;
        compack_received_next[i]         = 1'b0;
        compack_timer_started_next[i]    = 1'b0;
        forward_open_next[i]             = 1'b0;
        snoop_outstanding_next[i]        = 1'b0;
        back_invalidation_queued_next[i] = 1'b0;
        line_clear_queued_next[i]        = 1'b0;
        write_data_expected_next[i]      = 1'b0;
        write_beats_next[i]              = 2'b00;
        write_waits_snoop_next[i]        = 1'b0;
        write_without_data_next[i]       = 1'b0;
        dirty_snoop_data_next[i]         = 1'b0;
        recorded_owner_valid_next[i]     = 1'b0;
        snoop_line_whole_next[i]         = 1'b0;
        write_beats_full_next[i]         = 2'b00;
        forward_blocked_next[i]          = 1'b0;
        stash_offer_pending_next[i]      = 1'b0;
        pull_lookup_wanted_next[i]       = 1'b0;
        pulled_write_next[i]             = 1'b0;
        write_written_next[i]            = 1'b0;
      end
      if (victim_alloc && (spare_index == i[TW-1:0])) begin
        back_invalidation_queued_next[i] = |sf_res_victim_presence;
        line_clear_queued_next[i]        = 1'b1;
        recorded_owner_valid_next[i]     = sf_res_victim_owner_valid;
        recorded_owner_next[i]           = sf_res_victim_owner;
        if (victim_owner_lost) begin
          owner_lost_add[i] = owner_lost_add[i] + 2'd1;
        end
      end
      if (sweep_alloc && !victim_alloc && (spare_index == i[TW-1:0])) begin
        line_clear_queued_next[i] = 1'b1;
      end

      // L4 outcome
      if (l4 && !l4_requester_quarantined && !l4_redo && (l4_trk == i[TW-1:0])) begin
        recorded_owner_next[i] = sf_res_owner;
        recorded_owner_valid_next[i] = sf_res_hit & (sf_res_owner_valid | sf_res_owner_quar);
        if (l4_owner_quarantined) begin
          owner_lost_add[i] = owner_lost_add[i] + 2'd1;
        end
        if (l4_snoop) begin
          snoop_outstanding_next[i] = 1'b1;
        end
        if (l4_engine_go && pe_stash) begin
          stash_offer_pending_next[i] = 1'b1;
        end
        if (l4_expect_compack && !stash_path) begin
          compack_expected_next[i] = 1'b1;
        end
        if (pe_wd_valid) begin
          write_data_expected_next[i] = 1'b1;
          write_beats_next[i]         = 2'b00;
          write_mode_next[i]          = pe_wd_mode;
          requester_owner_next[i]     = pe_r_owner;
        end
      end

      // poison action: the owner's line is lost
      action_from_l4 = action_l4 && (l4_trk == i[TW-1:0]);
      action_poison  = action_from_l4 ? pe_l4_pz :
          (pe_cmp_valid && (pe_cmp_trk == i[TW-1:0]) && pe_cmp_pz);
      if (action_poison && recorded_owner_valid_reg[i]) begin
        owner_lost_add[i] = owner_lost_add[i] + 2'd1;
      end

      // snoop outcome
      if (snp_out_forward && (snp_out_index == i[TW-1:0])) begin
        forward_open_next[i] = 1'b1;
      end
      if (forward_close[i]) begin
        forward_open_next[i] = 1'b0;
      end
      if (se_done_valid && (se_done_trk == i[TW-1:0])) begin
        snoop_outstanding_next[i] = 1'b0;
        dirty_snoop_data_next[i] = se_done_dirty & ~se_done_owner_lost;
        // R's CompAck came while the forwarding snoop was open, and the
        // owner answered within its set without forwarding.
        unexpected_ack_set[i]     = compack_received_reg[i] & ~se_done_fwded & ~se_done_owner_lost &
            ~se_done_timeout;
        if (se_done_data && !se_done_owner_lost) begin
          snoop_line_whole_next[i] = 1'b1;
        end
        if (se_done_dirty && !se_done_data) begin
          forward_blocked_next[i] = 1'b1;
        end
        // The offer ends with the job. A pull keeps the write in the line,
        // which memory may only fill, and holds it for the stashee.
        if (stash_offer_pending_reg[i]) begin
          stash_offer_pending_next[i] = 1'b0;
          if (se_done_pull) begin
            pull_lookup_wanted_next[i] = 1'b1;
            pulled_write_next[i]       = 1'b1;
            forward_blocked_next[i]    = 1'b1;
          end
        end
      end
      if (pull_lookup_fire && pull_lookup_grant[i]) begin
        pull_lookup_wanted_next[i] = 1'b0;
      end

      // A pulled write whose stashee is quarantined at its second lookup is
      // posted as the plain WriteUnique would post it.
      if (l4_pull_quarantined && (l4_trk == i[TW-1:0]) && pulled_write_reg[i]) begin
        pulled_write_next[i]       = 1'b0;
        write_waits_snoop_next[i]  = 1'b1;
        write_without_data_next[i] = ~write_written_reg[i];
      end
      if (write_waits_snoop_reg[i] && !snoop_outstanding_reg[i]) begin
        write_waits_snoop_next[i]  = 1'b0;
        write_without_data_next[i] = 1'b0;
      end

      // back-invalidation job issued, buffer line cleared
      if (back_invalidation_fire && back_invalidation_grant[i]) begin
        back_invalidation_queued_next[i] = 1'b0;
        snoop_outstanding_next[i]        = 1'b1;
      end
      if (line_clear_fire && line_clear_grant[i]) begin
        line_clear_queued_next[i] = 1'b0;
      end

      // The CompAck wait starts when the last beat of the data sent to the
      // data target has left, when the dataless grant has left, or when the
      // owner's forwarded answer is in. The first two are seen in the cycle
      // the flit is valid at its port, the answer in the cycle after. A
      // pull's data target is the stashee, which always gets CompData; the
      // RSP flits of a pulled entry (Comp, StashDone) go to the requester and
      // start no wait.
      if (compack_expected_reg[i] && (send_start_entry[i] || read_start_entry[i] ||
                                      grant_start_entry[i] || forward_answer_fwded[i])) begin
        compack_timer_started_next[i] = 1'b1;
      end

      // CompAck
      if (compack_take && (compack_index == i[TW-1:0])) begin
        compack_expected_next[i] = 1'b0;
        compack_received_next[i] = 1'b1;
      end

      // write data
      if (write_data_take && (write_data_index == i[TW-1:0])) begin
        write_beats_next[i] = write_beats_reg[i] | write_data_beat_bit;
        if (write_data_write && write_data_full) begin
          write_beats_full_next[i] = write_beats_full_reg[i] | write_data_beat_bit;
        end
        if (write_data_last) begin
          write_data_expected_next[i] = 1'b0;
          write_written_next[i]       = write_data_write;
          if (write_data_write) begin
            if (snoop_outstanding_reg[i] || (l4_snoop && (l4_trk == i[TW-1:0]))) begin
              write_waits_snoop_next[i]  = 1'b1;
              write_without_data_next[i] = 1'b0;
            end
          end else if (write_keeps_snoop_data[i]) begin
            // cancelled: the snooped dirty line must still reach memory
            write_waits_snoop_next[i]  = 1'b1;
            write_without_data_next[i] = 1'b1;
          end
          if (write_data_claim) begin
            dirty_claim_set[i] = 1'b1;
          end
        end
      end

      // waits on a quarantined node
      if (quarantine_wait_end[i] && write_data_expected_reg[i] && !atomic_slot_wanted_reg[i]) begin
        write_data_expected_next[i] = 1'b0;
        if (write_mode_reg[i] == `MHN_WD_COPYBACK) begin
          if (requester_owner_reg[i]) begin
            owner_lost_add[i] = owner_lost_add[i] + 2'd1;
          end
        end else if (write_keeps_snoop_data[i]) begin
          write_waits_snoop_next[i]  = 1'b1;
          write_without_data_next[i] = 1'b1;
        end
      end
      if (quarantine_wait_end[i] && compack_expected_reg[i]) begin
        compack_expected_next[i] = 1'b0;
      end

      // timer expiry
      if (timer_expired[i]) begin
        if (timer_write_data[i]) begin
          write_data_timeout_set[i]   = 1'b1;
          write_data_expected_next[i] = 1'b0;
          if ((write_mode_reg[i] == `MHN_WD_COPYBACK) && requester_owner_reg[i]) begin
            owner_lost_add[i] = owner_lost_add[i] + 2'd1;
          end
          if (write_keeps_snoop_data[i]) begin
            write_waits_snoop_next[i]  = 1'b1;
            write_without_data_next[i] = 1'b1;
          end
        end else if (timer_pull[i]) begin
          pull_timeout_set[i]      = 1'b1;
          compack_expected_next[i] = 1'b0;
        end else begin
          compack_timeout_set[i]   = 1'b1;
          compack_expected_next[i] = 1'b0;
        end
      end

      // a pulled write is never posted
      if (pulled_write_next[i]) begin
        write_waits_snoop_next[i]  = 1'b0;
        write_without_data_next[i] = 1'b0;
      end

      // A CompAck is taken once the grant has left, or while a forwarding
      // snoop is open, because the owner may have sent CompData to the data
      // target already. The flag is formed a cycle ahead, so the CompAck
      // take reads one flop per entry.
      compack_open_next[i] = compack_expected_next[i] &
          (compack_timer_started_next[i] | forward_open_next[i]);
    end
  end

  // REGISTERS
  always @(posedge clk) begin : seq_2
    integer i2;
    if (!rst_n) begin
      compack_expected_reg         <= {N{1'b0}};
      compack_received_reg         <= {N{1'b0}};
      compack_timer_started_reg    <= {N{1'b0}};
      compack_open_reg             <= {N{1'b0}};
      forward_open_reg             <= {N{1'b0}};
      snoop_outstanding_reg        <= {N{1'b0}};
      back_invalidation_queued_reg <= {N{1'b0}};
      line_clear_queued_reg        <= {N{1'b0}};
      write_data_expected_reg      <= {N{1'b0}};
      requester_owner_reg          <= {N{1'b0}};
      write_waits_snoop_reg        <= {N{1'b0}};
      write_without_data_reg       <= {N{1'b0}};
      dirty_snoop_data_reg         <= {N{1'b0}};
      snoop_line_whole_reg         <= {N{1'b0}};
      forward_blocked_reg          <= {N{1'b0}};
      stash_offer_pending_reg      <= {N{1'b0}};
      pull_lookup_wanted_reg       <= {N{1'b0}};
      pulled_write_reg             <= {N{1'b0}};
      write_written_reg            <= {N{1'b0}};
      recorded_owner_valid_reg     <= {N{1'b0}};
      for (i2 = 0; i2 < N; i2 = i2 + 1) begin
        write_beats_reg[i2]      <= 2'b00;
        write_beats_full_reg[i2] <= 2'b00;
        timer_reg[i2]            <= {`MHN_TO_W{1'b0}};
      end
    end else begin
      compack_expected_reg         <= compack_expected_next;
      compack_received_reg         <= compack_received_next;
      compack_timer_started_reg    <= compack_timer_started_next;
      compack_open_reg             <= compack_open_next;
      forward_open_reg             <= forward_open_next;
      snoop_outstanding_reg        <= snoop_outstanding_next;
      back_invalidation_queued_reg <= back_invalidation_queued_next;
      line_clear_queued_reg        <= line_clear_queued_next;
      write_data_expected_reg      <= write_data_expected_next;
      requester_owner_reg          <= requester_owner_next;
      write_waits_snoop_reg        <= write_waits_snoop_next;
      write_without_data_reg       <= write_without_data_next;
      dirty_snoop_data_reg         <= dirty_snoop_data_next;
      snoop_line_whole_reg         <= snoop_line_whole_next;
      forward_blocked_reg          <= forward_blocked_next;
      stash_offer_pending_reg      <= stash_offer_pending_next;
      pull_lookup_wanted_reg       <= pull_lookup_wanted_next;
      pulled_write_reg             <= pulled_write_next;
      write_written_reg            <= write_written_next;
      recorded_owner_valid_reg     <= recorded_owner_valid_next;
      for (i2 = 0; i2 < N; i2 = i2 + 1) begin
        write_beats_reg[i2]      <= write_beats_next[i2];
        write_beats_full_reg[i2] <= write_beats_full_next[i2];
        timer_reg[i2]            <= timer_next[i2];
      end
    end
  end

  // Fields below are qualified by the state above and need no reset.
  always @(posedge clk) begin : seq_3
    integer i3;
    for (i3 = 0; i3 < N; i3 = i3 + 1) begin
      write_mode_reg[i3]     <= write_mode_next[i3];

      recorded_owner_reg[i3] <= recorded_owner_next[i3];
    end
  end

endmodule
