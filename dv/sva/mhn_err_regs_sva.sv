// Bound checkers for the error unit, its waiting records and the syndrome log.

`include "mhn_defs.vh"

module mhn_err_regs_sva (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    s_apb_psel,
    input logic                    s_apb_penable,
    input logic                    s_apb_pready,
    input logic                    s_apb_pslverr,
    input logic                    irq,
    input logic                    sf_rel_busy,
    input logic                    sf_rel_done,
    input logic [ `MHN_SLOT_N-1:0] er_quarantined,
    input logic [   `MHN_TO_W-1:0] er_to_snp,
    input logic [   `MHN_TO_W-1:0] er_to_wdata,
    input logic [   `MHN_TO_W-1:0] er_to_compack,
    input logic [   `MHN_TO_W-1:0] er_to_pull,
    input logic [   `MHN_TO_W-1:0] er_to_credit,
    input logic                    er_rel_valid,
    input logic [`MHN_CSLOT_W-1:0] er_rel_slot,
    // internal state
    input logic [  `MHN_IRQ_W-1:0] irq_status_reg,
    input logic [  `MHN_IRQ_W-1:0] irq_enable_reg,
    input logic                    rel_active_reg,
    input logic                    rel_finish,
    input logic                    rel_io_now,
    input logic                    head_valid,
    input logic [             8:0] head_merged,
    input logic [             7:0] head_repeat,
    input logic                    log_lost,
    input logic                    ovf_flag_reg,
    input logic [            15:0] ovf_cnt_reg,
    input logic [            15:0] ovf_add,
    input logic                    wr_log_status
);

  // APB
  a_pready_in_reset :
  assert property (@(posedge clk) !rst_n |=> !s_apb_pready);

  a_pready_live :
  assert property (@(posedge clk) rst_n && $past(rst_n) |-> s_apb_pready);

  a_pslverr_access_only :
  assert property (@(posedge clk) s_apb_pslverr |-> s_apb_psel && s_apb_penable);

  // TIMEOUTS STAY INSIDE THEIR CLAMPS
  a_to_snp :
  assert property (@(posedge clk) disable iff (!rst_n)
      er_to_snp >= `MHN_TO_MIN && er_to_snp <= `MHN_TO_SNP_MAX);
  a_to_wdata :
  assert property (@(posedge clk) disable iff (!rst_n)
      er_to_wdata >= `MHN_TO_MIN && er_to_wdata <= `MHN_TO_WDATA_MAX);
  a_to_compack :
  assert property (@(posedge clk) disable iff (!rst_n)
      er_to_compack >= `MHN_TO_MIN && er_to_compack <= `MHN_TO_COMPACK_MAX);
  a_to_pull :
  assert property (@(posedge clk) disable iff (!rst_n)
      er_to_pull >= `MHN_TO_MIN && er_to_pull <= `MHN_TO_PULL_MAX);
  a_to_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      er_to_credit >= `MHN_TO_MIN && er_to_credit <= `MHN_TO_CREDIT_MAX);

  // INTERRUPT
  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status_reg & irq_enable_reg));

  // RELEASE
  // One sweep at a time, started only for a quarantined caching slot while the filter is idle.
  a_rel_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) er_rel_valid |=> !er_rel_valid);

  a_rel_quarantined :
  assert property (@(posedge clk) disable iff (!rst_n) er_rel_valid |-> er_quarantined[{
    1'b0, er_rel_slot
  }]);

  a_rel_one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) er_rel_valid |-> rel_active_reg);

  a_rel_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) er_rel_valid |-> $past(
      !sf_rel_busy
  ) && !$past(
      rel_active_reg
  ));

  // A quarantine bit clears only by a release or a reset.
  a_quar_clear_by_release :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && ($past(
      er_quarantined
  ) & ~er_quarantined) != '0 |-> $past(
      rel_finish || rel_io_now
  ));

  // REPEAT SATURATES
  a_repeat_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_valid && head_merged < 9'd255 |-> head_repeat == head_merged[7:0]);

  a_repeat_saturated :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_valid && head_merged >= 9'd255 |-> head_repeat == 8'd255);

  // OVERFLOW
  a_overflow_flag :
  assert property (@(posedge clk) disable iff (!rst_n) log_lost |=> ovf_flag_reg);

  a_lost_only_when_writing :
  assert property (@(posedge clk) disable iff (!rst_n) log_lost |-> head_valid);

  // A refused record adds every fault it holds.
  a_overflow_counts_merged :
  assert property (@(posedge clk) disable iff (!rst_n)
      log_lost |-> ovf_add >= {7'd0, head_merged} + 16'd1);

  a_overflow_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      !wr_log_status |=> ovf_cnt_reg == 16'hFFFF || ovf_cnt_reg == $past(
      ovf_cnt_reg
  ) + $past(
      ovf_add
  ));

endmodule

module mhn_err_merge_sva #(
    parameter int SRC_N    = 9,
    parameter int ENTRY_N  = 45,
    parameter int PTR_W    = 6,
    parameter int MERGED_W = 9
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic [               SRC_N-1:0] stage_valid_reg,
    input logic [               SRC_N-1:0] hit,
    input logic [               SRC_N-1:0] first,
    input logic [               SRC_N-1:0] alloc,
    input logic [               SRC_N-1:0] lost,
    input logic [         SRC_N*SRC_N-1:0] same,
    input logic [       SRC_N*ENTRY_N-1:0] match,
    input logic [             ENTRY_N-1:0] valid_reg,
    input logic [             ENTRY_N-1:0] entry_live,
    input logic [             ENTRY_N-1:0] entry_alloc,
    input logic [                 PTR_W:0] count_reg,
    input logic                            head_leaves,
    input logic [               ENTRY_N-1:0] no_source_reg,
    input logic [             `MHN_FC_W-1:0] class_reg [0:ENTRY_N-1],
    input logic [            `MHN_NID_W-1:0] nid_reg   [0:ENTRY_N-1],
    input logic [            MERGED_W-1:0] merged_reg [0:ENTRY_N-1]
);

  logic [SRC_N-1:0] in_valid;
  assign in_valid = stage_valid_reg;

  // NO FAULT LOST
  // Every valid source merges into a waiting record, opens one, joins one opened by a lower source
  // in the same cycle, or is counted as lost, and exactly one of these.
  logic [SRC_N-1:0] joined;
  logic [SRC_N-1:0] accounted_once;
  int               faults_in;
  int               faults_out;

  always_comb begin
    faults_in  = 0;
    faults_out = 0;
    for (int s = 0; s < SRC_N; s++) begin
      joined[s] = 1'b0;
      for (int q = 0; q < s; q++) begin
        if (same[s*SRC_N+q] && alloc[q]) begin
          joined[s] = 1'b1;
        end
      end
      accounted_once[s] = !in_valid[s] || ($countones({hit[s], alloc[s], joined[s], lost[s]}) == 1);
      faults_in += int'(in_valid[s]);
      faults_out += int'(alloc[s]) + int'(joined[s]) + int'(lost[s]);
      for (int e = 0; e < ENTRY_N; e++) begin
        faults_out += int'(match[s*ENTRY_N+e]);
      end
    end
  end

  a_fault_accounted_once :
  assert property (@(posedge clk) disable iff (!rst_n) &accounted_once);

  a_fault_count_kept :
  assert property (@(posedge clk) disable iff (!rst_n) faults_in == faults_out);

  // A source merges into at most one waiting record.
  for (genvar gs = 0; gs < SRC_N; gs++) begin : g_src
    a_one_match :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(match[gs*ENTRY_N+:ENTRY_N]));
  end

  // The hit taken from the compare stage agrees with the match found in the merge stage.
  for (genvar gh = 0; gh < SRC_N; gh++) begin : g_hit
    a_hit_is_match :
    assert property (@(posedge clk) disable iff (!rst_n)
        hit[gh] == |match[gh*ENTRY_N+:ENTRY_N]);
  end

  // A fault is lost only when every waiting record is taken.
  a_lost_only_full :
  assert property (@(posedge clk) disable iff (!rst_n) |lost |-> count_reg + $countones(
      alloc
  ) >= ENTRY_N + int'(head_leaves));

  // WAITING RECORDS
  a_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(valid_reg) == count_reg);

  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) (entry_alloc & entry_live) == '0);

  // At most one waiting record per class and node, which bounds the records to the keys in use.
  logic key_unique;

  always_comb begin
    key_unique = 1'b1;
    for (int e = 0; e < ENTRY_N; e++) begin
      for (int f = e + 1; f < ENTRY_N; f++) begin
        if (valid_reg[e] && valid_reg[f] && class_reg[e] == class_reg[f] &&
            (no_source_reg[e] || nid_reg[e] == nid_reg[f])) begin
          key_unique = 1'b0;
        end
      end
    end
  end

  a_key_unique :
  assert property (@(posedge clk) disable iff (!rst_n) key_unique);

  // The merged count never wraps, so the overflow count stays exact.
  for (genvar ge = 0; ge < ENTRY_N; ge++) begin : g_entry
    a_merged_no_wrap :
    assert property (@(posedge clk) disable iff (!rst_n)
        valid_reg[ge] |-> merged_reg[ge] != {MERGED_W{1'b1}});
  end

  // Every record leaves within ENTRY_N cycles of being opened.
  int age[ENTRY_N];

  always_ff @(posedge clk) begin
    for (int e = 0; e < ENTRY_N; e++) begin
      if (!rst_n || entry_alloc[e] || !valid_reg[e]) begin
        age[e] <= 0;
      end else begin
        age[e] <= age[e] + 1;
      end
    end
  end

  for (genvar ga = 0; ga < ENTRY_N; ga++) begin : g_age
    a_record_age :
    assert property (@(posedge clk) disable iff (!rst_n) valid_reg[ga] |-> age[ga] < ENTRY_N);
  end

endmodule

module mhn_err_log_sva (
    input logic       clk,
    input logic       rst_n,
    input logic       wr_valid,
    input logic       wr_lost,
    input logic       pop,
    input logic [5:0] count_reg
);

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count_reg <= 6'd32);

  a_lost_only_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_lost |-> wr_valid && count_reg == 6'd32 && !(pop && count_reg != 0));

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid && !wr_lost && !(pop && count_reg != 0) |=> count_reg == $past(
      count_reg
  ) + 6'd1);

  // One record written a cycle at most.
  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> count_reg <= $past(
      count_reg
  ) + 6'd1);

endmodule

module mhn_err_count_sva (
    input logic                   clk,
    input logic                   rst_n,
    input logic [`MHN_SLOT_N-1:0] quarantined,
    input logic [`MHN_SLOT_N-1:0] released_reg
);

  // RELEASE STATE
  // A slot quarantined again counts its QUARANTINED records from then on.
  a_released_not_quarantined :
  assert property (@(posedge clk) disable iff (!rst_n) (released_reg & quarantined) == '0);

endmodule

bind mhn_err_regs mhn_err_regs_sva u_sva (.*);
bind mhn_err_count mhn_err_count_sva u_sva (.*);
bind mhn_err_merge mhn_err_merge_sva #(
    .SRC_N   (SRC_N),
    .ENTRY_N (ENTRY_N),
    .PTR_W   (PTR_W),
    .MERGED_W(MERGED_W)
) u_sva (.*);
bind mhn_err_log mhn_err_log_sva u_sva (.*);
