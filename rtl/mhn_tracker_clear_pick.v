// Buffer line clear and protocol credit release picks of the tracker entries.

`include "mhn_defs.vh"

module mhn_tracker_clear_pick (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire [`MHN_TRK_N-1:0] valid_reg,
    input  wire [`MHN_TRK_N-1:0] line_clear_queued_reg,
    input  wire [`MHN_TRK_N-1:0] credit_release_pending_reg,
    input  wire                  trk_req_accept,
    input  wire [`MHN_TRK_W-1:0] alloc_index,
    output wire                  trk_alloc_valid,
    output wire [`MHN_TRK_W-1:0] trk_alloc_trk,
    output wire                  trk_clear_valid,
    output wire [`MHN_TRK_W-1:0] trk_clear_trk,
    output wire                  line_clear_fire,
    output wire [`MHN_TRK_N-1:0] line_clear_grant,
    output wire                  credit_release_fire,
    output wire [`MHN_TRK_N-1:0] credit_release_grant,
    output wire                  trk_pcrd_release
);

  localparam integer N = `MHN_TRK_N;
  localparam integer TW = `MHN_TRK_W;
  wire [TW-1:0] line_clear_index;
  wire [TW-1:0] credit_release_index;

  // BUFFER LINE CLEAR
  // Request entries clear their line in L2 on the allocation port. Back-invalidation and
  // sweep entries take a later cycle on the second port, so neither kind waits for the other.
  // The line clear and credit head picks are registered a cycle ahead of their
  // grants, since a 128-entry pick leaves the entry update no time in its own
  // cycle. A held pick is granted only while its entry still asks, and it is
  // kept out of the next pick.
  reg request_clear_valid_reg;
  reg [TW-1:0] request_clear_trk_reg;
  reg line_clear_valid_reg;
  reg [TW-1:0] line_clear_trk_reg;
  reg [N-1:0] line_clear_pick_reg;
  reg [TW-1:0] line_clear_pick_index_reg;
  wire [N-1:0] line_clear_request = valid_reg & line_clear_queued_reg;
  /* verilator lint_off UNUSEDSIGNAL */  // the held pick is qualified by the request instead
  wire line_clear_pick_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [N-1:0] line_clear_pick;
  assign line_clear_grant = line_clear_pick_reg & line_clear_request;
  assign line_clear_fire  = |line_clear_grant;
  mhn_rr_arbiter #(
      .N(N),
      .W(TW)
  ) u_pick_line_clear (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (line_clear_request & ~line_clear_pick_reg),
      .take       (1'b1),
      .grant_valid(line_clear_pick_valid),
      .grant      (line_clear_pick),
      .grant_index(line_clear_index)
  );
  always @(posedge clk) begin
    if (!rst_n) begin
      request_clear_valid_reg   <= 1'b0;
      request_clear_trk_reg     <= {TW{1'b0}};
      line_clear_valid_reg      <= 1'b0;
      line_clear_trk_reg        <= {TW{1'b0}};
      line_clear_pick_reg       <= {N{1'b0}};
      line_clear_pick_index_reg <= {TW{1'b0}};
    end else begin
      request_clear_valid_reg   <= trk_req_accept;
      request_clear_trk_reg     <= alloc_index;
      line_clear_valid_reg      <= line_clear_fire;
      line_clear_trk_reg        <= line_clear_pick_index_reg;
      line_clear_pick_reg       <= line_clear_pick;
      line_clear_pick_index_reg <= line_clear_index;
    end
  end
  assign trk_alloc_valid = request_clear_valid_reg;
  assign trk_alloc_trk   = request_clear_trk_reg;
  assign trk_clear_valid = line_clear_valid_reg;
  assign trk_clear_trk   = line_clear_trk_reg;

  // PROTOCOL CREDIT RELEASE REPORT
  // The report outlives the entry, which may retire in its release cycle.
  reg [N-1:0] credit_release_pick_reg;
  wire [N-1:0] credit_release_request = credit_release_pending_reg;
  /* verilator lint_off UNUSEDSIGNAL */  // the held pick is qualified by the request instead
  wire credit_release_pick_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [N-1:0] credit_release_pick;
  assign credit_release_grant = credit_release_pick_reg & credit_release_request;
  assign credit_release_fire  = |credit_release_grant;
  mhn_rr_arbiter #(
      .N(N),
      .W(TW)
  ) u_pick_credit_release (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (credit_release_request & ~credit_release_pick_reg),
      .take       (1'b1),
      .grant_valid(credit_release_pick_valid),
      .grant      (credit_release_pick),
      .grant_index(credit_release_index)
  );
  reg credit_release_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      credit_release_reg      <= 1'b0;
      credit_release_pick_reg <= {N{1'b0}};
    end else begin
      credit_release_reg      <= credit_release_fire;
      credit_release_pick_reg <= credit_release_pick;
    end
  end
  assign trk_pcrd_release = credit_release_reg;

  /* verilator lint_off UNUSEDSIGNAL */  // entries take the credit release pick by its one-hot grant
  wire unused_credit_release = &{1'b0, credit_release_index};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
