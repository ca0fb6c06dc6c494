// Reset check of the request ingress netlist: every control output known after reset.
`timescale 1ns / 10ps
`include "mhn_defs.vh"
module mhn_gate_ingress_tb;
  localparam integer PERIOD = 10;
  localparam integer CREDIT_MAX = 15;

  reg                               clk;
  reg                               rst_n;
  reg  [            `MHN_NID_W-1:0] home_nid;
  reg  [                       2:0] slice_id;
  reg                               s_req_flitv;
  reg  [            `MHN_REQ_W-1:0] s_req_flit;
  wire                              s_req_lcrdv;
  reg                               sf_init_done;
  reg  [`MHN_SLOT_N*`MHN_NID_W-1:0] er_node_nid;
  reg  [           `MHN_SLOT_N-1:0] er_node_valid;
  reg  [           `MHN_SLOT_N-1:0] er_node_trusted;
  reg  [           `MHN_SLOT_N-1:0] er_quarantined;
  reg  [           `MHN_SLOT_N-1:0] quarantine_view;
  reg  [             `MHN_TO_W-1:0] er_to_credit;
  wire                              ing_req_valid;
  wire [             `MHN_RQ_W-1:0] ing_req;
  wire [                       1:0] ing_pcrd_reserve;
  reg                               trk_req_accept;
  reg                               trk_req_retry;
  reg  [              `MHN_TRK_W:0] trk_free_count;
  reg                               trk_grant_room;
  reg                               trk_pcrd_release;
  reg                               trk_owe_valid;
  reg  [           `MHN_SLOT_W-1:0] trk_owe_slot;
  wire                              ing_rsp_valid;
  wire [            `MHN_RSP_W-1:0] ing_rsp_flit;
  reg                               trk_ing_rsp_ready;
  reg                               trk_ing_rsp_sent;
  wire                              ing_flt_valid;
  wire [            `MHN_FLT_W-1:0] ing_flt;
  wire [           `MHN_SLOT_N-1:0] ing_timed_out;

  mhn_req_ingress u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .home_nid         (home_nid),
      .slice_id         (slice_id),
      .s_req_flitv      (s_req_flitv),
      .s_req_flit       (s_req_flit),
      .s_req_lcrdv      (s_req_lcrdv),
      .sf_init_done     (sf_init_done),
      .er_node_nid      (er_node_nid),
      .er_node_valid    (er_node_valid),
      .er_node_trusted  (er_node_trusted),
      .er_quarantined   (er_quarantined),
      .quarantine_view  (quarantine_view),
      .er_to_credit     (er_to_credit),
      .ing_req_valid    (ing_req_valid),
      .ing_req          (ing_req),
      .ing_pcrd_reserve (ing_pcrd_reserve),
      .trk_req_accept   (trk_req_accept),
      .trk_req_retry    (trk_req_retry),
      .trk_free_count   (trk_free_count),
      .trk_grant_room   (trk_grant_room),
      .trk_pcrd_release (trk_pcrd_release),
      .trk_owe_valid    (trk_owe_valid),
      .trk_owe_slot     (trk_owe_slot),
      .ing_rsp_valid    (ing_rsp_valid),
      .ing_rsp_flit     (ing_rsp_flit),
      .trk_ing_rsp_ready(trk_ing_rsp_ready),
      .trk_ing_rsp_sent (trk_ing_rsp_sent),
      .ing_flt_valid    (ing_flt_valid),
      .ing_flt          (ing_flt),
      .ing_timed_out    (ing_timed_out)
  );

  // CONTROL OUTPUTS
  wire [`MHN_SLOT_N+5:0] control = {
    s_req_lcrdv, ing_req_valid, ing_pcrd_reserve, ing_rsp_valid, ing_flt_valid, ing_timed_out
  };

  // RANDOM KNOWN STIMULUS
  // Three flits in four are well formed ReadShared or WriteBackFull
  // requests of a known node to this slice, so that requests reach the
  // tracker side as well as the fault path.
  function [`MHN_REQ_W-1:0] random_flit;
    input integer unused;
    integer word;
    integer group;
    reg [`MHN_PA_W-1:0] addr;
    reg [2:0] fold;
    reg write;
    begin
      for (word = 0; word < `MHN_REQ_W; word = word + 32) begin
        random_flit = {$urandom, random_flit[`MHN_REQ_W-1:32]};
      end
      if ($urandom_range(3, 0) != 0) begin
        addr = {$urandom, $urandom};
        fold = 3'd0;
        for (group = 1; group < `MHN_LINE_W / 3; group = group + 1) begin
          fold = fold ^ addr[6+3*group+:3];
        end
        addr[8:6] = fold ^ slice_id;
        write = $urandom_range(1, 0);
        random_flit = {{`MHN_REQ_W - 34{1'b0}}, random_flit[33:0]};
        random_flit[`MHN_REQ_TGT] = home_nid;
        random_flit[`MHN_REQ_SRC] = $urandom_range(17, 2);
        random_flit[`MHN_REQ_OPCODE] = write ? `MHN_OP_WRITE_BACK_FULL : `MHN_OP_READ_SHARED;
        random_flit[`MHN_REQ_ADDR] = addr;
        random_flit[`MHN_REQ_SIZE] = 3'd6;
        random_flit[`MHN_REQ_MEMATTR] = 4'd1 << `MHN_MA_CACHEABLE;
        random_flit[`MHN_REQ_SNPATTR] = 1'b1;
        random_flit[`MHN_REQ_EXPCOMPACK] = !write;
        random_flit[`MHN_REQ_ALLOWRETRY] = $urandom_range(1, 0);
      end
    end
  endfunction

  task drive_idle;
    begin
      s_req_flitv       = 1'b0;
      s_req_flit        = {`MHN_REQ_W{1'b0}};
      trk_req_accept    = 1'b0;
      trk_req_retry     = 1'b0;
      trk_pcrd_release  = 1'b0;
      trk_owe_valid     = 1'b0;
      trk_owe_slot      = {`MHN_SLOT_W{1'b0}};
      trk_ing_rsp_ready = 1'b0;
      trk_ing_rsp_sent  = 1'b0;
    end
  endtask

  integer seed;
  integer reset_cycles;
  integer cycles;
  integer cycle;
  integer slot;
  integer credits;
  integer unknown_cycles;
  integer first_unknown;
  integer seen_lcrdv;
  integer seen_req;
  integer seen_rsp;
  integer seen_flt;
  integer sent;

  initial begin
    clk = 1'b0;
    forever #(PERIOD / 2) clk = !clk;
  end

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("RESET_CYCLES=%d", reset_cycles)) reset_cycles = 16;
    if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 2000;
    void'($urandom(seed));

    // Configuration is known from time zero, and every flop starts at X.
    home_nid        = `MHN_NID_W'd1;
    slice_id        = 3'd0;
    sf_init_done    = 1'b0;
    er_to_credit    = `MHN_TO_W'd8;
    er_node_valid   = ~`MHN_SLOT_N'd0;
    er_node_trusted = ~`MHN_SLOT_N'd0;
    er_quarantined  = `MHN_SLOT_N'd1 << 31;
    quarantine_view = er_quarantined;
    trk_free_count  = 0;
    trk_grant_room  = 1'b1;
    for (slot = 0; slot < `MHN_SLOT_N; slot = slot + 1) begin
      er_node_nid[slot*`MHN_NID_W+:`MHN_NID_W] = slot + 2;
    end
    drive_idle;

    // RESET
    rst_n = reset_cycles == 0;
    repeat (reset_cycles) @(negedge clk);
    rst_n          = 1'b1;

    // TRAFFIC
    credits        = 0;
    unknown_cycles = 0;
    first_unknown  = -1;
    seen_lcrdv     = 0;
    seen_req       = 0;
    seen_rsp       = 0;
    seen_flt       = 0;
    sent           = 0;
    for (cycle = 0; cycle < cycles; cycle = cycle + 1) begin
      @(posedge clk);
      #(PERIOD / 4);
      if ($isunknown(control)) begin
        unknown_cycles = unknown_cycles + 1;
        if (first_unknown < 0) begin
          first_unknown = cycle;
          $display("gate: cycle %0d after reset, unknown control outputs %b", cycle, control);
        end
      end else begin
        seen_lcrdv = seen_lcrdv + s_req_lcrdv;
        seen_req   = seen_req + ing_req_valid;
        seen_rsp   = seen_rsp + ing_rsp_valid;
        seen_flt   = seen_flt + ing_flt_valid;
        if (s_req_lcrdv && credits < CREDIT_MAX) credits = credits + 1;
      end

      // The sender spends a credit per flit, and the tracker answers a
      // request in the cycle it is shown.
      drive_idle;
      sf_init_done   = cycle >= 4;
      trk_free_count = $urandom_range(64, 0);
      trk_grant_room = $urandom_range(3, 0) != 0;
      if (credits > 0 && $urandom_range(1, 0)) begin
        s_req_flitv = 1'b1;
        s_req_flit  = random_flit(0);
        credits     = credits - 1;
        sent        = sent + 1;
      end
      if (ing_req_valid === 1'b1) begin
        trk_req_accept = $urandom_range(3, 0) != 0;
        trk_req_retry  = !trk_req_accept && $urandom_range(1, 0);
      end
      trk_ing_rsp_ready = $urandom_range(3, 0) != 0;
      trk_ing_rsp_sent  = ing_rsp_valid === 1'b1 && trk_ing_rsp_ready;
      trk_pcrd_release  = $urandom_range(15, 0) == 0;
      trk_owe_valid     = $urandom_range(15, 0) == 0;
      trk_owe_slot      = $urandom;
    end

    $display(
        "gate: %0d cycles after %0d reset cycles, %0d flits sent, valid cycles: lcrdv %0d, req %0d, rsp %0d, flt %0d",
        cycles, reset_cycles, sent, seen_lcrdv, seen_req, seen_rsp, seen_flt);
    if (unknown_cycles != 0) begin
      $display("gate: FAIL, control outputs unknown in %0d cycles, first at cycle %0d",
               unknown_cycles, first_unknown);
      $fatal(1);
    end
    $display("gate: PASS, every control output known in every cycle after reset");
    $finish;
  end
endmodule
