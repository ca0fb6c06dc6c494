// Bound checker of mhn_snoop_engine.

`include "mhn_defs.vh"

module mhn_snoop_engine_sva (
    input wire                    clk,
    input wire                    rst_n,
    input wire [  `MHN_NID_W-1:0] home_nid,
    input wire                    sf_init_done,
    input wire                    s_rsp_snp_flitv,
    input wire                    s_rsp_snp_lcrdv,
    input wire                    m_snp_flitv,
    input wire [  `MHN_SNP_W-1:0] m_snp_flit,
    input wire                    m_snp_lcrdv,
    input wire                    trk_snp_valid,
    input wire [  `MHN_TRK_W-1:0] trk_snp_trk,
    input wire [`MHN_CSLOT_N-1:0] trk_snp_targets,
    input wire                    trk_snp_fwd,
    input wire                    se_done_valid,
    input wire [  `MHN_TRK_W-1:0] se_done_trk,
    input wire                    se_done_data,
    input wire                    se_done_dirty,
    input wire                    se_done_owner_lost,
    input wire                    se_done_pull,
    input wire [  `MHN_TXN_W-1:0] se_done_pull_txn,
    input wire                    db_din_head,
    input wire                    db_din_valid,
    input wire                    se_din_hold,
    input wire                    se_din_take,
    input wire                    se_din_write,
    input wire                    se_flt_valid,
    input wire [  `MHN_FLT_W-1:0] se_flt,
    input wire                    se_flt2_valid,
    input wire [  `MHN_FLT_W-1:0] se_flt2,
    input wire                    rin_head_valid,
    input wire                    rin_show,
    input wire                    dat_is_snoop,
    input wire                    rin_hold,
    input wire                    fault_room,
    input wire                    dat_claim_pull,
    input wire                    rsp_claim_pull,
    input wire                    timer_due,
    input wire                    timer_pop,
    input wire                    dat_fault,
    input wire                    rsp_fault,
    input wire                    timer_fire
);

  localparam integer CS_N = `MHN_CSLOT_N;
  localparam integer FAULT_DEPTH = 8;
  localparam integer HOLD_MAX = 32;

  wire [             `MHN_TRK_N-1:0] active_reg = u_jobs.active_reg;
  wire [`MHN_TRK_N*`MHN_CSLOT_N-1:0] unsent_reg = u_jobs.unsent_reg;
  wire [`MHN_TRK_N*`MHN_CSLOT_N-1:0] waiting_reg = u_jobs.waiting_reg;
  wire [`MHN_TRK_N*`MHN_CSLOT_N-1:0] half_reg = u_jobs.half_reg;
  wire [             `MHN_CRD_W-1:0] credit_reg = u_send.credit_reg;
  wire                               send_go = u_send.send_go;
  localparam [`MHN_CRD_W-1:0] CRD_MAX = `MHN_OUT_CRD_MAX;

  // SNP OUTPUT CREDITS
  // The checker keeps its own count of credits held from the port pulses.
  integer held;
  always @(posedge clk) begin
    if (!rst_n) begin
      held <= 0;
    end else begin
      held <= held + (m_snp_lcrdv ? 1 : 0) - (m_snp_flitv ? 1 : 0);
    end
  end

  a_snp_credit_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_snp_flitv |-> held > 0);
  a_snp_credit_max :
  assert property (@(posedge clk) disable iff (!rst_n) held <= `MHN_OUT_CRD_MAX);
  a_snp_credit_counter :
  assert property (@(posedge clk) disable iff (!rst_n) send_go |-> credit_reg != 0);
  a_partner_credit_max :
  assert property (@(posedge clk) disable iff (!rst_n) m_snp_lcrdv |-> credit_reg != CRD_MAX);

  // NO SNOOP TO A QUARANTINED TARGET
  // The pick may choose a target quarantined in its own cycle. The build
  // stage must then drop the snoop and give its credit back.
  wire [`MHN_CSLOT_N-1:0] quarantined = u_jobs.quarantined;
  wire                    build_valid_reg = u_send.build_valid_reg;
  wire [`MHN_CSLOT_W-1:0] build_slot = u_send.build_slot_reg;
  reg  [`MHN_CSLOT_N-1:0] quarantined_past;
  reg  [`MHN_CSLOT_N-1:0] quarantined_at_pick;
  reg  [`MHN_CSLOT_W-1:0] flit_slot;

  always @(posedge clk) begin
    if (!rst_n) begin
      quarantined_past    <= '0;
      quarantined_at_pick <= '0;
      flit_slot           <= '0;
    end else begin
      quarantined_past    <= quarantined;
      quarantined_at_pick <= quarantined_past;
      flit_slot           <= build_slot;
    end
  end

  a_snp_target_not_quarantined :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_snp_flitv |-> !quarantined_at_pick[flit_slot]);
  a_dropped_snoop_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      build_valid_reg && quarantined_past[build_slot] && !m_snp_lcrdv && !send_go
      |=> credit_reg == $past(credit_reg) + 1);

  // SNP FLIT FIELDS
  a_snp_src :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_snp_flitv |-> m_snp_flit[`MHN_SNP_SRC] == home_nid);
  a_snp_txn :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_snp_flitv |-> m_snp_flit[`MHN_SNP_TXN] < `MHN_TRK_N);

  // RSP INPUT CREDITS AND QUEUE
  a_rsp_credit_after_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_rsp_snp_lcrdv |-> $past(rst_n) && $past(sf_init_done));
  a_rsp_credit_not_in_reset :
  assert property (@(posedge clk) !rst_n |=> !s_rsp_snp_lcrdv);
  a_rsp_flit_with_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_rsp_snp_flitv |-> u_rsp_queue.granted_reg != 0);
  a_rsp_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_rsp_queue.count + u_rsp_queue.granted_reg <= `MHN_SNPRSP_IN_CRD);

  // JOBS
  reg [`MHN_TRK_N-1:0] active_past;
  always @(posedge clk) begin
    if (!rst_n) begin
      active_past <= '0;
    end else begin
      active_past <= active_reg;
    end
  end

  a_job_free_on_issue :
  assert property (@(posedge clk) disable iff (!rst_n) trk_snp_valid |-> !active_reg[trk_snp_trk]);
  a_fwd_one_target :
  assert property (@(posedge clk) disable iff (!rst_n) trk_snp_valid && trk_snp_fwd |-> $onehot(
      trk_snp_targets
  ));
  a_done_was_active :
  assert property (@(posedge clk) disable iff (!rst_n)
      se_done_valid |-> active_past[se_done_trk] && !active_reg[se_done_trk]);
  a_done_data_or_lost :
  assert property (@(posedge clk) disable iff (!rst_n)
      se_done_valid |-> !((se_done_data || se_done_dirty) && se_done_owner_lost));
  // The stashee's TxnID is given only with an accepted DataPull.
  a_pull_txn_with_pull :
  assert property (@(posedge clk) disable iff (!rst_n)
      se_done_valid && !se_done_pull |-> se_done_pull_txn == '0);

  genvar g;
  generate
    for (g = 0; g < `MHN_TRK_N; g = g + 1) begin : g_job
      a_unsent_waiting :
      assert property (@(posedge clk) disable iff (!rst_n)
          (unsent_reg[g*CS_N+:CS_N] & ~waiting_reg[g*CS_N+:CS_N]) == 0);
      a_half_waiting :
      assert property (@(posedge clk) disable iff (!rst_n)
          (half_reg[g*CS_N+:CS_N] & ~waiting_reg[g*CS_N+:CS_N]) == 0);
      a_idle_clear :
      assert property (@(posedge clk) disable iff (!rst_n)
          !active_reg[g] |-> waiting_reg[g*CS_N+:CS_N] == 0);
    end
  endgenerate

  // DAT INPUT
  a_din_take :
  assert property (@(posedge clk) disable iff (!rst_n) se_din_take |-> db_din_valid);
  a_din_write :
  assert property (@(posedge clk) disable iff (!rst_n) se_din_write |-> se_din_take);
  a_din_hold_head :
  assert property (@(posedge clk) disable iff (!rst_n) se_din_hold |-> db_din_head);
  a_din_hold_shows_nothing :
  assert property (@(posedge clk) disable iff (!rst_n) se_din_hold |-> !db_din_valid);

  // FAULTS
  // Every write finds a free place, so no record is ever lost.
  wire [3:0] fault_writes = {3'd0, dat_fault} + {3'd0, rsp_fault} + {3'd0, timer_fire};
  a_fault_queue_no_loss :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(u_faults.u_fault_queue.count_reg) + int'(fault_writes) <=
      FAULT_DEPTH + (u_faults.u_fault_queue.head_valid ? 1 : 0));
  a_fault_queue_drains :
  assert property (@(posedge clk) disable iff (!rst_n) u_faults.u_fault_queue.head_valid |=> se_flt_valid);
  // The second port only repeats a record of the first port with its
  // DataPull, so its queue never holds more than the first one.
  a_second_queue_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_faults.u_second_queue.count_reg <= u_faults.u_fault_queue.count_reg);
  a_second_with_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      (dat_claim_pull |-> dat_fault) and (rsp_claim_pull |-> rsp_fault));
  a_second_class :
  assert property (@(posedge clk) disable iff (!rst_n)
      se_flt2_valid |-> se_flt2[`MHN_FLT_CLASS] == `MHN_FC_BAD_DATAPULL);
  // Both lanes hold their answers in the cycle a snoop expires, so only the
  // registered quarantine view decides whether an answer is from a
  // quarantined node. Write data at the DAT head is shown.
  a_fire_shows_no_answer :
  assert property (@(posedge clk) disable iff (!rst_n) timer_fire |-> !rin_show && !(db_din_valid && dat_is_snoop));
  a_rsp_waits_for_room :
  assert property (@(posedge clk) disable iff (!rst_n) (rsp_fault || timer_fire) |-> fault_room);
  a_fault_class :
  assert property (@(posedge clk) disable iff (!rst_n)
      se_flt_valid |-> se_flt[`MHN_FLT_CLASS] inside {`MHN_FC_UNKNOWN_SRC, `MHN_FC_QUARANTINED,
      `MHN_FC_UNEXP_RSP, `MHN_FC_DUP_SNPRESP, `MHN_FC_DIRTY_CLAIM, `MHN_FC_BAD_DATAPULL,
      `MHN_FC_SNP_TIMEOUT, `MHN_FC_WRONG_LANE});

  // The logging bound rests on the RSP head never waiting long for fault room.
  integer hold;
  always @(posedge clk) begin
    if (!rst_n) begin
      hold <= 0;
    end else begin
      hold <= (rin_head_valid && !rin_show) ? hold + 1 : 0;
    end
  end

  a_rsp_hold_bound :
  assert property (@(posedge clk) disable iff (!rst_n) hold < HOLD_MAX);

  // TIMER
  // A due snoop waits only while a DAT beat that met its deadline is still
  // in the DAT input queue.
  integer due_wait;
  always @(posedge clk) begin
    if (!rst_n) begin
      due_wait <= 0;
    end else begin
      due_wait <= (timer_due && !timer_pop) ? due_wait + 1 : 0;
    end
  end

  a_due_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) due_wait < HOLD_MAX);
  a_timer_bound :
  assert property (@(posedge clk) disable iff (!rst_n) u_timer.count <= 256);
  // The head is in the prefetch buffer whenever the queue holds an entry.
  a_timer_head_shown :
  assert property (@(posedge clk) disable iff (!rst_n)
      (u_timer.buffer_count_reg == 2'd0) == (u_timer.count == '0));
  a_timer_buffer_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(u_timer.buffer_count_reg) + int'(u_timer.read_valid_reg) <= 2);

  // The head's job state is read a cycle ahead at the next head's index and
  // corrected for that cycle's changes. It must equal a read of this
  // cycle's registers at the head. The expiry uses the job's other bits only
  // while the head is current, so they are compared only then.
  localparam integer SEQ_W = 13;
  wire [  `MHN_TRK_W-1:0] head_trk = u_jobs.timer_trk;
  wire [`MHN_CSLOT_W-1:0] head_slot = u_jobs.timer_slot;
  wire [       SEQ_W-1:0] head_issue_seq = u_jobs.u_expiry.seq_reg[head_trk*SEQ_W+:SEQ_W];
  wire [       SEQ_W-1:0] head_seq_age = u_timer.rd_seq_reg - head_issue_seq;
  wire                    head_nonempty = u_timer.buffer_count_reg != 2'd0;
  wire                    head_current = !head_seq_age[SEQ_W-1];

  a_head_current_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_nonempty |-> u_jobs.timer_current == head_current);
  a_head_waiting_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_nonempty && head_current |->
      u_jobs.timer_waiting == waiting_reg[head_trk*CS_N+head_slot]);
  // A job done in the cycle before keeps its prefetched active bit, but its
  // waiting bits were all clear then, so only the pair is compared.
  a_head_active_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_nonempty && head_current |-> (u_jobs.timer_active && u_jobs.timer_waiting) ==
      (active_reg[head_trk] && waiting_reg[head_trk*CS_N+head_slot]));
  a_head_fwd_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_nonempty && head_current |-> u_jobs.timer_fwd_job == u_jobs.fwd_reg[head_trk]);

endmodule

bind mhn_snoop_engine mhn_snoop_engine_sva u_sva (.*);
