// A partner that keeps the credit rules never spends the acknowledgement lane's last credit.

`include "mhn_defs.vh"

module mhn_ack_lane_credit_proof (
    input wire                  clk,
    input wire                  rst_n,
    input wire                  sf_init_done,
    input wire                  s_rsp_ack_flitv,
    input wire [`MHN_RSP_W-1:0] s_rsp_ack_flit,
    input wire                  trk_rin_take,
    input wire                  trk_ack_flt_valid,
    input wire [`MHN_FLT_W-1:0] trk_ack_flt
);

  localparam integer HELD_W = 5;

  wire                       s_rsp_ack_lcrdv;
  wire                       ack_rin_valid;
  wire [     `MHN_RSP_W-1:0] ack_rin_flit;
  wire [`MHN_ACK_WAIT_W-1:0] ack_rin_wait;
  wire                       ack_flt_valid;
  wire [     `MHN_FLT_W-1:0] ack_flt;

  mhn_ack_lane dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .sf_init_done     (sf_init_done),
      .s_rsp_ack_flitv  (s_rsp_ack_flitv),
      .s_rsp_ack_flit   (s_rsp_ack_flit),
      .s_rsp_ack_lcrdv  (s_rsp_ack_lcrdv),
      .ack_rin_valid    (ack_rin_valid),
      .ack_rin_flit     (ack_rin_flit),
      .ack_rin_wait     (ack_rin_wait),
      .trk_rin_take     (trk_rin_take),
      .trk_ack_flt_valid(trk_ack_flt_valid),
      .trk_ack_flt      (trk_ack_flt),
      .ack_flt_valid    (ack_flt_valid),
      .ack_flt          (ack_flt)
  );

  // RESET FIRST
  reg started_reg = 1'b0;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  // PARTNER CREDITS
  // Counted from the port pulses, as the partner and the cover point count them
  reg [HELD_W-1:0] held_reg;
  reg              init_seen_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      held_reg      <= {HELD_W{1'b0}};
      init_seen_reg <= 1'b0;
    end else begin
      held_reg <= held_reg + {{(HELD_W - 1) {1'b0}}, s_rsp_ack_lcrdv} -
          {{(HELD_W - 1) {1'b0}}, s_rsp_ack_flitv};
      if (sf_init_done) begin
        init_seen_reg <= 1'b1;
      end
    end
  end

  // PARTNER AND FILTER RULES
  // The filter's init flag stays set until the next reset.
  always @(*) begin
    if (!started_reg) begin
      assume (!rst_n);
    end
    if (rst_n) begin
      assume (!s_rsp_ack_flitv || held_reg != {HELD_W{1'b0}});
      assume (!init_seen_reg || sf_init_done);
    end
  end

  // CREDIT FLOOR
  // Credits held after the flit of this cycle, counting this cycle's pulse
  wire [HELD_W-1:0] held_after = held_reg + {{(HELD_W - 1) {1'b0}}, s_rsp_ack_lcrdv} -
      {{(HELD_W - 1) {1'b0}}, s_rsp_ack_flitv};

  always @(*) begin
    if (rst_n && started_reg) begin
      if (s_rsp_ack_flitv) begin
        assert (held_after != {HELD_W{1'b0}});
      end
      assert (held_reg <= `MHN_ACK_IN_CRD);
    end
  end

  // Non-vacuity: a flit that leaves one credit, and one in a long burst
  always @(posedge clk) begin
    if (rst_n && started_reg) begin
      cover (s_rsp_ack_flitv && held_after == 1);
      cover (s_rsp_ack_flitv && held_after == 5 && $past(s_rsp_ack_flitv) &&
             $past(s_rsp_ack_flitv, 2) && $past(s_rsp_ack_flitv, 3));
    end
  end

endmodule
