// RSP output arbiter between tracker responses and ingress flits, with the link credit count.

`include "mhn_defs.vh"

module mhn_tracker_rsp_arb (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  trk_valid,
    input  wire [`MHN_RSP_W-1:0] trk_flit,
    output wire                  trk_ready,
    input  wire                  ing_valid,
    input  wire [`MHN_RSP_W-1:0] ing_flit,
    output wire                  ing_ready,
    output wire                  ing_sent,
    output wire                  m_rsp_flitv,
    output wire [`MHN_RSP_W-1:0] m_rsp_flit,
    input  wire                  m_rsp_lcrdv
);

  // LINK CREDITS
  reg  [`MHN_CRD_W-1:0] credit_reg;
  reg  [`MHN_CRD_W-1:0] credit_next;
  wire                  can_send = (credit_reg != {`MHN_CRD_W{1'b0}});

  // TWO-WAY ROUND ROBIN
  reg                   ing_first_reg;
  reg                   ing_first_next;
  wire                  pick_ing = ing_valid & (ing_first_reg | ~trk_valid);
  wire                  send = can_send & (trk_valid | ing_valid);

  assign ing_ready = send & pick_ing;
  assign trk_ready = send & ~pick_ing;

  // OUTPUT REGISTER
  // ingress_sent_reg marks the cycle an ingress flit is valid at m_rsp.
  reg                  ingress_sent_reg;
  reg                  flitv_reg;
  reg [`MHN_RSP_W-1:0] flit_reg;

  always @(*) begin
    credit_next       = credit_reg + {{(`MHN_CRD_W - 1) {1'b0}}, m_rsp_lcrdv} -
        {{(`MHN_CRD_W - 1) {1'b0}}, send};
    ing_first_next = ing_first_reg;
    if (send) begin
      ing_first_next = ~pick_ing;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      credit_reg       <= {`MHN_CRD_W{1'b0}};
      ing_first_reg    <= 1'b0;
      flitv_reg        <= 1'b0;
      ingress_sent_reg <= 1'b0;
      flit_reg         <= {`MHN_RSP_W{1'b0}};
    end else begin
      credit_reg       <= credit_next;
      ing_first_reg    <= ing_first_next;
      flitv_reg        <= send;
      ingress_sent_reg <= ing_ready;
      if (send) begin
        flit_reg <= pick_ing ? ing_flit : trk_flit;
      end
    end
  end

  assign m_rsp_flitv = flitv_reg;
  assign ing_sent    = ingress_sent_reg;
  assign m_rsp_flit  = flit_reg;

endmodule
