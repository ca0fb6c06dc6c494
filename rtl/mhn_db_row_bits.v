// Data buffer byte valid and chunk poison bits of every beat row.

`include "mhn_defs.vh"

module mhn_db_row_bits (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire [   `MHN_TRK_N-1:0] line_clear,
    input  wire [   `MHN_TRK_N-1:0] trk_pu_lines,
    input  wire [   `MHN_TRK_N-1:0] trk_cp_stale_lines,
    input  wire [   `MHN_TRK_N-1:0] trk_pull_lines,
    // fills and parked-row merges
    input  wire                     fill_use,
    input  wire                     fill_to_store,
    input  wire [     `MHN_TRK_W:0] fs_row,
    input  wire [    `MHN_BE_W-1:0] fill_mask,
    input  wire [`MHN_POISON_W-1:0] fs_poison,
    input  wire                     fs_pull,
    input  wire                     fill_first,
    input  wire                     first_keep,
    input  wire [     `MHN_TRK_W:0] first_row,
    input  wire [`MHN_POISON_W-1:0] first_poison,
    input  wire                     store_merge,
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

  reg [`MHN_BE_W-1:0] valid_reg[0:ROW_N-1];  // bytes written, a pull fill's aside
  reg [`MHN_POISON_W-1:0] poison_reg[0:ROW_N-1];

  // PULL FILLS
  // A pulled write's line is made whole for its stashee, but a refused pull
  // posts it as the plain write would. The pull's memory read or copy
  // therefore sets no byte valid bit and leaves the posted poison alone. It
  // marks its row whole instead, when it writes the bank, and merges its
  // poison only into the poison that sends and copies read.
  reg [ROW_N-1:0] pull_whole_reg;
  reg [ROW_N-1:0] pull_parked_reg;
  reg [`MHN_POISON_W-1:0] post_poison_reg[0:ROW_N-1];

  // bytes the row holds
  function [`MHN_BE_W-1:0] held_of;
    input [`MHN_BE_W-1:0] valid;
    input pull_whole;
    begin
      held_of = valid | {`MHN_BE_W{pull_whole}};
    end
  endfunction

  // COPIED BYTES OF A FAILED WRITE
  // A copy records which chunks its row already held whole. When an older
  // write of the line fails, memory holds poison under the copied bytes, so
  // every other chunk of the row is poisoned, now or when the copy writes it.
  reg [`MHN_POISON_W-1:0] own_chunks_reg[0:ROW_N-1];
  reg [`MHN_TRK_N-1:0] stale_line_reg;
  wire [`MHN_TRK_N-1:0] stale_line = stale_line_reg | trk_cp_stale_lines;
  reg [ROW_N-1:0] owned_reg;  // written by the requester, snoop data or the ALU

  // chunks not wholly valid
  function [`MHN_POISON_W-1:0] unwritten_of;
    input [`MHN_BE_W-1:0] valid;
    integer c;
    begin
      for (c = 0; c < `MHN_POISON_W; c = c + 1) begin
        unwritten_of[c] = !(&valid[8*c+:8]);
      end
    end
  endfunction

  // ROW READS
  // A post carries the written bytes and their poison.
  assign fs_old         = held_of(valid_reg[fs_row], pull_whole_reg[fs_row]);
  assign store_pick_old = held_of(valid_reg[store_pick_row], pull_whole_reg[store_pick_row]);
  assign release_old    = held_of(valid_reg[release_row], pull_whole_reg[release_row]);
  assign dh_old         = held_of(valid_reg[dh_row], pull_whole_reg[dh_row]);
  assign dh_owned       = owned_reg[dh_row];
  assign bwr_old        = held_of(valid_reg[bwr_row], pull_whole_reg[bwr_row]);
  assign cpw_old        = held_of(valid_reg[cpw_row], pull_whole_reg[cpw_row]);
  assign mi_valid       = valid_reg[mi_row];
  assign mi_poison      = post_poison_reg[mi_row];
  assign at_poison      = poison_reg[at_row];
  assign ds_poison      = poison_reg[ds_row];
  assign cpr_poison     = poison_reg[cpr_row];

  // FILL PORT
  // The fill stage's row never takes another write in the same cycle. A
  // parked fill sets its poison at once but its valid bits only at its merge.
  // An atomic's first beat sets its poison only when the last beat of its
  // read arrives without error, in the fill stage of that beat. A parked
  // first beat is never marked whole, so its written bytes are all it holds.
  wire [`MHN_BE_W-1:0] fill_valid_next = fill_to_store ? fs_old : (fs_old | fill_mask);
  wire [`MHN_POISON_W-1:0] fill_poison_next = fill_first ? poison_reg[fs_row] : poison_merge(
      poison_reg[fs_row], fs_poison, fill_mask
  );
  wire [`MHN_POISON_W-1:0] first_poison_next = poison_merge(
      poison_reg[first_row], first_poison, ~valid_reg[first_row]
  );

  // BANK PORTS
  // Every other write goes with a bank operation, so each bank carries at
  // most one a cycle. The new bits are formed once per bank, and a row only
  // looks at its own bank's port.
  localparam integer BANK_N = 4;
  localparam integer BANK_W = 2;

  reg [BANK_N-1:0] port_valid;
  reg [BANK_N-1:0] port_poison_we;
  reg [BANK_N-1:0] port_owned;
  reg [BANK_N-1:0] port_copy;
  reg [BANK_N-1:0] port_pull;
  reg [ROW_W-1:0] port_row[0:BANK_N-1];
  reg [`MHN_BE_W-1:0] port_old[0:BANK_N-1];
  reg [`MHN_BE_W-1:0] port_mask[0:BANK_N-1];
  reg [`MHN_POISON_W-1:0] port_poison_in[0:BANK_N-1];
  integer b;

  // A merge is a pull fill when its row was parked by one, a copy when its line is pulled.
  wire store_pick_pull = pull_parked_reg[store_pick_row];
  wire cpw_pull = trk_pull_lines[cpw_row[ROW_W-1:1]];

  always @(*) begin
    for (b = 0; b < BANK_N; b = b + 1) begin
      port_valid[b]     = 1'b0;
      port_poison_we[b] = 1'b0;
      port_owned[b]     = 1'b0;
      port_copy[b]      = 1'b0;
      port_pull[b]      = 1'b0;
      port_row[b]       = {ROW_W{1'b0}};
      port_old[b]       = {`MHN_BE_W{1'b0}};
      port_mask[b]      = {`MHN_BE_W{1'b0}};
      port_poison_in[b] = {`MHN_POISON_W{1'b0}};
      if (store_merge && (store_pick_row[BANK_W-1:0] == b[BANK_W-1:0])) begin
        port_valid[b] = 1'b1;
        port_pull[b]  = store_pick_pull;
        port_row[b]   = store_pick_row;
        port_old[b]   = store_pick_old;
        port_mask[b]  = {`MHN_BE_W{1'b1}};
      end else if (release_wr && (release_row[BANK_W-1:0] == b[BANK_W-1:0])) begin
        port_valid[b]     = 1'b1;
        port_poison_we[b] = 1'b1;
        port_owned[b]     = 1'b1;
        port_row[b]       = release_row;
        port_old[b]       = release_old;
        port_mask[b]      = release_mask;
        port_poison_in[b] = release_poison;
      end else if (din_wr && (dh_row[BANK_W-1:0] == b[BANK_W-1:0])) begin
        port_valid[b]     = 1'b1;
        port_poison_we[b] = 1'b1;
        port_owned[b]     = 1'b1;
        port_row[b]       = dh_row;
        port_old[b]       = dh_old;
        port_mask[b]      = din_mask;
        port_poison_in[b] = din_poison;
      end else if (bwr_wr && (bwr_row[BANK_W-1:0] == b[BANK_W-1:0])) begin
        port_valid[b]     = 1'b1;
        port_poison_we[b] = 1'b1;
        port_owned[b]     = 1'b1;
        port_row[b]       = bwr_row;
        port_old[b]       = bwr_old;
        port_mask[b]      = bwr_mask;
      end else if (cpw_wr && (cpw_row[BANK_W-1:0] == b[BANK_W-1:0])) begin
        port_valid[b]     = 1'b1;
        port_poison_we[b] = 1'b1;
        port_copy[b]      = 1'b1;
        port_pull[b]      = cpw_pull;
        port_row[b]       = cpw_row;
        port_old[b]       = cpw_old;
        port_mask[b]      = cpw_mask;
        port_poison_in[b] = cpw_poison;
      end
    end
  end

  // A copy also poisons the chunks it fills when a write of its line failed.
  wire [`MHN_POISON_W-1:0] copy_stale_poison = stale_line[cpw_row[ROW_W-1:1]] ? unwritten_of(
      cpw_old
  ) : {`MHN_POISON_W{1'b0}};
  wire [`MHN_POISON_W-1:0] copy_own_chunks = ~unwritten_of(cpw_old);

  // A line marked in the cycle of a port write is marked first, so the
  // write need not wait for the mark. A parked row merge keeps the poison.
  // A held beat's release can land on a parked first beat in the cycle that
  // beat's poison is kept, so the release merges over that poison. A pull
  // fill's merge or copy writes neither valid bits nor posted poison, but a
  // pull copy of a line whose write failed still poisons its chunks, as the
  // stale mark of a later cycle would.
  wire [BANK_N-1:0] port_marked;
  wire [BANK_N-1:0] port_first;
  wire [`MHN_BE_W-1:0] port_written_mask[0:BANK_N-1];
  wire [`MHN_POISON_W-1:0] port_poison_next[0:BANK_N-1];
  wire [`MHN_POISON_W-1:0] port_post_poison_next[0:BANK_N-1];
  wire [`MHN_POISON_W-1:0] bank_poison[0:BANK_N-1][0:ROW_N/BANK_N-1];
  wire [`MHN_POISON_W-1:0] bank_post_poison[0:BANK_N-1][0:ROW_N/BANK_N-1];
  genvar g;
  genvar row;
  generate
    for (g = 0; g < BANK_N; g = g + 1) begin : g_port
      for (row = 0; row < ROW_N / BANK_N; row = row + 1) begin : g_bank_row
        assign bank_poison[g][row] = poison_reg[row*BANK_N+g];
        assign bank_post_poison[g][row] = post_poison_reg[row*BANK_N+g];
      end
      assign port_first[g] = first_keep && (first_row == port_row[g]);
      wire [`MHN_POISON_W-1:0] old_poison = port_first[g] ? first_poison_next :
          bank_poison[g][port_row[g][ROW_W-1:BANK_W]];
      wire [`MHN_POISON_W-1:0] old_post_poison = (port_first[g] && !fs_pull) ? first_poison_next :
          bank_post_poison[g][port_row[g][ROW_W-1:BANK_W]];
      assign port_marked[g] = trk_pu_lines[port_row[g][ROW_W-1:1]];
      wire [`MHN_POISON_W-1:0] mark_poison = port_marked[g] ? unwritten_of(
          port_old[g]
      ) : {`MHN_POISON_W{1'b0}};
      wire [`MHN_POISON_W-1:0] copy_poison = port_copy[g] ? copy_stale_poison : {`MHN_POISON_W{1'b0}};
      wire [`MHN_POISON_W-1:0] marked_poison = old_poison | mark_poison;
      wire [`MHN_POISON_W-1:0] marked_post_poison = old_post_poison | mark_poison;
      assign port_written_mask[g] = port_pull[g] ? {`MHN_BE_W{1'b0}} : port_mask[g];
      assign port_poison_next[g] = port_poison_we[g] ? (poison_merge(
          marked_poison, port_poison_in[g], port_mask[g]
      ) | copy_poison) : marked_poison;
      assign port_post_poison_next[g] = ((port_poison_we[g] && !port_pull[g]) ? poison_merge(
          marked_post_poison, port_poison_in[g], port_mask[g]
      ) : marked_post_poison) | copy_poison;
    end
  endgenerate

  // ROW UPDATE
  // Bits change when a write or its row read is issued, so later decisions see them before
  // the RAM does. Nothing else can use the bank until the merged row is written.
  generate
    for (row = 0; row < ROW_N; row = row + 1) begin : g_row
      localparam integer BANK = row % BANK_N;
      localparam [ROW_W-1:0] ROW = row;
      wire line_cleared = line_clear[row>>1];
      wire fill_here = fill_use && (fs_row == ROW);
      wire first_here = first_keep && (first_row == ROW);
      wire port_here = port_valid[BANK] && (port_row[BANK][ROW_W-1:BANK_W] == ROW[ROW_W-1:BANK_W]);
      wire pu_here = trk_pu_lines[row>>1];
      wire stale_here = trk_cp_stale_lines[row>>1];
      wire [`MHN_POISON_W-1:0] stale_poison = stale_here ? ~own_chunks_reg[row] :
          {`MHN_POISON_W{1'b0}};
      wire [`MHN_POISON_W-1:0] marked = poison_reg[row] | (pu_here ? unwritten_of(
          held_of(valid_reg[row], pull_whole_reg[row])
      ) : {`MHN_POISON_W{1'b0}}) | stale_poison;
      wire [`MHN_POISON_W-1:0] post_marked = post_poison_reg[row] | (pu_here ? unwritten_of(
          valid_reg[row]
      ) : {`MHN_POISON_W{1'b0}}) | stale_poison;

      always @(posedge clk) begin
        if (!rst_n) begin
          valid_reg[row]       <= {`MHN_BE_W{1'b0}};
          poison_reg[row]      <= {`MHN_POISON_W{1'b0}};
          post_poison_reg[row] <= {`MHN_POISON_W{1'b0}};
        end else if (line_cleared) begin
          valid_reg[row]       <= {`MHN_BE_W{1'b0}};
          poison_reg[row]      <= {`MHN_POISON_W{1'b0}};
          post_poison_reg[row] <= {`MHN_POISON_W{1'b0}};
        end else if (fill_here) begin
          poison_reg[row] <= fill_poison_next;
          if (!fs_pull) begin
            valid_reg[row]       <= fill_valid_next;
            post_poison_reg[row] <= fill_poison_next;
          end
        end else if (port_here) begin
          valid_reg[row] <= port_marked[BANK] ? {`MHN_BE_W{1'b1}} :
              (valid_reg[row] | port_written_mask[BANK]);
          if (port_poison_we[BANK] || port_marked[BANK] || port_first[BANK]) begin
            poison_reg[row]      <= port_poison_next[BANK];
            post_poison_reg[row] <= port_post_poison_next[BANK];
          end
        end else if (first_here) begin
          poison_reg[row] <= first_poison_next;
          if (!fs_pull) begin
            post_poison_reg[row] <= first_poison_next;
          end
        end else if (pu_here || stale_here) begin
          if (pu_here) begin
            valid_reg[row] <= {`MHN_BE_W{1'b1}};
          end
          poison_reg[row]      <= marked;
          post_poison_reg[row] <= post_marked;
        end
      end

      // A pull fill parked in the store marks its row whole when it merges.
      always @(posedge clk) begin
        if (!rst_n) begin
          pull_whole_reg[row]  <= 1'b0;
          pull_parked_reg[row] <= 1'b0;
        end else if (line_cleared) begin
          pull_whole_reg[row]  <= 1'b0;
          pull_parked_reg[row] <= 1'b0;
        end else if (fill_here && fs_pull) begin
          pull_whole_reg[row]  <= pull_whole_reg[row] || !fill_to_store;
          pull_parked_reg[row] <= fill_to_store;
        end else if (port_here && port_pull[BANK]) begin
          pull_whole_reg[row]  <= 1'b1;
          pull_parked_reg[row] <= 1'b0;
        end
      end

      // A row whose valid bytes all came from memory or a copy may still get
      // snoop data, since a copy can land before the owner's answer.
      always @(posedge clk) begin
        if (!rst_n) begin
          owned_reg[row] <= 1'b0;
        end else if (line_cleared) begin
          owned_reg[row] <= 1'b0;
        end else if (port_here && port_owned[BANK]) begin
          owned_reg[row] <= 1'b1;
        end
      end

      // A row no copy has written owns every chunk.
      always @(posedge clk) begin
        if (!rst_n) begin
          own_chunks_reg[row] <= {`MHN_POISON_W{1'b1}};
        end else if (line_cleared) begin
          own_chunks_reg[row] <= {`MHN_POISON_W{1'b1}};
        end else if (port_here && port_copy[BANK]) begin
          own_chunks_reg[row] <= copy_own_chunks;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      stale_line_reg <= {`MHN_TRK_N{1'b0}};
    end else begin
      stale_line_reg <= ~line_clear & stale_line;
    end
  end

endmodule
