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
    input  wire [`MHN_REQ_OP_W-1:0] trk_mw_opcode,         // a cycle after trk_mw_valid
    input  wire [   `MHN_TXN_W-1:0] trk_mw_txn,            // a cycle after trk_mw_valid
    output wire                     mi_mw_done_valid,
    output wire [   `MHN_TRK_W-1:0] mi_mw_done_trk,
    output wire [              1:0] mi_mw_done_err,
    output wire                     mi_mw_done_cancelled,
    output wire [   `MHN_TRK_N-1:0] mi_mw_rewrite,
    output wire                     mi_mw_error_valid,
    output wire [   `MHN_TRK_W-1:0] mi_mw_error_trk,
    output wire [              1:0] mi_mw_error_resp,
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
    output wire [   `MHN_FLT_W-1:0] wr_flt
);

  localparam integer TRK_N = `MHN_TRK_N;
  localparam integer TRK_W = `MHN_TRK_W;
  localparam integer ID_N = `MHN_AXI_ID_N;
  localparam integer ID_W = `MHN_AXI_ID_W;
  localparam integer BE_W = `MHN_BE_W;
  localparam integer CHUNK_N = `MHN_POISON_W;  // 64-bit chunks a beat
  localparam integer W_QUEUE_N = 4;  // W beats, two lines
  localparam integer W_QUEUE_W = 2;
  localparam integer W_BEAT_W = `MHN_DATA_W + `MHN_BE_W + `MHN_POISON_W + 1;
  localparam integer REQUEST_W = `MHN_REQ_OP_W + `MHN_TXN_W;
  localparam [1:0] AXI_SLVERR = 2'b10;
  localparam [1:0] AXI_DECERR = 2'b11;

  // entry states
  localparam [1:0] ST_WAIT = 2'd0;  // posted, not started
  localparam [1:0] ST_READ = 2'd1;  // reading the line for AW and W
  localparam [1:0] ST_AXI = 2'd2;  // AW issued, waiting for B
  localparam [1:0] ST_MERGED = 2'd3;  // taken over by a newer write of the line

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

  // POST STAGE
  // A post is taken into the table one cycle after the tracker picks it.
  // The pick, the record read and the address compare of the tracker then
  // end here in flops instead of running on into the collapse below. The
  // tracker counts the write as outstanding from its pick, so no read of
  // the line passes it in the extra cycle. The compare stays valid, because
  // a posted write keeps its tracker entry and its address until it is done.
  reg                   post_valid_reg;
  reg [      TRK_W-1:0] post_trk_reg;
  reg [`MHN_LINE_W-1:0] post_addr_reg;
  reg                   post_poison_all_reg;
  reg                   post_owes_resp_reg;
  reg [      TRK_N-1:0] post_match_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      post_valid_reg <= 1'b0;
    end else begin
      post_valid_reg <= trk_mw_valid;
    end
  end

  always @(posedge clk) begin
    if (trk_mw_valid) begin
      post_trk_reg        <= trk_mw_trk;
      post_addr_reg       <= trk_mw_addr;
      post_poison_all_reg <= trk_mw_poison_all;
      post_owes_resp_reg  <= trk_mw_owes_resp;
      post_match_reg      <= trk_mw_match;
    end
  end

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
  reg     [TRK_N-1:0] merged_valid_reg;  // has taken over an older write of the line
  reg     [TRK_W-1:0] merged_reg                                                     [0:TRK_N-1];

  // NEWEST WRITE OF THE POSTED LINE
  // The tracker compares the posted address with every entry, and a posted
  // write keeps its tracker entry until it is done, so only entries of this
  // table can match among the posted ones.
  wire    [TRK_N-1:0] newest_match = posted_reg & newest_reg & post_match_reg;
  wire                newest_hit = |newest_match;
  reg     [TRK_W-1:0] newest_index;
  integer             i;
  integer             ie;
  integer             ig;
  integer             it;
  integer             iw;
  integer             ib;
  integer             ic;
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
  reg [      TRK_W-1:0] id_trk_reg    [0:ID_N-1];
  reg [`MHN_LINE_W-1:0] id_line_reg   [0:ID_N-1];
  reg [  REQUEST_W-1:0] id_request_reg[0:ID_N-1];  // request opcode and TxnID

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
  // A granted write reads its own line, then every older line it took over,
  // newest first, and merges them into one AXI write.
  reg read_busy_reg;  // a granted write between grant and AW/W push
  reg [TRK_W-1:0] read_trk_reg;
  reg [ID_W-1:0] read_id_reg;
  reg walk_request_reg;
  reg [TRK_W-1:0] walk_line_reg;
  reg walk_beat_reg;
  reg walk_more_valid_reg;  // an older line follows the one being read
  reg [TRK_W-1:0] walk_more_reg;
  reg line_ready_reg;
  reg [`MHN_DATA_W-1:0] line_data_reg[0:1];
  reg [BE_W-1:0] line_be_reg[0:1];
  reg [CHUNK_N-1:0] line_poison_reg[0:1];
  reg [CHUNK_N-1:0] chunk_settled_reg[0:1];  // a newer line wrote the whole chunk

  // buffer read return tags
  reg [TRK_W-1:0] return_line_reg;
  reg return_beat_reg;
  reg return_last_reg;  // second beat of the last line of the write
  reg return_member_reg;  // a line taken over, cancelled once read

  // cancel of a line taken over
  reg cancel_pending_reg;
  reg [TRK_W-1:0] cancel_trk_reg;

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
  wire b_live = b_fire && id_busy_reg[m_axi_bid];
  wire [1:0] b_resp_error = map_bresp(m_axi_bresp);
  wire b_error = b_live && (b_resp_error != `MHN_ERR_OK);
  wire b_rewrite = b_error && !rewrite_reg[b_trk];
  wire b_finish = b_live && !b_rewrite;

  // DONE PORT
  // B completions take the done port first; a skipped write and a cancel wait for it.
  // A rewritten line sets every strobe and WUSER bit.
  wire write_poison_all = rewrite_reg[read_trk_reg];
  wire skip_line = line_ready_reg && !write_poison_all &&
      ((line_be_reg[0] | line_be_reg[1]) == {BE_W{1'b0}});
  wire skip_go = skip_line && !b_finish && !cancel_pending_reg;
  wire push_go = line_ready_reg && !skip_line;
  wire cancel_go = cancel_pending_reg && !b_finish;

  wire remove_valid = b_finish || skip_go || cancel_go;
  wire [TRK_W-1:0] remove_trk = b_finish ? b_trk : (skip_go ? read_trk_reg : cancel_trk_reg);

  // GRANT
  reg [TRK_N-1:0] eligible;
  always @(*) begin
    for (ig = 0; ig < TRK_N; ig = ig + 1) begin
      eligible[ig] = posted_reg[ig] && (write_state_reg[ig] == ST_WAIT) && !older_valid_reg[ig];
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

  // A post takes the address RAM, and a cancel still waiting for the done
  // port holds the next write back so that cancels never queue.
  wire queue_room = (aw_queue_count_reg <= 2'd1) && (w_queue_count_reg <= 3'd2);
  assign grant_go = grant_any && !read_busy_reg && id_avail && queue_room && !post_valid_reg &&
      !cancel_pending_reg;

  // LINE ADDRESSES
  // Written on post and read on grant, so a grant waits in a cycle with a post.
  wire                   address_read = grant_go;
  wire [`MHN_LINE_W-1:0] address_rdata;
  wire [  REQUEST_W-1:0] request_rdata;
  reg                    address_return_reg;
  reg  [`MHN_LINE_W-1:0] read_line_reg;
  reg  [  REQUEST_W-1:0] read_request_reg;

  // The 42-bit line address and the request's opcode and TxnID share a 128x64 macro.
  localparam integer ADDRESS_PAD_W = 64 - `MHN_LINE_W - REQUEST_W;

  /* verilator lint_off UNUSEDSIGNAL */  // the pad bits read back as written zeros
  wire [63:0] address_word;
  /* verilator lint_on UNUSEDSIGNAL */

  mhn_ram_128x64 u_address_table (
      .clk  (clk),
      .en   (post_valid_reg || address_read),
      .we   (post_valid_reg),
      .addr (post_valid_reg ? post_trk_reg : grant_index),
      .wdata({{ADDRESS_PAD_W{1'b0}}, trk_mw_opcode, trk_mw_txn, post_addr_reg}),
      .rdata(address_word)
  );

  assign address_rdata = address_word[`MHN_LINE_W-1:0];
  assign request_rdata = address_word[`MHN_LINE_W+:REQUEST_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      address_return_reg <= 1'b0;
    end else begin
      address_return_reg <= address_read;
    end
  end

  always @(posedge clk) begin
    if (address_return_reg) begin
      read_line_reg    <= address_rdata;
      read_request_reg <= request_rdata;
    end
  end

  // BUFFER READS
  // The last beat of a line waits while a cancel waits, so the next line
  // taken over cannot finish before the done port has sent the last one. A
  // cancel is only ever set before that beat is first offered, so no offered
  // read is withdrawn.
  assign mi_brd_valid = walk_request_reg && !(walk_beat_reg && cancel_pending_reg);
  assign mi_brd_line  = walk_line_reg;
  assign mi_brd_beat  = walk_beat_reg;
  wire buffer_read_fire = mi_brd_valid && db_brd_ready;

  wire walk_next_valid = merged_valid_reg[walk_more_reg];
  wire [TRK_W-1:0] walk_next = merged_reg[walk_more_reg];

  // POST AND COLLAPSE
  // A new post takes over the newest write of its line while that write waits
  // for its grant, owes no response and is no rewrite. No grant happens in a
  // post cycle, so the write taken over cannot start in the same cycle, and
  // a waiting write is never removed in the cycle it is taken over.
  wire post_merge = post_valid_reg && newest_hit && (write_state_reg[newest_index] == ST_WAIT) &&
      !owes_resp_reg[newest_index] && !rewrite_reg[newest_index];
  wire link_valid = post_merge ? older_valid_reg[newest_index] : newest_hit;
  wire [TRK_W-1:0] link = post_merge ? older_reg[newest_index] : newest_index;
  wire link_removed = link_valid && remove_valid && (remove_trk == link);

  // TABLE UPDATE
  wire removed_older_valid = older_valid_reg[remove_trk];
  wire [TRK_W-1:0] removed_older = older_reg[remove_trk];
  wire post_older_valid = link_removed ? removed_older_valid : link_valid;
  wire [TRK_W-1:0] post_older = link_removed ? removed_older : link;

  always @(posedge clk) begin
    if (!rst_n) begin
      posted_reg       <= {TRK_N{1'b0}};
      newest_reg       <= {TRK_N{1'b0}};
      older_valid_reg  <= {TRK_N{1'b0}};
      rewrite_reg      <= {TRK_N{1'b0}};
      poison_all_reg   <= {TRK_N{1'b0}};
      owes_resp_reg    <= {TRK_N{1'b0}};
      merged_valid_reg <= {TRK_N{1'b0}};
      for (it = 0; it < TRK_N; it = it + 1) begin
        write_state_reg[it] <= ST_WAIT;
        older_reg[it]       <= {TRK_W{1'b0}};
        first_error_reg[it] <= `MHN_ERR_OK;
        merged_reg[it]      <= {TRK_W{1'b0}};
      end
    end else begin
      for (it = 0; it < TRK_N; it = it + 1) begin
        // successors of a removed entry inherit its predecessor
        if (remove_valid && posted_reg[it] && older_valid_reg[it] &&
            (older_reg[it] == remove_trk)) begin
          older_valid_reg[it] <= removed_older_valid;
          older_reg[it]       <= removed_older;
        end
        if (remove_valid && (remove_trk == it[TRK_W-1:0])) begin
          posted_reg[it]       <= 1'b0;
          newest_reg[it]       <= 1'b0;
          merged_valid_reg[it] <= 1'b0;
        end
        if (post_valid_reg && newest_match[it]) begin
          newest_reg[it] <= 1'b0;
          if (post_merge) begin
            write_state_reg[it] <= ST_MERGED;
          end
        end
        if (grant_go && grant_onehot[it]) begin
          write_state_reg[it] <= ST_READ;
        end
        if ((push_go || skip_go) && (read_trk_reg == it[TRK_W-1:0])) begin
          merged_valid_reg[it] <= 1'b0;
        end
        if (push_go && (read_trk_reg == it[TRK_W-1:0])) begin
          write_state_reg[it] <= ST_AXI;
        end
        if (b_rewrite && (b_trk == it[TRK_W-1:0])) begin
          write_state_reg[it] <= ST_WAIT;
          rewrite_reg[it]     <= 1'b1;
          first_error_reg[it] <= b_resp_error;
        end
        if (post_valid_reg && (post_trk_reg == it[TRK_W-1:0])) begin
          posted_reg[it]       <= 1'b1;
          write_state_reg[it]  <= ST_WAIT;
          poison_all_reg[it]   <= post_poison_all_reg;
          owes_resp_reg[it]    <= post_owes_resp_reg;
          older_valid_reg[it]  <= post_older_valid;
          older_reg[it]        <= post_older;
          newest_reg[it]       <= 1'b1;
          rewrite_reg[it]      <= 1'b0;
          first_error_reg[it]  <= `MHN_ERR_OK;
          merged_valid_reg[it] <= post_merge;
          merged_reg[it]       <= newest_index;
        end
      end
    end
  end

  // READ STAGE CONTROL
  wire return_fire = db_brd_rvalid;
  wire return_poison_all = poison_all_reg[return_line_reg];

  always @(posedge clk) begin
    if (!rst_n) begin
      read_busy_reg       <= 1'b0;
      read_trk_reg        <= {TRK_W{1'b0}};
      read_id_reg         <= {ID_W{1'b0}};
      walk_request_reg    <= 1'b0;
      walk_line_reg       <= {TRK_W{1'b0}};
      walk_beat_reg       <= 1'b0;
      walk_more_valid_reg <= 1'b0;
      walk_more_reg       <= {TRK_W{1'b0}};
      line_ready_reg      <= 1'b0;
      return_line_reg     <= {TRK_W{1'b0}};
      return_beat_reg     <= 1'b0;
      return_last_reg     <= 1'b0;
      return_member_reg   <= 1'b0;
      cancel_pending_reg  <= 1'b0;
      cancel_trk_reg      <= {TRK_W{1'b0}};
    end else begin
      if (buffer_read_fire) begin
        return_line_reg   <= walk_line_reg;
        return_beat_reg   <= walk_beat_reg;
        return_last_reg   <= walk_beat_reg && !walk_more_valid_reg;
        return_member_reg <= walk_beat_reg && (walk_line_reg != read_trk_reg);
      end

      if (grant_go) begin
        read_busy_reg       <= 1'b1;
        read_trk_reg        <= grant_index;
        read_id_reg         <= id_pick;
        walk_request_reg    <= 1'b1;
        walk_line_reg       <= grant_index;
        walk_beat_reg       <= 1'b0;
        walk_more_valid_reg <= merged_valid_reg[grant_index];
        walk_more_reg       <= merged_reg[grant_index];
      end else if (buffer_read_fire) begin
        if (!walk_beat_reg) begin
          walk_beat_reg <= 1'b1;
        end else if (walk_more_valid_reg) begin
          walk_line_reg       <= walk_more_reg;
          walk_beat_reg       <= 1'b0;
          walk_more_valid_reg <= walk_next_valid;
          walk_more_reg       <= walk_next;
        end else begin
          walk_request_reg <= 1'b0;
        end
      end

      if (return_fire && return_member_reg) begin
        cancel_pending_reg <= 1'b1;
        cancel_trk_reg     <= return_line_reg;
      end else if (cancel_go) begin
        cancel_pending_reg <= 1'b0;
      end

      if (return_fire && return_last_reg) begin
        line_ready_reg <= 1'b1;
      end else if (skip_go || push_go) begin
        line_ready_reg <= 1'b0;
        read_busy_reg  <= 1'b0;
      end
    end
  end

  // LINE MERGE
  // Lines arrive newest first. A byte keeps the first valid value it gets. A
  // chunk ORs the poison of every line that writes into it until a line
  // writes it whole, which is the memory rule applied in posting order.
  reg [BE_W-1:0] return_be;
  reg [CHUNK_N-1:0] return_poison;
  reg [`MHN_DATA_W-1:0] merge_data;
  reg [CHUNK_N-1:0] merge_poison;
  reg [CHUNK_N-1:0] merge_settled;
  wire [BE_W-1:0] have_be = line_be_reg[return_beat_reg];
  wire [CHUNK_N-1:0] have_poison = line_poison_reg[return_beat_reg];
  wire [CHUNK_N-1:0] have_settled = chunk_settled_reg[return_beat_reg];
  wire [`MHN_DATA_W-1:0] have_data = line_data_reg[return_beat_reg];

  always @(*) begin
    return_be     = return_poison_all ? {BE_W{1'b1}} : db_brd_be;
    return_poison = return_poison_all ? {CHUNK_N{1'b1}} : db_brd_poison;
    for (ib = 0; ib < BE_W; ib = ib + 1) begin
      merge_data[ib*8+:8] = have_be[ib] ? have_data[ib*8+:8] : db_brd_data[ib*8+:8];
    end
    for (ic = 0; ic < CHUNK_N; ic = ic + 1) begin
      merge_poison[ic] = have_poison[ic] ||
          (!have_settled[ic] && |return_be[ic*8+:8] && return_poison[ic]);
      merge_settled[ic] = have_settled[ic] || &return_be[ic*8+:8];
    end
  end

  always @(posedge clk) begin
    if (grant_go) begin
      line_be_reg[0]       <= {BE_W{1'b0}};
      line_be_reg[1]       <= {BE_W{1'b0}};
      line_poison_reg[0]   <= {CHUNK_N{1'b0}};
      line_poison_reg[1]   <= {CHUNK_N{1'b0}};
      chunk_settled_reg[0] <= {CHUNK_N{1'b0}};
      chunk_settled_reg[1] <= {CHUNK_N{1'b0}};
    end else if (return_fire) begin
      line_data_reg[return_beat_reg]     <= merge_data;
      line_be_reg[return_beat_reg]       <= have_be | return_be;
      line_poison_reg[return_beat_reg]   <= merge_poison;
      chunk_settled_reg[return_beat_reg] <= merge_settled;
    end
  end

  // WRITE ID STATE
  always @(posedge clk) begin
    if (!rst_n) begin
      id_busy_reg <= {ID_N{1'b0}};
    end else begin
      for (iw = 0; iw < ID_N; iw = iw + 1) begin
        if (grant_go && (id_pick == iw[ID_W-1:0])) begin
          id_busy_reg[iw] <= 1'b1;
        end else if (b_live && (m_axi_bid == iw[ID_W-1:0])) begin
          id_busy_reg[iw] <= 1'b0;
        end else if (skip_go && (read_id_reg == iw[ID_W-1:0])) begin
          id_busy_reg[iw] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (grant_go) begin
      id_trk_reg[id_pick] <= grant_index;
    end
    if (push_go) begin
      id_line_reg[read_id_reg]    <= read_line_reg;
      id_request_reg[read_id_reg] <= read_request_reg;
    end
  end

  // AW AND W QUEUE UPDATE
  wire [BE_W-1:0] wstrb0 = write_poison_all ? {BE_W{1'b1}} : line_be_reg[0];
  wire [BE_W-1:0] wstrb1 = write_poison_all ? {BE_W{1'b1}} : line_be_reg[1];
  wire [CHUNK_N-1:0] wuser0 = write_poison_all ? {CHUNK_N{1'b1}} : line_poison_reg[0];
  wire [CHUNK_N-1:0] wuser1 = write_poison_all ? {CHUNK_N{1'b1}} : line_poison_reg[1];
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
  reg fault_valid_reg;
  reg [`MHN_FLT_W-1:0] fault_record_reg;
  reg [`MHN_FLT_W-1:0] fault_record;

  // A finished rewrite reports the error of the first attempt, since that data
  // was lost, or the stronger of both errors when the rewrite fails too, so
  // that NDERR wins for a persist waiting on the line.
  wire [1:0] first_error = first_error_reg[b_trk];
  wire rewrite_nderr = (first_error == `MHN_ERR_NDERR) || (b_error && (b_resp_error == `MHN_ERR_NDERR));
  wire [1:0] rewrite_error = rewrite_nderr ? `MHN_ERR_NDERR : first_error;
  wire [1:0] b_done_error = rewrite_reg[b_trk] ? rewrite_error : b_resp_error;

  always @(posedge clk) begin
    if (!rst_n) begin
      done_valid_reg  <= 1'b0;
      fault_valid_reg <= 1'b0;
      done_trk_reg    <= {TRK_W{1'b0}};
      done_err_reg    <= `MHN_ERR_OK;
      done_cancel_reg <= 1'b0;
    end else begin
      done_valid_reg  <= remove_valid;
      fault_valid_reg <= b_error;
      done_trk_reg    <= remove_trk;
      done_err_reg    <= b_finish ? b_done_error : `MHN_ERR_OK;
      done_cancel_reg <= cancel_go && !b_finish && !skip_go;
    end
  end

  // The ID is free at its B; the fault leaves as a record of its own.
  wire [REQUEST_W-1:0] b_request = id_request_reg[m_axi_bid];

  always @(*) begin
    fault_record                  = {`MHN_FLT_W{1'b0}};
    fault_record[`MHN_FLT_CLASS]  = b_rewrite ? `MHN_FC_AXI_WR_ERR : `MHN_FC_AXI_WR_LOST;
    fault_record[`MHN_FLT_TXN]    = b_request[`MHN_TXN_W-1:0];
    fault_record[`MHN_FLT_OPCODE] = b_request[REQUEST_W-1-:`MHN_REQ_OP_W];
    fault_record[`MHN_FLT_ADDR]   = {id_line_reg[m_axi_bid], 6'b000000};
    fault_record[`MHN_FLT_TRK]    = b_trk;
    fault_record[`MHN_FLT_TRKV]   = 1'b1;
  end

  always @(posedge clk) begin
    if (b_error) begin
      fault_record_reg <= fault_record;
    end
  end

  assign mi_mw_done_valid     = done_valid_reg;
  assign mi_mw_done_trk       = done_trk_reg;
  assign mi_mw_done_err       = done_err_reg;
  assign mi_mw_done_cancelled = done_cancel_reg;
  assign mi_mw_rewrite        = posted_reg & rewrite_reg;
  // The first failing B of a write in its own cycle, before mi_mw_rewrite
  // shows it.
  assign mi_mw_error_valid    = b_rewrite;
  assign mi_mw_error_trk      = b_trk;
  assign mi_mw_error_resp     = b_resp_error;
  assign wr_flt_valid         = fault_valid_reg;
  assign wr_flt               = fault_record_reg;

endmodule
