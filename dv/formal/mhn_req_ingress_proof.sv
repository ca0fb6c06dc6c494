`include "mhn_defs.vh"

module mhn_req_ingress_proof (
    input wire                  clk,
    input wire                  rst_n,
    input wire [`MHN_NID_W-1:0] home_nid,
    input wire                  s_req_flitv,
    input wire [`MHN_REQ_W-1:0] s_req_flit,
    input wire                  sf_init_done,
    input wire [           1:0] node_valid,    // slots 0 and 1 only
    input wire [`MHN_SLOT_N-1:0] er_node_trusted,
    input wire [`MHN_SLOT_N-1:0] er_quarantined,
    input wire [`MHN_SLOT_N-1:0] quarantine_view,
    input wire [`MHN_NID_W-1:0] node_nid_0,
    input wire [`MHN_NID_W-1:0] node_nid_1,
    input wire [ `MHN_TO_W-1:0] er_to_credit,
    input wire                  trk_req_accept,
    input wire                  trk_req_retry,
    input wire [  `MHN_TRK_W:0] trk_free_count,
    input wire                  trk_grant_room,
    input wire                  trk_pcrd_release,
    input wire                  trk_owe_valid,
    input wire [`MHN_SLOT_W-1:0] trk_owe_slot,
    input wire                  trk_ing_rsp_ready,
    input wire                  trk_ing_rsp_sent
);

  localparam integer SLOTS = `MHN_REQ_IN_CRD;
  localparam integer COUNT_W = 4;

  // RESET FIRST
  reg started_reg = 1'b0;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  // NODE TABLE OF TWO SOURCES
  wire [`MHN_SLOT_N*`MHN_NID_W-1:0] er_node_nid = {
    {(`MHN_SLOT_N - 2) {{`MHN_NID_W{1'b0}}}}, node_nid_1, node_nid_0
  };
  wire [`MHN_SLOT_N-1:0] er_node_valid = {{(`MHN_SLOT_N - 2) {1'b0}}, node_valid};

  wire s_req_lcrdv;
  wire ing_req_valid;
  wire [`MHN_RQ_W-1:0] ing_req;
  wire [1:0] ing_pcrd_reserve;
  wire ing_pcrd_next;
  wire ing_rsp_valid;
  wire [`MHN_RSP_W-1:0] ing_rsp_flit;
  wire ing_flt_valid;
  wire [`MHN_FLT_W-1:0] ing_flt;
  wire [`MHN_SLOT_N-1:0] ing_timed_out;

  mhn_req_ingress dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .home_nid         (home_nid),
      .slice_id         (3'd0),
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
      .ing_pcrd_next    (ing_pcrd_next),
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

  // LINK PARTNER, TRACKER AND RSP PATH
  // The sender holds the link credits it was given and not yet spent. The
  // tracker reports a credited request once at its release, after accepting it,
  // and the RSP flits reach m_rsp in the order they were taken.
  reg [COUNT_W-1:0] sender_reg;
  reg [COUNT_W-1:0] heads_due_reg;
  reg [COUNT_W-1:0] rsp_inflight_reg;
  reg               init_reg;
  reg [        2:0] settled_reg;  // cycles up without a take, saturating at SLOTS
  reg               take_reg;
  wire              rsp_take = ing_rsp_valid && trk_ing_rsp_ready;
  wire credited_accept = ing_req_valid && trk_req_accept && ing_req[`MHN_RQ_CREDITED];

  always @(posedge clk) begin
    if (!rst_n) begin
      sender_reg       <= {COUNT_W{1'b0}};
      heads_due_reg    <= {COUNT_W{1'b0}};
      rsp_inflight_reg <= {COUNT_W{1'b0}};
      init_reg         <= 1'b0;
      settled_reg      <= 3'd0;
      take_reg         <= 1'b0;
    end else begin
      take_reg         <= dut.l0_take;
      sender_reg       <= sender_reg + s_req_lcrdv - s_req_flitv;
      heads_due_reg    <= heads_due_reg + credited_accept - trk_pcrd_release;
      rsp_inflight_reg <= rsp_inflight_reg + rsp_take - trk_ing_rsp_sent;
      init_reg         <= sf_init_done;
      if (dut.l0_take) begin
        settled_reg <= 3'd0;
      end else if (init_reg && settled_reg != SLOTS) begin
        settled_reg <= settled_reg + 3'd1;
      end
    end
  end

  always @(*) begin
    if (!started_reg) begin
      assume (!rst_n);
    end
    if (rst_n) begin
      assume (!init_reg || sf_init_done);
      assume (!s_req_flitv || sender_reg != {COUNT_W{1'b0}});
      assume (!(trk_req_accept && trk_req_retry));
      assume (!(ing_req_valid && ing_req[`MHN_RQ_CREDITED] && trk_req_retry));
      assume (!trk_owe_valid || trk_owe_slot[`MHN_SLOT_W-1:1] == {(`MHN_SLOT_W - 1) {1'b0}});
      assume (!trk_pcrd_release || heads_due_reg != {COUNT_W{1'b0}});
      assume (!trk_ing_rsp_sent || rsp_inflight_reg != {COUNT_W{1'b0}});
      assume (rsp_inflight_reg != {COUNT_W{1'b1}});
    end
  end

  // PROTOCOL CREDIT SLOTS
  // Each slot is followed from its issue to its use by a request or its
  // reclaim after the timeout.
  localparam integer GRANT_N = `MHN_PCRD_MAX;
  wire              grant_issue = dut.grant_issue;
  wire              use_valid = dut.u_credit.use_valid;
  wire              use_idx = dut.u_credit.use_idx;
  wire              expired_take = dut.u_credit.expired_take;
  wire              expired_idx = dut.u_credit.expired_idx;
  wire              free_idx = dut.u_credit.free_idx;
  reg  [GRANT_N-1:0] out_reg;  // issued, neither used nor reclaimed
  integer s;

  // CREDITS OF SLOTS TAKEN OFF AND EXPIRED GRANTS
  // A credit in its wait whose source is invalid or quarantined, and whose
  // request L1 does not hold, must be gone in the next cycle. An expired
  // grant must mark its source until QUAR_STATUS shows it.
  wire [`MHN_SLOT_N-1:0] slot_off = ~er_node_valid | quarantine_view;
  reg  [GRANT_N-1:0] off_due_reg;
  reg                expired_reg;
  reg  [`MHN_SLOT_W-1:0] expired_src_reg;
  wire [GRANT_N-1:0] off_due;

  assign off_due[0] = dut.u_credit.state_reg[0] == 3'd3 && slot_off[dut.u_credit.src_reg[0]] &&
      !(dut.u_credit.hold_valid && !dut.u_credit.hold_idx);
  assign off_due[1] = dut.u_credit.state_reg[1] == 3'd3 && slot_off[dut.u_credit.src_reg[1]] &&
      !(dut.u_credit.hold_valid && dut.u_credit.hold_idx);

  always @(posedge clk) begin
    if (!rst_n) begin
      off_due_reg     <= {GRANT_N{1'b0}};
      expired_reg     <= 1'b0;
      expired_src_reg <= {`MHN_SLOT_W{1'b0}};
    end else begin
      off_due_reg     <= off_due;
      expired_reg     <= expired_take;
      expired_src_reg <= dut.u_credit.src_reg[expired_idx];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      out_reg <= {GRANT_N{1'b0}};
    end else begin
      for (s = 0; s < GRANT_N; s = s + 1) begin
        if ((use_valid && use_idx == s[0] && dut.u_credit.state_reg[s] == 3'd3) ||
            (expired_take && expired_idx == s[0]) || off_due[s]) begin
          out_reg[s] <= 1'b0;
        end
        if (grant_issue && free_idx == s[0]) begin
          out_reg[s] <= 1'b1;
        end
      end
    end
  end

  wire [1:0] out_count = {1'b0, out_reg[0]} + {1'b0, out_reg[1]};
  wire [2:0] held_count = {1'b0, dut.u_credit.busy_count} + {1'b0, dut.u_credit.arrived_reg};
  wire [`MHN_SLOT_W-1:0] grant_slot = dut.u_credit.cand_slot_reg;

  // PROPERTIES
  wire [COUNT_W-1:0] occupancy = {{(COUNT_W - 1) {1'b0}}, dut.l0_valid_reg} + {1'b0, dut.tail_count_reg};

  always @(*) begin
    if (started_reg && rst_n) begin
      // link credits: every slot is at the sender, on its way back or holding a flit
      assert (dut.crd_held_reg == sender_reg + s_req_lcrdv + occupancy);
      assert (dut.crd_held_reg <= SLOTS);
      // a slot freed by a take goes back at once, and an idle link holds every slot
      assert (!take_reg || s_req_lcrdv);
      assert (settled_reg != SLOTS || dut.crd_held_reg == SLOTS);

      // protocol credits: never more than the maximum, each spent or reclaimed once
      assert (held_count <= GRANT_N);
      assert (out_count == dut.u_credit.busy_count);
      for (s = 0; s < GRANT_N; s = s + 1) begin
        assert (out_reg[s] == (dut.u_credit.state_reg[s] != 3'd0));
      end
      assert (!use_valid || dut.u_credit.state_reg[use_idx] == 3'd3);
      assert (!grant_issue || !out_reg[free_idx]);
      assert (dut.u_credit.arrived_reg == heads_due_reg);
      // a grant goes only to a live node that is owed one, outside the quarantine view
      assert (!grant_issue || (dut.u_credit.owed_reg[grant_slot] != 13'd0 && er_node_valid[grant_slot] &&
                               !quarantine_view[grant_slot]));
      // while a slot is owed a credit, one entry more than the grants hold is kept
      assert (ing_pcrd_reserve == dut.u_credit.reserve_count + {1'b0, dut.u_credit.cand_valid_reg});
      assert (!dut.u_credit.cand_valid_reg || ing_pcrd_reserve > dut.u_credit.reserve_count);
      // an invalid or quarantined slot is owed nothing and keeps no unused credit
      for (s = 0; s < 2; s = s + 1) begin
        assert (!slot_off[s] || !dut.u_credit.eligible[s]);
      end
      for (s = 0; s < GRANT_N; s = s + 1) begin
        assert (!off_due_reg[s] || dut.u_credit.state_reg[s] == 3'd0);
      end
      // an expired grant keeps its source out of service
      assert (!expired_reg || ing_timed_out[expired_src_reg]);
    end
  end

  // REACHABILITY
  always @(*) begin
    if (started_reg && rst_n) begin
      cover (held_count == GRANT_N && use_valid);
      cover (expired_take && out_reg == 2'b11);
      cover (off_due_reg != 2'b00 && held_count != 3'd0);
      cover (settled_reg == SLOTS && s_req_flitv && sender_reg == 1 && occupancy == SLOTS - 1);
    end
  end

endmodule
