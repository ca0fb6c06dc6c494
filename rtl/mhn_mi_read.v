// Memory interface read path: read queue, AR channel, read IDs, R fills and cut-through.

`include "mhn_defs.vh"

module mhn_mi_read (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire [   `MHN_NID_W-1:0] home_nid,
    // line reads from the tracker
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
    // cut-through and fills
    output wire                     mi_ct_valid,
    output wire [   `MHN_DAT_W-1:0] mi_ct_flit,
    input  wire                     db_ct_ready,
    output wire                     mi_fill_valid,
    output wire [   `MHN_TRK_W-1:0] mi_fill_line,
    output wire                     mi_fill_beat,
    output wire [  `MHN_DATA_W-1:0] mi_fill_data,
    output wire [`MHN_POISON_W-1:0] mi_fill_poison,
    output wire                     mi_fill_err,
    output wire [`MHN_POISON_W-1:0] mi_fill_first_poison,
    // AXI AR and R
    output wire                     m_axi_arvalid,
    input  wire                     m_axi_arready,
    output wire [`MHN_AXI_ID_W-1:0] m_axi_arid,
    output wire [    `MHN_PA_W-1:0] m_axi_araddr,
    input  wire                     m_axi_rvalid,
    output wire                     m_axi_rready,
    input  wire [`MHN_AXI_ID_W-1:0] m_axi_rid,
    input  wire [  `MHN_DATA_W-1:0] m_axi_rdata,
    input  wire [              1:0] m_axi_rresp,
    input  wire [`MHN_POISON_W-1:0] m_axi_ruser,
    // read error faults
    output wire                     rd_flt_valid,
    output wire [   `MHN_FLT_W-1:0] rd_flt
);

  localparam integer ID_N = `MHN_AXI_ID_N;
  localparam integer ID_W = `MHN_AXI_ID_W;
  localparam integer READ_QUEUE_N = `MHN_TRK_N;
  localparam integer READ_QUEUE_W = `MHN_TRK_W;
  localparam integer PARAMS_W = `MHN_LINE_W + 1 + `MHN_NID_W + `MHN_TXN_W + `MHN_ST_W +
      `MHN_REQ_OP_W + `MHN_TXN_W;
  localparam integer REQUEST_W = `MHN_REQ_OP_W + `MHN_TXN_W;
  localparam integer TABLE_HALF_W = 64;
  localparam integer TABLE_W = 2 * TABLE_HALF_W;
  localparam integer HEAD_N = 8;
  localparam integer HEAD_W = 3;
  localparam [HEAD_W:0] HEAD_FULL = 4'd8;
  localparam [1:0] AXI_SLVERR = 2'b10;
  localparam [1:0] AXI_DECERR = 2'b11;

  function [1:0] map_rresp;
    input [1:0] resp;
    begin
      if (resp == AXI_SLVERR) begin
        map_rresp = `MHN_ERR_DERR;
      end else if (resp == AXI_DECERR) begin
        map_rresp = `MHN_ERR_NDERR;
      end else begin
        map_rresp = `MHN_ERR_OK;
      end
    end
  endfunction

  // READ PARAMETERS
  // {addr, ct, tgt, txn, resp, opcode, requester txn}
  wire [PARAMS_W-1:0] read_params = {
    trk_mr_addr, trk_mr_ct, trk_mr_tgt, trk_mr_txn, trk_mr_resp, trk_mr_opcode, trk_mr_req_txn
  };

  // READ QUEUE
  // Reads that find the head queue full keep their parameters in a table indexed by
  // tracker and their order here.
  reg [READ_QUEUE_W-1:0] read_queue_trk_reg[0:READ_QUEUE_N-1];
  wire [READ_QUEUE_W-1:0] read_queue_read_ptr;
  wire [READ_QUEUE_W-1:0] read_queue_write_ptr;
  /* verilator lint_off UNUSEDSIGNAL */  // read only by the bound checker and the testbench
  wire [READ_QUEUE_W:0] read_queue_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire read_queue_empty;
  wire [READ_QUEUE_W-1:0] read_queue_head = read_queue_trk_reg[read_queue_read_ptr];

  reg table_read_reg;  // table read in flight
  reg [READ_QUEUE_W-1:0] table_read_trk_reg;
  wire [PARAMS_W-1:0] table_rdata;

  // HEAD QUEUE
  // Waiting reads leave from flops, so the AR takes one every cycle while the table is
  // written or read. A new read and a table read can both enter in one cycle, the table
  // read first. Places are counted with table reads in flight, so none overflows.
  reg [READ_QUEUE_W-1:0] head_trk_reg[0:HEAD_N-1];
  reg [PARAMS_W-1:0] head_params_reg[0:HEAD_N-1];
  wire [HEAD_W-1:0] head_read_ptr;
  wire [HEAD_W-1:0] head_write_ptr;
  wire [HEAD_W:0] head_count;
  wire head_empty;
  wire [HEAD_W:0] head_claimed = head_count + {{HEAD_W{1'b0}}, table_read_reg};
  wire [HEAD_W-1:0] head_second_ptr = head_write_ptr + 1'b1;

  // AR STAGE AND ID POOL
  reg ar_valid_reg;
  reg [ID_W-1:0] ar_id_reg;
  reg [`MHN_LINE_W-1:0] ar_line_reg;
  reg [ID_N-1:0] id_busy_reg;

  reg [ID_W-1:0] id_pick;
  reg id_avail;
  integer i;
  integer ii;
  always @(*) begin
    id_pick  = {ID_W{1'b0}};
    id_avail = 1'b0;
    for (i = ID_N - 1; i >= 0; i = i - 1) begin
      if (!id_busy_reg[i]) begin
        id_pick  = i[ID_W-1:0];
        id_avail = 1'b1;
      end
    end
  end

  wire ar_free = !ar_valid_reg || m_axi_arready;
  wire ar_open = ar_free && id_avail;

  // Reads leave in the order they came. A new read that passed reads waiting in the table
  // could starve them while new reads kept the head queue full. A new read goes to the AR
  // stage when nothing waits, else to the head queue while it has a place and the table is
  // empty, else to the table. A table read in flight lands ahead of a direct push.
  wire older_waiting = !read_queue_empty || table_read_reg;
  wire bypass = trk_mr_valid && head_empty && !older_waiting && ar_open;
  wire head_go = !head_empty && ar_open;
  wire direct_push = trk_mr_valid && !bypass && read_queue_empty && (head_claimed < HEAD_FULL);
  wire queue_push = trk_mr_valid && !bypass && !direct_push;
  wire [HEAD_W:0] head_claimed_new = head_claimed + {{HEAD_W{1'b0}}, direct_push};
  wire queue_pop = !read_queue_empty && (head_claimed_new < HEAD_FULL);
  wire [1:0] head_push_count = {1'b0, table_read_reg} + {1'b0, direct_push};
  wire ar_load = bypass || head_go;
  wire [HEAD_W-1:0] direct_ptr = table_read_reg ? head_second_ptr : head_write_ptr;
  wire [READ_QUEUE_W-1:0] load_trk = bypass ? trk_mr_trk : head_trk_reg[head_read_ptr];
  wire [PARAMS_W-1:0] load_params = bypass ? read_params : head_params_reg[head_read_ptr];

  // QUEUE POINTERS
  mhn_fifo_control #(
      .DEPTH (READ_QUEUE_N),
      .PTR_W (READ_QUEUE_W),
      .PUSH_W(1)
  ) u_read_queue_control (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_count(queue_push),
      .pop       (queue_pop),
      .write_ptr (read_queue_write_ptr),
      .read_ptr  (read_queue_read_ptr),
      .count     (read_queue_count),
      .empty     (read_queue_empty),
      /* verilator lint_off PINCONNECTEMPTY */  // one table row per tracker entry bounds the queue
      .full      ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  mhn_fifo_control #(
      .DEPTH (HEAD_N),
      .PTR_W (HEAD_W),
      .PUSH_W(2)
  ) u_head_control (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_count(head_push_count),
      .pop       (head_go),
      .write_ptr (head_write_ptr),
      .read_ptr  (head_read_ptr),
      .count     (head_count),
      .empty     (head_empty),
      /* verilator lint_off PINCONNECTEMPTY */  // places are counted with table reads in flight
      .full      ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // READ TABLE
  wire [TABLE_W-1:0] table_wdata = {{(TABLE_W - PARAMS_W) {1'b0}}, read_params};
  wire [TABLE_W-1:0] table_rdata_full;
  // The table takes a new read and gives an older one in the same cycle, so
  // a stream of new reads never stops the head queue's refill. The two rows
  // always differ, because an entry has one memory read at a time.
  mhn_ram_128x64_1r1w u_read_table_low (
      .clk    (clk),
      .rd_en  (queue_pop),
      .rd_addr(read_queue_head),
      .rd_data(table_rdata_full[TABLE_HALF_W-1:0]),
      .wr_en  (queue_push),
      .wr_addr(trk_mr_trk),
      .wr_data(table_wdata[TABLE_HALF_W-1:0])
  );

  mhn_ram_128x64_1r1w u_read_table_high (
      .clk    (clk),
      .rd_en  (queue_pop),
      .rd_addr(read_queue_head),
      .rd_data(table_rdata_full[TABLE_W-1:TABLE_HALF_W]),
      .wr_en  (queue_push),
      .wr_addr(trk_mr_trk),
      .wr_data(table_wdata[TABLE_W-1:TABLE_HALF_W])
  );

  assign table_rdata = table_rdata_full[PARAMS_W-1:0];

  /* verilator lint_off UNUSEDSIGNAL */  // the two macros are wider than a table row
  wire unused_table_pad = &{1'b0, table_rdata_full[TABLE_W-1:PARAMS_W]};
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (queue_push) begin
      read_queue_trk_reg[read_queue_write_ptr] <= trk_mr_trk;
    end
    if (table_read_reg) begin
      head_trk_reg[head_write_ptr]    <= table_read_trk_reg;
      head_params_reg[head_write_ptr] <= table_rdata;
    end
    if (direct_push) begin
      head_trk_reg[direct_ptr]    <= trk_mr_trk;
      head_params_reg[direct_ptr] <= read_params;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      table_read_reg <= 1'b0;
      table_read_trk_reg <= {READ_QUEUE_W{1'b0}};
      ar_valid_reg <= 1'b0;
    end else begin
      table_read_reg <= queue_pop;
      if (queue_pop) begin
        table_read_trk_reg <= read_queue_head;
      end
      if (ar_load) begin
        ar_valid_reg <= 1'b1;
      end else if (m_axi_arready) begin
        ar_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (ar_load) begin
      ar_id_reg   <= id_pick;
      ar_line_reg <= load_params[PARAMS_W-1-:`MHN_LINE_W];
    end
  end

  assign m_axi_arvalid = ar_valid_reg;
  assign m_axi_arid    = ar_id_reg;
  assign m_axi_araddr  = {ar_line_reg, 6'b000000};

  // ID TABLE
  reg [ READ_QUEUE_W-1:0] id_trk_reg    [0:ID_N-1];
  reg                     id_ct_reg     [0:ID_N-1];
  reg [   `MHN_NID_W-1:0] id_tgt_reg    [0:ID_N-1];
  reg [   `MHN_TXN_W-1:0] id_txn_reg    [0:ID_N-1];
  reg [    `MHN_ST_W-1:0] id_resp_reg   [0:ID_N-1];
  reg [  `MHN_LINE_W-1:0] id_line_reg   [0:ID_N-1];
  reg [         ID_N-1:0] id_beat_reg;
  reg [         ID_N-1:0] id_sent_reg;
  reg [              1:0] id_err_reg    [0:ID_N-1];
  reg [`MHN_POISON_W-1:0] id_poison_reg [0:ID_N-1];  // RUSER of the first beat
  reg [    REQUEST_W-1:0] id_request_reg[0:ID_N-1];  // request opcode and TxnID

  always @(posedge clk) begin
    if (ar_load) begin
      id_trk_reg[id_pick]     <= load_trk;
      id_line_reg[id_pick]    <= load_params[PARAMS_W-1-:`MHN_LINE_W];
      id_ct_reg[id_pick]      <= load_params[`MHN_NID_W+`MHN_TXN_W+`MHN_ST_W+REQUEST_W];
      id_tgt_reg[id_pick]     <= load_params[`MHN_TXN_W+`MHN_ST_W+REQUEST_W+:`MHN_NID_W];
      id_txn_reg[id_pick]     <= load_params[`MHN_ST_W+REQUEST_W+:`MHN_TXN_W];
      id_resp_reg[id_pick]    <= load_params[REQUEST_W+:`MHN_ST_W];
      id_request_reg[id_pick] <= load_params[REQUEST_W-1:0];
    end
  end

  // R STAGE
  reg                     rready_reg;
  reg                     r_valid_reg;
  reg [         ID_W-1:0] r_id_reg;
  reg [  `MHN_DATA_W-1:0] r_data_reg;
  reg [              1:0] r_resp_reg;
  reg [`MHN_POISON_W-1:0] r_user_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rready_reg  <= 1'b0;
      r_valid_reg <= 1'b0;
    end else begin
      rready_reg  <= 1'b1;
      r_valid_reg <= m_axi_rvalid && rready_reg;
    end
  end

  always @(posedge clk) begin
    if (m_axi_rvalid && rready_reg) begin
      r_id_reg   <= m_axi_rid;
      r_data_reg <= m_axi_rdata;
      r_resp_reg <= m_axi_rresp;
      r_user_reg <= m_axi_ruser;
    end
  end

  assign m_axi_rready = rready_reg;

  // A beat for an ID not in use is dropped; the bound checker flags it.
  wire                    r_live = r_valid_reg && id_busy_reg[r_id_reg];
  wire [READ_QUEUE_W-1:0] r_trk = id_trk_reg[r_id_reg];
  wire                    r_beat = id_beat_reg[r_id_reg];
  wire [             1:0] r_error = map_rresp(r_resp_reg);
  wire                    r_ct = r_live && id_ct_reg[r_id_reg];
  wire                    r_sent = r_ct && db_ct_ready;
  wire                    r_done = r_live && r_beat;
  wire [             1:0] r_error_first = id_err_reg[r_id_reg];
  wire [             1:0] r_error_line = (r_error > r_error_first) ? r_error : r_error_first;

  reg  [  `MHN_DAT_W-1:0] ct_flit;
  always @(*) begin
    ct_flit                   = {`MHN_DAT_W{1'b0}};
    ct_flit[`MHN_DAT_TGT]     = id_tgt_reg[r_id_reg];
    ct_flit[`MHN_DAT_SRC]     = home_nid;
    ct_flit[`MHN_DAT_TXN]     = id_txn_reg[r_id_reg];
    ct_flit[`MHN_DAT_OPCODE]  = `MHN_DAT_COMP_DATA;
    ct_flit[`MHN_DAT_RESPERR] = r_error;
    ct_flit[`MHN_DAT_RESP]    = id_resp_reg[r_id_reg];
    ct_flit[`MHN_DAT_HOMENID] = home_nid;
    ct_flit[`MHN_DAT_DBID]    = {{(`MHN_TXN_W - `MHN_TRK_W) {1'b0}}, r_trk};
    ct_flit[`MHN_DAT_DATAID]  = r_beat;
    ct_flit[`MHN_DAT_BE]      = {`MHN_BE_W{1'b1}};
    ct_flit[`MHN_DAT_DATA]    = r_data_reg;
    ct_flit[`MHN_DAT_POISON]  = r_user_reg;
  end

  assign mi_ct_valid          = r_ct;
  assign mi_ct_flit           = ct_flit;
  assign mi_fill_valid        = r_live;
  assign mi_fill_line         = r_trk;
  assign mi_fill_beat         = r_beat;
  assign mi_fill_data         = r_data_reg;
  assign mi_fill_poison       = r_user_reg;
  assign mi_fill_first_poison = id_poison_reg[r_id_reg];

  // The last beat reports the error of either beat, so a fill that must not
  // keep half a line can drop its first beat when the second one fails.
  assign mi_fill_err          = r_beat ? (r_error_line != `MHN_ERR_OK) : (r_error != `MHN_ERR_OK);

  // The ID is free at its last beat; the fault leaves as a record of its own.
  wire r_fault = r_done && (r_error_line != `MHN_ERR_OK);

  // ID STATE
  always @(posedge clk) begin
    if (!rst_n) begin
      id_busy_reg <= {ID_N{1'b0}};
      id_beat_reg <= {ID_N{1'b0}};
      id_sent_reg <= {ID_N{1'b0}};
    end else begin
      for (ii = 0; ii < ID_N; ii = ii + 1) begin
        if (ar_load && (id_pick == ii[ID_W-1:0])) begin
          id_busy_reg[ii] <= 1'b1;
          id_beat_reg[ii] <= 1'b0;
          id_sent_reg[ii] <= 1'b0;
        end else if (r_live && (r_id_reg == ii[ID_W-1:0])) begin
          id_beat_reg[ii] <= 1'b1;
          id_sent_reg[ii] <= r_sent;
          if (r_beat) begin
            id_busy_reg[ii] <= 1'b0;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (r_live && !r_beat) begin
      id_err_reg[r_id_reg]    <= r_error;
      id_poison_reg[r_id_reg] <= r_user_reg;
    end
  end

  // READ DONE
  reg                    done_valid_reg;
  reg [READ_QUEUE_W-1:0] done_trk_reg;
  reg [             1:0] done_err_reg;
  reg [             3:0] done_beat_err_reg;
  reg                    done_ct_reg;
  reg [             1:0] done_sent_reg;
  reg                    fault_valid_reg;
  reg [  `MHN_FLT_W-1:0] fault_record_reg;
  reg [  `MHN_FLT_W-1:0] fault_record;

  always @(posedge clk) begin
    if (!rst_n) begin
      done_valid_reg  <= 1'b0;
      fault_valid_reg <= 1'b0;
    end else begin
      done_valid_reg  <= r_done;
      fault_valid_reg <= r_fault;
    end
  end

  always @(posedge clk) begin
    if (r_done) begin
      done_trk_reg      <= r_trk;
      done_err_reg      <= r_error_line;
      done_beat_err_reg <= {r_error, r_error_first};
      done_ct_reg       <= r_ct;
      done_sent_reg     <= {r_sent, id_sent_reg[r_id_reg]};
    end
    if (r_fault) begin
      fault_record_reg <= fault_record;
    end
  end

  always @(*) begin
    fault_record                  = {`MHN_FLT_W{1'b0}};
    fault_record[`MHN_FLT_CLASS]  = `MHN_FC_AXI_RD_ERR;
    fault_record[`MHN_FLT_NID]    = id_tgt_reg[r_id_reg];
    fault_record[`MHN_FLT_TXN]    = id_request_reg[r_id_reg][`MHN_TXN_W-1:0];
    fault_record[`MHN_FLT_OPCODE] = id_request_reg[r_id_reg][REQUEST_W-1-:`MHN_REQ_OP_W];
    fault_record[`MHN_FLT_ADDR]   = {id_line_reg[r_id_reg], 6'b000000};
    fault_record[`MHN_FLT_TRK]    = r_trk;
    fault_record[`MHN_FLT_TRKV]   = 1'b1;
  end

  assign mi_mr_done_valid    = done_valid_reg;
  assign mi_mr_done_trk      = done_trk_reg;
  assign mi_mr_done_err      = done_err_reg;
  assign mi_mr_done_beat_err = done_beat_err_reg;
  assign mi_mr_done_ct       = done_ct_reg;
  assign mi_mr_done_sent     = done_sent_reg;
  assign rd_flt_valid        = fault_valid_reg;
  assign rd_flt              = fault_record_reg;

endmodule
