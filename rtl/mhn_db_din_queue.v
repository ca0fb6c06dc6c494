// DAT input queue of the data buffer, with its link credits and per-flit age counters.

`include "mhn_defs.vh"

module mhn_db_din_queue (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  sf_init_done,
    // DAT in
    input  wire                  s_dat_flitv,
    input  wire [`MHN_DAT_W-1:0] s_dat_flit,
    output wire                  s_dat_lcrdv,
    // queue head
    output wire                  head_valid,
    output wire [`MHN_DAT_W-1:0] head_flit,
    output wire [   `MHN_TO_W:0] head_age,
    output wire [   `MHN_TO_W:0] behind_age,    // flit behind the head, zero if none
    input  wire                  pop
);

  localparam integer DINQ_N = `MHN_DAT_IN_CRD;
  localparam integer DINQ_W = $clog2(`MHN_DAT_IN_CRD);
  localparam integer AGE_W = `MHN_TO_W + 1;
  localparam [AGE_W-1:0] AGE_FRESH = {{(AGE_W - 1) {1'b0}}, 1'b1};
  localparam [AGE_W-1:0] AGE_MAX = {1'b1, {(AGE_W - 1) {1'b0}}};

  // QUEUE AND CREDITS
  reg [`MHN_DAT_W-1:0] dinq_reg[0:DINQ_N-1];
  wire [DINQ_W-1:0] dinq_rd_ptr;
  wire [DINQ_W-1:0] dinq_wr_ptr;
  wire [DINQ_W:0] dinq_count;
  wire dinq_empty;
  wire dinq_full;
  reg [DINQ_W:0] din_crd_owed_reg;  // free slots not yet granted
  reg lcrdv_reg;

  wire dinq_push = s_dat_flitv && !dinq_full;
  wire crd_grant = sf_init_done && (din_crd_owed_reg != {(DINQ_W + 1) {1'b0}});

  mhn_fifo_control #(
      .DEPTH (DINQ_N),
      .PTR_W (DINQ_W),
      .PUSH_W(1)
  ) u_control (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_count(dinq_push),
      .pop       (pop),
      .write_ptr (dinq_wr_ptr),
      .read_ptr  (dinq_rd_ptr),
      .count     (dinq_count),
      .empty     (dinq_empty),
      .full      (dinq_full)
  );

  always @(posedge clk) begin
    if (dinq_push) begin
      dinq_reg[dinq_wr_ptr] <= s_dat_flit;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      din_crd_owed_reg <= DINQ_N[DINQ_W:0];
      lcrdv_reg        <= 1'b0;
    end else begin
      if (crd_grant && !pop) begin
        din_crd_owed_reg <= din_crd_owed_reg - 1'b1;
      end else if (pop && !crd_grant) begin
        din_crd_owed_reg <= din_crd_owed_reg + 1'b1;
      end
      lcrdv_reg <= crd_grant;
    end
  end

  // AGE COUNTERS
  // A slot holds the cycles since its flit was valid at the port, one in the
  // cycle after, and saturates at 2**MHN_TO_W. Counters of empty slots run
  // too; a push restarts them. head_age_reg repeats the count of the slot
  // that will be the head, so the age leaves from a flop. behind_age_reg does
  // the same for the flit behind it and is zero while there is none, which
  // is one less than the age of a flit pushed into an empty place behind the
  // head. The tracker uses it to judge its write data waits a cycle ahead.
  reg [AGE_W-1:0] age_reg[0:DINQ_N-1];
  reg [AGE_W-1:0] age_next[0:DINQ_N-1];
  reg [AGE_W-1:0] head_age_reg;
  reg [AGE_W-1:0] behind_age_reg;
  wire [DINQ_W-1:0] dinq_rd_ptr_after = dinq_rd_ptr + 1'b1;
  wire [DINQ_W-1:0] dinq_rd_ptr_second = dinq_rd_ptr + 2'd2;
  wire [DINQ_W:0] dinq_count_next = dinq_count + {{DINQ_W{1'b0}}, dinq_push} - {{DINQ_W{1'b0}}, pop};
  wire behind_next = (dinq_count_next > {{(DINQ_W - 1) {1'b0}}, 2'd1});

  integer s;
  always @(*) begin
    for (s = 0; s < DINQ_N; s = s + 1) begin
      if (dinq_push && (dinq_wr_ptr == s[DINQ_W-1:0])) begin
        age_next[s] = AGE_FRESH;
      end else if (age_reg[s] != AGE_MAX) begin
        age_next[s] = age_reg[s] + 1'b1;
      end else begin
        age_next[s] = age_reg[s];
      end
    end
  end

  integer t;
  always @(posedge clk) begin
    for (t = 0; t < DINQ_N; t = t + 1) begin
      age_reg[t] <= age_next[t];
    end
    head_age_reg <= pop ? age_next[dinq_rd_ptr_after] : age_next[dinq_rd_ptr];
    if (!rst_n || !behind_next) begin
      behind_age_reg <= {AGE_W{1'b0}};
    end else begin
      behind_age_reg <= pop ? age_next[dinq_rd_ptr_second] : age_next[dinq_rd_ptr_after];
    end
  end

  assign s_dat_lcrdv = lcrdv_reg;
  assign head_valid  = !dinq_empty;
  assign head_flit   = dinq_reg[dinq_rd_ptr];
  assign head_age    = head_age_reg;
  assign behind_age  = behind_age_reg;

endmodule
