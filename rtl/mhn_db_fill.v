// Data buffer fill path: R beat stage, fill store and parked-row merges.

`include "mhn_defs.vh"

module mhn_db_fill (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire [   `MHN_TRK_N-1:0] line_clear,
    // memory fills
    input  wire                     mi_fill_valid,
    input  wire [   `MHN_TRK_W-1:0] mi_fill_line,
    input  wire                     mi_fill_beat,
    input  wire [  `MHN_DATA_W-1:0] mi_fill_data,
    input  wire [`MHN_POISON_W-1:0] mi_fill_poison,
    input  wire                     mi_fill_err,
    input  wire                     mi_fill_atomic,
    input  wire                     mi_fill_pull,
    input  wire [`MHN_POISON_W-1:0] mi_fill_first_poison,
    // row state and bank use
    input  wire [    `MHN_BE_W-1:0] fs_old,
    input  wire [    `MHN_BE_W-1:0] store_pick_old,
    input  wire [              3:0] fill_bank_busy,
    input  wire [              3:0] merge_bank_busy,
    input  wire [              3:0] bwr_hold,
    input  wire [     `MHN_TRK_W:0] bwr_hold_row,
    // staged beat
    output wire                     fs_valid,
    output wire [     `MHN_TRK_W:0] fs_row,
    output wire [              1:0] fs_bank,
    output wire [  `MHN_DATA_W-1:0] fs_data,
    output wire [`MHN_POISON_W-1:0] fs_poison,
    output wire                     fs_pull,
    output wire [    `MHN_BE_W-1:0] fill_mask,
    output wire                     fill_use,
    output wire                     fill_to_bank,
    output wire                     fill_to_store,
    output wire                     fill_first,
    output wire                     first_keep,
    output wire [     `MHN_TRK_W:0] first_row,
    output wire [`MHN_POISON_W-1:0] first_poison,
    // parked rows
    output wire [ 2*`MHN_TRK_N-1:0] parked,
    output wire                     store_merge,
    output wire [     `MHN_TRK_W:0] store_pick_row,
    output wire [              1:0] store_pick_bank,
    output wire [    `MHN_BE_W-1:0] store_pick_mask,
    output wire [  `MHN_DATA_W-1:0] store_rdata
);

  localparam integer ROW_N = 2 * `MHN_TRK_N;
  localparam integer ROW_W = `MHN_TRK_W + 1;

  // FILL STAGE
  // R beats are always taken and written in the cycle after they arrive. A beat whose row
  // already holds valid bytes, or whose bank is taken, is parked in the fill store at its
  // row and merged into the bank later. A parked row keeps its valid bits until that merge,
  // and nothing else writes or reads it meanwhile.
  reg fs_valid_reg;
  reg fs_live_reg;
  reg [`MHN_TRK_W-1:0] fs_line_reg;
  reg fs_beat_reg;
  reg [`MHN_DATA_W-1:0] fs_data_reg;
  reg [`MHN_POISON_W-1:0] fs_poison_reg;
  reg fs_err_reg;
  reg fs_atomic_reg;
  reg fs_pull_reg;
  reg [`MHN_POISON_W-1:0] fs_first_poison_reg;
  reg fs_parked_reg;
  reg [ROW_N-1:0] parked_reg;

  assign fs_row  = {fs_line_reg, fs_beat_reg};
  assign fs_bank = {fs_line_reg[0], fs_beat_reg};

  // ATOMIC AND PULL READS
  // An atomic whose read fails must keep none of memory's bytes, so a failed
  // beat of its line is dropped and its first beat is always parked, without
  // its poison, until the last beat tells whether the read failed. The last
  // beat then drops the parked first beat or lets it merge with its poison.
  // A pulled write's fill parks its first beat in the same way, but after a
  // failed read both beats are kept and every chunk they fill is poisoned.
  wire fs_hold_first = fs_atomic_reg || fs_pull_reg;
  wire fs_drop = fs_atomic_reg && fs_err_reg;
  wire fs_first = fs_hold_first && !fs_beat_reg;
  wire [`MHN_POISON_W-1:0] fs_fail_poison = {`MHN_POISON_W{fs_pull_reg && fs_err_reg}};
  reg [`MHN_TRK_N-1:0] first_wait_reg;
  wire [ROW_N-1:0] first_waiting;

  genvar w;
  generate
    for (w = 0; w < `MHN_TRK_N; w = w + 1) begin : g_first_waiting
      assign first_waiting[2*w]   = first_wait_reg[w];
      assign first_waiting[2*w+1] = 1'b0;
    end
  endgenerate

  // A clear of the staged line in this cycle does not stop the beat, so the
  // bank order never waits for the clear decode. The beat then writes its
  // bank or the store, and the clear resets its valid bits, poison and
  // parked bit in the same edge.
  assign fill_mask = fs_parked_reg ? {`MHN_BE_W{1'b0}} : ~fs_old;
  wire fs_live = fs_valid_reg && fs_live_reg;
  assign fill_use = fs_live && !fs_drop && !fs_parked_reg && (fs_old != {`MHN_BE_W{1'b1}});

  assign fill_to_bank = fill_use && !fs_first && (fs_old == {`MHN_BE_W{1'b0}}) &&
      !fill_bank_busy[fs_bank];
  assign fill_to_store = fill_use && !fill_to_bank;
  assign fill_first = fs_first;

  wire first_resolve = fs_live && fs_hold_first && fs_beat_reg;
  assign first_keep   = first_resolve && !fs_drop && parked_reg[first_row];
  assign first_row    = {fs_line_reg, 1'b0};
  assign first_poison = fs_first_poison_reg | fs_fail_poison;

  // PARKED ROW MERGE
  wire store_pick_valid;
  wire [ROW_N-1:0] store_pick_onehot;
  wire [3:0] taken_fill = merge_bank_busy | (fill_to_bank ? (4'b0001 << fs_bank) : 4'b0000);

  assign store_pick_bank = store_pick_row[1:0];
  assign store_merge = store_pick_valid && !fill_to_store && !taken_fill[store_pick_bank] &&
      !(bwr_hold[store_pick_bank] && (store_pick_row != bwr_hold_row));
  assign store_pick_mask = ~store_pick_old;

  mhn_rr_arbiter #(
      .N(ROW_N),
      .W(ROW_W)
  ) u_store_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (parked_reg & ~first_waiting),
      .take       (store_merge),
      .grant_valid(store_pick_valid),
      .grant      (store_pick_onehot),
      .grant_index(store_pick_row)
  );

  mhn_ram_256x256 u_fill_store (
      .clk  (clk),
      .en   (fill_to_store || store_merge),
      .we   (fill_to_store),
      .addr (fill_to_store ? fs_row : store_pick_row),
      .wdata(fs_data_reg),
      .rdata(store_rdata)
  );

  // PARKED ROWS
  // A new allocation of a line drops whatever is parked for its previous owner.
  integer p;
  always @(posedge clk) begin
    if (!rst_n) begin
      parked_reg <= {ROW_N{1'b0}};
    end else begin
      for (p = 0; p < ROW_N; p = p + 1) begin
        if (line_clear[p[ROW_W-1:1]]) begin
          parked_reg[p] <= 1'b0;
        end else if (first_resolve && fs_drop && (first_row == p[ROW_W-1:0])) begin
          parked_reg[p] <= 1'b0;
        end else if (fill_to_store && (fs_row == p[ROW_W-1:0])) begin
          parked_reg[p] <= 1'b1;
        end else if (store_merge && store_pick_onehot[p]) begin
          parked_reg[p] <= 1'b0;
        end
      end
    end
  end

  // first beats waiting for their last beat
  integer l;
  always @(posedge clk) begin
    if (!rst_n) begin
      first_wait_reg <= {`MHN_TRK_N{1'b0}};
    end else begin
      for (l = 0; l < `MHN_TRK_N; l = l + 1) begin
        if (line_clear[l] || (first_resolve && (fs_line_reg == l[`MHN_TRK_W-1:0]))) begin
          first_wait_reg[l] <= 1'b0;
        end else if (fill_to_store && fs_first && (fs_line_reg == l[`MHN_TRK_W-1:0])) begin
          first_wait_reg[l] <= 1'b1;
        end
      end
    end
  end

  // PARKED BIT OF THE NEXT STAGED ROW
  // The staged row's parked bit leads the bank order, so it is formed a cycle
  // ahead, with the same priority as the parked row update above, and the
  // order starts from a flop rather than a 256-way select.
  wire [ROW_W-1:0] in_row = {mi_fill_line, mi_fill_beat};
  wire in_parked_next = !line_clear[mi_fill_line] &&
      !(first_resolve && fs_drop && (first_row == in_row)) &&
      ((fill_to_store && (fs_row == in_row)) ||
       (parked_reg[in_row] && !(store_merge && (store_pick_row == in_row))));

  // FILL STAGE UPDATE
  always @(posedge clk) begin
    if (mi_fill_valid) begin
      fs_parked_reg       <= in_parked_next;
      fs_line_reg         <= mi_fill_line;
      fs_beat_reg         <= mi_fill_beat;
      fs_data_reg         <= mi_fill_data;
      fs_poison_reg       <= mi_fill_poison;
      fs_err_reg          <= mi_fill_err;
      fs_atomic_reg       <= mi_fill_atomic;
      fs_pull_reg         <= mi_fill_pull;
      fs_first_poison_reg <= mi_fill_first_poison;
    end
  end

  // A new allocation of a line kills a fill still staged for its previous owner.
  always @(posedge clk) begin
    if (!rst_n) begin
      fs_valid_reg <= 1'b0;
      fs_live_reg  <= 1'b0;
    end else begin
      fs_valid_reg <= mi_fill_valid;
      fs_live_reg  <= mi_fill_valid && !line_clear[mi_fill_line];
    end
  end

  assign fs_valid  = fs_valid_reg;
  assign fs_data   = fs_data_reg;
  assign fs_poison = fs_poison_reg | fs_fail_poison;
  assign fs_pull   = fs_pull_reg;
  assign parked    = parked_reg;

endmodule
