// Memory interface write path: posted writes, same-line order, collapse, AW, W and B.

`include "mhn_defs.vh"

module mhn_mi_write (
    input  wire                     clk,
    input  wire                     rst_n,
    // posted writes from the tracker
    input  wire                     trk_mw_valid,
    input  wire [   `MHN_TRK_W-1:0] trk_mw_trk,
    input  wire [  `MHN_LINE_W-1:0] trk_mw_addr,
    input  wire                     trk_mw_poison_all,
    input  wire                     trk_mw_owes_resp,
    output wire                     mi_mw_done_valid,
    output wire [   `MHN_TRK_W-1:0] mi_mw_done_trk,
    output wire [              1:0] mi_mw_done_err,
    output wire                     mi_mw_done_cancelled,
    // buffer read port
    output wire                     mi_brd_valid,
    input  wire                     db_brd_ready,
    output wire [   `MHN_TRK_W-1:0] mi_brd_line,
    output wire                     mi_brd_beat,
    input  wire                     db_brd_rvalid,
    input  wire [  `MHN_DATA_W-1:0] db_brd_data,
    input  wire [    `MHN_BE_W-1:0] db_brd_be,
    input  wire [`MHN_POISON_W-1:0] db_brd_poison,
    // AXI AW, W and B
    output wire                     m_axi_awvalid,
    input  wire                     m_axi_awready,
    output wire [`MHN_AXI_ID_W-1:0] m_axi_awid,
    output wire [    `MHN_PA_W-1:0] m_axi_awaddr,
    output wire                     m_axi_wvalid,
    input  wire                     m_axi_wready,
    output wire [  `MHN_DATA_W-1:0] m_axi_wdata,
    output wire [    `MHN_BE_W-1:0] m_axi_wstrb,
    output wire                     m_axi_wlast,
    output wire [`MHN_POISON_W-1:0] m_axi_wuser,
    input  wire                     m_axi_bvalid,
    output wire                     m_axi_bready,
    input  wire [`MHN_AXI_ID_W-1:0] m_axi_bid,
    input  wire [              1:0] m_axi_bresp,
    // write error faults
    output wire                     wr_flt_valid,
    output wire [   `MHN_FLT_W-1:0] wr_flt,
    input  wire                     wr_flt_take
);

  localparam integer TRK_N = `MHN_TRK_N;
  localparam integer TRK_W = `MHN_TRK_W;
  localparam integer ID_N = `MHN_AXI_ID_N;
  localparam integer ID_W = `MHN_AXI_ID_W;
  localparam integer WQ_N = 4;  // W beats, two lines
  localparam integer WQ_W = 2;
  localparam integer WQ_BEAT_W = `MHN_DATA_W + `MHN_BE_W + `MHN_POISON_W + 1;
  localparam [1:0] AXI_SLVERR = 2'b10;
  localparam [1:0] AXI_DECERR = 2'b11;

  // entry states
  localparam [1:0] ST_WAIT = 2'd0;  // posted, not started
  localparam [1:0] ST_READ = 2'd1;  // reading the line for AW and W
  localparam [1:0] ST_AXI = 2'd2;  // AW issued, waiting for B

  function [1:0] map_bresp;
    input [1:0] resp;
    begin
      if (resp == AXI_SLVERR) begin
        map_bresp = `MHN_ERR_DERR;
      end else if (resp == AXI_DECERR) begin
        map_bresp = `MHN_ERR_NDERR;
      end else begin
        map_bresp = `MHN_ERR_OK;
      end
    end
  endfunction

  // POSTED WRITE TABLE (one entry per tracker index)
  reg     [      TRK_N-1:0] wv_reg;
  reg     [            1:0] wst_reg                                                   [0:TRK_N-1];
  reg     [`MHN_LINE_W-1:0] waddr_reg                                                 [0:TRK_N-1];
  reg     [      TRK_N-1:0] wpall_reg;
  reg     [      TRK_N-1:0] wowes_reg;
  reg     [      TRK_N-1:0] wpredv_reg;  // an older write to the line is still active
  reg     [      TRK_W-1:0] wpred_reg                                                 [0:TRK_N-1];
  reg     [      TRK_N-1:0] wtail_reg;  // newest write to its line
  reg     [      TRK_N-1:0] wretry_reg;  // poison rewrite after a write error
  reg     [            1:0] wferr_reg                                                 [0:TRK_N-1];

  // LINE CAM ON POST
  reg     [      TRK_N-1:0] tail_match;
  reg                       tail_hit;
  reg     [      TRK_W-1:0] tail_idx;
  integer                   i;
  integer                   ie;
  integer                   ig;
  integer                   it;
  integer                   iw;
  always @(*) begin
    tail_hit = 1'b0;
    tail_idx = {TRK_W{1'b0}};
    for (i = 0; i < TRK_N; i = i + 1) begin
      tail_match[i] = wv_reg[i] && wtail_reg[i] && (waddr_reg[i] == trk_mw_addr);
      if (tail_match[i]) begin
        tail_hit = 1'b1;
        tail_idx = i[TRK_W-1:0];
      end
    end
  end

  // WRITE ID POOL
  reg [       ID_N-1:0] wid_busy_reg;
  reg [      TRK_W-1:0] wid_trk_reg                                         [0:ID_N-1];
  reg [`MHN_LINE_W-1:0] wid_line_reg                                        [0:ID_N-1];
  reg [       ID_N-1:0] wid_flt_reg;  // error B not yet logged
  reg [       ID_N-1:0] wid_lost_reg;  // that B was on the poisoned rewrite
  reg [       ID_W-1:0] wid_pick;
  reg                   wid_avail;
  always @(*) begin
    wid_pick  = {ID_W{1'b0}};
    wid_avail = 1'b0;
    for (ie = ID_N - 1; ie >= 0; ie = ie - 1) begin
      if (!wid_busy_reg[ie]) begin
        wid_pick  = ie[ID_W-1:0];
        wid_avail = 1'b1;
      end
    end
  end

  // LINE READ STAGE
  reg wrd_busy_reg;  // a granted write between grant and AW/W push
  reg [TRK_W-1:0] wrd_trk_reg;
  reg [ID_W-1:0] wrd_id_reg;
  reg wrd_req_reg;
  reg wrd_beat_reg;
  reg wline_ready_reg;
  reg [`MHN_DATA_W-1:0] wb_data_reg[0:1];
  reg [`MHN_BE_W-1:0] wb_be_reg[0:1];
  reg [`MHN_POISON_W-1:0] wb_poison_reg[0:1];

  // COLLAPSE PROBE
  // One newer whole line at a time may cancel an older write that has not started.
  reg prb_valid_reg;
  reg [TRK_W-1:0] prb_trk_reg;
  reg prb_req_reg;
  reg prb_beat_reg;
  reg prb_whole_reg;
  reg prb_check_reg;

  // buffer read return tags
  reg ret_probe_reg;
  reg ret_beat_reg;

  // AW AND W QUEUES
  reg [ID_W-1:0] awq_id_reg[0:1];
  reg [`MHN_LINE_W-1:0] awq_line_reg[0:1];
  reg awq_rd_ptr_reg;
  reg awq_wr_ptr_reg;
  reg [1:0] awq_count_reg;
  reg [WQ_BEAT_W-1:0] wq_reg[0:WQ_N-1];
  reg [WQ_W-1:0] wq_rd_ptr_reg;
  reg [WQ_W-1:0] wq_wr_ptr_reg;
  reg [WQ_W:0] wq_count_reg;
  reg [1:0] aw_ahead_reg;  // lines whose AW went out before their last W beat

  // B CHANNEL
  reg bready_reg;
  wire b_fire = m_axi_bvalid && m_axi_bready;
  wire [TRK_W-1:0] b_trk = wid_trk_reg[m_axi_bid];
  wire b_live = b_fire && wid_busy_reg[m_axi_bid] && !wid_flt_reg[m_axi_bid];
  wire [1:0] b_err = map_bresp(m_axi_bresp);
  wire b_bad = b_live && (b_err != `MHN_ERR_OK);
  wire b_rewrite = b_bad && !wretry_reg[b_trk];
  wire b_finish = b_live && !b_rewrite;

  // DONE PORT
  // B completions take the done port first; a skipped write and a cancel wait for it.
  // A poisoned line (posted so, or rewritten after an error) sets every strobe and WUSER bit.
  wire wr_poison_all = wpall_reg[wrd_trk_reg] || wretry_reg[wrd_trk_reg];
  wire skip_line = wline_ready_reg && !wr_poison_all &&
      ((wb_be_reg[0] | wb_be_reg[1]) == {`MHN_BE_W{1'b0}});
  wire skip_go = skip_line && !b_finish;
  wire push_go = wline_ready_reg && !skip_line;

  wire [TRK_W-1:0] prb_pred = wpred_reg[prb_trk_reg];
  wire prb_cancel_ok = prb_check_reg && prb_whole_reg && wv_reg[prb_trk_reg] &&
      (wst_reg[prb_trk_reg] == ST_WAIT) && wpredv_reg[prb_trk_reg] && wv_reg[prb_pred] &&
      (wst_reg[prb_pred] == ST_WAIT) && !wowes_reg[prb_pred] && !wretry_reg[prb_pred];
  wire cancel_go = prb_cancel_ok && !b_finish && !skip_go;
  wire prb_end = prb_check_reg && (!prb_cancel_ok || cancel_go);

  wire rem_valid = b_finish || skip_go || cancel_go;
  wire [TRK_W-1:0] rem_trk = b_finish ? b_trk : (skip_go ? wrd_trk_reg : prb_pred);

  // GRANT
  // The predecessor under a collapse check is held back so the check sees it unstarted.
  reg [TRK_N-1:0] eligible;
  always @(*) begin
    for (ig = 0; ig < TRK_N; ig = ig + 1) begin
      eligible[ig] = wv_reg[ig] && (wst_reg[ig] == ST_WAIT) && !wpredv_reg[ig] &&
          !(prb_check_reg && (prb_pred == ig[TRK_W-1:0]));
    end
  end

  reg     [TRK_W-1:0] rr_ptr_reg;
  reg     [TRK_W-1:0] grant_idx;
  reg                 grant_any;
  reg     [TRK_W-1:0] scan_idx;
  integer             k;
  always @(*) begin
    grant_any = 1'b0;
    grant_idx = {TRK_W{1'b0}};
    for (k = TRK_N - 1; k >= 0; k = k - 1) begin
      scan_idx = rr_ptr_reg + k[TRK_W-1:0];
      if (eligible[scan_idx]) begin
        grant_any = 1'b1;
        grant_idx = scan_idx;
      end
    end
  end

  wire queue_room = (awq_count_reg <= 2'd1) && (wq_count_reg <= 3'd2);
  wire grant_go = grant_any && !wrd_busy_reg && wid_avail && queue_room;

  // BUFFER READS
  // A refused probe read keeps the port until it is taken, so a write read
  // arriving meanwhile cannot change the request under the buffer.
  reg  prb_hold_reg;
  wire brd_w = wrd_req_reg && !prb_hold_reg;
  wire brd_p = prb_req_reg && (prb_hold_reg || !wrd_req_reg);
  assign mi_brd_valid = brd_w || brd_p;
  assign mi_brd_line  = brd_w ? wrd_trk_reg : prb_trk_reg;
  assign mi_brd_beat  = brd_w ? wrd_beat_reg : prb_beat_reg;
  wire brd_fire = mi_brd_valid && db_brd_ready;

  // POST
  wire post_pred_rem = tail_hit && rem_valid && (rem_trk == tail_idx);
  wire post_predv = tail_hit && (post_pred_rem ? wpredv_reg[tail_idx] : 1'b1);
  wire [TRK_W-1:0] post_pred = post_pred_rem ? wpred_reg[tail_idx] : tail_idx;
  wire post_probe = trk_mw_valid && tail_hit && !post_pred_rem &&
      (wst_reg[tail_idx] == ST_WAIT) && !wowes_reg[tail_idx] && !wretry_reg[tail_idx] &&
      !prb_valid_reg;

  // TABLE UPDATE
  always @(posedge clk) begin
    if (!rst_n) begin
      wv_reg     <= {TRK_N{1'b0}};
      wtail_reg  <= {TRK_N{1'b0}};
      wpredv_reg <= {TRK_N{1'b0}};
      wretry_reg <= {TRK_N{1'b0}};
      wpall_reg  <= {TRK_N{1'b0}};
      wowes_reg  <= {TRK_N{1'b0}};
      for (it = 0; it < TRK_N; it = it + 1) begin
        wst_reg[it]   <= ST_WAIT;
        wpred_reg[it] <= {TRK_W{1'b0}};
        wferr_reg[it] <= `MHN_ERR_OK;
      end
    end else begin
      for (it = 0; it < TRK_N; it = it + 1) begin
        // successors of a removed entry inherit its predecessor
        if (rem_valid && wv_reg[it] && wpredv_reg[it] && (wpred_reg[it] == rem_trk)) begin
          wpredv_reg[it] <= wpredv_reg[rem_trk];
          wpred_reg[it]  <= wpred_reg[rem_trk];
        end
        if (rem_valid && (rem_trk == it[TRK_W-1:0])) begin
          wv_reg[it]    <= 1'b0;
          wtail_reg[it] <= 1'b0;
        end
        if (trk_mw_valid && tail_hit && (tail_idx == it[TRK_W-1:0])) begin
          wtail_reg[it] <= 1'b0;
        end
        if (grant_go && (grant_idx == it[TRK_W-1:0])) begin
          wst_reg[it] <= ST_READ;
        end
        if (push_go && (wrd_trk_reg == it[TRK_W-1:0])) begin
          wst_reg[it] <= ST_AXI;
        end
        if (b_rewrite && (b_trk == it[TRK_W-1:0])) begin
          wst_reg[it]    <= ST_WAIT;
          wretry_reg[it] <= 1'b1;
          wferr_reg[it]  <= b_err;
        end
        if (trk_mw_valid && (trk_mw_trk == it[TRK_W-1:0])) begin
          wv_reg[it]     <= 1'b1;
          wst_reg[it]    <= ST_WAIT;
          waddr_reg[it]  <= trk_mw_addr;
          wpall_reg[it]  <= trk_mw_poison_all;
          wowes_reg[it]  <= trk_mw_owes_resp;
          wpredv_reg[it] <= post_predv;
          wpred_reg[it]  <= post_pred;
          wtail_reg[it]  <= 1'b1;
          wretry_reg[it] <= 1'b0;
          wferr_reg[it]  <= `MHN_ERR_OK;
        end
      end
    end
  end

  // READ STAGE AND PROBE CONTROL
  always @(posedge clk) begin
    if (!rst_n) begin
      rr_ptr_reg      <= {TRK_W{1'b0}};
      wrd_busy_reg    <= 1'b0;
      wrd_trk_reg     <= {TRK_W{1'b0}};
      wrd_id_reg      <= {ID_W{1'b0}};
      wrd_req_reg     <= 1'b0;
      wrd_beat_reg    <= 1'b0;
      wline_ready_reg <= 1'b0;
      prb_valid_reg   <= 1'b0;
      prb_trk_reg     <= {TRK_W{1'b0}};
      prb_req_reg     <= 1'b0;
      prb_beat_reg    <= 1'b0;
      prb_whole_reg   <= 1'b0;
      prb_check_reg   <= 1'b0;
      ret_probe_reg   <= 1'b0;
      ret_beat_reg    <= 1'b0;
      prb_hold_reg    <= 1'b0;
    end else begin
      ret_probe_reg <= brd_p;
      prb_hold_reg  <= brd_p && !db_brd_ready;
      ret_beat_reg  <= mi_brd_beat;

      if (grant_go) begin
        rr_ptr_reg   <= grant_idx + 1'b1;
        wrd_busy_reg <= 1'b1;
        wrd_trk_reg  <= grant_idx;
        wrd_id_reg   <= wid_pick;
        wrd_req_reg  <= 1'b1;
        wrd_beat_reg <= 1'b0;
      end else if (brd_fire && brd_w) begin
        wrd_beat_reg <= 1'b1;
        wrd_req_reg  <= !wrd_beat_reg;
      end
      if (db_brd_rvalid && !ret_probe_reg && ret_beat_reg) begin
        wline_ready_reg <= 1'b1;
      end else if (skip_go || push_go) begin
        wline_ready_reg <= 1'b0;
        wrd_busy_reg    <= 1'b0;
      end

      if (post_probe) begin
        prb_valid_reg <= 1'b1;
        prb_trk_reg   <= trk_mw_trk;
        prb_req_reg   <= 1'b1;
        prb_beat_reg  <= 1'b0;
        prb_whole_reg <= 1'b1;
      end else begin
        if (brd_fire && brd_p) begin
          prb_beat_reg <= 1'b1;
          prb_req_reg  <= !prb_beat_reg;
        end
        if (db_brd_rvalid && ret_probe_reg) begin
          prb_whole_reg <= prb_whole_reg && (db_brd_be == {`MHN_BE_W{1'b1}});
          if (ret_beat_reg) begin
            prb_check_reg <= 1'b1;
          end
        end
        if (prb_end) begin
          prb_check_reg <= 1'b0;
          prb_valid_reg <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (db_brd_rvalid && !ret_probe_reg) begin
      wb_data_reg[ret_beat_reg]   <= db_brd_data;
      wb_be_reg[ret_beat_reg]     <= db_brd_be;
      wb_poison_reg[ret_beat_reg] <= db_brd_poison;
    end
  end

  // FAULT PICK
  // An error B keeps its write ID, and so its record, until the fault is taken.
  reg [ID_W-1:0] flt_pick;
  integer ip;
  always @(*) begin
    flt_pick = {ID_W{1'b0}};
    for (ip = ID_N - 1; ip >= 0; ip = ip - 1) begin
      if (wid_flt_reg[ip]) begin
        flt_pick = ip[ID_W-1:0];
      end
    end
  end

  // WRITE ID STATE
  always @(posedge clk) begin
    if (!rst_n) begin
      wid_busy_reg <= {ID_N{1'b0}};
      wid_flt_reg  <= {ID_N{1'b0}};
      wid_lost_reg <= {ID_N{1'b0}};
    end else begin
      for (iw = 0; iw < ID_N; iw = iw + 1) begin
        if (grant_go && (wid_pick == iw[ID_W-1:0])) begin
          wid_busy_reg[iw] <= 1'b1;
        end else if (b_live && (m_axi_bid == iw[ID_W-1:0])) begin
          wid_busy_reg[iw] <= b_bad;
          wid_flt_reg[iw]  <= b_bad;
          wid_lost_reg[iw] <= !b_rewrite;
        end else if (skip_go && (wrd_id_reg == iw[ID_W-1:0])) begin
          wid_busy_reg[iw] <= 1'b0;
        end else if (wr_flt_take && (flt_pick == iw[ID_W-1:0])) begin
          wid_busy_reg[iw] <= 1'b0;
          wid_flt_reg[iw]  <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (grant_go) begin
      wid_trk_reg[wid_pick]  <= grant_idx;
      wid_line_reg[wid_pick] <= waddr_reg[grant_idx];
    end
  end

  // AW AND W QUEUE UPDATE
  wire [`MHN_BE_W-1:0] wstrb0 = wr_poison_all ? {`MHN_BE_W{1'b1}} : wb_be_reg[0];
  wire [`MHN_BE_W-1:0] wstrb1 = wr_poison_all ? {`MHN_BE_W{1'b1}} : wb_be_reg[1];
  wire [`MHN_POISON_W-1:0] wuser0 = wr_poison_all ? {`MHN_POISON_W{1'b1}} : wb_poison_reg[0];
  wire [`MHN_POISON_W-1:0] wuser1 = wr_poison_all ? {`MHN_POISON_W{1'b1}} : wb_poison_reg[1];
  wire aw_fire = m_axi_awvalid && m_axi_awready;
  wire w_fire = m_axi_wvalid && m_axi_wready;
  wire [WQ_BEAT_W-1:0] wq_head = wq_reg[wq_rd_ptr_reg];
  wire w_last_fire = w_fire && wq_head[0];

  always @(posedge clk) begin
    if (push_go) begin
      awq_id_reg[awq_wr_ptr_reg]   <= wrd_id_reg;
      awq_line_reg[awq_wr_ptr_reg] <= waddr_reg[wrd_trk_reg];
      wq_reg[wq_wr_ptr_reg]        <= {wb_data_reg[0], wstrb0, wuser0, 1'b0};
      wq_reg[wq_wr_ptr_reg+1'b1]   <= {wb_data_reg[1], wstrb1, wuser1, 1'b1};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      awq_rd_ptr_reg <= 1'b0;
      awq_wr_ptr_reg <= 1'b0;
      awq_count_reg  <= 2'd0;
      wq_rd_ptr_reg  <= {WQ_W{1'b0}};
      wq_wr_ptr_reg  <= {WQ_W{1'b0}};
      wq_count_reg   <= {(WQ_W + 1) {1'b0}};
      aw_ahead_reg   <= 2'd0;
      bready_reg     <= 1'b0;
    end else begin
      bready_reg <= 1'b1;
      if (push_go) begin
        awq_wr_ptr_reg <= !awq_wr_ptr_reg;
        wq_wr_ptr_reg  <= wq_wr_ptr_reg + 2'd2;
      end
      if (aw_fire) begin
        awq_rd_ptr_reg <= !awq_rd_ptr_reg;
      end
      if (push_go && !aw_fire) begin
        awq_count_reg <= awq_count_reg + 1'b1;
      end else if (aw_fire && !push_go) begin
        awq_count_reg <= awq_count_reg - 1'b1;
      end
      if (w_fire) begin
        wq_rd_ptr_reg <= wq_rd_ptr_reg + 1'b1;
      end
      wq_count_reg <= wq_count_reg + (push_go ? 3'd2 : 3'd0) - (w_fire ? 3'd1 : 3'd0);
      if (aw_fire && !w_last_fire) begin
        aw_ahead_reg <= aw_ahead_reg + 1'b1;
      end else if (w_last_fire && !aw_fire) begin
        aw_ahead_reg <= aw_ahead_reg - 1'b1;
      end
    end
  end

  assign m_axi_awvalid = (awq_count_reg != 2'd0);
  assign m_axi_awid    = awq_id_reg[awq_rd_ptr_reg];
  assign m_axi_awaddr  = {awq_line_reg[awq_rd_ptr_reg], 6'b000000};
  // W beats follow the AW of their line.
  assign m_axi_wvalid  = (wq_count_reg != {(WQ_W + 1) {1'b0}}) && (aw_ahead_reg != 2'd0);
  assign m_axi_wdata   = wq_head[WQ_BEAT_W-1-:`MHN_DATA_W];
  assign m_axi_wstrb   = wq_head[`MHN_POISON_W+1+:`MHN_BE_W];
  assign m_axi_wuser   = wq_head[1+:`MHN_POISON_W];
  assign m_axi_wlast   = wq_head[0];
  assign m_axi_bready  = bready_reg;

  // DONE AND FAULTS
  reg                   done_valid_reg;
  reg  [     TRK_W-1:0] done_trk_reg;
  reg  [           1:0] done_err_reg;
  reg                   done_cancel_reg;
  reg  [`MHN_FLT_W-1:0] flt_rec;

  // A finished rewrite reports the error of the first attempt, since that data was lost.
  wire [           1:0] b_done_err = wretry_reg[b_trk] ? (b_bad ? b_err : wferr_reg[b_trk]) : b_err;

  always @(posedge clk) begin
    if (!rst_n) begin
      done_valid_reg  <= 1'b0;
      done_trk_reg    <= {TRK_W{1'b0}};
      done_err_reg    <= `MHN_ERR_OK;
      done_cancel_reg <= 1'b0;
    end else begin
      done_valid_reg <= rem_valid;
      done_trk_reg <= rem_trk;
      done_err_reg    <= b_finish ? b_done_err : `MHN_ERR_OK;
      done_cancel_reg <= cancel_go && !b_finish && !skip_go;
    end
  end

  always @(*) begin
    flt_rec                 = {`MHN_FLT_W{1'b0}};
    flt_rec[`MHN_FLT_CLASS] = wid_lost_reg[flt_pick] ? `MHN_FC_AXI_WR_LOST : `MHN_FC_AXI_WR_ERR;
    flt_rec[`MHN_FLT_ADDR]  = {wid_line_reg[flt_pick], 6'b000000};
    flt_rec[`MHN_FLT_TRK]   = wid_trk_reg[flt_pick];
    flt_rec[`MHN_FLT_TRKV]  = 1'b1;
  end

  assign mi_mw_done_valid     = done_valid_reg;
  assign mi_mw_done_trk       = done_trk_reg;
  assign mi_mw_done_err       = done_err_reg;
  assign mi_mw_done_cancelled = done_cancel_reg;
  assign wr_flt_valid         = (wid_flt_reg != {ID_N{1'b0}});
  assign wr_flt               = flt_rec;

endmodule
