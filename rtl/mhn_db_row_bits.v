// Data buffer byte valid and chunk poison bits of every beat row.

`include "mhn_defs.vh"

module mhn_db_row_bits (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire [   `MHN_TRK_N-1:0] line_clear,
    input  wire [   `MHN_TRK_N-1:0] trk_pu_lines,
    input  wire [   `MHN_TRK_N-1:0] trk_cp_stale_lines,
    // fills and parked-row merges
    input  wire                     fill_use,
    input  wire                     fill_to_store,
    input  wire [     `MHN_TRK_W:0] fs_row,
    input  wire [    `MHN_BE_W-1:0] fill_mask,
    input  wire [`MHN_POISON_W-1:0] fs_poison,
    input  wire                     store_merge,
    input  wire [ 2*`MHN_TRK_N-1:0] store_pick_onehot,
    input  wire [     `MHN_TRK_W:0] store_pick_row,
    // held beat releases
    input  wire                     release_wr,
    input  wire [     `MHN_TRK_W:0] release_row,
    input  wire [    `MHN_BE_W-1:0] release_mask,
    input  wire [`MHN_POISON_W-1:0] release_poison,
    // DAT input writes
    input  wire                     din_wr,
    input  wire [     `MHN_TRK_W:0] dh_row,
    input  wire [    `MHN_BE_W-1:0] din_mask,
    input  wire [`MHN_POISON_W-1:0] din_poison,
    // ALU writes
    input  wire                     bwr_wr,
    input  wire [     `MHN_TRK_W:0] bwr_row,
    input  wire [    `MHN_BE_W-1:0] bwr_mask,
    // copy writes
    input  wire                     cpw_wr,
    input  wire [     `MHN_TRK_W:0] cpw_row,
    input  wire [    `MHN_BE_W-1:0] cpw_mask,
    input  wire [`MHN_POISON_W-1:0] cpw_poison,
    // valid bytes of the rows a decision looks at
    output wire [    `MHN_BE_W-1:0] fs_old,
    output wire [    `MHN_BE_W-1:0] store_pick_old,
    output wire [    `MHN_BE_W-1:0] release_old,
    output wire [    `MHN_BE_W-1:0] dh_old,
    output wire                     dh_owned,
    output wire [    `MHN_BE_W-1:0] bwr_old,
    output wire [    `MHN_BE_W-1:0] cpw_old,
    // rows read out
    input  wire [     `MHN_TRK_W:0] mi_row,
    input  wire [     `MHN_TRK_W:0] at_row,
    input  wire [     `MHN_TRK_W:0] ds_row,
    input  wire [     `MHN_TRK_W:0] cpr_row,
    output wire [    `MHN_BE_W-1:0] mi_valid,
    output wire [`MHN_POISON_W-1:0] mi_poison,
    output wire [`MHN_POISON_W-1:0] at_poison,
    output wire [`MHN_POISON_W-1:0] ds_poison,
    output wire [`MHN_POISON_W-1:0] cpr_poison
);

  localparam integer ROW_N = 2 * `MHN_TRK_N;
  localparam integer ROW_W = `MHN_TRK_W + 1;

  // chunk poison: replaced by a write covering the chunk, merged by a partial one
  function [`MHN_POISON_W-1:0] poison_merge;
    input [`MHN_POISON_W-1:0] old_poison;
    input [`MHN_POISON_W-1:0] new_poison;
    input [`MHN_BE_W-1:0] mask;
    integer c;
    begin
      for (c = 0; c < `MHN_POISON_W; c = c + 1) begin
        if (&mask[8*c+:8]) begin
          poison_merge[c] = new_poison[c];
        end else if (|mask[8*c+:8]) begin
          poison_merge[c] = old_poison[c] | new_poison[c];
        end else begin
          poison_merge[c] = old_poison[c];
        end
      end
    end
  endfunction

  reg [`MHN_BE_W-1:0] valid_reg[0:ROW_N-1];
  reg [`MHN_POISON_W-1:0] poison_reg[0:ROW_N-1];

  // COPIED BYTES OF A FAILED WRITE
  // A copy records which chunks its row already held whole. When an older
  // write of the line fails, memory holds poison under the copied bytes, so
  // every other chunk of the row is poisoned, now or when the copy writes it.
  reg [`MHN_POISON_W-1:0] own_chunks_reg[0:ROW_N-1];
  reg [`MHN_TRK_N-1:0] stale_line_reg;
  wire [`MHN_TRK_N-1:0] stale_line = stale_line_reg | trk_cp_stale_lines;
  reg [ROW_N-1:0] owned_reg;  // written by the requester, snoop data or the ALU

  // ROW READS
  assign fs_old         = valid_reg[fs_row];
  assign store_pick_old = valid_reg[store_pick_row];
  assign release_old    = valid_reg[release_row];
  assign dh_old         = valid_reg[dh_row];
  assign dh_owned       = owned_reg[dh_row];
  assign bwr_old        = valid_reg[bwr_row];
  assign cpw_old        = valid_reg[cpw_row];
  assign mi_valid       = valid_reg[mi_row];
  assign mi_poison      = poison_reg[mi_row];
  assign at_poison      = poison_reg[at_row];
  assign ds_poison      = poison_reg[ds_row];
  assign cpr_poison     = poison_reg[cpr_row];

  // MERGED POISON PER ROW
  // One merge per row, on the inputs of the write that reaches it, keeps the
  // row loop below free of nested function loops.
  wire [`MHN_POISON_W-1:0] row_poison_merged[0:ROW_N-1];
  wire [`MHN_POISON_W-1:0] row_unwritten[0:ROW_N-1];
  wire [`MHN_POISON_W-1:0] row_poison_copied[0:ROW_N-1];
  wire [`MHN_POISON_W-1:0] row_poison_marked[0:ROW_N-1];
  genvar row;
  genvar chunk;
  generate
    for (row = 0; row < ROW_N; row = row + 1) begin : g_row_poison
      wire fill_here = fill_use && (fs_row == row);
      wire release_here = release_wr && (release_row == row);
      wire din_here = din_wr && (dh_row == row);
      wire bwr_here = bwr_wr && (bwr_row == row);
      wire [`MHN_POISON_W-1:0] source_poison =
          fill_here ? fs_poison :
          release_here ? release_poison :
          din_here ? din_poison :
          bwr_here ? {`MHN_POISON_W{1'b0}} :
          cpw_poison;
      wire [`MHN_BE_W-1:0] source_mask =
          fill_here ? fill_mask :
          release_here ? release_mask :
          din_here ? din_mask :
          bwr_here ? bwr_mask :
          cpw_mask;
      assign row_poison_merged[row] = poison_merge(poison_reg[row], source_poison, source_mask);
      wire [`MHN_POISON_W-1:0] unwritten;
      for (chunk = 0; chunk < `MHN_POISON_W; chunk = chunk + 1) begin : g_chunk
        assign unwritten[chunk] = !(&valid_reg[row][8*chunk+:8]);
      end
      assign row_unwritten[row] = unwritten;
      assign row_poison_copied[row] = row_poison_merged[row] |
          (stale_line[row>>1] ? unwritten : {`MHN_POISON_W{1'b0}});
      assign row_poison_marked[row] = poison_reg[row] |
          (trk_pu_lines[row>>1] ? unwritten : {`MHN_POISON_W{1'b0}}) |
          (trk_cp_stale_lines[row>>1] ? ~own_chunks_reg[row] : {`MHN_POISON_W{1'b0}});
    end
  endgenerate

  // OWNED ROWS
  // A row whose valid bytes all came from memory or a copy may still get
  // snoop data, since a copy can land before the owner's answer.
  integer w;
  always @(posedge clk) begin
    if (!rst_n) begin
      owned_reg <= {ROW_N{1'b0}};
    end else begin
      for (w = 0; w < ROW_N; w = w + 1) begin
        if (line_clear[w[ROW_W-1:1]]) begin
          owned_reg[w] <= 1'b0;
        end else if ((release_wr && (release_row == w[ROW_W-1:0])) ||
                     (din_wr && (dh_row == w[ROW_W-1:0])) ||
                     (bwr_wr && (bwr_row == w[ROW_W-1:0]))) begin
          owned_reg[w] <= 1'b1;
        end
      end
    end
  end

  // A row no copy has written owns every chunk.
  integer o;
  always @(posedge clk) begin
    if (!rst_n) begin
      stale_line_reg <= {`MHN_TRK_N{1'b0}};
      for (o = 0; o < ROW_N; o = o + 1) begin
        own_chunks_reg[o] <= {`MHN_POISON_W{1'b1}};
      end
    end else begin
      stale_line_reg <= ~line_clear & stale_line;
      for (o = 0; o < ROW_N; o = o + 1) begin
        if (line_clear[o[ROW_W-1:1]]) begin
          own_chunks_reg[o] <= {`MHN_POISON_W{1'b1}};
        end else if (cpw_wr && (cpw_row == o[ROW_W-1:0])) begin
          own_chunks_reg[o] <= ~row_unwritten[o];
        end
      end
    end
  end

  // VALID AND POISON UPDATE
  // Bits change when a write or its row read is issued, so later decisions see them before
  // the RAM does. Nothing else can use the bank until the merged row is written. A parked
  // fill sets its poison at once but its valid bits only at its merge, which still needs them.
  integer r;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (r = 0; r < ROW_N; r = r + 1) begin
        valid_reg[r]  <= {`MHN_BE_W{1'b0}};
        poison_reg[r] <= {`MHN_POISON_W{1'b0}};
      end
    end else begin
      for (r = 0; r < ROW_N; r = r + 1) begin
        if (line_clear[r[ROW_W-1:1]]) begin
          valid_reg[r]  <= {`MHN_BE_W{1'b0}};
          poison_reg[r] <= {`MHN_POISON_W{1'b0}};
        end else if (fill_use && (fs_row == r[ROW_W-1:0])) begin
          valid_reg[r]  <= fill_to_store ? valid_reg[r] : (valid_reg[r] | fill_mask);
          poison_reg[r] <= row_poison_merged[r];
        end else if (store_merge && store_pick_onehot[r]) begin
          valid_reg[r] <= {`MHN_BE_W{1'b1}};
        end else if (release_wr && (release_row == r[ROW_W-1:0])) begin
          valid_reg[r]  <= valid_reg[r] | release_mask;
          poison_reg[r] <= row_poison_merged[r];
        end else if (din_wr && (dh_row == r[ROW_W-1:0])) begin
          valid_reg[r]  <= valid_reg[r] | din_mask;
          poison_reg[r] <= row_poison_merged[r];
        end else if (bwr_wr && (bwr_row == r[ROW_W-1:0])) begin
          valid_reg[r]  <= valid_reg[r] | bwr_mask;
          poison_reg[r] <= row_poison_merged[r];
        end else if (cpw_wr && (cpw_row == r[ROW_W-1:0])) begin
          valid_reg[r]  <= {`MHN_BE_W{1'b1}};
          poison_reg[r] <= row_poison_copied[r];
        end else if (trk_pu_lines[r[ROW_W-1:1]] || trk_cp_stale_lines[r[ROW_W-1:1]]) begin
          valid_reg[r]  <= trk_pu_lines[r[ROW_W-1:1]] ? {`MHN_BE_W{1'b1}} : valid_reg[r];
          poison_reg[r] <= row_poison_marked[r];
        end
      end
    end
  end

endmodule
