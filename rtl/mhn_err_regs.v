// Error containment and APB4 registers: node table, fault logging, counters and quarantine.

`include "mhn_defs.vh"

module mhn_err_regs (
    input  wire                                 clk,
    input  wire                                 rst_n,
    // APB4 slave
    input  wire                                 s_apb_psel,
    input  wire                                 s_apb_penable,
    input  wire                                 s_apb_pwrite,
    input  wire [          `MHN_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [                         31:0] s_apb_pwdata,
    input  wire [                          3:0] s_apb_pstrb,
    /* verilator lint_off UNUSEDSIGNAL */  // every register is open to every access type
    input  wire [                          2:0] s_apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                                 s_apb_pready,
    output reg  [                         31:0] s_apb_prdata,
    output wire                                 s_apb_pslverr,
    output wire                                 irq,
    // filter status
    input  wire                                 sf_init_done,
    input  wire                                 sf_rel_busy,
    input  wire                                 sf_rel_done,
    // fault ports
    input  wire [           `MHN_FLT_PORTS-1:0] flt_valid,
    input  wire [`MHN_FLT_PORTS*`MHN_FLT_W-1:0] flt,
    // node table, quarantine and timeouts
    output wire [   `MHN_SLOT_N*`MHN_NID_W-1:0] er_node_nid,
    output wire [              `MHN_SLOT_N-1:0] er_node_valid,
    output wire [              `MHN_SLOT_N-1:0] er_node_trusted,
    output wire [              `MHN_SLOT_N-1:0] er_quarantined,
    output wire [                `MHN_TO_W-1:0] er_to_snp,
    output wire [                `MHN_TO_W-1:0] er_to_wdata,
    output wire [                `MHN_TO_W-1:0] er_to_compack,
    output wire [                `MHN_TO_W-1:0] er_to_pull,
    output wire [                `MHN_TO_W-1:0] er_to_credit,
    output wire                                 er_rel_valid,
    output wire [             `MHN_CSLOT_W-1:0] er_rel_slot
);

  localparam integer SRC_N = `MHN_FLT_PORTS + 1;  // plus the unit's own quarantine records
  localparam integer CLASS_N = `MHN_FC_N;
  localparam [`MHN_SLOT_W:0] CLASS_END = `MHN_FC_N;
  localparam integer CLASS_CNT_W = 32;
  localparam integer NODE_CNT_W = 16;
  localparam integer OVF_CNT_W = 16;
  localparam integer MERGED_W = 9;
  localparam integer LOG_REC_W = 128;
  localparam [OVF_CNT_W-1:0] OVF_CNT_MAX = {OVF_CNT_W{1'b1}};
  localparam [MERGED_W-1:0] REPEAT_MAX = 9'd255;

  // LOG_STATUS FIELDS
  localparam integer LS_OVF_FLAG = 8;
  localparam integer LS_OVF_COUNT_LSB = 16;

  // STATUS FIELDS
  localparam integer ST_INIT_DONE = 0;
  localparam integer ST_REL_BUSY = 1;

  integer                    ki;
  integer                    oi;

  // REGISTER STATE
  reg     [  `MHN_NID_W-1:0] node_nid_reg      [0:`MHN_SLOT_N-1];
  reg     [ `MHN_SLOT_N-1:0] node_valid_reg;
  reg     [ `MHN_SLOT_N-1:0] node_trusted_reg;
  reg     [ `MHN_SLOT_N-1:0] quar_reg;
  reg     [ `MHN_SLOT_N-1:0] quar_log_pend_reg;
  reg     [   `MHN_TO_W-1:0] to_snp_reg;
  reg     [   `MHN_TO_W-1:0] to_wdata_reg;
  reg     [   `MHN_TO_W-1:0] to_compack_reg;
  reg     [   `MHN_TO_W-1:0] to_pull_reg;
  reg     [   `MHN_TO_W-1:0] to_credit_reg;
  reg     [             7:0] quar_thr_reg;
  reg     [  `MHN_IRQ_W-1:0] irq_status_reg;
  reg     [  `MHN_IRQ_W-1:0] irq_enable_reg;
  reg     [`MHN_CYCLE_W-1:0] cycle_reg;
  reg                        ovf_flag_reg;
  reg     [   OVF_CNT_W-1:0] ovf_cnt_reg;
  reg     [`MHN_CSLOT_N-1:0] rel_pend_reg;
  reg                        rel_active_reg;
  reg                        rel_valid_reg;
  reg     [`MHN_CSLOT_W-1:0] rel_slot_reg;

  genvar gn;
  generate
    for (gn = 0; gn < `MHN_SLOT_N; gn = gn + 1) begin : g_node
      assign er_node_nid[gn*`MHN_NID_W+:`MHN_NID_W] = node_nid_reg[gn];
    end
  endgenerate

  assign er_node_valid   = node_valid_reg;
  assign er_node_trusted = node_trusted_reg;
  assign er_quarantined  = quar_reg;
  assign er_to_snp       = to_snp_reg;
  assign er_to_wdata     = to_wdata_reg;
  assign er_to_compack   = to_compack_reg;
  assign er_to_pull      = to_pull_reg;
  assign er_to_credit    = to_credit_reg;
  assign er_rel_valid    = rel_valid_reg;
  assign er_rel_slot     = rel_slot_reg;
  assign irq             = |(irq_status_reg & irq_enable_reg);

  // QUARANTINE RECORDS
  // One pending quarantine record a cycle joins the fault ports, lowest slot first.
  wire [`MHN_SLOT_N-1:0] qlog_pick = quar_log_pend_reg & (~quar_log_pend_reg + 1'b1);
  reg  [ `MHN_NID_W-1:0] qlog_nid;
  reg  [ `MHN_FLT_W-1:0] qlog_flt;

  always @(*) begin
    qlog_nid = {`MHN_NID_W{1'b0}};
    for (ki = 0; ki < `MHN_SLOT_N; ki = ki + 1) begin
      qlog_nid = qlog_nid | (node_nid_reg[ki] & {`MHN_NID_W{qlog_pick[ki]}});
    end
    qlog_flt                 = {`MHN_FLT_W{1'b0}};
    qlog_flt[`MHN_FLT_CLASS] = `MHN_FC_QUARANTINE;
    qlog_flt[`MHN_FLT_NID]   = qlog_nid;
  end

  // INPUT REGISTER
  reg  [                  SRC_N-1:0] in_valid_reg;
  reg  [       SRC_N*`MHN_FLT_W-1:0] in_flt_reg;
  reg  [SRC_N*`MHN_FLT_REPEAT_W-1:0] stage_repeat_reg;
  reg  [                  SRC_N-1:0] stage_quarantine_reg;

  // COUNTERS AND QUARANTINE DECISION
  wire [                CLASS_N-1:0] class_clear;
  wire [            `MHN_SLOT_N-1:0] node_clear;
  wire [            `MHN_SLOT_N-1:0] node_release;
  wire [    CLASS_N*CLASS_CNT_W-1:0] class_count;
  wire [ `MHN_SLOT_N*NODE_CNT_W-1:0] node_count;
  wire [            `MHN_SLOT_N-1:0] quarantine;
  wire                               wr_err_seen;
  wire                               wr_lost_seen;

  mhn_err_count #(
      .SRC_N  (SRC_N),
      .CLASS_N(CLASS_N)
  ) u_count (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (in_valid_reg),
      .in_flt        (in_flt_reg),
      .node_nid      (er_node_nid),
      .node_valid    (node_valid_reg),
      .quarantined   (quar_reg),
      .quar_threshold(quar_thr_reg),
      .class_clear   (class_clear),
      .node_clear    (node_clear),
      .node_release  (node_release),
      .class_count   (class_count),
      .node_count    (node_count),
      .quarantine    (quarantine),
      .wr_err_seen   (wr_err_seen),
      .wr_lost_seen  (wr_lost_seen)
  );

  // WAITING RECORDS
  wire [     SRC_N-1:0] in_lost;
  wire                  head_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // a record's repeats are counted in head_merged
  wire [`MHN_FLT_W-1:0] head_flt;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [  MERGED_W-1:0] head_merged;

  mhn_err_merge #(
      .SRC_N   (SRC_N),
      .ENTRY_N (`MHN_FLT_WAIT_N),
      .PTR_W   (`MHN_FLT_WAIT_W),
      .MERGED_W(MERGED_W)
  ) u_merge (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (in_valid_reg),
      .in_flt    (in_flt_reg),
      .in_lost   (in_lost),
      .out_valid (head_valid),
      .out_flt   (head_flt),
      .out_merged(head_merged)
  );

  // LOG RECORD
  wire [`MHN_FC_W-1:0] head_class = head_flt[`MHN_FLT_CLASS];
  wire head_has_source = head_class != `MHN_FC_AXI_RD_ERR && head_class != `MHN_FC_AXI_WR_ERR &&
      head_class != `MHN_FC_AXI_WR_LOST;
  /* verilator lint_off UNUSEDSIGNAL */  // PA[5:0] is not logged, records hold the line
  wire [`MHN_PA_W-1:0] head_addr = head_flt[`MHN_FLT_ADDR];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`MHN_LINE_W-1:0] head_line = head_addr[`MHN_PA_W-1:`MHN_PA_W-`MHN_LINE_W];
  wire [7:0] head_repeat = (head_merged > REPEAT_MAX) ? 8'd255 : head_merged[7:0];
  wire [LOG_REC_W-1:0] head_log_rec = {
    cycle_reg,
    head_line[31:0],
    head_repeat,
    head_has_source,
    head_flt[`MHN_FLT_NID],
    head_flt[`MHN_FLT_TXN],
    head_line[`MHN_LINE_W-1:32],
    head_flt[`MHN_FLT_OPCODE],
    head_flt[`MHN_FLT_TRK] & {`MHN_TRK_W{head_flt[`MHN_FLT_TRKV]}},
    head_flt[`MHN_FLT_TRKV],
    2'b00,
    head_class
  };

  // SYNDROME LOG
  wire log_lost;
  wire log_pop;
  wire log_head_valid;
  wire [LOG_REC_W-1:0] log_head;
  wire [5:0] log_count;

  mhn_err_log #(
      .REC_W(LOG_REC_W)
  ) u_log (
      .clk       (clk),
      .rst_n     (rst_n),
      .wr_valid  (head_valid),
      .wr_rec    (head_log_rec),
      .wr_lost   (log_lost),
      .pop       (log_pop),
      .head_valid(log_head_valid),
      .head_rec  (log_head),
      .count     (log_count)
  );

  wire [31:0] log_w0 = log_head_valid ? log_head[31:0] : 32'd0;
  wire [31:0] log_w1 = log_head_valid ? log_head[63:32] : 32'd0;
  wire [31:0] log_w2 = log_head_valid ? log_head[95:64] : 32'd0;
  wire [31:0] log_w3 = log_head_valid ? log_head[127:96] : 32'd0;

  // APB DECODE
  // An access completes in its first access cycle, except in the first cycle after reset.
  reg apb_live_reg;
  wire apb_access = s_apb_psel && s_apb_penable && apb_live_reg;
  wire apb_write = apb_access && s_apb_pwrite;
  wire [`MHN_APB_ADDR_W-1:0] addr = s_apb_paddr;
  wire word_aligned = addr[1:0] == 2'd0;
  wire [31:0] byte_mask = {
    {8{s_apb_pstrb[3]}}, {8{s_apb_pstrb[2]}}, {8{s_apb_pstrb[1]}}, {8{s_apb_pstrb[0]}}
  };
  wire in_class = addr >= `MHN_REG_CLASS_COUNT && addr < `MHN_REG_NODE;
  wire in_node = addr >= `MHN_REG_NODE && addr < `MHN_REG_NODE_FAULTS;
  wire        in_node_faults = addr >= `MHN_REG_NODE_FAULTS &&
      addr < `MHN_REG_NODE_FAULTS + 4 * `MHN_SLOT_N;
  wire [`MHN_SLOT_W-1:0] addr_index = addr[`MHN_SLOT_W+1:2];
  reg mapped;

  always @(*) begin
    case (addr)
      `MHN_REG_ID, `MHN_REG_STATUS, `MHN_REG_IRQ_STATUS, `MHN_REG_IRQ_ENABLE,
      `MHN_REG_SNP_TIMEOUT, `MHN_REG_WDATA_TIMEOUT, `MHN_REG_COMPACK_TIMEOUT,
      `MHN_REG_PULL_TIMEOUT, `MHN_REG_CREDIT_TIMEOUT, `MHN_REG_QUAR_THRESHOLD,
      `MHN_REG_QUAR_STATUS, `MHN_REG_QUAR_RELEASE, `MHN_REG_LOG_STATUS, `MHN_REG_LOG_POP,
      `MHN_REG_LOG_W0, `MHN_REG_LOG_W1, `MHN_REG_LOG_W2, `MHN_REG_LOG_W3, `MHN_REG_CYCLE:
      mapped = 1'b1;
      default: mapped = word_aligned && (in_class || in_node || in_node_faults);
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      apb_live_reg <= 1'b0;
    end else begin
      apb_live_reg <= 1'b1;
    end
  end

  assign s_apb_pready  = apb_live_reg;
  assign s_apb_pslverr = apb_access && !mapped;

  // APB WRITE STROBES
  wire wr_irq_status = apb_write && addr == `MHN_REG_IRQ_STATUS;
  wire wr_irq_enable = apb_write && addr == `MHN_REG_IRQ_ENABLE;
  wire wr_to_snp = apb_write && addr == `MHN_REG_SNP_TIMEOUT;
  wire wr_to_wdata = apb_write && addr == `MHN_REG_WDATA_TIMEOUT;
  wire wr_to_compack = apb_write && addr == `MHN_REG_COMPACK_TIMEOUT;
  wire wr_to_pull = apb_write && addr == `MHN_REG_PULL_TIMEOUT;
  wire wr_to_credit = apb_write && addr == `MHN_REG_CREDIT_TIMEOUT;
  wire wr_quar_thr = apb_write && addr == `MHN_REG_QUAR_THRESHOLD;
  wire wr_quar_release = apb_write && addr == `MHN_REG_QUAR_RELEASE;
  wire wr_log_status = apb_write && addr == `MHN_REG_LOG_STATUS;
  wire wr_class = apb_write && word_aligned && in_class;
  wire wr_node = apb_write && word_aligned && in_node;
  wire wr_node_faults = apb_write && word_aligned && in_node_faults;

  assign log_pop = apb_write && addr == `MHN_REG_LOG_POP;

  function automatic [31:0] merge;
    input [31:0] old_value;
    input [31:0] new_value;
    input [31:0] mask;
    begin
      merge = (old_value & ~mask) | (new_value & mask);
    end
  endfunction

  // A timeout outside its range is clamped to the nearest bound, so no setting can stretch a
  // tracker life past the specified limit.
  function automatic [`MHN_TO_W-1:0] clamp;
    input [31:0] value;
    input [`MHN_TO_W-1:0] max_value;
    begin
      if (value < {{(32 - `MHN_TO_W) {1'b0}}, `MHN_TO_MIN}) begin
        clamp = `MHN_TO_MIN;
      end else if (value > {{(32 - `MHN_TO_W) {1'b0}}, max_value}) begin
        clamp = max_value;
      end else begin
        clamp = value[`MHN_TO_W-1:0];
      end
    end
  endfunction

  function automatic [31:0] widen_to;
    input [`MHN_TO_W-1:0] value;
    begin
      widen_to = {{(32 - `MHN_TO_W) {1'b0}}, value};
    end
  endfunction

  wire [31:0] node_word_old = {
    14'd0, node_trusted_reg[addr_index], node_valid_reg[addr_index], 5'd0, node_nid_reg[addr_index]
  };
  /* verilator lint_off UNUSEDSIGNAL */  // reserved bits of the node word are not stored
  wire [31:0] node_word_new = merge(node_word_old, s_apb_pwdata, byte_mask);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`MHN_IRQ_W-1:0] irq_enable_new = s_apb_pstrb[0] ? s_apb_pwdata[`MHN_IRQ_W-1:0] :
      irq_enable_reg;

  // RELEASE REQUEST
  wire [`MHN_SLOT_W-1:0] rel_req_slot = s_apb_pwdata[`MHN_SLOT_W-1:0];
  wire rel_req_caching = rel_req_slot < `MHN_CSLOT_N;
  wire rel_req_ok = wr_quar_release && s_apb_pstrb[0] && quar_reg[rel_req_slot] &&
      !(rel_active_reg && rel_slot_reg == rel_req_slot[`MHN_CSLOT_W-1:0]);
  wire rel_io_now = rel_req_ok && !rel_req_caching;

  // Waiting releases are swept in round-robin slot order, so a slot that is
  // released again and again never keeps another from its turn.
  wire rel_found;
  wire rel_start;
  wire [`MHN_CSLOT_N-1:0] rel_grant;
  wire [`MHN_CSLOT_W-1:0] rel_pick;

  mhn_rr_arbiter #(
      .N(`MHN_CSLOT_N),
      .W(`MHN_CSLOT_W)
  ) u_release_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (rel_pend_reg),
      .take       (rel_start),
      .grant_valid(rel_found),
      .grant      (rel_grant),
      .grant_index(rel_pick)
  );

  assign rel_start = rel_found && !rel_active_reg && !sf_rel_busy;

  wire rel_finish = rel_active_reg && sf_rel_done;

  // APB READ
  always @(*) begin
    s_apb_prdata = 32'd0;
    case (addr)
      `MHN_REG_ID:              s_apb_prdata = `MHN_ID_VALUE;
      `MHN_REG_STATUS: begin
        s_apb_prdata[ST_INIT_DONE] = sf_init_done;
        s_apb_prdata[ST_REL_BUSY]  = rel_active_reg || |rel_pend_reg || sf_rel_busy;
      end
      `MHN_REG_IRQ_STATUS:      s_apb_prdata[`MHN_IRQ_W-1:0] = irq_status_reg;
      `MHN_REG_IRQ_ENABLE:      s_apb_prdata[`MHN_IRQ_W-1:0] = irq_enable_reg;
      `MHN_REG_SNP_TIMEOUT:     s_apb_prdata = widen_to(to_snp_reg);
      `MHN_REG_WDATA_TIMEOUT:   s_apb_prdata = widen_to(to_wdata_reg);
      `MHN_REG_COMPACK_TIMEOUT: s_apb_prdata = widen_to(to_compack_reg);
      `MHN_REG_PULL_TIMEOUT:    s_apb_prdata = widen_to(to_pull_reg);
      `MHN_REG_CREDIT_TIMEOUT:  s_apb_prdata = widen_to(to_credit_reg);
      `MHN_REG_QUAR_THRESHOLD:  s_apb_prdata[7:0] = quar_thr_reg;
      `MHN_REG_QUAR_STATUS:     s_apb_prdata = quar_reg;
      `MHN_REG_LOG_STATUS: begin
        s_apb_prdata[5:0]                         = log_count;
        s_apb_prdata[LS_OVF_FLAG]                 = ovf_flag_reg;
        s_apb_prdata[LS_OVF_COUNT_LSB+:OVF_CNT_W] = ovf_cnt_reg;
      end
      `MHN_REG_LOG_W0:          s_apb_prdata = log_w0;
      `MHN_REG_LOG_W1:          s_apb_prdata = log_w1;
      `MHN_REG_LOG_W2:          s_apb_prdata = log_w2;
      `MHN_REG_LOG_W3:          s_apb_prdata = log_w3;
      `MHN_REG_CYCLE:           s_apb_prdata = cycle_reg;
      default: begin
        if (word_aligned && in_class && {1'b0, addr_index} < CLASS_END) begin
          s_apb_prdata = class_count[addr_index*CLASS_CNT_W+:CLASS_CNT_W];
        end else if (word_aligned && in_node) begin
          s_apb_prdata = node_word_old;
        end else if (word_aligned && in_node_faults) begin
          s_apb_prdata[NODE_CNT_W-1:0] = node_count[addr_index*NODE_CNT_W+:NODE_CNT_W];
        end
      end
    endcase
  end

  // COUNTER CLEARS
  reg [    CLASS_N-1:0] class_clear_mask;
  reg [`MHN_SLOT_N-1:0] node_clear_mask;
  reg [`MHN_SLOT_N-1:0] release_mask;

  always @(*) begin
    for (ki = 0; ki < CLASS_N; ki = ki + 1) begin
      class_clear_mask[ki] = wr_class && addr_index == ki[`MHN_SLOT_W-1:0];
    end
    for (ki = 0; ki < `MHN_SLOT_N; ki = ki + 1) begin
      release_mask[ki] = (rel_finish && {1'b0, rel_slot_reg} == ki[`MHN_SLOT_W-1:0]) ||
          (rel_io_now && rel_req_slot == ki[`MHN_SLOT_W-1:0]);
      node_clear_mask[ki] = (wr_node_faults && addr_index == ki[`MHN_SLOT_W-1:0]) ||
          release_mask[ki];
    end
  end

  assign class_clear  = class_clear_mask;
  assign node_clear   = node_clear_mask;
  assign node_release = release_mask;

  // OVERFLOW COUNT
  // A record the full log refuses counts every fault merged into it. A fault that found no free
  // waiting record counts on its own, with the repeats it carries.
  reg  [OVF_CNT_W-1:0] ovf_add;
  reg  [OVF_CNT_W-1:0] lost_faults;
  reg  [  OVF_CNT_W:0] ovf_sum;
  reg                  lost_fault;
  wire                 ovf_clear = wr_log_status && s_apb_pwdata[LS_OVF_FLAG] && s_apb_pstrb[1];

  always @(*) begin
    ovf_add = log_lost ? {{(OVF_CNT_W - MERGED_W) {1'b0}}, head_merged} + 1'b1 : {OVF_CNT_W{1'b0}};
    lost_fault = 1'b0;
    for (oi = 0; oi < SRC_N; oi = oi + 1) begin
      lost_faults = {{(OVF_CNT_W - `MHN_FLT_REPEAT_W) {1'b0}},
                     stage_repeat_reg[oi*`MHN_FLT_REPEAT_W+:`MHN_FLT_REPEAT_W]} + 1'b1;
      ovf_add = ovf_add + (lost_faults & {OVF_CNT_W{in_lost[oi]}});
      if (in_lost[oi] && !stage_quarantine_reg[oi]) begin
        lost_fault = 1'b1;
      end
    end
    ovf_sum = {1'b0, ovf_clear ? {OVF_CNT_W{1'b0}} : ovf_cnt_reg} + {1'b0, ovf_add};
  end

  wire ovf_event = log_lost || |in_lost;

  // IRQ EVENTS
  reg [`MHN_IRQ_W-1:0] irq_set;

  always @(*) begin
    irq_set = {`MHN_IRQ_W{1'b0}};
    irq_set[`MHN_IRQ_FAULT] = (head_valid && head_class != `MHN_FC_QUARANTINE) || lost_fault;
    irq_set[`MHN_IRQ_LOG_OVERFLOW] = ovf_event;
    irq_set[`MHN_IRQ_AXI_WR_ERR] = wr_err_seen;
    irq_set[`MHN_IRQ_UNRECOVERABLE] = wr_lost_seen;
    irq_set[`MHN_IRQ_QUARANTINE] = |quarantine;
    irq_set[`MHN_IRQ_RELEASE_DONE] = rel_finish || rel_io_now;
  end

  // CONTROL REGISTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      for (ki = 0; ki < `MHN_SLOT_N; ki = ki + 1) begin
        node_nid_reg[ki] <= {`MHN_NID_W{1'b0}};
      end
      node_valid_reg    <= {`MHN_SLOT_N{1'b0}};
      node_trusted_reg  <= {`MHN_SLOT_N{1'b0}};
      quar_reg          <= {`MHN_SLOT_N{1'b0}};
      quar_log_pend_reg <= {`MHN_SLOT_N{1'b0}};
      to_snp_reg        <= `MHN_TO_SNP_DEFAULT;
      to_wdata_reg      <= `MHN_TO_WDATA_DEFAULT;
      to_compack_reg    <= `MHN_TO_COMPACK_DEFAULT;
      to_pull_reg       <= `MHN_TO_PULL_DEFAULT;
      to_credit_reg     <= `MHN_TO_CREDIT_DEFAULT;
      quar_thr_reg      <= `MHN_QUAR_THRESHOLD_DEFAULT;
      irq_status_reg    <= {`MHN_IRQ_W{1'b0}};
      irq_enable_reg    <= {`MHN_IRQ_W{1'b0}};
      cycle_reg         <= {`MHN_CYCLE_W{1'b0}};
      ovf_flag_reg      <= 1'b0;
      ovf_cnt_reg       <= {OVF_CNT_W{1'b0}};
      rel_pend_reg      <= {`MHN_CSLOT_N{1'b0}};
      rel_active_reg    <= 1'b0;
      rel_valid_reg     <= 1'b0;
      rel_slot_reg      <= {`MHN_CSLOT_W{1'b0}};
      in_valid_reg      <= {SRC_N{1'b0}};
    end else begin
      cycle_reg <= cycle_reg + 1'b1;

      // fault inputs
      in_valid_reg <= {|quar_log_pend_reg, flt_valid};

      // log overflow
      if (ovf_clear) begin
        ovf_flag_reg <= 1'b0;
        ovf_cnt_reg  <= {OVF_CNT_W{1'b0}};
      end
      if (ovf_event) begin
        ovf_flag_reg <= 1'b1;
        ovf_cnt_reg  <= ovf_sum[OVF_CNT_W] ? OVF_CNT_MAX : ovf_sum[OVF_CNT_W-1:0];
      end

      // release sequencer
      rel_valid_reg <= rel_start;
      if (rel_start) begin
        rel_active_reg <= 1'b1;
        rel_slot_reg   <= rel_pick;
        rel_pend_reg   <= rel_pend_reg & ~rel_grant;
      end
      if (rel_req_ok && rel_req_caching) begin
        rel_pend_reg[rel_req_slot[`MHN_CSLOT_W-1:0]] <= 1'b1;
      end
      if (rel_finish) begin
        rel_active_reg <= 1'b0;
      end

      // quarantine
      quar_reg <= (quar_reg & ~release_mask) | quarantine;
      quar_log_pend_reg <= (quar_log_pend_reg & ~qlog_pick) | quarantine;

      // registers written over APB
      irq_status_reg <= (irq_status_reg & ~(wr_irq_status ?
          (s_apb_pwdata[`MHN_IRQ_W-1:0] & byte_mask[`MHN_IRQ_W-1:0]) : {`MHN_IRQ_W{1'b0}})) |
          irq_set;
      if (wr_irq_enable) begin
        irq_enable_reg <= irq_enable_new;
      end
      if (wr_to_snp) begin
        to_snp_reg <= clamp(merge(widen_to(to_snp_reg), s_apb_pwdata, byte_mask), `MHN_TO_SNP_MAX);
      end
      if (wr_to_wdata) begin
        to_wdata_reg <=
            clamp(merge(widen_to(to_wdata_reg), s_apb_pwdata, byte_mask), `MHN_TO_WDATA_MAX);
      end
      if (wr_to_compack) begin
        to_compack_reg <=
            clamp(merge(widen_to(to_compack_reg), s_apb_pwdata, byte_mask), `MHN_TO_COMPACK_MAX);
      end
      if (wr_to_pull) begin
        to_pull_reg <=
            clamp(merge(widen_to(to_pull_reg), s_apb_pwdata, byte_mask), `MHN_TO_PULL_MAX);
      end
      if (wr_to_credit) begin
        to_credit_reg <=
            clamp(merge(widen_to(to_credit_reg), s_apb_pwdata, byte_mask), `MHN_TO_CREDIT_MAX);
      end
      if (wr_quar_thr && s_apb_pstrb[0]) begin
        quar_thr_reg <= s_apb_pwdata[7:0];
      end
      if (wr_node) begin
        node_nid_reg[addr_index]     <= node_word_new[`MHN_NODE_NID];
        node_valid_reg[addr_index]   <= node_word_new[`MHN_NODE_VALID];
        node_trusted_reg[addr_index] <= node_word_new[`MHN_NODE_TRUSTED];
      end
    end
  end

  // FAULT INPUT DATA
  always @(posedge clk) begin
    in_flt_reg <= {qlog_flt, flt};
  end

  // MERGE STAGE SOURCES
  // The merge reports a lost source one cycle after the source register, so its repeats and class
  // are kept for that cycle.
  always @(posedge clk) begin : merge_stage_sources
    integer s;

    for (s = 0; s < SRC_N; s = s + 1) begin
      stage_repeat_reg[s*`MHN_FLT_REPEAT_W+:`MHN_FLT_REPEAT_W] <=
          in_flt_reg[s*`MHN_FLT_W+`MHN_FLT_REPEAT_LSB+:`MHN_FLT_REPEAT_W];
      stage_quarantine_reg[s] <= in_flt_reg[s*`MHN_FLT_W+:`MHN_FC_W] == `MHN_FC_QUARANTINE;
    end
  end

endmodule
