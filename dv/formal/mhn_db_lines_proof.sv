`include "mhn_defs.vh"

module mhn_db_lines_proof (
    input wire                  clk,
    input wire                  rst_n,
    input wire [`MHN_TRK_N-1:0] line_clear,
    // memory fills and the rows they meet
    input wire                  mi_fill_valid,
    input wire [`MHN_TRK_W-1:0] mi_fill_line,
    input wire                  mi_fill_beat,
    input wire [ `MHN_BE_W-1:0] fs_old,
    input wire [ `MHN_BE_W-1:0] store_pick_old,
    input wire [           3:0] fill_bank_busy,
    input wire [           3:0] merge_bank_busy,
    input wire [           3:0] bwr_hold,
    input wire [  `MHN_TRK_W:0] bwr_hold_row,
    // DAT input head and its take
    input wire [`MHN_TRK_W-1:0] head_line,
    input wire                  head_beat,
    input wire                  head_cancel,
    input wire [ `MHN_BE_W-1:0] head_be,
    input wire                  take_valid,
    input wire                  take_hold,
    input wire                  release_taken
);

  localparam integer N = `MHN_TRK_N;
  localparam integer ROW_N = 2 * N;
  localparam integer ROW_W = `MHN_TRK_W + 1;

  // RESET FIRST
  reg started_reg = 1'b0;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  // FILL PATH
  wire                 fs_valid;
  wire [    ROW_W-1:0] fs_row;
  wire                 fill_use;
  wire                 fill_to_store;
  wire [    ROW_N-1:0] parked;
  wire                 store_merge;
  wire [    ROW_W-1:0] store_pick_row;

  /* verilator lint_off PINCONNECTEMPTY */
  mhn_db_fill u_fill (
      .clk            (clk),
      .rst_n          (rst_n),
      .line_clear     (line_clear),
      .mi_fill_valid  (mi_fill_valid),
      .mi_fill_line   (mi_fill_line),
      .mi_fill_beat   (mi_fill_beat),
      .mi_fill_data   ({`MHN_DATA_W{1'b0}}),
      .mi_fill_poison ({`MHN_POISON_W{1'b0}}),
      .fs_old         (fs_old),
      .store_pick_old (store_pick_old),
      .fill_bank_busy (fill_bank_busy),
      .merge_bank_busy(merge_bank_busy),
      .bwr_hold       (bwr_hold),
      .bwr_hold_row   (bwr_hold_row),
      .fs_valid       (fs_valid),
      .fs_row         (fs_row),
      .fs_bank        (),
      .fs_data        (),
      .fs_poison      (),
      .fill_mask      (),
      .fill_use       (fill_use),
      .fill_to_bank   (),
      .fill_to_store  (fill_to_store),
      .parked         (parked),
      .store_merge    (store_merge),
      .store_pick_row (store_pick_row),
      .store_pick_bank(),
      .store_pick_mask(),
      .store_rdata    ()
  );

  // HELD FIRST BEATS
  wire                  head_blocked;
  wire                  landing_valid;
  wire [`MHN_TRK_W-1:0] landing_line;
  wire                  release_valid;
  wire [`MHN_TRK_W-1:0] release_line;
  wire [ `MHN_BE_W-1:0] release_be;
  wire                  release_go;

  mhn_db_hold u_hold (
      .clk           (clk),
      .rst_n         (rst_n),
      .line_clear    (line_clear),
      .head_line     (head_line),
      .head_beat     (head_beat),
      .head_cancel   (head_cancel),
      .head_data     ({`MHN_DATA_W{1'b0}}),
      .head_be       (head_be),
      .head_poison   ({`MHN_POISON_W{1'b0}}),
      .head_blocked  (head_blocked),
      .take_valid    (take_valid),
      .take_hold     (take_hold),
      .landing_valid (landing_valid),
      .landing_line  (landing_line),
      .landing_beat  (),
      .release_valid (release_valid),
      .release_line  (release_line),
      .release_beat  (),
      .release_data  (),
      .release_be    (release_be),
      .release_poison(),
      .release_go    (release_go)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // The buffer lets a release go when it writes its bytes or has none.
  assign release_go = release_valid && (release_taken || release_be == {`MHN_BE_W{1'b0}});

  // BUFFER AND TRACKER RULES
  // The buffer takes a head only while it is not blocked, and the tracker
  // holds no second first beat on a line (a_hold_once in the bound checker).
  wire head_held = u_hold.held_reg[head_line];

  always @(*) begin
    if (!started_reg) begin
      assume (!rst_n);
    end
    if (rst_n) begin
      assume (!take_valid || !head_blocked);
      assume (!(take_valid && take_hold) || !head_held);
    end
  end

  // OWNERS OF EACH LINE
  // Each allocation of a line starts a new owner. Every fill, parked row,
  // held beat, landing row and release carries the owner it came for, taken
  // before a clear of the same cycle, which the buffer counts as the old one.
  reg [N-1:0] owner_reg;
  reg fs_owner_reg;
  reg [ROW_N-1:0] park_owner_reg;
  reg [N-1:0] held_owner_reg;
  reg landing_owner_reg;
  reg release_owner_reg;
  wire release_start = take_valid && !take_hold && head_held && !head_cancel;
  integer i;

  always @(posedge clk) begin
    if (!rst_n) begin
      owner_reg <= {N{1'b0}};
    end else begin
      owner_reg <= owner_reg ^ line_clear;
    end
  end

  always @(posedge clk) begin
    if (mi_fill_valid) begin
      fs_owner_reg <= owner_reg[mi_fill_line];
    end
    if (fill_to_store) begin
      park_owner_reg[fs_row] <= owner_reg[fs_row[ROW_W-1:1]];
    end
    if (take_valid && take_hold) begin
      held_owner_reg[head_line] <= owner_reg[head_line];
    end
    if (release_start) begin
      landing_owner_reg <= held_owner_reg[head_line];
    end
    if (landing_valid) begin
      release_owner_reg <= landing_owner_reg;
    end
  end

  wire [`MHN_TRK_W-1:0] fs_line = fs_row[ROW_W-1:1];
  wire [ROW_N-1:0] parked_stale;
  wire [N-1:0] held_stale;

  genvar g;
  generate
    for (g = 0; g < ROW_N; g = g + 1) begin : g_row
      assign parked_stale[g] = parked[g] && park_owner_reg[g] != owner_reg[g/2];
    end
    for (g = 0; g < N; g = g + 1) begin : g_line
      assign held_stale[g] = u_hold.held_reg[g] && held_owner_reg[g] != owner_reg[g];
    end
  endgenerate

  // PROPERTIES
  always @(*) begin
    if (started_reg && rst_n) begin
      // nothing of an earlier owner reaches a line
      assert (!fill_use || fs_owner_reg == owner_reg[fs_line]);
      assert (parked_stale == {ROW_N{1'b0}});
      assert (held_stale == {N{1'b0}});
      assert (!release_valid || release_owner_reg == owner_reg[release_line]);
      // a parked row and a held beat are freed once, by their merge or
      // release or by the next allocation, and never written over (the
      // landing row finds the release stage empty)
      assert (!store_merge || parked[store_pick_row]);
      assert (!fill_to_store || !parked[fs_row]);
      assert (!landing_valid || !u_hold.release_valid_reg);
    end
  end

  // STRENGTHENING
  // A staged fill, a landing row and a release belong to their line's
  // current owner until a clear of that line drops them. In the cycle of
  // the clear they may still go, as the old owner's.
  always @(*) begin
    if (started_reg && rst_n) begin
      assert (!(fs_valid && u_fill.fs_live_reg) || fs_owner_reg == owner_reg[fs_line]);
      assert (!landing_valid || landing_owner_reg == owner_reg[landing_line]);
      assert (!u_hold.release_valid_reg || release_owner_reg == owner_reg[release_line]);
    end
  end

  // REACHABILITY
  always @(*) begin
    if (started_reg && rst_n) begin
      cover (store_merge && line_clear == {N{1'b0}});
      cover (fill_to_store && parked != {ROW_N{1'b0}});
      cover (release_go && release_be != {`MHN_BE_W{1'b0}});
      cover (u_hold.release_valid_reg && line_clear[release_line]);
      cover (parked[0] && line_clear[0]);
      cover (u_fill.fs_valid_reg && u_fill.fs_live_reg && line_clear[fs_line]);
      cover (release_go && line_clear[release_line]);
      cover (fill_to_store && line_clear[fs_line]);
    end
  end

endmodule
