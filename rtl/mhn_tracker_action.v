// Tracker queued actions: memory reads and writes, data sends, atomics and posted-line forwarding.

`include "mhn_defs.vh"

module mhn_tracker_action (
    input  wire                                clk,
    input  wire                                rst_n,
    // entry allocation
    input  wire                                req_accept,
    input  wire [              `MHN_TRK_W-1:0] alloc_index,
    input  wire                                victim_alloc,
    input  wire                                victim_owner_lost,
    input  wire                                sweep_alloc,
    input  wire [              `MHN_TRK_W-1:0] spare_index,
    // L4 decision
    input  wire                                l4,
    input  wire                                l4_go,
    input  wire [              `MHN_TRK_W-1:0] l4_trk,
    input  wire                                l4_requester_quarantined,
    input  wire                                l4_pull_quarantined,
    input  wire                                l4_redo,
    input  wire                                l4_engine_go,
    input  wire                                l4_owner_quarantined,
    input  wire                                l4_snoop,
    input  wire                                l4_owner_discarded,
    input  wire                                l4_memory_read,
    input  wire                                pe_l4_valid,
    input  wire                                pe_l4_ds,
    input  wire                                pe_l4_rd,
    input  wire                                pe_l4_mw,
    input  wire                                pe_l4_pz,
    input  wire [               `MHN_ST_W-1:0] pe_l4_grant,
    // completion after snoops
    input  wire                                pe_cmp_valid,
    input  wire [              `MHN_TRK_W-1:0] pe_cmp_trk,
    input  wire                                pe_cmp_ds,
    input  wire                                pe_cmp_rd,
    input  wire                                pe_cmp_mw,
    input  wire                                pe_cmp_pz,
    input  wire [               `MHN_ST_W-1:0] pe_cmp_grant,
    input  wire                                se_done_valid,
    input  wire [              `MHN_TRK_W-1:0] se_done_trk,
    input  wire                                se_done_data,
    input  wire                                se_done_dirty,
    input  wire                                se_done_owner_lost,
    // scheduler and input events
    input  wire                                write_data_take,
    input  wire [              `MHN_TRK_W-1:0] write_data_index,
    input  wire                                write_data_last,
    input  wire                                write_data_write,
    input  wire                                atomic_slot_fire,
    input  wire [              `MHN_TRK_N-1:0] atomic_slot_grant,
    input  wire [              `MHN_TRK_N-1:0] atomic_compdata_go,
    input  wire                                atomic_exec_fire,
    input  wire [              `MHN_TRK_N-1:0] atomic_exec_grant,
    input  wire                                atomic_check_fire,
    input  wire [              `MHN_TRK_N-1:0] atomic_check_grant,
    input  wire                                at_check_valid,
    input  wire [              `MHN_TRK_W-1:0] at_check_trk,
    input  wire                                at_done_valid,
    input  wire [              `MHN_TRK_W-1:0] at_done_trk,
    input  wire                                at_done_poison,
    input  wire                                at_done_unchanged,
    input  wire [              `MHN_TRK_N-1:0] quarantine_wait_end,
    input  wire                                mi_mr_done_valid,
    input  wire [              `MHN_TRK_W-1:0] mi_mr_done_trk,
    input  wire [                         1:0] mi_mr_done_sent,
    input  wire                                check_fire,
    input  wire [              `MHN_TRK_N-1:0] check_grant,
    input  wire                                check_is_read,
    input  wire                                check_clear,
    input  wire                                check_forward,
    input  wire                                check_copy,
    input  wire [              `MHN_TRK_W-1:0] forward_source,
    input  wire                                db_cp_done_valid,
    input  wire [              `MHN_TRK_W-1:0] db_cp_done_trk,
    input  wire [              `MHN_TRK_W-1:0] db_cp_done_src,
    input  wire [              `MHN_TRK_N-1:0] post_match,
    input  wire                                data_send_fire,
    input  wire [              `MHN_TRK_N-1:0] data_send_grant,
    input  wire                                db_ds_done_valid,
    input  wire [              `MHN_TRK_W-1:0] db_ds_done_trk,
    input  wire                                memory_write_fire,
    input  wire [              `MHN_TRK_N-1:0] memory_write_grant,
    input  wire                                mi_mw_done_valid,
    input  wire [              `MHN_TRK_W-1:0] mi_mw_done_trk,
    input  wire [              `MHN_TRK_N-1:0] timer_expired,
    input  wire [              `MHN_TRK_N-1:0] timer_write_data,
    // entry record and wait state
    input  wire [              `MHN_TRK_N-1:0] is_atomic_reg,
    input  wire [              `MHN_TRK_N-1:0] atomic_data_reg,
    input  wire [              `MHN_TRK_N-1:0] snoop_outstanding_reg,
    input  wire [              `MHN_TRK_N-1:0] write_data_expected_reg,
    input  wire [            `MHN_TRK_N*2-1:0] write_mode_flat,
    input  wire [              `MHN_TRK_N-1:0] requester_owner_reg,
    input  wire [              `MHN_TRK_N-1:0] write_waits_snoop_reg,
    input  wire [              `MHN_TRK_N-1:0] write_without_data_reg,
    input  wire [              `MHN_TRK_N-1:0] dirty_snoop_data_reg,
    input  wire [              `MHN_TRK_N-1:0] pulled_write_reg,
    input  wire [              `MHN_TRK_N-1:0] pull_lookup_wanted_reg,
    input  wire [              `MHN_TRK_N-1:0] line_whole,
    input  wire [              `MHN_TRK_N-1:0] compack_received_reg,
    input  wire [            `MHN_TRK_N*2-1:0] response_error_flat,
    input  wire                                compack_take,
    input  wire [              `MHN_TRK_W-1:0] compack_index,
    // action state
    output reg  [              `MHN_TRK_N-1:0] memory_read_queued_reg,
    output reg  [              `MHN_TRK_N-1:0] pull_filled_reg,
    output reg  [              `MHN_TRK_N-1:0] poison_write_queued_reg,
    output reg  [              `MHN_TRK_N-1:0] memory_read_outstanding_reg,
    output reg  [              `MHN_TRK_N-1:0] memory_read_for_poison_reg,
    output reg  [              `MHN_TRK_N-1:0] data_send_queued_reg,
    output wire [            `MHN_TRK_N*2-1:0] data_send_beats_flat,
    output reg  [              `MHN_TRK_N-1:0] data_send_outstanding_reg,
    output reg  [              `MHN_TRK_N-1:0] memory_write_queued_reg,
    output reg  [              `MHN_TRK_N-1:0] memory_write_poisoned_reg,
    output reg  [              `MHN_TRK_N-1:0] memory_write_outstanding_reg,
    output reg  [              `MHN_TRK_N-1:0] memory_write_held_reg,
    output wire [    `MHN_TRK_N*`MHN_ST_W-1:0] granted_state_flat,
    output reg  [              `MHN_TRK_N-1:0] atomic_slot_wanted_reg,
    output reg  [              `MHN_TRK_N-1:0] atomic_compdata_wanted_reg,
    output reg  [              `MHN_TRK_N-1:0] atomic_check_wanted_reg,
    output reg  [              `MHN_TRK_N-1:0] atomic_check_running_reg,
    output reg  [              `MHN_TRK_N-1:0] atomic_exec_wanted_reg,
    output reg  [              `MHN_TRK_N-1:0] atomic_running_reg,
    output reg  [              `MHN_TRK_N-1:0] atomic_line_loaded_reg,
    output reg  [              `MHN_TRK_N-1:0] owner_discarded_reg,
    output wire [              `MHN_TRK_N-1:0] pull_discard_mark,
    // forwarding from posted lines
    output reg  [              `MHN_TRK_N-1:0] newest_post_reg,
    output reg  [              `MHN_TRK_N-1:0] forward_source_busy_reg,
    output reg  [              `MHN_TRK_N-1:0] send_other_line_reg,
    output wire [   `MHN_TRK_N*`MHN_TRK_W-1:0] send_line_index_flat
);

  localparam integer N = `MHN_TRK_N;
  localparam integer TW = `MHN_TRK_W;

  // STATE
  reg [N-1:0] memory_read_queued_next;
  reg [N-1:0] pull_fill_reg;  // a pulled write's line is being made whole before its lookup
  reg [N-1:0] pull_fill_next;
  reg [N-1:0] pull_filled_next;
  reg [N-1:0] poison_write_queued_next;  // read, then write all poisoned
  reg [N-1:0] memory_read_outstanding_next;
  reg [N-1:0] memory_read_for_poison_next;
  reg [N-1:0] data_send_queued_next;
  reg [1:0] data_send_beats_reg[0:N-1];
  reg [1:0] data_send_beats_next[0:N-1];
  reg [N-1:0] data_send_outstanding_next;
  reg [N-1:0] memory_write_queued_next;
  reg [N-1:0] memory_write_poisoned_next;
  reg [N-1:0] memory_write_outstanding_next;  // until B
  reg [N-1:0] memory_write_held_next;  // post waits for the read of a poisoned line
  reg [N-1:0] memory_write_behind_reg;  // R's write waits for its poisoned line's B
  reg [N-1:0] memory_write_behind_next;
  reg [`MHN_ST_W-1:0] granted_state_reg[0:N-1];
  reg [`MHN_ST_W-1:0] granted_state_next[0:N-1];
  reg [N-1:0] atomic_slot_wanted_next;
  reg [N-1:0] atomic_compdata_wanted_next;
  reg [N-1:0] atomic_check_wanted_next;
  reg [N-1:0] atomic_check_running_next;
  reg [N-1:0] atomic_exec_wanted_next;
  reg [N-1:0] atomic_running_next;
  reg [N-1:0] atomic_line_loaded_next;
  reg [N-1:0] atomic_line_dirty_reg;  // old line came with dirty snoop data
  reg [N-1:0] atomic_line_dirty_next;
  reg [N-1:0] owner_discarded_next;  // a WriteUniqueFull dropped the owner's dirty copy
  reg [N-1:0] newest_post_next;
  reg [N-1:0] forward_source_busy_next;
  reg [N-1:0] send_other_line_next;
  reg [TW-1:0] send_line_index_reg[0:N-1];
  reg [TW-1:0] send_line_index_next[0:N-1];

  // ENTRY FIELDS
  wire [1:0] write_mode_of[0:N-1];
  wire [1:0] response_error_of[0:N-1];

  // FLAT OUTPUTS
  genvar g;
  generate
    for (g = 0; g < N; g = g + 1) begin : g_flat
      assign write_mode_of[g] = write_mode_flat[g*2+:2];
      assign data_send_beats_flat[g*2+:2] = data_send_beats_reg[g];
      assign granted_state_flat[g*`MHN_ST_W+:`MHN_ST_W] = granted_state_reg[g];
      assign response_error_of[g] = response_error_flat[g*2+:2];
      assign send_line_index_flat[g*TW+:TW] = send_line_index_reg[g];
    end
  endgenerate

  // PULL FILL START
  // A pulled write that discarded an owner's copy reads nothing. The line
  // mark poisons every chunk R did not fully write and so makes it whole,
  // and a fill ahead of the mark would hide those chunks from it.
  wire [N-1:0] pull_fill_start = pull_lookup_wanted_reg & ~write_data_expected_reg & ~snoop_outstanding_reg &
      ~write_waits_snoop_reg & ~line_whole & ~pull_fill_reg & ~pull_filled_reg;
  assign pull_discard_mark = pull_fill_start & owner_discarded_reg;

  // A finished send from another entry's line frees that line.
  wire send_done_other = db_ds_done_valid & send_other_line_reg[db_ds_done_trk];
  wire [TW-1:0] send_done_line = send_line_index_reg[db_ds_done_trk];

  // ACTIONS FROM THE REQUEST TABLE (NO SNOOP) OR THE COMPLETION TABLE
  // A completion that finds R's CompAck already in follows a forwarding
  // snoop whose owner sent R its data and then timed out (or was lost): R
  // has its line and may have reused its TxnID, so R gets nothing more and
  // only the line's poisoning and writes are kept.
  wire action_l4 = l4_go & pe_l4_valid;
  wire completion_after_ack = compack_received_reg[pe_cmp_trk] |
      (compack_take & (compack_index == pe_cmp_trk));
  reg action_valid;
  reg action_from_l4;
  reg action_data_send;
  reg action_read;
  reg action_memory_write;
  reg action_poison;
  reg [`MHN_ST_W-1:0] action_granted_state;
  reg own_write;
  reg own_write_poisoned;
  reg poison_line_waiting;
  reg poison_line_posted;

  // NEXT STATE
  always @(*) begin : comb_1
    integer i;
    memory_read_queued_next       = memory_read_queued_reg;
    pull_fill_next                = pull_fill_reg;
    pull_filled_next              = pull_filled_reg;
    poison_write_queued_next      = poison_write_queued_reg;
    memory_read_outstanding_next  = memory_read_outstanding_reg;
    memory_read_for_poison_next   = memory_read_for_poison_reg;
    data_send_queued_next         = data_send_queued_reg;
    data_send_outstanding_next    = data_send_outstanding_reg;
    memory_write_queued_next      = memory_write_queued_reg;
    memory_write_poisoned_next    = memory_write_poisoned_reg;
    memory_write_outstanding_next = memory_write_outstanding_reg;
    memory_write_behind_next      = memory_write_behind_reg;
    atomic_slot_wanted_next       = atomic_slot_wanted_reg;
    atomic_compdata_wanted_next   = atomic_compdata_wanted_reg;
    atomic_check_wanted_next      = atomic_check_wanted_reg;
    atomic_check_running_next     = atomic_check_running_reg;
    atomic_exec_wanted_next       = atomic_exec_wanted_reg;
    atomic_running_next           = atomic_running_reg;
    atomic_line_loaded_next       = atomic_line_loaded_reg;
    atomic_line_dirty_next        = atomic_line_dirty_reg;
    owner_discarded_next          = owner_discarded_reg;
    newest_post_next              = newest_post_reg;
    forward_source_busy_next      = forward_source_busy_reg;
    send_other_line_next          = send_other_line_reg;
    action_from_l4                = 1'b0;
    action_valid                  = 1'b0;
    action_data_send              = 1'b0;
    action_read                   = 1'b0;
    action_memory_write           = 1'b0;
    action_poison                 = 1'b0;
    action_granted_state          = `MHN_ST_I;
    own_write                     = 1'b0;
    own_write_poisoned            = 1'b0;
    poison_line_waiting           = 1'b0;
    poison_line_posted            = 1'b0;

    for (i = 0; i < N; i = i + 1) begin
      data_send_beats_next[i] = data_send_beats_reg[i];
      granted_state_next[i]   = granted_state_reg[i];
      send_line_index_next[i] = send_line_index_reg[i];

      // a new entry starts with nothing outstanding
      if ((req_accept && (alloc_index == i[TW-1:0])) ||
          ((victim_alloc || sweep_alloc) && (spare_index == i[TW-1:0]))) begin
        memory_read_queued_next[i]       = 1'b0;
        poison_write_queued_next[i]      = 1'b0;
        memory_read_outstanding_next[i]  = 1'b0;
        data_send_queued_next[i]         = 1'b0;
        data_send_outstanding_next[i]    = 1'b0;
        memory_write_queued_next[i]      = 1'b0;
        memory_write_poisoned_next[i]    = 1'b0;
        memory_write_outstanding_next[i] = 1'b0;
        memory_write_behind_next[i]      = 1'b0;
        pull_fill_next[i]                = 1'b0;
        pull_filled_next[i]              = 1'b0;
        atomic_slot_wanted_next[i]       = 1'b0;
        atomic_compdata_wanted_next[i]   = 1'b0;
        atomic_check_wanted_next[i]      = 1'b0;
        atomic_check_running_next[i]     = 1'b0;
        atomic_exec_wanted_next[i]       = 1'b0;
        atomic_running_next[i]           = 1'b0;
        atomic_line_loaded_next[i]       = 1'b0;
        atomic_line_dirty_next[i]        = 1'b0;
        owner_discarded_next[i]          = 1'b0;
        newest_post_next[i]              = 1'b0;
        forward_source_busy_next[i]      = 1'b0;
        send_other_line_next[i]          = 1'b0;
        granted_state_next[i]            = `MHN_ST_I;
      end
      if (sweep_alloc && !victim_alloc && (spare_index == i[TW-1:0])) begin
        poison_write_queued_next[i] = 1'b1;
      end
      if (victim_owner_lost && (spare_index == i[TW-1:0])) begin
        poison_write_queued_next[i] = 1'b1;
      end

      // L4 outcome; a quarantined requester or stashee gets only a response
      if (l4 && (l4_trk == i[TW-1:0]) && !l4_requester_quarantined && !l4_pull_quarantined &&
          !l4_redo) begin
        if (l4_owner_quarantined) begin
          poison_write_queued_next[i] = 1'b1;
        end
        if (l4_engine_go && is_atomic_reg[i]) begin
          atomic_slot_wanted_next[i]     = 1'b1;
          atomic_exec_wanted_next[i]     = 1'b1;
          atomic_compdata_wanted_next[i] = atomic_data_reg[i];
          atomic_check_wanted_next[i]    = atomic_data_reg[i];
          atomic_check_running_next[i]   = 1'b0;
          atomic_line_loaded_next[i]     = 1'b0;
          atomic_line_dirty_next[i]      = 1'b0;
        end
        if (l4_memory_read) begin
          memory_read_outstanding_next[i] = 1'b1;
          memory_read_for_poison_next[i]  = 1'b0;
        end
        owner_discarded_next[i] = l4_owner_discarded;
      end

      // request or completion table actions
      action_from_l4 = action_l4 && (l4_trk == i[TW-1:0]);
      action_valid = action_from_l4 || (pe_cmp_valid && (pe_cmp_trk == i[TW-1:0]));
      action_data_send = action_from_l4 ? pe_l4_ds : (pe_cmp_ds & ~completion_after_ack);
      action_read               = action_from_l4 ? (pe_l4_rd & ~l4_memory_read) :
          (pe_cmp_rd & ~completion_after_ack);
      action_memory_write = action_from_l4 ? pe_l4_mw : pe_cmp_mw;
      action_poison = action_from_l4 ? pe_l4_pz : pe_cmp_pz;
      action_granted_state = action_from_l4 ? pe_l4_grant : pe_cmp_grant;
      if (action_valid) begin
        granted_state_next[i] = action_granted_state;
        if (action_data_send) begin
          data_send_queued_next[i] = 1'b1;
          data_send_beats_next[i]  = 2'b11;
        end
        if (action_read && action_from_l4 && pulled_write_reg[i] && (line_whole[i] || pull_filled_reg[i])) begin
          data_send_queued_next[i] = 1'b1;
          data_send_beats_next[i]  = 2'b11;
        end else if (action_read) begin
          memory_read_queued_next[i] = 1'b1;
        end
        if (action_memory_write) begin
          memory_write_queued_next[i]   = 1'b1;
          memory_write_poisoned_next[i] = 1'b0;
        end
        if (action_poison) begin
          poison_write_queued_next[i] = 1'b1;
        end
      end

      // snoop outcome
      if (se_done_valid && (se_done_trk == i[TW-1:0]) && is_atomic_reg[i] && se_done_data &&
          !se_done_owner_lost) begin
        atomic_line_loaded_next[i] = 1'b1;
      end
      // Partial dirty snoop data is posted too, merged over memory.
      if (se_done_valid && (se_done_trk == i[TW-1:0]) && is_atomic_reg[i] && !se_done_owner_lost) begin
        atomic_line_dirty_next[i] = se_done_dirty;
      end
      // Without R's data the line is still posted when it holds dirty snoop
      // data, or written whole and poisoned in place of an owner's discarded
      // copy, because R's data counts as cancelled.
      own_write = 1'b0;
      own_write_poisoned = 1'b0;
      if (write_waits_snoop_reg[i] && !snoop_outstanding_reg[i] &&
          (!write_without_data_reg[i] || dirty_snoop_data_reg[i] || owner_discarded_reg[i])) begin
        own_write = 1'b1;
        own_write_poisoned = write_without_data_reg[i] & ~dirty_snoop_data_reg[i] &
            owner_discarded_reg[i];
      end

      // write data
      if (write_data_take && (write_data_index == i[TW-1:0]) && write_data_last) begin
        if (write_data_write && !snoop_outstanding_reg[i] &&
            !(l4_snoop && (l4_trk == i[TW-1:0])) && !pulled_write_reg[i]) begin
          own_write = 1'b1;
          own_write_poisoned = 1'b0;
        end
      end

      // R's own write follows a lost owner's poisoned line to memory. It
      // waits aside until that line is posted, then queued until its B. A
      // poisoned write of R's own adds nothing to that line.
      poison_line_waiting = poison_write_queued_reg[i] |
          (memory_read_outstanding_reg[i] & memory_read_for_poison_reg[i]) |
          (memory_write_queued_reg[i] & memory_write_poisoned_reg[i] & ~memory_write_outstanding_reg[i]);
      poison_line_posted = memory_write_outstanding_reg[i] & memory_write_poisoned_reg[i];
      if (own_write && !(own_write_poisoned && (poison_line_waiting || poison_line_posted))) begin
        if (poison_line_waiting) begin
          memory_write_behind_next[i] = 1'b1;
        end else if (poison_line_posted) begin
          memory_write_queued_next[i] = 1'b1;
          memory_write_behind_next[i] = 1'b1;
        end else begin
          memory_write_queued_next[i]   = 1'b1;
          memory_write_poisoned_next[i] = own_write_poisoned;
        end
      end

      // atomic slot, CompData of the old line, execution and result
      if (atomic_slot_fire && atomic_slot_grant[i]) begin
        atomic_slot_wanted_next[i] = 1'b0;
      end
      // poison check of the target before the CompData of the old line
      if (atomic_check_fire && atomic_check_grant[i]) begin
        atomic_check_wanted_next[i]  = 1'b0;
        atomic_check_running_next[i] = 1'b1;
      end
      if (at_check_valid && (at_check_trk == i[TW-1:0])) begin
        atomic_check_running_next[i] = 1'b0;
      end
      if (atomic_compdata_go[i]) begin
        atomic_compdata_wanted_next[i] = 1'b0;
        data_send_queued_next[i]       = 1'b1;
        data_send_beats_next[i]        = 2'b11;
        granted_state_next[i]          = `MHN_ST_I;
      end
      if (atomic_exec_fire && atomic_exec_grant[i]) begin
        atomic_exec_wanted_next[i] = 1'b0;
        atomic_running_next[i]     = 1'b1;
      end
      if (at_done_valid && (at_done_trk == i[TW-1:0])) begin
        atomic_running_next[i] = 1'b0;
        // a compare that does not match leaves memory as it is
        if (atomic_line_dirty_reg[i] ||
            (!at_done_poison && !at_done_unchanged && (response_error_of[i] == `MHN_ERR_OK))) begin
          memory_write_queued_next[i]   = 1'b1;
          memory_write_poisoned_next[i] = 1'b0;
        end
      end

      // waits on a quarantined node
      if (quarantine_wait_end[i] && write_data_expected_reg[i] && !atomic_slot_wanted_reg[i]) begin
        if ((write_mode_of[i] == `MHN_WD_COPYBACK) && requester_owner_reg[i]) begin
          poison_write_queued_next[i] = 1'b1;
        end
      end

      // memory read done
      if (mi_mr_done_valid && (mi_mr_done_trk == i[TW-1:0])) begin
        memory_read_outstanding_next[i] = 1'b0;
        if (memory_read_for_poison_reg[i]) begin
          memory_write_queued_next[i]   = 1'b1;
          memory_write_poisoned_next[i] = 1'b1;
          if (memory_write_queued_reg[i] && !memory_write_poisoned_reg[i]) begin
            memory_write_behind_next[i] = 1'b1;
          end
        end else if (is_atomic_reg[i]) begin
          atomic_line_loaded_next[i] = 1'b1;
        end else if (pull_fill_reg[i]) begin
          pull_fill_next[i]   = 1'b0;
          pull_filled_next[i] = 1'b1;
        end else if (mi_mr_done_sent != 2'b11) begin
          data_send_queued_next[i] = 1'b1;
          data_send_beats_next[i]  = ~mi_mr_done_sent;
        end
      end

      // A pulled write's line is made whole before the second lookup, so
      // the stashee is checked at a lookup that sends the line at once.
      if (pull_discard_mark[i]) begin
        pull_filled_next[i] = 1'b1;
      end else if (pull_fill_start[i]) begin
        memory_read_queued_next[i] = 1'b1;
        pull_fill_next[i]          = 1'b1;
      end

      // posted-write check and memory read issue
      if (check_fire && check_grant[i] && check_is_read && check_clear) begin
        memory_read_outstanding_next[i] = 1'b1;
        if (poison_write_queued_reg[i]) begin
          poison_write_queued_next[i]    = 1'b0;
          memory_read_for_poison_next[i] = 1'b1;
        end else begin
          memory_read_queued_next[i]     = 1'b0;
          memory_read_for_poison_next[i] = 1'b0;
        end
      end

      // read served from the newest whole posted line of the address
      if (check_forward && check_grant[i]) begin
        memory_read_queued_next[i] = 1'b0;
        data_send_queued_next[i]   = 1'b1;
        data_send_beats_next[i]    = 2'b11;
        send_other_line_next[i]    = 1'b1;
        send_line_index_next[i]    = forward_source;
      end
      if ((check_forward || check_copy) && (forward_source == i[TW-1:0])) begin
        forward_source_busy_next[i] = 1'b1;
      end
      if (send_done_other && (send_done_line == i[TW-1:0])) begin
        forward_source_busy_next[i] = 1'b0;
      end

      // line filled from the newest whole posted line, as by a memory read
      if (check_copy && check_grant[i]) begin
        memory_read_queued_next[i]      = 1'b0;
        memory_read_outstanding_next[i] = 1'b1;
        memory_read_for_poison_next[i]  = 1'b0;
      end
      if (db_cp_done_valid && (db_cp_done_trk == i[TW-1:0])) begin
        memory_read_outstanding_next[i] = 1'b0;
        if (is_atomic_reg[i]) begin
          atomic_line_loaded_next[i] = 1'b1;
        end else if (pull_fill_reg[i]) begin
          pull_fill_next[i]   = 1'b0;
          pull_filled_next[i] = 1'b1;
        end else begin
          data_send_queued_next[i] = 1'b1;
          data_send_beats_next[i]  = 2'b11;
        end
      end
      if (db_cp_done_valid && (db_cp_done_src == i[TW-1:0])) begin
        forward_source_busy_next[i] = 1'b0;
      end

      // data send
      if (data_send_fire && data_send_grant[i]) begin
        data_send_queued_next[i]      = 1'b0;
        data_send_outstanding_next[i] = 1'b1;
      end
      if (db_ds_done_valid && (db_ds_done_trk == i[TW-1:0])) begin
        data_send_outstanding_next[i] = 1'b0;
        send_other_line_next[i]       = 1'b0;
      end

      // memory write; the newest post of an address hides the older ones
      if (memory_write_fire && memory_write_grant[i]) begin
        memory_write_queued_next[i]      = memory_write_behind_next[i];
        memory_write_outstanding_next[i] = 1'b1;
        newest_post_next[i]              = 1'b1;
      end else if (memory_write_fire && post_match[i]) begin
        newest_post_next[i] = 1'b0;
      end
      if (mi_mw_done_valid && (mi_mw_done_trk == i[TW-1:0])) begin
        memory_write_outstanding_next[i] = 1'b0;
        if (memory_write_behind_next[i]) begin
          memory_write_poisoned_next[i] = 1'b0;
          memory_write_behind_next[i]   = 1'b0;
        end
      end

      // write data timeout
      if (timer_expired[i] && timer_write_data[i] && (write_mode_of[i] == `MHN_WD_COPYBACK) &&
          requester_owner_reg[i]) begin
        poison_write_queued_next[i] = 1'b1;
      end
    end
  end

  // REGISTERS
  always @(posedge clk) begin : seq_2
    if (!rst_n) begin
      memory_read_queued_reg       <= {N{1'b0}};
      pull_fill_reg                <= {N{1'b0}};
      pull_filled_reg              <= {N{1'b0}};
      poison_write_queued_reg      <= {N{1'b0}};
      memory_read_outstanding_reg  <= {N{1'b0}};
      memory_read_for_poison_reg   <= {N{1'b0}};
      data_send_queued_reg         <= {N{1'b0}};
      data_send_outstanding_reg    <= {N{1'b0}};
      memory_write_queued_reg      <= {N{1'b0}};
      memory_write_poisoned_reg    <= {N{1'b0}};
      memory_write_outstanding_reg <= {N{1'b0}};
      atomic_slot_wanted_reg       <= {N{1'b0}};
      atomic_compdata_wanted_reg   <= {N{1'b0}};
      atomic_check_wanted_reg      <= {N{1'b0}};
      atomic_check_running_reg     <= {N{1'b0}};
      atomic_exec_wanted_reg       <= {N{1'b0}};
      atomic_running_reg           <= {N{1'b0}};
      atomic_line_loaded_reg       <= {N{1'b0}};
      atomic_line_dirty_reg        <= {N{1'b0}};
      owner_discarded_reg          <= {N{1'b0}};
      newest_post_reg              <= {N{1'b0}};
      forward_source_busy_reg      <= {N{1'b0}};
      send_other_line_reg          <= {N{1'b0}};
    end else begin
      memory_read_queued_reg       <= memory_read_queued_next;
      pull_fill_reg                <= pull_fill_next;
      pull_filled_reg              <= pull_filled_next;
      poison_write_queued_reg      <= poison_write_queued_next;
      memory_read_outstanding_reg  <= memory_read_outstanding_next;
      memory_read_for_poison_reg   <= memory_read_for_poison_next;
      data_send_queued_reg         <= data_send_queued_next;
      data_send_outstanding_reg    <= data_send_outstanding_next;
      memory_write_queued_reg      <= memory_write_queued_next;
      memory_write_poisoned_reg    <= memory_write_poisoned_next;
      memory_write_outstanding_reg <= memory_write_outstanding_next;
      atomic_slot_wanted_reg       <= atomic_slot_wanted_next;
      atomic_compdata_wanted_reg   <= atomic_compdata_wanted_next;
      atomic_check_wanted_reg      <= atomic_check_wanted_next;
      atomic_check_running_reg     <= atomic_check_running_next;
      atomic_exec_wanted_reg       <= atomic_exec_wanted_next;
      atomic_running_reg           <= atomic_running_next;
      atomic_line_loaded_reg       <= atomic_line_loaded_next;
      atomic_line_dirty_reg        <= atomic_line_dirty_next;
      owner_discarded_reg          <= owner_discarded_next;
      newest_post_reg              <= newest_post_next;
      forward_source_busy_reg      <= forward_source_busy_next;
      send_other_line_reg          <= send_other_line_next;
    end
  end

  // POSTS HELD FOR THE READ OF A POISONED LINE
  // Registered from the next state, so the write pick reads one flop.
  always @(*) begin : comb_held
    memory_write_held_next = poison_write_queued_next | (memory_read_outstanding_next & memory_read_for_poison_next);
  end

  always @(posedge clk) begin : seq_held
    if (!rst_n) begin
      memory_write_held_reg   <= {N{1'b0}};
      memory_write_behind_reg <= {N{1'b0}};
    end else begin
      memory_write_held_reg   <= memory_write_held_next;
      memory_write_behind_reg <= memory_write_behind_next;
    end
  end

  // Fields below are qualified by the state above and need no reset.
  always @(posedge clk) begin : seq_3
    integer i3;
    for (i3 = 0; i3 < N; i3 = i3 + 1) begin
      data_send_beats_reg[i3] <= data_send_beats_next[i3];
      granted_state_reg[i3]   <= granted_state_next[i3];
      send_line_index_reg[i3] <= send_line_index_next[i3];
    end
  end

endmodule
