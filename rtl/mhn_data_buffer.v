// Data buffer: 128 lines in four single-port banks, byte valid and poison bits, DAT input and output.

`include "mhn_defs.vh"

module mhn_data_buffer (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire [            `MHN_NID_W-1:0] home_nid,
    input  wire                              sf_init_done,
    // node table and quarantine vector
    input  wire [`MHN_SLOT_N*`MHN_NID_W-1:0] er_node_nid,
    input  wire [           `MHN_SLOT_N-1:0] er_node_valid,
    input  wire [           `MHN_SLOT_N-1:0] quarantine_view,
    // DAT in
    input  wire                              s_dat_flitv,
    input  wire [            `MHN_DAT_W-1:0] s_dat_flit,
    output wire                              s_dat_lcrdv,
    // DAT out
    output wire                              m_dat_flitv,
    output wire [            `MHN_DAT_W-1:0] m_dat_flit,
    input  wire                              m_dat_lcrdv,
    // DAT input bus
    output wire                              db_din_head,
    output wire                              db_din_valid,
    output wire [            `MHN_DAT_W-1:0] db_din_flit,
    output wire [               `MHN_TO_W:0] db_din_age,
    output wire [               `MHN_TO_W:0] db_din_behind_age,
    input  wire                              trk_din_take,
    input  wire                              trk_din_to_alu,
    input  wire                              trk_din_first_beat,
    input  wire                              se_din_hold,
    input  wire                              se_din_take,
    input  wire                              se_din_write,
    // line allocation
    input  wire                              trk_alloc_valid,
    input  wire [            `MHN_TRK_W-1:0] trk_alloc_trk,
    input  wire                              trk_clear_valid,
    input  wire [            `MHN_TRK_W-1:0] trk_clear_trk,
    input  wire [            `MHN_TRK_N-1:0] trk_pu_lines,
    input  wire [            `MHN_TRK_N-1:0] trk_cp_stale_lines,
    input  wire [            `MHN_TRK_N-1:0] trk_pull_lines,
    // data sends
    input  wire                              trk_ds_valid,
    input  wire [            `MHN_TRK_W-1:0] trk_ds_trk,
    input  wire [            `MHN_TRK_W-1:0] trk_ds_line,
    input  wire [                       1:0] trk_ds_beats,
    input  wire [            `MHN_NID_W-1:0] trk_ds_tgt,
    input  wire [            `MHN_TXN_W-1:0] trk_ds_txn,
    input  wire [         `MHN_DAT_OP_W-1:0] trk_ds_opcode,
    input  wire [             `MHN_ST_W-1:0] trk_ds_resp,
    input  wire [                       3:0] trk_ds_resp_err,
    output wire                              db_ds_done_valid,
    output wire [            `MHN_TRK_W-1:0] db_ds_done_trk,
    // cut-through
    input  wire                              mi_ct_valid,
    input  wire [            `MHN_DAT_W-1:0] mi_ct_flit,
    output wire                              db_ct_ready,
    // memory fills
    input  wire                              mi_fill_valid,
    input  wire [            `MHN_TRK_W-1:0] mi_fill_line,
    input  wire                              mi_fill_beat,
    input  wire [           `MHN_DATA_W-1:0] mi_fill_data,
    input  wire [         `MHN_POISON_W-1:0] mi_fill_poison,
    input  wire                              mi_fill_err,
    input  wire                              mi_fill_atomic,
    input  wire                              mi_fill_pull,
    input  wire [         `MHN_POISON_W-1:0] mi_fill_first_poison,
    // memory interface read port
    input  wire                              mi_brd_valid,
    output wire                              db_brd_ready,
    input  wire [            `MHN_TRK_W-1:0] mi_brd_line,
    input  wire                              mi_brd_beat,
    output wire                              db_brd_rvalid,
    output wire [           `MHN_DATA_W-1:0] db_brd_data,
    output wire [             `MHN_BE_W-1:0] db_brd_be,
    output wire [         `MHN_POISON_W-1:0] db_brd_poison,
    // atomics read port
    input  wire                              at_brd_valid,
    output wire                              db_at_brd_ready,
    output wire                              db_at_brd_pending,
    input  wire [            `MHN_TRK_W-1:0] at_brd_line,
    input  wire                              at_brd_beat,
    output wire                              db_at_brd_rvalid,
    output wire [           `MHN_DATA_W-1:0] db_at_brd_data,
    output wire [         `MHN_POISON_W-1:0] db_at_brd_poison,
    // atomics write port
    input  wire                              at_bwr_valid,
    output wire                              db_at_bwr_ready,
    input  wire [            `MHN_TRK_W-1:0] at_bwr_line,
    input  wire                              at_bwr_beat,
    input  wire [           `MHN_DATA_W-1:0] at_bwr_data,
    input  wire [             `MHN_BE_W-1:0] at_bwr_be,
    // line copies from posted lines
    input  wire                              trk_cp_valid,
    input  wire [            `MHN_TRK_W-1:0] trk_cp_src,
    input  wire [            `MHN_TRK_W-1:0] trk_cp_dst,
    output wire                              db_cp_ready,
    output wire                              db_cp_done_valid,
    output wire [            `MHN_TRK_W-1:0] db_cp_done_trk,
    output wire [            `MHN_TRK_W-1:0] db_cp_done_src,
    // faults
    output wire                              db_flt_valid,
    output wire [            `MHN_FLT_W-1:0] db_flt
);

  localparam integer ROW_N = 2 * `MHN_TRK_N;  // one row per beat
  localparam integer ROW_W = `MHN_TRK_W + 1;
  localparam integer BANK_N = 4;
  localparam integer BANK_W = 2;

  // BANK MAPPING
  // Bank {line[0], beat} keeps a line's beats apart and alternates banks on an unbroken R stream.
  function [BANK_W-1:0] bank_of;
    input line_lsb;
    input beat;
    begin
      bank_of = {line_lsb, beat};
    end
  endfunction

  function [3:0] onehot4;
    input [BANK_W-1:0] bank;
    begin
      onehot4 = 4'b0001 << bank;
    end
  endfunction

  // DAT INPUT QUEUE
  wire dinq_nonempty;
  wire [`MHN_DAT_W-1:0] dh_flit;
  wire din_show;

  mhn_db_din_queue u_din_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .sf_init_done(sf_init_done),
      .s_dat_flitv (s_dat_flitv),
      .s_dat_flit  (s_dat_flit),
      .s_dat_lcrdv (s_dat_lcrdv),
      .head_valid  (dinq_nonempty),
      .head_flit   (dh_flit),
      .head_age    (db_din_age),
      .behind_age  (db_din_behind_age),
      .pop         (din_show)
  );

  wire [`MHN_TXN_W-1:0] dh_txn = dh_flit[`MHN_DAT_TXN];
  wire [`MHN_TRK_W-1:0] dh_line = dh_txn[`MHN_TRK_W-1:0];
  wire dh_beat = dh_flit[`MHN_DAT_DATAID];
  wire [ROW_W-1:0] dh_row = {dh_line, dh_beat};
  wire [BANK_W-1:0] dh_bank = bank_of(dh_line[0], dh_beat);
  wire [`MHN_BE_W-1:0] dh_be = dh_flit[`MHN_DAT_BE];
  wire dh_cancel = (dh_flit[`MHN_DAT_OPCODE] == `MHN_DAT_WRITE_DATA_CANCEL);
  wire [`MHN_BE_W-1:0] dh_old;
  wire dh_owned;

  // LINE CLEARS
  // Two lines can clear in one cycle: a new request's line and a back-invalidation's or
  // sweep entry's line. They are always different lines.
  wire [`MHN_TRK_N-1:0] alloc_clear = {{(`MHN_TRK_N - 1) {1'b0}}, trk_alloc_valid} << trk_alloc_trk;
  wire [`MHN_TRK_N-1:0] queued_clear = {{(`MHN_TRK_N - 1) {1'b0}}, trk_clear_valid} << trk_clear_trk;
  wire [`MHN_TRK_N-1:0] line_clear = alloc_clear | queued_clear;

  // MERGE WRITES
  // A merge write of a bank takes that bank before anything else.
  wire [BANK_N-1:0] mw_valid;

  // ALU WRITE SLOT
  // An ALU write refused in one cycle holds its bank in the next. No release,
  // fill, parked-row merge, DAT input, send, read or copy starts there, so
  // only a merge write issued in the cycle of the refusal can still take the
  // bank, and the write goes in within two cycles of its first refusal. A
  // fill for the held bank is parked instead.
  // Every hold takes its row from a flop, because a refused request stays
  // unchanged (a_brd_stable and the ALU's own checkers), and this keeps the
  // port inputs off the front of the bank order.
  reg bwr_starved_reg;
  reg [ROW_W-1:0] bwr_hold_row_reg;
  wire [3:0] bwr_hold = bwr_starved_reg ? onehot4(bwr_hold_row_reg[BANK_W-1:0]) : 4'b0000;

  // BUFFER READ HOLD
  // A memory interface read refused its bank for any reason but a pending
  // fill or release of its row holds that bank in the next cycle. Only a
  // merge write and the ALU hold come before it.
  reg brd_hold_reg;
  reg [BANK_W-1:0] brd_hold_bank_reg;
  wire [3:0] brd_hold = brd_hold_reg ? onehot4(brd_hold_bank_reg) : 4'b0000;
  wire [3:0] bank_hold = bwr_hold | brd_hold;

  // ALU READ HOLD
  // An ALU read refused its bank for any reason but a pending fill or
  // release of its row holds that bank from the next cycle until it goes.
  // It ranks below the release, so DAT input waits while it is held and no
  // second release can land in front of it.
  reg atr_hold_reg;
  reg [BANK_W-1:0] atr_hold_bank_reg;
  wire [3:0] atr_hold = atr_hold_reg ? onehot4(atr_hold_bank_reg) : 4'b0000;
  wire [3:0] low_hold = bank_hold | atr_hold;

  // starvation guards
  reg ext_starved_reg;
  reg ds_starved_reg;

  // HELD FIRST BEATS
  // A write's first beat waits apart from its line until the last beat, so a
  // write that ends without it leaves the snoop data under it untouched.
  wire din_take_line;
  wire hold_head_blocked;
  wire landing_valid;
  wire [`MHN_TRK_W-1:0] landing_line;
  wire landing_beat;
  wire release_valid;
  wire [`MHN_TRK_W-1:0] release_line;
  wire release_beat;
  wire [`MHN_DATA_W-1:0] release_data;
  wire [`MHN_BE_W-1:0] release_be;
  wire [`MHN_POISON_W-1:0] release_poison;
  wire release_go;

  mhn_db_hold u_hold (
      .clk           (clk),
      .rst_n         (rst_n),
      .line_clear    (line_clear),
      .head_line     (dh_line),
      .head_beat     (dh_beat),
      .head_cancel   (dh_cancel),
      .head_data     (dh_flit[`MHN_DAT_DATA]),
      .head_be       (dh_be),
      .head_poison   (dh_flit[`MHN_DAT_POISON]),
      .head_blocked  (hold_head_blocked),
      .take_valid    (din_take_line),
      .take_hold     (trk_din_first_beat),
      .landing_valid (landing_valid),
      .landing_line  (landing_line),
      .landing_beat  (landing_beat),
      .release_valid (release_valid),
      .release_line  (release_line),
      .release_beat  (release_beat),
      .release_data  (release_data),
      .release_be    (release_be),
      .release_poison(release_poison),
      .release_go    (release_go)
  );

  wire [ROW_W-1:0] landing_row = {landing_line, landing_beat};
  wire [ROW_W-1:0] release_row = {release_line, release_beat};
  wire [BANK_W-1:0] release_bank = bank_of(release_line[0], release_beat);
  wire [`MHN_BE_W-1:0] release_old;

  // FILL PATH
  wire fs_valid;
  wire [ROW_W-1:0] fs_row;
  wire [BANK_W-1:0] fs_bank;
  wire [`MHN_DATA_W-1:0] fs_data;
  wire [`MHN_POISON_W-1:0] fs_poison;
  wire fs_pull;
  wire [`MHN_BE_W-1:0] fs_old;
  wire [`MHN_BE_W-1:0] fill_mask;
  wire fill_use;
  wire fill_to_bank;
  wire fill_to_store;
  wire fill_first;
  wire first_keep;
  wire [ROW_W-1:0] first_row;
  wire [`MHN_POISON_W-1:0] first_poison;
  wire [ROW_N-1:0] parked;
  wire store_merge;
  wire [ROW_W-1:0] store_pick_row;
  wire [BANK_W-1:0] store_pick_bank;
  wire [`MHN_BE_W-1:0] store_pick_old;
  wire [`MHN_BE_W-1:0] store_pick_mask;
  wire [`MHN_DATA_W-1:0] store_rdata;

  // The release takes its bank after merge writes and the two holds. It may
  // write a parked row, because the merge fills only the bytes still invalid.
  // The fill stage of its own row holds it, since both update the same valid
  // bits. A line poisoned in the same cycle does not, because the row bits
  // apply the mark ahead of the release.
  wire release_row_busy = fill_use && (fs_row == release_row);
  wire release_wr = release_valid && (release_be != {`MHN_BE_W{1'b0}}) &&
      !mw_valid[release_bank] && !bank_hold[release_bank] && !release_row_busy;
  wire release_rmw = release_wr && ((release_old & ~release_be) != {`MHN_BE_W{1'b0}});
  wire [3:0] release_taken = release_wr ? onehot4(release_bank) : 4'b0000;
  assign release_go = release_wr || (release_valid && (release_be == {`MHN_BE_W{1'b0}}));

  mhn_db_fill u_fill (
      .clk                 (clk),
      .rst_n               (rst_n),
      .line_clear          (line_clear),
      .mi_fill_valid       (mi_fill_valid),
      .mi_fill_line        (mi_fill_line),
      .mi_fill_beat        (mi_fill_beat),
      .mi_fill_data        (mi_fill_data),
      .mi_fill_poison      (mi_fill_poison),
      .mi_fill_err         (mi_fill_err),
      .mi_fill_atomic      (mi_fill_atomic),
      .mi_fill_pull        (mi_fill_pull),
      .mi_fill_first_poison(mi_fill_first_poison),
      .fs_old              (fs_old),
      .store_pick_old      (store_pick_old),
      .fill_bank_busy      (mw_valid | low_hold | release_taken),
      .merge_bank_busy     (mw_valid | brd_hold | atr_hold | release_taken),
      .bwr_hold            (bwr_hold),
      .bwr_hold_row        (bwr_hold_row_reg),
      .fs_valid            (fs_valid),
      .fs_row              (fs_row),
      .fs_bank             (fs_bank),
      .fs_data             (fs_data),
      .fs_poison           (fs_poison),
      .fs_pull             (fs_pull),
      .fill_mask           (fill_mask),
      .fill_use            (fill_use),
      .fill_to_bank        (fill_to_bank),
      .fill_to_store       (fill_to_store),
      .fill_first          (fill_first),
      .first_keep          (first_keep),
      .first_row           (first_row),
      .first_poison        (first_poison),
      .parked              (parked),
      .store_merge         (store_merge),
      .store_pick_row      (store_pick_row),
      .store_pick_bank     (store_pick_bank),
      .store_pick_mask     (store_pick_mask),
      .store_rdata         (store_rdata)
  );

  wire [3:0] taken_fill = mw_valid | release_taken | (fill_to_bank ? onehot4(fs_bank) : 4'b0000);

  // READ RETURNS
  reg brd_rvalid_reg;
  reg [BANK_W-1:0] brd_bank_reg;
  reg [`MHN_BE_W-1:0] brd_be_reg;
  reg [`MHN_POISON_W-1:0] brd_poison_reg;
  reg atr_rvalid_reg;
  reg [BANK_W-1:0] atr_bank_reg;
  reg [`MHN_POISON_W-1:0] atr_poison_reg;
  reg dsr_rvalid_reg;
  reg [BANK_W-1:0] dsr_bank_reg;
  reg [`MHN_POISON_W-1:0] dsr_poison_reg;
  reg cpr_rvalid_reg;
  reg [BANK_W-1:0] cpr_bank_reg;
  reg [`MHN_POISON_W-1:0] cpr_poison_reg;


  wire [BANK_N*`MHN_DATA_W-1:0] bank_rdata;
  wire [`MHN_DATA_W-1:0] ram_rdata[0:BANK_N-1];

  genvar g;
  generate
    for (g = 0; g < BANK_N; g = g + 1) begin : g_rdata
      assign ram_rdata[g] = bank_rdata[g*`MHN_DATA_W+:`MHN_DATA_W];
    end
  endgenerate

  // DATA SEND REQUESTS
  wire ds_rd_valid;
  wire [`MHN_TRK_W-1:0] ds_rd_line;
  wire ds_rd_beat;
  wire [ROW_W-1:0] ds_row = {ds_rd_line, ds_rd_beat};
  wire [BANK_W-1:0] ds_bank = bank_of(ds_rd_line[0], ds_rd_beat);

  // external ports
  wire [ROW_W-1:0] mi_row = {mi_brd_line, mi_brd_beat};
  wire [BANK_W-1:0] mi_bank = bank_of(mi_brd_line[0], mi_brd_beat);
  wire [ROW_W-1:0] at_row = {at_brd_line, at_brd_beat};
  wire [BANK_W-1:0] at_bank = bank_of(at_brd_line[0], at_brd_beat);
  wire [ROW_W-1:0] bwr_row = {at_bwr_line, at_bwr_beat};
  wire [BANK_W-1:0] bwr_bank = bank_of(at_bwr_line[0], at_bwr_beat);
  wire [`MHN_BE_W-1:0] bwr_old;

  // LINE COPIES
  wire cp_rd_valid;
  wire [`MHN_TRK_W-1:0] cp_rd_line;
  wire cp_rd_beat;
  wire cp_wr_valid;
  wire [`MHN_TRK_W-1:0] cp_wr_line;
  wire cp_wr_beat;
  wire [`MHN_DATA_W-1:0] cp_wr_data;
  wire [`MHN_POISON_W-1:0] cp_wr_poison;
  wire [ROW_W-1:0] cpr_row = {cp_rd_line, cp_rd_beat};
  wire [BANK_W-1:0] cpr_bank = bank_of(cp_rd_line[0], cp_rd_beat);
  wire [ROW_W-1:0] cpw_row = {cp_wr_line, cp_wr_beat};
  wire [BANK_W-1:0] cpw_bank = bank_of(cp_wr_line[0], cp_wr_beat);
  wire [`MHN_BE_W-1:0] cpw_old;

  // PENDING FILLS AND RELEASES
  // Reads of a row wait until its fill or held beat is in the bank.
  wire [ROW_W-1:0] in_fill_row = {mi_fill_line, mi_fill_beat};
  wire ds_fill_hit = parked[ds_row] || (mi_fill_valid && (in_fill_row == ds_row)) ||
      (fs_valid && (fs_row == ds_row)) || (landing_valid && (landing_row == ds_row)) ||
      (release_valid && (release_row == ds_row));
  wire mi_fill_hit = parked[mi_row] || (mi_fill_valid && (in_fill_row == mi_row)) ||
      (fs_valid && (fs_row == mi_row)) || (landing_valid && (landing_row == mi_row)) ||
      (release_valid && (release_row == mi_row));
  wire at_fill_hit = parked[at_row] || (mi_fill_valid && (in_fill_row == at_row)) ||
      (fs_valid && (fs_row == at_row)) || (landing_valid && (landing_row == at_row)) ||
      (release_valid && (release_row == at_row));
  wire cpr_fill_hit = parked[cpr_row] || (mi_fill_valid && (in_fill_row == cpr_row)) ||
      (fs_valid && (fs_row == cpr_row)) || (landing_valid && (landing_row == cpr_row)) ||
      (release_valid && (release_row == cpr_row));

  // Writes wait while their row is parked or is being parked.
  wire din_row_busy = parked[dh_row] || (fill_use && (fs_row == dh_row));
  wire bwr_row_busy = parked[bwr_row] || (fill_use && (fs_row == bwr_row));
  wire cpw_row_busy = parked[cpw_row] || (fill_use && (fs_row == cpw_row)) ||
      (landing_valid && (landing_row == cpw_row)) || (release_valid && (release_row == cpw_row));

  // BANK SCHEDULE
  // Order: merge writes, the ALU write and buffer read holds, releases, the ALU read hold, fill,
  // parked row merge, then DAT in and sends, then the external ports. A refused external port
  // blocks DAT in and sends for a cycle so it cannot starve.
  wire [3:0] taken_a = taken_fill | (store_merge ? onehot4(store_pick_bank) : 4'b0000);

  wire din_ok = dinq_nonempty && !se_din_hold && !taken_a[dh_bank] && !low_hold[dh_bank] &&
      !din_row_busy && !hold_head_blocked && !ext_starved_reg && !atr_hold_reg;
  wire ds_ok = ds_rd_valid && !taken_a[ds_bank] && !low_hold[ds_bank] && !ds_fill_hit &&
      !ext_starved_reg;
  assign din_show = ds_starved_reg ? (din_ok && !(ds_ok && (ds_bank == dh_bank))) : din_ok;
  wire ds_go = ds_starved_reg ? ds_ok : (ds_ok && !(din_ok && (ds_bank == dh_bank)));
  wire [3:0] taken_b = taken_a | (din_show ? onehot4(
      dh_bank
  ) : 4'b0000) | (ds_go ? onehot4(
      ds_bank
  ) : 4'b0000);

  // A memory interface read takes a bank the ALU read holds only with its own hold.
  assign db_brd_ready = !taken_b[mi_bank] && !bwr_hold[mi_bank] && !(atr_hold[mi_bank] && !brd_hold_reg) &&
      !mi_fill_hit;
  wire mi_go = mi_brd_valid && db_brd_ready;
  wire [3:0] taken_c = taken_b | (mi_go ? onehot4(mi_bank) : 4'b0000);

  assign db_at_brd_ready   = !taken_c[at_bank] && !bwr_hold[at_bank] && !at_fill_hit;
  assign db_at_brd_pending = at_fill_hit;
  wire at_go = at_brd_valid && db_at_brd_ready;
  wire [3:0] taken_d = taken_c | (at_go ? onehot4(at_bank) : 4'b0000);

  // The ALU never reads and writes in one cycle, so its write looks past its own read.
  assign db_at_bwr_ready = !taken_c[bwr_bank] && !bwr_row_busy;
  wire bwr_go = at_bwr_valid && db_at_bwr_ready;
  wire [3:0] taken_e = taken_d | (bwr_go ? onehot4(bwr_bank) : 4'b0000);

  // Copies come last. A copy runs only while the tracker holds its source line.
  wire cp_rd_go = cp_rd_valid && !taken_e[cpr_bank] && !bwr_hold[cpr_bank] && !cpr_fill_hit;
  wire cp_wr_go = cp_wr_valid && !taken_e[cpw_bank] && !bwr_hold[cpw_bank] && !cpw_row_busy;

  wire ext_refused = (mi_brd_valid && !db_brd_ready) || (at_brd_valid && !db_at_brd_ready) ||
      (at_bwr_valid && !db_at_bwr_ready) || (cp_rd_valid && !cp_rd_go) ||
      (cp_wr_valid && !cp_wr_go);

  // DAT IN DISPOSITION
  // A held beat and a WriteDataCancel beat write nothing into the line.
  assign din_take_line = din_show && trk_din_take && !trk_din_to_alu;
  wire din_trk = din_take_line && !trk_din_first_beat && !dh_cancel;
  wire din_se = din_show && !trk_din_take && se_din_take && se_din_write;
  wire din_unexp = din_show && !trk_din_take && !se_din_take;
  // Snoop data fills only invalid bytes of a row that the requester or an
  // earlier answer wrote. Over memory or copied bytes alone it writes all
  // its bytes, because the owner's data is newer.
  wire [`MHN_BE_W-1:0] din_se_mask = dh_owned ? (dh_be & ~dh_old) : dh_be;
  wire [`MHN_BE_W-1:0] din_mask = din_trk ? dh_be : (din_se ? din_se_mask : {`MHN_BE_W{1'b0}});
  wire din_wr = (din_mask != {`MHN_BE_W{1'b0}});
  wire din_rmw = din_wr && ((dh_old & ~din_mask) != {`MHN_BE_W{1'b0}});

  wire bwr_wr = bwr_go && (at_bwr_be != {`MHN_BE_W{1'b0}});
  wire bwr_rmw = bwr_wr && ((bwr_old & ~at_bwr_be) != {`MHN_BE_W{1'b0}});

  // A copy fills only the bytes that are still invalid, as memory data does.
  wire [`MHN_BE_W-1:0] cpw_mask = ~cpw_old;
  wire cpw_wr = cp_wr_go && (cpw_mask != {`MHN_BE_W{1'b0}});
  wire cpw_rmw = cpw_wr && (cpw_old != {`MHN_BE_W{1'b0}});

  // BANKS
  mhn_db_banks u_banks (
      .clk            (clk),
      .rst_n          (rst_n),
      .release_wr     (release_wr),
      .release_rmw    (release_rmw),
      .release_row    (release_row),
      .release_data   (release_data),
      .release_mask   (release_be),
      .fill_to_bank   (fill_to_bank),
      .fs_row         (fs_row),
      .fs_data        (fs_data),
      .store_merge    (store_merge),
      .store_pick_row (store_pick_row),
      .store_pick_mask(store_pick_mask),
      .store_rdata    (store_rdata),
      .din_show       (din_show),
      .din_wr         (din_wr),
      .din_rmw        (din_rmw),
      .dh_row         (dh_row),
      .din_data       (dh_flit[`MHN_DAT_DATA]),
      .din_mask       (din_mask),
      .ds_go          (ds_go),
      .ds_row         (ds_row),
      .mi_go          (mi_go),
      .mi_row         (mi_row),
      .at_go          (at_go),
      .at_row         (at_row),
      .bwr_go         (bwr_go),
      .bwr_wr         (bwr_wr),
      .bwr_rmw        (bwr_rmw),
      .bwr_row        (bwr_row),
      .bwr_data       (at_bwr_data),
      .bwr_mask       (at_bwr_be),
      .cp_rd_go       (cp_rd_go),
      .cpr_row        (cpr_row),
      .cp_wr_go       (cp_wr_go),
      .cpw_wr         (cpw_wr),
      .cpw_rmw        (cpw_rmw),
      .cpw_row        (cpw_row),
      .cpw_data       (cp_wr_data),
      .cpw_mask       (cpw_mask),
      .mw_valid       (mw_valid),
      .bank_rdata     (bank_rdata)
  );

  // BYTE VALID AND POISON BITS
  wire [`MHN_BE_W-1:0] mi_valid;
  wire [`MHN_POISON_W-1:0] mi_poison;
  wire [`MHN_POISON_W-1:0] at_poison;
  wire [`MHN_POISON_W-1:0] ds_poison;
  wire [`MHN_POISON_W-1:0] cpr_poison;

  mhn_db_row_bits u_row_bits (
      .clk               (clk),
      .rst_n             (rst_n),
      .line_clear        (line_clear),
      .trk_pu_lines      (trk_pu_lines),
      .trk_cp_stale_lines(trk_cp_stale_lines),
      .trk_pull_lines    (trk_pull_lines),
      .fill_use          (fill_use),
      .fill_to_store     (fill_to_store),
      .fs_row            (fs_row),
      .fill_mask         (fill_mask),
      .fs_poison         (fs_poison),
      .fs_pull           (fs_pull),
      .fill_first        (fill_first),
      .first_keep        (first_keep),
      .first_row         (first_row),
      .first_poison      (first_poison),
      .store_merge       (store_merge),
      .store_pick_row    (store_pick_row),
      .release_wr        (release_wr),
      .release_row       (release_row),
      .release_mask      (release_be),
      .release_poison    (release_poison),
      .din_wr            (din_wr),
      .dh_row            (dh_row),
      .din_mask          (din_mask),
      .din_poison        (dh_flit[`MHN_DAT_POISON]),
      .bwr_wr            (bwr_wr),
      .bwr_row           (bwr_row),
      .bwr_mask          (at_bwr_be),
      .cpw_wr            (cpw_wr),
      .cpw_row           (cpw_row),
      .cpw_mask          (cpw_mask),
      .cpw_poison        (cp_wr_poison),
      .fs_old            (fs_old),
      .store_pick_old    (store_pick_old),
      .release_old       (release_old),
      .dh_old            (dh_old),
      .dh_owned          (dh_owned),
      .bwr_old           (bwr_old),
      .cpw_old           (cpw_old),
      .mi_row            (mi_row),
      .at_row            (at_row),
      .ds_row            (ds_row),
      .cpr_row           (cpr_row),
      .mi_valid          (mi_valid),
      .mi_poison         (mi_poison),
      .at_poison         (at_poison),
      .ds_poison         (ds_poison),
      .cpr_poison        (cpr_poison)
  );

  // READ RETURN REGISTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      brd_rvalid_reg  <= 1'b0;
      atr_rvalid_reg  <= 1'b0;
      dsr_rvalid_reg  <= 1'b0;
      cpr_rvalid_reg  <= 1'b0;
      bwr_starved_reg <= 1'b0;
      brd_hold_reg    <= 1'b0;
      atr_hold_reg    <= 1'b0;
      ext_starved_reg <= 1'b0;
      ds_starved_reg  <= 1'b0;
    end else begin
      brd_rvalid_reg  <= mi_go;
      atr_rvalid_reg  <= at_go;
      dsr_rvalid_reg  <= ds_go;
      cpr_rvalid_reg  <= cp_rd_go;
      bwr_starved_reg <= at_bwr_valid && !db_at_bwr_ready;
      brd_hold_reg    <= mi_brd_valid && !db_brd_ready && !mi_fill_hit;
      atr_hold_reg    <= at_brd_valid && !db_at_brd_ready && !at_fill_hit;
      ext_starved_reg <= ext_refused && !ext_starved_reg;
      ds_starved_reg  <= ds_rd_valid && !ds_go;
    end
  end

  // rows of the holds
  always @(posedge clk) begin
    bwr_hold_row_reg  <= bwr_row;
    brd_hold_bank_reg <= mi_bank;
    atr_hold_bank_reg <= at_bank;
  end

  always @(posedge clk) begin
    if (mi_go) begin
      brd_bank_reg   <= mi_bank;
      brd_be_reg     <= mi_valid;
      brd_poison_reg <= mi_poison;
    end
    if (at_go) begin
      atr_bank_reg   <= at_bank;
      atr_poison_reg <= at_poison;
    end
    if (ds_go) begin
      dsr_bank_reg   <= ds_bank;
      dsr_poison_reg <= ds_poison;
    end
    if (cp_rd_go) begin
      cpr_bank_reg   <= cpr_bank;
      cpr_poison_reg <= cpr_poison;
    end
  end

  assign db_brd_rvalid    = brd_rvalid_reg;
  assign db_brd_data      = ram_rdata[brd_bank_reg];
  assign db_brd_be        = brd_be_reg;
  assign db_brd_poison    = brd_poison_reg;
  assign db_at_brd_rvalid = atr_rvalid_reg;
  assign db_at_brd_data   = ram_rdata[atr_bank_reg];
  assign db_at_brd_poison = atr_poison_reg;

  mhn_db_copy u_copy (
      .clk             (clk),
      .rst_n           (rst_n),
      .trk_cp_valid    (trk_cp_valid),
      .trk_cp_src      (trk_cp_src),
      .trk_cp_dst      (trk_cp_dst),
      .db_cp_ready     (db_cp_ready),
      .db_cp_done_valid(db_cp_done_valid),
      .db_cp_done_trk  (db_cp_done_trk),
      .db_cp_done_src  (db_cp_done_src),
      .cp_rd_valid     (cp_rd_valid),
      .cp_rd_line      (cp_rd_line),
      .cp_rd_beat      (cp_rd_beat),
      .cp_rd_go        (cp_rd_go),
      .cp_land_valid   (cpr_rvalid_reg),
      .cp_land_data    (ram_rdata[cpr_bank_reg]),
      .cp_land_poison  (cpr_poison_reg),
      .cp_wr_valid     (cp_wr_valid),
      .cp_wr_line      (cp_wr_line),
      .cp_wr_beat      (cp_wr_beat),
      .cp_wr_data      (cp_wr_data),
      .cp_wr_poison    (cp_wr_poison),
      .cp_wr_go        (cp_wr_go)
  );

  // UNEXPECTED DATA
  mhn_db_unexpected u_unexpected (
      .clk            (clk),
      .rst_n          (rst_n),
      .er_node_nid    (er_node_nid),
      .er_node_valid  (er_node_valid),
      .quarantine_view(quarantine_view),
      .din_unexp      (din_unexp),
      .dh_src         (dh_flit[`MHN_DAT_SRC]),
      .dh_txn         (dh_txn),
      .dh_opcode      (dh_flit[`MHN_DAT_OPCODE]),
      .db_flt_valid   (db_flt_valid),
      .db_flt         (db_flt)
  );

  assign db_din_head  = dinq_nonempty;
  assign db_din_valid = din_show;
  assign db_din_flit  = dh_flit;

  // DAT OUTPUT
  mhn_db_dat_out u_dat_out (
      .clk             (clk),
      .rst_n           (rst_n),
      .home_nid        (home_nid),
      .trk_ds_valid    (trk_ds_valid),
      .trk_ds_trk      (trk_ds_trk),
      .trk_ds_line     (trk_ds_line),
      .trk_ds_beats    (trk_ds_beats),
      .trk_ds_tgt      (trk_ds_tgt),
      .trk_ds_txn      (trk_ds_txn),
      .trk_ds_opcode   (trk_ds_opcode),
      .trk_ds_resp     (trk_ds_resp),
      .trk_ds_resp_err (trk_ds_resp_err),
      .db_ds_done_valid(db_ds_done_valid),
      .db_ds_done_trk  (db_ds_done_trk),
      .ds_rd_valid     (ds_rd_valid),
      .ds_rd_line      (ds_rd_line),
      .ds_rd_beat      (ds_rd_beat),
      .ds_rd_go        (ds_go),
      .ds_land_valid   (dsr_rvalid_reg),
      .ds_land_data    (ram_rdata[dsr_bank_reg]),
      .ds_land_poison  (dsr_poison_reg),
      .mi_ct_valid     (mi_ct_valid),
      .mi_ct_flit      (mi_ct_flit),
      .db_ct_ready     (db_ct_ready),
      .m_dat_flitv     (m_dat_flitv),
      .m_dat_flit      (m_dat_flit),
      .m_dat_lcrdv     (m_dat_lcrdv)
  );

endmodule
