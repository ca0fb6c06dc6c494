// Bound checkers for the error unit, its port queues and the syndrome log.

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
    input logic                    c_valid_reg,
    input logic                    log_lost,
    input logic                    ovf_flag_reg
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

  // A quarantine bit clears only by a release.
  a_quar_clear_by_release :
  assert property (@(posedge clk) disable iff (!rst_n) ($past(
      er_quarantined
  ) & ~er_quarantined) != '0 |-> $past(
      rel_finish || rel_io_now
  ));

  // LOG
  a_overflow_flag :
  assert property (@(posedge clk) disable iff (!rst_n) log_lost |=> ovf_flag_reg);

  a_lost_only_when_writing :
  assert property (@(posedge clk) disable iff (!rst_n) log_lost |-> c_valid_reg);

endmodule

module mhn_err_portq_sva (
    input logic       clk,
    input logic       rst_n,
    input logic       in_valid,
    input logic       in_dropped,
    input logic       out_valid,
    input logic       out_take,
    input logic [2:0] count_reg
);

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count_reg <= 3'd4);

  a_drop_only_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_dropped |-> in_valid && count_reg == 3'd4 && !out_take);

  a_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n) out_take |-> out_valid);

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

endmodule

bind mhn_err_regs mhn_err_regs_sva u_sva (.*);
bind mhn_err_portq mhn_err_portq_sva u_sva (.*);
bind mhn_err_log mhn_err_log_sva u_sva (.*);
