// Bound checkers for the memory interface: AXI4 handshakes, ID pools, read and write order.

`include "mhn_defs.vh"

module mhn_mem_if_sva (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     trk_mr_valid,
    input logic [   `MHN_TRK_W-1:0] trk_mr_trk,
    input logic                     mi_mr_done_valid,
    input logic [   `MHN_TRK_W-1:0] mi_mr_done_trk,
    input logic                     trk_mw_valid,
    input logic [   `MHN_TRK_W-1:0] trk_mw_trk,
    input logic                     mi_mw_done_valid,
    input logic [   `MHN_TRK_W-1:0] mi_mw_done_trk,
    input logic                     mi_ct_valid,
    input logic                     mi_fill_valid,
    input logic                     m_axi_awvalid,
    input logic                     m_axi_awready,
    input logic [`MHN_AXI_ID_W-1:0] m_axi_awid,
    input logic [    `MHN_PA_W-1:0] m_axi_awaddr,
    input logic [              7:0] m_axi_awlen,
    input logic [              2:0] m_axi_awsize,
    input logic [              1:0] m_axi_awburst,
    input logic                     m_axi_awlock,
    input logic [              3:0] m_axi_awcache,
    input logic [              2:0] m_axi_awprot,
    input logic [              3:0] m_axi_awqos,
    input logic                     m_axi_wvalid,
    input logic                     m_axi_wready,
    input logic [  `MHN_DATA_W-1:0] m_axi_wdata,
    input logic [    `MHN_BE_W-1:0] m_axi_wstrb,
    input logic                     m_axi_wlast,
    input logic [`MHN_POISON_W-1:0] m_axi_wuser,
    input logic                     m_axi_bready,
    input logic                     m_axi_arvalid,
    input logic                     m_axi_arready,
    input logic [`MHN_AXI_ID_W-1:0] m_axi_arid,
    input logic [    `MHN_PA_W-1:0] m_axi_araddr,
    input logic [              7:0] m_axi_arlen,
    input logic [              2:0] m_axi_arsize,
    input logic [              1:0] m_axi_arburst,
    input logic                     m_axi_arlock,
    input logic [              3:0] m_axi_arcache,
    input logic [              2:0] m_axi_arprot,
    input logic [              3:0] m_axi_arqos,
    input logic                     m_axi_rvalid,
    input logic                     m_axi_rready,
    input logic [`MHN_AXI_ID_W-1:0] m_axi_rid,
    input logic                     m_axi_rlast,
    input logic                     mi_flt_valid,
    // internal state
    input logic [              2:0] fault_arrive,
    input logic [              2:0] fault_waiting,
    input logic [              2:0] fault_send,
    input logic                     fault_any,
    input logic [              7:0] fault_count_reg [0:2]
);

  // AXI HANDSHAKE STABILITY
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awid
  ) && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ) && $stable(
      m_axi_awsize
  ) && $stable(
      m_axi_awburst
  ));

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wstrb
  ) && $stable(
      m_axi_wlast
  ) && $stable(
      m_axi_wuser
  ));

  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      m_axi_arid
  ) && $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_arlen
  ) && $stable(
      m_axi_arsize
  ) && $stable(
      m_axi_arburst
  ));

  a_no_valid_in_reset :
  assert property (@(posedge clk) !rst_n |=> !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid);

  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |=> !m_axi_rready && !m_axi_bready);

  a_rready_high :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> m_axi_rready);

  a_bready_high :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> m_axi_bready);

  // fixed attributes of the AXI4 mapping
  a_aw_attributes :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> m_axi_awlen == 8'd1 && m_axi_awsize == 3'd5 && m_axi_awburst == 2'b01 &&
      !m_axi_awlock && m_axi_awcache == 4'b0010 && m_axi_awprot == 3'b000 && m_axi_awqos == 4'd0);

  a_ar_attributes :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> m_axi_arlen == 8'd1 && m_axi_arsize == 3'd5 && m_axi_arburst == 2'b01 &&
      !m_axi_arlock && m_axi_arcache == 4'b0010 && m_axi_arprot == 3'b000 && m_axi_arqos == 4'd0);

  a_line_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_axi_arvalid -> m_axi_araddr[5:0] == 6'd0) && (m_axi_awvalid -> m_axi_awaddr[5:0] == 6'd0));

  // BURST SHAPE
  logic [1:0] w_beats_reg;
  always_ff @(posedge clk) begin
    if (!rst_n) w_beats_reg <= 2'd0;
    else if (m_axi_wvalid && m_axi_wready) w_beats_reg <= m_axi_wlast ? 2'd0 : w_beats_reg + 2'd1;
  end

  a_wlast_second :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid |-> m_axi_wlast == (w_beats_reg == 2'd1));

  logic [`MHN_AXI_ID_N-1:0] r_beat_reg;
  always_ff @(posedge clk) begin
    if (!rst_n) r_beat_reg <= '0;
    else if (m_axi_rvalid && m_axi_rready) r_beat_reg[m_axi_rid] <= !r_beat_reg[m_axi_rid];
  end

  // slave side: rlast on the second beat of each burst
  a_rlast_second :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_rvalid && m_axi_rready |-> m_axi_rlast == r_beat_reg[m_axi_rid]);

  // ONE REQUEST PER TRACKER
  logic [`MHN_TRK_N-1:0] mr_open_reg;
  logic [`MHN_TRK_N-1:0] mw_open_reg;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mr_open_reg <= '0;
      mw_open_reg <= '0;
    end else begin
      if (mi_mr_done_valid) mr_open_reg[mi_mr_done_trk] <= 1'b0;
      if (trk_mr_valid) mr_open_reg[trk_mr_trk] <= 1'b1;
      if (mi_mw_done_valid) mw_open_reg[mi_mw_done_trk] <= 1'b0;
      if (trk_mw_valid) mw_open_reg[trk_mw_trk] <= 1'b1;
    end
  end

  a_mr_one_per_tracker :
  assert property (@(posedge clk) disable iff (!rst_n) trk_mr_valid |-> !mr_open_reg[trk_mr_trk]);

  a_mw_one_per_tracker :
  assert property (@(posedge clk) disable iff (!rst_n) trk_mw_valid |-> !mw_open_reg[trk_mw_trk]);

  a_mr_done_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      mi_mr_done_valid |-> mr_open_reg[mi_mr_done_trk]);

  a_mw_done_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      mi_mw_done_valid |-> mw_open_reg[mi_mw_done_trk]);

  // CUT-THROUGH
  a_ct_with_fill :
  assert property (@(posedge clk) disable iff (!rst_n) mi_ct_valid |-> mi_fill_valid);

  // FAULT OUTPUT
  a_fault_sent :
  assert property (@(posedge clk) disable iff (!rst_n) fault_waiting != 0 |-> fault_any);

  a_fault_one_sent :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(fault_send));

  a_fault_out :
  assert property (@(posedge clk) disable iff (!rst_n) fault_any |=> mi_flt_valid);

  a_fault_count_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fault_arrive[0] -> fault_count_reg[0] != 8'hFF) &&
      (fault_arrive[1] -> fault_count_reg[1] != 8'hFF) &&
      (fault_arrive[2] -> fault_count_reg[2] != 8'hFF));

endmodule

module mhn_mi_read_sva (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     trk_mr_valid,
    input logic [   `MHN_TRK_W-1:0] trk_mr_trk,
    input logic [  `MHN_LINE_W-1:0] trk_mr_addr,
    input logic                     m_axi_arvalid,
    input logic                     m_axi_arready,
    input logic [    `MHN_PA_W-1:0] m_axi_araddr,
    input logic                     r_valid_reg,
    input logic                     r_live,
    input logic                     r_beat,
    input logic [`MHN_AXI_ID_W-1:0] r_id_reg,
    input logic                     ar_load,
    input logic                     id_avail,
    input logic [`MHN_AXI_ID_N-1:0] id_busy_reg,
    input logic [`MHN_AXI_ID_W-1:0] id_pick,
    input logic [`MHN_AXI_ID_W-1:0] m_axi_arid,
    input logic [     `MHN_TRK_W:0] read_queue_count,
    input logic                     queue_push,
    input logic                     queue_pop,
    input logic                     table_read_reg,
    input logic [              3:0] head_count,
    input logic                     head_go,
    input logic                     direct_push,
    input logic                     bypass,
    input logic [   `MHN_TRK_W-1:0] load_trk
);

  a_id_from_pool :
  assert property (@(posedge clk) disable iff (!rst_n) ar_load |-> id_avail && !id_busy_reg[id_pick]);

  a_ar_id_busy :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> id_busy_reg[m_axi_arid]);

  // Logging never holds a read ID.
  a_read_id_free_at_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n) r_live && r_beat |=> !id_busy_reg[$past(
      r_id_reg
  )]);

  a_r_known_id :
  assert property (@(posedge clk) disable iff (!rst_n) r_valid_reg |-> r_live);

  a_read_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) queue_push |-> read_queue_count < `MHN_TRK_N);

  // Unloaded, the AR follows the read pulse by one cycle.
  a_ar_next_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_mr_valid && head_count == 0 && read_queue_count == 0 && !table_read_reg && !m_axi_arvalid && id_avail
      |=> m_axi_arvalid && m_axi_araddr == {$past(
      trk_mr_addr
  ), 6'd0});

  // A queued read goes as soon as an ID and the AR stage are free.
  a_queued_read_goes :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_count != 0 && id_avail && (!m_axi_arvalid || m_axi_arready) |-> ar_load && !bypass);

  // Head places are counted with table reads in flight.
  a_head_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_count + 4'(table_read_reg) <= 4'd8);

  a_table_read_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_pop |-> head_count + 4'(table_read_reg) + 4'(direct_push) < 4'd8);

  a_bypass_head_empty :
  assert property (@(posedge clk) disable iff (!rst_n) bypass |-> head_count == 0);

  a_table_when_head_full_or_table_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_push |-> head_count + 4'(table_read_reg) == 4'd8 || read_queue_count != 0);

  // READ ORDER
  // The k-th AR load carries the k-th read, so a read waits only for the
  // reads that came before it and is never passed over.
  logic [31:0] arrived_count;
  logic [31:0] loaded_count;
  logic [31:0] arrival_of[`MHN_TRK_N];
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arrived_count <= 0;
      loaded_count  <= 0;
    end else begin
      if (trk_mr_valid) begin
        arrival_of[trk_mr_trk] <= arrived_count;
        arrived_count <= arrived_count + 1;
      end
      if (ar_load) loaded_count <= loaded_count + 1;
    end
  end
  a_read_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_load |-> (bypass ? arrived_count : arrival_of[load_trk]) == loaded_count);

  // Back to back: a waiting read leaves in every cycle the AR stage and an ID are free.
  c_ar_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n)
      head_go ##1 head_go ##1 head_go);

endmodule

module mhn_mi_write_sva (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     post_valid_reg,
    input logic                     m_axi_bvalid,
    input logic                     m_axi_bready,
    input logic [`MHN_AXI_ID_W-1:0] m_axi_bid,
    input logic [              1:0] m_axi_bresp,
    input logic [              1:0] mi_mw_done_err,
    input logic [`MHN_AXI_ID_N-1:0] id_busy_reg,
    input logic                     grant_go,
    input logic                     id_avail,
    input logic                     push_go,
    input logic [              2:0] w_queue_count_reg,
    input logic [              1:0] aw_queue_count_reg,
    input logic                     skip_go,
    input logic                     cancel_go,
    input logic                     cancel_pending_reg,
    input logic [   `MHN_TRK_W-1:0] cancel_trk_reg,
    input logic                     b_finish,
    input logic                     b_live,
    input logic                     post_merge,
    input logic                     mi_brd_valid,
    input logic                     db_brd_ready,
    input logic                     db_brd_rvalid,
    input logic                     return_member_reg,
    input logic [   `MHN_TRK_N-1:0] posted_reg,
    input logic [   `MHN_TRK_N-1:0] newest_reg,
    input logic [   `MHN_TRK_N-1:0] newest_match,
    input logic [   `MHN_TRK_W-1:0] read_trk_reg
);

  a_b_known_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_bvalid && m_axi_bready |-> id_busy_reg[m_axi_bid]);

  // Logging never holds a write ID.
  a_write_id_free_at_b :
  assert property (@(posedge clk) disable iff (!rst_n) b_live |=> !id_busy_reg[$past(m_axi_bid)]);

  a_grant_has_id :
  assert property (@(posedge clk) disable iff (!rst_n) grant_go |-> id_avail);

  a_wq_room :
  assert property (@(posedge clk) disable iff (!rst_n) push_go |-> w_queue_count_reg <= 3'd2);

  a_awq_room :
  assert property (@(posedge clk) disable iff (!rst_n) push_go |-> aw_queue_count_reg <= 2'd1);

  a_one_done :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({skip_go, cancel_go, b_finish}));

  // DECERR wins over SLVERR in the done report.
  a_done_decerr :
  assert property (@(posedge clk) disable iff (!rst_n)
      b_finish && (m_axi_bresp == 2'b11) |=> mi_mw_done_err == `MHN_ERR_NDERR);

  a_brd_return :
  assert property (@(posedge clk) disable iff (!rst_n) mi_brd_valid && db_brd_ready |=> db_brd_rvalid);

  a_brd_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      mi_brd_valid && !db_brd_ready |=> mi_brd_valid);

  a_tail_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (newest_reg & ~posted_reg) == '0);

  // COLLAPSE
  a_one_newest_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) post_valid_reg |-> $onehot0(newest_match));

  a_no_grant_on_post :
  assert property (@(posedge clk) disable iff (!rst_n) post_valid_reg |-> !grant_go);

  a_cancel_not_lost :
  assert property (@(posedge clk) disable iff (!rst_n)
      db_brd_rvalid && return_member_reg |-> !cancel_pending_reg || cancel_go);

  a_cancel_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      cancel_pending_reg && !cancel_go |=> cancel_pending_reg && $stable(
      cancel_trk_reg
  ));

  a_cancel_other :
  assert property (@(posedge clk) disable iff (!rst_n)
      cancel_pending_reg |-> cancel_trk_reg != read_trk_reg && posted_reg[cancel_trk_reg]);

  c_merge :
  cover property (@(posedge clk) disable iff (!rst_n) post_merge);

endmodule

bind mhn_mem_if mhn_mem_if_sva u_sva (.*);
bind mhn_mi_read mhn_mi_read_sva u_sva (.*);
bind mhn_mi_write mhn_mi_write_sva u_sva (.*);
