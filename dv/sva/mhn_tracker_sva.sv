// Bound checker of the tracker: handshakes, chain shape, per-entry outstanding work and tracker life.

`include "mhn_defs.vh"
`include "mhn_tracker_record.vh"

module mhn_tracker_sva (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              ing_req_valid,
    input logic [               `MHN_RQ_W-1:0] ing_req,
    input logic                              response_take,
    input logic                              response_retry,
    input logic                              trk_owe_valid,
    input logic                              trk_req_accept,
    input logic                              trk_req_retry,
    input logic [              `MHN_TRK_W:0] trk_free_count,
    input logic                              trk_lk_valid,
    input logic                              sf_lk_ready,
    input logic                              sf_res_valid,
    input logic [            `MHN_TRK_W-1:0] sf_res_trk,
    input logic [            `MHN_TRK_W-1:0] l3_trk_reg,
    input logic                              l4_valid_reg,
    input logic [            `MHN_TRK_W-1:0] l4_trk_reg,
    input logic                              trk_upd_valid,
    input logic                              trk_snp_valid,
    input logic [            `MHN_TRK_W-1:0] trk_snp_trk,
    input logic                              trk_snp_fwd,
    input logic [          `MHN_CSLOT_N-1:0] trk_snp_targets,
    input logic                              trk_mr_valid,
    input logic [            `MHN_TRK_W-1:0] trk_mr_trk,
    input logic [           `MHN_LINE_W-1:0] trk_mr_addr,
    input logic                              trk_mr_ct,
    input logic                              l4_memory_read,
    input logic                              trk_mw_valid,
    input logic [            `MHN_TRK_W-1:0] trk_mw_trk,
    input logic [           `MHN_LINE_W-1:0] trk_mw_addr,
    input logic [            `MHN_TRK_N-1:0] pull_reg,
    input logic                              check_fire,
    input logic [            `MHN_TRK_N-1:0] check_grant,
    input logic [           `MHN_LINE_W-1:0] check_addr,
    input logic                              se_done_valid,
    input logic                              se_done_pull,
    input logic [            `MHN_TRK_W-1:0] se_done_trk,
    input logic                              trk_ds_valid,
    input logic [            `MHN_TRK_W-1:0] trk_ds_trk,
    input logic [            `MHN_TRK_W-1:0] trk_ds_line,
    input logic                              trk_rin_take,
    input logic                              ack_rin_valid,
    input logic [            `MHN_RSP_W-1:0] ack_rin_flit,
    input logic                              trk_din_take,
    input logic                              db_din_valid,
    input logic                              db_din_head,
    input logic                              trk_din_hold,
    input logic                              trk_flt_valid,
    input logic [            `MHN_FLT_W-1:0] trk_flt,
    input logic                              trk_pz_ready,
    input logic                              trk_pz_room,
    input logic                              sf_pz_valid,
    input logic [            `MHN_TRK_N-1:0] valid_reg,
    input logic [            `MHN_TRK_N-1:0] active_reg,
    input logic [            `MHN_TRK_N-1:0] head_reg,
    input logic [            `MHN_TRK_N-1:0] successor_valid_reg,
    input logic [            `MHN_TRK_N-1:0] snoop_outstanding_reg,
    input logic [            `MHN_TRK_N-1:0] memory_read_outstanding_reg,
    input logic [            `MHN_TRK_N-1:0] memory_write_outstanding_reg,
    input logic [            `MHN_TRK_N-1:0] data_send_outstanding_reg,
    input logic [            `MHN_TRK_N-1:0] lookup_busy_reg,
    input logic [ `MHN_TRK_N*`MHN_TRK_W-1:0] successor_flat,
    input logic [`MHN_TRK_N*`MHN_LINE_W-1:0] addr_flat,
    input logic                              trk_din_to_alu,
    input logic [         `MHN_SNP_OP_W-1:0] trk_snp_opcode,
    input logic                              trk_snp_dndp,
    input logic                              at_slot_avail,
    input logic                              trk_at_alloc_valid,
    input logic [            `MHN_TRK_W-1:0] trk_at_alloc_trk,
    input logic                              trk_at_exec_valid,
    input logic [            `MHN_TRK_W-1:0] trk_at_exec_trk,
    input logic                              at_done_valid,
    input logic [            `MHN_TRK_W-1:0] at_done_trk,
    input logic                              trk_at_check_valid,
    input logic [            `MHN_TRK_W-1:0] trk_at_check_trk,
    input logic                              at_check_valid,
    input logic [            `MHN_TRK_W-1:0] at_check_trk,
    input logic [            `MHN_TRK_N-1:0] atomic_check_wanted_reg,
    input logic [            `MHN_TRK_N-1:0] atomic_check_running_reg,
    input logic [            `MHN_TRK_N-1:0] atomic_compdata_wanted_reg,
    input logic [            `MHN_TRK_N-1:0] is_atomic_reg,
    input logic [            `MHN_TRK_N-1:0] atomic_slot_wanted_reg,
    input logic [            `MHN_TRK_N-1:0] atomic_exec_wanted_reg,
    input logic [            `MHN_TRK_N-1:0] atomic_running_reg,
    input logic [            `MHN_TRK_N-1:0] atomic_line_loaded_reg,
    input logic [            `MHN_TRK_N-1:0] write_data_expected_reg,
    input logic [            `MHN_TRK_N-1:0] forward_source_busy_reg,
    input logic [            `MHN_TRK_N-1:0] send_other_line_reg,
    input logic [            `MHN_TRK_N-1:0] line_whole,
    input logic [            `MHN_TRK_N-1:0] newest_post_reg,
    input logic                              trk_cp_valid,
    input logic [            `MHN_TRK_W-1:0] trk_cp_src,
    input logic [            `MHN_TRK_W-1:0] trk_cp_dst,
    input logic                              db_cp_ready,
    input logic                              db_cp_done_valid,
    input logic [            `MHN_TRK_W-1:0] db_cp_done_trk,
    input logic [            `MHN_TRK_W-1:0] db_cp_done_src,
    input logic                              check_forward,
    input logic [            `MHN_TRK_W-1:0] forward_source,
    input logic                              mi_mw_error_valid,
    input logic [            `MHN_TRK_W-1:0] mi_mw_error_trk,
    input logic [            `MHN_TRK_N-1:0] mi_mw_rewrite,
    input logic                              write_error_valid_reg,
    input logic [            `MHN_TRK_W-1:0] write_error_trk_reg,
    input logic [            `MHN_TRK_W-1:0] alloc_index,
    input logic [            `MHN_TRK_W-1:0] spare_index,
    input logic                              mi_mr_done_valid,
    input logic [            `MHN_TRK_W-1:0] mi_mr_done_trk,
    input logic [            `MHN_TRK_N-1:0] memory_read_for_poison_reg,
    input logic [            `MHN_TRK_N-1:0] poison_write_queued_reg,
    input logic                              se_done_data,
    input logic                              se_done_owner_lost,
    input logic                              at_check_poison,
    input logic [                       3:0] credit_owed,
    input logic [                       3:0] credit_reserve,
    input logic [                       3:0] slot_claims_reg,
    input logic                              trk_pe_valid,
    input logic                              trk_pe_plain,
    input logic                              trk_pe_pull,
    input logic                              l4,
    input logic                              l4_redo,
    input logic                              l4_requester_quarantined,
    input logic                              l4_engine_go,
    input logic                              victim_alloc,
    input logic                              sweep_alloc,
    input logic                              pe_retry,
    input logic                              trk_pe_retry_ok,
    input logic                              trk_pe_bi_free,
    input logic                              trk_pe_slot_short,
    input logic                              trk_pe_pace_short,
    input logic                              sf_rel_busy,
    input logic [              `MHN_TRK_W:0] sweep_count_reg,
    input logic                              trk_pz_batch_room,
    input logic                              trk_grant_room
);

  localparam int N = `MHN_TRK_N;
  localparam int LIFE_MAX = 4096;

  logic [ `MHN_TRK_W-1:0] successor_reg[N];
  logic [`MHN_LINE_W-1:0] addr_reg[N];
  // a posted line is whole when its writes filled it or an atomic loaded it
  wire [N-1:0] posted_whole = line_whole | (is_atomic_reg & atomic_line_loaded_reg);
  always_comb begin
    for (int i = 0; i < N; i++) begin
      successor_reg[i] = successor_flat[i*`MHN_TRK_W+:`MHN_TRK_W];
      addr_reg[i] = addr_flat[i*`MHN_LINE_W+:`MHN_LINE_W];
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // INGRESS HANDSHAKE
  a_accept_retry_excl :
  assert property (!(trk_req_accept && trk_req_retry));
  a_answer_needs_valid :
  assert property ((trk_req_accept || trk_req_retry) |-> ing_req_valid);
  a_free_count_range :
  assert property (trk_free_count <= N);
  a_spare_apart :
  assert property (trk_req_accept |-> spare_index != alloc_index && !valid_reg[spare_index] &&
                   !valid_reg[alloc_index]);

  // LOOKUP PIPELINE
  a_res_matches_l4 :
  assert property (sf_res_valid |-> l4_valid_reg && (sf_res_trk == l4_trk_reg));
  a_l4_has_res :
  assert property (l4_valid_reg |-> sf_res_valid);
  // the record's L4 port is its L3 read taken a cycle earlier
  a_l4_follows_l3 :
  assert property (##1 l4_trk_reg == $past(l3_trk_reg));
  a_upd_in_l4 :
  assert property (trk_upd_valid |-> sf_res_valid);
  a_pz_handshake :
  assert property (trk_pz_ready && sf_pz_valid |-> !l4_valid_reg);

  // ONE OUTSTANDING ITEM PER TRACKER INDEX
  a_snp_one_job :
  assert property (trk_snp_valid |-> !snoop_outstanding_reg[trk_snp_trk]);
  a_snp_fwd_one_target :
  assert property (trk_snp_valid && trk_snp_fwd |-> $onehot(trk_snp_targets));
  a_snp_targets :
  assert property (trk_snp_valid |-> trk_snp_targets != '0);
  a_mr_one :
  assert property (trk_mr_valid |-> !memory_read_outstanding_reg[trk_mr_trk] && valid_reg[trk_mr_trk]);
  a_mw_one :
  assert property (trk_mw_valid |-> !memory_write_outstanding_reg[trk_mw_trk] && valid_reg[trk_mw_trk]);
  a_ds_one :
  assert property (trk_ds_valid |-> !data_send_outstanding_reg[trk_ds_trk] && valid_reg[trk_ds_trk]);

  // STAGED CHECK AND WRITE POST
  // A read that cuts through from the posted-write check uses the data
  // target read a cycle earlier at the pick, so no pull may change that
  // target in the pick cycle. A write picked in the previous cycle is still
  // in the memory interface's post register, and no read of its line may go
  // out then.
  logic [N-1:0] pull_past_reg;
  logic [N-1:0] pull_txn_write_past_reg;
  logic post_past_reg;
  logic [`MHN_LINE_W-1:0] post_addr_past_reg;
  always_ff @(posedge clk) begin
    pull_past_reg <= pull_reg;
    pull_txn_write_past_reg <= (se_done_valid && se_done_pull) ? (N'(1) << se_done_trk) : '0;
    post_past_reg <= rst_n && trk_mw_valid;
    post_addr_past_reg <= trk_mw_addr;
  end
  a_check_target_held :
  assert property (trk_mr_valid && !l4_memory_read && trk_mr_ct |->
                   (pull_reg[trk_mr_trk] == pull_past_reg[trk_mr_trk]) && !pull_txn_write_past_reg[trk_mr_trk]);
  // The staged line address is still the checked entry's own.
  logic check_addr_moved;
  always_comb begin
    check_addr_moved = 1'b0;
    for (int i = 0; i < N; i++) begin
      if (check_grant[i] && (!valid_reg[i] || (addr_reg[i] != check_addr))) check_addr_moved = 1'b1;
    end
  end
  a_check_addr_held :
  assert property (check_fire |-> $onehot(check_grant) && !check_addr_moved);
  a_no_read_past_post :
  assert property (trk_mr_valid |-> !(post_past_reg && (post_addr_past_reg == trk_mr_addr)));

  // FORWARDING FROM POSTED LINES
  // A send from another entry's line reads a whole, newest posted line of the
  // same address, and that entry stays valid while the send runs.
  a_ds_line_source :
  assert property (trk_ds_valid && (trk_ds_line != trk_ds_trk) |->
                   send_other_line_reg[trk_ds_trk] && valid_reg[trk_ds_line] && posted_whole[trk_ds_line] &&
                   newest_post_reg[trk_ds_line] && forward_source_busy_reg[trk_ds_line] &&
                   (addr_reg[trk_ds_line] == addr_reg[trk_ds_trk]));
  a_keep_valid :
  assert property (forward_source_busy_reg != '0 |-> ((forward_source_busy_reg & ~valid_reg) == '0));
  a_keep_inactive :
  assert property ((forward_source_busy_reg & active_reg) == '0);
  // A copy reads a whole, newest posted line of the same address into an
  // entry that has no memory read out, and ends holding that line.
  a_cp_source :
  assert property (trk_cp_valid |-> db_cp_ready && valid_reg[trk_cp_src] && posted_whole[trk_cp_src] &&
                   newest_post_reg[trk_cp_src] && memory_write_outstanding_reg[trk_cp_src] &&
                   !active_reg[trk_cp_src] && (addr_reg[trk_cp_src] == addr_reg[trk_cp_dst]) &&
                   valid_reg[trk_cp_dst] && !memory_read_outstanding_reg[trk_cp_dst]);
  a_cp_done_expected :
  assert property (db_cp_done_valid |-> memory_read_outstanding_reg[db_cp_done_trk] &&
                   forward_source_busy_reg[db_cp_done_src] && valid_reg[db_cp_done_src]);
  // No forward or copy is decided from a line whose write failed, from the
  // cycle of its failing B until the B of its rewrite.
  a_no_forward_after_error :
  assert property ((check_forward || trk_cp_valid) |-> !mi_mw_rewrite[forward_source] &&
                   !(mi_mw_error_valid && (mi_mw_error_trk == forward_source)));

  // WRITE ERRORS FOR PERSISTS
  // The entry of a failing write is still posted when its line is compared.
  a_error_entry_posted :
  assert property (write_error_valid_reg |->
                   valid_reg[write_error_trk_reg] && memory_write_outstanding_reg[write_error_trk_reg]);

  // INPUT TAKES
  a_rin_take :
  assert property (trk_rin_take |-> ack_rin_valid &&
                                (ack_rin_flit[`MHN_RSP_OPCODE] == `MHN_RSP_COMP_ACK));
  a_din_take :
  assert property (trk_din_take |-> db_din_valid);
  a_din_hold_head :
  assert property (trk_din_hold |-> db_din_head);
  a_flt_class :
  assert property (trk_flt_valid |-> trk_flt[`MHN_FLT_CLASS] != `MHN_FC_NONE);

  // DoNotDataPull is clear exactly on stash snoops
  a_snp_dndp :
  assert property (trk_snp_valid |-> trk_snp_dndp == !((trk_snp_opcode == `MHN_SNP_STASH_SHARED) ||
                   (trk_snp_opcode == `MHN_SNP_STASH_UNIQUE) ||
                   (trk_snp_opcode == `MHN_SNP_UNIQUE_STASH) ||
                   (trk_snp_opcode == `MHN_SNP_MAKE_INVALID_STASH)));

  // ATOMICS
  // A slot is taken only when one is free, once per atomic, and the operation
  // starts only after the slot, the operand wait and the old line.
  a_at_alloc_avail :
  assert property (trk_at_alloc_valid |-> at_slot_avail);
  a_at_alloc_once :
  assert property (trk_at_alloc_valid |-> atomic_slot_wanted_reg[trk_at_alloc_trk] && is_atomic_reg[trk_at_alloc_trk]);
  a_at_exec_ready :
  assert property (trk_at_exec_valid |-> is_atomic_reg[trk_at_exec_trk] && atomic_exec_wanted_reg[trk_at_exec_trk] &&
                   !atomic_slot_wanted_reg[trk_at_exec_trk] && !write_data_expected_reg[trk_at_exec_trk] &&
                   atomic_line_loaded_reg[trk_at_exec_trk]);
  a_at_done_expected :
  assert property (at_done_valid |-> atomic_running_reg[at_done_trk]);
  // The poison check of an atomic that returns the old line comes after the
  // whole old line and before its CompData, and is answered once.
  a_at_check_ready :
  assert property (trk_at_check_valid |-> is_atomic_reg[trk_at_check_trk] &&
                   atomic_check_wanted_reg[trk_at_check_trk] && atomic_compdata_wanted_reg[trk_at_check_trk] &&
                   atomic_line_loaded_reg[trk_at_check_trk] && !atomic_slot_wanted_reg[trk_at_check_trk]);
  a_at_check_expected :
  assert property (at_check_valid |-> atomic_check_running_reg[at_check_trk]);
  a_din_to_alu_taken :
  assert property (trk_din_to_alu |-> trk_din_take);

  // CHAIN SHAPE
  // Every link points at a live chain member of the same line, and a line has
  // one head among its active entries.
  logic chain_bad;
  logic dup_head;
  always_comb begin
    chain_bad = 1'b0;
    dup_head  = 1'b0;
    for (int i = 0; i < N; i++) begin
      if (valid_reg[i] && active_reg[i] && successor_valid_reg[i]) begin
        if (!valid_reg[successor_reg[i]] || !active_reg[successor_reg[i]] || head_reg[successor_reg[i]] ||
            (addr_reg[successor_reg[i]] != addr_reg[i])) begin
          chain_bad = 1'b1;
        end
      end
      if (valid_reg[i] && active_reg[i] && head_reg[i]) begin
        for (int j = i + 1; j < N; j++) begin
          if (valid_reg[j] && active_reg[j] && head_reg[j] && (addr_reg[j] == addr_reg[i])) begin
            dup_head = 1'b1;
          end
        end
      end
    end
  end
  a_chain_links :
  assert property (!chain_bad);
  a_one_head_per_line :
  assert property (!dup_head);
  a_busy_is_head :
  assert property ((lookup_busy_reg & ~(valid_reg & active_reg & head_reg)) == '0);

  // TRACKER LIFE
  int age[N];
  logic too_old;
  always_ff @(posedge clk) begin
    for (int i = 0; i < N; i++) begin
      if (!rst_n || !valid_reg[i]) age[i] <= 0;
      else age[i] <= age[i] + 1;
    end
  end
  always_comb begin
    too_old = 1'b0;
    for (int i = 0; i < N; i++) if (age[i] > LIFE_MAX) too_old = 1'b1;
  end
  a_tracker_life :
  assert property (!too_old);

  // RETRY AT L4
  // Every RetryAck the tracker sends owes its source one credit.
  a_owe_follows_retry :
  assert property (@(posedge clk) disable iff (!rst_n) response_take && response_retry |=> trk_owe_valid);
  a_owe_only_for_retry :
  assert property (@(posedge clk) disable iff (!rst_n)
                   trk_owe_valid |-> $past(rst_n) && $past(response_take && response_retry));

  // OLD LINE OF A LOST OWNER
  // An atomic whose line was read for an OWNER_LOST write, and that got no
  // snoop data since, must find its old line poisoned in every chunk.
  logic [N-1:0] lost_line_reg;
  always_ff @(posedge clk) begin
    for (int i = 0; i < N; i++) begin
      if (!rst_n || (trk_req_accept && alloc_index == i)) begin
        lost_line_reg[i] <= 1'b0;
      end else if (se_done_valid && se_done_trk == i && se_done_data && !se_done_owner_lost) begin
        lost_line_reg[i] <= 1'b0;
      end else if (mi_mr_done_valid && mi_mr_done_trk == i && memory_read_for_poison_reg[i] &&
                   is_atomic_reg[i] && !atomic_line_loaded_reg[i]) begin
        lost_line_reg[i] <= 1'b1;
      end
    end
  end
  a_lost_owner_line_poisoned :
  assert property (at_check_valid && lost_line_reg[at_check_trk] |-> at_check_poison);

  // POST OF A LOST OWNER'S LINE
  // An entry posts nothing while the read for its poisoned line is queued or
  // out, so its own write never reaches memory ahead of that line.
  a_no_post_before_poison_fill :
  assert property (trk_mw_valid |-> !poison_write_queued_reg[trk_mw_trk] &&
                   !(memory_read_outstanding_reg[trk_mw_trk] && memory_read_for_poison_reg[trk_mw_trk]));

  // CREDITED RESERVE
  // The entries owed to granted requests and their back-invalidations are
  // free in every cycle, so a credited lookup never waits for an entry.
  // Requests with AllowRetry 1, their back-invalidations and sweep lines
  // also leave free the two entries of the next grant.
  wire l4_credited = trk_pe_valid && !trk_pe_plain && !trk_pe_pull;
  a_reserve_kept :
  assert property (@(posedge clk) disable iff (!rst_n) {1'b0, credit_owed} <= trk_free_count);
  a_plain_accept_outside_reserve :
  assert property (@(posedge clk) disable iff (!rst_n) trk_req_accept && !ing_req[`MHN_RQ_CREDITED] |->
                   trk_free_count > {4'd0, credit_reserve} + `MHN_TRK_BI_RESERVE);
  a_plain_victim_outside_reserve :
  assert property (@(posedge clk) disable iff (!rst_n)
                   victim_alloc && !l4_credited |-> trk_free_count > {4'd0, credit_reserve});
  a_sweep_outside_reserve :
  assert property (@(posedge clk) disable iff (!rst_n)
                   sweep_alloc |-> trk_free_count > {4'd0, credit_reserve} + 1);
  // SWEEP HAND-OFF
  // A swept line with its entries free is refused only while L4 holds a
  // lookup. After 31 such cycles the filter holds every lookup, and L4 is
  // empty once the lookups in L2 and L3 have passed it.
  localparam int HANDOFF_MAX = 31 + 4;
  int handoff_refused;
  always_ff @(posedge clk) begin
    if (!rst_n || !(sf_pz_valid && trk_pz_room && !trk_pz_ready)) handoff_refused <= 0;
    else handoff_refused <= handoff_refused + 1;
  end
  a_sweep_room_taken :
  assert property (@(posedge clk) disable iff (!rst_n) handoff_refused <= HANDOFF_MAX);

  // SWEEP KEEP
  // Once a sweep has found its entries free, the entries that are neither
  // free nor the sweep's own leave room for the owed entries, the next grant,
  // a spare and a whole set of owned lines. The owed count is up to two high
  // while a credited request waits at the port. Every waiting line then has
  // its entries, and a set's lines are all taken within 31 counted cycles,
  // the three cycles that empty L2 to L4, one spare cycle and one cycle a
  // line.
  localparam int KEEP_LINES = `MHN_SF_WAYS;
  localparam int HANDOFF_SET_MAX = 31 + 4 + KEEP_LINES;
  logic sweep_kept_reg;
  int   handoff_run;
  always_ff @(posedge clk) begin
    if (!rst_n || !sf_rel_busy) sweep_kept_reg <= 1'b0;
    else if (trk_pz_batch_room && $past(sf_rel_busy)) sweep_kept_reg <= 1'b1;
    if (!rst_n || !sf_pz_valid) handoff_run <= 0;
    else handoff_run <= handoff_run + 1;
  end
  a_sweep_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_count_reg <= KEEP_LINES);
  a_sweep_keep :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_kept_reg |->
                   int'(trk_free_count) + int'(sweep_count_reg) >= int'(credit_owed) + 3 + KEEP_LINES);
  a_sweep_line_room :
  assert property (@(posedge clk) disable iff (!rst_n) sf_pz_valid |-> trk_pz_room);
  a_handoff_set_bound :
  assert property (@(posedge clk) disable iff (!rst_n) handoff_run < HANDOFF_SET_MAX);
  a_engine_retry_cause :
  assert property (@(posedge clk) disable iff (!rst_n) pe_retry |-> trk_pe_retry_ok ||
                   (trk_pe_plain && (!trk_pe_bi_free || trk_pe_slot_short || trk_pe_pace_short)));
  a_credited_no_redo :
  assert property (@(posedge clk) disable iff (!rst_n) l4 && l4_credited |-> !l4_redo);

  // OPERAND SLOT CLAIMS
  // Claims never pass the eight slots, so an atomic that waits for a slot
  // always finds one free.
  a_claims_bound :
  assert property (@(posedge clk) disable iff (!rst_n) slot_claims_reg <= 4'd8);
  a_claim_room :
  assert property (@(posedge clk) disable iff (!rst_n)
                   l4_engine_go && is_atomic_reg[l4_trk_reg] |-> slot_claims_reg < 4'd8);
  a_slot_free_for_waiter :
  assert property (@(posedge clk) disable iff (!rst_n) |(atomic_slot_wanted_reg & valid_reg) |-> at_slot_avail);
  // The claim count follows the atomics from their lookup to their done
  // pulse.
  a_claims_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   32'(slot_claims_reg) == $countones(valid_reg & (atomic_exec_wanted_reg | atomic_running_reg)));

endmodule

module mhn_tracker_rsp_arb_sva (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  trk_valid,
    input logic                  trk_ready,
    input logic                  ing_valid,
    input logic                  ing_ready,
    input logic                  m_rsp_lcrdv,
        input logic                  ing_sent,
    input logic                  m_rsp_flitv,
    input logic [`MHN_CRD_W-1:0] credit_reg,
    input logic                  send
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_ready_excl :
  assert property (!(trk_ready && ing_ready));
  a_trk_ready_valid :
  assert property (trk_ready |-> trk_valid);
  a_ing_ready_valid :
  assert property (ing_ready |-> ing_valid);
  a_send_has_credit :
  assert property (send |-> credit_reg != '0);
  a_credit_max :
  assert property (credit_reg <= `MHN_OUT_CRD_MAX);
  a_no_credit_overflow :
  assert property (credit_reg == `MHN_OUT_CRD_MAX && !send |-> !m_rsp_lcrdv);
  a_ing_sent_on_port :
  assert property (ing_sent |-> m_rsp_flitv);
  a_ing_sent_follows_take :
  assert property (ing_ready |=> ing_sent);
  // An ingress flit passed over once is served next, unless the tracker's
  // flit took the last credit.
  a_ing_progress :
  assert property (ing_valid && credit_reg != '0 && !ing_ready |=>
      ing_ready || credit_reg == '0 || !ing_valid);

endmodule

// Front end: the line clear and credit release picks, registered a cycle
// ahead, grant at most one entry and only one that still asks. Requests with
// AllowRetry 1 keep to the pinned-way limit, so a credited request always
// finds a way, and at most two credited requests are in the tracker.
module mhn_tracker_front_sva (
    input logic                                clk,
    input logic                                rst_n,
    input logic [              `MHN_TRK_N-1:0] valid_reg,
    input logic [              `MHN_TRK_N-1:0] active_reg,
    input logic [              `MHN_TRK_N-1:0] head_reg,
    input logic [              `MHN_TRK_N-1:0] lookup_done_reg,
    input logic [              `MHN_TRK_N-1:0] pull_reg,
    input logic [              `MHN_TRK_N-1:0] way_valid_reg,
    input logic [`MHN_TRK_N*`MHN_SF_WAY_W-1:0] way_flat,
    input logic [              `MHN_TRK_N-1:0] set_match,
    input logic [              `MHN_TRK_N-1:0] credited_reg,
    input logic [              `MHN_TRK_N-1:0] credit_release_pending_reg,
    input logic [              `MHN_TRK_N-1:0] head_release,
    input logic [              `MHN_TRK_N-1:0] line_clear_queued_reg,
    input logic                                line_clear_fire,
    input logic [              `MHN_TRK_N-1:0] line_clear_grant,
    input logic                                credit_release_fire,
    input logic [              `MHN_TRK_N-1:0] credit_release_grant,
    input logic                                l2_valid_reg,
    input logic                                l4,
    input logic                                l4_credited_reg,
    input logic                                l4_pull_reg,
    input logic                                l4_pin_full_reg,
    input logic                                l4_requester_quarantined,
    input logic                                l4_retry,
    input logic                                l4_redo,
    input logic                                sf_res_alloc_ok,
    input logic                                trk_pe_valid,
    input logic                                trk_pe_bi_free,
    input logic                                pe_retry,
    input logic                                trk_st_valid
);

  localparam int N = `MHN_TRK_N;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // PICKS
  a_line_clear_onehot :
  assert property ($onehot0(line_clear_grant));
  a_line_clear_asked :
  assert property ((line_clear_grant & ~(valid_reg & line_clear_queued_reg)) == '0);
  a_line_clear_fire :
  assert property (line_clear_fire == |line_clear_grant);
  a_credit_release_onehot :
  assert property ($onehot0(credit_release_grant));
  a_credit_release_asked :
  assert property ((credit_release_grant & ~credit_release_pending_reg) == '0);
  a_credit_release_fire :
  assert property (credit_release_fire == |credit_release_grant);

  // CREDITED REQUESTS
  // A second release of an entry before its report would lose a report.
  a_credit_release_once :
  assert property ((credit_release_pending_reg & head_release & credited_reg) == '0);
  a_credited_on_active :
  assert property ((credited_reg & ~(valid_reg & active_reg)) == '0);
  a_credited_at_most_two :
  assert property ($countones(credited_reg) <= `MHN_PCRD_MAX);

  // PINNED-WAY LIMIT
  // ways of the set in L2 pinned by heads with AllowRetry 1
  logic [`MHN_SF_WAYS-1:0] plain_pins;
  always_comb begin
    plain_pins = '0;
    for (int i = 0; i < N; i++)
      if (set_match[i] && valid_reg[i] && active_reg[i] && head_reg[i] && (lookup_done_reg[i] || pull_reg[i]) &&
          way_valid_reg[i] && !credited_reg[i])
        plain_pins[way_flat[i*`MHN_SF_WAY_W+:`MHN_SF_WAY_W]] = 1'b1;
  end
  a_plain_pins_within_limit :
  assert property (l2_valid_reg |-> $countones(plain_pins) <= 32'(`MHN_SF_PIN_LIMIT));

  // A retry at L4 is for a request with AllowRetry 1. The front end retries
  // a stash at the pinned-way limit or when its victim finds no entry, and
  // the engine decides the other shortages.
  a_retry_conditions :
  assert property (l4_retry |-> l4 && !l4_credited_reg && !l4_pull_reg && !l4_requester_quarantined);
  a_stash_retry_conditions :
  assert property (l4_retry && !pe_retry |-> l4_pin_full_reg || !trk_pe_bi_free);
  a_retry_ends_lookup :
  assert property (l4_retry |-> !l4_redo && !trk_st_valid);
  a_credited_finds_way :
  assert property (l4 && l4_credited_reg && !l4_pull_reg |-> sf_res_alloc_ok);

endmodule

// Entry faults: every fault an entry raises is logged on the fault port,
// carried as a repeat of a record, or taken by a late CompAck's record, and
// none is dropped by a saturated count or a reused entry.
module mhn_tracker_fault_sva #(
    parameter int COUNT_W = `MHN_FLT_REPEAT_W,
    parameter int CLASS_N = 6
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [  `MHN_TRK_N-1:0] dirty_claim_set,
    input logic [  `MHN_TRK_N-1:0] write_data_timeout_set,
    input logic [  `MHN_TRK_N-1:0] compack_timeout_set,
    input logic [  `MHN_TRK_N-1:0] pull_timeout_set,
    input logic [  `MHN_TRK_N-1:0] unexpected_ack_set,
    input logic [  `MHN_TRK_N-1:0] unexpected_ack_reg,
    input logic [`MHN_TRK_N*2-1:0] owner_lost_add_flat,
    input logic                    late_ack_convert,
    input logic [  `MHN_TRK_N-1:0] valid_reg,
    input logic [  `MHN_TRK_N-1:0] fault_pending,
    input logic                    trk_flt_valid,
    input logic [  `MHN_FLT_W-1:0] trk_flt,
    input logic [     COUNT_W-1:0] count_reg             [0:`MHN_TRK_N-1][0:CLASS_N-1]
);

  localparam int N = `MHN_TRK_N;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // FAULT TOTALS
  longint faults_in;
  longint faults_out;
  longint raised_now;
  longint logged_now;
  longint waiting;
  logic   count_full;

  always_comb begin
    raised_now = longint'($countones(dirty_claim_set)) +
        longint'($countones(write_data_timeout_set)) + longint'($countones(compack_timeout_set)) +
        longint'($countones(pull_timeout_set)) + longint'($countones(unexpected_ack_set)) +
        longint'(late_ack_convert);
    for (int i = 0; i < N; i++) begin
      raised_now += longint'(owner_lost_add_flat[i*2+:2]);
    end
    logged_now = longint'(late_ack_convert);
    if (trk_flt_valid) begin
      logged_now += longint'(trk_flt[`MHN_FLT_REPEAT]) + 1;
    end
    waiting = longint'($countones(unexpected_ack_reg));
    count_full = 1'b0;
    for (int i = 0; i < N; i++) begin
      for (int k = 0; k < CLASS_N; k++) begin
        waiting += longint'(count_reg[i][k]);
        if (count_reg[i][k] == {COUNT_W{1'b1}}) count_full = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      faults_in  <= 0;
      faults_out <= 0;
    end else begin
      faults_in  <= faults_in + raised_now;
      faults_out <= faults_out + logged_now;
    end
  end

  // The record on the port left the counts in the cycle before.
  a_no_fault_dropped :
  assert property (faults_in == faults_out + waiting +
      (trk_flt_valid ? longint'(trk_flt[`MHN_FLT_REPEAT]) + 1 : 0));

  a_count_below_max :
  assert property (!count_full);

  a_pending_on_valid_entry :
  assert property ((fault_pending & ~valid_reg) == '0);

endmodule

// Write data expiry: the flags judged a cycle ahead give exactly the
// expiries of the compare made in the cycle itself, except in the cycle
// after WDATA_TIMEOUT changes, when no write data wait expires and the DAT
// queue is held. The CompAck and pull expiries, the CompAck's lateness and
// its conversion, formed from the excess registered a cycle ahead, equal the
// compare of the timer in the cycle itself, except in the cycle after
// COMPACK_TIMEOUT, PULL_TIMEOUT or the entry's pull flag changes, when none
// of them is set.
module mhn_tracker_in_sva (
    input logic                            clk,
    input logic                            rst_n,
    input logic [           `MHN_TO_W-1:0] er_to_wdata,
    input logic                            db_din_head,
    input logic [             `MHN_TO_W:0] db_din_age,
    input logic [`MHN_TRK_N*`MHN_TO_W-1:0] timer_flat,
    input logic [          `MHN_TRK_N-1:0] timer_run,
    input logic [          `MHN_TRK_N-1:0] write_data_expected_reg,
    input logic [          `MHN_TRK_N-1:0] response_queued_reg,
    input logic [          `MHN_TRK_N-1:0] atomic_slot_wanted_reg,
    input logic [          `MHN_TRK_N-1:0] write_data_expiry,
    input logic                            write_data_timeout_changed,
    input logic                            trk_din_hold,
    input logic [           `MHN_TO_W-1:0] er_to_compack,
    input logic [           `MHN_TO_W-1:0] er_to_pull,
    input logic [     `MHN_ACK_WAIT_W-1:0] ack_rin_wait,
    input logic [          `MHN_TRK_W-1:0] compack_index,
    input logic [          `MHN_TRK_N-1:0] pull_reg,
    input logic [          `MHN_TRK_N-1:0] ack_timed,
    input logic [          `MHN_TRK_N-1:0] ack_expiry,
    input logic                            ack_timeout_changed,
    input logic [          `MHN_TRK_N-1:0] compack_timeout_pending,
    input logic [          `MHN_TRK_N-1:0] pull_timeout_pending,
    input logic                            compack_refused,
    input logic                            compack_in_range,
    input logic                            compack_source_ok,
    input logic                            compack_late,
    input logic                            late_ack_convert
);

  localparam int N = `MHN_TRK_N;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // COMPARE IN THE CYCLE
  logic [N-1:0] expiry_in_cycle;
  always_comb begin
    int deadline;
    deadline = int'(er_to_wdata) + 1 + (db_din_head ? int'(db_din_age) : 0);
    for (int i = 0; i < N; i++) begin
      expiry_in_cycle[i] = timer_run[i] & write_data_expected_reg[i] & ~response_queued_reg[i] &
          ~atomic_slot_wanted_reg[i] & (int'(timer_flat[i*`MHN_TO_W+:`MHN_TO_W]) >= deadline);
    end
  end

  logic [`MHN_TO_W-1:0] timeout_last;
  logic                 past_reset;
  always_ff @(posedge clk) begin
    timeout_last <= er_to_wdata;
    past_reset   <= rst_n;
  end

  a_expiry_matches_compare :
  assert property (past_reset && !write_data_timeout_changed |-> write_data_expiry == expiry_in_cycle);

  // The exception is taken only in the cycle after a change.
  a_timeout_change_only :
  assert property (past_reset |-> write_data_timeout_changed == (er_to_wdata != timeout_last));

  a_no_expiry_on_timeout_change :
  assert property (write_data_timeout_changed |-> write_data_expiry == '0);

  a_hold_on_timeout_change :
  assert property (write_data_timeout_changed && db_din_head |-> trk_din_hold);

  // COMPACK AND PULL EXPIRY
  logic [`MHN_TO_W-1:0] compack_timeout_last;
  logic [`MHN_TO_W-1:0] pull_timeout_last;
  logic [N-1:0]         pull_last;
  always_ff @(posedge clk) begin
    compack_timeout_last <= er_to_compack;
    pull_timeout_last    <= er_to_pull;
    pull_last            <= pull_reg;
  end

  logic         ack_changed;
  logic [N-1:0] ack_fresh;
  logic [N-1:0] ack_expiry_in_cycle;
  always_comb begin
    int deadline;
    ack_changed = (er_to_compack != compack_timeout_last) || (er_to_pull != pull_timeout_last);
    for (int i = 0; i < N; i++) begin
      ack_fresh[i] = !ack_changed && (pull_reg[i] == pull_last[i]);
      deadline = int'(pull_reg[i] ? er_to_pull : er_to_compack) + int'(ack_rin_wait);
      ack_expiry_in_cycle[i] = ack_fresh[i] & timer_run[i] &
          ~(write_data_expected_reg[i] & ~response_queued_reg[i] & ~atomic_slot_wanted_reg[i]) &
          (int'(timer_flat[i*`MHN_TO_W+:`MHN_TO_W]) >= deadline);
    end
  end

  a_ack_change_only :
  assert property (past_reset |-> ack_timeout_changed == ack_changed);

  a_ack_expiry_matches_compare :
  assert property (past_reset |-> ack_expiry == ack_expiry_in_cycle);

  // COMPACK OF THE SELECTED ENTRY
  int ack_deadline;
  int ack_timer;
  logic ack_expiring;
  always_comb begin
    ack_deadline = int'(pull_reg[compack_index] ? er_to_pull : er_to_compack) + int'(ack_rin_wait);
    ack_timer = int'(timer_flat[compack_index*`MHN_TO_W+:`MHN_TO_W]);
    ack_expiring = ack_fresh[compack_index] & timer_run[compack_index] & ~(write_data_expected_reg[compack_index] &
        ~response_queued_reg[compack_index] & ~atomic_slot_wanted_reg[compack_index]) &
        (ack_timer >= ack_deadline);
  end

  a_compack_late_matches :
  assert property (past_reset |-> compack_late == (ack_fresh[compack_index] && ack_timed[compack_index] &&
      ack_timer > ack_deadline));

  a_late_ack_convert_matches :
  assert property (late_ack_convert == (compack_refused && compack_in_range && compack_source_ok &&
      (compack_timeout_pending[compack_index] || pull_timeout_pending[compack_index] || ack_expiring)));

endmodule

// Record reads made a cycle ahead: the replay address and the L3 word equal
// the stored word at the index of their own cycle.
module mhn_tracker_record_sva (
    input logic                   clk,
    input logic                   rst_n,
    input logic [ `MHN_TR_W-1:0]  record_reg        [0:`MHN_TRK_N-1],
    input logic [`MHN_TRK_W-1:0]  replay_index_next,
    input logic [`MHN_TRK_W-1:0]  l3_index_next,
    input logic [`MHN_TRK_W-1:0]  l3_index,
    input logic [`MHN_LINE_W-1:0] replay_record_addr,
    input logic [ `MHN_TR_W-1:0]  l3_stored_reg
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic [`MHN_TRK_W-1:0] replay_index_now;
  logic [`MHN_TRK_W-1:0] l3_index_now;
  logic                  past_first;
  always_ff @(posedge clk) begin
    replay_index_now <= replay_index_next;
    l3_index_now     <= l3_index_next;
    past_first       <= rst_n;
  end

  a_replay_read_ahead :
  assert property (past_first |-> replay_record_addr == record_reg[replay_index_now][`MHN_TR_ADDR]);

  a_l3_read_ahead :
  assert property (past_first |-> l3_stored_reg == record_reg[l3_index_now]);

  a_l3_index_ahead :
  assert property (past_first |-> l3_index == l3_index_now);

endmodule

// Posted-write check pick: a held check wins its next cycle, and an entry
// that keeps wanting its check is decided within two cycles per entry.
module mhn_tracker_out_sva (
    input logic                  clk,
    input logic                  rst_n,
    input logic [`MHN_TRK_N-1:0] read_check_wanted,
    input logic [`MHN_TRK_N-1:0] b_check_wanted,
    input logic                  check_fire,
    input logic [`MHN_TRK_N-1:0] check_grant,
    input logic                  check_lost_reg,
    input logic                  l4_memory_read
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  localparam int N = `MHN_TRK_N;
  localparam int CHECK_WAIT_MAX = 2 * N;

  a_held_check_wins :
  assert property (check_lost_reg |-> !l4_memory_read);

  int check_wait[N];
  int check_wait_now;
  logic check_late;
  always_ff @(posedge clk) begin
    for (int i = 0; i < N; i++) begin
      if (!rst_n || !(read_check_wanted[i] || b_check_wanted[i]) || (check_fire && check_grant[i]))
        check_wait[i] <= 0;
      else check_wait[i] <= check_wait[i] + 1;
    end
  end
  always_comb begin
    check_wait_now = 0;
    for (int i = 0; i < N; i++) if (check_wait[i] > check_wait_now) check_wait_now = check_wait[i];
    check_late = check_wait_now > CHECK_WAIT_MAX;
  end
  a_check_wait_bound :
  assert property (!check_late);

  // +CHECK_WAIT prints the held checks and the longest wait of the run
  int held_checks;
  int longest_check_wait;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_checks <= 0;
      longest_check_wait <= 0;
    end else begin
      if (check_lost_reg) held_checks <= held_checks + 1;
      if (check_wait_now > longest_check_wait) longest_check_wait <= check_wait_now;
    end
  end
  final
    if ($test$plusargs("CHECK_WAIT"))
      $display("posted-write check: %0d held checks, longest wait %0d cycles, bound %0d", held_checks,
               longest_check_wait, CHECK_WAIT_MAX);

endmodule

// CompAck phase flag: the flag formed a cycle ahead equals its rule, and a
// completion finds R's CompAck in only after a forwarding snoop. The takes
// themselves are judged at their port cycles by mhn_tracker_phase_sva.
module mhn_tracker_wait_sva (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  req_accept,
    input logic [`MHN_TRK_W-1:0] alloc_index,
    input logic                  victim_alloc,
    input logic                  sweep_alloc,
    input logic [`MHN_TRK_W-1:0] spare_index,
    input logic                  snp_out_valid,
    input logic [`MHN_SNP_W-1:0] snp_out_flit,
    input logic                  pe_cmp_valid,
    input logic [`MHN_TRK_W-1:0] pe_cmp_trk,
    input logic                  compack_take,
    input logic [`MHN_TRK_W-1:0] compack_index,
    input logic [`MHN_TRK_N-1:0] compack_expected_reg,
    input logic [`MHN_TRK_N-1:0] compack_received_reg,
    input logic [`MHN_TRK_N-1:0] compack_timer_started_reg,
    input logic [`MHN_TRK_N-1:0] compack_open_reg,
    input logic [`MHN_TRK_N-1:0] forward_open_reg
);

  localparam int N = `MHN_TRK_N;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic past_reset;
  always_ff @(posedge clk) past_reset <= rst_n;

  a_compack_open_matches :
  assert property (past_reset |->
      compack_open_reg == (compack_expected_reg & (compack_timer_started_reg | forward_open_reg)));

  // forwarding snoops seen at m_snp since the entry's allocation
  logic [`MHN_SNP_OP_W-1:0] out_opcode;
  logic [  `MHN_TXN_W-1:0] out_txn;
  logic                    out_forward;
  assign out_opcode  = snp_out_flit[`MHN_SNP_OPCODE];
  assign out_txn     = snp_out_flit[`MHN_SNP_TXN];
  assign out_forward = snp_out_valid && out_opcode inside {`MHN_SNP_SHARED_FWD, `MHN_SNP_CLEAN_FWD,
      `MHN_SNP_ONCE_FWD, `MHN_SNP_NOT_SHARED_DIRTY_FWD, `MHN_SNP_PREFER_UNIQUE_FWD, `MHN_SNP_UNIQUE_FWD};

  logic [N-1:0] forwarded;
  always_ff @(posedge clk) begin
    for (int i = 0; i < N; i++) begin
      if (!rst_n || (req_accept && alloc_index == i) || ((victim_alloc || sweep_alloc) && spare_index == i)) begin
        forwarded[i] <= 1'b0;
      end else if (out_forward && out_txn == i) begin
        forwarded[i] <= 1'b1;
      end
    end
  end

  a_completion_after_ack_forwarded :
  assert property (pe_cmp_valid && (compack_received_reg[pe_cmp_trk] || (compack_take && compack_index == pe_cmp_trk))
      |-> forwarded[pe_cmp_trk]);

endmodule

bind mhn_tracker mhn_tracker_sva u_sva (.*);
bind mhn_tracker_record mhn_tracker_record_sva u_record_sva (.*);
bind mhn_tracker_in mhn_tracker_in_sva u_in_sva (.*);
bind mhn_tracker_wait mhn_tracker_wait_sva u_wait_sva (.*);
bind mhn_tracker_fault mhn_tracker_fault_sva u_fault_sva (.*);
bind mhn_tracker_front mhn_tracker_front_sva u_sva (.*);
bind mhn_tracker_rsp_arb mhn_tracker_rsp_arb_sva u_sva (.*);
bind mhn_tracker_out mhn_tracker_out_sva u_out_sva (.*);
