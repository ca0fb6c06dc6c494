// Unit testbench of the snoop filter against a behavioral reference filter.

`include "mhn_defs.vh"

module tb_snoop_filter;

  localparam int Sets = `MHN_SF_SETS;
  localparam int Ways = `MHN_SF_WAYS;
  localparam int Slots = `MHN_CSLOT_N;
  localparam int LineW = `MHN_LINE_W;
  localparam int TagW = `MHN_SF_TAG_W;
  localparam int HotSets = 24;
  localparam int HotTags = 18;
  localparam int StallLimit = 32;
  localparam int ReleaseBound = 4096 * 78;  // the specification's sweep bound over the sets, before owned lines

  // DUT PORTS
  logic                              clk = 1'b0;
  logic                              rst_n = 1'b0;
  logic [                       2:0] slice_id = 3'd5;
  logic [          `MHN_CSLOT_N-1:0] er_quarantined = '0;
  logic [`MHN_SLOT_N*`MHN_NID_W-1:0] er_node_nid;
  logic                              sf_init_done;
  logic                              trk_lk_valid = 1'b0;
  logic                              sf_lk_ready;
  logic [            `MHN_TRK_W-1:0] trk_lk_trk = '0;
  logic [                 LineW-1:0] trk_lk_addr = '0;
  logic [         `MHN_SF_SET_W-1:0] sf_pin_set;
  logic [          `MHN_SF_WAYS-1:0] trk_pin_ways;
  logic                              trk_held_valid = 1'b0;
  logic [         `MHN_SF_WAY_W-1:0] trk_held_way = '0;
  logic                              sf_res_valid;
  logic [            `MHN_TRK_W-1:0] sf_res_trk;
  logic [                 LineW-1:0] sf_res_addr;
  logic                              sf_res_hit;
  logic [         `MHN_SF_WAY_W-1:0] sf_res_way;
  logic [          `MHN_CSLOT_N-1:0] sf_res_presence;
  logic                              sf_res_owner_valid;
  logic [          `MHN_CSLOT_W-1:0] sf_res_owner;
  logic                              sf_res_owner_quar;
  logic                              sf_res_alloc_ok;
  logic                              sf_res_victim_valid;
  logic [                 LineW-1:0] sf_res_victim_addr;
  logic [          `MHN_CSLOT_N-1:0] sf_res_victim_presence;
  logic                              sf_res_victim_owner_valid;
  logic                              sf_res_victim_owner_quar;
  logic [          `MHN_CSLOT_W-1:0] sf_res_victim_owner;
  logic                              trk_upd_valid = 1'b0;
  logic                              trk_upd_line_valid = 1'b0;
  logic [          `MHN_CSLOT_N-1:0] trk_upd_presence = '0;
  logic                              trk_upd_owner_valid = 1'b0;
  logic [          `MHN_CSLOT_W-1:0] trk_upd_owner = '0;
  logic                              er_rel_valid = 1'b0;
  logic [          `MHN_CSLOT_W-1:0] er_rel_slot = '0;
  logic                              sf_rel_busy;
  logic                              sf_rel_done;
  logic                              sf_pz_valid;
  logic [                 LineW-1:0] sf_pz_addr;
  wire  [          `MHN_CSLOT_W-1:0] sf_pz_slot = dut.sf_pz_slot;
  logic                              trk_pz_ready = 1'b0;
  logic                              trk_pz_room = 1'b1;
  logic                              trk_pz_batch_room = 1'b1;
  logic                              sf_flt_valid;
  logic [            `MHN_FLT_W-1:0] sf_flt;

  always #5 clk = ~clk;

  mhn_snoop_filter dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .slice_id                 (slice_id),
      .er_quarantined           (er_quarantined),
      .er_node_nid              (er_node_nid),
      .sf_init_done             (sf_init_done),
      .trk_lk_valid             (trk_lk_valid),
      .sf_lk_ready              (sf_lk_ready),
      .trk_lk_trk               (trk_lk_trk),
      .trk_lk_addr              (trk_lk_addr),
      .sf_pin_set               (sf_pin_set),
      .trk_pin_ways             (trk_pin_ways),
      .trk_held_valid           (trk_held_valid),
      .trk_held_way             (trk_held_way),
      .sf_res_valid             (sf_res_valid),
      .sf_res_trk               (sf_res_trk),
      .sf_res_addr              (sf_res_addr),
      .sf_res_hit               (sf_res_hit),
      .sf_res_way               (sf_res_way),
      .sf_res_presence          (sf_res_presence),
      .sf_res_owner_valid       (sf_res_owner_valid),
      .sf_res_owner             (sf_res_owner),
      .sf_res_owner_quar        (sf_res_owner_quar),
      .sf_res_alloc_ok          (sf_res_alloc_ok),
      .sf_res_victim_valid      (sf_res_victim_valid),
      .sf_res_victim_addr       (sf_res_victim_addr),
      .sf_res_victim_presence   (sf_res_victim_presence),
      .sf_res_victim_owner_valid(sf_res_victim_owner_valid),
      .sf_res_victim_owner_quar (sf_res_victim_owner_quar),
      .sf_res_victim_owner      (sf_res_victim_owner),
      .trk_upd_valid            (trk_upd_valid),
      .trk_upd_line_valid       (trk_upd_line_valid),
      .trk_upd_presence         (trk_upd_presence),
      .trk_upd_owner_valid      (trk_upd_owner_valid),
      .trk_upd_owner            (trk_upd_owner),
      .er_rel_valid             (er_rel_valid),
      .er_rel_slot              (er_rel_slot),
      .sf_rel_busy              (sf_rel_busy),
      .sf_rel_done              (sf_rel_done),
      .sf_pz_valid              (sf_pz_valid),
      .sf_pz_addr               (sf_pz_addr),
      .trk_pz_ready             (trk_pz_ready),
      .trk_pz_room              (trk_pz_room),
      .trk_pz_batch_room        (trk_pz_batch_room),
      .sf_flt_valid             (sf_flt_valid),
      .sf_flt                   (sf_flt)
  );

  // PINNED WAYS (tracker stand-in, answers in the same cycle)
  logic [Ways-1:0] pin_tab[Sets];
  assign trk_pin_ways = pin_tab[sf_pin_set];

  // REFERENCE FILTER
  logic [ TagW-1:0] m_tag      [Sets] [Ways];
  logic             m_val      [Sets] [Ways];
  logic [Slots-1:0] m_pres     [Sets] [Ways];
  logic             m_ownv     [Sets] [Ways];
  logic [      3:0] m_own      [Sets] [Ways];
  logic [ Ways-1:0] m_nru      [Sets];

  // SCOREBOARD
  int               pass_n = 0;
  int               fail_n = 0;
  int               cyc = 0;
  int               seed = 1;

  task automatic check(input bit cond, input string what);
    if (cond) pass_n++;
    else begin
      fail_n++;
      if (fail_n <= 25) $display("FAIL cycle %0d: %s", cyc, what);
    end
  endtask

  always @(posedge clk) cyc <= cyc + 1;

  // COVERAGE COUNTS (reported only, never used as expected values)
  int cov_forward = 0;
  int cov_wq_max = 0;
  int cov_sweep_steps = 0;
  int cov_urgent = 0;
  always @(posedge clk) begin
    if (rst_n && dut.sweep_urgent) cov_urgent <= cov_urgent + 1;
    if (rst_n && dut.l2_valid_reg && dut.l2_fwd_reg) cov_forward <= cov_forward + 1;
    if (rst_n && int'(dut.wq_count) > cov_wq_max) cov_wq_max <= int'(dut.wq_count);
    if (rst_n && dut.sweep_read) cov_sweep_steps <= cov_sweep_steps + 1;
  end

  // ADDRESS HELPERS
  function automatic logic [2:0] hash_low(input logic [TagW-1:0] tag, input logic [11:0] set);
    logic [LineW-1:0] upper;
    logic [2:0] fold;
    upper = {tag, set, 3'b000};
    fold  = slice_id;
    for (int group = 1; group < LineW / 3; group++) fold ^= upper[group*3+:3];
    return fold;
  endfunction

  function automatic logic [LineW-1:0] make_line(input logic [TagW-1:0] tag,
                                                 input logic [11:0] set);
    return {tag, set, hash_low(tag, set)};
  endfunction

  function automatic logic [2:0] bank_of(input logic [11:0] set);
    return set[2:0] ^ set[5:3] ^ set[8:6] ^ set[11:9];
  endfunction

  function automatic logic [11:0] set_of(input logic [LineW-1:0] line);
    return line[14:3];
  endfunction

  function automatic logic [TagW-1:0] tag_of(input logic [LineW-1:0] line);
    return line[41:15];
  endfunction

  function automatic int urand(input int n);
    return int'($urandom % n);
  endfunction

  // HOT ADDRESS POOL
  logic [    11:0] hot_set           [HotSets];
  logic [TagW-1:0] hot_tag           [HotSets] [HotTags];
  bit              one_bank_mode = 0;

  // mode 0: random sets, 1: sets of one bank, 2: consecutive sets
  task automatic make_pool(input int mode);
    logic [11:0] set;
    logic [11:0] base;
    base = 12'($urandom);
    for (int i = 0; i < HotSets; i++) begin
      do begin
        set = 12'($urandom);
      end while (mode == 1 && bank_of(
          set
      ) != 3'd2);
      if (mode == 2) set = base + 12'(i);
      hot_set[i] = set;
      for (int t = 0; t < HotTags; t++) hot_tag[i][t] = TagW'($urandom);
    end
  endtask

  // MODEL RESET
  task automatic model_clear();
    for (int s = 0; s < Sets; s++) begin
      m_nru[s]   = '0;
      pin_tab[s] = '0;
      for (int w = 0; w < Ways; w++) begin
        m_val[s][w]  = 1'b0;
        m_tag[s][w]  = '0;
        m_pres[s][w] = '0;
        m_ownv[s][w] = 1'b0;
        m_own[s][w]  = '0;
      end
    end
  endtask

  // EXPECTED LOOKUP RESULT
  typedef struct {
    bit               hit;
    int               way;
    logic [Slots-1:0] presence;
    bit               owner_valid;
    logic [3:0]       owner;
    bit               owner_quar;
    bit               alloc_ok;
    bit               victim_valid;
    logic [LineW-1:0] victim_addr;
    logic [Slots-1:0] victim_presence;
    bit               victim_owner_valid;
    bit               victim_owner_quar;
    logic [3:0]       victim_owner;
  } result_t;

  function automatic result_t expect_result(
      input logic [LineW-1:0] line, input logic [Ways-1:0] pins, input logic [Slots-1:0] quar,
      input bit held_valid, input int held_way);
    result_t r;
    int s;
    int pick;
    s = int'(set_of(line));
    r = '{default: 0};
    r.way = -1;
    for (int w = 0; w < Ways; w++) begin
      if (m_val[s][w] && m_tag[s][w] == tag_of(line)) begin
        r.hit = 1;
        r.way = w;
      end
    end
    if (r.hit) begin
      r.alloc_ok = 1;
      r.presence = m_pres[s][r.way] & ~quar;
      if (m_ownv[s][r.way]) begin
        r.owner = m_own[s][r.way];
        r.owner_quar = quar[m_own[s][r.way]];
        r.owner_valid = !r.owner_quar;
      end
      return r;
    end
    // replacement: a way the lookup's entry holds, else an invalid way, then
    // not recently used, then any, never pinned
    pick = held_valid ? held_way : -1;
    for (int w = 0; w < Ways && pick < 0; w++) if (!pins[w] && !m_val[s][w]) pick = w;
    for (int w = 0; w < Ways && pick < 0; w++) if (!pins[w] && !m_nru[s][w]) pick = w;
    for (int w = 0; w < Ways && pick < 0; w++) if (!pins[w]) pick = w;
    r.alloc_ok = pick >= 0;
    r.way = pick;
    if (pick >= 0 && m_val[s][pick]) begin
      r.victim_valid = 1;
      r.victim_addr = make_line(m_tag[s][pick], 12'(s));
      r.victim_presence = m_pres[s][pick] & ~quar;
      r.victim_owner_valid = m_ownv[s][pick];
      r.victim_owner_quar = m_ownv[s][pick] && quar[m_own[s][pick]];
      r.victim_owner = m_ownv[s][pick] ? m_own[s][pick] : 4'd0;
    end
    return r;
  endfunction

  // MODEL UPDATE
  task automatic model_write(input logic [LineW-1:0] line, input int way, input bit line_valid,
                             input logic [Slots-1:0] presence, input bit owner_valid,
                             input logic [3:0] owner);
    int s;
    logic [Ways-1:0] touched;
    s = int'(set_of(line));
    m_tag[s][way] = tag_of(line);
    m_val[s][way] = line_valid;
    m_pres[s][way] = presence;
    m_ownv[s][way] = owner_valid;
    m_own[s][way] = owner;
    if (!line_valid) m_nru[s][way] = 1'b0;
    else begin
      touched = m_nru[s];
      touched[way] = 1'b1;
      if (touched == '1) begin
        touched = '0;
        touched[way] = 1'b1;
      end
      m_nru[s] = touched;
    end
  endtask

  // PENDING LOOKUPS
  typedef struct {
    int               start;
    logic [6:0]       trk;
    logic [LineW-1:0] line;
    logic [Ways-1:0]  pins;
    bit               held_valid;
    int               held_way;
    bit               owned_probe;  // a line the released slot owns, never updated
    bit               taken;        // its hand-off had happened at acceptance
  } lookup_t;

  lookup_t             pending                    [$];
  logic    [Slots-1:0] quar_ring                  [4];
  logic    [LineW-1:0] touched_lines              [$];
  int                  release_cycles = 0;
  bit                  hs_valid                   [4];
  logic    [     11:0] hs_set                     [4];
  int                  stall = 0;
  int                  lookups = 0;
  int                  hits = 0;
  int                  victims = 0;
  int                  no_alloc = 0;
  int                  quar_owner = 0;
  int                  quar_victim_owner = 0;
  int                  ready_low = 0;

  // TRAFFIC CONTROLS
  int                  p_lookup = 70;
  int                  p_pin = 2;
  int                  p_held = 0;
  int                  held_lookups = 0;
  int                  held_misses = 0;
  int                  p_quar = 1;
  int                  p_pz_ready = 60;
  bit                  exclude = 0;
  int                  owner_bias = -1;
  int                  dense_slot = 0;
  logic    [      3:0] rel_slot = 0;
  bit                  rel_running = 0;
  int                  rel_done_seen = 0;
  int                  pz_expected                [logic [LineW-1:0]];
  int                  pz_taken = 0;
  logic    [LineW-1:0] owned_lines                [$];
  bit                  uniform = 0;
  int                  p_probe = 0;
  bit                  force_update = 0;
  bit                  check_stalls = 0;
  bit                  allow_urgent = 0;
  bit                  one_bank_lines = 0;
  bit                  follow_sweep = 0;
  int                  release_limit = 100000;
  int                  p_update = 100;
  int                  stall_urgent = 0;
  bit                  flt_due = 0;
  logic    [LineW-1:0] flt_line;

  // STALL AND HAND-OFF COUNTS (reported, and required nonzero where a test relies on them)
  int                  stall_same_set = 0;
  int                  stall_room = 0;
  int                  stall_sweep_set = 0;
  int                  stall_handoff = 0;
  int                  stall_handoff_urgent = 0;
  bit                  pz_like_tracker = 0;  // ready only in a cycle without a result in L4
  int                  refuse_run = 0;
  int                  refuse_max = 0;
  int                  handoff_run = 0;  // cycles in a row with a line waiting
  int                  handoff_run_max = 0;
  int                  accept_near_full = 0;
  int                  accept_three_in_flight = 0;
  int                  probe_before = 0;
  int                  probe_after = 0;
  int                  flt_records = 0;
  int                  no_offer = 0;

  function automatic bit set_touches_slot(input int s, input logic [3:0] slot);
    for (int w = 0; w < Ways; w++) begin
      if (m_val[s][w] && (m_pres[s][w][slot] || (m_ownv[s][w] && m_own[s][w] == slot))) return 1;
    end
    return 0;
  endfunction

  function automatic logic [Slots-1:0] random_presence();
    logic [Slots-1:0] p;
    int n;
    p = '0;
    n = 1 + urand(3);
    for (int i = 0; i < n; i++) p[urand(Slots)] = 1'b1;
    if (exclude) p[rel_slot] = 1'b0;
    if (p == '0) p[exclude?rel_slot+4'd1 : 4'd0] = 1'b1;
    return p;
  endfunction

  function automatic logic [LineW-1:0] uniform_line();
    logic [11:0] set;
    set = 12'($urandom);
    return make_line(TagW'({urand(4), set} * 32'h9E3779B1), set);
  endfunction

  // any set of bank 2, with a fresh tag
  function automatic logic [LineW-1:0] bank_line();
    logic [11:0] set;
    set = 12'($urandom);
    set[2:0] = 3'd2 ^ set[5:3] ^ set[8:6] ^ set[11:9];
    return make_line(TagW'($urandom), set);
  endfunction

  // a set of the bank the sweep works in, neither of its held sets
  function automatic logic [LineW-1:0] sweep_bank_line();
    logic [11:0] set;
    logic [ 2:0] bank;
    bank = 3'd0;
    for (int b = 0; b < `MHN_SF_BANKS; b++) if (dut.sweep_bank[b]) bank = 3'(b);
    do begin
      set = 12'($urandom);
      set[2:0] = bank ^ set[5:3] ^ set[8:6] ^ set[11:9];
    end while (set == dut.sweep_set || set == dut.ahead_set);
    return make_line(TagW'($urandom), set);
  endfunction

  function automatic logic [LineW-1:0] random_line();
    int h;
    if (follow_sweep) return sweep_bank_line();
    if (uniform) return uniform_line();
    if (one_bank_lines) return bank_line();
    if (urand(100) < 85) begin
      h = urand(HotSets);
      return make_line(hot_tag[h][urand(HotTags)], hot_set[h]);
    end
    return make_line(TagW'($urandom), 12'($urandom));
  endfunction

  // RESULT CHECK AND TRACKER UPDATE
  task automatic take_result();
    lookup_t lk;
    result_t r;
    logic [Slots-1:0] presence;
    bit owner_valid;
    logic [3:0] owner;
    int choice;
    if (pending.size() == 0) begin
      check(0, "result with no lookup in flight");
      return;
    end
    lk = pending.pop_front();
    check(lk.start + 3 == cyc, $sformatf("result %0d cycles after its handshake", cyc - lk.start));
    check(sf_res_trk == lk.trk, "result tracker index");
    check(sf_res_addr == lk.line, "result address");
    if (lk.owned_probe) begin
      // before its hand-off the line must still show the released owner,
      // after it the owner must be gone
      if (lk.taken) begin
        probe_after++;
        check(!((sf_res_owner_valid || sf_res_owner_quar) && sf_res_owner == rel_slot), $sformatf(
              "line %h still owned by the released slot after its hand-off", lk.line));
      end else begin
        probe_before++;
        check(sf_res_hit && (sf_res_owner_valid || sf_res_owner_quar) && sf_res_owner == rel_slot,
              $sformatf("line %h lost its owner before its hand-off", lk.line));
      end
      return;
    end
    r = expect_result(lk.line, lk.pins, quar_ring[(cyc-1)%4], lk.held_valid, lk.held_way);
    if (lk.held_valid) held_lookups++;
    if (lk.held_valid && !r.hit) held_misses++;
    check(sf_res_hit == r.hit, $sformatf("hit %0d expected %0d line %h", sf_res_hit, r.hit, lk.line
          ));
    check(sf_res_alloc_ok == r.alloc_ok, "alloc_ok");
    if (r.alloc_ok)
      check(int'(sf_res_way) == r.way, $sformatf("way %0d expected %0d", sf_res_way, r.way));
    check(sf_res_presence == r.presence, $sformatf(
          "presence %h expected %h", sf_res_presence, r.presence));
    check(sf_res_owner_valid == r.owner_valid, "owner_valid");
    check(sf_res_owner_quar == r.owner_quar, "owner_quar");
    if (r.owner_valid || r.owner_quar) check(sf_res_owner == r.owner, "owner slot");
    check(sf_res_victim_valid == r.victim_valid, "victim_valid");
    if (r.victim_valid) begin
      check(sf_res_victim_addr == r.victim_addr, $sformatf(
            "victim addr %h expected %h", sf_res_victim_addr, r.victim_addr));
      check(sf_res_victim_presence == r.victim_presence, "victim presence");
      check(sf_res_victim_owner_valid == r.victim_owner_valid, "victim owner_valid");
      check(sf_res_victim_owner_quar == r.victim_owner_quar, "victim owner_quar");
      if (r.victim_owner_valid) check(sf_res_victim_owner == r.victim_owner, "victim owner");
    end else begin
      check(!sf_res_victim_owner_quar, "victim owner_quar without a victim");
    end
    lookups++;
    if (r.hit) hits++;
    if (r.victim_valid) victims++;
    if (r.victim_owner_quar) quar_victim_owner++;
    if (!r.alloc_ok) no_alloc++;
    if (r.owner_quar) quar_owner++;

    // choose an update as a tracker would, from the expected result
    choice = urand(100);
    presence = random_presence();
    owner_valid = urand(100) < 40;
    owner = '0;
    if (owner_bias >= 0 && urand(100) < 80) begin
      owner_valid = 1'b1;
      owner = 4'(owner_bias);
      presence[owner] = 1'b1;
    end else if (owner_valid) begin
      do owner = 4'(urand(Slots)); while (!presence[owner]);
    end
    if (force_update) choice = 50;
    if (p_update < 100 && urand(100) >= p_update) choice = 10;
    if (choice == 10 && !r.hit) choice = 80;
    if (r.hit && choice >= 20) begin
      trk_upd_valid = 1'b1;
      trk_upd_line_valid = choice >= 30;
    end else if (!r.hit && r.alloc_ok && choice < 75) begin
      trk_upd_valid = 1'b1;
      trk_upd_line_valid = 1'b1;
    end
    if (trk_upd_valid) begin
      if (!trk_upd_line_valid) begin
        presence = '0;
        owner_valid = 1'b0;
        owner = '0;
      end
      trk_upd_presence = presence;
      trk_upd_owner_valid = owner_valid;
      trk_upd_owner = owner;
      model_write(lk.line, r.way, trk_upd_line_valid, presence, owner_valid, owner);
    end
  endtask

  // HELD WAY OF A LOOKUP IN L2
  // As the tracker does for a stash pull: an unpinned way of the set that
  // the entry left invalid, sent with the lookup's pins.
  task automatic pick_held(input int i);
    int s;
    int cand[$];
    s = int'(set_of(pending[i].line));
    for (int w = 0; w < Ways; w++) if (!m_val[s][w] && !pending[i].pins[w]) cand.push_back(w);
    if (cand.size() == 0) return;
    pending[i].held_valid = 1'b1;
    pending[i].held_way = cand[urand(cand.size())];
    trk_held_valid = 1'b1;
    trk_held_way = `MHN_SF_WAY_W'(pending[i].held_way);
  endtask

  // ONE CYCLE OF STIMULUS, CALLED AT THE FALLING EDGE
  task automatic step();
    logic [LineW-1:0] line;
    bit found;
    bit probe;
    bit ready_idle;
    bit same_set;
    bit no_room;
    bit sweep_set;
    bit handoff;
    bit urgent;
    bit hurgent;
    int in_flight;

    trk_upd_valid = 1'b0;
    trk_upd_line_valid = 1'b0;
    trk_upd_presence = '0;
    trk_upd_owner_valid = 1'b0;
    trk_upd_owner = '0;
    er_rel_valid = 1'b0;

    // results
    if (sf_res_valid) take_result();
    else if (pending.size() != 0 && pending[0].start + 3 <= cyc) begin
      check(0, "result missing");
      void'(pending.pop_front());
    end

    // pins and quarantine change between lookups
    if (urand(100) < p_pin) begin
      int h;
      h = urand(HotSets);
      case (urand(
          4
      ))
        0: pin_tab[hot_set[h]] = '1;
        1: pin_tab[hot_set[h]] = '0;
        default: pin_tab[hot_set[h]] = Ways'($urandom) & Ways'($urandom);
      endcase
    end
    if (urand(1000) < p_quar) er_quarantined[urand(Slots)] ^= 1'b1;
    quar_ring[cyc%4] = er_quarantined;
    trk_held_valid = 1'b0;
    trk_held_way   = '0;
    foreach (pending[i]) begin
      if (pending[i].start == cyc - 1) begin
        pending[i].pins = pin_tab[set_of(pending[i].line)];
        if (p_held > 0 && !pending[i].owned_probe && urand(100) < p_held) pick_held(i);
      end
    end

    // OWNER_LOST record of the previous cycle's hand-off
    if (flt_due) begin
      flt_records++;
      check(sf_flt_valid, "no OWNER_LOST record after a hand-off");
      check(sf_flt[`MHN_FLT_CLASS] == `MHN_FC_OWNER_LOST, "record class");
      check(sf_flt[`MHN_FLT_NID] == er_node_nid[{1'b0, rel_slot}*`MHN_NID_W+:`MHN_NID_W],
            "record source node is the released node");
      check(sf_flt[`MHN_FLT_ADDR] == {flt_line, 6'd0}, "record address");
      check(
          sf_flt[`MHN_FLT_TXN] == '0 && sf_flt[`MHN_FLT_OPCODE] == '0 &&
            sf_flt[`MHN_FLT_TRK] == '0 && !sf_flt[`MHN_FLT_TRKV],
          "record has no transaction");
    end else begin
      check(!sf_flt_valid, "OWNER_LOST record with no hand-off");
    end

    // poison hand-off
    trk_pz_ready = pz_like_tracker ? !sf_res_valid : urand(100) < p_pz_ready;
    if (sf_pz_valid && !trk_pz_ready) refuse_run++;
    else refuse_run = 0;
    if (refuse_run > refuse_max) refuse_max = refuse_run;
    if (sf_pz_valid) handoff_run++;
    else handoff_run = 0;
    if (handoff_run > handoff_run_max) handoff_run_max = handoff_run;
    if (sf_pz_valid) check(rel_running, "poison hand-off outside a release sweep");
    if (sf_pz_valid) check(sf_pz_slot == rel_slot, "hand-off slot is the released slot");
    flt_due  = sf_pz_valid && trk_pz_ready;
    flt_line = sf_pz_addr;
    if (sf_pz_valid && trk_pz_ready) begin
      pz_taken++;
      if (pz_expected.exists(sf_pz_addr) && pz_expected[sf_pz_addr] > 0) begin
        pz_expected[sf_pz_addr]--;
        check(1, "");
      end else check(0, $sformatf("unexpected poison hand-off %h", sf_pz_addr));
    end
    if (sf_rel_done) rel_done_seen++;

    // new lookup
    trk_lk_valid = 1'b0;
    found = 0;
    probe = 0;
    if (urand(100) < p_lookup) begin
      if (owned_lines.size() != 0 && urand(100) < p_probe) begin
        // half of the probes go to the line at the head of the hand-off
        line  = sf_pz_valid && urand(2) == 0 ? sf_pz_addr : owned_lines[urand(owned_lines.size())];
        found = 1;
        probe = 1;
      end
      for (int tries = 0; tries < 64 && !found; tries++) begin
        line  = random_line();
        found = !(exclude && set_touches_slot(int'(set_of(line)), rel_slot));
      end
    end
    if (!found && rel_running) no_offer++;
    if (found) begin
      trk_lk_addr = line;
      trk_lk_trk  = 7'(urand(`MHN_TRK_N));
      #1;
      ready_idle   = sf_lk_ready;
      trk_lk_valid = 1'b1;
      #1;
      check(sf_lk_ready == ready_idle, "sf_lk_ready changed with trk_lk_valid");

      // stall causes: the same-set rule against this testbench's own
      // lookups and the sweep's held set, a line waiting for its hand-off,
      // and queue room for every lookup in flight
      same_set  = 0;
      in_flight = 0;
      for (int back = 1; back <= 3; back++) begin
        if (hs_valid[(cyc-back)%4]) begin
          in_flight++;
          if (hs_set[(cyc-back)%4] == set_of(line)) same_set = 1;
        end
      end
      no_room = int'(dut.wq_count) + in_flight >= `MHN_SF_WQ_N;
      sweep_set = (dut.sweep_hold && dut.sweep_set == set_of(line)) ||
          (dut.ahead_hold && dut.ahead_set == set_of(line));
      handoff = probe &&
          ((pz_expected.exists(line) && pz_expected[line] > 0) || (flt_due && flt_line == line));
      urgent = dut.sweep_urgent && dut.sweep_bank[bank_of(set_of(line))];
      hurgent = dut.u_handoff.urgent && !dut.u_handoff.empty;

      if (sf_lk_ready) begin
        check(!hurgent, "lookup accepted while a refused hand-off holds lookups");
        if (same_set) check(0, "same-set lookup accepted behind a lookup in flight");
        check(!no_room, $sformatf(
              "lookup accepted with %0d queued rows and %0d lookups in flight",
              dut.wq_count,
              in_flight
              ));
        check(!sweep_set, "lookup accepted to the set the sweep holds");
        if (int'(dut.wq_count) + in_flight == `MHN_SF_WQ_N - 1) accept_near_full++;
        if (in_flight == 3) accept_three_in_flight++;
        pending.push_back('{start: cyc, trk: trk_lk_trk, line: line, pins: '0, held_valid: 0,
                          held_way: 0, owned_probe: probe, taken: probe && !handoff});
        stall = 0;
      end else begin
        ready_low++;
        if (same_set) stall_same_set++;
        else if (no_room) stall_room++;
        else if (sweep_set) stall_sweep_set++;
        else if (handoff) stall_handoff++;
        else if (urgent) stall_urgent++;
        else if (hurgent) stall_handoff_urgent++;
        if (check_stalls && sf_init_done)
          check(same_set || no_room || sweep_set || handoff || (allow_urgent && urgent) || hurgent,
                $sformatf(
                "lookup of %h stalled outside the same-set and queue rules (urgent sweep %0d)",
                line,
                urgent
                ));
        if (sf_init_done && !handoff && !urgent && !hurgent) stall++;
        if (stall == StallLimit) check(0, "lookup stalled past the limit");
      end
    end else begin
      #2;
    end
    hs_valid[cyc%4] = trk_lk_valid && sf_lk_ready;
    hs_set[cyc%4]   = set_of(trk_lk_addr);
  endtask

  task automatic run(input int cycles);
    repeat (cycles) begin
      @(negedge clk);
      step();
    end
  endtask

  // RESET AND INIT SWEEP
  task automatic reset_and_init(input int hold, input bit first_cycle_lookup);
    int start;
    int waited;
    @(negedge clk);
    rst_n = 1'b0;
    trk_lk_valid = 1'b0;
    trk_upd_valid = 1'b0;
    er_rel_valid = 1'b0;
    repeat (hold) @(negedge clk);
    model_clear();
    pending.delete();
    pz_expected.delete();
    owned_lines.delete();
    rel_running = 0;
    exclude = 0;
    flt_due = 0;
    for (int i = 0; i < 4; i++) hs_valid[i] = 0;
    rst_n = 1'b1;
    start = cyc;
    if (first_cycle_lookup) begin
      trk_lk_valid = 1'b1;
      trk_lk_addr  = random_line();
    end
    waited = 0;
    while (!sf_init_done && waited < 2000) begin
      #1;
      check(!sf_lk_ready, "ready during the init sweep");
      check(!sf_res_valid, "result during the init sweep");
      check(!sf_rel_busy && !sf_pz_valid, "release activity during the init sweep");
      @(negedge clk);
      waited++;
    end
    check(cyc - start == 512, $sformatf("init sweep took %0d cycles", cyc - start));
    trk_lk_valid = 1'b0;
    stall = 0;
  endtask

  // RELEASE SWEEP
  task automatic run_release(input logic [3:0] slot, input int abort_after);
    int waited;
    exclude  = 1;
    rel_slot = slot;
    run(6);
    pz_expected.delete();
    owned_lines.delete();
    touched_lines.delete();
    for (int s = 0; s < Sets; s++) begin
      for (int w = 0; w < Ways; w++) begin
        if (m_val[s][w] && (m_pres[s][w][slot] || (m_ownv[s][w] && m_own[s][w] == slot)))
          touched_lines.push_back(make_line(m_tag[s][w], 12'(s)));
      end
    end
    for (int s = 0; s < Sets; s++) begin
      for (int w = 0; w < Ways; w++) begin
        if (m_val[s][w] && m_ownv[s][w] && m_own[s][w] == slot) begin
          logic [LineW-1:0] line;
          line = make_line(m_tag[s][w], 12'(s));
          if (pz_expected.exists(line)) pz_expected[line]++;
          else pz_expected[line] = 1;
          owned_lines.push_back(line);
        end
      end
    end
    $display("release of slot %0d: %0d owned lines expected", slot, pz_expected.size());
    @(negedge clk);
    step();
    er_rel_valid = 1'b1;
    er_rel_slot = slot;
    rel_running = 1;
    rel_done_seen = 0;
    pz_taken = 0;
    @(negedge clk);
    check(sf_rel_busy, "sf_rel_busy after er_rel_valid");
    step();
    waited = 0;
    while (sf_rel_busy && waited < release_limit && (abort_after == 0 || waited < abort_after)) begin
      @(negedge clk);
      step();
      waited++;
    end
    if (abort_after != 0) return;
    check(!sf_rel_busy, "release sweep finished");
    check(rel_done_seen == 1, $sformatf("sf_rel_done pulses %0d", rel_done_seen));
    foreach (pz_expected[line]) begin
      check(pz_expected[line] == 0, $sformatf("owned line %h not handed off", line));
    end
    $display("release took %0d cycles, %0d lines handed off", waited, pz_taken);
    release_cycles = waited;
    // the sweep's effect on the reference filter
    for (int s = 0; s < Sets; s++) begin
      for (int w = 0; w < Ways; w++) begin
        if (m_val[s][w]) begin
          m_pres[s][w][slot] = 1'b0;
          if (m_ownv[s][w] && m_own[s][w] == slot) m_ownv[s][w] = 1'b0;
          if (m_pres[s][w] == '0 && !m_ownv[s][w]) m_val[s][w] = 1'b0;
        end
      end
    end
    rel_running = 0;
    exclude = 0;
    owned_lines.delete();
  endtask

  // LOOK UP EVERY LINE THE LAST SWEEP CHANGED
  // Each result is checked against the reference filter with the sweep
  // applied, so presence and owner of every swept line are compared.
  task automatic check_swept_lines();
    int n;
    n = 0;
    for (int k = 0; k < 4; k++) quar_ring[k] = er_quarantined;
    // the last lookup of the traffic before has not had its pins recorded
    foreach (pending[i]) begin
      if (pending[i].start == cyc) pending[i].pins = pin_tab[set_of(pending[i].line)];
    end
    foreach (touched_lines[i]) begin
      bit accepted;
      accepted = 0;
      while (!accepted) begin
        @(negedge clk);
        trk_upd_valid = 1'b0;
        trk_upd_line_valid = 1'b0;
        if (sf_res_valid) take_result();
        trk_lk_addr  = touched_lines[i];
        trk_lk_trk   = 7'(urand(`MHN_TRK_N));
        trk_lk_valid = 1'b1;
        #1;
        if (sf_lk_ready) begin
          pending.push_back('{start: cyc, trk: trk_lk_trk, line: touched_lines[i],
                            pins: pin_tab[set_of(touched_lines[i])], held_valid: 0, held_way: 0,
                            owned_probe: 0, taken: 0});
          accepted = 1;
          n++;
        end
        for (int k = 0; k < 4; k++) hs_valid[k] = 0;
      end
      // one line at a time, so the model sees each update before the next lookup
      @(negedge clk);
      trk_lk_valid  = 1'b0;
      trk_upd_valid = 1'b0;
      repeat (3) begin
        if (sf_res_valid) take_result();
        @(negedge clk);
        trk_upd_valid = 1'b0;
        trk_upd_line_valid = 1'b0;
      end
      if (sf_res_valid) take_result();
    end
    @(negedge clk);
    trk_upd_valid = 1'b0;
    trk_upd_line_valid = 1'b0;
    check(pending.size() == 0, "swept-line lookups all answered");
    $display("checked %0d swept lines", n);
  endtask

  // WATCHDOG
  initial begin
    #20000000;
    $display("FAIL cycle watchdog expired");
    $display("%0d passed, %0d failed", pass_n, fail_n + 1);
    $finish;
  end

  initial begin
    if ($value$plusargs("seed=%d", seed)) $display("seed %0d", seed);
    void'($urandom(seed));
    for (int slot = 0; slot < `MHN_SLOT_N; slot++) begin
      er_node_nid[slot*`MHN_NID_W+:`MHN_NID_W] = `MHN_NID_W'($urandom);
    end
    make_pool(0);
    model_clear();

    // init after power-up, with a lookup offered in the first cycle
    repeat (3) @(negedge clk);
    reset_and_init(4, 1);

    // random traffic over the hot sets
    run(30000);
    $display("random: %0d lookups, %0d hits, %0d victims, %0d all pinned, %0d quarantined owners",
             lookups, hits, victims, no_alloc, quar_owner);

    // release sweep under traffic with backpressure on the hand-off
    run_release(4'(urand(Slots)), 0);
    run(5000);
    run_release(4'(urand(Slots)), 0);
    run(3000);

    // dense ownership in consecutive sets, hand-off mostly refused
    make_pool(2);
    dense_slot = urand(Slots);
    owner_bias = dense_slot;
    run(8000);
    owner_bias = -1;
    p_pz_ready = 10;
    run_release(4'(dense_slot), 0);
    p_pz_ready = 60;
    run(3000);

    // reset in mid-traffic, then one bank only so the write queue backs up
    reset_and_init(3, 1);
    make_pool(1);
    p_lookup = 95;
    run(20000);
    p_lookup = 70;

    // write queue near full with several sets in flight: one bank, a lookup
    // offered every cycle and an update from every result
    begin
      int room0;
      int near0;
      int three0;
      reset_and_init(2, 0);
      make_pool(1);
      p_lookup = 100;
      force_update = 1;
      check_stalls = 1;
      room0 = stall_room;
      near0 = accept_near_full;
      three0 = accept_three_in_flight;
      run(10000);
      check_stalls = 0;
      force_update = 0;
      p_lookup = 70;
      $display(
          "queue: %0d stalls for room, %0d lookups accepted one short of full, %0d behind three in flight",
          stall_room - room0, accept_near_full - near0, accept_three_in_flight - three0);
      check(stall_room > room0 && accept_near_full > near0 && accept_three_in_flight > three0,
            "queue phase reached the room limit with three lookups in flight");
    end

    // release sweep under a lookup in every cycle, over sets of every bank
    begin
      int sweep0;
      int handoff0;
      reset_and_init(2, 0);
      uniform  = 1;
      p_lookup = 100;
      run(20000);
      sweep0 = stall_sweep_set;
      check_stalls = 1;
      no_offer = 0;
      run_release(4'(urand(Slots)), 0);
      check_stalls = 0;
      check(no_offer == 0, $sformatf("%0d cycles of the sweep without a lookup offered", no_offer));
      check(release_cycles <= ReleaseBound, $sformatf(
            "sweep under lookups took %0d cycles", release_cycles));
      $display("sweep under lookups: %0d lookups held by the sweep's set",
               stall_sweep_set - sweep0);
      check_swept_lines();
      uniform  = 0;
      p_lookup = 70;

      // hand-off hold: lookups of owned lines while their hand-off waits
      reset_and_init(2, 0);
      make_pool(2);
      dense_slot = urand(Slots);
      owner_bias = dense_slot;
      run(8000);
      owner_bias = -1;
      p_pz_ready = 10;
      p_probe = 30;
      check_stalls = 1;
      handoff0 = stall_handoff;
      probe_before = 0;
      probe_after = 0;
      run_release(4'(dense_slot), 0);
      check_stalls = 0;
      p_probe = 0;
      p_pz_ready = 60;
      run(10);
      $display("hand-off: %0d lookups held, %0d probes before and %0d after their hand-off",
               stall_handoff - handoff0, probe_before, probe_after);
      check(stall_handoff > handoff0 && probe_before > 0 && probe_after > 0,
            "hand-off phase held lookups of waiting lines and probed both sides");
      check_swept_lines();
    end

    // release sweep against lookups that read one bank in nearly every cycle:
    // the sweep must turn urgent there and still finish
    begin
      int urgent0;
      reset_and_init(2, 0);
      make_pool(1);
      p_lookup = 100;
      run(6000);
      urgent0 = stall_urgent;
      check_stalls = 1;
      allow_urgent = 1;
      one_bank_lines = 1;
      run_release(4'(urand(Slots)), 0);
      one_bank_lines = 0;
      check_stalls = 0;
      allow_urgent = 0;
      p_lookup = 70;
      $display("one-bank sweep: %0d lookups held by the urgent sweep", stall_urgent - urgent0);
      check(stall_urgent > urgent0, "the sweep turned urgent under one-bank lookups");
      check_swept_lines();

      // the same with few updates, so L1 reads that bank in nearly every cycle
      urgent0 = stall_urgent;
      p_lookup = 100;
      p_update = 10;
      check_stalls = 1;
      allow_urgent = 1;
      one_bank_lines = 1;
      run_release(4'(urand(Slots)), 0);
      one_bank_lines = 0;
      check_stalls = 0;
      allow_urgent = 0;
      p_update = 100;
      p_lookup = 70;
      $display("one-bank sweep, few updates: %0d lookups held by the urgent sweep",
               stall_urgent - urgent0);
      check(stall_urgent > urgent0, "the sweep turned urgent under one-bank reads");
      check_swept_lines();

      // every lookup reads the bank of the set being swept, few updates
      urgent0 = stall_urgent;
      p_lookup = 100;
      p_update = 10;
      check_stalls = 1;
      allow_urgent = 1;
      follow_sweep = 1;
      release_limit = 400000;
      run_release(4'(urand(Slots)), 0);
      release_limit = 100000;
      follow_sweep = 0;
      check_stalls = 0;
      allow_urgent = 0;
      p_update = 100;
      p_lookup = 70;
      $display("sweep-bank lookups: %0d lookups held by the urgent sweep", stall_urgent - urgent0);
      check(stall_urgent > urgent0, "the sweep turned urgent under lookups to its bank");
      check_swept_lines();
    end

    // lookups that take the way their entry holds: a miss must get that way
    // and no victim, even where a lower invalid way or an older way exists
    begin
      int held0;
      int miss0;
      reset_and_init(2, 0);
      make_pool(0);
      held0 = held_lookups;
      miss0 = held_misses;
      p_held = 30;
      p_pin = 10;
      run(15000);
      p_held = 0;
      p_pin = 2;
      $display("held ways: %0d lookups with a held way, %0d of them misses", held_lookups - held0,
               held_misses - miss0);
      check(held_misses - miss0 > 100, "held-way phase made misses that take their held way");
    end

    // hand-off to a tracker that takes a line only in a cycle without a
    // lookup in L4, under a lookup offered in every cycle: a line refused
    // for 31 cycles holds every lookup, so the sweep still finishes
    begin
      int hurgent0;
      reset_and_init(2, 0);
      make_pool(2);
      dense_slot = urand(Slots);
      owner_bias = dense_slot;
      run(8000);
      owner_bias = -1;
      uniform = 1;
      p_lookup = 100;
      pz_like_tracker = 1;
      refuse_max = 0;
      handoff_run_max = 0;
      hurgent0 = stall_handoff_urgent;
      check_stalls = 1;
      run_release(4'(dense_slot), 0);
      check_stalls = 0;
      pz_like_tracker = 0;
      p_lookup = 70;
      uniform = 0;
      $display("hand-off behind L4 lookups: %0d lookups held, longest refusal %0d cycles, longest set %0d cycles",
               stall_handoff_urgent - hurgent0, refuse_max, handoff_run_max);
      check(pz_taken > 0 && refuse_max <= 36, "a refused hand-off waits at most 36 cycles");
      check(handoff_run_max <= 31 + 4 + Ways, "a set's lines all leave within 47 cycles of the load");
      check_swept_lines();
    end

    // reset during a release sweep, then a full sweep
    run_release(4'(urand(Slots)), 700);
    reset_and_init(2, 0);
    check(!sf_rel_busy, "release sweep cleared by reset");
    make_pool(0);
    run(15000);
    run_release(4'(urand(Slots)), 0);
    run(3000);

    $display(
        "total: %0d lookups, %0d hits, %0d victims, %0d all pinned, %0d quarantined owners, %0d stalls",
        lookups, hits, victims, no_alloc, quar_owner, ready_low);
    $display("%0d victims with a quarantined owner", quar_victim_owner);
    check(quar_victim_owner > 0, "no victim with a quarantined owner was looked up");
    $display(
        "coverage: %0d forwarded rows, write queue peak %0d, %0d sweep steps, %0d urgent cycles",
        cov_forward, cov_wq_max, cov_sweep_steps, cov_urgent);
    $display(
        "stalls: %0d same set, %0d queue room, %0d sweep set, %0d hand-off, %0d urgent; %0d OWNER_LOST records",
        stall_same_set, stall_room, stall_sweep_set, stall_handoff, stall_urgent, flt_records);
    if (fail_n == 0) $display("PASS");
    else $display("FAIL");
    $display("%0d passed, %0d failed", pass_n, fail_n);
    $finish;
  end

endmodule
