// Error containment and APB4 registers: node table, fault logging, counters and quarantine.

`include "mhn_defs.vh"

module mhn_err_regs (
    input  wire                              clk,
    input  wire                              rst_n,
    // APB4 slave
    input  wire                              s_apb_psel,
    input  wire                              s_apb_penable,
    input  wire                              s_apb_pwrite,
    input  wire [       `MHN_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [                      31:0] s_apb_pwdata,
    input  wire [                       3:0] s_apb_pstrb,
    /* verilator lint_off UNUSEDSIGNAL */  // every register is open to every access type
    input  wire [                       2:0] s_apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                              s_apb_pready,
    output reg  [                      31:0] s_apb_prdata,
    output wire                              s_apb_pslverr,
    output wire                              irq,
    // filter status
    input  wire                              sf_init_done,
    input  wire                              sf_rel_busy,
    input  wire                              sf_rel_done,
    // fault ports
    input  wire                              ing_flt_valid,
    input  wire [            `MHN_FLT_W-1:0] ing_flt,
    input  wire                              trk_flt_valid,
    input  wire [            `MHN_FLT_W-1:0] trk_flt,
    input  wire                              se_flt_valid,
    input  wire [            `MHN_FLT_W-1:0] se_flt,
    input  wire                              db_flt_valid,
    input  wire [            `MHN_FLT_W-1:0] db_flt,
    input  wire                              mi_flt_valid,
    input  wire [            `MHN_FLT_W-1:0] mi_flt,
    // node table, quarantine and timeouts
    output wire [`MHN_SLOT_N*`MHN_NID_W-1:0] er_node_nid,
    output wire [           `MHN_SLOT_N-1:0] er_node_valid,
    output wire [           `MHN_SLOT_N-1:0] er_node_trusted,
    output wire [           `MHN_SLOT_N-1:0] er_quarantined,
    output wire [             `MHN_TO_W-1:0] er_to_snp,
    output wire [             `MHN_TO_W-1:0] er_to_wdata,
    output wire [             `MHN_TO_W-1:0] er_to_compack,
    output wire [             `MHN_TO_W-1:0] er_to_pull,
    output wire [             `MHN_TO_W-1:0] er_to_credit,
    output wire                              er_rel_valid,
    output wire [          `MHN_CSLOT_W-1:0] er_rel_slot
);

  localparam integer PORT_N = 5;  // ing, trk, se, db, mi
  localparam integer SRC_N = PORT_N + 1;  // plus the error unit's own quarantine records
  localparam [`MHN_FC_W:0] CLASS_N = {1'b0, `MHN_FC_QUARANTINE} + 1'b1;
  localparam integer CLASS_CNT_W = 32;
  localparam integer NODE_CNT_W = 16;
  localparam integer OVF_CNT_W = 16;
  localparam integer LOG_REC_W = 120;
  localparam [2:0] UNIT_ERR = 3'd5;  // arbiter source of the quarantine records
  localparam [2:0] SRC_LAST = UNIT_ERR;  // the quarantine records are the last source
  localparam [CLASS_CNT_W-1:0] CLASS_CNT_MAX = {CLASS_CNT_W{1'b1}};
  localparam [NODE_CNT_W-1:0] NODE_CNT_MAX = {NODE_CNT_W{1'b1}};
  localparam [OVF_CNT_W-1:0] OVF_CNT_MAX = {OVF_CNT_W{1'b1}};

  // LOG_STATUS FIELDS
  localparam integer LS_OVF_FLAG = 8;
  localparam integer LS_OVF_COUNT_LSB = 16;

  // STATUS FIELDS
  localparam integer ST_INIT_DONE = 0;
  localparam integer ST_REL_BUSY = 1;

  integer si;
  integer ni;
  integer ri;
  integer oi;
  integer ki;
  integer kc;

  // FAULT PORT QUEUES
  wire [PORT_N-1:0] port_in_valid = {
    mi_flt_valid, db_flt_valid, se_flt_valid, trk_flt_valid, ing_flt_valid
  };
  wire [PORT_N*`MHN_FLT_W-1:0] port_in_flt = {mi_flt, db_flt, se_flt, trk_flt, ing_flt};
  wire [PORT_N-1:0] port_dropped;
  wire [PORT_N-1:0] port_valid;
  wire [PORT_N*`MHN_FLT_W-1:0] port_flt;
  reg [PORT_N-1:0] port_take;

  genvar gp;
  generate
    for (gp = 0; gp < PORT_N; gp = gp + 1) begin : g_port
      mhn_err_portq u_portq (
          .clk       (clk),
          .rst_n     (rst_n),
          .in_valid  (port_in_valid[gp]),
          .in_flt    (port_in_flt[gp*`MHN_FLT_W+:`MHN_FLT_W]),
          .in_dropped(port_dropped[gp]),
          .out_valid (port_valid[gp]),
          .out_flt   (port_flt[gp*`MHN_FLT_W+:`MHN_FLT_W]),
          .out_take  (port_take[gp])
      );
    end
  endgenerate

  // REGISTER STATE
  reg [  `MHN_NID_W-1:0] node_nid_reg      [0:`MHN_SLOT_N-1];
  reg [ `MHN_SLOT_N-1:0] node_valid_reg;
  reg [ `MHN_SLOT_N-1:0] node_trusted_reg;
  reg [ `MHN_SLOT_N-1:0] quar_reg;
  reg [ `MHN_SLOT_N-1:0] quar_log_pend_reg;
  reg [   `MHN_TO_W-1:0] to_snp_reg;
  reg [   `MHN_TO_W-1:0] to_wdata_reg;
  reg [   `MHN_TO_W-1:0] to_compack_reg;
  reg [   `MHN_TO_W-1:0] to_pull_reg;
  reg [   `MHN_TO_W-1:0] to_credit_reg;
  reg [             7:0] quar_thr_reg;
  reg [  `MHN_IRQ_W-1:0] irq_status_reg;
  reg [  `MHN_IRQ_W-1:0] irq_enable_reg;
  reg [`MHN_CYCLE_W-1:0] cycle_reg;
  reg [ CLASS_CNT_W-1:0] class_cnt_reg     [    0:CLASS_N-1];
  reg [  NODE_CNT_W-1:0] node_cnt_reg      [0:`MHN_SLOT_N-1];
  reg                    ovf_flag_reg;
  reg [   OVF_CNT_W-1:0] ovf_cnt_reg;
  reg [`MHN_CSLOT_N-1:0] rel_pend_reg;
  reg                    rel_active_reg;
  reg                    rel_valid_reg;
  reg [`MHN_CSLOT_W-1:0] rel_slot_reg;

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

  // SOURCE ARBITER
  reg [            2:0] arb_ptr_reg;
  reg [      SRC_N-1:0] arb_req;
  reg                   arb_found;
  reg [            2:0] arb_pick;
  reg [            3:0] arb_sum;
  reg [            2:0] arb_idx;
  reg [`MHN_SLOT_W-1:0] qlog_slot;
  reg [ `MHN_FLT_W-1:0] arb_flt;

  always @(*) begin
    arb_req   = {|quar_log_pend_reg, port_valid};
    arb_found = 1'b0;
    arb_pick  = 3'd0;
    for (si = 0; si < SRC_N; si = si + 1) begin
      arb_sum = {1'b0, arb_ptr_reg} + si[3:0];
      arb_idx = (arb_sum > {1'b0, SRC_LAST}) ? arb_sum[2:0] - SRC_N[2:0] : arb_sum[2:0];
      if (!arb_found && arb_req[arb_idx]) begin
        arb_found = 1'b1;
        arb_pick  = arb_idx;
      end
    end

    qlog_slot = {`MHN_SLOT_W{1'b0}};
    for (si = `MHN_SLOT_N - 1; si >= 0; si = si - 1) begin
      if (quar_log_pend_reg[si]) begin
        qlog_slot = si[`MHN_SLOT_W-1:0];
      end
    end

    port_take = {PORT_N{1'b0}};
    arb_flt   = {`MHN_FLT_W{1'b0}};
    if (arb_found) begin
      if (arb_pick == UNIT_ERR) begin
        arb_flt[`MHN_FLT_CLASS] = `MHN_FC_QUARANTINE;
        arb_flt[`MHN_FLT_NID]   = node_nid_reg[qlog_slot];
      end else begin
        port_take[arb_pick] = 1'b1;
        arb_flt             = port_flt[arb_pick*`MHN_FLT_W+:`MHN_FLT_W];
      end
    end
  end

  wire                   qlog_take = arb_found && arb_pick == UNIT_ERR;

  // STAGE B: SOURCE SLOT LOOKUP
  reg                    b_valid_reg;
  reg  [ `MHN_FLT_W-1:0] b_flt_reg;
  reg                    b_slot_found;
  reg  [`MHN_SLOT_W-1:0] b_slot;

  always @(*) begin
    b_slot_found = 1'b0;
    b_slot       = {`MHN_SLOT_W{1'b0}};
    for (ni = `MHN_SLOT_N - 1; ni >= 0; ni = ni - 1) begin
      if (node_valid_reg[ni] && node_nid_reg[ni] == b_flt_reg[`MHN_FLT_NID]) begin
        b_slot_found = 1'b1;
        b_slot       = ni[`MHN_SLOT_W-1:0];
      end
    end
  end

  // STAGE C: COUNT, QUARANTINE AND LOG
  reg c_valid_reg;
  reg [`MHN_FLT_W-1:0] c_flt_reg;
  reg c_slot_found_reg;
  reg [`MHN_SLOT_W-1:0] c_slot_reg;

  wire [`MHN_FC_W-1:0] c_class = c_flt_reg[`MHN_FLT_CLASS];
  wire c_memory_fault = c_class == `MHN_FC_AXI_RD_ERR || c_class == `MHN_FC_AXI_WR_ERR ||
      c_class == `MHN_FC_AXI_WR_LOST;
  wire c_timeout = c_class == `MHN_FC_SNP_TIMEOUT || c_class == `MHN_FC_WDATA_TIMEOUT ||
      c_class == `MHN_FC_COMPACK_TIMEOUT || c_class == `MHN_FC_PULL_TIMEOUT;

  // Classes BAD_OPCODE to PULL_TIMEOUT count against their source slot. Memory faults, lost
  // owner data and quarantine records do not.
  wire c_counts = c_class != `MHN_FC_NONE && c_class <= `MHN_FC_PULL_TIMEOUT;
  wire c_node_fault = c_valid_reg && c_slot_found_reg && c_counts;
  wire [NODE_CNT_W-1:0] c_node_cnt = node_cnt_reg[c_slot_reg];
  wire [NODE_CNT_W-1:0] c_node_cnt_new = (c_node_cnt == NODE_CNT_MAX) ? c_node_cnt :
      c_node_cnt + 1'b1;
  wire c_threshold_hit = quar_thr_reg != 8'd0 &&
      c_node_cnt_new >= {{(NODE_CNT_W - 8) {1'b0}}, quar_thr_reg};
  wire c_quarantine = c_node_fault && (c_timeout || c_threshold_hit) && !quar_reg[c_slot_reg];

  // LOG RECORD
  /* verilator lint_off UNUSEDSIGNAL */  // PA[5:0] is not logged, records hold the line
  wire [`MHN_PA_W-1:0] c_addr = c_flt_reg[`MHN_FLT_ADDR];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`MHN_LINE_W-1:0] c_line = c_addr[`MHN_PA_W-1:`MHN_PA_W-`MHN_LINE_W];
  wire [LOG_REC_W-1:0] c_log_rec = {
    cycle_reg,
    c_line[31:0],
    !c_memory_fault,
    c_flt_reg[`MHN_FLT_NID],
    c_flt_reg[`MHN_FLT_TXN],
    c_line[`MHN_LINE_W-1:32],
    c_flt_reg[`MHN_FLT_OPCODE],
    c_flt_reg[`MHN_FLT_TRK] & {`MHN_TRK_W{c_flt_reg[`MHN_FLT_TRKV]}},
    c_flt_reg[`MHN_FLT_TRKV],
    2'b00,
    c_class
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
      .wr_valid  (c_valid_reg),
      .wr_rec    (c_log_rec),
      .wr_lost   (log_lost),
      .pop       (log_pop),
      .head_valid(log_head_valid),
      .head_rec  (log_head),
      .count     (log_count)
  );

  wire [31:0] log_w0 = log_head_valid ? log_head[31:0] : 32'd0;
  wire [31:0] log_w1 = log_head_valid ? {8'd0, log_head[55:32]} : 32'd0;
  wire [31:0] log_w2 = log_head_valid ? log_head[87:56] : 32'd0;
  wire [31:0] log_w3 = log_head_valid ? log_head[119:88] : 32'd0;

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

  reg rel_found;
  reg [`MHN_CSLOT_W-1:0] rel_pick;

  always @(*) begin
    rel_found = 1'b0;
    rel_pick  = {`MHN_CSLOT_W{1'b0}};
    for (ri = `MHN_CSLOT_N - 1; ri >= 0; ri = ri - 1) begin
      if (rel_pend_reg[ri]) begin
        rel_found = 1'b1;
        rel_pick  = ri[`MHN_CSLOT_W-1:0];
      end
    end
  end

  wire rel_start = rel_found && !rel_active_reg && !sf_rel_busy;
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
        if (word_aligned && in_class && {1'b0, addr_index} < CLASS_N) begin
          s_apb_prdata = class_cnt_reg[addr_index];
        end else if (word_aligned && in_node) begin
          s_apb_prdata = node_word_old;
        end else if (word_aligned && in_node_faults) begin
          s_apb_prdata[NODE_CNT_W-1:0] = node_cnt_reg[addr_index];
        end
      end
    endcase
  end

  // OVERFLOW COUNT
  reg [OVF_CNT_W-1:0] ovf_add;
  reg [  OVF_CNT_W:0] ovf_sum;

  always @(*) begin
    ovf_add = {{(OVF_CNT_W - 1) {1'b0}}, log_lost};
    for (oi = 0; oi < PORT_N; oi = oi + 1) begin
      ovf_add = ovf_add + {{(OVF_CNT_W - 1) {1'b0}}, port_dropped[oi]};
    end
    ovf_sum = {1'b0, ovf_cnt_reg} + {1'b0, ovf_add};
  end

  wire ovf_event = log_lost || |port_dropped;

  // IRQ EVENTS
  reg [`MHN_IRQ_W-1:0] irq_set;

  always @(*) begin
    irq_set                         = {`MHN_IRQ_W{1'b0}};
    irq_set[`MHN_IRQ_FAULT]         = c_valid_reg && c_class != `MHN_FC_QUARANTINE;
    irq_set[`MHN_IRQ_LOG_OVERFLOW]  = ovf_event;
    irq_set[`MHN_IRQ_AXI_WR_ERR]    = c_valid_reg && c_class == `MHN_FC_AXI_WR_ERR;
    irq_set[`MHN_IRQ_UNRECOVERABLE] = c_valid_reg && c_class == `MHN_FC_AXI_WR_LOST;
    irq_set[`MHN_IRQ_QUARANTINE]    = c_quarantine;
    irq_set[`MHN_IRQ_RELEASE_DONE]  = rel_finish || rel_io_now;
  end

  // CONTROL REGISTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      for (ki = 0; ki < `MHN_SLOT_N; ki = ki + 1) begin
        node_nid_reg[ki] <= {`MHN_NID_W{1'b0}};
        node_cnt_reg[ki] <= {NODE_CNT_W{1'b0}};
      end
      for (kc = 0; kc < CLASS_N; kc = kc + 1) begin
        class_cnt_reg[kc] <= {CLASS_CNT_W{1'b0}};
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
      arb_ptr_reg       <= 3'd0;
      b_valid_reg       <= 1'b0;
      c_valid_reg       <= 1'b0;
    end else begin
      cycle_reg   <= cycle_reg + 1'b1;

      // fault pipeline
      b_valid_reg <= arb_found;
      c_valid_reg <= b_valid_reg;
      if (arb_found) begin
        arb_ptr_reg <= (arb_pick == SRC_LAST) ? 3'd0 : arb_pick + 3'd1;
      end

      // counters
      if (c_valid_reg && {1'b0, c_class} < CLASS_N && class_cnt_reg[c_class] != CLASS_CNT_MAX) begin
        class_cnt_reg[c_class] <= class_cnt_reg[c_class] + 1'b1;
      end
      if (c_node_fault) begin
        node_cnt_reg[c_slot_reg] <= c_node_cnt_new;
      end
      if (wr_class && {1'b0, addr_index} < CLASS_N) begin
        class_cnt_reg[addr_index] <= {CLASS_CNT_W{1'b0}};
      end
      if (wr_node_faults) begin
        node_cnt_reg[addr_index] <= {NODE_CNT_W{1'b0}};
      end

      // log overflow
      if (wr_log_status && s_apb_pwdata[LS_OVF_FLAG]) begin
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
        rel_active_reg         <= 1'b1;
        rel_slot_reg           <= rel_pick;
        rel_pend_reg[rel_pick] <= 1'b0;
      end
      if (rel_req_ok && rel_req_caching) begin
        rel_pend_reg[rel_req_slot[`MHN_CSLOT_W-1:0]] <= 1'b1;
      end
      if (rel_finish) begin
        rel_active_reg                     <= 1'b0;
        quar_reg[{1'b0, rel_slot_reg}]     <= 1'b0;
        node_cnt_reg[{1'b0, rel_slot_reg}] <= {NODE_CNT_W{1'b0}};
      end
      if (rel_io_now) begin
        quar_reg[rel_req_slot]     <= 1'b0;
        node_cnt_reg[rel_req_slot] <= {NODE_CNT_W{1'b0}};
      end

      // quarantine
      if (qlog_take) begin
        quar_log_pend_reg[qlog_slot] <= 1'b0;
      end
      if (c_quarantine) begin
        quar_reg[c_slot_reg]          <= 1'b1;
        quar_log_pend_reg[c_slot_reg] <= 1'b1;
      end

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

  // FAULT PIPELINE DATA
  always @(posedge clk) begin
    b_flt_reg        <= arb_flt;
    c_flt_reg        <= b_flt_reg;
    c_slot_found_reg <= b_slot_found;
    c_slot_reg       <= b_slot;
  end

endmodule
