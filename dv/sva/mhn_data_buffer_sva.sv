// Bound checkers for the data buffer: DAT credits, queues, bank use, merges, read ports and sends.

`include "mhn_defs.vh"

module mhn_data_buffer_sva (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  db_din_valid,
    input logic                  trk_din_take,
    input logic                  se_din_take,
    input logic                  trk_ds_valid,
    input logic [           1:0] trk_ds_beats,
    input logic                  mi_fill_valid,
    input logic                  mi_brd_valid,
    input logic                  db_brd_ready,
    input logic [`MHN_TRK_W-1:0] mi_brd_line,
    input logic                  mi_brd_beat,
    input logic                  db_brd_rvalid,
    input logic                  at_brd_valid,
    input logic                  db_at_brd_ready,
    input logic                  db_at_brd_rvalid,
    input logic                  at_bwr_valid,
    input logic                  db_at_bwr_ready,
    input logic [  `MHN_BE_W-1:0] at_bwr_be,
    input logic                  db_flt_valid,
    input logic [`MHN_FLT_W-1:0] db_flt,
    // internal state
    input logic                  fill_use,
    input logic [           7:0] fs_row,
    input logic                  fill_to_bank,
    input logic                  fill_to_store,
    input logic                  store_merge,
    input logic [           1:0] store_pick_bank,
    input logic [         255:0] parked,
    input logic [           7:0] dh_row,
    input logic [           7:0] ds_row,
    input logic [           7:0] mi_row,
    input logic [           7:0] at_row,
    input logic [           7:0] bwr_row,
    input logic                  din_show,
    input logic                  ds_go,
    input logic                  mi_go,
    input logic                  at_go,
    input logic                  bwr_go,
    input logic                  din_wr,
    input logic                  din_rmw,
    input logic [          31:0] din_mask,
    input logic                  din_take_line,
    input logic                  trk_din_first_beat,
    input logic                  dh_cancel,
    input logic                  bwr_wr,
    input logic                  bwr_rmw,
    input logic [           1:0] fs_bank,
    input logic [           1:0] dh_bank,
    input logic [           1:0] ds_bank,
    input logic [           1:0] mi_bank,
    input logic [           1:0] at_bank,
    input logic [           1:0] bwr_bank,
    input logic [           3:0] mw_valid,
    input logic                  release_valid,
    input logic                  release_wr,
    input logic                  release_rmw,
    input logic [           7:0] release_row,
    input logic [           1:0] release_bank,
    input logic [          31:0] release_be,
    input logic                  landing_valid,
    input logic [           7:0] landing_row,
    input logic                  trk_cp_valid,
    input logic                  db_cp_ready,
    input logic                  cp_rd_valid,
    input logic                  cp_rd_go,
    input logic                  cp_wr_valid,
    input logic                  cp_wr_go,
    input logic [           7:0] cpr_row,
    input logic [           7:0] cpw_row,
    input logic                  first_keep,
    input logic [           7:0] first_row,
    input logic [           7:0] store_pick_row
);

  // DAT IN
  a_din_one_taker :
  assert property (@(posedge clk) disable iff (!rst_n) db_din_valid |-> !(trk_din_take && se_din_take));

  a_din_take_only_shown :
  assert property (@(posedge clk) disable iff (!rst_n)
      (trk_din_take || se_din_take) |-> db_din_valid);

  a_unexp_logged :
  assert property (@(posedge clk) disable iff (!rst_n)
      db_din_valid && !trk_din_take && !se_din_take |=> db_flt_valid);

  a_unexp_class :
  assert property (@(posedge clk) disable iff (!rst_n)
      db_flt_valid |-> db_flt[`MHN_FLT_CLASS] inside {`MHN_FC_UNKNOWN_SRC, `MHN_FC_QUARANTINED,
      `MHN_FC_UNEXP_DAT});

  // A parked row is read by nothing and written only by a release until its merge.
  a_parked_no_din :
  assert property (@(posedge clk) disable iff (!rst_n) din_show && din_wr |-> !parked[dh_row]);

  a_parked_no_bwr :
  assert property (@(posedge clk) disable iff (!rst_n) bwr_go |-> !parked[bwr_row]);

  a_parked_no_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(ds_go && parked[ds_row]) && !(mi_go && parked[mi_row]) &&
      !(at_go && parked[at_row]));

  // A parked first beat sets its poison alone, because the row bits take one
  // write a row a cycle. Only a held beat's release, which the row bits merge
  // over that poison, may land on the row in the same cycle.
  a_first_poison_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      first_keep |-> !(din_wr && dh_row == first_row) && !(bwr_wr && bwr_row == first_row) &&
      !(store_merge && store_pick_row == first_row));

  // HELD FIRST BEATS
  // A held beat and a WriteDataCancel beat write nothing into the line.
  a_held_beat_no_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      din_take_line && (trk_din_first_beat || dh_cancel) |-> !din_wr);

  // No row is read while its held beat is on its way into the bank.
  a_release_before_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(ds_go && ((release_valid && release_row == ds_row) || (landing_valid && landing_row == ds_row))) &&
      !(mi_go && ((release_valid && release_row == mi_row) || (landing_valid && landing_row == mi_row))) &&
      !(at_go && ((release_valid && release_row == at_row) || (landing_valid && landing_row == at_row))) &&
      !(cp_rd_go && ((release_valid && release_row == cpr_row) ||
      (landing_valid && landing_row == cpr_row))));

  // A release may write a parked row, never the row in the fill stage.
  a_release_not_in_fill :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_wr |-> !(fill_use && fs_row == release_row));

  c_release_parked :
  cover property (@(posedge clk) disable iff (!rst_n) release_wr && parked[release_row]);

  a_whole_release_no_read :
  assert property (@(posedge clk) disable iff (!rst_n) release_wr && release_be == '1 |-> !release_rmw);

  c_release_rmw :
  cover property (@(posedge clk) disable iff (!rst_n) release_rmw);

  // BANK USE
  // Every bank does at most one operation a cycle, a merge write included.
  function automatic int bank_users(input int bank);
    int n;
    n = mw_valid[bank] ? 1 : 0;
    if (release_wr && int'(release_bank) == bank) n++;
    if (fill_to_bank && int'(fs_bank) == bank) n++;
    if (store_merge && int'(store_pick_bank) == bank) n++;
    if (din_show && din_wr && int'(dh_bank) == bank) n++;
    if (ds_go && int'(ds_bank) == bank) n++;
    if (mi_go && int'(mi_bank) == bank) n++;
    if (at_go && int'(at_bank) == bank) n++;
    if (bwr_go && int'(bwr_bank) == bank) n++;
    return n;
  endfunction

  a_bank0_single :
  assert property (@(posedge clk) disable iff (!rst_n) bank_users(0) <= 1);
  a_bank1_single :
  assert property (@(posedge clk) disable iff (!rst_n) bank_users(1) <= 1);
  a_bank2_single :
  assert property (@(posedge clk) disable iff (!rst_n) bank_users(2) <= 1);
  a_bank3_single :
  assert property (@(posedge clk) disable iff (!rst_n) bank_users(3) <= 1);

  // READ-MODIFY-WRITE
  // A write that covers the whole beat never reads.
  a_whole_din_no_read :
  assert property (@(posedge clk) disable iff (!rst_n) din_wr && din_mask == '1 |-> !din_rmw);

  a_whole_bwr_no_read :
  assert property (@(posedge clk) disable iff (!rst_n) bwr_wr && at_bwr_be == '1 |-> !bwr_rmw);

  c_din_rmw :
  cover property (@(posedge clk) disable iff (!rst_n) din_rmw);

  c_bwr_rmw :
  cover property (@(posedge clk) disable iff (!rst_n) bwr_rmw);

  // READ PORTS
  a_brd_return :
  assert property (@(posedge clk) disable iff (!rst_n)
      mi_brd_valid && db_brd_ready |=> db_brd_rvalid);

  a_brd_no_spurious :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(mi_brd_valid && db_brd_ready) |=> !db_brd_rvalid);

  a_brd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      mi_brd_valid && !db_brd_ready |=> mi_brd_valid && $stable(
      mi_brd_line
  ) && $stable(
      mi_brd_beat
  ));

  // The ALU write's ready skips the ALU read's bank, since the two never share a cycle.
  a_alu_read_or_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(at_brd_valid && at_bwr_valid));

  a_at_brd_return :
  assert property (@(posedge clk) disable iff (!rst_n)
      at_brd_valid && db_at_brd_ready |=> db_at_brd_rvalid);

  // Bound derived in the microarchitecture notes (bank order and wait
  // bounds): a read behind its row's release waits for the landing cycle,
  // the release's 11 blocked cycles and its own cycle, then one read hold
  // episode of 4. It assumes the row has no parked fill, whose merge the
  // bank arbitration does not bound.
  a_ext_progress :
  assert property (@(posedge clk) disable iff (!rst_n) mi_brd_valid |-> ##[0:17] db_brd_ready);

  // A refused ALU write holds its bank in the next cycle, so it goes in
  // within two cycles.
  a_bwr_progress :
  assert property (@(posedge clk) disable iff (!rst_n) at_bwr_valid |-> ##[0:2] db_at_bwr_ready);

  // LINE COPIES
  // A copy is taken only by an idle copy unit and never copies a line onto
  // itself. The progress bounds are not proven; the copy takes a bank last.
  a_cp_taken_idle :
  assert property (@(posedge clk) disable iff (!rst_n) trk_cp_valid |-> db_cp_ready);
  a_cp_rows_differ :
  assert property (@(posedge clk) disable iff (!rst_n)
      cp_rd_valid || cp_wr_valid |-> cpr_row[7:1] != cpw_row[7:1]);
  a_cp_rd_progress :
  assert property (@(posedge clk) disable iff (!rst_n) cp_rd_valid |-> ##[0:32] cp_rd_go);
  a_cp_wr_progress :
  assert property (@(posedge clk) disable iff (!rst_n) cp_wr_valid |-> ##[0:32] cp_wr_go);

  // SENDS
  a_send_has_beats :
  assert property (@(posedge clk) disable iff (!rst_n) trk_ds_valid |-> trk_ds_beats != 2'b00);

  // PULL FILLS
  // A row marked as holding a parked pull fill is parked, and a row that a
  // pull fill made whole is never parked again.
  wire [255:0] pull_parked = u_row_bits.pull_parked_reg;
  wire [255:0] pull_whole = u_row_bits.pull_whole_reg;

  a_pull_parked_in_store :
  assert property (@(posedge clk) disable iff (!rst_n) (pull_parked & ~parked) == '0);

  a_pull_whole_not_parked :
  assert property (@(posedge clk) disable iff (!rst_n) (pull_whole & parked) == '0);

endmodule

module mhn_db_din_queue_sva (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 sf_init_done,
    input logic                 s_dat_flitv,
    input logic                 s_dat_lcrdv,
    input logic                 head_valid,
    input logic [  `MHN_TO_W:0] head_age,
    input logic                 pop,
    input logic [          3:0] dinq_count,
    input logic [          3:0] din_crd_owed_reg,
    input logic [          2:0] dinq_rd_ptr,
    input logic [  `MHN_TO_W:0] age_reg         [`MHN_DAT_IN_CRD]
);

  localparam int SLOTS = `MHN_DAT_IN_CRD;
  localparam logic [`MHN_TO_W:0] AGE_FRESH = 1;
  localparam logic [`MHN_TO_W:0] AGE_MAX = 1 << `MHN_TO_W;

  // DAT IN CREDITS AND QUEUE
  a_no_credit_in_reset :
  assert property (@(posedge clk) !rst_n |=> !s_dat_lcrdv);

  a_no_credit_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) s_dat_lcrdv |-> $past(rst_n) && $past(sf_init_done));

  a_slots_conserved :
  assert property (@(posedge clk) disable iff (!rst_n) int'(din_crd_owed_reg) + int'(dinq_count) <= SLOTS);

  a_din_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) s_dat_flitv |-> int'(dinq_count) < SLOTS);

  a_pop_shown :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_valid);

  // AGE COUNT
  // A flit shown in the cycle after it was valid at the port has age one, and a head that
  // stays counts up by one a cycle until 2**MHN_TO_W. The registered head age always
  // equals the count of the head's slot.
  a_age_fresh :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_dat_flitv && !head_valid |=> head_valid && head_age == AGE_FRESH);

  a_age_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_valid && !pop && head_age != AGE_MAX |=> head_age == $past(head_age) + 1'b1);

  a_age_saturates :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_valid && !pop && head_age == AGE_MAX |=> head_age == AGE_MAX);

  a_age_copy :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid |-> head_age == age_reg[dinq_rd_ptr]);

endmodule

module mhn_db_dat_out_sva (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  trk_ds_valid,
    input logic                  mi_ct_valid,
    input logic                  db_ct_ready,
    input logic                  m_dat_lcrdv,
    input logic                  m_dat_flitv,
    input logic [`MHN_CRD_W-1:0] crd_count_reg,
    input logic [  `MHN_TRK_W:0] sq_count_reg,
    input logic [           1:0] st_count_reg,
    input logic                  st_aged,
    input logic [           2:0] st_wait_reg,
    input logic                  st_head_valid,
    input logic                  st_push,
    input logic                  buf_go,
    input logic                  ct_go,
    input logic                  fl_valid_reg,
    input logic                  ds_land_valid
);

  // OUTPUT CREDITS
  a_send_with_credit :
  assert property (@(posedge clk) disable iff (!rst_n) (ct_go || buf_go) |-> crd_count_reg != 0);

  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_dat_lcrdv |-> crd_count_reg < `MHN_OUT_CRD_MAX || ct_go || buf_go);

  a_one_flit :
  assert property (@(posedge clk) disable iff (!rst_n) !(ct_go && buf_go));

  a_out_reset :
  assert property (@(posedge clk) !rst_n |=> !m_dat_flitv);

  // ARBITRATION
  a_aged_blocks_ct :
  assert property (@(posedge clk) disable iff (!rst_n) st_aged |-> !db_ct_ready);

  // A buffered head beat leaves at its fifth cycle with a credit, whatever cut-through offers.
  a_buffered_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
      st_head_valid && crd_count_reg != 0 && st_wait_reg == 3'd4 |-> buf_go);

  // QUEUES
  a_send_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) trk_ds_valid |-> sq_count_reg < `MHN_TRK_N);

  a_stage_room :
  assert property (@(posedge clk) disable iff (!rst_n) st_push |-> st_count_reg < 3 || buf_go);

  a_land_matches :
  assert property (@(posedge clk) disable iff (!rst_n) ds_land_valid == fl_valid_reg);

  a_ct_ready_needs_credit :
  assert property (@(posedge clk) disable iff (!rst_n) db_ct_ready |-> crd_count_reg != 0);

  c_aged_win :
  cover property (@(posedge clk) disable iff (!rst_n) st_aged && mi_ct_valid && buf_go);

endmodule

module mhn_db_fill_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         mi_fill_valid,
    input logic         fs_valid_reg,
    input logic         fs_live_reg,
    input logic         fs_parked_reg,
    input logic [  7:0] fs_row,
    input logic [ 31:0] fs_old,
    input logic [ 31:0] fill_mask,
    input logic         fill_to_bank,
    input logic         fill_to_store,
    input logic         store_merge,
    input logic [  7:0] store_pick_row,
    input logic [255:0] parked_reg,
    input logic         fs_drop,
    input logic         fs_first,
    input logic         fs_err_reg,
    input logic         first_resolve,
    input logic         first_keep,
    input logic [  7:0] first_row,
    input logic [255:0] first_waiting
);

  // FILLS
  // R beats cannot be held back: every beat with bytes to fill is written in its stage cycle,
  // into its bank or into the fill store, even in the cycle its line is cleared.
  a_fill_never_lost :
  assert property (@(posedge clk) disable iff (!rst_n)
      fs_valid_reg && fs_live_reg && !fs_drop && fill_mask != '0 |->
      fill_to_bank || fill_to_store);

  // ATOMIC AND PULL READS
  // An atomic's or a pull's first beat is parked and stays out of the merge
  // until its last beat. An atomic's is dropped when either beat failed.
  a_first_parked :
  assert property (@(posedge clk) disable iff (!rst_n) !(fs_first && fill_to_bank));

  a_first_drop_no_fill :
  assert property (@(posedge clk) disable iff (!rst_n) fs_drop |-> !fill_to_bank && !fill_to_store);

  a_first_not_merged :
  assert property (@(posedge clk) disable iff (!rst_n) store_merge |-> !first_waiting[store_pick_row]);

  a_first_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      first_resolve && fs_drop |=> !parked_reg[$past(first_row)]);

  c_first_kept :
  cover property (@(posedge clk) disable iff (!rst_n) first_keep);

  c_first_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) first_resolve && fs_drop && parked_reg[first_row]);

  c_first_kept_failed :
  cover property (@(posedge clk) disable iff (!rst_n) first_keep && fs_err_reg);

  // The staged row's parked bit, formed a cycle ahead, is the row's parked bit.
  a_parked_staged :
  assert property (@(posedge clk) disable iff (!rst_n) fs_valid_reg |-> fs_parked_reg == parked_reg[fs_row]);

  a_fill_one_place :
  assert property (@(posedge clk) disable iff (!rst_n) !(fill_to_bank && fill_to_store));

  a_fill_staged :
  assert property (@(posedge clk) disable iff (!rst_n) mi_fill_valid |=> fs_valid_reg);

  // The fill store has one port: a parked fill and a merge never share a cycle.
  a_store_single :
  assert property (@(posedge clk) disable iff (!rst_n) !(fill_to_store && store_merge));

  // Only a row with no valid byte is filled straight into its bank.
  a_fill_bank_empty_row :
  assert property (@(posedge clk) disable iff (!rst_n) fill_to_bank |-> fs_old == '0);

  c_fill_parked :
  cover property (@(posedge clk) disable iff (!rst_n) fill_to_store && fs_old != '0);

  c_store_merge :
  cover property (@(posedge clk) disable iff (!rst_n) store_merge);

endmodule

module mhn_db_banks_sva (
    input logic       clk,
    input logic       rst_n,
    input logic [3:0] mw_valid_reg,
    input logic [3:0] rmw_issue,
    input logic [3:0] ram_en,
    input logic [3:0] ram_we
);

  // READ-MODIFY-WRITE
  // The row read of a merge is followed by its merged write to the same bank in the next
  // cycle, and a merge write never comes without that read. A read issued in a reset cycle is
  // dropped by the reset, so the first cycle after reset has no merge write.
  a_merge_follows_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      mw_valid_reg == ($past(rst_n) ? $past(rmw_issue) : 4'b0000));

  a_merge_writes :
  assert property (@(posedge clk) disable iff (!rst_n) (ram_en & ram_we & mw_valid_reg) == mw_valid_reg);

  a_rmw_reads :
  assert property (@(posedge clk) disable iff (!rst_n) (ram_en & ~ram_we & rmw_issue) == rmw_issue);

  a_rmw_not_on_merge :
  assert property (@(posedge clk) disable iff (!rst_n) (rmw_issue & mw_valid_reg) == 4'b0000);

endmodule

module mhn_db_hold_sva (
    input logic                  clk,
    input logic                  rst_n,
    input logic [`MHN_TRK_N-1:0] line_clear,
    input logic [`MHN_TRK_W-1:0] head_line,
    input logic                  head_beat,
    input logic                  head_cancel,
    input logic                  head_held,
    input logic                  head_blocked,
    input logic                  take_valid,
    input logic                  take_hold,
    input logic                  hold,
    input logic                  finish,
    input logic                  release_start,
    input logic                  landing_valid_reg,
    input logic                  release_valid_reg,
    input logic                  release_cleared,
    input logic                  release_valid,
    input logic                  release_go
);

  // The DataID of each line's held beat, kept here to check the tracker's beats.
  logic [`MHN_TRK_N-1:0] held_beat;

  always_ff @(posedge clk) begin
    if (hold) held_beat[head_line] <= head_beat;
  end

  // HOLD AND RELEASE
  // A line holds at most one beat, and its last beat is the other DataID.
  a_hold_once :
  assert property (@(posedge clk) disable iff (!rst_n) hold |-> !head_held);

  a_release_other_beat :
  assert property (@(posedge clk) disable iff (!rst_n) finish |-> head_beat != held_beat[head_line]);

  // A head that could release waits while the stage is full, so a landing
  // row never finds the stage taken.
  a_head_waits :
  assert property (@(posedge clk) disable iff (!rst_n) take_valid |-> !head_blocked);

  a_landing_free_stage :
  assert property (@(posedge clk) disable iff (!rst_n) landing_valid_reg |-> !release_valid_reg);

  // A release started in its line's clear cycle is dropped with the line.
  a_landing_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_start && !line_clear[head_line] |=> landing_valid_reg);

  // Bound derived in the microarchitecture notes (bank order and wait
  // bounds). A release whose line is cleared while it waits may still go
  // in the clear cycle, and is dropped otherwise.
  a_release_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_valid && !release_cleared |-> ##[0:11] release_valid && (release_go || release_cleared));

  c_hold :
  cover property (@(posedge clk) disable iff (!rst_n) hold);

  c_release :
  cover property (@(posedge clk) disable iff (!rst_n) release_start);

  c_cancel_drop :
  cover property (@(posedge clk) disable iff (!rst_n) finish && head_cancel);

  c_head_blocked :
  cover property (@(posedge clk) disable iff (!rst_n) head_blocked);

endmodule

module mhn_db_row_bits_sva (
    input logic                     clk,
    input logic                     rst_n,
    input logic [   `MHN_TRK_N-1:0] line_clear,
    input logic                     fill_use,
    input logic [     `MHN_TRK_W:0] fs_row,
    input logic                     fs_pull,
    input logic                     store_merge,
    input logic                     store_pick_pull,
    input logic [              3:0] port_valid,
    input logic [              3:0] port_copy,
    input logic [              3:0] port_pull,
    input logic [    `MHN_BE_W-1:0] valid_reg      [0:2*`MHN_TRK_N-1],
    input logic [`MHN_POISON_W-1:0] poison_reg     [0:2*`MHN_TRK_N-1],
    input logic [`MHN_POISON_W-1:0] post_poison_reg[0:2*`MHN_TRK_N-1],
    input logic [`MHN_POISON_W-1:0] own_chunks_reg [0:2*`MHN_TRK_N-1],
    input logic [ 2*`MHN_TRK_N-1:0] owned_reg,
    input logic [ 2*`MHN_TRK_N-1:0] pull_whole_reg,
    input logic [ 2*`MHN_TRK_N-1:0] pull_parked_reg
);

  // LINE CLEARS
  // A clear wins over every write of its rows in the same cycle, a fill or
  // release that still goes included, so a cleared line starts empty.
  logic [`MHN_TRK_N-1:0] cleared_reg;
  logic                  cleared_left;

  always_ff @(posedge clk) begin
    cleared_reg <= rst_n ? line_clear : '0;
  end

  always_comb begin
    cleared_left = 1'b0;
    for (int r = 0; r < 2 * `MHN_TRK_N; r++) begin
      if (cleared_reg[r/2] && (valid_reg[r] != '0 || poison_reg[r] != '0 || owned_reg[r] ||
                               own_chunks_reg[r] != '1 || post_poison_reg[r] != '0 ||
                               pull_whole_reg[r] || pull_parked_reg[r])) begin
        cleared_left = 1'b1;
      end
    end
  end

  a_clear_wins :
  assert property (@(posedge clk) disable iff (!rst_n) !cleared_left);

  // PULL FILLS
  // A row no pull fill has written posts the poison it sends.
  logic post_split;

  always_comb begin
    post_split = 1'b0;
    for (int r = 0; r < 2 * `MHN_TRK_N; r++) begin
      if (!pull_whole_reg[r] && !pull_parked_reg[r] && post_poison_reg[r] != poison_reg[r]) begin
        post_split = 1'b1;
      end
    end
  end

  a_post_poison_mirrors :
  assert property (@(posedge clk) disable iff (!rst_n) !post_split);

  // A pull fill in its stage leaves the written bytes and the posted poison
  // of its row as they were.
  logic                     pull_fill_prev;
  logic [     `MHN_TRK_W:0] pull_row_prev;
  logic [    `MHN_BE_W-1:0] pull_valid_prev;
  logic [`MHN_POISON_W-1:0] pull_post_prev;

  always_ff @(posedge clk) begin
    pull_fill_prev  <= rst_n && fill_use && fs_pull && !line_clear[fs_row[`MHN_TRK_W:1]];
    pull_row_prev   <= fs_row;
    pull_valid_prev <= valid_reg[fs_row];
    pull_post_prev  <= post_poison_reg[fs_row];
  end

  a_pull_fill_keeps_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      pull_fill_prev |-> valid_reg[pull_row_prev] == pull_valid_prev &&
      post_poison_reg[pull_row_prev] == pull_post_prev);

  c_pull_merge :
  cover property (@(posedge clk) disable iff (!rst_n) store_merge && store_pick_pull);

  c_pull_copy :
  cover property (@(posedge clk) disable iff (!rst_n) (port_valid & port_pull & port_copy) != '0);

endmodule

bind mhn_data_buffer mhn_data_buffer_sva u_sva (.*);
bind mhn_db_row_bits mhn_db_row_bits_sva u_sva (.*);
bind mhn_db_din_queue mhn_db_din_queue_sva u_sva (.*);
bind mhn_db_dat_out mhn_db_dat_out_sva u_sva (.*);
bind mhn_db_fill mhn_db_fill_sva u_sva (.*);
bind mhn_db_banks mhn_db_banks_sva u_sva (.*);
bind mhn_db_hold mhn_db_hold_sva u_sva (.*);
