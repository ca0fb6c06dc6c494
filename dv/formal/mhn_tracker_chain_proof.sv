`include "mhn_defs.vh"

module mhn_tracker_chain_proof #(
    parameter integer E = 4  // entries that take allocations
) (
    input wire                       clk,
    input wire                       rst_n,
    // new request
    input wire                       request,
    input wire                       request_line,
    input wire [      `MHN_RQ_W-1:0] ing_req,
    input wire                       lookup_ready,
    // lookups
    input wire [  `MHN_SF_WAY_W-1:0] sf_res_way,
    input wire                       sf_res_hit,
    input wire                       pe_upd_valid,
    input wire                       pe_upd_line_valid,
    // back-invalidation and sweep entries
    input wire                       victim_line,
    input wire [                1:0] spare_pick,
    input wire [ `MHN_CSLOT_N-1:0] sf_res_victim_presence,
    input wire                       sf_res_victim_owner_valid,
    input wire [ `MHN_CSLOT_W-1:0] sf_res_victim_owner,
    // stash pull, entry work, retirement, credit report
    input wire                       st_cmp_valid,
    input wire [                1:0] st_cmp_pick,
    input wire                       st_cmp_pull,
    input wire                       pull_lookup_fire,
    input wire [                1:0] pull_lookup_pick,
    input wire [              E-1:0] entry_busy,
    input wire [              E-1:0] write_outstanding,
    input wire [              E-1:0] forward_busy,
    input wire                       mi_mw_done_valid,
    input wire [                1:0] mi_mw_done_pick,
    input wire                       credit_release_fire,
    input wire [                1:0] credit_release_pick
);

  localparam integer N = `MHN_TRK_N;
  localparam integer TW = `MHN_TRK_W;

  // RESET FIRST
  reg started_reg = 1'b0;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  // ENTRY INDICES
  // Only entries 0 to E-1 are ever named, so the others stay free and idle.
  wire [TW-1:0] alloc_index;
  wire [1:0] alloc_pick = alloc_index[1:0];
  wire [TW-1:0] spare_index = {{(TW - 2) {1'b0}}, spare_pick};
  wire [TW-1:0] l4_trk;
  wire [TW-1:0] st_cmp_trk = {{(TW - 2) {1'b0}}, st_cmp_pick};
  wire [TW-1:0] mi_mw_done_trk = {{(TW - 2) {1'b0}}, mi_mw_done_pick};
  wire [N-1:0] pull_lookup_grant = {{(N - 1) {1'b0}}, 1'b1} << pull_lookup_pick;
  wire [N-1:0] credit_release_grant = {{(N - 1) {1'b0}}, 1'b1} << credit_release_pick;

  // CHAIN STATE
  wire [N-1:0] valid_reg;
  wire [N-1:0] active_reg;
  wire [N-1:0] head_reg;
  wire [N-1:0] successor_valid_reg;
  wire [N*TW-1:0] successor_flat;
  wire [N*3-1:0] chain_position_flat;
  wire [N-1:0] lookup_pending_reg;
  wire [N-1:0] lookup_busy_reg;
  wire [N-1:0] lookup_done_reg;
  wire [N-1:0] pull_reg;
  wire [N-1:0] credit_release_pending_reg;
  wire [N-1:0] home_entry_reg;

  // LINES OF THE ENTRIES
  // Every line is one of two addresses. The line each entry was allocated
  // for is kept here in place of the entry record, and the tracker CAM
  // compares it with the request and the victim.
  localparam [`MHN_LINE_W-1:0] LINE_A = {`MHN_LINE_W{1'b0}};
  localparam [`MHN_LINE_W-1:0] LINE_B = {{(`MHN_LINE_W - 1) {1'b0}}, 1'b1};

  reg [E-1:0] line_reg;
  reg [`MHN_RQ_W-1:0] request_flit;
  wire [`MHN_LINE_W-1:0] request_addr;
  wire [N*`MHN_LINE_W-1:0] entry_addr;
  wire [N-1:0] request_match;
  wire [N-1:0] victim_match;

  always @(*) begin
    request_flit = ing_req;
    request_flit[`MHN_RQ_ADDR] = {request_line ? LINE_B : LINE_A, 6'b000000};
  end

  genvar g;
  generate
    for (g = 0; g < N; g = g + 1) begin : g_addr
      if (g < E) begin : g_used
        assign entry_addr[g*`MHN_LINE_W+:`MHN_LINE_W] = line_reg[g] ? LINE_B : LINE_A;
      end else begin : g_idle
        assign entry_addr[g*`MHN_LINE_W+:`MHN_LINE_W] = LINE_A;
      end
    end
  endgenerate

  /* verilator lint_off PINCONNECTEMPTY */
  mhn_tracker_cam u_cam (
      .entry_addr  (entry_addr),
      .req_addr    (request_addr),
      .victim_addr (victim_line ? LINE_B : LINE_A),
      .lookup_addr ({`MHN_LINE_W{1'b0}}),
      .check_addr  ({`MHN_LINE_W{1'b0}}),
      .post_addr   ({`MHN_LINE_W{1'b0}}),
      .error_addr  ({`MHN_LINE_W{1'b0}}),
      .pin_set     ({`MHN_SF_SET_W{1'b0}}),
      .req_match   (request_match),
      .victim_match(victim_match),
      .look_match  (),
      .check_match (),
      .post_match  (),
      .error_match (),
      .set_match   ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  wire [N-1:0] request_chain = request_match & valid_reg & active_reg;
  wire [N-1:0] head_release = valid_reg & active_reg & head_reg & lookup_done_reg &
      ~{{(N - E) {1'b0}}, entry_busy};
  wire chained;
  wire tail_release;
  wire [N-1:0] tail_match;
  wire [2:0] tail_position;
  wire [N-1:0] victim_head;
  wire victim_chained;
  wire req_accept;
  wire replay_any;
  wire [N-1:0] replay_grant;
  wire [TW-1:0] victim_head_index;
  wire [2:0] victim_head_position;
  wire victim_alloc;
  wire victim_is_new;
  wire sweep_alloc;
  wire lookup_fire;
  wire l4;
  wire l4_redo;
  wire l4_retry;
  wire [N-1:0] credited_reg;
  wire l4_requester_quarantined;
  wire l4_pull_quarantined;
  wire l4_hold_way;

  // FRONT END
  // The front end decides acceptance, the allocated entry, the chain link of
  // a new request, the victim placement, the replay launch and the lookup
  // pipeline to L4. Its inputs from the filter, the engines and the entry
  // record are free.
  /* verilator lint_off PINCONNECTEMPTY */
  mhn_tracker_front u_front (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ing_req_valid          (request),
      .ing_req                (request_flit),
      .trk_req_accept         (req_accept),
      .request_line           (request_addr),
      .sf_lk_ready            (lookup_ready),
      .sf_res_hit             (sf_res_hit),
      .sf_res_victim_addr     (victim_line ? LINE_B : LINE_A),
      .alloc_index            (alloc_index),
      .victim_is_new          (victim_is_new),
      .lookup_fire            (lookup_fire),
      .l4_trk_reg             (l4_trk),
      .l4                     (l4),
      .l4_requester_quarantined(l4_requester_quarantined),
      .l4_pull_quarantined    (l4_pull_quarantined),
      .l4_redo                (l4_redo),
      .l4_retry               (l4_retry),
      .stash_hold_way         (l4_hold_way),
      .victim_alloc           (victim_alloc),
      .sweep_alloc            (sweep_alloc),
      .replay_any             (replay_any),
      .replay_grant           (replay_grant),
      .request_match          (request_match),
      .victim_match           (victim_match),
      .valid_reg              (valid_reg),
      .active_reg             (active_reg),
      .head_reg               (head_reg),
      .successor_valid_reg    (successor_valid_reg),
      .chain_position_flat    (chain_position_flat),
      .lookup_pending_reg     (lookup_pending_reg),
      .lookup_busy_reg        (lookup_busy_reg),
      .lookup_done_reg        (lookup_done_reg),
      .pull_reg               (pull_reg),
      .credited_reg           (credited_reg),
      .credit_release_pending_reg(credit_release_pending_reg),
      .head_release           (head_release),
      .chained                (chained),
      .tail_release           (tail_release),
      .tail_match             (tail_match),
      .tail_position          (tail_position),
      .victim_head            (victim_head),
      .victim_chained         (victim_chained),
      .victim_head_index      (victim_head_index),
      .victim_head_position   (victim_head_position)
  );
  /* verilator lint_on PINCONNECTEMPTY */


  /* verilator lint_off PINCONNECTEMPTY */
  mhn_tracker_chain dut (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .req_accept                  (req_accept),
      .alloc_index                 (alloc_index),
      .ing_req                     (request_flit),
      .chained                     (chained),
      .tail_release                (tail_release),
      .tail_match                  (tail_match),
      .tail_position               (tail_position),
      .victim_is_new               (victim_is_new),
      .lookup_fire                 (lookup_fire),
      .replay_any                  (replay_any),
      .replay_grant                (replay_grant),
      .l4                          (l4),
      .l4_trk                      (l4_trk),
      .l4_requester_quarantined    (l4_requester_quarantined | l4_pull_quarantined | l4_retry),
      .l4_redo                     (l4_redo),
      .sf_res_way                  (sf_res_way),
      .sf_res_hit                  (sf_res_hit),
      .pe_upd_valid                (pe_upd_valid),
      .pe_upd_line_valid           (pe_upd_line_valid),
      .l4_hold_way                 (l4_hold_way),
      .victim_alloc                (victim_alloc),
      .spare_index                 (spare_index),
      .sf_res_victim_presence      (sf_res_victim_presence),
      .sf_res_victim_owner_valid   (sf_res_victim_owner_valid),
      .sf_res_victim_owner         (sf_res_victim_owner),
      .victim_chained              (victim_chained),
      .victim_head_index           (victim_head_index),
      .victim_head_position        (victim_head_position),
      .victim_head                 (victim_head),
      .sweep_alloc                 (sweep_alloc),
      .st_cmp_valid                (st_cmp_valid),
      .st_cmp_trk                  (st_cmp_trk),
      .st_cmp_pull                 (st_cmp_pull),
      .pull_lookup_fire            (pull_lookup_fire),
      .pull_lookup_grant           (pull_lookup_grant),
      .head_release                (head_release),
      .memory_write_outstanding_reg({{(N - E) {1'b0}}, write_outstanding}),
      .forward_source_busy         ({{(N - E) {1'b0}}, forward_busy}),
      .mi_mw_done_valid            (mi_mw_done_valid),
      .mi_mw_done_trk              (mi_mw_done_trk),
      .credit_release_fire         (credit_release_fire),
      .credit_release_grant        (credit_release_grant),
      .valid_reg                   (valid_reg),
      .active_reg                  (active_reg),
      .head_reg                    (head_reg),
      .successor_valid_reg         (successor_valid_reg),
      .successor_flat              (successor_flat),
      .chain_position_flat         (chain_position_flat),
      .lookup_pending_reg          (lookup_pending_reg),
      .lookup_busy_reg             (lookup_busy_reg),
      .lookup_done_reg             (lookup_done_reg),
      .way_valid_reg               (),
      .way_flat                    (),
      .home_entry_reg              (home_entry_reg),
      .victim_presence_flat        (),
      .victim_owner_valid_reg      (),
      .victim_owner_flat           (),
      .pull_reg                    (pull_reg),
      .credited_reg                (credited_reg),
      .credit_release_pending_reg  (credit_release_pending_reg),
      .expect_compack_reg          (),
      .trusted_reg                 (),
      .stash_ok_reg                (),
      .stash_lpid_valid_reg        ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // RULES OF THE REQUESTS, FILTER AND ENTRY WORK
  // The front end allocates the lowest free entry, so requests are taken
  // only while one of the four is free. It puts a back entry in the highest
  // free entry, but here a back entry takes any free entry of the four, so
  // the upper entries and the successor decode rows above the first are
  // not exercised.
  wire back_entry = victim_alloc | sweep_alloc;

  always @(*) begin
    if (!started_reg) begin
      assume (!rst_n);
    end
    if (rst_n) begin
      // requests come while one of the four is free, and a back entry
      // takes another free one
      assume (!req_accept || alloc_index < E);
      assume (!back_entry || !valid_reg[spare_index]);
      assume (!(req_accept && back_entry && alloc_index == spare_index));
      // The same-set rule and the pinned ways keep a victim's line from any
      // head whose lookup is in flight, done or pulled.
      assume (!victim_alloc || (victim_head & (lookup_busy_reg | lookup_done_reg | pull_reg)) == {N{1'b0}});
      // posted writes and forwards belong to live entries, and a B to a posted write
      assume (((write_outstanding | forward_busy) & ~valid_reg[E-1:0]) == {E{1'b0}});
      assume (!mi_mw_done_valid || write_outstanding[mi_mw_done_pick]);
      assume (!credit_release_fire || credit_release_pending_reg[credit_release_pick]);
    end
  end

  // SHADOW STATE
  // Each entry's life and its line are followed from the allocation events
  // alone. older_reg[i][j] is set while entry i sits ahead of entry j on
  // their line, by arrival or as a back-invalidation placed ahead.
  reg [E-1:0] alive_reg;
  reg [E-1:0] request_entry_reg;
  reg [E-1:0] older_reg[0:E-1];
  integer i;
  integer j;

  wire [E-1:0] released = head_release[E-1:0];
  wire [E-1:0] write_done = mi_mw_done_valid ? ({{(E - 1) {1'b0}}, 1'b1} << mi_mw_done_pick) : {E{1'b0}};
  reg [E-1:0] forward_last_reg;
  reg [E-1:0] retire;
  integer r;

  // Retirement as the interface states it: on release with nothing posted or
  // forwarded, on the B of a released entry, or at the end of a forward.
  always @(*) begin
    for (r = 0; r < E; r = r + 1) begin
      retire[r] = alive_reg[r] && (
          (released[r] && !write_outstanding[r] && !forward_busy[r]) ||
          (write_done[r] && (!active_reg[r] || released[r]) && !forward_busy[r]) ||
          (forward_last_reg[r] && !forward_busy[r] && !active_reg[r] && !write_outstanding[r]));
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      alive_reg         <= {E{1'b0}};
      request_entry_reg <= {E{1'b0}};
      line_reg          <= {E{1'b0}};
      forward_last_reg  <= {E{1'b0}};
      for (i = 0; i < E; i = i + 1) begin
        older_reg[i] <= {E{1'b0}};
      end
    end else begin
      forward_last_reg <= forward_busy;
      for (i = 0; i < E; i = i + 1) begin
        if (retire[i]) begin
          alive_reg[i] <= 1'b0;
        end
        if (!active_reg[i] || released[i]) begin
          older_reg[i] <= {E{1'b0}};
        end
        if (req_accept && alloc_pick == i) begin
          alive_reg[i]         <= 1'b1;
          request_entry_reg[i] <= 1'b1;
          line_reg[i]          <= request_line;
          for (j = 0; j < E; j = j + 1) begin
            older_reg[j][i] <= request_chain[j] && !released[j];
            older_reg[i][j] <= 1'b0;
          end
        end
        if (back_entry && spare_pick == i) begin
          alive_reg[i]         <= 1'b1;
          request_entry_reg[i] <= 1'b0;
          line_reg[i]          <= victim_line;
          for (j = 0; j < E; j = j + 1) begin
            older_reg[j][i] <= 1'b0;
            older_reg[i][j] <= victim_alloc && ((victim_match[j] && valid_reg[j] && active_reg[j]) ||
                (victim_is_new && alloc_pick == j));
          end
        end
      end
    end
  end

  // HAND-OFF OF THE LAST CYCLE
  reg handoff_reg;
  reg handoff_from_home_reg;
  reg [TW-1:0] handoff_to_reg;
  reg [E-1:0] ready_reg;  // head with its lookup done and no work left
  integer h;

  always @(posedge clk) begin
    if (!rst_n) begin
      handoff_reg           <= 1'b0;
      handoff_from_home_reg <= 1'b0;
      handoff_to_reg        <= {TW{1'b0}};
      ready_reg             <= {E{1'b0}};
    end else begin
      handoff_reg           <= 1'b0;
      handoff_from_home_reg <= 1'b0;
      handoff_to_reg        <= {TW{1'b0}};
      for (h = 0; h < E; h = h + 1) begin
        if (released[h] && successor_valid_reg[h]) begin
          handoff_reg           <= 1'b1;
          handoff_from_home_reg <= home_entry_reg[h];
          handoff_to_reg        <= successor_flat[h*TW+:TW];
        end
      end
      ready_reg <= released;
    end
  end

  // PROPERTIES
  reg [E-1:0] predecessors[0:E-1];
  integer a;
  integer b;
  integer x;
  integer y;

  always @(*) begin
    for (b = 0; b < E; b = b + 1) begin
      predecessors[b] = {E{1'b0}};
      for (a = 0; a < E; a = a + 1) begin
        predecessors[b][a] = valid_reg[a] && active_reg[a] && successor_valid_reg[a] &&
            successor_flat[a*TW+:TW] == b;
      end
    end
  end

  always @(*) begin
    if (started_reg && rst_n) begin
      // idle entries stay idle
      assert (valid_reg[N-1:E] == {(N - E) {1'b0}});

      // every entry is allocated free and retired once, at its events
      assert (valid_reg[E-1:0] == alive_reg);
      assert (!req_accept || !alive_reg[alloc_pick]);
      assert (!back_entry || !alive_reg[spare_pick]);

      for (x = 0; x < E; x = x + 1) begin
        // nothing on a line passes an entry ahead of it
        for (y = 0; y < E; y = y + 1) begin
          assert (!older_reg[x][y] || (!head_reg[y] && active_reg[x] && valid_reg[x]));
          if (x != y) begin
            assert (!(valid_reg[x] && active_reg[x] && head_reg[x] && valid_reg[y] && active_reg[y] &&
                      head_reg[y] && line_reg[x] == line_reg[y]));
          end
        end

        // an entry in a chain is its head or the successor of exactly one entry of its line
        if (valid_reg[x] && active_reg[x]) begin
          assert (head_reg[x] != (predecessors[x] != {E{1'b0}}));
          assert ((predecessors[x] & (predecessors[x] - 1'b1)) == {E{1'b0}});
        end
        if (valid_reg[x] && active_reg[x] && successor_valid_reg[x]) begin
          assert (successor_flat[x*TW+:TW] < E);
        end

        // a head whose lookup is done and whose work is over leaves the chain at once
        if (ready_reg[x]) begin
          assert (!active_reg[x] && !head_reg[x]);
        end
      end

      // its successor is head, with its replay asked for, the cycle after
      if (handoff_reg) begin
        assert (valid_reg[handoff_to_reg] && active_reg[handoff_to_reg] && head_reg[handoff_to_reg]);
        assert (lookup_pending_reg[handoff_to_reg] || lookup_busy_reg[handoff_to_reg]);
      end
    end
  end

  // REACHABILITY
  always @(*) begin
    if (started_reg && rst_n) begin
      cover (handoff_reg && successor_valid_reg[handoff_to_reg] && older_reg[handoff_to_reg[1:0]] != {E{1'b0}});
      cover (handoff_reg && handoff_from_home_reg && successor_valid_reg[handoff_to_reg]);
      cover (req_accept && chained && tail_release);
      cover (victim_alloc && victim_chained && (older_reg[0] & older_reg[1]) != {E{1'b0}});
      cover (request_entry_reg == {E{1'b1}} && valid_reg[E-1:0] == {E{1'b1}} && head_reg[E-1:0] == 4'b0001);
    end
  end

endmodule
