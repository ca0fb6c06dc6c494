// Answer record of the snoop jobs and its RSP and DAT read ports.

`include "mhn_defs.vh"
`include "mhn_se_job.vh"

module mhn_se_job_read (
    input  wire                                                clk,
    // new job
    input  wire                                                trk_snp_valid,
    input  wire [                              `MHN_TRK_W-1:0] trk_snp_trk,
    input  wire [                           `MHN_SNP_OP_W-1:0] trk_snp_opcode,
    input  wire [                             `MHN_LINE_W-1:0] trk_snp_addr,
    input  wire                                                trk_snp_dndp,
    input  wire                                                trk_snp_owner_valid,
    input  wire [                            `MHN_CSLOT_W-1:0] trk_snp_owner,
    input  wire                                                trk_snp_stash,
    input  wire [                            `MHN_CSLOT_W-1:0] trk_snp_stash_slot,
    input  wire [                           `MHN_SNP_OP_W-1:0] trk_snp_stash_opcode,
    input  wire                                                issue_unique_owner,
    // job state
    input  wire [                              `MHN_TRK_N-1:0] active_flat,
    input  wire [                              `MHN_TRK_N-1:0] fwd_flat,
    input  wire [                              `MHN_TRK_N-1:0] accepted_flat,
    input  wire [`MHN_TRK_N*`MHN_CSLOT_N*`MHN_SE_TARGET_W-1:0] target_table,
    // RSP port
    input  wire [                              `MHN_TRK_W-1:0] rsp_trk,
    input  wire [                            `MHN_CSLOT_N-1:0] rsp_slot_bit,
    output wire                                                rsp_active,
    output wire                                                rsp_fwd_job,
    output wire                                                rsp_sent,
    output wire                                                rsp_waiting,
    output wire                                                rsp_half,
    output wire                                                rsp_is_owner,
    output wire                                                rsp_in_presence,
    output wire                                                rsp_dndp,
    output wire [                               `MHN_SC_W-1:0] rsp_plain_class,
    output wire [                               `MHN_SC_W-1:0] rsp_stash_class,
    output wire                                                rsp_stash_here,
    output wire                                                rsp_unique_here,
    output wire [                             `MHN_LINE_W-1:0] rsp_addr,
    // DAT port
    input  wire [                              `MHN_TRK_W-1:0] dat_trk,
    input  wire [                            `MHN_CSLOT_N-1:0] dat_slot_bit,
    input  wire                                                dat_first_ok,
    input  wire [                           `MHN_DAT_OP_W-1:0] dat_opcode,
    input  wire [                               `MHN_ST_W-1:0] dat_resp,
    input  wire [                               `MHN_ST_W-1:0] dat_fwd_state,
    input  wire                                                dat_beat,
    output wire                                                dat_active,
    output wire                                                dat_fwd_job,
    output wire                                                dat_sent,
    output wire                                                dat_waiting,
    output wire                                                dat_half,
    output wire                                                dat_is_owner,
    output wire                                                dat_in_presence,
    output wire                                                dat_dndp,
    output wire                                                dat_accepted,
    output wire                                                dat_same_header,
    output wire [                               `MHN_SC_W-1:0] dat_plain_class,
    output wire [                               `MHN_SC_W-1:0] dat_stash_class,
    output wire                                                dat_stash_here,
    output wire                                                dat_unique_here,
    output wire [                             `MHN_LINE_W-1:0] dat_addr,
    output wire [                           `MHN_DAT_OP_W-1:0] dat_first_opcode,
    output wire                                                dat_first_dirty,
    output wire [                               `MHN_ST_W-1:0] dat_first_fwd
);

  localparam integer TRK_N = `MHN_TRK_N;
  localparam integer TRK_W = `MHN_TRK_W;
  localparam integer CS_N = `MHN_CSLOT_N;
  localparam integer CS_W = `MHN_CSLOT_W;
  localparam integer SC_W = `MHN_SC_W;
  localparam integer LINE_W = `MHN_LINE_W;
  localparam integer DOP_W = `MHN_DAT_OP_W;
  localparam integer ST_W = `MHN_ST_W;
  localparam integer HEAD_W = DOP_W + 2 * ST_W;
  localparam integer ROW_W = CS_N * `MHN_SE_TARGET_W;

  // answer record fields
  localparam integer ANSWER_W = LINE_W + 2 * SC_W + 2 * CS_W + 4;
  localparam integer ANSWER_PLAIN = 2 * SC_W + 2 * CS_W + 4;
  localparam integer ANSWER_STASH_CLASS = 2 * CS_W + 4;
  localparam integer ANSWER_STASH_SLOT = CS_W + 4;
  localparam integer ANSWER_OWNER = 4;
  localparam integer ANSWER_STASH = 3;
  localparam integer ANSWER_OWNER_VALID = 2;
  localparam integer ANSWER_UNIQUE = 1;
  localparam integer ANSWER_DNDP = 0;

  // target row fields, one bit per slot each
  localparam integer TARGET_SENT = 3;
  localparam integer TARGET_WAITING = 2;
  localparam integer TARGET_HALF = 1;
  localparam integer TARGET_PRESENCE = 0;

  integer idx1;
  integer idx2;

  // CLASS DECODE
  wire [SC_W-1:0] issue_class;
  wire [SC_W-1:0] issue_stash_class;

  mhn_se_class u_issue_class (
      .snp_opcode(trk_snp_opcode),
      .snp_class (issue_class)
  );

  mhn_se_class u_issue_stash_class (
      .snp_opcode(trk_snp_stash_opcode),
      .snp_class (issue_stash_class)
  );

  wire [ANSWER_W-1:0] issue_answer = {
    trk_snp_addr,
    issue_class,
    issue_stash_class,
    trk_snp_stash_slot,
    trk_snp_owner,
    trk_snp_stash,
    trk_snp_owner_valid,
    issue_unique_owner,
    trk_snp_dndp
  };

  // RECORD
  // Written only with a new job and qualified by the job's active bit, so
  // no reset. Both ports take their index from a queue head in the cycle
  // they read, so a RAM read a cycle ahead does not fit.
  reg [TRK_N*ANSWER_W-1:0] answer_reg;

  // First beat of the owner's data answer, qualified by accepted_flat.
  reg [TRK_N*(HEAD_W+1)-1:0] head_reg;

  reg [TRK_N-1:0] issue_select;
  reg [TRK_N-1:0] rsp_select;
  reg [TRK_N-1:0] dat_select;

  always @* begin
    for (idx1 = 0; idx1 < TRK_N; idx1 = idx1 + 1) begin
      issue_select[idx1] = trk_snp_valid && (trk_snp_trk == idx1[TRK_W-1:0]);
      rsp_select[idx1]   = (rsp_trk == idx1[TRK_W-1:0]);
      dat_select[idx1]   = (dat_trk == idx1[TRK_W-1:0]);
    end
  end

  wire [HEAD_W-1:0] dat_head = {dat_opcode, dat_resp, dat_fwd_state};

  always @(posedge clk) begin
    for (idx2 = 0; idx2 < TRK_N; idx2 = idx2 + 1) begin
      if (issue_select[idx2]) begin
        answer_reg[idx2*ANSWER_W+:ANSWER_W] <= issue_answer;
      end
      if (dat_first_ok && dat_select[idx2]) begin
        head_reg[idx2*(HEAD_W+1)+:(HEAD_W+1)] <= {dat_head, dat_beat};
      end
    end
  end

  // RSP PORT
  wire [ANSWER_W-1:0] rsp_record;
  wire [   ROW_W-1:0] rsp_row;

  mhn_se_table_read #(
      .WIDTH  (ANSWER_W),
      .INDEX_W(TRK_W)
  ) u_rsp_record (
      .table_flat(answer_reg),
      .index     (rsp_trk),
      .word      (rsp_record)
  );

  mhn_se_table_read #(
      .WIDTH  (ROW_W),
      .INDEX_W(TRK_W)
  ) u_rsp_row (
      .table_flat(target_table),
      .index     (rsp_trk),
      .word      (rsp_row)
  );

  // DAT PORT
  wire [ANSWER_W-1:0] dat_record;
  wire [   ROW_W-1:0] dat_row;
  wire [    HEAD_W:0] dat_head_read;

  mhn_se_table_read #(
      .WIDTH  (ANSWER_W),
      .INDEX_W(TRK_W)
  ) u_dat_record (
      .table_flat(answer_reg),
      .index     (dat_trk),
      .word      (dat_record)
  );

  mhn_se_table_read #(
      .WIDTH  (ROW_W),
      .INDEX_W(TRK_W)
  ) u_dat_row (
      .table_flat(target_table),
      .index     (dat_trk),
      .word      (dat_row)
  );

  mhn_se_table_read #(
      .WIDTH  (HEAD_W + 1),
      .INDEX_W(TRK_W)
  ) u_dat_head (
      .table_flat(head_reg),
      .index     (dat_trk),
      .word      (dat_head_read)
  );

  // PER-TARGET CLASS
  // A job may carry one stash target beside its other targets. That target
  // gets the stash class and DoNotDataPull 0. Under ReadOnceMakeInvalid the
  // owner was sent SnpUnique. The check picks the class from these compares.
  // The source comes one-hot from its lookup and is the late input, so the
  // owner and stash slots read from the record are decoded instead and every
  // compare and row select is an AND-OR with the source.
  wire [CS_N-1:0] one = {{(CS_N - 1) {1'b0}}, 1'b1};

  wire [CS_N-1:0] rsp_sent_row = rsp_row[TARGET_SENT*CS_N+:CS_N];
  wire [CS_N-1:0] rsp_waiting_row = rsp_row[TARGET_WAITING*CS_N+:CS_N];
  wire [CS_N-1:0] rsp_half_row = rsp_row[TARGET_HALF*CS_N+:CS_N];
  wire [CS_N-1:0] rsp_in_presence_row = rsp_row[TARGET_PRESENCE*CS_N+:CS_N];

  wire [CS_N-1:0] rsp_owner_bit = one << rsp_record[ANSWER_OWNER+:CS_W];
  wire [CS_N-1:0] rsp_stash_bit = one << rsp_record[ANSWER_STASH_SLOT+:CS_W];
  wire rsp_stash = rsp_record[ANSWER_STASH] && |(rsp_stash_bit & rsp_slot_bit);
  wire rsp_owner_here = |(rsp_owner_bit & rsp_slot_bit);
  wire rsp_unique = rsp_record[ANSWER_UNIQUE] && rsp_owner_here;

  wire [CS_N-1:0] dat_sent_row = dat_row[TARGET_SENT*CS_N+:CS_N];
  wire [CS_N-1:0] dat_waiting_row = dat_row[TARGET_WAITING*CS_N+:CS_N];
  wire [CS_N-1:0] dat_half_row = dat_row[TARGET_HALF*CS_N+:CS_N];
  wire [CS_N-1:0] dat_in_presence_row = dat_row[TARGET_PRESENCE*CS_N+:CS_N];

  wire [CS_N-1:0] dat_owner_bit = one << dat_record[ANSWER_OWNER+:CS_W];
  wire [CS_N-1:0] dat_stash_bit = one << dat_record[ANSWER_STASH_SLOT+:CS_W];
  wire dat_stash = dat_record[ANSWER_STASH] && |(dat_stash_bit & dat_slot_bit);
  wire dat_owner_here = |(dat_owner_bit & dat_slot_bit);
  wire dat_unique = dat_record[ANSWER_UNIQUE] && dat_owner_here;

  // READ PORTS
  assign rsp_active = |(active_flat & rsp_select);
  assign rsp_fwd_job = |(fwd_flat & rsp_select);
  assign rsp_sent = |(rsp_sent_row & rsp_slot_bit);
  assign rsp_waiting = |(rsp_waiting_row & rsp_slot_bit);
  assign rsp_half = |(rsp_half_row & rsp_slot_bit);
  assign rsp_in_presence = |(rsp_in_presence_row & rsp_slot_bit);
  assign rsp_is_owner = rsp_record[ANSWER_OWNER_VALID] && rsp_owner_here;
  assign rsp_dndp = rsp_record[ANSWER_DNDP] && !rsp_stash;
  assign rsp_plain_class = rsp_record[ANSWER_PLAIN-1-:SC_W];
  assign rsp_stash_class = rsp_record[ANSWER_STASH_CLASS+:SC_W];
  assign rsp_stash_here = rsp_stash;
  assign rsp_unique_here = rsp_unique;
  assign rsp_addr = rsp_record[ANSWER_W-1-:LINE_W];

  assign dat_active = |(active_flat & dat_select);
  assign dat_fwd_job = |(fwd_flat & dat_select);
  assign dat_sent = |(dat_sent_row & dat_slot_bit);
  assign dat_waiting = |(dat_waiting_row & dat_slot_bit);
  assign dat_half = |(dat_half_row & dat_slot_bit);
  assign dat_in_presence = |(dat_in_presence_row & dat_slot_bit);
  assign dat_is_owner = dat_record[ANSWER_OWNER_VALID] && dat_owner_here;
  assign dat_dndp = dat_record[ANSWER_DNDP] && !dat_stash;
  assign dat_accepted = |(accepted_flat & dat_select);
  assign dat_plain_class = dat_record[ANSWER_PLAIN-1-:SC_W];
  assign dat_stash_class = dat_record[ANSWER_STASH_CLASS+:SC_W];
  assign dat_stash_here = dat_stash;
  assign dat_unique_here = dat_unique;
  assign dat_addr = dat_record[ANSWER_W-1-:LINE_W];

  // The second beat must repeat the first beat's Opcode, Resp and FwdState
  // and carry the other DataID.
  wire [HEAD_W-1:0] dat_first_head = dat_head_read[HEAD_W:1];
  assign dat_same_header = (dat_head == dat_first_head) && (dat_beat != dat_head_read[0]);
  assign dat_first_opcode = dat_first_head[HEAD_W-1-:DOP_W];
  assign dat_first_dirty = dat_first_head[2*ST_W-1];  // Resp bit 2, PassDirty
  assign dat_first_fwd = dat_first_head[0+:ST_W];

endmodule
