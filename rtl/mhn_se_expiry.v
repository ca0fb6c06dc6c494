// Snoop timer port of the job table: the head's job state, read a cycle ahead.

`include "mhn_defs.vh"

module mhn_se_expiry #(
    parameter integer SEQ_W = 13
) (
    input  wire                               clk,
    input  wire                               rst_n,
    input  wire [           `MHN_CSLOT_N-1:0] quarantined,
    // new job
    input  wire                               trk_snp_valid,
    input  wire [             `MHN_TRK_W-1:0] trk_snp_trk,
    input  wire [          `MHN_REQ_OP_W-1:0] trk_snp_req_opcode,
    input  wire [             `MHN_TXN_W-1:0] trk_snp_req_txn,
    input  wire [            `MHN_LINE_W-1:0] trk_snp_addr,
    input  wire [                  SEQ_W-1:0] issue_seq,
    // job state
    input  wire [             `MHN_TRK_N-1:0] active_flat,
    input  wire [             `MHN_TRK_N-1:0] fwd_flat,
    input  wire [`MHN_TRK_N*`MHN_CSLOT_N-1:0] waiting_flat,
    // answers that end a wait in this cycle
    input  wire                               rsp_answer,
    input  wire [             `MHN_TRK_W-1:0] rsp_trk,
    input  wire [           `MHN_CSLOT_W-1:0] rsp_slot,
    input  wire                               dat_finish,
    input  wire [             `MHN_TRK_W-1:0] dat_trk,
    input  wire [           `MHN_CSLOT_W-1:0] dat_slot,
    input  wire                               timer_fire,
    // timer head, now and in the next cycle
    input  wire [             `MHN_TRK_W-1:0] timer_trk,
    input  wire [           `MHN_CSLOT_W-1:0] timer_slot,
    input  wire [             `MHN_TRK_W-1:0] timer_next_trk,
    input  wire [           `MHN_CSLOT_W-1:0] timer_next_slot,
    input  wire [                  SEQ_W-1:0] timer_next_seq,
    output wire                               timer_active,
    output wire                               timer_fwd_job,
    output wire                               timer_waiting,
    output wire                               timer_current,
    output wire [          `MHN_REQ_OP_W-1:0] timer_req_opcode,
    output wire [             `MHN_TXN_W-1:0] timer_req_txn,
    output wire [            `MHN_LINE_W-1:0] timer_addr
);

  localparam integer TRK_N = `MHN_TRK_N;
  localparam integer TRK_W = `MHN_TRK_W;
  localparam integer CS_N = `MHN_CSLOT_N;
  localparam integer CS_W = `MHN_CSLOT_W;
  localparam integer TXN_W = `MHN_TXN_W;
  localparam integer LINE_W = `MHN_LINE_W;
  localparam integer RQOP_W = `MHN_REQ_OP_W;
  localparam integer TIMER_W = RQOP_W + TXN_W + LINE_W;
  localparam integer RAM_W = 64;

  integer idx1;

  // ISSUE SEQUENCE
  // The timer's sequence number at issue, written only with a new job and
  // qualified by its active bit, so no reset.
  reg [TRK_N*SEQ_W-1:0] seq_reg;

  always @(posedge clk) begin
    for (idx1 = 0; idx1 < TRK_N; idx1 = idx1 + 1) begin
      if (trk_snp_valid && (trk_snp_trk == idx1[TRK_W-1:0])) begin
        seq_reg[idx1*SEQ_W+:SEQ_W] <= issue_seq;
      end
    end
  end

  // NEXT HEAD READ
  // The job state of the next cycle's head is read from this cycle's
  // registers, so the expiry decision starts from flops. What this cycle
  // changes in that job is caught by the compares below.
  wire [SEQ_W-1:0] next_issue_seq;
  wire [ CS_N-1:0] next_waiting_row;
  wire             next_active;
  wire             next_fwd;

  mhn_se_table_read #(
      .WIDTH  (SEQ_W),
      .INDEX_W(TRK_W)
  ) u_next_seq (
      .table_flat(seq_reg),
      .index     (timer_next_trk),
      .word      (next_issue_seq)
  );

  mhn_se_table_read #(
      .WIDTH  (CS_N),
      .INDEX_W(TRK_W)
  ) u_next_waiting (
      .table_flat(waiting_flat),
      .index     (timer_next_trk),
      .word      (next_waiting_row)
  );

  mhn_se_table_read #(
      .WIDTH  (1),
      .INDEX_W(TRK_W)
  ) u_next_active (
      .table_flat(active_flat),
      .index     (timer_next_trk),
      .word      (next_active)
  );

  mhn_se_table_read #(
      .WIDTH  (1),
      .INDEX_W(TRK_W)
  ) u_next_fwd (
      .table_flat(fwd_flat),
      .index     (timer_next_trk),
      .word      (next_fwd)
  );

  // An entry from before the job was issued has a negative age and is stale.
  wire [SEQ_W-1:0] next_seq_age = timer_next_seq - next_issue_seq;

  reg              head_current_reg;
  reg              head_waiting_reg;
  reg              head_active_reg;
  reg              head_fwd_reg;

  always @(posedge clk) begin
    head_current_reg <= !next_seq_age[SEQ_W-1];
    head_waiting_reg <= next_waiting_row[timer_next_slot];
    head_active_reg  <= next_active;
    head_fwd_reg     <= next_fwd;
  end

  // CHANGES OF THIS CYCLE
  reg             issue_reg;
  reg [TRK_W-1:0] issue_trk_reg;
  reg             rsp_end_reg;
  reg [TRK_W-1:0] rsp_trk_reg;
  reg [ CS_W-1:0] rsp_slot_reg;
  reg             dat_end_reg;
  reg [TRK_W-1:0] dat_trk_reg;
  reg [ CS_W-1:0] dat_slot_reg;
  reg             fire_reg;
  reg [TRK_W-1:0] fire_trk_reg;
  reg [ CS_W-1:0] fire_slot_reg;
  reg [ CS_N-1:0] quarantined_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      issue_reg       <= 1'b0;
      rsp_end_reg     <= 1'b0;
      dat_end_reg     <= 1'b0;
      fire_reg        <= 1'b0;
      quarantined_reg <= {CS_N{1'b0}};
    end else begin
      issue_reg       <= trk_snp_valid;
      rsp_end_reg     <= rsp_answer;
      dat_end_reg     <= dat_finish;
      fire_reg        <= timer_fire;
      quarantined_reg <= quarantined;
    end
  end

  always @(posedge clk) begin
    issue_trk_reg <= trk_snp_trk;
    rsp_trk_reg   <= rsp_trk;
    rsp_slot_reg  <= rsp_slot;
    dat_trk_reg   <= dat_trk;
    dat_slot_reg  <= dat_slot;
    fire_trk_reg  <= timer_trk;
    fire_slot_reg <= timer_slot;
  end

  // HEAD STATE
  // A new job for the head's index turns the head stale. An answer, a
  // timeout or a quarantine of the head's target in the cycle before ended
  // its wait, except that a quarantine leaves a forwarding snoop open.
  wire reissued = issue_reg && (issue_trk_reg == timer_trk);
  wire rsp_ended = rsp_end_reg && (rsp_trk_reg == timer_trk) && (rsp_slot_reg == timer_slot);
  wire dat_ended = dat_end_reg && (dat_trk_reg == timer_trk) && (dat_slot_reg == timer_slot);
  wire fire_ended = fire_reg && (fire_trk_reg == timer_trk) && (fire_slot_reg == timer_slot);
  wire quar_ended = quarantined_reg[timer_slot] && !head_fwd_reg;

  assign timer_current = head_current_reg && !reissued;
  assign timer_active = head_active_reg;
  assign timer_fwd_job = head_fwd_reg;
  assign timer_waiting = head_waiting_reg && !rsp_ended && !dat_ended && !fire_ended && !quar_ended;

  // FAULT RECORD
  // Read from a RAM at the next head's index. A head that is not stale was
  // pushed at least two cycles after its job was written, so the RAM read
  // never meets that write.
  /* verilator lint_off UNUSEDSIGNAL */  // the RAM word is wider than the record
  wire [  RAM_W-1:0] timer_word;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [TIMER_W-1:0] issue_timer = {trk_snp_req_opcode, trk_snp_req_txn, trk_snp_addr};

  mhn_ram_128x64_1r1w u_timer_record (
      .clk    (clk),
      .rd_en  (1'b1),
      .rd_addr(timer_next_trk),
      .rd_data(timer_word),
      .wr_en  (trk_snp_valid),
      .wr_addr(trk_snp_trk),
      .wr_data({{(RAM_W - TIMER_W) {1'b0}}, issue_timer})
  );

  assign timer_req_opcode = timer_word[TIMER_W-1-:RQOP_W];
  assign timer_req_txn = timer_word[LINE_W+:TXN_W];
  assign timer_addr = timer_word[0+:LINE_W];

endmodule
