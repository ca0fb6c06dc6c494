// CompAck phase against the port events: every CompAck shown is judged at
// its own port cycle, the forwarding flag follows the owner's answer and the
// snoop's expiry, a completion waits for the CompAcks of the phase, and a
// CompAck taken before a plain answer of the owner is logged.

`include "mhn_defs.vh"

module mhn_tracker_phase_sva (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              trk_req_accept,
    input logic [            `MHN_TRK_W-1:0] alloc_index,
    input logic                              victim_alloc,
    input logic                              sweep_alloc,
    input logic [            `MHN_TRK_W-1:0] spare_index,
    input logic                              snp_out_valid,
    input logic [            `MHN_SNP_W-1:0] snp_out_flit,
    input logic                              s_rsp_snp_flitv,
    input logic [            `MHN_RSP_W-1:0] s_rsp_snp_flit,
    input logic                              s_dat_flitv,
    input logic [            `MHN_DAT_W-1:0] s_dat_flit,
    input logic                              se_fwd_expiry_valid,
    input logic [            `MHN_TRK_W-1:0] se_fwd_expiry_trk,
    input logic                              ack_rin_valid,
    input logic [            `MHN_RSP_W-1:0] ack_rin_flit,
    input logic [       `MHN_ACK_WAIT_W-1:0] ack_rin_wait,
    input logic                              compack_take,
    input logic                              compack_in_phase,
    input logic [            `MHN_TRK_N-1:0] compack_expected_reg,
    input logic [            `MHN_TRK_N-1:0] compack_received_reg,
    input logic [            `MHN_TRK_N-1:0] compack_timer_started_reg,
    input logic [            `MHN_TRK_N-1:0] forward_open_reg,
    input logic [  `MHN_TRK_N*`MHN_TO_W-1:0] timer_flat,
    input logic                              db_ds_done_valid,
    input logic [            `MHN_TRK_W-1:0] db_ds_done_trk,
    input logic                              mi_mr_done_valid,
    input logic [            `MHN_TRK_W-1:0] mi_mr_done_trk,
    input logic [                       1:0] mi_mr_done_sent,
    input logic                              response_take,
    input logic [            `MHN_TRK_N-1:0] response_grant,
    input logic [            `MHN_TRK_N-1:0] pull_reg,
    input logic                              se_done_valid,
    input logic [            `MHN_TRK_W-1:0] se_done_trk,
    input logic                              se_done_fwded,
    input logic                              se_done_owner_lost,
    input logic                              se_done_timeout,
    input logic [            `MHN_TRK_N-1:0] unexpected_ack_set
);

  localparam int N = `MHN_TRK_N;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  int cyc;
  logic past_reset;
  always_ff @(posedge clk) begin
    cyc <= rst_n ? cyc + 1 : 0;
    past_reset <= rst_n;
  end

  // PORT EVENTS
  logic [`MHN_SNP_OP_W-1:0] snp_opcode;
  logic [   `MHN_TXN_W-1:0] snp_txn;
  logic                     snp_forward;
  assign snp_opcode  = snp_out_flit[`MHN_SNP_OPCODE];
  assign snp_txn     = snp_out_flit[`MHN_SNP_TXN];
  assign snp_forward = snp_out_valid && snp_opcode inside {`MHN_SNP_SHARED_FWD, `MHN_SNP_CLEAN_FWD,
      `MHN_SNP_ONCE_FWD, `MHN_SNP_NOT_SHARED_DIRTY_FWD, `MHN_SNP_PREFER_UNIQUE_FWD, `MHN_SNP_UNIQUE_FWD};

  logic [`MHN_RSP_OP_W-1:0] rsp_opcode;
  logic [   `MHN_TXN_W-1:0] rsp_txn;
  logic                     rsp_answer;
  assign rsp_opcode = s_rsp_snp_flit[`MHN_RSP_OPCODE];
  assign rsp_txn    = s_rsp_snp_flit[`MHN_RSP_TXN];
  assign rsp_answer = s_rsp_snp_flitv && rsp_txn < N &&
      rsp_opcode inside {`MHN_RSP_SNP_RESP, `MHN_RSP_SNP_RESP_FWDED};

  logic [`MHN_DAT_OP_W-1:0] dat_opcode;
  logic [   `MHN_TXN_W-1:0] dat_txn;
  logic                     dat_answer;
  assign dat_opcode = s_dat_flit[`MHN_DAT_OPCODE];
  assign dat_txn    = s_dat_flit[`MHN_DAT_TXN];
  assign dat_answer = s_dat_flitv && dat_txn < N && dat_opcode inside {`MHN_DAT_SNP_RESP_DATA,
      `MHN_DAT_SNP_RESP_DATA_PTL, `MHN_DAT_SNP_RESP_DATA_FWDED};

  logic [   `MHN_TXN_W-1:0] ack_txn;
  logic                     ack_shown;
  int                       ack_index;
  int                       ack_port;
  assign ack_txn   = ack_rin_flit[`MHN_RSP_TXN];
  assign ack_shown = ack_rin_valid && ack_txn < N;
  assign ack_index = int'(ack_txn[`MHN_TRK_W-1:0]);
  assign ack_port  = cyc - 1 - int'(ack_rin_wait);

  // REFERENCE PHASE OF EVERY ENTRY
  // Port cycles of the forwarding snoop, of the end of its phase (the owner's
  // first answer, or the cycle before the expiry) and of the start of the
  // CompAck wait. The target is the TgtID of the snoop at m_snp. A grant or a
  // CompData beat starts the wait in the cycle the tracker's events give as
  // its port cycle.
  logic [`MHN_NID_W-1:0] fwd_nid       [N];
  logic                  fwd_sent      [N];
  int                    fwd_cycle     [N];
  logic                  beat_in       [N];
  logic                  closed        [N];
  int                    close_last    [N];
  int                    flag_clear    [N];
  logic                  fwded_pending [N];
  int                    fwded_cycle   [N];
  logic                  start_known   [N];
  int                    start_cycle   [N];
  logic                  forward_taken [N];  // the CompAck was taken in the forwarding phase
  logic                  grant_left;
  int                    grant_index;
  int                    shown_upto;

  always_ff @(posedge clk) begin
    grant_left <= response_take;
    for (int i = 0; i < N; i++) if (response_grant[i]) grant_index <= i;
  end

  // Phase of the CompAck shown, with this cycle's expiry applied. An
  // answer in the expiry cycle has not started a wait yet, since a forwarded
  // answer starts it a cycle after its port cycle.
  function automatic logic ref_phase(int i, int p);
    logic expiring;
    logic ends;
    int last;
    expiring = se_fwd_expiry_valid && int'(se_fwd_expiry_trk) == i && fwd_sent[i] &&
        (!closed[i] || close_last[i] >= cyc - 1);
    ends = closed[i] || expiring;
    last = expiring ? cyc - 2 : close_last[i];
    return compack_expected_reg[i] && ((start_known[i] && start_cycle[i] <= p) ||
        (fwd_sent[i] && fwd_cycle[i] <= p && (!ends || p <= last)));
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < N; i++) begin
        fwd_sent[i]      <= 1'b0;
        closed[i]        <= 1'b0;
        beat_in[i]       <= 1'b0;
        fwded_pending[i] <= 1'b0;
        start_known[i]   <= 1'b0;
        forward_taken[i] <= 1'b0;
      end
      shown_upto <= -1;
    end else begin
      shown_upto <= cyc - 1 - int'(ack_rin_wait);
      for (int i = 0; i < N; i++) begin
        if ((trk_req_accept && alloc_index == i) || ((victim_alloc || sweep_alloc) && spare_index == i)) begin
          fwd_sent[i]      <= 1'b0;
          closed[i]        <= 1'b0;
          beat_in[i]       <= 1'b0;
          fwded_pending[i] <= 1'b0;
          start_known[i]   <= 1'b0;
          forward_taken[i] <= 1'b0;
        end else begin
          if (snp_forward && snp_txn == i) begin
            fwd_sent[i]  <= 1'b1;
            fwd_cycle[i] <= cyc;
            fwd_nid[i]   <= snp_out_flit[`MHN_SNP_TGT];
            beat_in[i]   <= 1'b0;
            closed[i]    <= 1'b0;
          end
          // expiry of this cycle, the cycle before being the expiry cycle
          if (se_fwd_expiry_valid && se_fwd_expiry_trk == i && fwd_sent[i] &&
              (!closed[i] || close_last[i] >= cyc - 1)) begin
            closed[i]     <= 1'b1;
            close_last[i] <= cyc - 2;
            flag_clear[i] <= cyc;
            fwded_pending[i] <= 1'b0;
          end else if (fwd_sent[i] && !closed[i]) begin
            // the owner's first answer
            if (rsp_answer && rsp_txn == i && s_rsp_snp_flit[`MHN_RSP_SRC] == fwd_nid[i] && !beat_in[i]) begin
              closed[i]     <= 1'b1;
              close_last[i] <= cyc;
              flag_clear[i] <= cyc + 1;
              if (rsp_opcode == `MHN_RSP_SNP_RESP_FWDED) begin
                fwded_pending[i] <= 1'b1;
                fwded_cycle[i]   <= cyc;
              end
            end else if (dat_answer && dat_txn == i && s_dat_flit[`MHN_DAT_SRC] == fwd_nid[i]) begin
              if (!beat_in[i]) begin
                beat_in[i] <= 1'b1;
              end else begin
                closed[i]     <= 1'b1;
                close_last[i] <= cyc;
                flag_clear[i] <= cyc + 1;
                if (dat_opcode == `MHN_DAT_SNP_RESP_DATA_FWDED) begin
                  fwded_pending[i] <= 1'b1;
                  fwded_cycle[i]   <= cyc;
                end
              end
            end
          end
          // a forwarded answer starts the wait at its port cycle when the
          // entry still waits in the cycle after
          if (fwded_pending[i] && !(se_fwd_expiry_valid && se_fwd_expiry_trk == i)) begin
            fwded_pending[i] <= 1'b0;
            if (compack_expected_reg[i] && !start_known[i]) begin
              start_known[i] <= 1'b1;
              start_cycle[i] <= fwded_cycle[i];
            end
          end
          if (compack_expected_reg[i] && !start_known[i] &&
              ((db_ds_done_valid && db_ds_done_trk == i) ||
               (mi_mr_done_valid && mi_mr_done_trk == i && mi_mr_done_sent == 2'b11) ||
               (grant_left && grant_index == i && !pull_reg[i]))) begin
            start_known[i] <= 1'b1;
            start_cycle[i] <= cyc;
          end
          if (compack_take && ack_index == i) begin
            forward_taken[i] <= !(start_known[i] && start_cycle[i] <= ack_port);
          end
        end
      end
    end
  end

  // TAKES
  logic ref_in_phase;
  always_comb ref_in_phase = ack_shown ? ref_phase(ack_index, ack_port) : 1'b0;

  a_phase_at_port_cycle :
  assert property (past_reset && ack_shown |-> compack_in_phase == ref_in_phase);

  a_take_in_phase :
  assert property (compack_take |-> ack_shown && ref_in_phase);

  // FORWARDING FLAG
  logic [N-1:0] ref_forward_open;
  always_comb
    for (int i = 0; i < N; i++) ref_forward_open[i] = fwd_sent[i] && !(closed[i] && flag_clear[i] <= cyc - 1);

  a_forward_flag_follows_ports :
  assert property (past_reset |-> forward_open_reg == ref_forward_open);

  // WAIT START
  // The timer holds the cycles since the wait's port cycle less one.
  logic [N-1:0] started_last;
  always_ff @(posedge clk) started_last <= compack_timer_started_reg;

  logic start_timer_ok;
  always_comb begin
    start_timer_ok = 1'b1;
    for (int i = 0; i < N; i++) begin
      if (compack_timer_started_reg[i] && !started_last[i] && compack_expected_reg[i]) begin
        if (!start_known[i] ||
            int'(timer_flat[i*`MHN_TO_W+:`MHN_TO_W]) != cyc - start_cycle[i] - 1) start_timer_ok = 1'b0;
      end
    end
  end

  a_wait_starts_at_port_cycle :
  assert property (past_reset |-> start_timer_ok);

  // COMPLETION
  a_forward_closed_at_completion :
  assert property (se_done_valid |-> !forward_open_reg[se_done_trk]);

  a_completion_after_phase_acks :
  assert property (se_done_valid && fwd_sent[se_done_trk] |->
      closed[se_done_trk] && shown_upto >= close_last[se_done_trk]);

  logic [N-1:0] ref_unexpected;
  always_comb begin
    ref_unexpected = '0;
    if (se_done_valid && compack_received_reg[se_done_trk] && forward_taken[se_done_trk] &&
        !se_done_fwded && !se_done_owner_lost && !se_done_timeout)
      ref_unexpected[se_done_trk] = 1'b1;
  end

  a_unexpected_ack_logged :
  assert property (unexpected_ack_set == ref_unexpected);

endmodule

bind mhn_tracker mhn_tracker_phase_sva u_phase_sva (.*);
