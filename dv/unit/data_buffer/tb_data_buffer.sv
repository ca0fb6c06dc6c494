// Unit testbench of the data buffer: held beat releases, fills and line clears against buffer reads.

`timescale 1ns / 1ps
`include "mhn_defs.vh"

module tb_data_buffer;

  localparam logic [10:0] HOME = 11'h0A5;
  localparam logic [10:0] WRITER = 11'h044;
  // buffer read bound of the microarchitecture notes (bank order and wait bounds)
  localparam int READ_BOUND = 17;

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
  logic                              sf_init_done = 0;
  logic [`MHN_SLOT_N*`MHN_NID_W-1:0] er_node_nid = '0;
  logic [           `MHN_SLOT_N-1:0] er_node_valid = '0;
  logic                              s_dat_flitv = 0;
  logic [            `MHN_DAT_W-1:0] s_dat_flit = 0;
  logic                              s_dat_lcrdv;
  logic                              m_dat_flitv;
  logic [            `MHN_DAT_W-1:0] m_dat_flit;
  logic                              db_din_valid;
  logic [            `MHN_DAT_W-1:0] db_din_flit;
  logic                              trk_din_take;
  logic                              trk_din_first_beat;
  logic                              trk_alloc_valid = 0;
  logic [            `MHN_TRK_W-1:0] trk_alloc_trk = 0;
  logic                              mi_fill_valid = 0;
  logic [            `MHN_TRK_W-1:0] mi_fill_line = 0;
  logic                              mi_fill_beat = 0;
  logic [           `MHN_DATA_W-1:0] mi_fill_data = 0;
  logic [         `MHN_POISON_W-1:0] mi_fill_poison = 0;
  logic                              mi_fill_err = 0;
  logic                              mi_fill_atomic = 0;
  logic                              mi_fill_pull = 0;
  logic [         `MHN_POISON_W-1:0] mi_fill_first_poison = 0;
  logic                              mi_brd_valid = 0;
  logic                              db_brd_ready;
  logic [            `MHN_TRK_W-1:0] mi_brd_line = 0;
  logic                              mi_brd_beat = 0;
  logic                              db_brd_rvalid;
  logic [           `MHN_DATA_W-1:0] db_brd_data;
  logic [             `MHN_BE_W-1:0] db_brd_be;
  logic [         `MHN_POISON_W-1:0] db_brd_poison;
  logic                              at_bwr_valid = 0;
  logic                              db_at_bwr_ready;
  logic [            `MHN_TRK_W-1:0] at_bwr_line = 0;
  logic                              at_bwr_beat = 0;
  logic [           `MHN_DATA_W-1:0] at_bwr_data = 0;
  logic [             `MHN_BE_W-1:0] at_bwr_be = 0;
  logic                              m_dat_lcrdv = 0;
  logic [            `MHN_TRK_N-1:0] trk_pu_lines = '0;
  logic [            `MHN_TRK_N-1:0] trk_cp_stale_lines = '0;
  logic [            `MHN_TRK_N-1:0] trk_pull_lines = '0;
  logic                              trk_ds_valid = 0;
  logic [            `MHN_TRK_W-1:0] trk_ds_line = 0;
  logic                              db_ds_done_valid;
  logic [            `MHN_TRK_W-1:0] db_ds_done_trk;
  logic                              trk_cp_valid = 0;
  logic [            `MHN_TRK_W-1:0] trk_cp_src = 0;
  logic [            `MHN_TRK_W-1:0] trk_cp_dst = 0;
  logic                              db_cp_ready;
  logic                              db_cp_done_valid;
  logic [            `MHN_TRK_W-1:0] db_cp_done_trk;

  initial begin
    er_node_nid[0+:`MHN_NID_W] = WRITER;
    er_node_valid[0] = 1'b1;
  end

  mhn_data_buffer u_data_buffer (
      .clk               (clk),
      .rst_n             (rst_n),
      .home_nid          (HOME),
      .sf_init_done      (sf_init_done),
      .er_node_nid       (er_node_nid),
      .er_node_valid     (er_node_valid),
      .quarantine_view   ('0),
      .s_dat_flitv       (s_dat_flitv),
      .s_dat_flit        (s_dat_flit),
      .s_dat_lcrdv       (s_dat_lcrdv),
      .m_dat_flitv       (m_dat_flitv),
      .m_dat_flit        (m_dat_flit),
      .m_dat_lcrdv       (m_dat_lcrdv),
      .db_din_head       (),
      .db_din_valid      (db_din_valid),
      .db_din_flit       (db_din_flit),
      .db_din_age        (),
      .db_din_behind_age (),
      .trk_din_take      (trk_din_take),
      .trk_din_to_alu    (1'b0),
      .trk_din_first_beat(trk_din_first_beat),
      .se_din_hold       (1'b0),
      .se_din_take       (1'b0),
      .se_din_write      (1'b0),
      .trk_alloc_valid   (trk_alloc_valid),
      .trk_alloc_trk     (trk_alloc_trk),
      .trk_clear_valid   (1'b0),
      .trk_clear_trk     ('0),
      .trk_pu_lines      (trk_pu_lines),
      .trk_cp_stale_lines(trk_cp_stale_lines),
      .trk_pull_lines    (trk_pull_lines),
      .trk_ds_valid      (trk_ds_valid),
      .trk_ds_trk        (trk_ds_line),
      .trk_ds_line       (trk_ds_line),
      .trk_ds_beats      (2'b11),
      .trk_ds_tgt        (WRITER),
      .trk_ds_txn        (12'(trk_ds_line)),
      .trk_ds_opcode     (`MHN_DAT_COMP_DATA),
      .trk_ds_resp       ('0),
      .trk_ds_resp_err   ('0),
      .db_ds_done_valid  (db_ds_done_valid),
      .db_ds_done_trk    (db_ds_done_trk),
      .mi_ct_valid       (1'b0),
      .mi_ct_flit        ('0),
      .db_ct_ready       (),
      .mi_fill_valid     (mi_fill_valid),
      .mi_fill_line      (mi_fill_line),
      .mi_fill_beat      (mi_fill_beat),
      .mi_fill_data      (mi_fill_data),
      .mi_fill_poison    (mi_fill_poison),
      .mi_fill_err       (mi_fill_err),
      .mi_fill_atomic    (mi_fill_atomic),
      .mi_fill_pull      (mi_fill_pull),
      .mi_fill_first_poison(mi_fill_first_poison),
      .mi_brd_valid      (mi_brd_valid),
      .db_brd_ready      (db_brd_ready),
      .mi_brd_line       (mi_brd_line),
      .mi_brd_beat       (mi_brd_beat),
      .db_brd_rvalid     (db_brd_rvalid),
      .db_brd_data       (db_brd_data),
      .db_brd_be         (db_brd_be),
      .db_brd_poison     (db_brd_poison),
      .at_brd_valid      (1'b0),
      .db_at_brd_ready   (),
      .db_at_brd_pending (),
      .at_brd_line       ('0),
      .at_brd_beat       (1'b0),
      .db_at_brd_rvalid  (),
      .db_at_brd_data    (),
      .db_at_brd_poison  (),
      .at_bwr_valid      (at_bwr_valid),
      .db_at_bwr_ready   (db_at_bwr_ready),
      .at_bwr_line       (at_bwr_line),
      .at_bwr_beat       (at_bwr_beat),
      .at_bwr_data       (at_bwr_data),
      .at_bwr_be         (at_bwr_be),
      .trk_cp_valid      (trk_cp_valid),
      .trk_cp_src        (trk_cp_src),
      .trk_cp_dst        (trk_cp_dst),
      .db_cp_ready       (db_cp_ready),
      .db_cp_done_valid  (db_cp_done_valid),
      .db_cp_done_trk    (db_cp_done_trk),
      .db_cp_done_src    (),
      .db_flt_valid      (),
      .db_flt            ()
  );

  // TRACKER STAND-IN
  // Takes every beat by its TxnID, which is the line; first beats of held writes with hold.
  localparam int TAKE_TRK = 1, TAKE_HOLD = 2;
  int take_mode[int];
  wire [11:0] din_txn = db_din_flit[`MHN_DAT_TXN];
  int din_mode;
  always_comb din_mode = take_mode.exists(int'(din_txn)) ? take_mode[int'(din_txn)] : TAKE_TRK;
  assign trk_din_take       = db_din_valid;
  assign trk_din_first_beat = db_din_valid && (din_mode == TAKE_HOLD);

  // Last beats of held writes as they are taken, so a read of the line waits for them.
  int last_taken[int];
  always @(posedge clk) begin
    if (rst_n && db_din_valid && din_mode != TAKE_HOLD) last_taken[int'(din_txn)] = cycle;
  end

  int dat_in_credits = 0;
  always @(posedge clk) if (s_dat_lcrdv) dat_in_credits++;

  // DAT OUT RECEIVER
  // Gives every credit after reset and one back for each flit, and keeps each beat sent by
  // line (the TxnID) and DataID.
  int out_credits_owed = `MHN_OUT_CRD_MAX;
  logic [255:0] sent_data[int];
  logic [3:0] sent_poison[int];
  always @(posedge clk) begin
    if (rst_n && m_dat_flitv) begin
      sent_data[2*int'(m_dat_flit[`MHN_DAT_TXN])+int'(m_dat_flit[`MHN_DAT_DATAID])] =
          m_dat_flit[`MHN_DAT_DATA];
      sent_poison[2*int'(m_dat_flit[`MHN_DAT_TXN])+int'(m_dat_flit[`MHN_DAT_DATAID])] =
          m_dat_flit[`MHN_DAT_POISON];
      out_credits_owed++;
    end
    if (rst_n && sf_init_done && out_credits_owed > 0) begin
      m_dat_lcrdv <= 1'b1;
      out_credits_owed--;
    end else begin
      m_dat_lcrdv <= 1'b0;
    end
  end

  // DRIVER TASKS
  task automatic tick(input int n = 1);
    repeat (n) @(negedge clk);
  endtask

  // allocation pulse after delay more cycles
  task automatic alloc_after(input int line, input int delay);
    repeat (delay) @(negedge clk);
    trk_alloc_valid = 1;
    trk_alloc_trk   = 7'(line);
    @(negedge clk);
    trk_alloc_valid = 0;
  endtask

  task automatic alloc(input int line);
    alloc_after(line, 1);
  endtask

  task automatic dat_in(input int line, input int beat, input logic [255:0] data,
                        input logic [31:0] be, input logic [3:0] poison = 4'b0000);
    logic [`MHN_DAT_W-1:0] f;
    f = '0;
    f[`MHN_DAT_TGT] = HOME;
    f[`MHN_DAT_SRC] = WRITER;
    f[`MHN_DAT_TXN] = 12'(line);
    f[`MHN_DAT_OPCODE] = `MHN_DAT_NON_COPY_BACK_WR_DATA;
    f[`MHN_DAT_DATAID] = 1'(beat);
    f[`MHN_DAT_BE] = be;
    f[`MHN_DAT_DATA] = data;
    f[`MHN_DAT_POISON] = poison;
    while (dat_in_credits == 0) @(negedge clk);
    @(negedge clk);
    dat_in_credits--;
    s_dat_flitv = 1;
    s_dat_flit  = f;
    @(negedge clk);
    s_dat_flitv = 0;
  endtask

  // R beats back to back, one a cycle
  task automatic fill_burst(input int lines[$], input int beat, input logic [255:0] data[$]);
    foreach (lines[i]) begin
      @(negedge clk);
      mi_fill_valid = 1;
      mi_fill_line  = 7'(lines[i]);
      mi_fill_beat  = 1'(beat);
      mi_fill_data  = data[i];
    end
    @(negedge clk);
    mi_fill_valid = 0;
  endtask

  // One R beat of an atomic's read or a pulled write's fill, with the error
  // flag the memory interface gives it (a last beat carries the error of
  // either beat)
  task automatic held_fill_beat(input bit pull, input int line, input int beat,
                                input logic [255:0] data, input logic [3:0] poison, input bit err,
                                input logic [3:0] first_poison);
    @(negedge clk);
    mi_fill_valid        = 1;
    mi_fill_line         = 7'(line);
    mi_fill_beat         = 1'(beat);
    mi_fill_data         = data;
    mi_fill_poison       = poison;
    mi_fill_err          = err;
    mi_fill_atomic       = !pull;
    mi_fill_pull         = pull;
    mi_fill_first_poison = first_poison;
    @(negedge clk);
    mi_fill_valid  = 0;
    mi_fill_err    = 0;
    mi_fill_atomic = 0;
    mi_fill_pull   = 0;
  endtask

  // One buffer read held valid until ready. The wait counts the cycles refused.
  task automatic brd(input int line, input int beat, output logic [255:0] data,
                     output logic [31:0] be, output int wait_cycles);
    @(negedge clk);
    mi_brd_valid = 1;
    mi_brd_line  = 7'(line);
    mi_brd_beat  = 1'(beat);
    wait_cycles  = 0;
    #0.5;
    while (!db_brd_ready) begin
      @(negedge clk);
      wait_cycles++;
      #0.5;
    end
    @(negedge clk);
    mi_brd_valid = 0;
    data = db_brd_data;
    be   = db_brd_be;
    check(db_brd_rvalid, "read data returns in the next cycle");
  endtask

  // Both beats of a line sent from the buffer, as to a stashee
  task automatic send_line(input int line, output logic [255:0] data[2], output logic [3:0] poison[2]);
    for (int b = 0; b < 2; b++) sent_data.delete(2 * line + b);
    @(negedge clk);
    trk_ds_valid = 1;
    trk_ds_line  = 7'(line);
    @(negedge clk);
    trk_ds_valid = 0;
    while (!(db_ds_done_valid && int'(db_ds_done_trk) == line)) @(negedge clk);
    tick(1);
    for (int b = 0; b < 2; b++) begin
      check(sent_data.exists(2 * line + b), $sformatf("line %0d: beat %0d sent", line, b));
      data[b]   = sent_data.exists(2 * line + b) ? sent_data[2*line+b] : 'x;
      poison[b] = sent_data.exists(2 * line + b) ? sent_poison[2*line+b] : 'x;
    end
  endtask

  // A copy of a posted line into another line, waiting for its done pulse
  task automatic copy_line(input int src, input int dst);
    @(negedge clk);
    while (!db_cp_ready) @(negedge clk);
    trk_cp_valid = 1;
    trk_cp_src   = 7'(src);
    trk_cp_dst   = 7'(dst);
    @(negedge clk);
    trk_cp_valid = 0;
    while (!(db_cp_done_valid && int'(db_cp_done_trk) == dst)) @(negedge clk);
  endtask

  // One ALU write held valid until ready. The wait counts the cycles refused.
  task automatic alu_write(input int line, input int beat, input logic [255:0] data,
                           input logic [31:0] be, output int wait_cycles);
    @(negedge clk);
    at_bwr_valid = 1;
    at_bwr_line  = 7'(line);
    at_bwr_beat  = 1'(beat);
    at_bwr_data  = data;
    at_bwr_be    = be;
    wait_cycles  = 0;
    #0.5;
    while (!db_at_bwr_ready) begin
      @(negedge clk);
      wait_cycles++;
      #0.5;
    end
    @(negedge clk);
    at_bwr_valid = 0;
  endtask

  function automatic logic [255:0] rand256();
    logic [255:0] v;
    for (int i = 0; i < 8; i++) v[32*i+:32] = $urandom;
    return v;
  endfunction

  // Poison of each chunk of a line that R wrote with be and rp under other data with op: R's bit
  // where R wrote the whole chunk, otherwise both merged.
  function automatic logic [3:0] merged_poison(input logic [31:0] be, input logic [3:0] rp,
                                                input logic [3:0] op);
    logic [3:0] p;
    for (int c = 0; c < 4; c++) p[c] = (&be[8*c+:8]) ? rp[c] : ((|be[8*c+:8] && rp[c]) || op[c]);
    return p;
  endfunction

  // Poison of the chunks R wrote, as a write of R's bytes alone carries it
  function automatic logic [3:0] written_poison(input logic [31:0] be, input logic [3:0] rp);
    logic [3:0] p;
    for (int c = 0; c < 4; c++) p[c] = |be[8*c+:8] && rp[c];
    return p;
  endfunction

  // R's byte enables of beat b: the case's pattern 0x00000000FFFF00FF moved up by shift bytes
  function automatic logic [31:0] pattern_be(input int shift, input int b);
    logic [63:0] be64 = 64'h0000_0000_FFFF_00FF << shift;
    return be64[32*b+:32];
  endfunction

  function automatic logic [255:0] bytes_over(input logic [255:0] old, input logic [255:0] nw,
                                              input logic [31:0] be);
    logic [255:0] d = old;
    for (int i = 0; i < 32; i++) if (be[i]) d[8*i+:8] = nw[8*i+:8];
    return d;
  endfunction

  // TESTS
  // A held beat of bank 0 is released while parked rows of bank 0 are merged
  // one every two cycles and the memory interface waits to read the released
  // row. The merges must not keep the release, or the read behind it, out
  // of the bank. The offset moves the release against the merge cycles.
  task automatic t_release_among_merges(input int offset);
    localparam int MERGE_N = 14;
    localparam logic [31:0] PART_BE = 32'h0000_00FF;
    int held_line, parked_lines[$], w;
    logic [255:0] held0, held1, part[$], fill[$], d;
    logic [31:0] be;
    held_line = 2 + 2 * offset;
    held0 = rand256();
    held1 = rand256();
    for (int i = 0; i < MERGE_N; i++) begin
      parked_lines.push_back(32 + 2 * i);
      part.push_back(rand256());
      fill.push_back(rand256());
    end
    alloc(held_line);
    foreach (parked_lines[i]) alloc(parked_lines[i]);
    take_mode[held_line] = TAKE_HOLD;
    dat_in(held_line, 0, held0, '1);
    foreach (parked_lines[i]) dat_in(parked_lines[i], 0, part[i], PART_BE);
    tick(8);
    // every fill finds written bytes in its row and is parked
    fill_burst(parked_lines, 0, fill);
    tick(offset);
    take_mode[held_line] = TAKE_TRK;
    last_taken.delete(held_line);
    dat_in(held_line, 1, held1, '1);
    while (!last_taken.exists(held_line)) @(negedge clk);
    brd(held_line, 0, d, be, w);
    check(w <= READ_BOUND, $sformatf(
          "offset %0d: read behind a release waited %0d cycles (bound %0d)", offset, w, READ_BOUND));
    check(d == held0 && be == '1, $sformatf("offset %0d: released beat read back", offset));
    brd(held_line, 1, d, be, w);
    check(d == held1 && be == '1, $sformatf("offset %0d: last beat read back", offset));
    foreach (parked_lines[i]) begin
      brd(parked_lines[i], 0, d, be, w);
      check(d == bytes_over(fill[i], part[i], PART_BE) && be == '1, $sformatf(
            "offset %0d: parked row %0d merged under the written bytes", offset, i));
    end
  endtask

  // A read stream on bank 0 while a held beat of bank 0 and partial writes of
  // bank 0 (read-modify-write) compete for it. Every read keeps to the bound.
  task automatic t_release_among_reads(input int offset);
    localparam int READ_N = 24;
    localparam logic [31:0] PART_BE = 32'h00FF_0000;
    int held_line, read_lines[$], write_lines[$], w, worst;
    logic [255:0] held0, held1, whole[$], part[$], d;
    logic [31:0] be;
    held_line = 10 + 2 * offset;
    held0 = rand256();
    held1 = rand256();
    for (int i = 0; i < READ_N; i++) begin
      read_lines.push_back(64 + 2 * (i % 8));
      whole.push_back(rand256());
    end
    for (int i = 0; i < 6; i++) begin
      write_lines.push_back(96 + 2 * i);
      part.push_back(rand256());
    end
    alloc(held_line);
    for (int i = 0; i < 8; i++) alloc(read_lines[i]);
    foreach (write_lines[i]) alloc(write_lines[i]);
    for (int i = 0; i < 8; i++) dat_in(read_lines[i], 0, whole[i], '1);
    foreach (write_lines[i]) dat_in(write_lines[i], 0, whole[i], '1);
    take_mode[held_line] = TAKE_HOLD;
    dat_in(held_line, 0, held0, '1);
    tick(8);
    take_mode[held_line] = TAKE_TRK;
    worst = 0;
    fork
      begin
        tick(offset);
        dat_in(held_line, 1, held1, '1);
        foreach (write_lines[i]) dat_in(write_lines[i], 0, part[i], PART_BE);
      end
      begin
        foreach (read_lines[i]) begin
          brd(read_lines[i], 0, d, be, w);
          if (w > worst) worst = w;
          check(d == whole[i % 8], $sformatf("offset %0d: stream read %0d data", offset, i));
        end
      end
    join
    check(worst <= READ_BOUND, $sformatf(
          "offset %0d: stream read waited %0d cycles (bound %0d)", offset, worst, READ_BOUND));
    tick(4);
    brd(held_line, 0, d, be, w);
    check(d == held0 && be == '1, $sformatf("offset %0d: released beat in its row", offset));
    foreach (write_lines[i]) begin
      brd(write_lines[i], 0, d, be, w);
      check(d == bytes_over(whole[i], part[i], PART_BE), $sformatf(
            "offset %0d: partial write %0d merged", offset, i));
    end
  endtask

  // AN ATOMIC'S MEMORY READ
  // DAT input puts bytes 4 to 11 of one beat into the line, then the two R
  // beats of an atomic's read arrive some cycles apart, failing in the beats
  // of fail. A failure in either beat must leave only the DAT input bytes,
  // with their own poison. Otherwise memory fills the rest of the line, and
  // the first beat's poison merges into its row as a parked fill's would.
  task automatic t_atomic_read(input int line, input int own_beat, input bit [1:0] fail);
    localparam logic [31:0] OWN_BE = 32'h0000_0FF0;
    logic [255:0] own, mem[2], d;
    logic [31:0] be;
    logic [3:0] pois;
    int w;
    string what = $sformatf("atomic read, DAT input in beat %0d, fail %02b", own_beat, fail);
    own = rand256();
    mem[0] = rand256();
    mem[1] = rand256();
    alloc(line);
    dat_in(line, own_beat, own, OWN_BE);
    tick(8);
    held_fill_beat(0, line, 0, mem[0], 4'b0010, fail[0], 4'b0000);
    tick(6);
    held_fill_beat(0, line, 1, mem[1], 4'b0000, fail != 2'b00, 4'b0010);
    tick(8);
    for (int b = 0; b < 2; b++) begin
      brd(line, b, d, be, w);
      pois = db_brd_poison;
      if (fail != 2'b00) begin
        check(be == (b == own_beat ? OWN_BE : 32'h0), $sformatf("%s: beat %0d keeps only DAT input bytes (%08h)",
                                                                  what, b, be));
        if (b == own_beat) check(bytes_over(d, own, OWN_BE) == d, $sformatf("%s: DAT input bytes kept", what));
        check(pois == 4'b0000, $sformatf("%s: beat %0d poison %04b", what, b, pois));
      end else begin
        check(be == '1, $sformatf("%s: beat %0d whole (%08h)", what, b, be));
        check(d == (b == own_beat ? bytes_over(mem[b], own, OWN_BE) : mem[b]),
              $sformatf("%s: beat %0d holds memory under the DAT input bytes", what, b));
        check(pois == (b == 0 ? 4'b0010 : 4'b0000), $sformatf("%s: beat %0d poison %04b", what, b, pois));
      end
    end
  endtask

  // A PULLED WRITE'S MEMORY READ
  // R writes one enable pattern with some chunks poisoned, its first beat
  // held. The pull's first R beat arrives before R's last beat and its last
  // R beat some cycles after it, failing in the beats of fail. The line sent
  // to the stashee holds R's bytes over memory's. After a failure every chunk
  // that took memory bytes is poisoned, otherwise each chunk takes RUSER's
  // poison merged as a fill's would. A refused pull posts the line as the
  // plain write, so the memory interface's read must give R's strobes and
  // R's poison alone. The delays move R's release over the cycle in which the
  // parked first beat's poison is kept.
  int release_on_first = 0;
  always @(posedge clk) begin
    if (rst_n && u_data_buffer.release_wr && u_data_buffer.first_keep &&
        (u_data_buffer.release_row == u_data_buffer.first_row)) begin
      release_on_first++;
    end
  end

  task automatic t_pull_read(input int line, input int shift, input int delay, input bit [1:0] fail);
    logic [255:0] own[2], mem[2], d, sent[2];
    logic [31:0] be, own_be[2];
    logic [3:0] pois, sent_pois[2], own_pois[2], mem_pois[2], want;
    int w;
    string what = $sformatf("pull read, enables moved %0d, last R beat %0d cycles after R's last beat, fail %02b",
                            shift, delay, fail);
    for (int b = 0; b < 2; b++) begin
      own[b] = rand256();
      mem[b] = rand256();
      own_be[b] = pattern_be(shift, b);
      own_pois[b] = 4'($urandom);
    end
    mem_pois[0] = 4'b0100;
    mem_pois[1] = 4'b0000;
    alloc(line);
    take_mode[line] = TAKE_HOLD;
    dat_in(line, 0, own[0], own_be[0], own_pois[0]);
    tick(4);
    take_mode[line] = TAKE_TRK;
    held_fill_beat(1, line, 0, mem[0], mem_pois[0], fail[0], 4'b0000);
    fork
      dat_in(line, 1, own[1], own_be[1], own_pois[1]);
      begin
        @(negedge clk);
        while (!(db_din_valid && int'(din_txn) == line)) @(negedge clk);
        repeat (delay) @(negedge clk);
        held_fill_beat(1, line, 1, mem[1], mem_pois[1], fail != 2'b00, mem_pois[0]);
      end
    join
    tick(8);
    send_line(line, sent, sent_pois);
    for (int b = 0; b < 2; b++) begin
      want = merged_poison(own_be[b], own_pois[b], (fail != 2'b00) ? 4'b1111 : mem_pois[b]);
      check(sent[b] == bytes_over(mem[b], own[b], own_be[b]), $sformatf(
            "%s: beat %0d sent with R's bytes over memory", what, b));
      check(sent_pois[b] == want, $sformatf("%s: beat %0d sent with poison %04b, expected %04b", what,
                                             b, sent_pois[b], want));
    end
    for (int b = 0; b < 2; b++) begin
      brd(line, b, d, be, w);
      pois = db_brd_poison;
      want = written_poison(own_be[b], own_pois[b]);
      check(be == own_be[b], $sformatf("%s: beat %0d posted with R's strobes %08h, got %08h", what, b,
                                       own_be[b], be));
      check(bytes_over(d, own[b], own_be[b]) == d, $sformatf("%s: beat %0d posts R's bytes", what, b));
      check(pois == want, $sformatf("%s: beat %0d posted with poison %04b, expected %04b", what, b, pois,
                                    want));
    end
  endtask

  // R's beats after a pull fill made their rows whole: the pull's read
  // lands while R's first beat (beat 1) is held, so row 1 is filled whole in
  // its bank, and R's last beat waits for the merge of the pull's parked
  // first beat. R's release and last beat then write rows already marked
  // whole, and still reach the post.
  task automatic t_pull_late_writes(input int line, input int shift, input bit [1:0] fail);
    logic [255:0] own[2], mem[2], d, sent[2];
    logic [31:0] be, own_be[2];
    logic [3:0] own_pois[2], mem_pois[2], sent_pois[2], want;
    int w;
    string what = $sformatf("R's beats after the pull fill, enables moved %0d, fail %02b", shift, fail);
    for (int b = 0; b < 2; b++) begin
      own[b] = rand256();
      mem[b] = rand256();
      own_be[b] = pattern_be(shift, b) | 32'h0000_0100;
      own_pois[b] = 4'($urandom);
    end
    mem_pois[0] = 4'b0010;
    mem_pois[1] = 4'b1000;
    alloc(line);
    take_mode[line] = TAKE_HOLD;
    dat_in(line, 1, own[1], own_be[1], own_pois[1]);
    tick(4);
    take_mode[line] = TAKE_TRK;
    held_fill_beat(1, line, 0, mem[0], mem_pois[0], fail[0], 4'b0000);
    held_fill_beat(1, line, 1, mem[1], mem_pois[1], fail != 2'b00, mem_pois[0]);
    dat_in(line, 0, own[0], own_be[0], own_pois[0]);
    tick(8);
    send_line(line, sent, sent_pois);
    for (int b = 0; b < 2; b++) begin
      want = merged_poison(own_be[b], own_pois[b], (fail != 2'b00) ? 4'b1111 : mem_pois[b]);
      check(sent[b] == bytes_over(mem[b], own[b], own_be[b]), $sformatf(
            "%s: beat %0d sent with R's bytes over memory", what, b));
      check(sent_pois[b] == want, $sformatf("%s: beat %0d sent with poison %04b, expected %04b", what,
                                             b, sent_pois[b], want));
      brd(line, b, d, be, w);
      want = written_poison(own_be[b], own_pois[b]);
      check(be == own_be[b], $sformatf("%s: beat %0d posted with R's strobes %08h, got %08h", what, b,
                                       own_be[b], be));
      check(bytes_over(d, own[b], own_be[b]) == d, $sformatf("%s: beat %0d posts R's bytes", what, b));
      check(db_brd_poison == want, $sformatf("%s: beat %0d posted with poison %04b, expected %04b",
                                             what, b, db_brd_poison, want));
    end
  endtask

  // Writes counted on rows a pull fill has made whole
  int write_on_pull_whole = 0;
  always @(posedge clk) begin
    if (rst_n && ((u_data_buffer.release_wr && u_data_buffer.u_row_bits.pull_whole_reg[u_data_buffer.release_row]) ||
                  (u_data_buffer.din_wr && u_data_buffer.u_row_bits.pull_whole_reg[u_data_buffer.dh_row]))) begin
      write_on_pull_whole++;
    end
  end

  // A PULLED WRITE'S COPY
  // R writes one enable pattern into dst, and src, a whole line, is copied
  // under it. A pull's copy is sent to the stashee with src's bytes and
  // poison merged in, and the post still carries R's strobes and poison
  // alone. Any other copy is posted with the copied bytes. When a write of
  // the line fails (stale 1 before the copy, 2 after it) every chunk R did
  // not write whole is poisoned, both in the send and in the post.
  task automatic t_pull_copy(input int src, input int dst, input int shift, input bit pull,
                             input int stale);
    logic [255:0] whole[2], own[2], sent[2], d;
    logic [31:0] be, own_be[2];
    logic [3:0] whole_pois[2], own_pois[2], sent_pois[2], pois, stale_pois, want;
    int w;
    string what = $sformatf("%s copy, enables moved %0d, stale %0d", pull ? "pull" : "plain", shift,
                            stale);
    alloc(src);
    alloc(dst);
    for (int b = 0; b < 2; b++) begin
      whole[b] = rand256();
      whole_pois[b] = 4'($urandom);
      own[b] = rand256();
      own_be[b] = pattern_be(shift, b);
      own_pois[b] = 4'($urandom);
      dat_in(src, b, whole[b], '1, whole_pois[b]);
      dat_in(dst, b, own[b], own_be[b], own_pois[b]);
    end
    tick(4);
    if (stale == 1) mark_stale(dst);
    trk_pull_lines[dst] = pull;
    copy_line(src, dst);
    trk_pull_lines[dst] = 1'b0;
    if (stale == 2) mark_stale(dst);
    tick(2);
    send_line(dst, sent, sent_pois);
    for (int b = 0; b < 2; b++) begin
      stale_pois = (stale != 0) ? merged_poison(own_be[b], 4'b0000, 4'b1111) : 4'b0000;
      want = merged_poison(own_be[b], own_pois[b], whole_pois[b]) | stale_pois;
      check(sent[b] == bytes_over(whole[b], own[b], own_be[b]), $sformatf(
            "%s: beat %0d sent with R's bytes over the copy", what, b));
      check(sent_pois[b] == want, $sformatf("%s: beat %0d sent with poison %04b, expected %04b", what,
                                             b, sent_pois[b], want));
      brd(dst, b, d, be, w);
      pois = db_brd_poison;
      if (!pull) begin
        check(be == '1 && d == sent[b], $sformatf("%s: beat %0d posted whole (%08h)", what, b, be));
      end else begin
        want = written_poison(own_be[b], own_pois[b]) | stale_pois;
        check(be == own_be[b], $sformatf("%s: beat %0d posted with R's strobes %08h, got %08h", what,
                                         b, own_be[b], be));
        check(bytes_over(d, own[b], own_be[b]) == d, $sformatf("%s: beat %0d posts R's bytes", what,
                                                                b));
      end
      check(pois == want, $sformatf("%s: beat %0d posted with poison %04b, expected %04b", what, b,
                                    pois, want));
    end
  endtask

  task automatic mark_stale(input int line);
    @(negedge clk);
    trk_cp_stale_lines[line] = 1'b1;
    @(negedge clk);
    trk_cp_stale_lines[line] = 1'b0;
  endtask

  // A LINE MARKED FOR A DISCARDED OWNER
  // Every chunk R did not write whole becomes valid and poisoned, in the
  // send and in the post alike.
  task automatic t_discard_mark(input int line, input int shift);
    logic [255:0] own[2], sent[2], d;
    logic [31:0] be, own_be[2];
    logic [3:0] own_pois[2], sent_pois[2], want;
    int w;
    string what = $sformatf("discard mark, enables moved %0d", shift);
    alloc(line);
    for (int b = 0; b < 2; b++) begin
      own[b] = rand256();
      own_be[b] = pattern_be(shift, b);
      own_pois[b] = 4'($urandom);
      dat_in(line, b, own[b], own_be[b], own_pois[b]);
    end
    tick(4);
    @(negedge clk);
    trk_pu_lines[line] = 1'b1;
    @(negedge clk);
    trk_pu_lines[line] = 1'b0;
    send_line(line, sent, sent_pois);
    for (int b = 0; b < 2; b++) begin
      want = merged_poison(own_be[b], own_pois[b], 4'b1111);
      check(sent_pois[b] == want, $sformatf("%s: beat %0d sent with poison %04b, expected %04b", what,
                                             b, sent_pois[b], want));
      brd(line, b, d, be, w);
      check(be == '1 && bytes_over(d, own[b], own_be[b]) == d, $sformatf(
            "%s: beat %0d posted whole with R's bytes (%08h)", what, b, be));
      check(db_brd_poison == want, $sformatf("%s: beat %0d posted with poison %04b, expected %04b",
                                             what, b, db_brd_poison, want));
    end
  endtask

  // LINE CLEARS AGAINST A RELEASE AND A FILL
  // A line is allocated again in a cycle around its held beat's release or
  // its fill stage, where the beat may still go to its bank. Both rows must
  // read back empty, and the next owner's fill must read back whole.
  task automatic t_clear_meets_release(input int line, input int delay);
    localparam logic [31:0] PART_BE = 32'h0000_FF00;
    logic [255:0] mem, held0, held1, next, d;
    logic [31:0] be;
    int w;
    string what = $sformatf("clear %0d cycles after the last beat shows", delay);
    mem = rand256();
    held0 = rand256();
    held1 = rand256();
    next = rand256();
    alloc(line);
    // a whole row under the held beat, so that its release reads first
    fill_burst('{line}, 0, '{mem});
    tick(4);
    take_mode[line] = TAKE_HOLD;
    dat_in(line, 0, held0, PART_BE);
    tick(4);
    take_mode[line] = TAKE_TRK;
    fork
      dat_in(line, 1, held1, '1);
      begin
        @(negedge clk);
        while (!(db_din_valid && int'(din_txn) == line)) @(negedge clk);
        alloc_after(line, delay);
      end
    join
    tick(6);
    for (int b = 0; b < 2; b++) begin
      brd(line, b, d, be, w);
      check(be == '0, $sformatf("%s: beat %0d empty (%08h)", what, b, be));
    end
    fill_burst('{line}, 0, '{next});
    tick(4);
    brd(line, 0, d, be, w);
    check(d == next && be == '1, $sformatf("%s: next owner's fill read back", what));
  endtask

  // With written bytes in its row the fill is parked rather than written.
  task automatic t_clear_meets_fill(input int line, input int delay, input bit parked);
    localparam logic [31:0] PART_BE = 32'h00FF_0000;
    logic [255:0] mem, own, next, d;
    logic [31:0] be;
    int w;
    string what = $sformatf("clear %0d cycles after the R beat, %s", delay,
                            parked ? "parked" : "to the bank");
    mem = rand256();
    own = rand256();
    next = rand256();
    alloc(line);
    if (parked) dat_in(line, 0, own, PART_BE);
    tick(4);
    fork
      fill_burst('{line}, 0, '{mem});
      begin
        @(negedge clk);
        #0.1;
        while (!(mi_fill_valid && int'(mi_fill_line) == line)) begin
          @(negedge clk);
          #0.1;
        end
        alloc_after(line, delay);
      end
    join
    tick(6);
    brd(line, 0, d, be, w);
    check(be == '0, $sformatf("%s: row empty (%08h)", what, be));
    fill_burst('{line}, 0, '{next});
    tick(4);
    brd(line, 0, d, be, w);
    check(d == next && be == '1, $sformatf("%s: next owner's fill read back", what));
  endtask

  // LINE CLEAR AGAINST A WAITING RELEASE
  // Releases refused their bank in a cycle before their line's clear and
  // dropped by that clear, counted per bank.
  int release_dropped[4];
  bit release_waited = 0;
  wire [1:0] release_bank = {
    u_data_buffer.u_hold.release_line[0], u_data_buffer.u_hold.release_beat
  };
  always @(posedge clk) begin
    if (!rst_n || !u_data_buffer.u_hold.release_valid) begin
      release_waited <= 0;
    end else if (u_data_buffer.u_hold.release_cleared) begin
      if (release_waited && !u_data_buffer.u_hold.release_go) begin
        release_dropped[release_bank]++;
      end
    end else if (!u_data_buffer.u_hold.release_go) begin
      release_waited <= 1;
    end
  end

  // The held beat's release is valid from two cycles after the last beat
  // shows. A fill of another row takes the release's bank in the cycle
  // before and refuses an ALU write, whose hold refuses the release in its
  // first cycle. The ALU write merges over a whole row, so its merge write
  // refuses the release in the second. A buffer read refused by both holds
  // the bank in the third, and the release goes in the fourth. The line is
  // allocated again delay cycles after its last beat shows.
  task automatic t_clear_meets_waiting_release(input int parity, input int held_beat,
                                                input int delay);
    localparam logic [31:0] ALU_BE = 32'h00FF_F000;
    int line = 26 + parity, alu_line = 28 + parity, fill_line = 30 + parity,
        read_line = 60 + parity;
    logic [255:0] held, last, alu, whole[3], next[2], read, d;
    logic [31:0] be, read_be;
    int w, alu_wait, read_wait;
    string what = $sformatf(
        "line %0d, held beat %0d, clear %0d cycles after the last beat shows", line, held_beat,
        delay
    );
    held = rand256();
    last = rand256();
    alu  = rand256();
    foreach (whole[i]) whole[i] = rand256();
    foreach (next[i]) next[i] = rand256();
    alloc(line);
    alloc(alu_line);
    alloc(fill_line);
    alloc(read_line);
    fill_burst('{alu_line, read_line}, held_beat, '{whole[0], whole[2]});
    take_mode[line] = TAKE_HOLD;
    dat_in(line, held_beat, held, '1);
    tick(4);
    take_mode[line] = TAKE_TRK;
    fork
      dat_in(line, 1 - held_beat, last, '1);
      begin
        @(negedge clk);
        while (!(db_din_valid && int'(din_txn) == line)) @(negedge clk);
        mi_fill_valid = 1;
        mi_fill_line  = 7'(fill_line);
        mi_fill_beat  = 1'(held_beat);
        mi_fill_data  = whole[1];
        fork
          alu_write(alu_line, held_beat, alu, ALU_BE, alu_wait);
          begin
            tick(1);
            brd(read_line, held_beat, read, read_be, read_wait);
          end
          begin
            alloc_after(line, delay);
          end
        join_none
        @(negedge clk);
        mi_fill_valid = 0;
        wait fork;
      end
    join
    tick(6);
    check(alu_wait > 0 && read_wait > 0, $sformatf(
          "%s: ALU write and buffer read refused (%0d, %0d cycles)", what, alu_wait, read_wait));
    check(read == whole[2] && read_be == '1, $sformatf("%s: buffer read data", what));
    brd(fill_line, held_beat, d, be, w);
    check(d == whole[1] && be == '1, $sformatf("%s: fill of another row read back", what));
    brd(alu_line, held_beat, d, be, w);
    check(d == bytes_over(whole[0], alu, ALU_BE) && be == '1, $sformatf(
          "%s: ALU write merged over its row", what));
    for (int b = 0; b < 2; b++) begin
      brd(line, b, d, be, w);
      check(be == '0, $sformatf("%s: beat %0d empty (%08h)", what, b, be));
    end
    fill_burst('{line}, 0, '{next[0]});
    fill_burst('{line}, 1, '{next[1]});
    tick(4);
    for (int b = 0; b < 2; b++) begin
      brd(line, b, d, be, w);
      check(d == next[b] && be == '1, $sformatf(
            "%s: next owner's fill of beat %0d read back", what, b));
    end
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    tick(4);
    rst_n = 1;
    tick(4);
    sf_init_done = 1;
    tick(4);
    for (int offset = 0; offset < 4; offset++) t_release_among_merges(offset);
    for (int offset = 0; offset < 4; offset++) t_release_among_reads(offset);
    for (int f = 0; f < 4; f++) begin
      t_atomic_read(40 + 2 * f, 0, 2'(f));
      t_atomic_read(41 + 2 * f, 1, 2'(f));
    end
    for (int shift = 0; shift < 4; shift++) begin
      for (int delay = 0; delay < 6; delay++) begin
        for (int f = 0; f < 4; f++)
          t_pull_read(delay < 4 ? 80 + 4 * delay + f : 18 + 4 * (delay - 4) + f, shift, delay, 2'(f));
      end
    end
    check(release_on_first > 0, "a release landed on a parked first beat as its poison was kept");
    for (int shift = 0; shift < 4; shift++) begin
      for (int stale = 0; stale < 3; stale++) begin
        t_pull_copy(12, 13 + 2 * shift, shift, 1'b1, stale);
        t_pull_copy(14, 21 + 2 * shift, shift, 1'b0, stale);
      end
      t_discard_mark(44 + shift, shift);
    end
    for (int shift = 0; shift < 4; shift++) begin
      for (int f = 0; f < 4; f++) t_pull_late_writes(48 + 4 * shift + f, shift, 2'(f));
    end
    check(write_on_pull_whole > 0, "R's data written on a row a pull fill made whole");
    for (int delay = 0; delay < 5; delay++) t_clear_meets_release(110 + 2 * delay, delay);
    for (int delay = 0; delay < 3; delay++) begin
      t_clear_meets_fill(120 + 2 * delay, delay, 1'b0);
      t_clear_meets_fill(121 + 2 * delay, delay, 1'b1);
    end
    for (int parity = 0; parity < 2; parity++) begin
      for (int held_beat = 0; held_beat < 2; held_beat++) begin
        for (int delay = 1; delay < 6; delay++)
          t_clear_meets_waiting_release(parity, held_beat, delay);
      end
    end
    check(release_dropped[0] > 0 && release_dropped[1] > 0 && release_dropped[2] > 0 &&
          release_dropped[3] > 0, "a release refused its bank was dropped by a clear in every bank");
    $display("releases dropped after a refusal: bank 0 %0d, bank 1 %0d, bank 2 %0d, bank 3 %0d",
             release_dropped[0], release_dropped[1], release_dropped[2], release_dropped[3]);
    tick(10);
    if (failed == 0) $display("PASS");
    else $display("FAIL");
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // cycle watchdog
  initial begin
    #200000;
    $display("FAIL watchdog");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
