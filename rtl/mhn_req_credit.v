// Protocol credit bookkeeping of the request ingress: owed sources, grants and their timeouts.

`include "mhn_defs.vh"

module mhn_req_credit (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire [`MHN_SLOT_N*`MHN_NID_W-1:0] er_node_nid,
    input  wire [           `MHN_SLOT_N-1:0] er_node_valid,
    input  wire [           `MHN_SLOT_N-1:0] er_quarantined,
    input  wire [           `MHN_SLOT_N-1:0] quarantine_view,
    input  wire [             `MHN_TO_W-1:0] er_to_credit,
    input  wire [              `MHN_TRK_W:0] trk_free_count,
    input  wire                              trk_grant_room,
    input  wire                              trk_pcrd_release,
    // credited request at the REQ port, which stops its grant's timer
    input  wire                              arrive_valid,
    input  wire [            `MHN_NID_W-1:0] arrive_nid,
    // granted credit lookup for the request in L1
    input  wire [           `MHN_SLOT_W-1:0] qry_slot,
    output reg                               qry_hit,
    output reg                               qry_idx,
    input  wire                              hold_valid,
    input  wire                              hold_idx,
    input  wire                              use_valid,
    input  wire                              use_idx,
    input  wire                              use_arrived,
    // RetryAck sent by the ingress or the tracker, so the source is owed a credit
    input  wire                              owe_valid,
    input  wire [           `MHN_SLOT_W-1:0] owe_slot,
    input  wire                              trk_owe_valid,
    input  wire [           `MHN_SLOT_W-1:0] trk_owe_slot,
    // PCrdGrant candidate and issue, RSP flits taken by the tracker and their arrival at m_rsp
    output wire                              grant_valid,
    output wire [            `MHN_NID_W-1:0] grant_nid,
    input  wire                              grant_issue,
    input  wire                              grant_taken,
    input  wire                              rsp_taken,
    input  wire                              rsp_at_port,
    // unused grant reclaimed
    output wire                              expired_valid,
    output wire [            `MHN_NID_W-1:0] expired_nid,
    input  wire                              expired_take,
    output wire [           `MHN_SLOT_N-1:0] timed_out,
    output wire [                       1:0] pcrd_reserve,
    output wire                              pcrd_next
);

  localparam integer GRANT_N = `MHN_PCRD_MAX;
  localparam integer OWED_W = 13;  // more than the TxnIDs of a source, saturating
  localparam integer STATE_W = 3;
  localparam integer AHEAD_W = 4;  // ingress RSP flits the tracker holds, checked by an assertion
  localparam [STATE_W-1:0] GS_FREE = 3'd0;  // grant slot states
  localparam [STATE_W-1:0] GS_PEND = 3'd1;  // chosen, PCrdGrant not yet taken by the tracker
  localparam [STATE_W-1:0] GS_SENT = 3'd2;  // taken, not yet valid at m_rsp
  localparam [STATE_W-1:0] GS_WAIT = 3'd3;  // valid at m_rsp, request not yet arrived
  localparam [STATE_W-1:0] GS_EXPIRED = 3'd4;  // timed out, fault not yet logged
  localparam [`MHN_TRK_W:0] BI_KEPT = `MHN_TRK_BI_RESERVE;
  localparam [2:0] GRANT_LIMIT = `MHN_PCRD_MAX;

  integer gi;
  integer qi;
  integer ai;
  integer si;
  integer pi;
  integer ui;
  integer ri;

  // SLOTS THAT HOLD NO CREDIT
  // An invalid or quarantined slot is owed nothing and its unused credits end.
  wire [`MHN_SLOT_N-1:0] slot_off = ~er_node_valid | quarantine_view;

  // OWED CREDITS PER SOURCE SLOT
  reg [OWED_W-1:0] owed_reg[0:`MHN_SLOT_N-1];
  reg [OWED_W-1:0] owed_next[0:`MHN_SLOT_N-1];
  reg [`MHN_SLOT_N-1:0] eligible;

  // GRANT SLOTS
  reg [STATE_W-1:0] state_reg[0:GRANT_N-1];
  reg [STATE_W-1:0] state_next[0:GRANT_N-1];
  reg [AHEAD_W-1:0] ahead_reg[0:GRANT_N-1];
  reg [AHEAD_W-1:0] ahead_next[0:GRANT_N-1];
  reg [`MHN_SLOT_W-1:0] src_reg[0:GRANT_N-1];
  reg [`MHN_SLOT_W-1:0] src_next[0:GRANT_N-1];
  reg [`MHN_NID_W-1:0] nid_reg[0:GRANT_N-1];
  reg [`MHN_NID_W-1:0] nid_next[0:GRANT_N-1];
  reg [`MHN_TO_W-1:0] timer_reg[0:GRANT_N-1];
  reg [`MHN_TO_W-1:0] timer_next[0:GRANT_N-1];
  reg [GRANT_N-1:0] seen_reg;
  reg [GRANT_N-1:0] seen_next;
  reg [1:0] arrived_reg;
  reg [1:0] arrived_next;

  // INGRESS RSP FLITS TAKEN BUT NOT YET AT M_RSP
  // The tracker sends them in the order it takes them, so a taken grant waits for the flits ahead.
  reg [AHEAD_W-1:0] inflight_reg;
  wire [AHEAD_W-1:0] inflight_after = inflight_reg - {{(AHEAD_W - 1) {1'b0}}, rsp_at_port};

  // ROUND-ROBIN CANDIDATE
  reg [`MHN_SLOT_W-1:0] rr_ptr_reg;
  reg [`MHN_SLOT_W-1:0] rr_ptr_next;
  reg cand_valid_reg;
  reg cand_valid_next;
  reg [`MHN_SLOT_W-1:0] cand_slot_reg;
  reg [`MHN_SLOT_W-1:0] cand_slot_next;
  reg issued_last_reg;

  // COUNTS
  reg [1:0] reserve_count;
  reg [1:0] busy_count;
  reg free_found;
  reg free_idx;
  reg expired_found;
  reg expired_idx;

  always @(*) begin
    reserve_count = 2'd0;
    busy_count    = 2'd0;
    free_found    = 1'b0;
    free_idx      = 1'b0;
    expired_found = 1'b0;
    expired_idx   = 1'b0;
    for (gi = GRANT_N - 1; gi >= 0; gi = gi - 1) begin
      if (state_reg[gi] == GS_PEND || state_reg[gi] == GS_SENT || state_reg[gi] == GS_WAIT) begin
        reserve_count = reserve_count + 2'd1;
      end
      if (state_reg[gi] != GS_FREE) begin
        busy_count = busy_count + 2'd1;
      end else begin
        free_found = 1'b1;
        free_idx   = gi[0];
      end
      if (state_reg[gi] == GS_EXPIRED) begin
        expired_found = 1'b1;
        expired_idx   = gi[0];
      end
    end
  end

  assign expired_valid = expired_found;
  assign expired_nid   = nid_reg[expired_idx];

  // UNUSED CREDITS OF SLOTS TAKEN OFF
  wire [GRANT_N-1:0] src_off;
  assign src_off[0] = slot_off[src_reg[0]];
  assign src_off[1] = slot_off[src_reg[1]];

  // EXPIRED GRANT
  // The source is quarantined at once, as for the other timeouts. The bit stays until QUAR_STATUS
  // shows the slot.
  reg [`MHN_SLOT_N-1:0] timed_out_reg;
  wire [`MHN_SLOT_N-1:0] timed_out_set = {{(`MHN_SLOT_N - 1) {1'b0}}, expired_valid} << src_reg[expired_idx];

  assign timed_out = timed_out_reg;

  // CREDIT LOOKUP
  // A request spends the credit its arrival stopped, else the oldest unused credit of its slot.
  reg [GRANT_N-1:0] qry_match;
  reg               older_first;

  always @(*) begin
    for (qi = 0; qi < GRANT_N; qi = qi + 1) begin
      qry_match[qi] = state_reg[qi] == GS_WAIT && src_reg[qi] == qry_slot;
    end
    older_first = (seen_reg[1] != seen_reg[0]) ? seen_reg[1] : (timer_reg[1] > timer_reg[0]);
    qry_hit     = |qry_match;
    qry_idx     = qry_match[1] && (!qry_match[0] || older_first);
  end

  // PORT ARRIVAL
  reg [GRANT_N-1:0] arrive_match;
  reg               arrive_idx;
  reg [GRANT_N-1:0] arrive_now;

  always @(*) begin
    for (ai = 0; ai < GRANT_N; ai = ai + 1) begin
      arrive_match[ai] = arrive_valid && state_reg[ai] == GS_WAIT && !seen_reg[ai] &&
          nid_reg[ai] == arrive_nid;
    end
    arrive_idx = arrive_match[1] && (!arrive_match[0] || timer_reg[1] > timer_reg[0]);
    for (ai = 0; ai < GRANT_N; ai = ai + 1) begin
      arrive_now[ai] = |arrive_match && arrive_idx == ai[0];
    end
  end

  // GRANT DECISION
  // While any slot is owed a credit the reserve holds one entry more, for the next grant, so the
  // tracker accepts a request with AllowRetry 1 only while that entry stays free. A grant therefore
  // never loses its entry to such a request, even in the cycle of the accept, and needs no margin.
  // While a release sweep runs, the tracker also asks a grant to leave the sweep's entries free.
  wire cand_ok = cand_valid_reg && eligible[cand_slot_reg];
  wire room = ({1'b0, busy_count} + {1'b0, arrived_reg}) < GRANT_LIMIT;
  wire entries_ok = trk_free_count > BI_KEPT + {{(`MHN_TRK_W - 1) {1'b0}}, reserve_count} && trk_grant_room;

  assign pcrd_reserve = reserve_count + {1'b0, cand_valid_reg};
  assign pcrd_next    = cand_valid_reg;

  assign grant_valid = cand_ok && room && entries_ok && free_found && !issued_last_reg;
  assign grant_nid = er_node_nid[cand_slot_reg*`MHN_NID_W+:`MHN_NID_W];

  // OWED COUNTERS
  // Both RetryAck sources may owe one slot a credit in one cycle.
  reg [OWED_W:0] owed_sum;
  always @(*) begin
    for (si = 0; si < `MHN_SLOT_N; si = si + 1) begin
      owed_next[si] = owed_reg[si];
      owed_sum = {1'b0, owed_reg[si]} + {{OWED_W{1'b0}}, owe_valid && owe_slot == si[`MHN_SLOT_W-1:0]} +
          {{OWED_W{1'b0}}, trk_owe_valid && trk_owe_slot == si[`MHN_SLOT_W-1:0]};
      if (slot_off[si]) begin
        owed_next[si] = {OWED_W{1'b0}};
      end else begin
        owed_next[si] = owed_sum[OWED_W] ? {OWED_W{1'b1}} : owed_sum[OWED_W-1:0];
        if (grant_issue && cand_slot_reg == si[`MHN_SLOT_W-1:0]) begin
          owed_next[si] = owed_next[si] - 1'b1;
        end
      end
      eligible[si] = owed_reg[si] != {OWED_W{1'b0}} && !slot_off[si];
    end
  end

  // ROUND-ROBIN PICK (registered, one cycle behind the owed counters)
  reg [`MHN_SLOT_N-1:0] upper;
  reg                   upper_found;
  reg [`MHN_SLOT_W-1:0] upper_slot;
  reg                   any_found;
  reg [`MHN_SLOT_W-1:0] any_slot;

  always @(*) begin
    upper       = eligible & ({`MHN_SLOT_N{1'b1}} << rr_ptr_reg);
    upper_found = 1'b0;
    upper_slot  = {`MHN_SLOT_W{1'b0}};
    any_found   = 1'b0;
    any_slot    = {`MHN_SLOT_W{1'b0}};
    for (pi = `MHN_SLOT_N - 1; pi >= 0; pi = pi - 1) begin
      if (upper[pi]) begin
        upper_found = 1'b1;
        upper_slot  = pi[`MHN_SLOT_W-1:0];
      end
      if (eligible[pi]) begin
        any_found = 1'b1;
        any_slot  = pi[`MHN_SLOT_W-1:0];
      end
    end
    cand_valid_next = any_found;
    cand_slot_next  = upper_found ? upper_slot : any_slot;
    rr_ptr_next     = grant_issue ? cand_slot_reg + 1'b1 : rr_ptr_reg;
  end

  // GRANT SLOT UPDATE
  always @(*) begin
    arrived_next = arrived_reg;
    if (use_valid && use_arrived) begin
      arrived_next = arrived_next + 2'd1;
    end
    if (trk_pcrd_release && arrived_next != 2'd0) begin
      arrived_next = arrived_next - 2'd1;
    end
    for (ui = 0; ui < GRANT_N; ui = ui + 1) begin
      state_next[ui] = state_reg[ui];
      src_next[ui]   = src_reg[ui];
      nid_next[ui]   = nid_reg[ui];
      timer_next[ui] = timer_reg[ui];
      seen_next[ui]  = seen_reg[ui];
      ahead_next[ui] = ahead_reg[ui];
      if (arrive_now[ui]) begin
        seen_next[ui] = 1'b1;
      end
      case (state_reg[ui])
        GS_FREE: begin
          if (grant_issue && free_idx == ui[0]) begin
            state_next[ui] = GS_PEND;
            src_next[ui]   = cand_slot_reg;
            nid_next[ui]   = grant_nid;
            timer_next[ui] = {`MHN_TO_W{1'b0}};
            seen_next[ui]  = 1'b0;
          end
        end
        GS_PEND: begin
          if (grant_taken) begin
            state_next[ui] = GS_SENT;
            ahead_next[ui] = inflight_after;
          end
        end
        // The timer reads 1 in the cycle after the grant was valid at m_rsp.
        GS_SENT: begin
          if (rsp_at_port && ahead_reg[ui] == {AHEAD_W{1'b0}}) begin
            state_next[ui] = GS_WAIT;
            timer_next[ui] = {{(`MHN_TO_W - 1) {1'b0}}, 1'b1};
          end else if (rsp_at_port) begin
            ahead_next[ui] = ahead_reg[ui] - 1'b1;
          end
        end
        // A credit whose request L1 holds stays until that request leaves.
        GS_WAIT: begin
          if (use_valid && use_idx == ui[0]) begin
            state_next[ui] = GS_FREE;
          end else if (src_off[ui] && !(hold_valid && hold_idx == ui[0])) begin
            state_next[ui] = GS_FREE;
          end else if (!seen_reg[ui] && !arrive_now[ui] && !(hold_valid && hold_idx == ui[0])) begin
            if (timer_reg[ui] >= er_to_credit) begin
              state_next[ui] = GS_EXPIRED;
            end else begin
              timer_next[ui] = timer_reg[ui] + 1'b1;
            end
          end
        end
        default: begin
          if (expired_take && expired_idx == ui[0]) begin
            state_next[ui] = GS_FREE;
          end
        end
      endcase
    end
  end

  // REGISTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      for (ri = 0; ri < `MHN_SLOT_N; ri = ri + 1) begin
        owed_reg[ri] <= {OWED_W{1'b0}};
      end
      for (ri = 0; ri < GRANT_N; ri = ri + 1) begin
        state_reg[ri] <= GS_FREE;
        ahead_reg[ri] <= {AHEAD_W{1'b0}};
        src_reg[ri]   <= {`MHN_SLOT_W{1'b0}};
        nid_reg[ri]   <= {`MHN_NID_W{1'b0}};
        timer_reg[ri] <= {`MHN_TO_W{1'b0}};
      end
      seen_reg        <= {GRANT_N{1'b0}};
      timed_out_reg   <= {`MHN_SLOT_N{1'b0}};
      arrived_reg     <= 2'd0;
      inflight_reg    <= {AHEAD_W{1'b0}};
      rr_ptr_reg      <= {`MHN_SLOT_W{1'b0}};
      cand_valid_reg  <= 1'b0;
      cand_slot_reg   <= {`MHN_SLOT_W{1'b0}};
      issued_last_reg <= 1'b0;
    end else begin
      for (ri = 0; ri < `MHN_SLOT_N; ri = ri + 1) begin
        owed_reg[ri] <= owed_next[ri];
      end
      for (ri = 0; ri < GRANT_N; ri = ri + 1) begin
        state_reg[ri] <= state_next[ri];
        ahead_reg[ri] <= ahead_next[ri];
        src_reg[ri]   <= src_next[ri];
        nid_reg[ri]   <= nid_next[ri];
        timer_reg[ri] <= timer_next[ri];
        seen_reg[ri]  <= seen_next[ri];
      end
      timed_out_reg   <= (timed_out_reg & ~er_quarantined & er_node_valid) | timed_out_set;
      arrived_reg     <= arrived_next;
      inflight_reg    <= inflight_after + {{(AHEAD_W - 1) {1'b0}}, rsp_taken};
      rr_ptr_reg      <= rr_ptr_next;
      cand_valid_reg  <= cand_valid_next;
      cand_slot_reg   <= cand_slot_next;
      issued_last_reg <= grant_issue;
    end
  end

endmodule
