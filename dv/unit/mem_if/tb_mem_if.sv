// Unit testbench of the memory interface together with the data buffer.

`timescale 1ns / 1ps
`include "mhn_defs.vh"

module tb_mem_if;

  localparam logic [10:0] HOME = 11'h0A5;
  localparam int LAT = 12;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  int passed = 0;
  int failed = 0;
  int cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  task automatic check(input bit cond, input string what);
    if (cond) passed++;
    else begin
      failed++;
      $display("FAIL [%0d] %s", cycle, what);
    end
  endtask

  // DUT SIGNALS
  logic                     trk_mr_valid = 0;
  logic [   `MHN_TRK_W-1:0] trk_mr_trk = 0;
  logic [  `MHN_LINE_W-1:0] trk_mr_addr = 0;
  logic                     trk_mr_ct = 0;
  logic [   `MHN_NID_W-1:0] trk_mr_tgt = 0;
  logic [   `MHN_TXN_W-1:0] trk_mr_txn = 0;
  logic [    `MHN_ST_W-1:0] trk_mr_resp = 0;
  logic [`MHN_REQ_OP_W-1:0] trk_mr_opcode = 0;
  logic [   `MHN_TXN_W-1:0] trk_mr_req_txn = 0;
  logic                     mi_mr_done_valid;
  logic [   `MHN_TRK_W-1:0] mi_mr_done_trk;
  logic [              1:0] mi_mr_done_err;
  logic [              3:0] mi_mr_done_beat_err;
  logic                     mi_mr_done_ct;
  logic [              1:0] mi_mr_done_sent;
  logic                     trk_mw_valid = 0;
  logic [   `MHN_TRK_W-1:0] trk_mw_trk = 0;
  logic [  `MHN_LINE_W-1:0] trk_mw_addr = 0;
  logic                     trk_mw_poison_all = 0;
  logic                     trk_mw_owes_resp = 0;
  logic [   `MHN_TRK_N-1:0] trk_mw_match = 0;
  logic [`MHN_REQ_OP_W-1:0] trk_mw_opcode = 0;
  logic [   `MHN_TXN_W-1:0] trk_mw_txn = 0;
  logic                     mi_mw_done_valid;
  logic [   `MHN_TRK_W-1:0] mi_mw_done_trk;
  logic [              1:0] mi_mw_done_err;
  logic                     mi_mw_done_cancelled;
  logic [   `MHN_TRK_N-1:0] mi_mw_rewrite;
  logic                     mi_ct_valid;
  logic [   `MHN_DAT_W-1:0] mi_ct_flit;
  logic                     db_ct_ready;
  logic                     mi_fill_valid;
  logic [   `MHN_TRK_W-1:0] mi_fill_line;
  logic                     mi_fill_beat;
  logic [  `MHN_DATA_W-1:0] mi_fill_data;
  logic [`MHN_POISON_W-1:0] mi_fill_poison;
  logic                     mi_fill_err;
  logic [`MHN_POISON_W-1:0] mi_fill_first_poison;
  logic                     mi_brd_valid;
  logic                     db_brd_ready;
  logic [   `MHN_TRK_W-1:0] mi_brd_line;
  logic                     mi_brd_beat;
  logic                     db_brd_rvalid;
  logic [  `MHN_DATA_W-1:0] db_brd_data;
  logic [    `MHN_BE_W-1:0] db_brd_be;
  logic [`MHN_POISON_W-1:0] db_brd_poison;
  logic                     mi_flt_valid;
  logic [   `MHN_FLT_W-1:0] mi_flt;

  logic awvalid, awready = 1, awlock;
  logic [5:0] awid, arid;
  logic [47:0] awaddr, araddr;
  logic [7:0] awlen, arlen;
  logic [2:0] awsize, arsize, awprot, arprot;
  logic [1:0] awburst, arburst;
  logic [3:0] awcache, arcache, awqos, arqos;
  logic wvalid, wready = 1, wlast;
  logic [255:0] wdata;
  logic [ 31:0] wstrb;
  logic [  3:0] wuser;
  logic bvalid = 0, bready;
  logic [5:0] bid = 0;
  logic [1:0] bresp = 0;
  logic arvalid, arready = 1, arlock;
  logic rvalid = 0, rready, rlast = 0;
  logic [           5:0] rid = 0;
  logic [         255:0] rdata = 0;
  logic [           1:0] rresp = 0;
  logic [           3:0] ruser = 0;

  logic                  sf_init_done = 0;
  logic                  s_dat_flitv = 0;
  logic [`MHN_DAT_W-1:0] s_dat_flit = 0;
  logic                  s_dat_lcrdv;
  logic                  m_dat_flitv;
  logic [`MHN_DAT_W-1:0] m_dat_flit;
  logic                  m_dat_lcrdv = 0;
  logic                  db_din_valid;
  logic [`MHN_DAT_W-1:0] db_din_flit;
  logic trk_din_take, trk_din_to_alu, trk_din_first_beat, se_din_take, se_din_write;
  logic                  trk_alloc_valid = 0;
  logic [`MHN_TRK_W-1:0] trk_alloc_trk = 0;
  logic                  trk_clear_valid = 0;
  logic [`MHN_TRK_W-1:0] trk_clear_trk = 0;
  logic                  trk_ds_valid = 0;
  logic [`MHN_TRK_W-1:0] trk_ds_trk = 0, trk_ds_line = 0;
  logic [              1:0] trk_ds_beats = 0;
  logic [   `MHN_NID_W-1:0] trk_ds_tgt = 0;
  logic [   `MHN_TXN_W-1:0] trk_ds_txn = 0;
  logic [`MHN_DAT_OP_W-1:0] trk_ds_opcode = 0;
  logic [    `MHN_ST_W-1:0] trk_ds_resp = 0;
  logic [              3:0] trk_ds_resp_err = 0;
  logic                     db_ds_done_valid;
  logic [   `MHN_TRK_W-1:0] db_ds_done_trk;
  logic db_at_brd_ready, db_at_brd_rvalid, db_at_bwr_ready;
  logic at_brd_valid = 0, at_brd_beat = 0, at_bwr_valid = 0, at_bwr_beat = 0;
  logic [`MHN_TRK_W-1:0] at_brd_line = 0, at_bwr_line = 0;
  logic [         255:0] at_bwr_data = 0;
  logic [          31:0] at_bwr_be = 0;
  logic [`MHN_TRK_N-1:0] trk_pu_lines = '0;
  logic [`MHN_TRK_N-1:0] trk_cp_stale_lines = '0;
  logic trk_cp_valid = 0;
  logic [`MHN_TRK_W-1:0] trk_cp_src = 0, trk_cp_dst = 0;
  logic db_cp_ready, db_cp_done_valid;
  logic [`MHN_TRK_W-1:0] db_cp_done_trk, db_cp_done_src;
  logic [         255:0] db_at_brd_data;
  logic [           3:0] db_at_brd_poison;
  logic                  db_flt_valid;
  logic [`MHN_FLT_W-1:0] db_flt;

  // NODE TABLE
  // Slot 0 is the usual writer. Slot 3 is quarantined. Slot 5 repeats slot 0's NID and is
  // quarantined, but the lower slot matches. Slot 6 is invalid.
  localparam logic [10:0] WRITER = 11'h044;
  localparam logic [10:0] QUAR_NODE = 11'h061;
  localparam logic [10:0] STALE_NODE = 11'h05A;
  localparam logic [10:0] STRANGER = 11'h5A5;
  logic [`MHN_SLOT_N*`MHN_NID_W-1:0] er_node_nid = '0;
  logic [           `MHN_SLOT_N-1:0] er_node_valid = '0;
  logic [           `MHN_SLOT_N-1:0] er_quarantined = '0;
  logic [            `MHN_NID_W-1:0] dat_src = WRITER;

  initial begin
    er_node_nid[0*`MHN_NID_W+:`MHN_NID_W] = WRITER;
    er_node_nid[3*`MHN_NID_W+:`MHN_NID_W] = QUAR_NODE;
    er_node_nid[5*`MHN_NID_W+:`MHN_NID_W] = WRITER;
    er_node_nid[6*`MHN_NID_W+:`MHN_NID_W] = STALE_NODE;
    er_node_valid[0] = 1'b1;
    er_node_valid[3] = 1'b1;
    er_node_valid[5] = 1'b1;
    er_quarantined[3] = 1'b1;
    er_quarantined[5] = 1'b1;
  end

  mhn_mem_if u_mem_if (
      .clk(clk),
      .rst_n(rst_n),
      .home_nid(HOME),
      .trk_mr_valid(trk_mr_valid),
      .trk_mr_trk(trk_mr_trk),
      .trk_mr_addr(trk_mr_addr),
      .trk_mr_ct(trk_mr_ct),
      .trk_mr_tgt(trk_mr_tgt),
      .trk_mr_txn(trk_mr_txn),
      .trk_mr_resp(trk_mr_resp),
      .trk_mr_opcode(trk_mr_opcode),
      .trk_mr_req_txn(trk_mr_req_txn),
      .mi_mr_done_valid(mi_mr_done_valid),
      .mi_mr_done_trk(mi_mr_done_trk),
      .mi_mr_done_err(mi_mr_done_err),
      .mi_mr_done_beat_err(mi_mr_done_beat_err),
      .mi_mr_done_ct(mi_mr_done_ct),
      .mi_mr_done_sent(mi_mr_done_sent),
      .trk_mw_valid(trk_mw_valid),
      .trk_mw_trk(trk_mw_trk),
      .trk_mw_addr(trk_mw_addr),
      .trk_mw_poison_all(trk_mw_poison_all),
      .trk_mw_owes_resp(trk_mw_owes_resp),
      .trk_mw_match(trk_mw_match),
      .trk_mw_opcode(trk_mw_opcode),
      .trk_mw_txn(trk_mw_txn),
      .mi_mw_done_valid(mi_mw_done_valid),
      .mi_mw_done_trk(mi_mw_done_trk),
      .mi_mw_done_err(mi_mw_done_err),
      .mi_mw_done_cancelled(mi_mw_done_cancelled),
      .mi_mw_rewrite(mi_mw_rewrite),
      .mi_ct_valid(mi_ct_valid),
      .mi_ct_flit(mi_ct_flit),
      .db_ct_ready(db_ct_ready),
      .mi_fill_valid(mi_fill_valid),
      .mi_fill_line(mi_fill_line),
      .mi_fill_beat(mi_fill_beat),
      .mi_fill_data(mi_fill_data),
      .mi_fill_poison(mi_fill_poison),
      .mi_fill_err(mi_fill_err),
      .mi_fill_first_poison(mi_fill_first_poison),
      .mi_brd_valid(mi_brd_valid),
      .db_brd_ready(db_brd_ready),
      .mi_brd_line(mi_brd_line),
      .mi_brd_beat(mi_brd_beat),
      .db_brd_rvalid(db_brd_rvalid),
      .db_brd_data(db_brd_data),
      .db_brd_be(db_brd_be),
      .db_brd_poison(db_brd_poison),
      .m_axi_awvalid(awvalid),
      .m_axi_awready(awready),
      .m_axi_awid(awid),
      .m_axi_awaddr(awaddr),
      .m_axi_awlen(awlen),
      .m_axi_awsize(awsize),
      .m_axi_awburst(awburst),
      .m_axi_awlock(awlock),
      .m_axi_awcache(awcache),
      .m_axi_awprot(awprot),
      .m_axi_awqos(awqos),
      .m_axi_wvalid(wvalid),
      .m_axi_wready(wready),
      .m_axi_wdata(wdata),
      .m_axi_wstrb(wstrb),
      .m_axi_wlast(wlast),
      .m_axi_wuser(wuser),
      .m_axi_bvalid(bvalid),
      .m_axi_bready(bready),
      .m_axi_bid(bid),
      .m_axi_bresp(bresp),
      .m_axi_arvalid(arvalid),
      .m_axi_arready(arready),
      .m_axi_arid(arid),
      .m_axi_araddr(araddr),
      .m_axi_arlen(arlen),
      .m_axi_arsize(arsize),
      .m_axi_arburst(arburst),
      .m_axi_arlock(arlock),
      .m_axi_arcache(arcache),
      .m_axi_arprot(arprot),
      .m_axi_arqos(arqos),
      .m_axi_rvalid(rvalid),
      .m_axi_rready(rready),
      .m_axi_rid(rid),
      .m_axi_rdata(rdata),
      .m_axi_rresp(rresp),
      .m_axi_rlast(rlast),
      .m_axi_ruser(ruser),
      .mi_flt_valid(mi_flt_valid),
      .mi_flt(mi_flt)
  );

  mhn_data_buffer u_data_buffer (
      .clk(clk),
      .rst_n(rst_n),
      .home_nid(HOME),
      .sf_init_done(sf_init_done),
      .er_node_nid(er_node_nid),
      .er_node_valid(er_node_valid),
      .quarantine_view(er_quarantined),
      .s_dat_flitv(s_dat_flitv),
      .s_dat_flit(s_dat_flit),
      .s_dat_lcrdv(s_dat_lcrdv),
      .m_dat_flitv(m_dat_flitv),
      .m_dat_flit(m_dat_flit),
      .m_dat_lcrdv(m_dat_lcrdv),
      .db_din_head(),
      .db_din_valid(db_din_valid),
      .db_din_flit(db_din_flit),
      .trk_din_take(trk_din_take),
      .trk_din_to_alu(trk_din_to_alu),
      .trk_din_first_beat(trk_din_first_beat),
      .se_din_hold(1'b0),
      .se_din_take(se_din_take),
      .se_din_write(se_din_write),
      .trk_alloc_valid(trk_alloc_valid),
      .trk_alloc_trk(trk_alloc_trk),
      .trk_clear_valid(trk_clear_valid),
      .trk_clear_trk(trk_clear_trk),
      .trk_pu_lines(trk_pu_lines),
      .trk_cp_stale_lines(trk_cp_stale_lines),
      .trk_pull_lines('0),
      .trk_ds_valid(trk_ds_valid),
      .trk_ds_trk(trk_ds_trk),
      .trk_ds_line(trk_ds_line),
      .trk_ds_beats(trk_ds_beats),
      .trk_ds_tgt(trk_ds_tgt),
      .trk_ds_txn(trk_ds_txn),
      .trk_ds_opcode(trk_ds_opcode),
      .trk_ds_resp(trk_ds_resp),
      .trk_ds_resp_err(trk_ds_resp_err),
      .db_ds_done_valid(db_ds_done_valid),
      .db_ds_done_trk(db_ds_done_trk),
      .mi_ct_valid(mi_ct_valid),
      .mi_ct_flit(mi_ct_flit),
      .db_ct_ready(db_ct_ready),
      .mi_fill_valid(mi_fill_valid),
      .mi_fill_line(mi_fill_line),
      .mi_fill_beat(mi_fill_beat),
      .mi_fill_data(mi_fill_data),
      .mi_fill_poison(mi_fill_poison),
      .mi_fill_err(mi_fill_err),
      .mi_fill_atomic(1'b0),
      .mi_fill_pull(1'b0),
      .mi_fill_first_poison(mi_fill_first_poison),
      .mi_brd_valid(mi_brd_valid),
      .db_brd_ready(db_brd_ready),
      .mi_brd_line(mi_brd_line),
      .mi_brd_beat(mi_brd_beat),
      .db_brd_rvalid(db_brd_rvalid),
      .db_brd_data(db_brd_data),
      .db_brd_be(db_brd_be),
      .db_brd_poison(db_brd_poison),
      .at_brd_valid(at_brd_valid),
      .db_at_brd_ready(db_at_brd_ready),
      .db_at_brd_pending(),
      .at_brd_line(at_brd_line),
      .at_brd_beat(at_brd_beat),
      .db_at_brd_rvalid(db_at_brd_rvalid),
      .db_at_brd_data(db_at_brd_data),
      .db_at_brd_poison(db_at_brd_poison),
      .at_bwr_valid(at_bwr_valid),
      .db_at_bwr_ready(db_at_bwr_ready),
      .at_bwr_line(at_bwr_line),
      .at_bwr_beat(at_bwr_beat),
      .at_bwr_data(at_bwr_data),
      .at_bwr_be(at_bwr_be),
      .trk_cp_valid(trk_cp_valid),
      .trk_cp_src(trk_cp_src),
      .trk_cp_dst(trk_cp_dst),
      .db_cp_ready(db_cp_ready),
      .db_cp_done_valid(db_cp_done_valid),
      .db_cp_done_trk(db_cp_done_trk),
      .db_cp_done_src(db_cp_done_src),
      .db_flt_valid(db_flt_valid),
      .db_flt(db_flt)
  );

  // REFERENCE MEMORY
  // Untouched lines read as a pattern of their address.
  logic [511:0] mem_data  [longint];
  logic [  7:0] mem_poison[longint];
  int           rd_err    [longint];  // RRESP to return for a line
  int           rd_err1   [longint];  // RRESP for the second beat only
  int           wr_fails  [longint];  // B errors still to inject for a line
  int           wr_decerr [longint];  // DECERR B responses to inject before them
  int           aw_count  [longint];

  function automatic logic [511:0] pattern(input longint line);
    logic [511:0] d;
    for (int i = 0; i < 64; i++) d[8*i+:8] = 8'(line * 7 + i * 13 + 5);
    return d;
  endfunction

  function automatic logic [511:0] mem_line(input longint line);
    return mem_data.exists(line) ? mem_data[line] : pattern(line);
  endfunction

  function automatic logic [7:0] mem_pz(input longint line);
    return mem_poison.exists(line) ? mem_poison[line] : 8'h00;
  endfunction

  // AXI SLAVE MODEL
  // Knobs: ready drop rate, R latency, R order and gaps, B latency and order. Seeded $urandom.
  int bp_pct = 0;  // percent of cycles awready, wready, arready are low
  int lat_min = LAT, lat_max = LAT;
  int r_mode = 0;  // 0 burst by burst in AR order, 1 random beats of any ID, 2 first beats first
  int r_gap_pct = 0;  // percent of cycles without an R beat
  bit r_block = 0;
  int b_lat_min = 4, b_lat_max = 4;
  bit b_shuffle = 0;
  bit b_block = 0;

  typedef struct {
    int id;
    longint line;
    int due;
    int beat;
  } ar_t;
  ar_t ar_q[$];
  typedef struct {
    int id;
    longint line;
    int cycle;
  } aw_t;
  aw_t aw_q[$];
  typedef struct {
    int id;
    int due;
    logic [1:0] resp;
    longint line;
  } b_t;
  b_t b_q[$];
  int w_beat = 0;
  logic [3:0] last_wuser[2];
  logic [31:0] last_wstrb[2];
  bit rd_id_out[64];
  bit wr_id_out[64];
  int wr_line_out[longint];
  int ar_total = 0;
  longint ar_lines[$];  // line of every AR, in order
  int rd_out_max = 0;

  function automatic int rd_outstanding();
    int n = 0;
    foreach (rd_id_out[i]) if (rd_id_out[i]) n++;
    return n;
  endfunction

  always @(negedge clk) begin
    awready = ($urandom_range(99) >= bp_pct);
    wready  = ($urandom_range(99) >= bp_pct);
    arready = ($urandom_range(99) >= bp_pct);
  end

  int aw_stall = 0, w_stall = 0, ar_stall = 0;
  always @(posedge clk) begin
    if (rst_n && awvalid && !awready) aw_stall++;
    if (rst_n && wvalid && !wready) w_stall++;
    if (rst_n && arvalid && !arready) ar_stall++;
  end

  bit rst_n_past = 0;
  always @(posedge clk) rst_n_past <= rst_n;

  always @(posedge clk) begin
    if (rst_n) begin
      if (rst_n_past) check(rready && bready, "RREADY and BREADY high");
      if (arvalid && arready) begin
        ar_q.push_back('{id: arid, line: longint'(araddr >> 6),
                       due: cycle + $urandom_range(lat_max, lat_min), beat: 0});
        check(
            arlen == 1 && arsize == 5 && arburst == 2'b01 && arlock == 0 && arcache == 4'b0010 &&
                arprot == 0 && arqos == 0,
            "AR fixed fields");
        check(!rd_id_out[arid], "AR ID not outstanding");
        rd_id_out[arid] = 1;
        ar_total++;
        ar_lines.push_back(longint'(araddr >> 6));
        if (rd_outstanding() > rd_out_max) rd_out_max = rd_outstanding();
      end
      if (awvalid && awready) begin
        longint line;
        line = longint'(awaddr >> 6);
        aw_q.push_back('{id: awid, line: line, cycle: cycle});
        check(
            awlen == 1 && awsize == 5 && awburst == 2'b01 && awlock == 0 && awcache == 4'b0010 &&
                awprot == 0 && awqos == 0,
            "AW fixed fields");
        check(!wr_id_out[awid], "AW ID not outstanding");
        check(!wr_line_out.exists(line), "one AXI write per line");
        wr_id_out[awid]   = 1;
        wr_line_out[line] = 1;
      end
      if (wvalid && wready) begin
        longint line;
        logic [511:0] d;
        logic [7:0] p;
        check(aw_q.size() != 0 && aw_q[0].cycle < cycle, "W after its AW");
        line = aw_q[0].line;
        d = mem_line(line);
        p = mem_pz(line);
        for (int i = 0; i < 32; i++) if (wstrb[i]) d[256*w_beat+8*i+:8] = wdata[8*i+:8];
        // fully strobed chunk takes WUSER, partly strobed ORs it
        for (int c = 0; c < 4; c++) begin
          if (&wstrb[8*c+:8]) p[4*w_beat+c] = wuser[c];
          else if (|wstrb[8*c+:8]) p[4*w_beat+c] = p[4*w_beat+c] | wuser[c];
        end
        mem_data[line] = d;
        mem_poison[line] = p;
        last_wuser[w_beat] = wuser;
        last_wstrb[w_beat] = wstrb;
        check(wlast == (w_beat == 1), "WLAST on second beat");
        if (w_beat == 1) begin
          logic [1:0] resp;
          resp = 2'b00;
          if (wr_decerr.exists(line) && wr_decerr[line] > 0) begin
            resp = 2'b11;
            wr_decerr[line]--;
          end else if (wr_fails.exists(line) && wr_fails[line] > 0) begin
            resp = 2'b10;
            wr_fails[line]--;
          end
          aw_count[line] = aw_count.exists(line) ? aw_count[line] + 1 : 1;
          b_q.push_back('{id: aw_q[0].id, due: cycle + $urandom_range(b_lat_max, b_lat_min),
                        resp: resp, line: line});
          void'(aw_q.pop_front());
        end
        w_beat = 1 - w_beat;
      end
    end
  end

  // R driver: one beat a cycle at most, the ID and order chosen by r_mode
  int r_pick;
  always @(negedge clk) begin
    rvalid = 0;
    r_pick = -1;
    if (rst_n && !r_block && ($urandom_range(99) >= r_gap_pct)) begin
      if (r_mode == 0) begin
        if (ar_q.size() != 0 && ar_q[0].due <= cycle) r_pick = 0;
      end else if (r_mode == 1) begin
        int cand[$];
        cand.delete();
        foreach (ar_q[i]) if (ar_q[i].due <= cycle) cand.push_back(i);
        if (cand.size() != 0) r_pick = cand[$urandom_range(cand.size()-1)];
      end else begin
        foreach (ar_q[i]) if (r_pick < 0 && ar_q[i].due <= cycle && ar_q[i].beat == 0) r_pick = i;
        foreach (ar_q[i]) if (r_pick < 0 && ar_q[i].due <= cycle) r_pick = i;
      end
    end
    if (r_pick >= 0) begin
      logic [511:0] d;
      logic [7:0] p;
      int b;
      b = ar_q[r_pick].beat;
      d = mem_line(ar_q[r_pick].line);
      p = mem_pz(ar_q[r_pick].line);
      rvalid = 1;
      rid = 6'(ar_q[r_pick].id);
      rdata = d[256*b+:256];
      ruser = p[4*b+:4];
      rresp = rd_err.exists(ar_q[r_pick].line) ? 2'(rd_err[ar_q[r_pick].line]) : 2'b00;
      if (b == 1 && rd_err1.exists(ar_q[r_pick].line)) rresp = 2'(rd_err1[ar_q[r_pick].line]);
      rlast = (b == 1);
      if (b == 1) begin
        rd_id_out[ar_q[r_pick].id] = 0;
        ar_q.delete(r_pick);
      end else begin
        ar_q[r_pick].beat = 1;
      end
    end
  end

  // B driver: any due response, in order or shuffled
  int b_pick;
  longint b_now_line;
  always @(negedge clk) begin
    bvalid = 0;
    b_pick = -1;
    if (rst_n && !b_block) begin
      int cand[$];
      cand.delete();
      foreach (b_q[i]) if (b_q[i].due <= cycle) cand.push_back(i);
      if (cand.size() != 0) b_pick = b_shuffle ? cand[$urandom_range(cand.size()-1)] : cand[0];
    end
    if (b_pick >= 0) begin
      b_now_line = b_q[b_pick].line;
      if ($test$plusargs("trace"))
        $display("[%0d] B id %0d line %0h", cycle, b_q[b_pick].id, b_q[b_pick].line);
      bvalid = 1;
      bid = 6'(b_q[b_pick].id);
      bresp = b_q[b_pick].resp;
      wr_id_out[b_q[b_pick].id] = 0;
      wr_line_out.delete(b_q[b_pick].line);
      b_q.delete(b_pick);
    end
  end

  // DAT LINKS
  int dat_in_credits = 0;
  int dat_out_return = 1;  // return DAT-out credits as flits arrive
  always @(posedge clk) if (s_dat_lcrdv) dat_in_credits++;

  logic [`MHN_DAT_W-1:0] out_q[$];
  int out_pending_credit = 0;
  always @(posedge clk) begin
    if (rst_n && m_dat_flitv) begin
      out_q.push_back(m_dat_flit);
      out_pending_credit++;
    end
  end

  int extra_credits = 0;
  task automatic give_out_credits(input int n);
    extra_credits += n;
    while (extra_credits != 0) @(negedge clk);
  endtask

  // one process owns the credit wire
  initial begin
    forever begin
      @(negedge clk);
      m_dat_lcrdv = 0;
      if (extra_credits > 0) begin
        extra_credits--;
        m_dat_lcrdv = 1;
      end else if (dat_out_return && out_pending_credit > 0) begin
        out_pending_credit--;
        m_dat_lcrdv = 1;
      end
    end
  end

  // Tracker and snoop engine stand-in: takes each DAT flit by its TxnID.
  localparam int TAKE_NONE = 0, TAKE_TRK = 1, TAKE_SE = 2, TAKE_SE_DROP = 3, TAKE_ALU = 4, TAKE_HOLD = 5;
  int take_mode[int];
  wire [11:0] din_txn = db_din_flit[`MHN_DAT_TXN];
  int din_mode;
  always_comb din_mode = take_mode.exists(int'(din_txn)) ? take_mode[int'(din_txn)] : TAKE_NONE;
  assign trk_din_take   = db_din_valid && (din_mode == TAKE_TRK || din_mode == TAKE_ALU || din_mode == TAKE_HOLD);
  assign trk_din_to_alu = db_din_valid && (din_mode == TAKE_ALU);
  assign trk_din_first_beat   = db_din_valid && (din_mode == TAKE_HOLD);
  assign se_din_take    = db_din_valid && (din_mode == TAKE_SE || din_mode == TAKE_SE_DROP);
  assign se_din_write   = db_din_valid && (din_mode == TAKE_SE);

  // EVENT QUEUES
  typedef struct {
    int trk;
    int err;
    int sent;
    int beat_err;
    bit ct;
  } mrd_t;
  typedef struct {
    int trk;
    int err;
    bit cancelled;
  } mwd_t;
  mrd_t mr_done_q[$];
  mwd_t mw_done_q[$];
  logic [`MHN_FLT_W-1:0] flt_q[$];
  int ds_done_q[$];
  int ar_cycle;
  always @(posedge clk) begin
    if (rst_n) begin
      if (mi_mr_done_valid)
        mr_done_q.push_back('{mi_mr_done_trk, mi_mr_done_err, mi_mr_done_sent, mi_mr_done_beat_err,
                              mi_mr_done_ct});
      if (mi_mw_done_valid) begin
        mw_done_q.push_back('{mi_mw_done_trk, mi_mw_done_err, mi_mw_done_cancelled});
        entry_line.delete(int'(mi_mw_done_trk));
      end
      if (mi_flt_valid) flt_q.push_back(mi_flt);
      if (db_flt_valid) flt_q.push_back(db_flt);
      if (db_ds_done_valid) ds_done_q.push_back(db_ds_done_trk);
      if (arvalid && arready) ar_cycle = cycle;
    end
  end

  // DRIVER TASKS
  task automatic tick(input int n = 1);
    repeat (n) @(negedge clk);
  endtask

  task automatic alloc(input int trk);
    @(negedge clk);
    trk_alloc_valid = 1;
    trk_alloc_trk   = 7'(trk);
    @(negedge clk);
    trk_alloc_valid = 0;
  endtask

  int mr_cycle;
  task automatic mr(input int trk, input longint line, input bit ct, input int txn);
    @(negedge clk);
    trk_mr_valid = 1;
    trk_mr_trk = 7'(trk);
    trk_mr_addr = 42'(line);
    trk_mr_ct = ct;
    trk_mr_tgt = 11'h021;
    trk_mr_txn = 12'(txn);
    trk_mr_resp = `MHN_ST_SC;
    trk_mr_opcode = `MHN_OP_READ_SHARED;
    trk_mr_req_txn = 12'(txn + 12'h400);
    mr_cycle = cycle;
    @(negedge clk);
    trk_mr_valid = 0;
  endtask

  // Tracker CAM stand-in: every entry holding the posted line matches, the
  // posting entry included. Entries with no posted write match at random, as
  // other tracker entries of the line would.
  longint entry_line[int];

  task automatic mw(input int trk, input longint line, input bit pall, input bit owes);
    @(negedge clk);
    entry_line[trk] = line;
    for (int i = 0; i < `MHN_TRK_N; i++)
      trk_mw_match[i] = entry_line.exists(i) ? (entry_line[i] == line) : 1'($urandom);
    trk_mw_valid = 1;
    trk_mw_trk = 7'(trk);
    trk_mw_addr = 42'(line);
    trk_mw_poison_all = pall;
    trk_mw_owes_resp = owes;
    @(negedge clk);
    trk_mw_valid = 0;
    trk_mw_match = '0;
    // the tracker's record read gives these a cycle after the post
    trk_mw_opcode = `MHN_OP_WRITE_BACK_FULL;
    trk_mw_txn = 12'(12'h300 + trk);
  endtask

  task automatic ds(input int trk, input int line, input logic [1:0] beats, input int txn,
                    input logic [3:0] resp_err = {`MHN_ERR_OK, `MHN_ERR_OK});
    @(negedge clk);
    trk_ds_valid = 1;
    trk_ds_trk = 7'(trk);
    trk_ds_line = 7'(line);
    trk_ds_beats = beats;
    trk_ds_tgt = 11'h033;
    trk_ds_txn = 12'(txn);
    trk_ds_opcode = `MHN_DAT_COMP_DATA;
    trk_ds_resp = `MHN_ST_UC;
    trk_ds_resp_err = resp_err;
    @(negedge clk);
    trk_ds_valid = 0;
  endtask

  function automatic logic [`MHN_DAT_W-1:0] dat_flit(input int txn, input int beat, input logic [255:0] data,
                                                     input logic [31:0] be, input logic [3:0] poison,
                                                     input int opcode);
    logic [`MHN_DAT_W-1:0] f;
    f = '0;
    f[`MHN_DAT_TGT] = HOME;
    f[`MHN_DAT_SRC] = dat_src;
    f[`MHN_DAT_TXN] = 12'(txn);
    f[`MHN_DAT_OPCODE] = 4'(opcode);
    f[`MHN_DAT_DATAID] = 1'(beat);
    f[`MHN_DAT_BE] = be;
    f[`MHN_DAT_DATA] = data;
    f[`MHN_DAT_POISON] = poison;
    return f;
  endfunction

  task automatic dat_in(input int txn, input int beat, input logic [255:0] data,
                        input logic [31:0] be, input logic [3:0] poison, input int opcode);
    logic [`MHN_DAT_W-1:0] f;
    f = dat_flit(txn, beat, data, be, poison, opcode);
    while (dat_in_credits == 0) @(negedge clk);
    @(negedge clk);
    dat_in_credits--;
    s_dat_flitv = 1;
    s_dat_flit  = f;
    @(negedge clk);
    s_dat_flitv = 0;
  endtask

  task automatic wait_q(input string what, ref int n_seen, input int want, input int limit = 300);
    int t;
    t = 0;
    while (n_seen < want && t < limit) begin
      @(negedge clk);
      t++;
    end
    check(n_seen >= want, {what, " arrived in time"});
  endtask

  function automatic logic [255:0] rand256();
    logic [255:0] v;
    for (int i = 0; i < 8; i++) v[32*i+:32] = $urandom;
    return v;
  endfunction

  // the expected CompData flit for one beat
  task automatic check_flit(input logic [`MHN_DAT_W-1:0] f, input int tgt, input int txn,
                            input int dbid, input int beat, input logic [255:0] data,
                            input logic [3:0] poison, input int resp_err, input string what);
    check(f[`MHN_DAT_TGT] == 11'(tgt), {what, ": TgtID"});
    check(f[`MHN_DAT_SRC] == HOME, {what, ": SrcID"});
    check(f[`MHN_DAT_TXN] == 12'(txn), {what, ": TxnID"});
    check(f[`MHN_DAT_OPCODE] == `MHN_DAT_COMP_DATA, {what, ": opcode"});
    check(f[`MHN_DAT_HOMENID] == HOME, {what, ": HomeNID"});
    check(f[`MHN_DAT_DBID] == 12'(dbid), {what, ": DBID"});
    check(f[`MHN_DAT_DATAID] == 1'(beat), {what, ": DataID"});
    check(f[`MHN_DAT_BE] == 32'hFFFF_FFFF, {what, ": byte enables"});
    check(f[`MHN_DAT_DATA] == data, {what, ": data"});
    check(f[`MHN_DAT_POISON] == poison, {what, ": poison"});
    check(f[`MHN_DAT_RESPERR] == 2'(resp_err), {what, ": RespErr"});
  endtask

  // collect n flits
  task automatic get_flits(input int n, output logic [`MHN_DAT_W-1:0] fl[$], input string what);
    int t;
    t = 0;
    while (out_q.size() < n && t < 400) begin
      @(negedge clk);
      t++;
    end
    check(out_q.size() == n, $sformatf("%s: %0d flits (saw %0d)", what, n, out_q.size()));
    fl = out_q;
    out_q.delete();
  endtask

  function automatic logic [255:0] beat_of(input logic [511:0] d, input int b);
    return d[256*b+:256];
  endfunction

  // TESTS
  task automatic t_read_cut_through();
    logic [`MHN_DAT_W-1:0] fl[$];
    longint line = 42'h1234;
    alloc(5);
    mr(5, line, 1, 12'h345);
    tick(1);
    check(ar_cycle == mr_cycle + 1, "AR valid the cycle after the read pulse");
    get_flits(2, fl, "read cut-through");
    if (fl.size() == 2) begin
      check_flit(fl[0], 11'h021, 12'h345, 5, 0, beat_of(pattern(line), 0), 0, 0, "ct beat 0");
      check_flit(fl[1], 11'h021, 12'h345, 5, 1, beat_of(pattern(line), 1), 0, 0, "ct beat 1");
      check(fl[0][`MHN_DAT_RESP] == `MHN_ST_SC, "ct Resp");
    end
    wait (mr_done_q.size() != 0);
    check(mr_done_q[0].trk == 5 && mr_done_q[0].sent == 3 && mr_done_q[0].err == 0,
          "read done: both beats sent, no error");
    mr_done_q.delete();
    // the line was also filled
    ds(5, 5, 2'b11, 12'h99);
    get_flits(2, fl, "send of filled line");
    if (fl.size() == 2) begin
      check_flit(fl[0], 11'h033, 12'h99, 5, 0, beat_of(pattern(line), 0), 0, 0, "send beat 0");
      check_flit(fl[1], 11'h033, 12'h99, 5, 1, beat_of(pattern(line), 1), 0, 0, "send beat 1");
    end
    tick(2);
    check(ds_done_q.size() == 1 && ds_done_q[0] == 5, "send done pulse");
    ds_done_q.delete();
  endtask

  task automatic t_read_no_credit();
    logic [`MHN_DAT_W-1:0] fl[$];
    longint line = 42'h2222;
    // all output credits taken away: beats stay in the buffer
    dat_out_return = 0;
    alloc(6);
    mr(6, line, 1, 12'h111);
    wait (mr_done_q.size() != 0);
    check(mr_done_q[0].trk == 6 && mr_done_q[0].sent == 0, "no credit: no beat cut through");
    mr_done_q.delete();
    ds(6, 6, 2'b11, 12'h111);
    tick(10);
    check(out_q.size() == 0, "no flit without credit");
    dat_out_return = 1;
    give_out_credits(2);
    get_flits(2, fl, "send after credits");
    if (fl.size() == 2) begin
      check_flit(fl[0], 11'h033, 12'h111, 6, 0, beat_of(pattern(line), 0), 0, 0, "late beat 0");
      check_flit(fl[1], 11'h033, 12'h111, 6, 1, beat_of(pattern(line), 1), 0, 0, "late beat 1");
    end
    ds_done_q.delete();
  endtask

  task automatic t_write_full();
    logic [255:0] d0 = rand256(), d1 = rand256();
    longint line = 42'h3000;
    alloc(9);
    take_mode[9] = TAKE_TRK;
    dat_in(9, 0, d0, '1, 4'h0, `MHN_DAT_COPY_BACK_WR_DATA);
    dat_in(9, 1, d1, '1, 4'h0, `MHN_DAT_COPY_BACK_WR_DATA);
    tick(3);
    mw(9, line, 0, 0);
    wait (mw_done_q.size() != 0);
    check(mw_done_q[0].trk == 9 && mw_done_q[0].err == 0 && !mw_done_q[0].cancelled,
          "full write done");
    mw_done_q.delete();
    check(mem_line(line) == {d1, d0}, "full write reached memory");
    check(last_wstrb[0] == '1 && last_wstrb[1] == '1, "full write WSTRB");
  endtask

  task automatic t_write_partial();
    logic [255:0] d0 = rand256();
    logic [511:0] exp;
    longint line = 42'h3001;
    alloc(10);
    take_mode[10] = TAKE_TRK;
    dat_in(10, 0, d0, 32'h0000_FFFF, 4'h0, `MHN_DAT_NON_COPY_BACK_WR_DATA);
    tick(3);
    mw(10, line, 0, 0);
    wait (mw_done_q.size() != 0);
    check(mw_done_q[0].trk == 10 && mw_done_q[0].err == 0, "partial write done");
    mw_done_q.delete();
    exp = pattern(line);
    exp[127:0] = d0[127:0];
    check(mem_line(line) == exp, "partial write merged in memory");
    check(last_wstrb[0] == 32'h0000_FFFF && last_wstrb[1] == 0, "partial WSTRB from byte valids");
  endtask

  task automatic t_fill_merge();
    logic [`MHN_DAT_W-1:0] fl[$];
    logic [255:0] d0 = rand256(), s0 = rand256(), s1 = rand256();
    logic [511:0] exp;
    longint line = 42'h4000;
    // requester bytes, then memory fills the rest
    alloc(11);
    take_mode[11] = TAKE_TRK;
    dat_in(11, 0, d0, 32'hF0F0_F0F0, 4'h0, `MHN_DAT_NON_COPY_BACK_WR_DATA);
    tick(3);
    mr(11, line, 0, 12'h011);
    wait (mr_done_q.size() != 0);
    check(mr_done_q[0].sent == 0, "no cut-through without ct");
    mr_done_q.delete();
    ds(11, 11, 2'b11, 12'h011);
    get_flits(2, fl, "merged line");
    exp = pattern(line);
    for (int i = 0; i < 32; i++) if (i % 8 >= 4) exp[8*i+:8] = d0[8*i+:8];
    if (fl.size() == 2) begin
      check(fl[0][`MHN_DAT_DATA] == exp[255:0], "requester bytes win over memory fill");
      check(fl[1][`MHN_DAT_DATA] == exp[511:256], "memory fills the rest");
    end
    // requester bytes, then snoop data fills the invalid bytes only
    alloc(12);
    take_mode[12] = TAKE_TRK;
    dat_in(12, 1, d0, 32'h0000_00FF, 4'h0, `MHN_DAT_NON_COPY_BACK_WR_DATA);
    tick(3);
    take_mode[12] = TAKE_SE;
    dat_in(12, 0, s0, '1, 4'h0, `MHN_DAT_SNP_RESP_DATA);
    dat_in(12, 1, s1, '1, 4'h0, `MHN_DAT_SNP_RESP_DATA);
    tick(3);
    ds(12, 12, 2'b11, 12'h012);
    get_flits(2, fl, "snoop merged line");
    exp = {s1, s0};
    exp[256+:64] = d0[63:0];
    if (fl.size() == 2) begin
      check(fl[0][`MHN_DAT_DATA] == exp[255:0], "snoop data beat 0");
      check(fl[1][`MHN_DAT_DATA] == exp[511:256], "requester bytes kept over snoop data");
    end
    // dropped snoop data writes nothing
    alloc(13);
    take_mode[13] = TAKE_SE_DROP;
    dat_in(13, 0, s0, '1, 4'h0, `MHN_DAT_SNP_RESP_DATA);
    tick(3);
    mw(13, 42'h4001, 0, 0);
    wait (mw_done_q.size() != 0);
    check(mw_done_q[0].trk == 13 && mw_done_q[0].err == 0, "empty line completes");
    mw_done_q.delete();
    check(!aw_count.exists(42'h4001), "empty line makes no AXI write");
    ds_done_q.delete();
  endtask

  task automatic t_errors();
    logic [`MHN_DAT_W-1:0] fl[$];
    logic [255:0] d0 = rand256(), d1 = rand256();
    longint line = 42'h5000;
    aw_count.delete(line);
    // write error, poison rewrite succeeds
    alloc(14);
    take_mode[14] = TAKE_TRK;
    dat_in(14, 0, d0, '1, 4'h0, `MHN_DAT_COPY_BACK_WR_DATA);
    dat_in(14, 1, d1, '1, 4'h0, `MHN_DAT_COPY_BACK_WR_DATA);
    tick(3);
    wr_fails[line] = 1;
    flt_q.delete();
    mw(14, line, 0, 0);
    wait (mw_done_q.size() != 0);
    check(mw_done_q[0].trk == 14 && mw_done_q[0].err == `MHN_ERR_DERR, "rewrite reports DERR");
    mw_done_q.delete();
    check(aw_count[line] == 2, "line written twice");
    check(mem_pz(line) == 8'hFF, "rewrite poisons every chunk");
    tick(4);
    check(
        flt_q.size() == 1 && flt_q[0][`MHN_FLT_CLASS] == `MHN_FC_AXI_WR_ERR &&
          flt_q[0][`MHN_FLT_ADDR] == {line, 6'd0} && flt_q[0][`MHN_FLT_TRK] == 14,
        "AXI_WR_ERR logged");
    check(
        flt_q.size() == 1 && flt_q[0][`MHN_FLT_OPCODE] == `MHN_OP_WRITE_BACK_FULL &&
          flt_q[0][`MHN_FLT_TXN] == 12'h30e,
        "AXI_WR_ERR carries the request opcode and TxnID");
    flt_q.delete();
    // second failure
    alloc(15);
    take_mode[15] = TAKE_TRK;
    dat_in(15, 0, d0, '1, 4'h0, `MHN_DAT_COPY_BACK_WR_DATA);
    tick(3);
    wr_fails[line+1] = 2;
    mw(15, line + 1, 0, 0);
    wait (mw_done_q.size() != 0);
    check(mw_done_q[0].trk == 15 && mw_done_q[0].err == `MHN_ERR_DERR, "lost write reports DERR");
    mw_done_q.delete();
    tick(4);
    check(
        flt_q.size() == 2 && flt_q[0][`MHN_FLT_CLASS] == `MHN_FC_AXI_WR_ERR &&
          flt_q[1][`MHN_FLT_CLASS] == `MHN_FC_AXI_WR_LOST,
        "AXI_WR_ERR then AXI_WR_LOST");
    flt_q.delete();
    // read error
    rd_err[line+2] = 2'b10;
    alloc(16);
    mr(16, line + 2, 1, 12'h016);
    get_flits(2, fl, "read with SLVERR");
    if (fl.size() == 2) begin
      check(fl[0][`MHN_DAT_RESPERR] == `MHN_ERR_DERR && fl[1][`MHN_DAT_RESPERR] == `MHN_ERR_DERR,
            "SLVERR gives DERR on CompData");
    end
    wait (mr_done_q.size() != 0);
    check(mr_done_q[0].err == `MHN_ERR_DERR, "read done carries DERR");
    check(mr_done_q[0].beat_err == {`MHN_ERR_DERR, `MHN_ERR_DERR} && mr_done_q[0].ct,
          "read done carries DERR for each beat of a cut-through read");
    mr_done_q.delete();
    rd_err1[line+3] = 2'b11;
    alloc(17);
    mr(17, line + 3, 0, 12'h017);
    wait (mr_done_q.size() != 0);
    check(mr_done_q[0].err == `MHN_ERR_NDERR, "DECERR on the second beat gives NDERR");
    check(mr_done_q[0].beat_err == {`MHN_ERR_NDERR, `MHN_ERR_OK} && !mr_done_q[0].ct,
          "DECERR on the second beat only: NDERR on beat 1, OK on beat 0");
    mr_done_q.delete();
    ds(17, 17, 2'b11, 12'h017, {`MHN_ERR_NDERR, `MHN_ERR_DERR});
    get_flits(2, fl, "send with a RespErr per beat");
    foreach (fl[i]) begin
      check(fl[i][`MHN_DAT_RESPERR] == (fl[i][`MHN_DAT_DATAID] ? `MHN_ERR_NDERR : `MHN_ERR_DERR),
            $sformatf("sent beat %0d carries its own RespErr", fl[i][`MHN_DAT_DATAID]));
    end
    tick(2);
    ds_done_q.delete();
    tick(4);
    check(
        flt_q.size() == 2 && flt_q[0][`MHN_FLT_CLASS] == `MHN_FC_AXI_RD_ERR &&
          flt_q[0][`MHN_FLT_TXN] == 12'h416 && flt_q[0][`MHN_FLT_OPCODE] == `MHN_OP_READ_SHARED,
        "AXI_RD_ERR logged with the request opcode and the requester's TxnID");
    flt_q.delete();
  endtask

  task automatic t_poison();
    logic [`MHN_DAT_W-1:0] fl[$];
    logic [255:0] d0 = rand256();
    longint line = 42'h6000;
    mem_poison[line] = 8'b1000_0101;
    alloc(18);
    mr(18, line, 1, 12'h018);
    get_flits(2, fl, "poisoned read");
    if (fl.size() == 2) begin
      check(fl[0][`MHN_DAT_POISON] == 4'b0101 && fl[1][`MHN_DAT_POISON] == 4'b1000,
            "RUSER poison on cut-through");
    end
    wait (mr_done_q.size() != 0);
    mr_done_q.delete();
    ds(18, 18, 2'b11, 12'h018);
    get_flits(2, fl, "poisoned send");
    if (fl.size() == 2) begin
      check(fl[0][`MHN_DAT_POISON] == 4'b0101 && fl[1][`MHN_DAT_POISON] == 4'b1000,
            "buffer keeps poison per chunk");
    end
    // poison-all write
    alloc(19);
    take_mode[19] = TAKE_TRK;
    dat_in(19, 0, d0, '1, 4'h0, `MHN_DAT_COPY_BACK_WR_DATA);
    dat_in(19, 1, d0, '1, 4'h2, `MHN_DAT_COPY_BACK_WR_DATA);
    tick(3);
    mw(19, line + 1, 0, 0);
    wait (mw_done_q.size() != 0);
    mw_done_q.delete();
    check(mem_pz(line + 1) == 8'h20, "write data poison reaches WUSER");
    mw(19, line + 1, 1, 0);
    wait (mw_done_q.size() != 0);
    mw_done_q.delete();
    check(mem_pz(line + 1) == 8'hFF && last_wuser[0] == 4'hF, "poison-all sets WUSER");
    ds_done_q.delete();
  endtask

  // Chunks not fully valid become valid and poisoned, so the whole line is
  // written with those chunks poisoned; a fully written chunk keeps its data.
  task automatic t_poison_unwritten();
    logic [255:0] d0 = rand256();
    longint line = 42'h6100;
    alloc(57);
    take_mode[57] = TAKE_TRK;
    dat_in(57, 0, d0, 32'h00FF_F0FF, 4'h0, `MHN_DAT_NON_COPY_BACK_WR_DATA);
    tick(3);
    @(negedge clk);
    trk_pu_lines[57] = 1'b1;
    @(negedge clk);
    trk_pu_lines = '0;
    mw(57, line, 0, 0);
    wait (mw_done_q.size() != 0);
    mw_done_q.delete();
    check(mem_pz(line) == 8'b1111_1010, "unwritten chunks poisoned, written chunks not");
    check(mem_data[line][63:0] == d0[63:0] && mem_data[line][191:128] == d0[191:128],
          "fully written chunks keep their data");
  endtask

  task automatic t_collapse();
    logic [255:0] a0 = rand256(), b0 = rand256(), c0 = rand256(), c1 = rand256();
    longint line = 42'h7000;
    // A in flight (B held), B partial waits, C whole cancels B
    b_block = 1;
    for (int t = 20; t <= 22; t++) begin
      alloc(t);
      take_mode[t] = TAKE_TRK;
    end
    dat_in(20, 0, a0, '1, 0, `MHN_DAT_COPY_BACK_WR_DATA);
    dat_in(20, 1, a0, '1, 0, `MHN_DAT_COPY_BACK_WR_DATA);
    dat_in(21, 0, b0, 32'h0000_000F, 0, `MHN_DAT_NON_COPY_BACK_WR_DATA);
    dat_in(22, 0, c0, '1, 0, `MHN_DAT_COPY_BACK_WR_DATA);
    dat_in(22, 1, c1, '1, 0, `MHN_DAT_COPY_BACK_WR_DATA);
    tick(3);
    mw(20, line, 0, 0);
    tick(10);
    mw(21, line, 0, 0);
    tick(2);
    mw(22, line, 0, 0);
    tick(20);
    check(mw_done_q.size() == 0, "the write taken over waits for the newer write to issue");
    check(aw_count[line] == 1, "only one write to the line in flight");
    b_block = 0;
    tick(30);
    check(
        mw_done_q.size() == 3 && mw_done_q[0].trk == 20 && !mw_done_q[0].cancelled &&
          mw_done_q[1].trk == 21 && mw_done_q[1].cancelled && mw_done_q[2].trk == 22 &&
          !mw_done_q[2].cancelled,
        "older unissued write cancelled, writes complete in order");
    mw_done_q.delete();
    check(aw_count[line] == 2 && mem_line(line) == {c1, c0}, "newest line in memory");
    // a write that owes a response is never cancelled
    b_block = 1;
    for (int t = 23; t <= 25; t++) begin
      alloc(t);
      take_mode[t] = TAKE_TRK;
    end
    dat_in(23, 0, a0, '1, 0, `MHN_DAT_COPY_BACK_WR_DATA);
    dat_in(24, 0, b0, '1, 0, `MHN_DAT_COPY_BACK_WR_DATA);
    dat_in(25, 0, c0, '1, 0, `MHN_DAT_COPY_BACK_WR_DATA);
    dat_in(25, 1, c1, '1, 0, `MHN_DAT_COPY_BACK_WR_DATA);
    tick(3);
    mw(23, line + 1, 0, 0);
    tick(10);
    mw(24, line + 1, 0, 1);
    tick(2);
    mw(25, line + 1, 0, 0);
    tick(20);
    check(mw_done_q.size() == 0, "owed write not cancelled");
    b_block = 0;
    tick(60);
    check(
        mw_done_q.size() == 3 && mw_done_q[0].trk == 23 && mw_done_q[1].trk == 24 &&
          mw_done_q[2].trk == 25,
        "three writes in post order");
    check(aw_count[line+1] == 3, "three AXI writes");
    mw_done_q.delete();
  endtask

  // Posts partial writes of one line with AW held, after two whole writes of
  // other lines that fill the AW queue. Returns the expected merged line.
  task automatic post_partials(input int trk0, input longint line, input int n,
                               input bit owes_first, inout logic [511:0] exp_d,
                               inout logic [7:0] exp_p, output logic [63:0] exp_s);
    exp_s = '0;
    for (int t = 0; t < 2; t++) begin
      alloc(trk0 + t);
      take_mode[trk0+t] = TAKE_TRK;
      dat_in(trk0 + t, 0, rand256(), '1, 0, `MHN_DAT_COPY_BACK_WR_DATA);
      dat_in(trk0 + t, 1, rand256(), '1, 0, `MHN_DAT_COPY_BACK_WR_DATA);
    end
    for (int k = 0; k < n; k++) begin
      alloc(trk0 + 2 + k);
      take_mode[trk0+2+k] = TAKE_TRK;
      for (int b = 0; b < 2; b++) begin
        logic [255:0] d = rand256();
        logic [ 31:0] be = rand_partial_be();
        logic [  3:0] pz = 4'($urandom);
        dat_in(trk0 + 2 + k, b, d, be, pz, `MHN_DAT_NON_COPY_BACK_WR_DATA);
        exp_d[256*b+:256] = merge_bytes(d, exp_d[256*b+:256], be);
        exp_p[4*b+:4] = merge_poison(pz, exp_p[4*b+:4], be);
        exp_s[32*b+:32] = exp_s[32*b+:32] | be;
      end
    end
    tick(3);
    bp_pct = 100;
    mw(trk0, line + 1, 0, 0);
    mw(trk0 + 1, line + 2, 0, 0);
    tick(20);
    for (int k = 0; k < n; k++) mw(trk0 + 2 + k, line, 0, owes_first && k == 0);
    tick(20);
    check(mw_done_q.size() == 0, "partial writes wait while AW is held");
  endtask

  // Three partial writes of one line with AW held make one AXI write with
  // the merged strobes, data and poison. An older write that owes a response
  // is never taken over.
  task automatic t_collapse_partial();
    logic [511:0] exp_d;
    logic [7:0] exp_p;
    logic [63:0] exp_s;
    longint line = 42'hD200;
    exp_d = mem_line(line);
    exp_p = mem_pz(line);
    post_partials(110, line, 3, 0, exp_d, exp_p, exp_s);
    bp_pct = 0;
    wait_mw(5);
    check(aw_count[line] == 1, "three partial writes make one AXI write");
    check({last_wstrb[1], last_wstrb[0]} == exp_s, "merged write strobes every written byte");
    check(mem_line(line) == exp_d, "merged write data");
    check(mem_pz(line) == exp_p, "merged write poison");
    foreach (mw_done_q[i]) begin
      int t = mw_done_q[i].trk;
      check(mw_done_q[i].err == 0, "merged writes done without error");
      check(mw_done_q[i].cancelled == (t == 112 || t == 113), $sformatf(
            "write %0d cancelled only when taken over", t));
    end
    mw_done_q.delete();
    // the oldest write owes a response: the two newer ones merge, the oldest stays
    line  = 42'hD210;
    exp_d = mem_line(line);
    exp_p = mem_pz(line);
    post_partials(115, line, 3, 1, exp_d, exp_p, exp_s);
    bp_pct = 0;
    wait_mw(5);
    check(aw_count[line] == 2, "a write owing a response is not taken over");
    check(mem_line(line) == exp_d && mem_pz(line) == exp_p, "owed write then merged write");
    foreach (mw_done_q[i]) begin
      int t = mw_done_q[i].trk;
      check(mw_done_q[i].cancelled == (t == 118), $sformatf(
            "write %0d cancelled only when taken over", t));
    end
    mw_done_q.delete();
    tick(4);
  endtask

  // Data nobody takes: the class names an unknown or quarantined source before the data.
  task automatic unexpected_from(input logic [10:0] src, input int txn, input int fclass,
                                 input string what);
    flt_q.delete();
    dat_src = src;
    dat_in(txn, 0, '0, '1, 0, `MHN_DAT_NON_COPY_BACK_WR_DATA);
    dat_src = WRITER;
    tick(5);
    check(flt_q.size() == 1, {what, ": one record"});
    if (flt_q.size() == 1) begin
      check(flt_q[0][`MHN_FLT_CLASS] == fclass, $sformatf("%s: class %0d, expected %0d", what,
            flt_q[0][`MHN_FLT_CLASS], fclass));
      check(flt_q[0][`MHN_FLT_TXN] == 12'(txn) && flt_q[0][`MHN_FLT_NID] == src,
            {what, ": TxnID and source"});
    end
    flt_q.delete();
  endtask

  task automatic t_unexpected();
    flt_q.delete();
    dat_in(12'h050, 0, '0, '1, 0, `MHN_DAT_COPY_BACK_WR_DATA);
    tick(5);
    check(
        flt_q.size() == 1 && flt_q[0][`MHN_FLT_CLASS] == `MHN_FC_UNEXP_DAT &&
          flt_q[0][`MHN_FLT_TXN] == 12'h050 && flt_q[0][`MHN_FLT_NID] == 11'h044,
        "unexpected DAT logged");
    flt_q.delete();
    unexpected_from(STRANGER, 12'h051, `MHN_FC_UNKNOWN_SRC, "DAT from an unknown source");
    unexpected_from(STALE_NODE, 12'h052, `MHN_FC_UNKNOWN_SRC, "DAT from an invalid slot's NID");
    unexpected_from(QUAR_NODE, 12'h053, `MHN_FC_QUARANTINED, "DAT from a quarantined slot");
    unexpected_from(WRITER, 12'h054, `MHN_FC_UNEXP_DAT, "DAT whose NID a lower slot matches first");
  endtask

  // Many reads with cut-through while a buffered send waits: all data delivered, none twice.
  task automatic t_stream();
    logic [511:0] exp_line[int];
    int beats_seen[int];
    int n = 24;
    int got;
    out_q.delete();
    for (int t = 0; t < n; t++) begin
      alloc(40 + t);
      exp_line[12'h200+t] = pattern(42'h8000 + t);
    end
    // a buffered line to send while R streams
    alloc(90);
    take_mode[90] = TAKE_TRK;
    begin
      logic [255:0] v0 = rand256(), v1 = rand256();
      dat_in(90, 0, v0, '1, 0, `MHN_DAT_COPY_BACK_WR_DATA);
      dat_in(90, 1, v1, '1, 0, `MHN_DAT_COPY_BACK_WR_DATA);
      exp_line[12'h190] = {v1, v0};
    end
    tick(3);
    fork
      for (int t = 0; t < n; t++) mr(40 + t, 42'h8000 + t, 1, 12'h200 + t);
      begin
        tick(LAT + 4);
        ds(90, 90, 2'b11, 12'h190);
      end
    join
    tick(LAT + 80);
    // unsent beats go out from the buffer
    foreach (mr_done_q[i]) begin
      if (mr_done_q[i].sent != 3) begin
        int t = mr_done_q[i].trk - 40;
        ds(40 + t, 40 + t, 2'(~mr_done_q[i].sent), 12'h200 + t);
      end
    end
    check(mr_done_q.size() == n, "every streamed read done");
    mr_done_q.delete();
    tick(40);
    got = 0;
    foreach (out_q[i]) begin
      int txn = out_q[i][`MHN_DAT_TXN];
      int b = out_q[i][`MHN_DAT_DATAID];
      if (exp_line.exists(txn)) begin
        got++;
        check(out_q[i][`MHN_DAT_DATA] == exp_line[txn][256*b+:256], $sformatf(
              "stream data txn %0h beat %0d", txn, b));
        beats_seen[txn*2+b] = beats_seen.exists(txn * 2 + b) ? beats_seen[txn*2+b] + 1 : 1;
      end
    end
    check(got == 2 * (n + 1), $sformatf("stream beats delivered (%0d)", got));
    foreach (beats_seen[k]) check(beats_seen[k] == 1, "each beat once");
    out_q.delete();
    ds_done_q.delete();
  endtask

  // Reset in mid-traffic, then a read in the first cycle after reset.
  task automatic t_reset();
    logic [`MHN_DAT_W-1:0] fl[$];
    alloc(30);
    mr(30, 42'h9000, 1, 12'h030);
    tick(3);
    @(negedge clk);
    rst_n = 0;
    ar_q.delete();
    aw_q.delete();
    b_q.delete();
    rd_id_out = '{default: 0};
    wr_id_out = '{default: 0};
    wr_line_out.delete();
    entry_line.delete();
    w_beat = 0;
    tick(4);
    out_q.delete();
    mr_done_q.delete();
    out_pending_credit = 0;
    dat_in_credits = 0;
    rst_n = 1;
    mr(31, 42'h9001, 1, 12'h031);
    give_out_credits(4);
    get_flits(2, fl, "read right after reset");
    if (fl.size() == 2)
      check(fl[0][`MHN_DAT_DATA] == beat_of(pattern(42'h9001), 0), "post-reset data");
    wait (mr_done_q.size() != 0);
    check(mr_done_q[0].trk == 31, "post-reset read done");
    mr_done_q.delete();
  endtask

  // ATOMICS PORT AND ALU OPERAND MONITORS
  int at_brd_acc = 0, at_bwr_acc = 0, at_rd_cnt = 0;
  logic [255:0] at_rd_data;
  logic [3:0] at_rd_poison;
  logic [`MHN_DAT_W-1:0] alu_q[$];
  always @(posedge clk) begin
    if (rst_n) begin
      if (at_brd_valid && db_at_brd_ready) at_brd_acc++;
      if (at_bwr_valid && db_at_bwr_ready) at_bwr_acc++;
      if (db_at_brd_rvalid) begin
        at_rd_cnt++;
        at_rd_data   = db_at_brd_data;
        at_rd_poison = db_at_brd_poison;
      end
      if (db_din_valid && trk_din_take && trk_din_to_alu) alu_q.push_back(db_din_flit);
    end
  end

  task automatic at_read(input int line, input int beat, output logic [255:0] data,
                         output logic [3:0] poison);
    int acc = at_brd_acc, cnt = at_rd_cnt, t = 0;
    @(negedge clk);
    at_brd_valid = 1;
    at_brd_line  = 7'(line);
    at_brd_beat  = 1'(beat);
    while (at_brd_acc == acc && t < 50) begin
      @(negedge clk);
      t++;
    end
    at_brd_valid = 0;
    @(negedge clk);
    check(at_rd_cnt == cnt + 1, "at_brd returns one cycle after acceptance");
    data   = at_rd_data;
    poison = at_rd_poison;
  endtask

  task automatic at_write(input int line, input int beat, input logic [255:0] data,
                          input logic [31:0] be);
    int acc = at_bwr_acc, t = 0;
    @(negedge clk);
    at_bwr_valid = 1;
    at_bwr_line  = 7'(line);
    at_bwr_beat  = 1'(beat);
    at_bwr_data  = data;
    at_bwr_be    = be;
    while (at_bwr_acc == acc && t < 50) begin
      @(negedge clk);
      t++;
    end
    check(at_bwr_acc == acc + 1, "at_bwr accepted");
    at_bwr_valid = 0;
  endtask

  function automatic logic [255:0] merge_bytes(input logic [255:0] newer, input logic [255:0] older,
                                               input logic [31:0] be);
    logic [255:0] r;
    for (int i = 0; i < 32; i++) r[8*i+:8] = be[i] ? newer[8*i+:8] : older[8*i+:8];
    return r;
  endfunction

  // chunk poison after bytes be of a source with poison np land over poison op
  function automatic logic [3:0] merge_poison(input logic [3:0] np, input logic [3:0] op,
                                              input logic [31:0] be);
    logic [3:0] r;
    for (int c = 0; c < 4; c++) begin
      if (&be[8*c+:8]) r[c] = np[c];
      else if (|be[8*c+:8]) r[c] = op[c] | np[c];
      else r[c] = op[c];
    end
    return r;
  endfunction

  function automatic logic [31:0] rand_partial_be();
    logic [31:0] be;
    be = $urandom;
    if (be == 0 || be == '1) be = 32'h00FF_0F01;
    return be;
  endfunction

  // LINE COPY
  // A copy fills the invalid bytes of the destination line from a whole
  // source line and takes the source's chunk poison where it fills a chunk.
  task automatic line_copy(input int src, input int dst);
    int t = 0;
    while (!db_cp_ready && t < 50) begin
      @(negedge clk);
      t++;
    end
    check(db_cp_ready, "copy unit idle");
    trk_cp_valid = 1;
    trk_cp_src   = 7'(src);
    trk_cp_dst   = 7'(dst);
    @(negedge clk);
    trk_cp_valid = 0;
    t = 0;
    while (!db_cp_done_valid && t < 100) begin
      @(negedge clk);
      t++;
    end
    check(db_cp_done_valid && db_cp_done_trk == 7'(dst) && db_cp_done_src == 7'(src),
          "copy done names its lines");
    @(negedge clk);
    check(!db_cp_done_valid, "copy done is one pulse");
  endtask

  // Snoop data that arrives after a copy or a memory fill replaces those
  // bytes, since only the owner's data is newer than them.
  task automatic t_snoop_after_copy(input int src, input int dst);
    logic [`MHN_DAT_W-1:0] fl[$];
    logic [255:0] a0 = rand256(), a1 = rand256(), s0 = rand256(), s1 = rand256();
    logic [31:0] be0 = 32'h0007_F000;
    alloc(src);
    alloc(dst);
    take_mode[src] = TAKE_TRK;
    dat_in(src, 0, a0, '1, 4'b0000, `MHN_DAT_NON_COPY_BACK_WR_DATA);
    dat_in(src, 1, a1, '1, 4'b0000, `MHN_DAT_NON_COPY_BACK_WR_DATA);
    tick(4);
    line_copy(src, dst);
    take_mode[dst] = TAKE_SE;
    dat_in(dst, 0, s0, be0, 4'b0000, `MHN_DAT_SNP_RESP_DATA_PTL);
    dat_in(dst, 1, s1, 32'h0000_0000, 4'b0000, `MHN_DAT_SNP_RESP_DATA_PTL);
    tick(4);
    ds(dst, dst, 2'b11, 12'(dst));
    get_flits(2, fl, "copied line with later snoop data");
    if (fl.size() == 2) begin
      check(fl[0][`MHN_DAT_DATA] == merge_bytes(s0, a0, be0), "snoop bytes replace copied bytes");
      check(fl[1][`MHN_DAT_DATA] == a1, "copied beat without snoop bytes unchanged");
    end
    ds_done_q.delete();
  endtask

  // A copy-filled line whose source write failed keeps only the chunks its
  // own data filled whole; the others are poisoned, before or after the copy.
  task automatic t_copy_stale(input int src, input int dst, input bit stale_first);
    logic [`MHN_DAT_W-1:0] fl[$];
    logic [255:0] a0 = rand256(), a1 = rand256(), d0 = rand256();
    logic [31:0] be0 = 32'h00FF_FFF0;
    alloc(src);
    alloc(dst);
    take_mode[src] = TAKE_TRK;
    take_mode[dst] = TAKE_TRK;
    dat_in(src, 0, a0, '1, 4'b0000, `MHN_DAT_NON_COPY_BACK_WR_DATA);
    dat_in(src, 1, a1, '1, 4'b0000, `MHN_DAT_NON_COPY_BACK_WR_DATA);
    dat_in(dst, 0, d0, be0, 4'b0000, `MHN_DAT_NON_COPY_BACK_WR_DATA);
    tick(4);
    if (stale_first) begin
      @(negedge clk);
      trk_cp_stale_lines[dst] = 1'b1;
      @(negedge clk);
      trk_cp_stale_lines = '0;
    end
    line_copy(src, dst);
    if (!stale_first) begin
      @(negedge clk);
      trk_cp_stale_lines[dst] = 1'b1;
      @(negedge clk);
      trk_cp_stale_lines = '0;
    end
    ds(dst, dst, 2'b11, 12'(dst));
    get_flits(2, fl, "copy-filled line after its source failed");
    if (fl.size() == 2) begin
      check(fl[0][`MHN_DAT_DATA] == merge_bytes(d0, a0, be0), "data bytes kept under the poison");
      check(fl[0][`MHN_DAT_POISON] == 4'b1001, $sformatf(
            "chunks the own write filled whole stay unpoisoned (%b)", fl[0][`MHN_DAT_POISON]));
      check(fl[1][`MHN_DAT_POISON] == 4'b1111, "copied beat poisoned whole");
    end
    ds(src, src, 2'b11, 12'(src));
    get_flits(2, fl, "source of the stale copy");
    if (fl.size() == 2) begin
      check(fl[0][`MHN_DAT_POISON] == 4'b0000 && fl[1][`MHN_DAT_POISON] == 4'b0000, "source line unchanged");
    end
    ds_done_q.delete();
  endtask

  task automatic t_line_copy(input int src, input int dst);
    logic [`MHN_DAT_W-1:0] fl[$];
    logic [255:0] a0 = rand256(), a1 = rand256(), d1 = rand256();
    logic [31:0] be = rand_partial_be();
    alloc(src);
    alloc(dst);
    take_mode[src] = TAKE_TRK;
    take_mode[dst] = TAKE_TRK;
    dat_in(src, 0, a0, '1, 4'b0010, `MHN_DAT_NON_COPY_BACK_WR_DATA);
    dat_in(src, 1, a1, '1, 4'b1000, `MHN_DAT_NON_COPY_BACK_WR_DATA);
    dat_in(dst, 1, d1, be, 4'b0001, `MHN_DAT_NON_COPY_BACK_WR_DATA);
    tick(4);
    line_copy(src, dst);
    ds(dst, dst, 2'b11, 12'(dst));
    get_flits(2, fl, "copied line");
    if (fl.size() == 2) begin
      check(fl[0][`MHN_DAT_DATA] == a0 && fl[0][`MHN_DAT_POISON] == 4'b0010,
            "empty beat takes the source beat and its poison");
      check(fl[1][`MHN_DAT_DATA] == merge_bytes(d1, a1, be), "written bytes kept over the copy");
      check(fl[1][`MHN_DAT_POISON] == merge_poison(4'b1000, merge_poison(4'b0001, 4'b0000, be), ~be),
            "chunk poison merged as for a memory fill");
    end
    ds(src, src, 2'b11, 12'(src));
    get_flits(2, fl, "source line");
    if (fl.size() == 2) begin
      check(fl[0][`MHN_DAT_DATA] == a0 && fl[1][`MHN_DAT_DATA] == a1, "source line unchanged");
    end
    ds_done_q.delete();
  endtask

  task automatic wait_ar(input int n);
    int t = 0;
    while (ar_total < n && t < 2000) begin
      @(negedge clk);
      t++;
    end
    check(ar_total >= n, $sformatf("%0d ARs issued (saw %0d)", n, ar_total));
  endtask

  task automatic wait_mr(input int n, input int limit = 3000);
    int t = 0;
    while (mr_done_q.size() < n && t < limit) begin
      @(negedge clk);
      t++;
    end
    check(mr_done_q.size() == n, $sformatf("%0d reads done (saw %0d)", n, mr_done_q.size()));
  endtask

  task automatic wait_mw(input int n, input int limit = 3000);
    int t = 0;
    while (mw_done_q.size() < n && t < limit) begin
      @(negedge clk);
      t++;
    end
    check(mw_done_q.size() == n, $sformatf("%0d writes done (saw %0d)", n, mw_done_q.size()));
  endtask

  // R beats of many IDs, every first beat before any second beat, all to one bank pair, into
  // partly written lines: every fill must merge into its line.
  task automatic t_fill_one_bank(input int mode);
    localparam int N = 40;
    logic [255:0] rd[N][2];
    logic [31:0] rbe[N][2];
    logic [3:0] rp[N][2];
    logic [255:0] xd[8];
    logic [`MHN_DAT_W-1:0] fl[$];
    int ar0;
    for (int k = 0; k < N; k++) begin
      int t = 2 * k;
      longint line = 42'hA000 + k + 64 * mode;
      alloc(t);
      take_mode[t] = TAKE_TRK;
      mem_poison[line] = 8'($urandom);
      for (int b = 0; b < 2; b++) begin
        rd[k][b]  = rand256();
        rbe[k][b] = rand_partial_be();
        rp[k][b]  = 4'($urandom);
        dat_in(t, b, rd[k][b], rbe[k][b], rp[k][b], `MHN_DAT_NON_COPY_BACK_WR_DATA);
      end
    end
    tick(4);
    r_block = 1;
    r_mode = mode;
    ar0 = ar_total;
    for (int k = 0; k < N; k++) mr(2 * k, 42'hA000 + k + 64 * mode, 0, 12'h300 + k);
    wait_ar(ar0 + N);
    tick(lat_max + 2);
    // DAT in to other lines of the same banks while the fills land
    for (int j = 0; j < 8; j++) begin
      alloc(100 + 2 * j);
      take_mode[100+2*j] = TAKE_TRK;
      xd[j] = rand256();
    end
    r_block = 0;
    for (int j = 0; j < 8; j++)
      dat_in(100 + 2 * j, j % 2, xd[j], '1, 4'(j), `MHN_DAT_COPY_BACK_WR_DATA);
    wait_mr(N);
    mr_done_q.delete();
    for (int j = 0; j < 8; j++) begin
      ds(100 + 2 * j, 100 + 2 * j, 2'(1 << (j % 2)), 12'h380 + j);
      get_flits(1, fl, "DAT in written beside the fills");
      if (fl.size() == 1)
        check(fl[0][`MHN_DAT_DATA] == xd[j] && fl[0][`MHN_DAT_POISON] == 4'(j),
              "DAT in beside fills kept");
    end
    for (int k = 0; k < N; k++) begin
      longint line = 42'hA000 + k + 64 * mode;
      ds(2 * k, 2 * k, 2'b11, 12'h300 + k);
      get_flits(2, fl, "partly written line after interleaved fills");
      if (fl.size() == 2) begin
        for (int b = 0; b < 2; b++) begin
          check(fl[b][`MHN_DAT_DATA] == merge_bytes(rd[k][b], beat_of(mem_line(line), b), rbe[k][b]
                ), $sformatf("line %0d beat %0d: requester bytes kept, memory fills the rest", k, b
                ));
          check(fl[b][`MHN_DAT_POISON] == merge_poison(rp[k][b], mem_pz(line) [4*b+:4], rbe[k][b]),
                $sformatf("line %0d beat %0d: chunk poison merged", k, b));
        end
      end
    end
    tick(4);
    ds_done_q.delete();
    r_mode = 0;
  endtask

  // More reads than AXI IDs: the rest wait in the read queue, nothing is corrupted.
  task automatic t_id_exhaust();
    localparam int N = 80;
    int ar0, got;
    int beats_seen[int];
    ar0 = ar_total;
    out_q.delete();
    for (int t = 0; t < N; t++) alloc(t);
    r_block = 1;
    for (int t = 0; t < N; t++) mr(t, 42'hB000 + t, 1, 12'h400 + t);
    tick(100);
    check(ar_total - ar0 == `MHN_AXI_ID_N, $sformatf(
          "only 64 reads on AXI while R is held (%0d)", ar_total - ar0));
    check(rd_outstanding() == `MHN_AXI_ID_N, "every ID in use");
    r_block = 0;
    wait_mr(N);
    foreach (mr_done_q[i]) begin
      if (mr_done_q[i].sent != 3) begin
        int t = mr_done_q[i].trk;
        ds(t, t, 2'(~mr_done_q[i].sent), 12'h400 + t);
      end
    end
    mr_done_q.delete();
    tick(100);
    got = 0;
    foreach (out_q[i]) begin
      int txn = out_q[i][`MHN_DAT_TXN];
      int b = out_q[i][`MHN_DAT_DATAID];
      if (txn >= 12'h400 && txn < 12'h400 + N) begin
        got++;
        check(out_q[i][`MHN_DAT_DATA] == beat_of(pattern(42'hB000 + txn - 12'h400), b), $sformatf(
              "queued read data txn %0h beat %0d", txn, b));
        check(out_q[i][`MHN_DAT_DBID] == 12'(txn - 12'h400), "queued read DBID");
        beats_seen[txn*2+b] = beats_seen.exists(txn * 2 + b) ? beats_seen[txn*2+b] + 1 : 1;
      end
    end
    check(got == 2 * N, $sformatf("every queued read beat delivered (%0d)", got));
    foreach (beats_seen[k]) check(beats_seen[k] == 1, "queued read beat once");
    out_q.delete();
    ds_done_q.delete();
  endtask

  // Reads wait in the read table while a new read comes in the cycle after
  // each one finishes, as they do from a full tracker. The AR order must be
  // the order of the reads, so no waiting read is passed by newer ones.
  task automatic t_read_order();
    localparam int FIRST = 100;
    localparam int MORE = 400;
    longint want[$];
    int pending[$];
    int n0, issued, k, first_bad;
    n0 = ar_lines.size();
    mr_done_q.delete();
    for (int t = 0; t < FIRST; t++) alloc(t);
    r_block = 1;
    for (int t = 0; t < FIRST; t++) begin
      mr(t, 42'hC000 + t, 0, 12'h600 + t);
      want.push_back(42'hC000 + t);
    end
    r_block = 0;
    issued = 0;
    k = 0;
    while (issued < MORE && k < 20000) begin
      @(negedge clk);
      trk_alloc_valid = 0;
      trk_mr_valid = 0;
      if (pending.size() != 0) begin
        int t = pending.pop_front();
        longint line = 42'hD000 + issued;
        trk_mr_valid = 1;
        trk_mr_trk = 7'(t);
        trk_mr_addr = 42'(line);
        trk_mr_ct = 0;
        trk_mr_tgt = 11'h021;
        trk_mr_txn = 12'(12'h700 + t);
        trk_mr_resp = `MHN_ST_SC;
        want.push_back(line);
        issued++;
      end
      if (mr_done_q.size() != 0) begin
        mrd_t d = mr_done_q.pop_front();
        int t = d.trk;
        trk_alloc_valid = 1;
        trk_alloc_trk = 7'(t);
        pending.push_back(t);
      end
      k++;
    end
    @(negedge clk);
    trk_alloc_valid = 0;
    trk_mr_valid = 0;
    check(issued == MORE, $sformatf("%0d new reads issued (%0d)", MORE, issued));
    k = 0;
    while (ar_lines.size() - n0 < want.size() && k < 3000) begin
      @(negedge clk);
      k++;
    end
    k = 0;
    while (rd_outstanding() != 0 && k < 3000) begin
      @(negedge clk);
      k++;
    end
    check(rd_outstanding() == 0, "every read ID free at the end");
    first_bad = -1;
    for (int i = 0; i < want.size() && first_bad < 0; i++)
      if (n0 + i >= ar_lines.size() || ar_lines[n0+i] != want[i]) first_bad = i;
    check(ar_lines.size() - n0 == want.size(), $sformatf("one AR per read (%0d of %0d)", ar_lines.size() - n0,
                                                          want.size()));
    check(first_bad < 0, $sformatf("AR order is the read order (first differs at read %0d)", first_bad));
    tick(3 * LAT);
    mr_done_q.delete();
  endtask

  // ALU ports and the operand path
  task automatic t_atomic_ports();
    logic [`MHN_DAT_W-1:0] fl[$];
    logic [255:0] d0 = rand256(), d1 = rand256(), n0 = rand256(), op = rand256(), rdat;
    logic [ 3:0] rpz;
    logic [31:0] be = 32'h0000_0FFF;  // chunk 0 whole, chunk 1 in part
    alloc(61);
    take_mode[61] = TAKE_TRK;
    dat_in(61, 0, d0, '1, 4'b0011, `MHN_DAT_COPY_BACK_WR_DATA);
    dat_in(61, 1, d1, '1, 4'b0100, `MHN_DAT_COPY_BACK_WR_DATA);
    tick(3);
    at_read(61, 0, rdat, rpz);
    check(rdat == d0 && rpz == 4'b0011, "at_brd returns the line beat and its poison");
    at_read(61, 1, rdat, rpz);
    check(rdat == d1 && rpz == 4'b0100, "at_brd beat 1");
    at_write(61, 0, n0, be);
    tick(1);
    at_read(61, 0, rdat, rpz);
    check(rdat == merge_bytes(n0, d0, be), "at_bwr overwrites the bytes it enables");
    check(rpz == 4'b0010, "at_bwr: whole chunk takes clean poison, partial chunk keeps it");
    // operand beat to the ALU does not enter the line and is not unexpected
    flt_q.delete();
    alu_q.delete();
    take_mode[61] = TAKE_ALU;
    dat_in(61, 0, op, '1, 4'b0000, `MHN_DAT_NON_COPY_BACK_WR_DATA);
    tick(4);
    check(alu_q.size() == 1 && alu_q[0][`MHN_DAT_DATA] == op, "operand shown on the DAT input bus");
    check(flt_q.size() == 0, "operand not logged as unexpected");
    take_mode[61] = TAKE_TRK;
    ds(61, 61, 2'b11, 12'h061);
    get_flits(2, fl, "line after ALU write and operand");
    if (fl.size() == 2) begin
      check(fl[0][`MHN_DAT_DATA] == merge_bytes(n0, d0, be), "operand left the line alone");
      check(fl[0][`MHN_DAT_POISON] == 4'b0010 && fl[1][`MHN_DAT_POISON] == 4'b0100,
            "line poison after ALU write");
    end
    // ALU ports under a stream of fills into the same banks
    begin
      int a0 = at_bwr_acc;
      for (int k = 0; k < 16; k++) alloc(62 + 2 * k);
      fork
        for (int k = 0; k < 16; k++) mr(62 + 2 * k, 42'hC000 + k, 0, 12'h500 + k);
        for (int k = 0; k < 8; k++) begin
          at_read(61, k % 2, rdat, rpz);
          at_write(61, 1, rdat, 32'h0000_0001);
        end
      join
      wait_mr(16);
      mr_done_q.delete();
      check(at_bwr_acc == a0 + 8, "ALU writes all accepted under fills");
    end
    tick(4);
    ds_done_q.delete();
  endtask

  // ALU reads of a row wait while the row's fill is in flight and while another row of
  // the bank takes the bank. Each case runs at three distances from the fill's R beat.
  task automatic t_atomic_read_wait();
    logic [255:0] old, rdat;
    logic [  3:0] rpz;
    for (int d = 0; d < 3; d++) begin
      for (int b = 0; b < 2; b++) begin
        int t = 70 + 4 * d + 2 * b;
        longint line = 42'hD000 + 2 * d + b;
        alloc(t);
        take_mode[t] = TAKE_TRK;
        old = rand256();
        dat_in(t, b, old, '1, 4'h0, `MHN_DAT_NON_COPY_BACK_WR_DATA);
        tick(3);
        alloc(t);
        mr(t, line, 0, 12'h600 + t);
        @(posedge clk iff (rvalid && rready && (rlast == (b == 1))));
        tick(d);
        at_read(t, b, rdat, rpz);
        check(rdat == beat_of(mem_line(line), b), $sformatf(
              "ALU read %0d cycles after the R beat of its own row (beat %0d) gets the fill", d, b));
        wait_mr(1);
        mr_done_q.delete();
      end
    end
    for (int d = 0; d < 3; d++) begin
      for (int b = 0; b < 2; b++) begin
        int t = 90 + 4 * d + 2 * b;
        int f = 110 + 4 * d + 2 * b;
        longint line = 42'hD100 + 2 * d + b;
        alloc(t);
        take_mode[t] = TAKE_TRK;
        old = rand256();
        dat_in(t, b, old, '1, 4'h0, `MHN_DAT_NON_COPY_BACK_WR_DATA);
        alloc(f);
        tick(3);
        mr(f, line, 0, 12'h680 + f);
        @(posedge clk iff (rvalid && rready && (rlast == (b == 1))));
        tick(d);
        at_read(t, b, rdat, rpz);
        check(rdat == old, $sformatf(
              "ALU read %0d cycles after a fill R beat of its bank (beat %0d) gets its own row", d, b));
        wait_mr(1);
        mr_done_q.delete();
      end
    end
    tick(4);
    ds_done_q.delete();
  endtask

  // A poisoned line sets every strobe: posted poisoned, or rewritten after a write error.
  task automatic t_poisoned_strobes();
    logic [255:0] d0 = rand256();
    longint line = 42'hD000;
    alloc(63);
    take_mode[63] = TAKE_TRK;
    dat_in(63, 0, d0, 32'h0000_00F0, 4'h0, `MHN_DAT_NON_COPY_BACK_WR_DATA);
    tick(3);
    mw(63, line, 1, 0);
    wait_mw(1);
    mw_done_q.delete();
    check(last_wstrb[0] == '1 && last_wstrb[1] == '1, "poison-all line: every strobe set");
    check(mem_pz(line) == 8'hFF, "poison-all line: every chunk poisoned in memory");
    // a poisoned line with no valid byte still reaches memory
    alloc(64);
    mw(64, line + 1, 1, 0);
    wait_mw(1);
    mw_done_q.delete();
    check(aw_count.exists(line + 1) && mem_pz(line + 1) == 8'hFF, "empty poisoned line written");
    // rewrite after an error sets every strobe
    alloc(65);
    take_mode[65] = TAKE_TRK;
    dat_in(65, 1, d0, 32'hF000_0000, 4'h0, `MHN_DAT_NON_COPY_BACK_WR_DATA);
    tick(3);
    wr_fails[line+2] = 1;
    mw(65, line + 2, 0, 0);
    wait_mw(1);
    mw_done_q.delete();
    check(aw_count[line+2] == 2 && last_wstrb[0] == '1 && last_wstrb[1] == '1,
          "poisoned rewrite sets every strobe");
    check(mem_pz(line + 2) == 8'hFF, "poisoned rewrite poisons every chunk");
    tick(6);
    flt_q.delete();
  endtask

  // A newer whole line must not cancel a poisoned rewrite that waits for room.
  int aw_hold_pct = -1;
  task automatic t_rewrite_not_cancelled();
    logic [255:0] a0 = rand256(), c0 = rand256(), c1 = rand256();
    longint line = 42'hD100;
    for (int t = 66; t <= 69; t++) begin
      alloc(t);
      take_mode[t] = TAKE_TRK;
      dat_in(t, 0, t == 69 ? c0 : a0, '1, 0, `MHN_DAT_COPY_BACK_WR_DATA);
      dat_in(t, 1, t == 69 ? c1 : a0, '1, 0, `MHN_DAT_COPY_BACK_WR_DATA);
    end
    tick(3);
    b_block = 1;
    wr_fails[line] = 1;
    mw(66, line, 0, 0);
    tick(30);
    // fill the AW queue so the rewrite cannot start
    bp_pct = 100;
    mw(67, line + 1, 0, 0);
    mw(68, line + 2, 0, 0);
    tick(20);
    b_block = 0;
    tick(20);
    mw(69, line, 0, 0);
    tick(20);
    check(mw_done_q.size() == 0, "rewrite not cancelled by a newer whole line");
    bp_pct = 0;
    wait_mw(4);
    foreach (mw_done_q[i])
      if (mw_done_q[i].trk == 66)
        check(!mw_done_q[i].cancelled && mw_done_q[i].err == `MHN_ERR_DERR, "rewrite completes");
    mw_done_q.delete();
    check(aw_count[line] == 3, "failed write, rewrite, newer write");
    check(mem_line(line) == {c1, c0} && mem_pz(line) == 8'h00,
          "newer line lands after the rewrite");
    tick(6);
    flt_q.delete();
  endtask

  // From the cycle after an error B until the B of the poisoned rewrite, the
  // entry is flagged so the tracker forwards no read from its line.
  int watch_trk = -1;
  longint watch_line;
  bit watch_window = 0;
  int watch_cycles = 0;
  int watch_wrong = 0;
  always @(posedge clk) begin
    if (rst_n && watch_trk >= 0) begin
      if (mi_mw_rewrite[watch_trk] != watch_window) watch_wrong++;
      if (watch_window) watch_cycles++;
      if (bvalid && bready && b_now_line == watch_line) begin
        if (bresp != 2'b00 && !watch_window) watch_window = 1;
        else if (watch_window) watch_window = 0;
      end
    end
  end

  task automatic t_rewrite_window();
    logic [255:0] d0 = rand256();
    longint line = 42'hD300;
    alloc(120);
    take_mode[120] = TAKE_TRK;
    dat_in(120, 0, d0, '1, 0, `MHN_DAT_COPY_BACK_WR_DATA);
    dat_in(120, 1, d0, '1, 0, `MHN_DAT_COPY_BACK_WR_DATA);
    tick(3);
    wr_fails[line] = 1;
    b_lat_min = 6;
    b_lat_max = 6;
    watch_line = line;
    watch_trk = 120;
    watch_cycles = 0;
    watch_wrong = 0;
    mw(120, line, 0, 0);
    wait_mw(1);
    tick(2);
    watch_trk = -1;
    check(watch_wrong == 0, $sformatf(
          "rewrite flag exactly from error B to rewrite B (%0d wrong)", watch_wrong));
    check(watch_cycles >= 8, $sformatf("rewrite window seen (%0d cycles)", watch_cycles));
    check(mw_done_q[0].trk == 120 && mw_done_q[0].err == `MHN_ERR_DERR, "rewrite done with DERR");
    check(mi_mw_rewrite == '0, "no rewrite flag left");
    mw_done_q.delete();
    b_lat_min = 4;
    b_lat_max = 4;
    tick(6);
    flt_q.delete();
  endtask

  // A write and its rewrite both fail with different errors: the done report
  // carries NDERR whichever of the two B responses was DECERR.
  task automatic t_rewrite_error_mix();
    longint line = 42'hD400;
    flt_q.delete();
    for (int k = 0; k < 2; k++) begin
      alloc(121 + k);
      take_mode[121+k] = TAKE_TRK;
      dat_in(121 + k, 0, rand256(), '1, 0, `MHN_DAT_COPY_BACK_WR_DATA);
      dat_in(121 + k, 1, rand256(), '1, 0, `MHN_DAT_COPY_BACK_WR_DATA);
    end
    tick(3);
    // DECERR, then SLVERR on the rewrite
    wr_decerr[line] = 1;
    wr_fails[line]  = 1;
    mw(121, line, 0, 0);
    wait_mw(1);
    check(mw_done_q[0].trk == 121 && mw_done_q[0].err == `MHN_ERR_NDERR,
          "DECERR then SLVERR reports NDERR");
    mw_done_q.delete();
    // SLVERR, then DECERR on the rewrite
    wr_fails[line+1]  = 1;
    mw(122, line + 1, 0, 0);
    wait (aw_count.exists(line + 1));
    wr_decerr[line+1] = 1;
    wait_mw(1);
    check(mw_done_q[0].trk == 122 && mw_done_q[0].err == `MHN_ERR_NDERR,
          "SLVERR then DECERR reports NDERR");
    mw_done_q.delete();
    tick(6);
    check(flt_q.size() == 4, $sformatf("two write faults per line (%0d)", flt_q.size()));
    flt_q.delete();
  endtask

  // Many read and write errors at once: BREADY stays high and every fault is logged.
  task automatic t_error_burst();
    localparam int N = 20;
    int nrd = 0, nwr = 0;
    flt_q.delete();
    for (int k = 0; k < N; k++) begin
      alloc(70 + k);
      take_mode[70+k] = TAKE_TRK;
      dat_in(70 + k, 0, rand256(), '1, 0, `MHN_DAT_COPY_BACK_WR_DATA);
      wr_fails[42'hE000+k] = 1;
      alloc(100 + k);
      rd_err[42'hE100+k] = 2'b10;
    end
    tick(3);
    b_block = 1;
    r_block = 1;
    for (int k = 0; k < N; k++) mw(70 + k, 42'hE000 + k, 0, 0);
    for (int k = 0; k < N; k++) mr(100 + k, 42'hE100 + k, 0, 12'h600 + k);
    tick(150);
    r_mode = 2;
    b_lat_min = 0;
    b_lat_max = 0;
    // second R beats and error B responses arrive together
    r_block = 0;
    tick(N);
    b_block = 0;
    wait_mw(N);
    wait_mr(N);
    mw_done_q.delete();
    mr_done_q.delete();
    tick(40);
    foreach (flt_q[i]) begin
      if (flt_q[i][`MHN_FLT_CLASS] == `MHN_FC_AXI_RD_ERR) nrd++;
      if (flt_q[i][`MHN_FLT_CLASS] == `MHN_FC_AXI_WR_ERR) nwr++;
    end
    check(nrd == N && nwr == N, $sformatf("every fault logged (%0d read, %0d write)", nrd, nwr));
    flt_q.delete();
    r_mode = 0;
    b_lat_min = 4;
    b_lat_max = 4;
  endtask

  // Chunk poison after the writes from index j on, applied to memory poison m
  // with the memory rule.
  function automatic bit chunk_poison_from(input bit m, ref logic [7:0] be_list[$],
                                           ref bit pz_list[$], input int j);
    bit p = m;
    for (int k = j; k < be_list.size(); k++) begin
      if (&be_list[k]) p = pz_list[k];
      else if (|be_list[k]) p = p | pz_list[k];
    end
    return p;
  endfunction

  // A chunk's poison after collapse: the in-order memory rule, or, when the
  // writes from some point on cover the chunk together, the same rule from a
  // clean chunk, since collapsed writes that rewrite every byte of a chunk
  // drop the bit memory held for it.
  function automatic bit chunk_poison_ok(input bit actual, input bit m, ref logic [7:0] be_list[$],
                                         ref bit pz_list[$]);
    logic [7:0] covered = '0;
    if (actual == chunk_poison_from(m, be_list, pz_list, 0)) return 1;
    for (int j = be_list.size() - 1; j >= 0; j--) begin
      covered = covered | be_list[j];
      if (&covered && actual == chunk_poison_from(0, be_list, pz_list, j)) return 1;
    end
    return 0;
  endfunction

  // Error B responses and last R beats with errors in the same cycles, two
  // faults a cycle for 20 cycles: every ID is free at its B or last beat
  // while records still wait, and every fault leaves one record.
  task automatic t_error_flood();
    localparam int NR = 40, NW = 20;
    int nrd = 0, nwr = 0, waiting_records;
    flt_q.delete();
    for (int k = 0; k < NW; k++) begin
      alloc(70 + k);
      take_mode[70+k] = TAKE_TRK;
      dat_in(70 + k, 0, rand256(), '1, 0, `MHN_DAT_COPY_BACK_WR_DATA);
      wr_fails[42'hE200+k] = 1;
    end
    for (int k = 0; k < NR; k++) begin
      alloc(20 + k);
      rd_err[42'hE300+k] = 2'b10;
    end
    tick(3);
    b_block = 1;
    r_block = 1;
    r_mode = 2;
    b_lat_min = 0;
    b_lat_max = 0;
    for (int k = 0; k < NW; k++) mw(70 + k, 42'hE200 + k, 0, 0);
    for (int k = 0; k < NR; k++) mr(20 + k, 42'hE300 + k, 0, 12'h700 + k);
    tick(150);
    // first beats of every read, then second beats together with the B responses
    r_block = 0;
    tick(NR);
    b_block = 0;
    while (rd_outstanding() != 0) @(negedge clk);
    tick(2);
    waiting_records = NR + NW - flt_q.size();
    check(u_mem_if.u_read.id_busy_reg == '0, "every read ID free at its last beat");
    check(waiting_records > 0, $sformatf("fault records still waiting (%0d)", waiting_records));
    wait_mw(NW);
    wait_mr(NR);
    mw_done_q.delete();
    mr_done_q.delete();
    tick(100);
    foreach (flt_q[i]) begin
      if (flt_q[i][`MHN_FLT_CLASS] == `MHN_FC_AXI_RD_ERR) nrd++;
      if (flt_q[i][`MHN_FLT_CLASS] == `MHN_FC_AXI_WR_ERR) nwr++;
    end
    check(nrd == NR && nwr == NW && flt_q.size() == NR + NW, $sformatf(
          "one record per fault (%0d read, %0d write, %0d in all)", nrd, nwr, flt_q.size()));
    flt_q.delete();
    r_mode = 0;
    b_lat_min = 4;
    b_lat_max = 4;
  endtask

  // Posted writes to a few lines in random order: memory ends with their in-order merge.
  task automatic t_write_stress();
    localparam int N = 24;
    logic [511:0] exp_d[longint];
    logic [7:0] chunk_be[32][$];
    bit chunk_pz[32][$];
    logic [7:0] start_p[4];
    for (int l = 0; l < 4; l++) begin
      exp_d[42'hF000+l] = mem_line(42'hF000 + l);
      start_p[l] = mem_pz(42'hF000 + l);
    end
    for (int k = 0; k < N; k++) begin
      int t = 96 + k;
      longint line = 42'hF000 + $urandom_range(3);
      int kind = $urandom_range(3);
      alloc(t);
      take_mode[t] = TAKE_TRK;
      for (int b = 0; b < 2; b++) begin
        logic [255:0] d = rand256();
        logic [ 31:0] be = (kind == 0) ? '1 : (kind == 1 ? 32'h0 : rand_partial_be());
        logic [  3:0] pz = 4'($urandom) & 4'($urandom);
        if (be != 0) begin
          dat_in(t, b, d, be, pz, `MHN_DAT_NON_COPY_BACK_WR_DATA);
          exp_d[line][256*b+:256] = merge_bytes(d, exp_d[line][256*b+:256], be);
          for (int c = 0; c < 4; c++) begin
            chunk_be[8*(line-42'hF000)+4*b+c].push_back(be[8*c+:8]);
            chunk_pz[8*(line-42'hF000)+4*b+c].push_back(pz[c]);
          end
        end
      end
      tick($urandom_range(3));
      mw(t, line, 0, $urandom_range(4) == 0);
    end
    wait_mw(N);
    mw_done_q.delete();
    for (int l = 0; l < 4; l++) begin
      check(mem_line(42'hF000 + l) == exp_d[42'hF000+l], $sformatf("stress line %0d data", l));
      for (int c = 0; c < 8; c++)
      check(chunk_poison_ok(
            mem_pz(42'hF000 + l) [c], start_p[l][c], chunk_be[8*l+c], chunk_pz[8*l+c]), $sformatf(
            "stress line %0d chunk %0d poison", l, c));
    end
    tick(4);
    flt_q.delete();
  endtask

  // AR HANDSHAKE LOG
  longint ar_line_log[$];
  int ar_cycle_log[$];
  always @(posedge clk) begin
    if (rst_n && arvalid && arready) begin
      ar_line_log.push_back(longint'(araddr >> 6));
      ar_cycle_log.push_back(cycle);
    end
  end

  task automatic read_pulse(input int trk, input longint line, input int txn);
    trk_mr_valid = 1;
    trk_mr_trk = 7'(trk);
    trk_mr_addr = 42'(line);
    trk_mr_ct = 0;
    trk_mr_tgt = 11'h021;
    trk_mr_txn = 12'(txn);
    trk_mr_resp = `MHN_ST_SC;
  endtask

  // Reads pulsed every cycle while ARREADY is low wait; once it is high they leave one a
  // cycle, together with reads pulsed every other cycle during the drain.
  task automatic t_ar_back_to_back();
    localparam int NQ = 24, NN = 8;
    int gaps;
    bit seen[longint];
    for (int t = 0; t < NQ + NN; t++) alloc(t);
    tick(2);
    bp_pct = 100;
    tick(2);
    ar_line_log.delete();
    ar_cycle_log.delete();
    for (int k = 0; k < NQ; k++) begin
      read_pulse(k, 42'hC800 + k, 12'h900 + k);
      @(negedge clk);
    end
    trk_mr_valid = 0;
    tick(4);
    check(ar_line_log.size() == 0, "no AR handshake while ARREADY is low");
    bp_pct = 0;
    for (int k = 0; k < NN; k++) begin
      read_pulse(NQ + k, 42'hC800 + NQ + k, 12'h900 + NQ + k);
      @(negedge clk);
      trk_mr_valid = 0;
      @(negedge clk);
    end
    wait_mr(NQ + NN);
    check(ar_line_log.size() == NQ + NN, $sformatf(
          "one AR per read (%0d of %0d)", ar_line_log.size(), NQ + NN));
    foreach (ar_line_log[i]) seen[ar_line_log[i]] = 1;
    for (int k = 0; k < NQ + NN; k++)
    check(seen.exists(42'hC800 + k), $sformatf("AR for read %0d", k));
    gaps = 0;
    for (int i = 1; i < ar_cycle_log.size(); i++)
    if (ar_cycle_log[i] != ar_cycle_log[i-1] + 1) gaps++;
    check(gaps == 0, $sformatf("waiting reads leave back to back (%0d gaps)", gaps));
    mr_done_q.delete();
    tick(4);
  endtask

  // A new request's line and a back-invalidation's line clear in the same cycle: both lose
  // their bytes, and a memory read then fills each line whole.
  task automatic t_two_clears();
    logic [`MHN_DAT_W-1:0] fl[$];
    take_mode[40] = TAKE_TRK;
    take_mode[41] = TAKE_TRK;
    alloc(40);
    alloc(41);
    dat_in(40, 0, rand256(), '1, 4'h0, `MHN_DAT_NON_COPY_BACK_WR_DATA);
    dat_in(41, 1, rand256(), '1, 4'hF, `MHN_DAT_NON_COPY_BACK_WR_DATA);
    tick(3);
    @(negedge clk);
    trk_alloc_valid = 1;
    trk_alloc_trk   = 7'd40;
    trk_clear_valid = 1;
    trk_clear_trk   = 7'd41;
    @(negedge clk);
    trk_alloc_valid = 0;
    trk_clear_valid = 0;
    mr(40, 42'hC900, 0, 12'h040);
    mr(41, 42'hC901, 0, 12'h041);
    wait_mr(2);
    mr_done_q.delete();
    ds(40, 40, 2'b11, 12'h040);
    get_flits(2, fl, "line cleared on the allocation port");
    if (fl.size() == 2) begin
      check(fl[0][`MHN_DAT_DATA] == beat_of(pattern(42'hC900), 0), "allocation clear: beat 0 from memory");
      check(fl[1][`MHN_DAT_DATA] == beat_of(pattern(42'hC900), 1), "allocation clear: beat 1 from memory");
    end
    ds(41, 41, 2'b11, 12'h041);
    get_flits(2, fl, "line cleared on the clear port");
    if (fl.size() == 2) begin
      check(fl[0][`MHN_DAT_DATA] == beat_of(pattern(42'hC901), 0), "second clear: beat 0 from memory");
      check(fl[1][`MHN_DAT_DATA] == beat_of(pattern(42'hC901), 1), "second clear: beat 1 from memory");
      check(fl[1][`MHN_DAT_POISON] == mem_pz(42'hC901) [7:4], "second clear: poison from memory");
    end
    tick(4);
    ds_done_q.delete();
  endtask

  // HELD FIRST BEATS
  // A first beat taken with hold stays out of the line until the last beat
  // arrives, so a write that ends after one beat leaves snoop data whole.
  function automatic logic [255:0] bytes_over(input logic [255:0] old, input logic [255:0] nw,
                                              input logic [31:0] be);
    logic [255:0] d = old;
    for (int i = 0; i < 32; i++) if (be[i]) d[8*i+:8] = nw[8*i+:8];
    return d;
  endfunction

  task automatic t_held_beat();
    logic [255:0] r0 = rand256(), r1 = rand256(), s0 = rand256(), s1 = rand256();
    logic [255:0] q0 = rand256(), q1 = rand256();
    logic [31:0] be0 = 32'h00FF_0F00, be1 = 32'h0000_00F0;
    longint line = 42'hE500;
    // first beat held, snoop data, no last beat: only snoop data is written
    alloc(32);
    take_mode[32] = TAKE_HOLD;
    dat_in(32, 0, r0, be0, 4'h0, `MHN_DAT_NON_COPY_BACK_WR_DATA);
    tick(3);
    take_mode[32] = TAKE_SE;
    dat_in(32, 0, s0, '1, 4'h0, `MHN_DAT_SNP_RESP_DATA);
    dat_in(32, 1, s1, '1, 4'h0, `MHN_DAT_SNP_RESP_DATA);
    tick(3);
    mw(32, line, 0, 0);
    wait (mw_done_q.size() != 0);
    mw_done_q.delete();
    check(mem_line(line) == {s1, s0}, "held beat without its last beat writes nothing");
    check(last_wstrb[0] == '1 && last_wstrb[1] == '1, "snoop data strobed whole");
    // first beat held, snoop data, then the last beat: both beats over snoop data
    alloc(33);
    take_mode[33] = TAKE_HOLD;
    dat_in(33, 0, r0, be0, 4'h2, `MHN_DAT_NON_COPY_BACK_WR_DATA);
    tick(3);
    take_mode[33] = TAKE_SE;
    dat_in(33, 0, s0, '1, 4'h0, `MHN_DAT_SNP_RESP_DATA);
    dat_in(33, 1, s1, '1, 4'h0, `MHN_DAT_SNP_RESP_DATA);
    tick(3);
    take_mode[33] = TAKE_TRK;
    dat_in(33, 1, r1, be1, 4'h0, `MHN_DAT_NON_COPY_BACK_WR_DATA);
    mw(33, line + 1, 0, 0);
    wait (mw_done_q.size() != 0);
    mw_done_q.delete();
    check(mem_line(line + 1) == {bytes_over(s1, r1, be1), bytes_over(s0, r0, be0)},
          "held beat released over snoop data with the last beat");
    check(mem_pz(line + 1) == 8'h02, "held beat poison merged into its chunk");
    // the last beat before the snoop data: snoop data fills around both
    alloc(34);
    take_mode[34] = TAKE_HOLD;
    dat_in(34, 1, r1, be1, 4'h0, `MHN_DAT_NON_COPY_BACK_WR_DATA);
    tick(3);
    take_mode[34] = TAKE_TRK;
    dat_in(34, 0, r0, be0, 4'h0, `MHN_DAT_NON_COPY_BACK_WR_DATA);
    tick(3);
    take_mode[34] = TAKE_SE;
    dat_in(34, 0, s0, '1, 4'h0, `MHN_DAT_SNP_RESP_DATA);
    dat_in(34, 1, s1, '1, 4'h0, `MHN_DAT_SNP_RESP_DATA);
    tick(3);
    mw(34, line + 2, 0, 0);
    wait (mw_done_q.size() != 0);
    mw_done_q.delete();
    check(mem_line(line + 2) == {bytes_over(s1, r1, be1), bytes_over(s0, r0, be0)},
          "snoop data after the release fills only the other bytes");
    // a WriteDataCancel last beat drops the held beat
    alloc(35);
    take_mode[35] = TAKE_HOLD;
    dat_in(35, 0, r0, '1, 4'h0, `MHN_DAT_NON_COPY_BACK_WR_DATA);
    tick(3);
    take_mode[35] = TAKE_TRK;
    dat_in(35, 1, r1, '1, 4'h0, `MHN_DAT_WRITE_DATA_CANCEL);
    tick(3);
    aw_count.delete(line + 3);
    mw(35, line + 3, 0, 0);
    wait (mw_done_q.size() != 0);
    mw_done_q.delete();
    check(!aw_count.exists(line + 3), "cancelled write leaves no byte to write");
    // two writes interleaved: the second last beat waits for the release stage
    alloc(36);
    alloc(37);
    take_mode[36] = TAKE_HOLD;
    take_mode[37] = TAKE_HOLD;
    dat_in(36, 0, r0, '1, 4'h0, `MHN_DAT_NON_COPY_BACK_WR_DATA);
    dat_in(37, 1, q1, '1, 4'h0, `MHN_DAT_NON_COPY_BACK_WR_DATA);
    tick(3);
    take_mode[36] = TAKE_TRK;
    take_mode[37] = TAKE_TRK;
    while (dat_in_credits < 2) @(negedge clk);
    @(negedge clk);
    dat_in_credits -= 2;
    s_dat_flitv = 1;
    s_dat_flit  = dat_flit(36, 1, r1, '1, 4'h0, `MHN_DAT_NON_COPY_BACK_WR_DATA);
    @(negedge clk);
    s_dat_flit = dat_flit(37, 0, q0, '1, 4'h0, `MHN_DAT_NON_COPY_BACK_WR_DATA);
    @(negedge clk);
    s_dat_flitv = 0;
    tick(3);
    mw(36, line + 4, 0, 0);
    wait (mw_done_q.size() != 0);
    mw_done_q.delete();
    mw(37, line + 5, 0, 0);
    wait (mw_done_q.size() != 0);
    mw_done_q.delete();
    check(mem_line(line + 4) == {r1, r0}, "whole write through the hold, first line");
    check(mem_line(line + 5) == {q1, q0}, "whole write through the hold, second line");
    // a send of the line reads the released beat
    ds(36, 36, 2'b11, 12'h036);
    begin
      logic [`MHN_DAT_W-1:0] fl[$];
      get_flits(2, fl, "send after release");
      if (fl.size() == 2) begin
        check(fl[0][`MHN_DAT_DATA] == r0 && fl[1][`MHN_DAT_DATA] == r1, "send carries the released beat");
      end
    end
    ds_done_q.delete();
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    tick(4);
    rst_n = 1;
    tick(4);
    sf_init_done = 1;
    t_read_no_credit();
    give_out_credits(`MHN_OUT_CRD_MAX - 2);
    t_read_cut_through();
    t_write_full();
    t_write_partial();
    t_fill_merge();
    t_errors();
    t_poison();
    t_poison_unwritten();
    t_held_beat();
    t_collapse();
    t_collapse_partial();
    t_unexpected();
    t_stream();
    t_fill_one_bank(2);
    t_id_exhaust();
    t_read_order();
    t_atomic_ports();
    t_atomic_read_wait();
    t_poisoned_strobes();
    t_rewrite_not_cancelled();
    t_rewrite_window();
    t_rewrite_error_mix();
    t_error_burst();
    t_error_flood();
    t_write_stress();
    t_line_copy(50, 51);
    t_line_copy(52, 54);
    t_snoop_after_copy(42, 43);
    t_copy_stale(44, 45, 0);
    t_copy_stale(46, 47, 1);
    // AXI BACKPRESSURE
    bp_pct = 30;
    lat_min = 6;
    lat_max = 40;
    r_mode = 1;
    r_gap_pct = 20;
    b_lat_min = 2;
    b_lat_max = 30;
    b_shuffle = 1;
    t_write_full();
    t_write_partial();
    t_fill_merge();
    t_errors();
    t_poison();
    t_stream();
    t_fill_one_bank(1);
    t_id_exhaust();
    t_atomic_ports();
    t_write_stress();
    t_write_stress();
    t_line_copy(55, 56);
    bp_pct = 0;
    r_gap_pct = 0;
    b_shuffle = 0;
    lat_min = LAT;
    lat_max = LAT;
    check(aw_stall > 10 && w_stall > 10 && ar_stall > 10, $sformatf(
          "handshakes stalled (AW %0d, W %0d, AR %0d cycles)", aw_stall, w_stall, ar_stall));
    t_ar_back_to_back();
    t_two_clears();
    t_reset();
    tick(10);
    if (failed == 0) $display("PASS");
    else $display("FAIL");
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // cycle watchdog
  initial begin
    #2000000;
    $display("FAIL watchdog");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
