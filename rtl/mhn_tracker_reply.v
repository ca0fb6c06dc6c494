// Tracker replies: queued responses, follow-ups and the RespErr each entry answers with.

`include "mhn_defs.vh"

module mhn_tracker_reply (
    input  wire                                clk,
    input  wire                                rst_n,
    // entry allocation
    input  wire                                req_accept,
    input  wire [              `MHN_TRK_W-1:0] alloc_index,
    input  wire                                victim_alloc,
    input  wire                                sweep_alloc,
    input  wire [              `MHN_TRK_W-1:0] spare_index,
    // L4 decision
    input  wire                                l4,
    input  wire                                l4_go,
    input  wire [              `MHN_TRK_W-1:0] l4_trk,
    input  wire                                l4_requester_quarantined,
    input  wire                                l4_pull_quarantined,
    input  wire                                l4_retry,
    input  wire                                l4_redo,
    input  wire                                stash_path,
    input  wire                                pe_rsp_valid,
    input  wire [           `MHN_RSP_OP_W-1:0] pe_rsp_opcode,
    input  wire [               `MHN_ST_W-1:0] pe_rsp_resp,
    input  wire                                st_rsp_valid,
    input  wire                                st_fu_valid,
    input  wire                                pe_l4_valid,
    input  wire                                pe_l4_rsp_valid,
    input  wire [           `MHN_RSP_OP_W-1:0] pe_l4_rsp_opcode,
    input  wire [               `MHN_ST_W-1:0] pe_l4_rsp_resp,
    input  wire                                pe_l4_fu_valid,
    input  wire [           `MHN_RSP_OP_W-1:0] pe_l4_fu_opcode,
    input  wire [                         1:0] pe_l4_fu_cond,
    // completion after snoops
    input  wire                                pe_cmp_valid,
    input  wire [              `MHN_TRK_W-1:0] pe_cmp_trk,
    input  wire                                pe_cmp_rsp_valid,
    input  wire [           `MHN_RSP_OP_W-1:0] pe_cmp_rsp_opcode,
    input  wire [               `MHN_ST_W-1:0] pe_cmp_rsp_resp,
    input  wire                                pe_cmp_fu_valid,
    input  wire [           `MHN_RSP_OP_W-1:0] pe_cmp_fu_opcode,
    input  wire [                         1:0] pe_cmp_fu_cond,
    input  wire                                st_cmp_valid,
    input  wire [              `MHN_TRK_W-1:0] st_cmp_trk,
    input  wire                                st_cmp_fu_valid,
    input  wire [                         1:0] st_cmp_fu_cond,
    // scheduler and input events
    input  wire                                write_data_take,
    input  wire [              `MHN_TRK_W-1:0] write_data_index,
    input  wire                                write_data_last,
    input  wire                                write_data_operand_poison,
    input  wire                                atomic_slot_fire,
    input  wire [              `MHN_TRK_N-1:0] atomic_slot_grant,
    input  wire                                at_check_valid,
    input  wire [              `MHN_TRK_W-1:0] at_check_trk,
    input  wire                                at_check_poison,
    input  wire                                at_done_valid,
    input  wire [              `MHN_TRK_W-1:0] at_done_trk,
    input  wire                                at_done_poison,
    input  wire [              `MHN_TRK_N-1:0] quarantine_wait_end,
    input  wire                                mi_mr_done_valid,
    input  wire [              `MHN_TRK_W-1:0] mi_mr_done_trk,
    input  wire [                         1:0] mi_mr_done_err,
    input  wire [                         3:0] mi_mr_done_beat_err,
    input  wire                                mi_mr_done_ct,
    input  wire                                check_fire,
    input  wire [              `MHN_TRK_N-1:0] check_grant,
    input  wire                                check_is_read,
    input  wire                                check_clear,
    input  wire                                db_cp_done_valid,
    input  wire [              `MHN_TRK_W-1:0] db_cp_done_trk,
    input  wire                                db_ds_done_valid,
    input  wire [              `MHN_TRK_W-1:0] db_ds_done_trk,
    input  wire                                write_error_valid,
    input  wire [                         1:0] write_error_resp,
    input  wire [              `MHN_TRK_N-1:0] write_error_match,
    input  wire                                response_take,
    input  wire [              `MHN_TRK_N-1:0] response_grant,
    input  wire [              `MHN_TRK_N-1:0] followup_ready,
    input  wire [              `MHN_TRK_N-1:0] timer_expired,
    input  wire [              `MHN_TRK_N-1:0] timer_write_data,
    input  wire [              `MHN_TRK_N-1:0] pull_discard_mark,
    // entry record, wait and action state
    input  wire [              `MHN_TRK_N-1:0] is_atomic_reg,
    input  wire [              `MHN_TRK_N-1:0] atomic_data_reg,
    input  wire [              `MHN_TRK_N-1:0] write_data_expected_reg,
    input  wire [            `MHN_TRK_N*2-1:0] write_mode_flat,
    input  wire [              `MHN_TRK_N-1:0] pulled_write_reg,
    input  wire [              `MHN_TRK_N-1:0] compack_received_reg,
    input  wire                                compack_take,
    input  wire [              `MHN_TRK_W-1:0] compack_index,
    input  wire [              `MHN_TRK_N-1:0] memory_read_for_poison_reg,
    input  wire [              `MHN_TRK_N-1:0] atomic_slot_wanted_reg,
    // reply state
    output wire [            `MHN_TRK_N*2-1:0] response_error_flat,
    output wire [            `MHN_TRK_N*4-1:0] beat_error_limit_flat,
    output reg  [              `MHN_TRK_N-1:0] response_queued_reg,
    output reg  [              `MHN_TRK_N-1:0] response_stashee_reg,
    output wire [`MHN_TRK_N*`MHN_RSP_OP_W-1:0] response_opcode_flat,
    output wire [    `MHN_TRK_N*`MHN_ST_W-1:0] response_state_flat,
    output reg  [              `MHN_TRK_N-1:0] followup_waiting_reg,
    output wire [            `MHN_TRK_N*2-1:0] followup_condition_flat,
    output reg  [              `MHN_TRK_N-1:0] posted_writes_clear_reg
);

  localparam integer N = `MHN_TRK_N;
  localparam integer TW = `MHN_TRK_W;

  // The stronger of two RespErr values: NDERR over DERR over OK.
  function automatic [1:0] err_max;
    input [1:0] a;
    input [1:0] b;
    begin
      err_max = (a > b) ? a : b;
    end
  endfunction

  // STATE
  reg [1:0] response_error_reg[0:N-1];
  reg [1:0] response_error_next[0:N-1];
  reg [1:0] write_error_reg[0:N-1];  // worst first B of the line's posted writes
  reg [1:0] write_error_next[0:N-1];
  reg [3:0] beat_error_limit_reg[0:N-1];  // highest RespErr of each beat of a data send
  reg [3:0] beat_error_limit_next[0:N-1];
  reg [N-1:0] response_queued_next;
  reg [N-1:0] response_stashee_next;  // the queued Comp goes to a quarantined stashee
  reg [`MHN_RSP_OP_W-1:0] response_opcode_reg[0:N-1];
  reg [`MHN_RSP_OP_W-1:0] response_opcode_next[0:N-1];
  reg [`MHN_ST_W-1:0] response_state_reg[0:N-1];
  reg [`MHN_ST_W-1:0] response_state_next[0:N-1];
  reg [N-1:0] followup_waiting_next;
  reg [`MHN_RSP_OP_W-1:0] followup_opcode_reg[0:N-1];
  reg [`MHN_RSP_OP_W-1:0] followup_opcode_next[0:N-1];
  reg [1:0] followup_condition_reg[0:N-1];
  reg [1:0] followup_condition_next[0:N-1];
  reg [N-1:0] posted_writes_clear_next;
  reg [N-1:0] requester_nderr_reg;  // R's write data timed out or ended by quarantine
  reg [N-1:0] requester_nderr_next;

  // ENTRY FIELDS
  wire [1:0] write_mode_of[0:N-1];

  // FLAT OUTPUTS
  genvar g;
  generate
    for (g = 0; g < N; g = g + 1) begin : g_flat
      assign write_mode_of[g] = write_mode_flat[g*2+:2];
      assign response_error_flat[g*2+:2] = response_error_reg[g];
      assign beat_error_limit_flat[g*4+:4] = beat_error_limit_reg[g];
      assign response_opcode_flat[g*`MHN_RSP_OP_W+:`MHN_RSP_OP_W] = response_opcode_reg[g];
      assign response_state_flat[g*`MHN_ST_W+:`MHN_ST_W] = response_state_reg[g];
      assign followup_condition_flat[g*2+:2] = followup_condition_reg[g];
    end
  endgenerate

  // RESPONSES FROM THE REQUEST TABLE (NO SNOOP) OR THE COMPLETION TABLE
  // A completion that finds R's CompAck already in sends R nothing more.
  wire action_l4 = l4_go & pe_l4_valid;
  wire completion_after_ack = compack_received_reg[pe_cmp_trk] |
      (compack_take & (compack_index == pe_cmp_trk));
  reg action_valid;
  reg action_from_l4;
  reg action_response_valid;
  reg [`MHN_RSP_OP_W-1:0] action_response_opcode;
  reg [`MHN_ST_W-1:0] action_response_state;
  reg action_followup_valid;
  reg [`MHN_RSP_OP_W-1:0] action_followup_opcode;
  reg [1:0] action_followup_condition;

  // NEXT STATE
  always @(*) begin : comb_1
    integer i;
    response_queued_next      = response_queued_reg;
    response_stashee_next     = response_stashee_reg;
    followup_waiting_next     = followup_waiting_reg;
    posted_writes_clear_next  = posted_writes_clear_reg;
    requester_nderr_next      = requester_nderr_reg;
    action_from_l4            = 1'b0;
    action_valid              = 1'b0;
    action_response_valid     = 1'b0;
    action_response_opcode    = `MHN_RSP_COMP;
    action_response_state     = `MHN_ST_I;
    action_followup_valid     = 1'b0;
    action_followup_opcode    = `MHN_RSP_COMP;
    action_followup_condition = `MHN_FU_NOW;

    for (i = 0; i < N; i = i + 1) begin
      response_error_next[i] = response_error_reg[i];
      write_error_next[i] = write_error_reg[i];
      beat_error_limit_next[i] = beat_error_limit_reg[i];
      response_opcode_next[i] = response_opcode_reg[i];
      response_state_next[i] = response_state_reg[i];
      followup_opcode_next[i] = followup_opcode_reg[i];
      followup_condition_next[i] = followup_condition_reg[i];

      // a new entry starts with nothing queued
      if ((req_accept && (alloc_index == i[TW-1:0])) ||
          ((victim_alloc || sweep_alloc) && (spare_index == i[TW-1:0]))) begin
        response_queued_next[i]     = 1'b0;
        response_stashee_next[i]    = 1'b0;
        followup_waiting_next[i]    = 1'b0;
        posted_writes_clear_next[i] = 1'b0;
        requester_nderr_next[i]     = 1'b0;
        response_error_next[i]      = `MHN_ERR_OK;
        write_error_next[i]         = `MHN_ERR_OK;
        beat_error_limit_next[i]    = {`MHN_ERR_NDERR, `MHN_ERR_NDERR};
      end

      // L4 outcome
      if (l4 && (l4_trk == i[TW-1:0])) begin
        if (l4_requester_quarantined) begin
          response_queued_next[i] = 1'b1;
          response_opcode_next[i] = `MHN_RSP_COMP;
          response_state_next[i]  = `MHN_ST_I;
          response_error_next[i]  = `MHN_ERR_NDERR;
        end else if (l4_retry) begin
          response_queued_next[i] = 1'b1;
          response_opcode_next[i] = `MHN_RSP_RETRY_ACK;
          response_state_next[i]  = `MHN_ST_I;
          response_error_next[i]  = `MHN_ERR_OK;
        end else if (l4_pull_quarantined) begin
          // The stashee gets Comp NDERR. A pulled write then completes as a
          // declined offer: its line is posted and R gets Comp after it.
          response_queued_next[i]  = 1'b1;
          response_stashee_next[i] = 1'b1;
          response_opcode_next[i]  = `MHN_RSP_COMP;
          response_state_next[i]   = `MHN_ST_I;
          if (pulled_write_reg[i]) begin
            followup_waiting_next[i]    = 1'b1;
            followup_opcode_next[i]     = `MHN_RSP_COMP;
            followup_condition_next[i]  = `MHN_FU_POSTED;
            posted_writes_clear_next[i] = 1'b0;
            response_error_next[i]      = requester_nderr_reg[i] ? `MHN_ERR_NDERR : `MHN_ERR_OK;
          end
        end else if (!l4_redo) begin
          if (pe_rsp_valid || st_rsp_valid) begin
            response_queued_next[i] = 1'b1;
            response_opcode_next[i] = stash_path ? `MHN_RSP_COMP : pe_rsp_opcode;
            response_state_next[i]  = stash_path ? `MHN_ST_I : pe_rsp_resp;
          end
          if (st_fu_valid) begin
            followup_waiting_next[i]   = 1'b1;
            followup_opcode_next[i]    = `MHN_RSP_STASH_DONE;
            followup_condition_next[i] = `MHN_FU_NOW;
          end
        end
      end

      // request or completion table actions
      action_from_l4 = action_l4 && (l4_trk == i[TW-1:0]);
      action_valid = action_from_l4 || (pe_cmp_valid && (pe_cmp_trk == i[TW-1:0]));
      action_response_valid     = action_from_l4 ? pe_l4_rsp_valid :
          (pe_cmp_rsp_valid & ~completion_after_ack);
      action_response_opcode = action_from_l4 ? pe_l4_rsp_opcode : pe_cmp_rsp_opcode;
      action_response_state = action_from_l4 ? pe_l4_rsp_resp : pe_cmp_rsp_resp;
      action_followup_valid     = action_from_l4 ? pe_l4_fu_valid :
          (pe_cmp_fu_valid & ~completion_after_ack);
      action_followup_opcode = action_from_l4 ? pe_l4_fu_opcode : pe_cmp_fu_opcode;
      action_followup_condition = action_from_l4 ? pe_l4_fu_cond : pe_cmp_fu_cond;
      if (action_valid) begin
        if (action_response_valid) begin
          response_queued_next[i] = 1'b1;
          response_opcode_next[i] = action_response_opcode;
          response_state_next[i]  = action_response_state;
        end
        if (action_followup_valid) begin
          followup_waiting_next[i]    = 1'b1;
          followup_opcode_next[i]     = action_followup_opcode;
          followup_condition_next[i]  = action_followup_condition;
          posted_writes_clear_next[i] = 1'b0;
        end
      end

      // stash outcome
      if (st_cmp_valid && st_cmp_fu_valid && (st_cmp_trk == i[TW-1:0])) begin
        followup_waiting_next[i]   = 1'b1;
        followup_opcode_next[i]    = `MHN_RSP_STASH_DONE;
        followup_condition_next[i] = st_cmp_fu_cond;
      end

      // write data
      if (write_data_take && (write_data_index == i[TW-1:0]) && write_data_last) begin
        if (is_atomic_reg[i] && write_data_operand_poison) begin
          response_error_next[i] = err_max(response_error_reg[i], `MHN_ERR_DERR);
        end
      end

      // atomic slot, poison check and result
      if (atomic_slot_fire && atomic_slot_grant[i]) begin
        response_queued_next[i] = 1'b1;
        response_opcode_next[i] = `MHN_RSP_DBID_RESP;
        response_state_next[i]  = `MHN_ST_I;
      end
      if (at_check_valid && (at_check_trk == i[TW-1:0])) begin
        if (at_check_poison) begin
          response_error_next[i] = err_max(response_error_reg[i], `MHN_ERR_DERR);
        end
      end
      if (at_done_valid && (at_done_trk == i[TW-1:0])) begin
        if (at_done_poison) begin
          response_error_next[i] = err_max(response_error_reg[i], `MHN_ERR_DERR);
        end
        if (!atomic_data_reg[i]) begin
          followup_waiting_next[i]    = 1'b1;
          followup_opcode_next[i]     = `MHN_RSP_COMP;
          followup_condition_next[i]  = `MHN_FU_POSTED;
          posted_writes_clear_next[i] = 1'b0;
        end
      end

      // waits on a quarantined node
      if (quarantine_wait_end[i] && write_data_expected_reg[i] && !atomic_slot_wanted_reg[i]) begin
        if (write_mode_of[i] != `MHN_WD_COPYBACK) begin
          response_error_next[i]  = `MHN_ERR_NDERR;
          requester_nderr_next[i] = 1'b1;
        end
      end

      // memory read done
      // Beats of a read that could cut through keep the RespErr of their own
      // R beat when they are sent from the buffer. Any other line carries the
      // entry's RespErr on both beats.
      if (mi_mr_done_valid && (mi_mr_done_trk == i[TW-1:0]) && !memory_read_for_poison_reg[i]) begin
        if (is_atomic_reg[i]) begin
          response_error_next[i] = err_max(response_error_reg[i], mi_mr_done_err);
        end else begin
          response_error_next[i] = mi_mr_done_err;
        end
        beat_error_limit_next[i] = mi_mr_done_ct ? mi_mr_done_beat_err :
            {`MHN_ERR_NDERR, `MHN_ERR_NDERR};
      end

      // A pull marked whole in place of its fill reads nothing, so its line
      // carries no error of R's wait.
      if (pull_discard_mark[i]) begin
        response_error_next[i] = `MHN_ERR_OK;
      end

      // posted-write check
      if (check_fire && check_grant[i] && !check_is_read) begin
        posted_writes_clear_next[i] = check_clear;
      end

      // line filled from the newest whole posted line
      if (db_cp_done_valid && (db_cp_done_trk == i[TW-1:0]) && !is_atomic_reg[i]) begin
        response_error_next[i] = `MHN_ERR_OK;
      end

      // R's Comp follows the CompData to the stashee. The CompData carried
      // the error of the pull's fill, and R's Comp only that of R's own wait.
      if (db_ds_done_valid && (db_ds_done_trk == i[TW-1:0]) && pulled_write_reg[i]) begin
        followup_waiting_next[i]    = 1'b1;
        followup_opcode_next[i]     = `MHN_RSP_COMP;
        followup_condition_next[i]  = `MHN_FU_NOW;
        posted_writes_clear_next[i] = 1'b0;
        response_error_next[i]      = requester_nderr_reg[i] ? `MHN_ERR_NDERR : `MHN_ERR_OK;
      end

      // first failing B of a posted write of the line, own or older, for a
      // persist. An entry allocated in this cycle has no address in the CAM
      // yet, and its request arrived before the B, where the persist rule
      // lets the write count or not.
      if (write_error_valid && write_error_match[i] &&
          !(req_accept && (alloc_index == i[TW-1:0]))) begin
        write_error_next[i] = err_max(write_error_reg[i], write_error_resp);
      end

      // responses
      if (response_take && response_grant[i]) begin
        response_queued_next[i]  = 1'b0;
        response_stashee_next[i] = 1'b0;
      end
      if (followup_waiting_reg[i] && followup_ready[i] &&
          (!response_queued_reg[i] || (response_take && response_grant[i]))) begin
        followup_waiting_next[i] = 1'b0;
        response_queued_next[i]  = 1'b1;
        response_opcode_next[i]  = followup_opcode_reg[i];
        response_state_next[i]   = `MHN_ST_I;
        if (followup_condition_reg[i] == `MHN_FU_B) begin
          response_error_next[i] = err_max(response_error_reg[i], write_error_reg[i]);
        end
      end

      // write data timeout
      if (timer_expired[i] && timer_write_data[i]) begin
        response_error_next[i]  = `MHN_ERR_NDERR;
        requester_nderr_next[i] = 1'b1;
      end
    end
  end

  // REGISTERS
  always @(posedge clk) begin : seq_2
    if (!rst_n) begin
      response_queued_reg     <= {N{1'b0}};
      response_stashee_reg    <= {N{1'b0}};
      requester_nderr_reg     <= {N{1'b0}};
      followup_waiting_reg    <= {N{1'b0}};
      posted_writes_clear_reg <= {N{1'b0}};
    end else begin
      response_queued_reg     <= response_queued_next;
      response_stashee_reg    <= response_stashee_next;
      requester_nderr_reg     <= requester_nderr_next;
      followup_waiting_reg    <= followup_waiting_next;
      posted_writes_clear_reg <= posted_writes_clear_next;
    end
  end

  // Fields below are qualified by the state above and need no reset.
  always @(posedge clk) begin : seq_3
    integer i3;
    for (i3 = 0; i3 < N; i3 = i3 + 1) begin
      response_error_reg[i3]     <= response_error_next[i3];
      write_error_reg[i3]        <= write_error_next[i3];
      beat_error_limit_reg[i3]   <= beat_error_limit_next[i3];
      response_opcode_reg[i3]    <= response_opcode_next[i3];
      response_state_reg[i3]     <= response_state_next[i3];
      followup_opcode_reg[i3]    <= followup_opcode_next[i3];
      followup_condition_reg[i3] <= followup_condition_next[i3];
    end
  end

endmodule
