`include "mhn_defs.vh"

module mhn_mi_read_proof (
    input wire                     clk,
    input wire                     rst_n,
    input wire                     trk_mr_valid,
    input wire [   `MHN_TRK_W-1:0] trk_mr_trk,
    input wire [  `MHN_LINE_W-1:0] trk_mr_addr,
    input wire                     trk_mr_ct,
    input wire                     db_ct_ready,
    input wire                     m_axi_arready,
    input wire                     m_axi_rvalid,
    input wire [`MHN_AXI_ID_W-1:0] m_axi_rid,
    input wire [              1:0] m_axi_rresp
);

  localparam integer N = `MHN_TRK_N;
  localparam integer ID_N = `MHN_AXI_ID_N;
  localparam integer COUNT_W = 5;

  // RESET FIRST
  reg started_reg = 1'b0;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  wire                     mi_mr_done_valid;
  wire [   `MHN_TRK_W-1:0] mi_mr_done_trk;
  wire                     m_axi_arvalid;
  wire [`MHN_AXI_ID_W-1:0] m_axi_arid;
  wire                     m_axi_rready;

  /* verilator lint_off PINCONNECTEMPTY */
  mhn_mi_read dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .home_nid        ({`MHN_NID_W{1'b0}}),
      .trk_mr_valid    (trk_mr_valid),
      .trk_mr_trk      (trk_mr_trk),
      .trk_mr_addr     (trk_mr_addr),
      .trk_mr_ct       (trk_mr_ct),
      .trk_mr_tgt      ({`MHN_NID_W{1'b0}}),
      .trk_mr_txn      ({`MHN_TXN_W{1'b0}}),
      .trk_mr_resp     ({`MHN_ST_W{1'b0}}),
      .trk_mr_opcode   ({`MHN_REQ_OP_W{1'b0}}),
      .trk_mr_req_txn  ({`MHN_TXN_W{1'b0}}),
      .mi_mr_done_valid(mi_mr_done_valid),
      .mi_mr_done_trk  (mi_mr_done_trk),
      .mi_mr_done_err  (),
      .mi_mr_done_beat_err(),
      .mi_mr_done_ct   (),
      .mi_mr_done_sent (),
      .mi_ct_valid     (),
      .mi_ct_flit      (),
      .db_ct_ready     (db_ct_ready),
      .mi_fill_valid   (),
      .mi_fill_line    (),
      .mi_fill_beat    (),
      .mi_fill_data    (),
      .mi_fill_poison  (),
      .mi_fill_err     (),
      .mi_fill_first_poison(),
      .m_axi_arvalid   (m_axi_arvalid),
      .m_axi_arready   (m_axi_arready),
      .m_axi_arid      (m_axi_arid),
      .m_axi_araddr    (),
      .m_axi_rvalid    (m_axi_rvalid),
      .m_axi_rready    (m_axi_rready),
      .m_axi_rid       (m_axi_rid),
      .m_axi_rdata     ({`MHN_DATA_W{1'b0}}),
      .m_axi_rresp     (m_axi_rresp),
      .m_axi_ruser     ({`MHN_POISON_W{1'b0}}),
      .rd_flt_valid    (),
      .rd_flt          ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // TRACKER AND MEMORY
  // An entry asks for one read at a time. The memory returns two beats per
  // accepted ID, in any order across IDs.
  reg [N-1:0] requested_reg;
  reg [ID_N-1:0] outstanding_reg;  // AR taken, last beat not yet sent
  reg [ID_N-1:0] second_reg;  // first beat sent
  reg [COUNT_W-1:0] reads_reg;  // entries with a read
  wire ar_handshake = m_axi_arvalid && m_axi_arready;
  wire r_handshake = m_axi_rvalid && m_axi_rready;
  integer i;

  always @(posedge clk) begin
    if (!rst_n) begin
      requested_reg   <= {N{1'b0}};
      outstanding_reg <= {ID_N{1'b0}};
      second_reg      <= {ID_N{1'b0}};
      reads_reg       <= {COUNT_W{1'b0}};
    end else begin
      reads_reg <= reads_reg + {{(COUNT_W - 1) {1'b0}}, trk_mr_valid} -
          {{(COUNT_W - 1) {1'b0}}, mi_mr_done_valid && requested_reg[mi_mr_done_trk]};
      if (mi_mr_done_valid) begin
        requested_reg[mi_mr_done_trk] <= 1'b0;
      end
      if (trk_mr_valid) begin
        requested_reg[trk_mr_trk] <= 1'b1;
      end
      if (r_handshake) begin
        second_reg[m_axi_rid] <= !second_reg[m_axi_rid];
        if (second_reg[m_axi_rid]) begin
          outstanding_reg[m_axi_rid] <= 1'b0;
        end
      end
      if (ar_handshake) begin
        outstanding_reg[m_axi_arid] <= 1'b1;
      end
    end
  end

`ifdef MHN_COVER_LOWEST_ENTRY
  // The covers take each new read for the lowest idle entry, which spares
  // the solver the orders that differ only in entry names. A trace found
  // under the rule is a trace of the unit without it.
  reg lowest_idle;

  always @(*) begin
    lowest_idle = 1'b1;
    for (i = 0; i < N; i = i + 1) begin
      if (i < trk_mr_trk && !requested_reg[i]) begin
        lowest_idle = 1'b0;
      end
    end
  end
`endif

  always @(*) begin
    if (!started_reg) begin
      assume (!rst_n);
    end
    if (rst_n) begin
      assume (!trk_mr_valid || !requested_reg[trk_mr_trk]);
      assume (!m_axi_rvalid || (m_axi_rready && outstanding_reg[m_axi_rid]));
`ifdef MHN_COVER_LOWEST_ENTRY
      assume (!trk_mr_valid || lowest_idle);
`endif
    end
  end

  // WHERE EACH READ IS
  // A read sits in the table queue, in a table read, in the head queue, or
  // holds an ID, and after its last beat it is reported done. Every place in
  // use is compared with every other, so no entry is found in two, and each
  // must name an entry with a read.
  localparam integer QUEUE_W = `MHN_TRK_W;
  localparam integer HEAD_N = 8;

  reg [COUNT_W-1:0] busy_ids;
  reg [COUNT_W-1:0] reads;
  reg [N-1:0] id_holder;  // entries named by a busy ID
  reg twice;  // one entry named by two busy IDs
  reg [QUEUE_W-1:0] queue_age;
  reg [2:0] head_age;
  reg [N-1:0] queue_slot_valid;
  reg [HEAD_N-1:0] head_slot_valid;

  always @(*) begin
    busy_ids  = {COUNT_W{1'b0}};
    reads     = {COUNT_W{1'b0}};
    id_holder = {N{1'b0}};
    twice     = 1'b0;
    for (i = 0; i < ID_N; i = i + 1) begin
      if (dut.id_busy_reg[i]) begin
        busy_ids = busy_ids + 1'b1;
        if (id_holder[dut.id_trk_reg[i]]) begin
          twice = 1'b1;
        end
        id_holder[dut.id_trk_reg[i]] = 1'b1;
      end
    end
    for (i = 0; i < N; i = i + 1) begin
      if (requested_reg[i]) begin
        reads = reads + 1'b1;
      end
      queue_age = i[QUEUE_W-1:0] - dut.read_queue_read_ptr;
      queue_slot_valid[i] = {1'b0, queue_age} < dut.read_queue_count;
    end
    for (i = 0; i < HEAD_N; i = i + 1) begin
      head_age = i[2:0] - dut.head_read_ptr;
      head_slot_valid[i] = {1'b0, head_age} < dut.head_count;
    end
  end

  // Every place that can hold a read, with the entry it names
  localparam integer PLACES = N + HEAD_N + ID_N + 2;
  reg [PLACES-1:0] place_valid;
  reg [QUEUE_W-1:0] place_trk[0:PLACES-1];
  reg [PLACES-1:0] place_unrequested;
  reg [PLACES-1:0] place_shared;
  integer other;

  always @(*) begin
    for (i = 0; i < N; i = i + 1) begin
      place_valid[i] = queue_slot_valid[i];
      place_trk[i]   = dut.read_queue_trk_reg[i];
    end
    for (i = 0; i < HEAD_N; i = i + 1) begin
      place_valid[N+i] = head_slot_valid[i];
      place_trk[N+i]   = dut.head_trk_reg[i];
    end
    for (i = 0; i < ID_N; i = i + 1) begin
      place_valid[N+HEAD_N+i] = dut.id_busy_reg[i];
      place_trk[N+HEAD_N+i]   = dut.id_trk_reg[i];
    end
    place_valid[PLACES-2] = dut.table_read_reg;
    place_trk[PLACES-2]   = dut.table_read_trk_reg;
    place_valid[PLACES-1] = mi_mr_done_valid;
    place_trk[PLACES-1]   = mi_mr_done_trk;

    for (i = 0; i < PLACES; i = i + 1) begin
      place_unrequested[i] = place_valid[i] && !requested_reg[place_trk[i]];
      place_shared[i] = 1'b0;
      for (other = i + 1; other < PLACES; other = other + 1) begin
        if (place_valid[i] && place_valid[other] && place_trk[i] == place_trk[other]) begin
          place_shared[i] = 1'b1;
        end
      end
    end
  end

  wire [COUNT_W-1:0] placed = {{(COUNT_W - `MHN_TRK_W - 1) {1'b0}}, dut.read_queue_count} +
      {{(COUNT_W - 4) {1'b0}}, dut.head_count} + {{(COUNT_W - 1) {1'b0}}, dut.table_read_reg} +
      busy_ids + {{(COUNT_W - 1) {1'b0}}, mi_mr_done_valid};

  // BEATS OF EACH ID
  // An ID is busy from its AR load to its last beat's R stage. In between,
  // its AR waits, or the memory owes beats, or a beat sits in the R stage.
  reg [ID_N-1:0] id_ar_waits;
  reg [ID_N-1:0] id_in_r;
  reg [ID_N-1:0] id_beats_agree;

  always @(*) begin
    for (i = 0; i < ID_N; i = i + 1) begin
      id_ar_waits[i] = m_axi_arvalid && m_axi_arid == i[`MHN_AXI_ID_W-1:0];
      id_in_r[i] = dut.r_valid_reg && dut.r_id_reg == i[`MHN_AXI_ID_W-1:0];
      if (!dut.id_busy_reg[i]) begin
        id_beats_agree[i] = !outstanding_reg[i] && !second_reg[i] && !id_in_r[i];
      end else if (id_ar_waits[i]) begin
        id_beats_agree[i] = !outstanding_reg[i] && !second_reg[i] && !id_in_r[i] &&
            !dut.id_beat_reg[i];
      end else if (!outstanding_reg[i]) begin
        id_beats_agree[i] = !second_reg[i] && id_in_r[i] && dut.id_beat_reg[i];
      end else if (!second_reg[i]) begin
        id_beats_agree[i] = !id_in_r[i] && !dut.id_beat_reg[i];
      end else begin
        id_beats_agree[i] = id_in_r[i] != dut.id_beat_reg[i];
      end
    end
  end

  // READ ORDER
  // Each read takes a number as it arrives, and the AR stage must load the
  // number after the last one loaded. The waiting reads hold consecutive
  // numbers from the oldest in the head queue through the table read to the
  // newest in the table, which makes the order inductive.
  localparam integer STAMP_W = 6;
  reg [STAMP_W-1:0] stamp_reg[0:N-1];
  reg [STAMP_W-1:0] arrived_reg;
  reg [STAMP_W-1:0] loaded_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      arrived_reg <= {STAMP_W{1'b0}};
      loaded_reg  <= {STAMP_W{1'b0}};
    end else begin
      if (trk_mr_valid) begin
        arrived_reg <= arrived_reg + 1'b1;
      end
      if (dut.ar_load) begin
        loaded_reg <= loaded_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (trk_mr_valid) begin
      stamp_reg[trk_mr_trk] <= arrived_reg;
    end
  end

  wire [STAMP_W-1:0] load_stamp = dut.bypass ? arrived_reg : stamp_reg[dut.load_trk];
  wire [STAMP_W-1:0] waiting = {{(STAMP_W - 4) {1'b0}}, dut.head_count} +
      {{(STAMP_W - 1) {1'b0}}, dut.table_read_reg} +
      {{(STAMP_W - `MHN_TRK_W - 1) {1'b0}}, dut.read_queue_count};
  reg [HEAD_N-1:0] head_in_order;
  reg [N-1:0] queue_in_order;
  reg [STAMP_W-1:0] want_stamp;

  always @(*) begin
    for (i = 0; i < HEAD_N; i = i + 1) begin
      head_age = i[2:0] - dut.head_read_ptr;
      want_stamp = loaded_reg + {{(STAMP_W - 3) {1'b0}}, head_age};
      head_in_order[i] = !head_slot_valid[i] || stamp_reg[dut.head_trk_reg[i]] == want_stamp;
    end
    for (i = 0; i < N; i = i + 1) begin
      queue_age = i[QUEUE_W-1:0] - dut.read_queue_read_ptr;
      want_stamp = loaded_reg + {{(STAMP_W - 4) {1'b0}}, dut.head_count} +
          {{(STAMP_W - 1) {1'b0}}, dut.table_read_reg} + {{(STAMP_W - QUEUE_W) {1'b0}}, queue_age};
      queue_in_order[i] = !queue_slot_valid[i] || stamp_reg[dut.read_queue_trk_reg[i]] == want_stamp;
    end
  end

  wire table_read_in_order = !dut.table_read_reg ||
      stamp_reg[dut.table_read_trk_reg] == loaded_reg + {{(STAMP_W - 4) {1'b0}}, dut.head_count};

  // PROPERTIES
  always @(*) begin
    if (started_reg && rst_n) begin
`ifdef MHN_PROVE_ORDER
      assert (!dut.ar_load || load_stamp == loaded_reg);
`endif
      assert (placed == reads_reg);
      assert (!twice);
      assert ((id_holder & ~requested_reg) == {N{1'b0}});
      assert (!ar_handshake || !outstanding_reg[m_axi_arid]);
      assert (!m_axi_arvalid || dut.id_busy_reg[m_axi_arid]);
      assert (!dut.r_valid_reg || dut.id_busy_reg[dut.r_id_reg]);
      assert (!mi_mr_done_valid || requested_reg[mi_mr_done_trk]);
      assert ((outstanding_reg & ~dut.id_busy_reg) == {ID_N{1'b0}});
    end
  end

  // STRENGTHENING
  // Each read in exactly one place, the queue bounds, and the beats of each
  // ID make the properties above inductive.
  always @(*) begin
    if (started_reg && rst_n) begin
      assert (place_unrequested == {PLACES{1'b0}});
      assert (place_shared == {PLACES{1'b0}});
      assert (reads_reg == reads);
      assert (dut.read_queue_count <= N);
      assert ({1'b0, dut.head_count} + {4'd0, dut.table_read_reg} <= HEAD_N);
      assert (dut.read_queue_write_ptr - dut.read_queue_read_ptr ==
              dut.read_queue_count[QUEUE_W-1:0]);
      assert (dut.head_write_ptr - dut.head_read_ptr == dut.head_count[2:0]);
      assert (id_beats_agree == {ID_N{1'b1}});
`ifdef MHN_PROVE_ORDER
      assert (arrived_reg - loaded_reg == waiting);
      assert (head_in_order == {HEAD_N{1'b1}});
      assert (queue_in_order == {N{1'b1}});
      assert (table_read_in_order);
`endif
    end
  end

  // REACHABILITY
  // The last two need the head queue full, which sends a read to the table,
  // and the second needs that read back in the head queue as the AR takes one.
  always @(*) begin
    if (started_reg && rst_n) begin
      cover (dut.id_busy_reg == {ID_N{1'b1}} && dut.head_count != 4'd0 && dut.r_valid_reg);
      cover (r_handshake && second_reg != {ID_N{1'b0}} && !second_reg[m_axi_rid]);
      cover (ar_handshake && mi_mr_done_valid && reads == N);
      cover (dut.queue_push);
      cover (dut.table_read_reg && dut.head_go);
    end
  end

endmodule
