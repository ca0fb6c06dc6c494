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
    input  wire [   `MHN_TRK_N-1:0] trk_mw_match,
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
  localparam integer W_QUEUE_N = 4;  // W beats, two lines
  localparam integer W_QUEUE_W = 2;
  localparam integer W_BEAT_W = `MHN_DATA_W + `MHN_BE_W + `MHN_POISON_W + 1;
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
  reg     [TRK_N-1:0] posted_reg;
  reg     [      1:0] write_state_reg                                                [0:TRK_N-1];
  reg     [TRK_N-1:0] poison_all_reg;
  reg     [TRK_N-1:0] owes_resp_reg;
  reg     [TRK_N-1:0] older_valid_reg;  // an older write to the line is still active
  reg     [TRK_W-1:0] older_reg                                                      [0:TRK_N-1];
  reg     [TRK_N-1:0] newest_reg;  // newest write to its line
  reg     [TRK_N-1:0] rewrite_reg;  // poison rewrite after a write error
  reg     [      1:0] first_error_reg                                                [0:TRK_N-1];

  // NEWEST WRITE OF THE POSTED LINE
  // The tracker compares the posted address with every entry, and a posted
  // write keeps its tracker entry until it is done, so only entries of this
  // table can match among the posted ones.
  wire    [TRK_N-1:0] newest_match = posted_reg & newest_reg & trk_mw_match;
  wire                newest_hit = |newest_match;
  reg     [TRK_W-1:0] newest_index;
  integer             i;
  integer             ie;
  integer             ig;
  integer             it;
  integer             iw;
  always @(*) begin
    newest_index = {TRK_W{1'b0}};
    for (i = 0; i < TRK_N; i = i + 1) begin
      if (newest_match[i]) begin
        newest_index = i[TRK_W-1:0];
      end
    end
  end

  // WRITE ID POOL
  reg [       ID_N-1:0] id_busy_reg;
  reg [      TRK_W-1:0] id_trk_reg                                         [0:ID_N-1];
  reg [`MHN_LINE_W-1:0] id_line_reg                                        [0:ID_N-1];
  reg [       ID_N-1:0] id_fault_reg;  // error B not yet logged
  reg [       ID_N-1:0] id_lost_reg;  // that B was on the poisoned rewrite
  reg [       ID_W-1:0] id_pick;
  reg                   id_avail;
  always @(*) begin
    id_pick  = {ID_W{1'b0}};
    id_avail = 1'b0;
    for (ie = ID_N - 1; ie >= 0; ie = ie - 1) begin
      if (!id_busy_reg[ie]) begin
        id_pick  = ie[ID_W-1:0];
        id_avail = 1'b1;
      end
    end
  end

  // LINE READ STAGE
  reg read_busy_reg;  // a granted write between grant and AW/W push
  reg [TRK_W-1:0] read_trk_reg;
  reg [ID_W-1:0] read_id_reg;
  reg read_request_reg;
  reg read_beat_reg;
  reg line_ready_reg;
  reg [`MHN_DATA_W-1:0] line_data_reg[0:1];
  reg [`MHN_BE_W-1:0] line_be_reg[0:1];
  reg [`MHN_POISON_W-1:0] line_poison_reg[0:1];

  // COLLAPSE PROBE
  // One newer whole line at a time may cancel an older write that has not started.
  reg probe_valid_reg;
  reg [TRK_W-1:0] probe_trk_reg;
  reg probe_request_reg;
  reg probe_beat_reg;
  reg probe_whole_reg;
  reg probe_check_reg;

  // buffer read return tags
  reg return_probe_reg;
  reg return_beat_reg;

  // AW AND W QUEUES
  reg [ID_W-1:0] aw_queue_id_reg[0:1];
  reg [`MHN_LINE_W-1:0] aw_queue_line_reg[0:1];
  reg aw_queue_read_ptr_reg;
  reg aw_queue_write_ptr_reg;
  reg [1:0] aw_queue_count_reg;
  reg [W_BEAT_W-1:0] w_queue_reg[0:W_QUEUE_N-1];
  reg [W_QUEUE_W-1:0] w_queue_read_ptr_reg;
  reg [W_QUEUE_W-1:0] w_queue_write_ptr_reg;
  reg [W_QUEUE_W:0] w_queue_count_reg;
  reg [1:0] aw_ahead_reg;  // lines whose AW went out before their last W beat

  // B CHANNEL
  reg bready_reg;
  wire b_fire = m_axi_bvalid && m_axi_bready;
  wire [TRK_W-1:0] b_trk = id_trk_reg[m_axi_bid];
  wire b_live = b_fire && id_busy_reg[m_axi_bid] && !id_fault_reg[m_axi_bid];
  wire [1:0] b_resp_error = map_bresp(m_axi_bresp);
  wire b_error = b_live && (b_resp_error != `MHN_ERR_OK);
  wire b_rewrite = b_error && !rewrite_reg[b_trk];
  wire b_finish = b_live && !b_rewrite;

  // DONE PORT
  // B completions take the done port first; a skipped write and a cancel wait for it.
  // A poisoned line (posted so, or rewritten after an error) sets every strobe and WUSER bit.
  wire write_poison_all = poison_all_reg[read_trk_reg] || rewrite_reg[read_trk_reg];
  wire skip_line = line_ready_reg && !write_poison_all &&
      ((line_be_reg[0] | line_be_reg[1]) == {`MHN_BE_W{1'b0}});
  wire skip_go = skip_line && !b_finish;
  wire push_go = line_ready_reg && !skip_line;

  wire [TRK_W-1:0] probe_older = older_reg[probe_trk_reg];
  wire probe_cancel_ok = probe_check_reg && probe_whole_reg && posted_reg[probe_trk_reg] &&
      (write_state_reg[probe_trk_reg] == ST_WAIT) && older_valid_reg[probe_trk_reg] && posted_reg[probe_older] &&
      (write_state_reg[probe_older] == ST_WAIT) && !owes_resp_reg[probe_older] && !rewrite_reg[probe_older];
  wire cancel_go = probe_cancel_ok && !b_finish && !skip_go;
  wire probe_end = probe_check_reg && (!probe_cancel_ok || cancel_go);

  wire remove_valid = b_finish || skip_go || cancel_go;
  wire [TRK_W-1:0] remove_trk = b_finish ? b_trk : (skip_go ? read_trk_reg : probe_older);

  // GRANT
  // The predecessor under a collapse check is held back so the check sees it unstarted.
  reg [TRK_N-1:0] eligible;
  always @(*) begin
    for (ig = 0; ig < TRK_N; ig = ig + 1) begin
      eligible[ig] = posted_reg[ig] && (write_state_reg[ig] == ST_WAIT) && !older_valid_reg[ig] &&
          !(probe_check_reg && (probe_older == ig[TRK_W-1:0]));
    end
  end

  wire             grant_any;
  wire [TRK_N-1:0] grant_onehot;
  wire [TRK_W-1:0] grant_index;
  wire             grant_go;

  mhn_rr_arbiter #(
      .N(TRK_N),
      .W(TRK_W)
  ) u_grant_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (eligible),
      .take       (grant_go),
      .grant_valid(grant_any),
      .grant      (grant_onehot),
      .grant_index(grant_index)
  );

  wire queue_room = (aw_queue_count_reg <= 2'd1) && (w_queue_count_reg <= 3'd2);
  assign grant_go = grant_any && !read_busy_reg && id_avail && queue_room && !trk_mw_valid;

  // LINE ADDRESSES
  // Written on post and read on grant, so a grant waits in a cycle with a post.
  wire                   address_read = grant_go;
  wire [`MHN_LINE_W-1:0] address_rdata;
  reg                    address_return_reg;
  reg  [`MHN_LINE_W-1:0] read_line_reg;

  mhn_ram_sp #(
      .WIDTH (`MHN_LINE_W),
      .DEPTH (TRK_N),
      .ADDR_W(TRK_W)
  ) u_address_table (
      .clk  (clk),
      .en   (trk_mw_valid || address_read),
      .we   (trk_mw_valid),
      .addr (trk_mw_valid ? trk_mw_trk : grant_index),
      .wdata(trk_mw_addr),
      .rdata(address_rdata)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      address_return_reg <= 1'b0;
    end else begin
      address_return_reg <= address_read;
    end
  end

  always @(posedge clk) begin
    if (address_return_reg) begin
      read_line_reg <= address_rdata;
    end
  end

  // BUFFER READS
  // A refused probe read keeps the port until it is taken, so a write read
  // arriving meanwhile cannot change the request under the buffer.
  reg  probe_hold_reg;
  wire buffer_read_line = read_request_reg && !probe_hold_reg;
  wire buffer_read_probe = probe_request_reg && (probe_hold_reg || !read_request_reg);
  assign mi_brd_valid = buffer_read_line || buffer_read_probe;
  assign mi_brd_line  = buffer_read_line ? read_trk_reg : probe_trk_reg;
  assign mi_brd_beat  = buffer_read_line ? read_beat_reg : probe_beat_reg;
  wire buffer_read_fire = mi_brd_valid && db_brd_ready;

  // POST
  wire post_older_removed = newest_hit && remove_valid && (remove_trk == newest_index);
  wire post_older_valid = newest_hit && (post_older_removed ? older_valid_reg[newest_index] : 1'b1);
  wire [TRK_W-1:0] post_older = post_older_removed ? older_reg[newest_index] : newest_index;
  wire post_probe = trk_mw_valid && newest_hit && !post_older_removed &&
      (write_state_reg[newest_index] == ST_WAIT) && !owes_resp_reg[newest_index] && !rewrite_reg[newest_index] &&
      !probe_valid_reg;

  // TABLE UPDATE
  wire removed_older_valid = older_valid_reg[remove_trk];
  wire [TRK_W-1:0] removed_older = older_reg[remove_trk];

  always @(posedge clk) begin
    if (!rst_n) begin
      posted_reg      <= {TRK_N{1'b0}};
      newest_reg      <= {TRK_N{1'b0}};
      older_valid_reg <= {TRK_N{1'b0}};
      rewrite_reg     <= {TRK_N{1'b0}};
      poison_all_reg  <= {TRK_N{1'b0}};
      owes_resp_reg   <= {TRK_N{1'b0}};
      for (it = 0; it < TRK_N; it = it + 1) begin
        write_state_reg[it] <= ST_WAIT;
        older_reg[it] <= {TRK_W{1'b0}};
        first_error_reg[it] <= `MHN_ERR_OK;
      end
    end else begin
      for (it = 0; it < TRK_N; it = it + 1) begin
        // successors of a removed entry inherit its predecessor
        if (remove_valid && posted_reg[it] && older_valid_reg[it] && (older_reg[it] == remove_trk)) begin
          older_valid_reg[it] <= removed_older_valid;
          older_reg[it]       <= removed_older;
        end
        if (remove_valid && (remove_trk == it[TRK_W-1:0])) begin
          posted_reg[it] <= 1'b0;
          newest_reg[it] <= 1'b0;
        end
        if (trk_mw_valid && newest_hit && (newest_index == it[TRK_W-1:0])) begin
          newest_reg[it] <= 1'b0;
        end
        if (grant_go && grant_onehot[it]) begin
          write_state_reg[it] <= ST_READ;
        end
        if (push_go && (read_trk_reg == it[TRK_W-1:0])) begin
          write_state_reg[it] <= ST_AXI;
        end
        if (b_rewrite && (b_trk == it[TRK_W-1:0])) begin
          write_state_reg[it]    <= ST_WAIT;
          rewrite_reg[it] <= 1'b1;
          first_error_reg[it]  <= b_resp_error;
        end
        if (trk_mw_valid && (trk_mw_trk == it[TRK_W-1:0])) begin
          posted_reg[it]      <= 1'b1;
          write_state_reg[it] <= ST_WAIT;
          poison_all_reg[it]  <= trk_mw_poison_all;
          owes_resp_reg[it]   <= trk_mw_owes_resp;
          older_valid_reg[it] <= post_older_valid;
          older_reg[it]       <= post_older;
          newest_reg[it]      <= 1'b1;
          rewrite_reg[it]     <= 1'b0;
          first_error_reg[it] <= `MHN_ERR_OK;
        end
      end
    end
  end

  // READ STAGE AND PROBE CONTROL
  always @(posedge clk) begin
    if (!rst_n) begin
      read_busy_reg     <= 1'b0;
      read_trk_reg      <= {TRK_W{1'b0}};
      read_id_reg       <= {ID_W{1'b0}};
      read_request_reg  <= 1'b0;
      read_beat_reg     <= 1'b0;
      line_ready_reg    <= 1'b0;
      probe_valid_reg   <= 1'b0;
      probe_trk_reg     <= {TRK_W{1'b0}};
      probe_request_reg <= 1'b0;
      probe_beat_reg    <= 1'b0;
      probe_whole_reg   <= 1'b0;
      probe_check_reg   <= 1'b0;
      return_probe_reg  <= 1'b0;
      return_beat_reg   <= 1'b0;
      probe_hold_reg    <= 1'b0;
    end else begin
      return_probe_reg <= buffer_read_probe;
      probe_hold_reg   <= buffer_read_probe && !db_brd_ready;
      return_beat_reg  <= mi_brd_beat;

      if (grant_go) begin
        read_busy_reg <= 1'b1;
        read_trk_reg <= grant_index;
        read_id_reg <= id_pick;
        read_request_reg <= 1'b1;
        read_beat_reg <= 1'b0;
      end else if (buffer_read_fire && buffer_read_line) begin
        read_beat_reg <= 1'b1;
        read_request_reg <= !read_beat_reg;
      end
      if (db_brd_rvalid && !return_probe_reg && return_beat_reg) begin
        line_ready_reg <= 1'b1;
      end else if (skip_go || push_go) begin
        line_ready_reg <= 1'b0;
        read_busy_reg  <= 1'b0;
      end

      if (post_probe) begin
        probe_valid_reg <= 1'b1;
        probe_trk_reg <= trk_mw_trk;
        probe_request_reg <= 1'b1;
        probe_beat_reg <= 1'b0;
        probe_whole_reg <= 1'b1;
      end else begin
        if (buffer_read_fire && buffer_read_probe) begin
          probe_beat_reg <= 1'b1;
          probe_request_reg <= !probe_beat_reg;
        end
        if (db_brd_rvalid && return_probe_reg) begin
          probe_whole_reg <= probe_whole_reg && (db_brd_be == {`MHN_BE_W{1'b1}});
          if (return_beat_reg) begin
            probe_check_reg <= 1'b1;
          end
        end
        if (probe_end) begin
          probe_check_reg <= 1'b0;
          probe_valid_reg <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (db_brd_rvalid && !return_probe_reg) begin
      line_data_reg[return_beat_reg]   <= db_brd_data;
      line_be_reg[return_beat_reg]     <= db_brd_be;
      line_poison_reg[return_beat_reg] <= db_brd_poison;
    end
  end

  // FAULT PICK
  // An error B keeps its write ID, and so its record, until the fault is taken.
  reg [ID_W-1:0] fault_pick;
  integer ip;
  always @(*) begin
    fault_pick = {ID_W{1'b0}};
    for (ip = ID_N - 1; ip >= 0; ip = ip - 1) begin
      if (id_fault_reg[ip]) begin
        fault_pick = ip[ID_W-1:0];
      end
    end
  end

  // WRITE ID STATE
  always @(posedge clk) begin
    if (!rst_n) begin
      id_busy_reg  <= {ID_N{1'b0}};
      id_fault_reg <= {ID_N{1'b0}};
      id_lost_reg  <= {ID_N{1'b0}};
    end else begin
      for (iw = 0; iw < ID_N; iw = iw + 1) begin
        if (grant_go && (id_pick == iw[ID_W-1:0])) begin
          id_busy_reg[iw] <= 1'b1;
        end else if (b_live && (m_axi_bid == iw[ID_W-1:0])) begin
          id_busy_reg[iw]  <= b_error;
          id_fault_reg[iw] <= b_error;
          id_lost_reg[iw]  <= !b_rewrite;
        end else if (skip_go && (read_id_reg == iw[ID_W-1:0])) begin
          id_busy_reg[iw] <= 1'b0;
        end else if (wr_flt_take && (fault_pick == iw[ID_W-1:0])) begin
          id_busy_reg[iw]  <= 1'b0;
          id_fault_reg[iw] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (grant_go) begin
      id_trk_reg[id_pick] <= grant_index;
    end
    if (push_go) begin
      id_line_reg[read_id_reg] <= read_line_reg;
    end
  end

  // AW AND W QUEUE UPDATE
  wire [`MHN_BE_W-1:0] wstrb0 = write_poison_all ? {`MHN_BE_W{1'b1}} : line_be_reg[0];
  wire [`MHN_BE_W-1:0] wstrb1 = write_poison_all ? {`MHN_BE_W{1'b1}} : line_be_reg[1];
  wire [`MHN_POISON_W-1:0] wuser0 = write_poison_all ? {`MHN_POISON_W{1'b1}} : line_poison_reg[0];
  wire [`MHN_POISON_W-1:0] wuser1 = write_poison_all ? {`MHN_POISON_W{1'b1}} : line_poison_reg[1];
  wire aw_fire = m_axi_awvalid && m_axi_awready;
  wire w_fire = m_axi_wvalid && m_axi_wready;
  wire [W_BEAT_W-1:0] w_queue_head = w_queue_reg[w_queue_read_ptr_reg];
  wire w_last_fire = w_fire && w_queue_head[0];

  always @(posedge clk) begin
    if (push_go) begin
      aw_queue_id_reg[aw_queue_write_ptr_reg]   <= read_id_reg;
      aw_queue_line_reg[aw_queue_write_ptr_reg] <= read_line_reg;
      w_queue_reg[w_queue_write_ptr_reg]        <= {line_data_reg[0], wstrb0, wuser0, 1'b0};
      w_queue_reg[w_queue_write_ptr_reg+1'b1]   <= {line_data_reg[1], wstrb1, wuser1, 1'b1};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_queue_read_ptr_reg  <= 1'b0;
      aw_queue_write_ptr_reg <= 1'b0;
      aw_queue_count_reg     <= 2'd0;
      w_queue_read_ptr_reg   <= {W_QUEUE_W{1'b0}};
      w_queue_write_ptr_reg  <= {W_QUEUE_W{1'b0}};
      w_queue_count_reg      <= {(W_QUEUE_W + 1) {1'b0}};
      aw_ahead_reg           <= 2'd0;
      bready_reg             <= 1'b0;
    end else begin
      bready_reg <= 1'b1;
      if (push_go) begin
        aw_queue_write_ptr_reg <= !aw_queue_write_ptr_reg;
        w_queue_write_ptr_reg  <= w_queue_write_ptr_reg + 2'd2;
      end
      if (aw_fire) begin
        aw_queue_read_ptr_reg <= !aw_queue_read_ptr_reg;
      end
      if (push_go && !aw_fire) begin
        aw_queue_count_reg <= aw_queue_count_reg + 1'b1;
      end else if (aw_fire && !push_go) begin
        aw_queue_count_reg <= aw_queue_count_reg - 1'b1;
      end
      if (w_fire) begin
        w_queue_read_ptr_reg <= w_queue_read_ptr_reg + 1'b1;
      end
      w_queue_count_reg <= w_queue_count_reg + (push_go ? 3'd2 : 3'd0) - (w_fire ? 3'd1 : 3'd0);
      if (aw_fire && !w_last_fire) begin
        aw_ahead_reg <= aw_ahead_reg + 1'b1;
      end else if (w_last_fire && !aw_fire) begin
        aw_ahead_reg <= aw_ahead_reg - 1'b1;
      end
    end
  end

  assign m_axi_awvalid = (aw_queue_count_reg != 2'd0);
  assign m_axi_awid    = aw_queue_id_reg[aw_queue_read_ptr_reg];
  assign m_axi_awaddr  = {aw_queue_line_reg[aw_queue_read_ptr_reg], 6'b000000};
  // W beats follow the AW of their line.
  assign m_axi_wvalid  = (w_queue_count_reg != {(W_QUEUE_W + 1) {1'b0}}) && (aw_ahead_reg != 2'd0);
  assign m_axi_wdata   = w_queue_head[W_BEAT_W-1-:`MHN_DATA_W];
  assign m_axi_wstrb   = w_queue_head[`MHN_POISON_W+1+:`MHN_BE_W];
  assign m_axi_wuser   = w_queue_head[1+:`MHN_POISON_W];
  assign m_axi_wlast   = w_queue_head[0];
  assign m_axi_bready  = bready_reg;

  // DONE AND FAULTS
  reg done_valid_reg;
  reg [TRK_W-1:0] done_trk_reg;
  reg [1:0] done_err_reg;
  reg done_cancel_reg;
  reg [`MHN_FLT_W-1:0] fault_record;

  // A finished rewrite reports the error of the first attempt, since that data was lost.
  wire [           1:0] b_done_error = rewrite_reg[b_trk] ? (b_error ? b_resp_error : first_error_reg[b_trk]) : b_resp_error;

  always @(posedge clk) begin
    if (!rst_n) begin
      done_valid_reg  <= 1'b0;
      done_trk_reg    <= {TRK_W{1'b0}};
      done_err_reg    <= `MHN_ERR_OK;
      done_cancel_reg <= 1'b0;
    end else begin
      done_valid_reg <= remove_valid;
      done_trk_reg <= remove_trk;
      done_err_reg    <= b_finish ? b_done_error : `MHN_ERR_OK;
      done_cancel_reg <= cancel_go && !b_finish && !skip_go;
    end
  end

  always @(*) begin
    fault_record = {`MHN_FLT_W{1'b0}};
    fault_record[`MHN_FLT_CLASS] = id_lost_reg[fault_pick] ? `MHN_FC_AXI_WR_LOST : `MHN_FC_AXI_WR_ERR;
    fault_record[`MHN_FLT_ADDR] = {id_line_reg[fault_pick], 6'b000000};
    fault_record[`MHN_FLT_TRK] = id_trk_reg[fault_pick];
    fault_record[`MHN_FLT_TRKV] = 1'b1;
  end

  assign mi_mw_done_valid     = done_valid_reg;
  assign mi_mw_done_trk       = done_trk_reg;
  assign mi_mw_done_err       = done_err_reg;
  assign mi_mw_done_cancelled = done_cancel_reg;
  assign wr_flt_valid         = (id_fault_reg != {ID_N{1'b0}});
  assign wr_flt               = fault_record;

endmodule
