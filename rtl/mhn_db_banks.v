// Data buffer banks: port selection of the scheduled users, merge writes and the four row macros.

`include "mhn_defs.vh"

module mhn_db_banks (
    input  wire                     clk,
    input  wire                     rst_n,
    // held beat release
    input  wire                     release_wr,
    input  wire                     release_rmw,
    input  wire [     `MHN_TRK_W:0] release_row,
    input  wire [  `MHN_DATA_W-1:0] release_data,
    input  wire [    `MHN_BE_W-1:0] release_mask,
    // fill into an empty row
    input  wire                     fill_to_bank,
    input  wire [     `MHN_TRK_W:0] fs_row,
    input  wire [  `MHN_DATA_W-1:0] fs_data,
    // parked row merge
    input  wire                     store_merge,
    input  wire [     `MHN_TRK_W:0] store_pick_row,
    input  wire [    `MHN_BE_W-1:0] store_pick_mask,
    input  wire [  `MHN_DATA_W-1:0] store_rdata,
    // DAT input
    input  wire                     din_show,
    input  wire                     din_wr,
    input  wire                     din_rmw,
    input  wire [     `MHN_TRK_W:0] dh_row,
    input  wire [  `MHN_DATA_W-1:0] din_data,
    input  wire [    `MHN_BE_W-1:0] din_mask,
    // reads
    input  wire                     ds_go,
    input  wire [     `MHN_TRK_W:0] ds_row,
    input  wire                     mi_go,
    input  wire [     `MHN_TRK_W:0] mi_row,
    input  wire                     at_go,
    input  wire [     `MHN_TRK_W:0] at_row,
    // ALU write
    input  wire                     bwr_go,
    input  wire                     bwr_wr,
    input  wire                     bwr_rmw,
    input  wire [     `MHN_TRK_W:0] bwr_row,
    input  wire [  `MHN_DATA_W-1:0] bwr_data,
    input  wire [    `MHN_BE_W-1:0] bwr_mask,
    // copy read and write
    input  wire                     cp_rd_go,
    input  wire [     `MHN_TRK_W:0] cpr_row,
    input  wire                     cp_wr_go,
    input  wire                     cpw_wr,
    input  wire                     cpw_rmw,
    input  wire [     `MHN_TRK_W:0] cpw_row,
    input  wire [  `MHN_DATA_W-1:0] cpw_data,
    input  wire [    `MHN_BE_W-1:0] cpw_mask,
    // bank state and read data
    output wire [              3:0] mw_valid,
    output wire [4*`MHN_DATA_W-1:0] bank_rdata
);

  localparam integer BANK_N = 4;
  localparam integer BANK_W = 2;
  localparam integer ROW_W = `MHN_TRK_W + 1;
  localparam integer BROW_W = ROW_W - BANK_W;

  // A row index is {line, beat}, so its two low bits are the bank {line[0], beat}
  // and the rest is the row address inside the bank.

  // enabled bytes from the new beat, the others from the row read
  function automatic [`MHN_DATA_W-1:0] byte_merge;
    input [`MHN_DATA_W-1:0] old_data;
    input [`MHN_DATA_W-1:0] new_data;
    input [`MHN_BE_W-1:0] mask;
    integer y;
    begin
      for (y = 0; y < `MHN_BE_W; y = y + 1) begin
        byte_merge[8*y+:8] = mask[y] ? new_data[8*y+:8] : old_data[8*y+:8];
      end
    end
  endfunction

  // MERGE WRITES
  // A write that must keep valid bytes it does not cover reads its row first and writes the
  // merged row in the next cycle. The merge write takes its bank before anything else.
  reg [BANK_N-1:0] mw_valid_reg;
  reg [BANK_N-1:0] mw_from_store_reg;
  reg [BROW_W-1:0] mw_addr_reg[0:BANK_N-1];
  reg [`MHN_DATA_W-1:0] mw_data_reg[0:BANK_N-1];
  reg [`MHN_BE_W-1:0] mw_mask_reg[0:BANK_N-1];

  wire [`MHN_DATA_W-1:0] ram_rdata[0:BANK_N-1];

  // RAM PORTS
  // A write that keeps no valid byte outside its mask goes straight in. The bytes it does not
  // enable are invalid, so their contents do not matter.
  reg [BANK_N-1:0] ram_en;
  reg [BANK_N-1:0] ram_we;
  reg [BANK_N-1:0] rmw_issue;
  reg [BROW_W-1:0] ram_addr[0:BANK_N-1];
  reg [`MHN_DATA_W-1:0] ram_wdata[0:BANK_N-1];
  reg [`MHN_BE_W-1:0] ram_mask[0:BANK_N-1];
  integer b;

  always @(*) begin
    for (b = 0; b < BANK_N; b = b + 1) begin
      ram_en[b]    = 1'b0;
      ram_we[b]    = 1'b0;
      rmw_issue[b] = 1'b0;
      ram_addr[b]  = {BROW_W{1'b0}};
      ram_wdata[b] = {`MHN_DATA_W{1'b0}};
      ram_mask[b]  = {`MHN_BE_W{1'b0}};
      if (mw_valid_reg[b]) begin
        ram_en[b] = 1'b1;
        ram_we[b] = 1'b1;
        ram_addr[b] = mw_addr_reg[b];
        ram_wdata[b] = byte_merge(ram_rdata[b], mw_from_store_reg[b] ? store_rdata : mw_data_reg[b],
                                  mw_mask_reg[b]);
      end else if (release_wr && (release_row[BANK_W-1:0] == b[BANK_W-1:0])) begin
        ram_en[b]    = 1'b1;
        ram_we[b]    = !release_rmw;
        rmw_issue[b] = release_rmw;
        ram_addr[b]  = release_row[ROW_W-1:BANK_W];
        ram_wdata[b] = release_data;
        ram_mask[b]  = release_mask;
      end else if (fill_to_bank && (fs_row[BANK_W-1:0] == b[BANK_W-1:0])) begin
        ram_en[b]    = 1'b1;
        ram_we[b]    = 1'b1;
        ram_addr[b]  = fs_row[ROW_W-1:BANK_W];
        ram_wdata[b] = fs_data;
      end else if (store_merge && (store_pick_row[BANK_W-1:0] == b[BANK_W-1:0])) begin
        ram_en[b]    = 1'b1;
        rmw_issue[b] = 1'b1;
        ram_addr[b]  = store_pick_row[ROW_W-1:BANK_W];
        ram_mask[b]  = store_pick_mask;
      end else if (din_show && (dh_row[BANK_W-1:0] == b[BANK_W-1:0])) begin
        ram_en[b]    = din_wr;
        ram_we[b]    = !din_rmw;
        rmw_issue[b] = din_rmw;
        ram_addr[b]  = dh_row[ROW_W-1:BANK_W];
        ram_wdata[b] = din_data;
        ram_mask[b]  = din_mask;
      end else if (ds_go && (ds_row[BANK_W-1:0] == b[BANK_W-1:0])) begin
        ram_en[b]   = 1'b1;
        ram_addr[b] = ds_row[ROW_W-1:BANK_W];
      end else if (mi_go && (mi_row[BANK_W-1:0] == b[BANK_W-1:0])) begin
        ram_en[b]   = 1'b1;
        ram_addr[b] = mi_row[ROW_W-1:BANK_W];
      end else if (at_go && (at_row[BANK_W-1:0] == b[BANK_W-1:0])) begin
        ram_en[b]   = 1'b1;
        ram_addr[b] = at_row[ROW_W-1:BANK_W];
      end else if (bwr_go && (bwr_row[BANK_W-1:0] == b[BANK_W-1:0])) begin
        ram_en[b]    = bwr_wr;
        ram_we[b]    = !bwr_rmw;
        rmw_issue[b] = bwr_rmw;
        ram_addr[b]  = bwr_row[ROW_W-1:BANK_W];
        ram_wdata[b] = bwr_data;
        ram_mask[b]  = bwr_mask;
      end else if (cp_rd_go && (cpr_row[BANK_W-1:0] == b[BANK_W-1:0])) begin
        ram_en[b]   = 1'b1;
        ram_addr[b] = cpr_row[ROW_W-1:BANK_W];
      end else if (cp_wr_go && (cpw_row[BANK_W-1:0] == b[BANK_W-1:0])) begin
        ram_en[b]    = cpw_wr;
        ram_we[b]    = !cpw_rmw;
        rmw_issue[b] = cpw_rmw;
        ram_addr[b]  = cpw_row[ROW_W-1:BANK_W];
        ram_wdata[b] = cpw_data;
        ram_mask[b]  = cpw_mask;
      end
    end
  end

  // BANK RAMS
  genvar g;
  generate
    for (g = 0; g < BANK_N; g = g + 1) begin : g_bank
      mhn_ram_64x256 u_ram (
          .clk  (clk),
          .en   (ram_en[g]),
          .we   (ram_we[g]),
          .addr (ram_addr[g]),
          .wdata(ram_wdata[g]),
          .rdata(ram_rdata[g])
      );

      assign bank_rdata[g*`MHN_DATA_W+:`MHN_DATA_W] = ram_rdata[g];
    end
  endgenerate

  // MERGE WRITE REGISTERS
  integer m;
  always @(posedge clk) begin
    if (!rst_n) begin
      mw_valid_reg <= {BANK_N{1'b0}};
    end else begin
      mw_valid_reg <= rmw_issue;
    end
  end

  always @(posedge clk) begin
    for (m = 0; m < BANK_N; m = m + 1) begin
      if (rmw_issue[m]) begin
        mw_from_store_reg[m] <= store_merge && (store_pick_row[BANK_W-1:0] == m[BANK_W-1:0]);
        mw_addr_reg[m] <= ram_addr[m];
        mw_data_reg[m] <= ram_wdata[m];
        mw_mask_reg[m] <= ram_mask[m];
      end
    end
  end

  assign mw_valid = mw_valid_reg;

endmodule
