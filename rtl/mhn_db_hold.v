// Data buffer beat hold: keeps a write's first beat apart from its line until the last beat.

`include "mhn_defs.vh"

module mhn_db_hold (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire [   `MHN_TRK_N-1:0] line_clear,
    // beat at the DAT input head
    input  wire [   `MHN_TRK_W-1:0] head_line,
    input  wire                     head_beat,
    input  wire                     head_cancel,
    input  wire [  `MHN_DATA_W-1:0] head_data,
    input  wire [    `MHN_BE_W-1:0] head_be,
    input  wire [`MHN_POISON_W-1:0] head_poison,
    output wire                     head_blocked,
    // tracker take of the head beat
    input  wire                     take_valid,
    input  wire                     take_hold,
    // release toward the banks
    output wire                     landing_valid,
    output wire [   `MHN_TRK_W-1:0] landing_line,
    output wire                     landing_beat,
    output wire                     release_valid,
    output wire [   `MHN_TRK_W-1:0] release_line,
    output wire                     release_beat,
    output wire [  `MHN_DATA_W-1:0] release_data,
    output wire [    `MHN_BE_W-1:0] release_be,
    output wire [`MHN_POISON_W-1:0] release_poison,
    input  wire                     release_go
);

  localparam integer SIDE_W = `MHN_TRK_W - 1;
  localparam integer MASK_W = 64;

  // HELD BEATS
  // One held beat per line. A beat taken without hold releases the held beat
  // of its line, or drops it when it is a WriteDataCancel. A held beat whose
  // write ends without its last beat stays until the line is allocated again.
  reg     [`MHN_TRK_N-1:0] held_reg;
  wire                     head_held = held_reg[head_line];

  wire                     hold = take_valid && take_hold;
  wire                     finish = take_valid && !take_hold && head_held;
  wire                     release_start = finish && !head_cancel;

  integer                  l;
  always @(posedge clk) begin
    if (!rst_n) begin
      held_reg <= {`MHN_TRK_N{1'b0}};
    end else begin
      for (l = 0; l < `MHN_TRK_N; l = l + 1) begin
        if (line_clear[l]) begin
          held_reg[l] <= 1'b0;
        end else if (hold && (head_line == l[`MHN_TRK_W-1:0])) begin
          held_reg[l] <= 1'b1;
        end else if (finish && (head_line == l[`MHN_TRK_W-1:0])) begin
          held_reg[l] <= 1'b0;
        end
      end
    end
  end

  // HOLD STORE
  // Data rows split by line parity; byte enables and poison in one row per line.
  wire [     SIDE_W-1:0] side_addr = head_line[`MHN_TRK_W-1:1];
  wire                   store_en = hold || release_start;
  wire [`MHN_DATA_W-1:0] side_rdata                                          [0:1];
  /* verilator lint_off UNUSEDSIGNAL */  // bits above the enables and poison are padding
  wire [     MASK_W-1:0] mask_rdata;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [  `MHN_BE_W-1:0] held_be = head_cancel ? {`MHN_BE_W{1'b0}} : head_be;

  mhn_ram_64x256 u_data_even (
      .clk  (clk),
      .en   (store_en && !head_line[0]),
      .we   (hold),
      .addr (side_addr),
      .wdata(head_data),
      .rdata(side_rdata[0])
  );

  mhn_ram_64x256 u_data_odd (
      .clk  (clk),
      .en   (store_en && head_line[0]),
      .we   (hold),
      .addr (side_addr),
      .wdata(head_data),
      .rdata(side_rdata[1])
  );

  mhn_ram_128x64 u_mask (
      .clk  (clk),
      .en   (store_en),
      .we   (hold),
      .addr (head_line),
      .wdata({{(MASK_W - `MHN_BE_W - `MHN_POISON_W) {1'b0}}, head_poison, held_be}),
      .rdata(mask_rdata)
  );

  // READ LANDING
  // The last beat's DataID differs from the held beat's, so the held row is the other beat.
  reg                  landing_valid_reg;
  reg [`MHN_TRK_W-1:0] landing_line_reg;
  reg                  landing_beat_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      landing_valid_reg <= 1'b0;
    end else begin
      landing_valid_reg <= release_start && !line_clear[head_line];
    end
  end

  always @(posedge clk) begin
    if (release_start) begin
      landing_line_reg <= head_line;
      landing_beat_reg <= !head_beat;
    end
  end

  // RELEASE STAGE
  // A line clear drops the landing row and the release only at the clock
  // edge, so the bank order never waits for the clear decode. A release that
  // goes in the cycle of its line's clear writes a row whose valid bits the
  // clear resets in the same edge.
  reg                      release_valid_reg;
  reg  [   `MHN_TRK_W-1:0] release_line_reg;
  reg                      release_beat_reg;
  reg  [  `MHN_DATA_W-1:0] release_data_reg;
  reg  [    `MHN_BE_W-1:0] release_be_reg;
  reg  [`MHN_POISON_W-1:0] release_poison_reg;

  wire                     landing_cleared = line_clear[landing_line_reg];
  wire                     release_cleared = line_clear[release_line_reg];

  always @(posedge clk) begin
    if (!rst_n) begin
      release_valid_reg <= 1'b0;
    end else if (landing_valid_reg) begin
      release_valid_reg <= !landing_cleared;
    end else if (release_go || release_cleared) begin
      release_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (landing_valid_reg) begin
      release_line_reg   <= landing_line_reg;
      release_beat_reg   <= landing_beat_reg;
      release_data_reg   <= side_rdata[landing_line_reg[0]];
      release_be_reg     <= mask_rdata[`MHN_BE_W-1:0];
      release_poison_reg <= mask_rdata[`MHN_BE_W+:`MHN_POISON_W];
    end
  end

  // A head of a line with a held beat waits until the stage can take the
  // landing row, since it may be the last beat of that line.
  wire stage_free_next = !landing_valid_reg && (!release_valid_reg || release_go);

  assign head_blocked   = head_held && !stage_free_next;
  assign landing_valid  = landing_valid_reg;
  assign landing_line   = landing_line_reg;
  assign landing_beat   = landing_beat_reg;
  assign release_valid  = release_valid_reg;
  assign release_line   = release_line_reg;
  assign release_beat   = release_beat_reg;
  assign release_data   = release_data_reg;
  assign release_be     = release_be_reg;
  assign release_poison = release_poison_reg;

endmodule
