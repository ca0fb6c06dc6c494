// Snoop engine fault records: classes, the two fault queues and their ports.

`include "mhn_defs.vh"

module mhn_se_faults (
    input  wire                               clk,
    input  wire                               rst_n,
    input  wire [`MHN_CSLOT_N*`MHN_NID_W-1:0] er_node_nid,
    // DAT answer
    input  wire                               dat_fault,
    input  wire                               dat_claim_pull,
    input  wire                               dat_unknown,
    input  wire                               dat_quar_flit,
    input  wire                               dat_dup,
    input  wire                               dat_dirty_claim,
    input  wire                               dat_in_job,
    input  wire [             `MHN_NID_W-1:0] dat_src,
    input  wire [             `MHN_TXN_W-1:0] dat_txn,
    input  wire [          `MHN_DAT_OP_W-1:0] dat_opcode,
    input  wire [            `MHN_LINE_W-1:0] dat_addr,
    input  wire [             `MHN_TRK_W-1:0] dat_trk,
    // RSP answer
    input  wire                               rsp_fault,
    input  wire                               rsp_claim_pull,
    input  wire                               rsp_wrong_lane,
    input  wire                               rsp_unknown,
    input  wire                               rsp_quar_flit,
    input  wire                               rsp_stray_pull,
    input  wire                               rsp_dup,
    input  wire                               rsp_claim,
    input  wire                               rsp_bad_pull,
    input  wire                               rsp_in_job,
    input  wire [             `MHN_NID_W-1:0] rsp_src,
    input  wire [             `MHN_TXN_W-1:0] rsp_txn,
    input  wire [          `MHN_RSP_OP_W-1:0] rsp_opcode,
    input  wire [            `MHN_LINE_W-1:0] rsp_addr,
    input  wire [             `MHN_TRK_W-1:0] rsp_trk,
    // snoop timeout
    input  wire                               timer_fire,
    input  wire [           `MHN_CSLOT_W-1:0] timer_slot,
    input  wire [             `MHN_TXN_W-1:0] timer_req_txn,
    input  wire [          `MHN_REQ_OP_W-1:0] timer_req_opcode,
    input  wire [            `MHN_LINE_W-1:0] timer_addr,
    input  wire [             `MHN_TRK_W-1:0] timer_trk,
    // fault ports
    output wire                               fault_room,
    output wire                               se_flt_valid,
    output wire [             `MHN_FLT_W-1:0] se_flt,
    output wire                               se_flt2_valid,
    output wire [             `MHN_FLT_W-1:0] se_flt2
);

  // FAULT CLASSES
  // One record per flit. A DataPull that is ignored is logged only when the
  // rest of the answer is in its set.
  reg [`MHN_FC_W-1:0] dat_class;
  reg [`MHN_FC_W-1:0] rsp_class;

  always @* begin
    dat_class = `MHN_FC_BAD_DATAPULL;
    if (dat_unknown) begin
      dat_class = `MHN_FC_UNKNOWN_SRC;
    end else if (dat_quar_flit) begin
      dat_class = `MHN_FC_QUARANTINED;
    end else if (dat_dup) begin
      dat_class = `MHN_FC_DUP_SNPRESP;
    end else if (dat_dirty_claim) begin
      dat_class = `MHN_FC_DIRTY_CLAIM;
    end
    rsp_class = `MHN_FC_UNEXP_RSP;
    if (rsp_wrong_lane) begin
      rsp_class = `MHN_FC_WRONG_LANE;
    end else if (rsp_unknown) begin
      rsp_class = `MHN_FC_UNKNOWN_SRC;
    end else if (rsp_quar_flit) begin
      rsp_class = `MHN_FC_QUARANTINED;
    end else if (rsp_stray_pull) begin
      rsp_class = `MHN_FC_BAD_DATAPULL;
    end else if (rsp_dup) begin
      rsp_class = `MHN_FC_DUP_SNPRESP;
    end else if (rsp_claim) begin
      rsp_class = `MHN_FC_DIRTY_CLAIM;
    end else if (rsp_bad_pull) begin
      rsp_class = `MHN_FC_BAD_DATAPULL;
    end
  end

  // FAULT RECORDS
  // A record names the tracker entry when the flit came from one of its
  // snoop targets. An answer outside its set that also carries a DataPull it
  // may not carry leaves a second record, BAD_DATAPULL, on the second port.
  reg [`MHN_FLT_W-1:0] dat_record;
  reg [`MHN_FLT_W-1:0] rsp_record;
  reg [`MHN_FLT_W-1:0] timer_record;
  reg [`MHN_FLT_W-1:0] dat_pull_record;
  reg [`MHN_FLT_W-1:0] rsp_pull_record;

  always @* begin
    dat_record                  = {`MHN_FLT_W{1'b0}};
    dat_record[`MHN_FLT_CLASS]  = dat_class;
    dat_record[`MHN_FLT_NID]    = dat_src;
    dat_record[`MHN_FLT_TXN]    = dat_txn;
    dat_record[`MHN_FLT_OPCODE] = {{(`MHN_REQ_OP_W - `MHN_DAT_OP_W) {1'b0}}, dat_opcode};
    dat_record[`MHN_FLT_TRKV]   = dat_in_job;
    if (dat_in_job) begin
      dat_record[`MHN_FLT_ADDR] = {dat_addr, 6'b0};
      dat_record[`MHN_FLT_TRK]  = dat_trk;
    end

    rsp_record                  = {`MHN_FLT_W{1'b0}};
    rsp_record[`MHN_FLT_CLASS]  = rsp_class;
    rsp_record[`MHN_FLT_NID]    = rsp_src;
    rsp_record[`MHN_FLT_TXN]    = rsp_txn;
    rsp_record[`MHN_FLT_OPCODE] = {{(`MHN_REQ_OP_W - `MHN_RSP_OP_W) {1'b0}}, rsp_opcode};
    rsp_record[`MHN_FLT_TRKV]   = rsp_in_job;
    if (rsp_in_job) begin
      rsp_record[`MHN_FLT_ADDR] = {rsp_addr, 6'b0};
      rsp_record[`MHN_FLT_TRK]  = rsp_trk;
    end

    timer_record                    = {`MHN_FLT_W{1'b0}};
    timer_record[`MHN_FLT_CLASS]    = `MHN_FC_SNP_TIMEOUT;
    timer_record[`MHN_FLT_NID]      = er_node_nid[timer_slot*`MHN_NID_W+:`MHN_NID_W];
    timer_record[`MHN_FLT_TXN]      = timer_req_txn;
    timer_record[`MHN_FLT_OPCODE]   = timer_req_opcode;
    timer_record[`MHN_FLT_ADDR]     = {timer_addr, 6'b0};
    timer_record[`MHN_FLT_TRK]      = timer_trk;
    timer_record[`MHN_FLT_TRKV]     = 1'b1;

    dat_pull_record                 = dat_record;
    dat_pull_record[`MHN_FLT_CLASS] = `MHN_FC_BAD_DATAPULL;
    rsp_pull_record                 = rsp_record;
    rsp_pull_record[`MHN_FLT_CLASS] = `MHN_FC_BAD_DATAPULL;
  end

  // FAULT QUEUES
  // Each fault port takes one record a cycle. DAT cannot wait, so it always
  // writes, while RSP and the timer run only while three places are free.
  // A record then waits at most eight cycles in the queue. Without snoop data
  // faults the RSP head is held at most two cycles per pop, so an RSP flit
  // (at most seven ahead of it) reaches se_flt within about 35 cycles of its
  // port cycle. Each faulty snoop data flit in that time adds a cycle, so a
  // node sending bad snoop data every cycle holds RSP back for as long as it
  // does. The bound checker flags a head held for 32 cycles. The second queue
  // is written only together with the first, so it never holds more.
  wire fault_head_valid;
  wire [`MHN_FLT_W-1:0] fault_head;
  wire fault_room_first;
  wire fault_room_second;
  wire second_head_valid;
  wire [`MHN_FLT_W-1:0] second_head;
  reg flt_valid_reg;
  reg [`MHN_FLT_W-1:0] flt_reg;
  reg flt2_valid_reg;
  reg [`MHN_FLT_W-1:0] flt2_reg;

  assign fault_room = fault_room_first && fault_room_second;

  mhn_se_fault_queue u_fault_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .wr_valid  ({timer_fire, rsp_fault, dat_fault}),
      .wr_rec    ({timer_record, rsp_record, dat_record}),
      .pop       (fault_head_valid),
      .head_valid(fault_head_valid),
      .head_rec  (fault_head),
      .room      (fault_room_first)
  );

  mhn_se_fault_queue u_second_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .wr_valid  ({1'b0, rsp_claim_pull, dat_claim_pull}),
      .wr_rec    ({rsp_pull_record, rsp_pull_record, dat_pull_record}),
      .pop       (second_head_valid),
      .head_valid(second_head_valid),
      .head_rec  (second_head),
      .room      (fault_room_second)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      flt_valid_reg  <= 1'b0;
      flt_reg        <= {`MHN_FLT_W{1'b0}};
      flt2_valid_reg <= 1'b0;
      flt2_reg       <= {`MHN_FLT_W{1'b0}};
    end else begin
      flt_valid_reg  <= fault_head_valid;
      flt2_valid_reg <= second_head_valid;
      if (fault_head_valid) begin
        flt_reg <= fault_head;
      end
      if (second_head_valid) begin
        flt2_reg <= second_head;
      end
    end
  end

  assign se_flt_valid  = flt_valid_reg;
  assign se_flt        = flt_reg;
  assign se_flt2_valid = flt2_valid_reg;
  assign se_flt2       = flt2_reg;

endmodule
