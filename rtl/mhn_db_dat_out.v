// Data send queue, output staging and DAT output arbiter of the data buffer.

`include "mhn_defs.vh"

module mhn_db_dat_out (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire [   `MHN_NID_W-1:0] home_nid,
    // data sends
    input  wire                     trk_ds_valid,
    input  wire [   `MHN_TRK_W-1:0] trk_ds_trk,
    input  wire [   `MHN_TRK_W-1:0] trk_ds_line,
    input  wire [              1:0] trk_ds_beats,
    input  wire [   `MHN_NID_W-1:0] trk_ds_tgt,
    input  wire [   `MHN_TXN_W-1:0] trk_ds_txn,
    input  wire [`MHN_DAT_OP_W-1:0] trk_ds_opcode,
    input  wire [    `MHN_ST_W-1:0] trk_ds_resp,
    input  wire [              3:0] trk_ds_resp_err,
    output wire                     db_ds_done_valid,
    output wire [   `MHN_TRK_W-1:0] db_ds_done_trk,
    // buffer reads for sends
    output wire                     ds_rd_valid,
    output wire [   `MHN_TRK_W-1:0] ds_rd_line,
    output wire                     ds_rd_beat,
    input  wire                     ds_rd_go,
    input  wire                     ds_land_valid,
    input  wire [  `MHN_DATA_W-1:0] ds_land_data,
    input  wire [`MHN_POISON_W-1:0] ds_land_poison,
    // cut-through from the memory interface
    input  wire                     mi_ct_valid,
    input  wire [   `MHN_DAT_W-1:0] mi_ct_flit,
    output wire                     db_ct_ready,
    // DAT out
    output wire                     m_dat_flitv,
    output wire [   `MHN_DAT_W-1:0] m_dat_flit,
    input  wire                     m_dat_lcrdv
);

  localparam integer SEND_W = `MHN_TRK_W + 2 + `MHN_NID_W + `MHN_TXN_W + `MHN_DAT_OP_W +
      `MHN_ST_W + 4;
  localparam integer HDR_W = SEND_W - `MHN_TRK_W - 2;
  localparam integer TABLE_W = 64;
  localparam integer SQ_N = `MHN_TRK_N;
  localparam integer SQ_W = `MHN_TRK_W;
  localparam integer STAGE_N = 3;
  localparam integer STAGE_W = 2;
  localparam [STAGE_W-1:0] STAGE_LAST = 2'd2;
  localparam [2:0] AGE_LIMIT = 3'd4;  // credited cycles a buffered beat yields to cut-through
  localparam [`MHN_CRD_W-1:0] CRD_MAX = `MHN_OUT_CRD_MAX;

  // SEND RECORD
  // {line, beats, tgt, txn, opcode, resp, resp_err of beat 1 and beat 0}
  wire [SEND_W-1:0] ds_record = {
    trk_ds_line, trk_ds_beats, trk_ds_tgt, trk_ds_txn, trk_ds_opcode, trk_ds_resp, trk_ds_resp_err
  };

  // SEND TABLE AND ORDER QUEUE
  // One record per tracker index lives in the table; the queue keeps the arrival order.
  reg [SQ_W-1:0] sq_trk_reg[0:SQ_N-1];
  reg [SQ_W-1:0] sq_rd_ptr_reg;
  reg [SQ_W-1:0] sq_wr_ptr_reg;
  reg [SQ_W:0] sq_count_reg;
  reg [SQ_W-1:0] sq_rd_ptr_next;
  reg [SQ_W-1:0] sq_wr_ptr_next;
  reg [SQ_W:0] sq_count_next;

  reg fetch_pend_reg;
  reg [SQ_W-1:0] fetch_trk_reg;

  reg cur_valid_reg;
  reg [SQ_W-1:0] cur_trk_reg;
  reg [`MHN_TRK_W-1:0] cur_line_reg;
  reg [HDR_W-1:0] cur_hdr_reg;
  reg [1:0] cur_beats_reg;

  wire table_en;
  wire table_we;
  wire [SQ_W-1:0] table_addr;
  wire [SEND_W-1:0] table_rdata;

  wire [SQ_W-1:0] sq_head = sq_trk_reg[sq_rd_ptr_reg];
  wire sq_empty = (sq_count_reg == {(SQ_W + 1) {1'b0}});

  // current send and beat issue
  wire next_beat = ~cur_beats_reg[0];
  wire [1:0] beats_left = cur_beats_reg & ~(2'b01 << next_beat);
  wire cur_finishing = cur_valid_reg && ds_rd_go && (beats_left == 2'b00);
  wire cur_free = !cur_valid_reg || cur_finishing;

  wire fast_load = trk_ds_valid && sq_empty && !fetch_pend_reg && cur_free;
  wire push = trk_ds_valid && !fast_load;
  wire fetch = !sq_empty && !trk_ds_valid && !fetch_pend_reg && cur_free;

  assign table_en   = push || fetch;
  assign table_we   = push;
  assign table_addr = push ? trk_ds_trk : sq_head;

  /* verilator lint_off UNUSEDSIGNAL */  // bits above SEND_W of the macro row are padding
  wire [TABLE_W-1:0] table_rdata_wide;
  /* verilator lint_on UNUSEDSIGNAL */

  mhn_ram_128x64 u_send_table (
      .clk  (clk),
      .en   (table_en),
      .we   (table_we),
      .addr (table_addr),
      .wdata({{(TABLE_W - SEND_W) {1'b0}}, ds_record}),
      .rdata(table_rdata_wide)
  );

  assign table_rdata = table_rdata_wide[SEND_W-1:0];

  always @(*) begin
    sq_rd_ptr_next = sq_rd_ptr_reg;
    sq_wr_ptr_next = sq_wr_ptr_reg;
    sq_count_next  = sq_count_reg;
    if (push) begin
      sq_wr_ptr_next = sq_wr_ptr_reg + 1'b1;
    end
    if (fetch) begin
      sq_rd_ptr_next = sq_rd_ptr_reg + 1'b1;
    end
    if (push && !fetch) begin
      sq_count_next = sq_count_reg + 1'b1;
    end else if (fetch && !push) begin
      sq_count_next = sq_count_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (push) begin
      sq_trk_reg[sq_wr_ptr_reg] <= trk_ds_trk;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      sq_rd_ptr_reg  <= {SQ_W{1'b0}};
      sq_wr_ptr_reg  <= {SQ_W{1'b0}};
      sq_count_reg   <= {(SQ_W + 1) {1'b0}};
      fetch_pend_reg <= 1'b0;
      fetch_trk_reg  <= {SQ_W{1'b0}};
      cur_valid_reg  <= 1'b0;
      cur_trk_reg    <= {SQ_W{1'b0}};
      cur_line_reg   <= {`MHN_TRK_W{1'b0}};
      cur_hdr_reg    <= {HDR_W{1'b0}};
      cur_beats_reg  <= 2'b00;
    end else begin
      sq_rd_ptr_reg  <= sq_rd_ptr_next;
      sq_wr_ptr_reg  <= sq_wr_ptr_next;
      sq_count_reg   <= sq_count_next;
      fetch_pend_reg <= fetch;
      if (fetch) begin
        fetch_trk_reg <= sq_head;
      end
      if (fast_load) begin
        cur_valid_reg <= 1'b1;
        cur_trk_reg   <= trk_ds_trk;
        cur_line_reg  <= trk_ds_line;
        cur_hdr_reg   <= ds_record[HDR_W-1:0];
        cur_beats_reg <= trk_ds_beats;
      end else if (fetch_pend_reg) begin
        cur_valid_reg <= 1'b1;
        cur_trk_reg   <= fetch_trk_reg;
        cur_line_reg  <= table_rdata[SEND_W-1-:`MHN_TRK_W];
        cur_hdr_reg   <= table_rdata[HDR_W-1:0];
        cur_beats_reg <= table_rdata[SEND_W-1-`MHN_TRK_W-:2];
      end else if (cur_valid_reg && ds_rd_go) begin
        cur_beats_reg <= beats_left;
        cur_valid_reg <= (beats_left != 2'b00);
      end
    end
  end

  // BEAT IN FLIGHT
  reg             fl_valid_reg;
  reg             fl_beat_reg;
  reg             fl_last_reg;
  reg [ SQ_W-1:0] fl_trk_reg;
  reg [HDR_W-1:0] fl_rec_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      fl_valid_reg <= 1'b0;
    end else begin
      fl_valid_reg <= ds_rd_go;
    end
  end

  always @(posedge clk) begin
    if (ds_rd_go) begin
      fl_beat_reg <= next_beat;
      fl_last_reg <= (beats_left == 2'b00);
      fl_trk_reg  <= cur_trk_reg;
      fl_rec_reg  <= cur_hdr_reg;
    end
  end

  // landed beat as a DAT flit
  wire [   `MHN_NID_W-1:0] fl_tgt = fl_rec_reg[HDR_W-1-:`MHN_NID_W];
  wire [   `MHN_TXN_W-1:0] fl_txn = fl_rec_reg[`MHN_DAT_OP_W+`MHN_ST_W+4+:`MHN_TXN_W];
  wire [`MHN_DAT_OP_W-1:0] fl_opcode = fl_rec_reg[`MHN_ST_W+4+:`MHN_DAT_OP_W];
  wire [    `MHN_ST_W-1:0] fl_resp = fl_rec_reg[4+:`MHN_ST_W];
  wire [              1:0] fl_resp_err = fl_beat_reg ? fl_rec_reg[3:2] : fl_rec_reg[1:0];
  reg  [   `MHN_DAT_W-1:0] land_flit;

  always @(*) begin
    land_flit                   = {`MHN_DAT_W{1'b0}};
    land_flit[`MHN_DAT_TGT]     = fl_tgt;
    land_flit[`MHN_DAT_SRC]     = home_nid;
    land_flit[`MHN_DAT_TXN]     = fl_txn;
    land_flit[`MHN_DAT_OPCODE]  = fl_opcode;
    land_flit[`MHN_DAT_RESPERR] = fl_resp_err;
    land_flit[`MHN_DAT_RESP]    = fl_resp;
    land_flit[`MHN_DAT_HOMENID] = home_nid;
    land_flit[`MHN_DAT_DBID]    = {{(`MHN_TXN_W - `MHN_TRK_W) {1'b0}}, fl_trk_reg};
    land_flit[`MHN_DAT_DATAID]  = fl_beat_reg;
    land_flit[`MHN_DAT_BE]      = {`MHN_BE_W{1'b1}};
    land_flit[`MHN_DAT_DATA]    = ds_land_data;
    land_flit[`MHN_DAT_POISON]  = ds_land_poison;
  end

  // OUTPUT STAGING
  reg [`MHN_DAT_W-1:0] st_flit_reg[0:STAGE_N-1];
  reg st_last_reg[0:STAGE_N-1];
  reg [SQ_W-1:0] st_trk_reg[0:STAGE_N-1];
  reg [STAGE_W-1:0] st_rd_ptr_reg;
  reg [STAGE_W-1:0] st_wr_ptr_reg;
  reg [STAGE_W-1:0] st_count_reg;
  reg [2:0] st_wait_reg;

  wire st_head_valid = (st_count_reg != {STAGE_W{1'b0}});
  wire st_aged = st_head_valid && (st_wait_reg >= AGE_LIMIT);

  // A read is issued only when its beat is sure of a staging slot, whatever leaves this cycle.
  wire st_room = ({1'b0, st_count_reg} + {2'b00, fl_valid_reg}) <= 3'd2;
  assign ds_rd_valid = cur_valid_reg && st_room;
  assign ds_rd_line  = cur_line_reg;
  assign ds_rd_beat  = next_beat;

  // ARBITER AND OUTPUT CREDITS
  reg  [`MHN_CRD_W-1:0] crd_count_reg;
  reg                   out_valid_reg;
  reg  [`MHN_DAT_W-1:0] out_flit_reg;
  reg                   done_valid_reg;
  reg  [      SQ_W-1:0] done_trk_reg;

  wire                  crd_avail = (crd_count_reg != {`MHN_CRD_W{1'b0}});
  assign db_ct_ready = crd_avail && !st_aged;
  wire ct_go = mi_ct_valid && db_ct_ready;
  wire buf_go = st_head_valid && crd_avail && !ct_go;
  wire send = ct_go || buf_go;

  wire st_push = ds_land_valid && fl_valid_reg;

  always @(posedge clk) begin
    if (st_push) begin
      st_flit_reg[st_wr_ptr_reg] <= land_flit;
      st_last_reg[st_wr_ptr_reg] <= fl_last_reg;
      st_trk_reg[st_wr_ptr_reg]  <= fl_trk_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      st_rd_ptr_reg  <= {STAGE_W{1'b0}};
      st_wr_ptr_reg  <= {STAGE_W{1'b0}};
      st_count_reg   <= {STAGE_W{1'b0}};
      st_wait_reg    <= 3'd0;
      crd_count_reg  <= {`MHN_CRD_W{1'b0}};
      out_valid_reg  <= 1'b0;
      done_valid_reg <= 1'b0;
      done_trk_reg   <= {SQ_W{1'b0}};
    end else begin
      if (st_push) begin
        st_wr_ptr_reg <= (st_wr_ptr_reg == STAGE_LAST) ? {STAGE_W{1'b0}} : st_wr_ptr_reg + 1'b1;
      end
      if (buf_go) begin
        st_rd_ptr_reg <= (st_rd_ptr_reg == STAGE_LAST) ? {STAGE_W{1'b0}} : st_rd_ptr_reg + 1'b1;
      end
      if (st_push && !buf_go) begin
        st_count_reg <= st_count_reg + 1'b1;
      end else if (buf_go && !st_push) begin
        st_count_reg <= st_count_reg - 1'b1;
      end
      // only cycles in which DAT out had a credit count as waiting
      if (buf_go || !st_head_valid) begin
        st_wait_reg <= 3'd0;
      end else if (crd_avail && (st_wait_reg < AGE_LIMIT)) begin
        st_wait_reg <= st_wait_reg + 1'b1;
      end
      if (m_dat_lcrdv && !send) begin
        crd_count_reg <= (crd_count_reg == CRD_MAX) ? CRD_MAX : crd_count_reg + 1'b1;
      end else if (send && !m_dat_lcrdv) begin
        crd_count_reg <= crd_count_reg - 1'b1;
      end
      out_valid_reg  <= send;
      done_valid_reg <= buf_go && st_last_reg[st_rd_ptr_reg];
      done_trk_reg   <= st_trk_reg[st_rd_ptr_reg];
    end
  end

  always @(posedge clk) begin
    if (ct_go) begin
      out_flit_reg <= mi_ct_flit;
    end else if (buf_go) begin
      out_flit_reg <= st_flit_reg[st_rd_ptr_reg];
    end
  end

  assign m_dat_flitv      = out_valid_reg;
  assign m_dat_flit       = out_flit_reg;
  assign db_ds_done_valid = done_valid_reg;
  assign db_ds_done_trk   = done_trk_reg;

endmodule
