// Memory interface: AXI4 master for line reads and posted line writes.

`include "mhn_defs.vh"

module mhn_mem_if (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire [   `MHN_NID_W-1:0] home_nid,
    // line reads
    input  wire                     trk_mr_valid,
    input  wire [   `MHN_TRK_W-1:0] trk_mr_trk,
    input  wire [  `MHN_LINE_W-1:0] trk_mr_addr,
    input  wire                     trk_mr_ct,
    input  wire [   `MHN_NID_W-1:0] trk_mr_tgt,
    input  wire [   `MHN_TXN_W-1:0] trk_mr_txn,
    input  wire [    `MHN_ST_W-1:0] trk_mr_resp,
    input  wire [`MHN_REQ_OP_W-1:0] trk_mr_opcode,
    input  wire [   `MHN_TXN_W-1:0] trk_mr_req_txn,
    output wire                     mi_mr_done_valid,
    output wire [   `MHN_TRK_W-1:0] mi_mr_done_trk,
    output wire [              1:0] mi_mr_done_err,
    output wire [              3:0] mi_mr_done_beat_err,
    output wire                     mi_mr_done_ct,
    output wire [              1:0] mi_mr_done_sent,
    // posted writes
    input  wire                     trk_mw_valid,
    input  wire [   `MHN_TRK_W-1:0] trk_mw_trk,
    input  wire [  `MHN_LINE_W-1:0] trk_mw_addr,
    input  wire                     trk_mw_poison_all,
    input  wire                     trk_mw_owes_resp,
    input  wire [   `MHN_TRK_N-1:0] trk_mw_match,
    input  wire [`MHN_REQ_OP_W-1:0] trk_mw_opcode,
    input  wire [   `MHN_TXN_W-1:0] trk_mw_txn,
    output wire                     mi_mw_done_valid,
    output wire [   `MHN_TRK_W-1:0] mi_mw_done_trk,
    output wire [              1:0] mi_mw_done_err,
    output wire                     mi_mw_done_cancelled,
    output wire [   `MHN_TRK_N-1:0] mi_mw_rewrite,
    output wire                     mi_mw_error_valid,
    output wire [   `MHN_TRK_W-1:0] mi_mw_error_trk,
    output wire [              1:0] mi_mw_error_resp,
    // cut-through
    output wire                     mi_ct_valid,
    output wire [   `MHN_DAT_W-1:0] mi_ct_flit,
    input  wire                     db_ct_ready,
    // buffer fills
    output wire                     mi_fill_valid,
    output wire [   `MHN_TRK_W-1:0] mi_fill_line,
    output wire                     mi_fill_beat,
    output wire [  `MHN_DATA_W-1:0] mi_fill_data,
    output wire [`MHN_POISON_W-1:0] mi_fill_poison,
    output wire                     mi_fill_err,
    output wire [`MHN_POISON_W-1:0] mi_fill_first_poison,
    // buffer reads
    output wire                     mi_brd_valid,
    input  wire                     db_brd_ready,
    output wire [   `MHN_TRK_W-1:0] mi_brd_line,
    output wire                     mi_brd_beat,
    input  wire                     db_brd_rvalid,
    input  wire [  `MHN_DATA_W-1:0] db_brd_data,
    input  wire [    `MHN_BE_W-1:0] db_brd_be,
    input  wire [`MHN_POISON_W-1:0] db_brd_poison,
    // AXI4 master
    output wire                     m_axi_awvalid,
    input  wire                     m_axi_awready,
    output wire [`MHN_AXI_ID_W-1:0] m_axi_awid,
    output wire [    `MHN_PA_W-1:0] m_axi_awaddr,
    output wire [              7:0] m_axi_awlen,
    output wire [              2:0] m_axi_awsize,
    output wire [              1:0] m_axi_awburst,
    output wire                     m_axi_awlock,
    output wire [              3:0] m_axi_awcache,
    output wire [              2:0] m_axi_awprot,
    output wire [              3:0] m_axi_awqos,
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
    output wire                     m_axi_arvalid,
    input  wire                     m_axi_arready,
    output wire [`MHN_AXI_ID_W-1:0] m_axi_arid,
    output wire [    `MHN_PA_W-1:0] m_axi_araddr,
    output wire [              7:0] m_axi_arlen,
    output wire [              2:0] m_axi_arsize,
    output wire [              1:0] m_axi_arburst,
    output wire                     m_axi_arlock,
    output wire [              3:0] m_axi_arcache,
    output wire [              2:0] m_axi_arprot,
    output wire [              3:0] m_axi_arqos,
    input  wire                     m_axi_rvalid,
    output wire                     m_axi_rready,
    input  wire [`MHN_AXI_ID_W-1:0] m_axi_rid,
    input  wire [  `MHN_DATA_W-1:0] m_axi_rdata,
    input  wire [              1:0] m_axi_rresp,
    /* verilator lint_off UNUSEDSIGNAL */  // the beat count ends a burst, RLAST is only checked
    input  wire                     m_axi_rlast,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [`MHN_POISON_W-1:0] m_axi_ruser,
    // faults
    output wire                     mi_flt_valid,
    output wire [   `MHN_FLT_W-1:0] mi_flt
);

  // FIXED BURST FORM
  // Every line is one INCR burst of two 32-byte beats.
  localparam [7:0] AXI_LEN = 8'd1;
  localparam [2:0] AXI_SIZE = 3'd5;
  localparam [1:0] AXI_BURST_INCR = 2'b01;
  localparam [3:0] AXI_CACHE = 4'b0010;  // normal, non-cacheable, non-bufferable
  localparam [2:0] AXI_PROT = 3'b000;  // data, secure, unprivileged
  localparam [3:0] AXI_QOS = 4'd0;

  assign m_axi_awlen   = AXI_LEN;
  assign m_axi_awsize  = AXI_SIZE;
  assign m_axi_awburst = AXI_BURST_INCR;
  assign m_axi_awlock  = 1'b0;
  assign m_axi_awcache = AXI_CACHE;
  assign m_axi_awprot  = AXI_PROT;
  assign m_axi_awqos   = AXI_QOS;
  assign m_axi_arlen   = AXI_LEN;
  assign m_axi_arsize  = AXI_SIZE;
  assign m_axi_arburst = AXI_BURST_INCR;
  assign m_axi_arlock  = 1'b0;
  assign m_axi_arcache = AXI_CACHE;
  assign m_axi_arprot  = AXI_PROT;
  assign m_axi_arqos   = AXI_QOS;

  wire                  rd_flt_valid;
  wire [`MHN_FLT_W-1:0] rd_flt;
  wire                  wr_flt_valid;
  wire [`MHN_FLT_W-1:0] wr_flt;


  // READ PATH
  mhn_mi_read u_read (
      .clk                 (clk),
      .rst_n               (rst_n),
      .home_nid            (home_nid),
      .trk_mr_valid        (trk_mr_valid),
      .trk_mr_trk          (trk_mr_trk),
      .trk_mr_addr         (trk_mr_addr),
      .trk_mr_ct           (trk_mr_ct),
      .trk_mr_tgt          (trk_mr_tgt),
      .trk_mr_txn          (trk_mr_txn),
      .trk_mr_resp         (trk_mr_resp),
      .trk_mr_opcode       (trk_mr_opcode),
      .trk_mr_req_txn      (trk_mr_req_txn),
      .mi_mr_done_valid    (mi_mr_done_valid),
      .mi_mr_done_trk      (mi_mr_done_trk),
      .mi_mr_done_err      (mi_mr_done_err),
      .mi_mr_done_beat_err (mi_mr_done_beat_err),
      .mi_mr_done_ct       (mi_mr_done_ct),
      .mi_mr_done_sent     (mi_mr_done_sent),
      .mi_ct_valid         (mi_ct_valid),
      .mi_ct_flit          (mi_ct_flit),
      .db_ct_ready         (db_ct_ready),
      .mi_fill_valid       (mi_fill_valid),
      .mi_fill_line        (mi_fill_line),
      .mi_fill_beat        (mi_fill_beat),
      .mi_fill_data        (mi_fill_data),
      .mi_fill_poison      (mi_fill_poison),
      .mi_fill_err         (mi_fill_err),
      .mi_fill_first_poison(mi_fill_first_poison),
      .m_axi_arvalid       (m_axi_arvalid),
      .m_axi_arready       (m_axi_arready),
      .m_axi_arid          (m_axi_arid),
      .m_axi_araddr        (m_axi_araddr),
      .m_axi_rvalid        (m_axi_rvalid),
      .m_axi_rready        (m_axi_rready),
      .m_axi_rid           (m_axi_rid),
      .m_axi_rdata         (m_axi_rdata),
      .m_axi_rresp         (m_axi_rresp),
      .m_axi_ruser         (m_axi_ruser),
      .rd_flt_valid        (rd_flt_valid),
      .rd_flt              (rd_flt)
  );

  // WRITE PATH
  mhn_mi_write u_write (
      .clk                 (clk),
      .rst_n               (rst_n),
      .trk_mw_valid        (trk_mw_valid),
      .trk_mw_trk          (trk_mw_trk),
      .trk_mw_addr         (trk_mw_addr),
      .trk_mw_poison_all   (trk_mw_poison_all),
      .trk_mw_owes_resp    (trk_mw_owes_resp),
      .trk_mw_match        (trk_mw_match),
      .trk_mw_opcode       (trk_mw_opcode),
      .trk_mw_txn          (trk_mw_txn),
      .mi_mw_done_valid    (mi_mw_done_valid),
      .mi_mw_done_trk      (mi_mw_done_trk),
      .mi_mw_done_err      (mi_mw_done_err),
      .mi_mw_done_cancelled(mi_mw_done_cancelled),
      .mi_mw_rewrite       (mi_mw_rewrite),
      .mi_mw_error_valid   (mi_mw_error_valid),
      .mi_mw_error_trk     (mi_mw_error_trk),
      .mi_mw_error_resp    (mi_mw_error_resp),
      .mi_brd_valid        (mi_brd_valid),
      .db_brd_ready        (db_brd_ready),
      .mi_brd_line         (mi_brd_line),
      .mi_brd_beat         (mi_brd_beat),
      .db_brd_rvalid       (db_brd_rvalid),
      .db_brd_data         (db_brd_data),
      .db_brd_be           (db_brd_be),
      .db_brd_poison       (db_brd_poison),
      .m_axi_awvalid       (m_axi_awvalid),
      .m_axi_awready       (m_axi_awready),
      .m_axi_awid          (m_axi_awid),
      .m_axi_awaddr        (m_axi_awaddr),
      .m_axi_wvalid        (m_axi_wvalid),
      .m_axi_wready        (m_axi_wready),
      .m_axi_wdata         (m_axi_wdata),
      .m_axi_wstrb         (m_axi_wstrb),
      .m_axi_wlast         (m_axi_wlast),
      .m_axi_wuser         (m_axi_wuser),
      .m_axi_bvalid        (m_axi_bvalid),
      .m_axi_bready        (m_axi_bready),
      .m_axi_bid           (m_axi_bid),
      .m_axi_bresp         (m_axi_bresp),
      .wr_flt_valid        (wr_flt_valid),
      .wr_flt              (wr_flt)
  );

  // FAULT OUTPUT
  // A read fault and a write fault can show in one cycle and the port takes
  // one record a cycle, so each class keeps its first waiting record and a
  // count. A later fault of a waiting class only adds to the count and leaves
  // as a copy of that record, the way a merged log record keeps its first
  // fault's fields. No record holds an AXI ID. The backlog stays below about
  // 70, because write responses need two W beats each and read faults come
  // once a burst, so the count never wraps.
  localparam integer CLASS_N = 3;  // AXI_RD_ERR, AXI_WR_ERR, AXI_WR_LOST
  localparam integer CLASS_W = 2;
  localparam integer COUNT_W = 8;

  wire wr_flt_lost = (wr_flt[`MHN_FLT_CLASS] == `MHN_FC_AXI_WR_LOST);
  wire [CLASS_N-1:0] fault_arrive = {
    wr_flt_valid && wr_flt_lost, wr_flt_valid && !wr_flt_lost, rd_flt_valid
  };
  wire [`MHN_FLT_W-1:0] arrive_record[0:CLASS_N-1];
  reg [COUNT_W-1:0] fault_count_reg[0:CLASS_N-1];
  reg [`MHN_FLT_W-1:0] fault_record_reg[0:CLASS_N-1];
  reg [CLASS_N-1:0] fault_waiting;
  wire fault_any;
  wire [CLASS_N-1:0] fault_send;
  wire [CLASS_W-1:0] fault_send_class;
  integer c;

  assign arrive_record[0] = rd_flt;
  assign arrive_record[1] = wr_flt;
  assign arrive_record[2] = wr_flt;

  always @(*) begin
    for (c = 0; c < CLASS_N; c = c + 1) begin
      fault_waiting[c] = (fault_count_reg[c] != {COUNT_W{1'b0}});
    end
  end

  mhn_rr_arbiter #(
      .N(CLASS_N),
      .W(CLASS_W)
  ) u_fault_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (fault_waiting),
      .take       (fault_any),
      .grant_valid(fault_any),
      .grant      (fault_send),
      .grant_index(fault_send_class)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      for (c = 0; c < CLASS_N; c = c + 1) begin
        fault_count_reg[c] <= {COUNT_W{1'b0}};
      end
    end else begin
      for (c = 0; c < CLASS_N; c = c + 1) begin
        fault_count_reg[c] <= fault_count_reg[c] + {{(COUNT_W - 1) {1'b0}}, fault_arrive[c]} -
            {{(COUNT_W - 1) {1'b0}}, fault_send[c]};
      end
    end
  end

  // A new fault takes the slot's fields when the slot is empty after this cycle's send.
  always @(posedge clk) begin
    for (c = 0; c < CLASS_N; c = c + 1) begin
      if (fault_arrive[c] && (!fault_waiting[c] ||
          (fault_send[c] && (fault_count_reg[c] == {{(COUNT_W - 1) {1'b0}}, 1'b1})))) begin
        fault_record_reg[c] <= arrive_record[c];
      end
    end
  end

  reg                  flt_valid_reg;
  reg [`MHN_FLT_W-1:0] flt_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      flt_valid_reg <= 1'b0;
    end else begin
      flt_valid_reg <= fault_any;
    end
  end

  always @(posedge clk) begin
    if (fault_any) begin
      flt_reg <= fault_record_reg[fault_send_class];
    end
  end

  assign mi_flt_valid = flt_valid_reg;
  assign mi_flt       = flt_reg;

endmodule
