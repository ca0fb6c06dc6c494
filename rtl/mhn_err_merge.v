// Waiting fault records, merged by class and source node and written oldest first.

`include "mhn_defs.vh"

module mhn_err_merge #(
    parameter integer SRC_N    = 9,
    parameter integer ENTRY_N  = 45,  // a multiple of SRC_N
    parameter integer PTR_W    = 6,
    parameter integer MERGED_W = 9
) (
    input wire clk,
    input wire rst_n,
    input wire [SRC_N-1:0] in_valid,
    input wire [SRC_N*`MHN_FLT_W-1:0] in_flt,
    output wire [SRC_N-1:0] in_lost,  // sources of the previous cycle that found no record
    output wire out_valid,
    output wire [`MHN_FLT_W-1:0] out_flt,  // no repeats and no line offset
    output wire [MERGED_W-1:0] out_merged
);

  localparam integer RANK_W = 4;
  localparam integer ADD_W = RANK_W + `MHN_FLT_REPEAT_W;  // faults of one cycle, with repeats
  localparam integer OFFSET_W = `MHN_PA_W - `MHN_LINE_W;
  localparam integer OPCODE_W = 7;

  // STORED FIELDS
  localparam integer DATA_TXN_LSB = 0;
  localparam integer DATA_OPCODE_LSB = DATA_TXN_LSB + `MHN_TXN_W;
  localparam integer DATA_LINE_LSB = DATA_OPCODE_LSB + OPCODE_W;
  localparam integer DATA_TRK_LSB = DATA_LINE_LSB + `MHN_LINE_W;
  localparam integer DATA_TRKV = DATA_TRK_LSB + `MHN_TRK_W;
  localparam integer DATA_W = DATA_TRKV + 1;
  localparam integer LANE_N = SRC_N;
  localparam integer LANE_W = RANK_W;
  localparam [PTR_W:0] ENTRIES = ENTRY_N[PTR_W:0];
  localparam [PTR_W:0] LAST_WIDE = ENTRIES - 1'b1;
  localparam [PTR_W-1:0] LAST = LAST_WIDE[PTR_W-1:0];
  localparam [MERGED_W-1:0] MERGED_MAX = {MERGED_W{1'b1}};

  function automatic no_source_of;
    input [`MHN_FC_W-1:0] class_code;
    begin
      no_source_of = class_code == `MHN_FC_AXI_RD_ERR || class_code == `MHN_FC_AXI_WR_ERR ||
          class_code == `MHN_FC_AXI_WR_LOST;
    end
  endfunction

  // Class and node are kept apart from the rest of the record, which is read only at write-out.
  function automatic [DATA_W-1:0] data_of;
    /* verilator lint_off UNUSEDSIGNAL */  // class, node, repeats and line offset go elsewhere
    input [`MHN_FLT_W-1:0] flt;
    reg [`MHN_PA_W-1:0] addr;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      addr = flt[`MHN_FLT_ADDR];
      data_of = {
        flt[`MHN_FLT_TRKV],
        flt[`MHN_FLT_TRK],
        addr[`MHN_PA_W-1:OFFSET_W],
        flt[`MHN_FLT_OPCODE],
        flt[`MHN_FLT_TXN]
      };
    end
  endfunction

  // WAITING RECORDS
  // Entry e sits in lane e mod SRC_N. Up to SRC_N records open in one cycle at consecutive
  // entries, so each lane takes at most one of them and an entry needs no selection of its own.
  reg [ENTRY_N-1:0] valid_reg;
  reg [`MHN_FC_W-1:0] class_reg[0:ENTRY_N-1];
  reg [`MHN_NID_W-1:0] nid_reg[0:ENTRY_N-1];
  reg [ENTRY_N-1:0] no_source_reg;
  reg [DATA_W-1:0] data_reg[0:ENTRY_N-1];
  reg [MERGED_W-1:0] merged_reg[0:ENTRY_N-1];
  reg [PTR_W-1:0] head_reg;
  reg [ENTRY_N-1:0] head_onehot_reg;
  reg [ENTRY_N-1:0] tail_onehot_reg;
  reg [PTR_W:0] count_reg;

  // The head leaves in every cycle it is valid, so it takes no more merges.
  wire head_leaves = count_reg != {(PTR_W + 1) {1'b0}};
  wire [PTR_W:0] free_slots = ENTRIES - count_reg + {{PTR_W{1'b0}}, head_leaves};
  wire [ENTRY_N-1:0] entry_live = valid_reg & ~(head_onehot_reg &{ENTRY_N{head_leaves}});

  // OUTPUT RECORD
  wire [DATA_W-1:0] head_data = data_reg[head_reg];
  reg [`MHN_FLT_W-1:0] head_flt;

  always @(*) begin
    head_flt = {`MHN_FLT_W{1'b0}};
    head_flt[`MHN_FLT_CLASS] = class_reg[head_reg];
    head_flt[`MHN_FLT_NID] = nid_reg[head_reg];
    head_flt[`MHN_FLT_TXN] = head_data[DATA_TXN_LSB+:`MHN_TXN_W];
    head_flt[`MHN_FLT_OPCODE] = head_data[DATA_OPCODE_LSB+:OPCODE_W];
    head_flt[`MHN_FLT_ADDR] = {head_data[DATA_LINE_LSB+:`MHN_LINE_W], {OFFSET_W{1'b0}}};
    head_flt[`MHN_FLT_TRK] = head_data[DATA_TRK_LSB+:`MHN_TRK_W];
    head_flt[`MHN_FLT_TRKV] = head_data[DATA_TRKV];
  end

  assign out_valid  = head_leaves;
  assign out_flt    = head_flt;
  assign out_merged = merged_reg[head_reg];

  // SOURCE FIELDS
  reg [`MHN_FC_W-1:0] in_class[0:SRC_N-1];
  reg [`MHN_NID_W-1:0] in_nid[0:SRC_N-1];
  reg [SRC_N-1:0] in_no_source;
  reg [ADD_W-1:0] in_repeat[0:SRC_N-1];
  reg [ADD_W-1:0] in_faults[0:SRC_N-1];

  always @(*) begin : source_fields
    integer s;

    for (s = 0; s < SRC_N; s = s + 1) begin
      in_class[s] = in_flt[s*`MHN_FLT_W+:`MHN_FC_W];
      in_nid[s] = in_flt[s*`MHN_FLT_W+`MHN_FC_W+:`MHN_NID_W];
      in_no_source[s] = no_source_of(in_class[s]);
      in_repeat[s] = {
        {(ADD_W - `MHN_FLT_REPEAT_W) {1'b0}},
        in_flt[s*`MHN_FLT_W+`MHN_FLT_REPEAT_LSB+:`MHN_FLT_REPEAT_W]
      };
      in_faults[s] = in_repeat[s] + 1'b1;
    end
  end

  // COMPARE STAGE
  // A record is compared one cycle before the source can merge into it. The record at the head and
  // the one behind it are left out, because both have left or are leaving by then. Records opened
  // in the compare cycle are found through the sources that open them (see below).
  reg [ENTRY_N-1:0] entry_stays;
  reg [SRC_N*ENTRY_N-1:0] match_next;
  reg [SRC_N-1:0] hit_old_next;
  reg [SRC_N*SRC_N-1:0] same_next;
  reg [SRC_N-1:0] earlier_same_next;
  reg [ADD_W-1:0] extra_next[0:SRC_N-1];

  always @(*) begin : compare_stage
    integer s;
    integer q;
    integer e;

    for (e = 0; e < ENTRY_N; e = e + 1) begin
      entry_stays[e] = valid_reg[e] && !head_onehot_reg[e] &&
          !head_onehot_reg[(e+ENTRY_N-1)%ENTRY_N];
    end
    for (s = 0; s < SRC_N; s = s + 1) begin
      hit_old_next[s] = 1'b0;
      for (e = 0; e < ENTRY_N; e = e + 1) begin
        match_next[s*ENTRY_N+e] = in_valid[s] && entry_stays[e] && class_reg[e] == in_class[s] &&
            (no_source_reg[e] || nid_reg[e] == in_nid[s]);
        hit_old_next[s] = hit_old_next[s] || match_next[s*ENTRY_N+e];
      end
    end

    // The lowest source of a new key opens the record, and the others with that key join it at
    // once. A record that carries repeats brings them along.
    for (s = 0; s < SRC_N; s = s + 1) begin
      for (q = 0; q < SRC_N; q = q + 1) begin
        same_next[s*SRC_N+q] = in_valid[s] && in_valid[q] && in_class[s] == in_class[q] &&
            (in_no_source[s] || in_nid[s] == in_nid[q]);
      end
    end
    for (s = 0; s < SRC_N; s = s + 1) begin
      earlier_same_next[s] = 1'b0;
      extra_next[s] = in_repeat[s];
      for (q = 0; q < SRC_N; q = q + 1) begin
        if (q < s) begin
          earlier_same_next[s] = earlier_same_next[s] || same_next[s*SRC_N+q];
        end
        if (q > s) begin
          extra_next[s] = extra_next[s] + (in_faults[q] & {ADD_W{same_next[s*SRC_N+q]}});
        end
      end
    end
  end

  // MERGE STAGE SOURCES
  reg [SRC_N-1:0] stage_valid_reg;
  reg [`MHN_FC_W-1:0] stage_class_reg[0:SRC_N-1];
  reg [`MHN_NID_W-1:0] stage_nid_reg[0:SRC_N-1];
  reg [SRC_N-1:0] stage_no_source_reg;
  reg [DATA_W-1:0] stage_data_reg[0:SRC_N-1];
  reg [ADD_W-1:0] extra_reg[0:SRC_N-1];
  reg [SRC_N*ENTRY_N-1:0] match_reg;
  reg [SRC_N*SRC_N-1:0] same;
  reg [SRC_N-1:0] earlier_same;
  reg [SRC_N-1:0] hit;
  reg [SRC_N*LANE_N-1:0] lane_match_reg;
  reg [ENTRY_N-1:0] entry_new_reg;

  // SOURCES OF BOTH STAGES
  // A compare-stage source with the key of a merge-stage source that opens a record now merges
  // into that record in the next cycle. The lane tells the entry, and the record at rank 0 is left
  // out when it will be the head that leaves in that cycle.
  reg [SRC_N*SRC_N-1:0] prior_same;

  always @(*) begin : prior_compare
    integer s;
    integer q;

    for (s = 0; s < SRC_N; s = s + 1) begin
      for (q = 0; q < SRC_N; q = q + 1) begin
        prior_same[s*SRC_N+q] = in_valid[s] && stage_valid_reg[q] &&
            in_class[s] == stage_class_reg[q] &&
            (in_no_source[s] || in_nid[s] == stage_nid_reg[q]);
      end
    end
  end

  // ALLOCATION
  // The first sources of new keys take the free records from the tail on, in source order. The
  // ranks are prefix counts of the first sources, summed by doubling spans, and whether a rank finds
  // room depends on the free count alone.
  reg [SRC_N-1:0] first;
  reg [RANK_W-1:0] prefix[0:SRC_N-1];
  reg [RANK_W-1:0] rank[0:SRC_N-1];
  reg [SRC_N-1:0] room;
  reg [SRC_N-1:0] alloc;
  reg [RANK_W-1:0] alloc_count;
  reg [SRC_N-1:0] lost;

  // A rank is below SRC_N, so it always finds room when SRC_N records are
  // free, and otherwise the low bits of the free count decide.
  wire free_many = free_slots >= SRC_N[PTR_W:0];
  wire [RANK_W-1:0] free_low = free_slots[RANK_W-1:0];

  always @(*) begin : allocation
    integer s;
    integer q;
    integer span;

    for (s = 0; s < SRC_N; s = s + 1) begin
      first[s]  = stage_valid_reg[s] && !hit[s] && !earlier_same[s];
      prefix[s] = {{(RANK_W - 1) {1'b0}}, first[s]};
    end
    for (span = 1; span < SRC_N; span = span * 2) begin
      for (s = SRC_N - 1; s >= span; s = s - 1) begin
        prefix[s] = prefix[s] + prefix[s-span];
      end
    end
    alloc_count = {RANK_W{1'b0}};
    for (s = 0; s < SRC_N; s = s + 1) begin
      if (s == 0) begin
        rank[s] = {RANK_W{1'b0}};
      end else begin
        rank[s] = prefix[s-1];
      end
      room[s]     = free_many || rank[s] < free_low;
      alloc[s]    = first[s] && room[s];
      alloc_count = alloc_count + {{(RANK_W - 1) {1'b0}}, alloc[s]};
    end
    for (s = 0; s < SRC_N; s = s + 1) begin
      lost[s] = first[s] && !room[s];
      for (q = 0; q < SRC_N; q = q + 1) begin
        if (q < s && first[q] && !room[q] && same[s*SRC_N+q]) begin
          lost[s] = 1'b1;
        end
      end
    end
  end

  assign in_lost = lost;

  // LANES
  // The tail lane is the tail entry mod SRC_N, and lane j takes the record at distance
  // (j - tail lane) mod SRC_N.
  reg [LANE_N-1:0] tail_lane;
  reg [LANE_W-1:0] lane_distance[0:LANE_N-1];
  reg [ENTRY_N-1:0] window;
  reg [SRC_N*LANE_N-1:0] pick;
  reg [LANE_N-1:0] lane_valid;
  reg [DATA_W-1:0] lane_data[0:LANE_N-1];
  reg [`MHN_FC_W-1:0] lane_class[0:LANE_N-1];
  reg [`MHN_NID_W-1:0] lane_nid[0:LANE_N-1];
  reg [LANE_N-1:0] lane_no_source;
  reg [ADD_W-1:0] lane_extra[0:LANE_N-1];
  reg head_next_is_new;
  reg [SRC_N*LANE_N-1:0] lane_match_next;
  reg [SRC_N-1:0] hit_new_next;

  always @(*) begin : lanes
    integer s;
    integer q;
    integer e;
    integer d;
    integer j;

    for (j = 0; j < LANE_N; j = j + 1) begin
      tail_lane[j] = 1'b0;
      for (e = j; e < ENTRY_N; e = e + LANE_N) begin
        tail_lane[j] = tail_lane[j] || tail_onehot_reg[e];
      end
    end
    for (j = 0; j < LANE_N; j = j + 1) begin
      lane_distance[j] = {LANE_W{1'b0}};
      for (d = 0; d < LANE_N; d = d + 1) begin
        lane_distance[j] = lane_distance[j] |
            (d[LANE_W-1:0] & {LANE_W{tail_lane[(j+LANE_N-d)%LANE_N]}});
      end
    end
    for (e = 0; e < ENTRY_N; e = e + 1) begin
      window[e] = 1'b0;
      for (d = 0; d < LANE_N; d = d + 1) begin
        window[e] = window[e] || tail_onehot_reg[(e+ENTRY_N-d)%ENTRY_N];
      end
    end

    head_next_is_new = count_reg <= {{PTR_W{1'b0}}, 1'b1};
    for (j = 0; j < LANE_N; j = j + 1) begin
      lane_valid[j]     = 1'b0;
      lane_data[j]      = {DATA_W{1'b0}};
      lane_class[j]     = {`MHN_FC_W{1'b0}};
      lane_nid[j]       = {`MHN_NID_W{1'b0}};
      lane_no_source[j] = 1'b0;
      lane_extra[j]     = {ADD_W{1'b0}};
      for (s = 0; s < SRC_N; s = s + 1) begin
        pick[s*LANE_N+j] = alloc[s] && rank[s] == lane_distance[j];
        lane_valid[j] = lane_valid[j] || pick[s*LANE_N+j];
        lane_data[j] = lane_data[j] | (stage_data_reg[s] & {DATA_W{pick[s*LANE_N+j]}});
        lane_class[j] = lane_class[j] | (stage_class_reg[s] & {`MHN_FC_W{pick[s*LANE_N+j]}});
        lane_nid[j] = lane_nid[j] | (stage_nid_reg[s] & {`MHN_NID_W{pick[s*LANE_N+j]}});
        lane_no_source[j] = lane_no_source[j] || (stage_no_source_reg[s] && pick[s*LANE_N+j]);
        lane_extra[j] = lane_extra[j] | (extra_reg[s] & {ADD_W{pick[s*LANE_N+j]}});
      end
    end

    for (s = 0; s < SRC_N; s = s + 1) begin
      hit_new_next[s] = 1'b0;
      for (j = 0; j < LANE_N; j = j + 1) begin
        lane_match_next[s*LANE_N+j] = 1'b0;
        for (q = 0; q < SRC_N; q = q + 1) begin
          if (prior_same[s*SRC_N+q] && pick[q*LANE_N+j] &&
              !(head_next_is_new && rank[q] == {RANK_W{1'b0}})) begin
            lane_match_next[s*LANE_N+j] = 1'b1;
          end
        end
        hit_new_next[s] = hit_new_next[s] || lane_match_next[s*LANE_N+j];
      end
    end
  end

  // ENTRY UPDATE
  // Only the lowest source of a key adds, and it adds the faults of the whole key group.
  reg [SRC_N*ENTRY_N-1:0] match;
  reg [ENTRY_N-1:0] entry_alloc;
  reg [ADD_W-1:0] group_faults[0:SRC_N-1];
  reg [ADD_W-1:0] merge_add;
  reg [MERGED_W:0] merged_sum;
  reg [MERGED_W-1:0] merged_next[0:ENTRY_N-1];

  always @(*) begin : entry_update
    integer s;
    integer e;

    for (s = 0; s < SRC_N; s = s + 1) begin
      group_faults[s] = extra_reg[s] + 1'b1;
    end
    for (e = 0; e < ENTRY_N; e = e + 1) begin
      entry_alloc[e] = lane_valid[e%LANE_N] && window[e];
      merge_add = {ADD_W{1'b0}};
      for (s = 0; s < SRC_N; s = s + 1) begin
        match[s*ENTRY_N+e] = match_reg[s*ENTRY_N+e] ||
            (entry_new_reg[e] && lane_match_reg[s*LANE_N+e%LANE_N]);
        merge_add = merge_add | (group_faults[s] & {ADD_W{match[s*ENTRY_N+e] && !earlier_same[s]}});
      end
      merged_sum = {1'b0, merged_reg[e]} + {{(MERGED_W + 1 - ADD_W) {1'b0}}, merge_add};
      merged_next[e] = merged_sum[MERGED_W] ? MERGED_MAX : merged_sum[MERGED_W-1:0];
    end
  end

  // POINTERS
  reg [ENTRY_N-1:0] tail_onehot_next;

  always @(*) begin : pointers
    integer e;
    integer d;

    for (e = 0; e < ENTRY_N; e = e + 1) begin
      tail_onehot_next[e] = 1'b0;
      for (d = 0; d <= SRC_N; d = d + 1) begin
        tail_onehot_next[e] = tail_onehot_next[e] ||
            (alloc_count == d[RANK_W-1:0] && tail_onehot_reg[(e+ENTRY_N-d)%ENTRY_N]);
      end
    end
  end

  wire [PTR_W-1:0] head_next = (head_reg == LAST) ? {PTR_W{1'b0}} : head_reg + 1'b1;
  wire [ENTRY_N-1:0] head_onehot_next = {head_onehot_reg[ENTRY_N-2:0], head_onehot_reg[ENTRY_N-1]};
  wire [PTR_W:0] count_next = count_reg - {{PTR_W{1'b0}}, head_leaves} +
      {{(PTR_W + 1 - RANK_W) {1'b0}}, alloc_count};

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg       <= {ENTRY_N{1'b0}};
      head_reg        <= {PTR_W{1'b0}};
      head_onehot_reg <= {{(ENTRY_N - 1) {1'b0}}, 1'b1};
      tail_onehot_reg <= {{(ENTRY_N - 1) {1'b0}}, 1'b1};
      count_reg       <= {(PTR_W + 1) {1'b0}};
      stage_valid_reg <= {SRC_N{1'b0}};
      match_reg       <= {(SRC_N * ENTRY_N) {1'b0}};
      same            <= {(SRC_N * SRC_N) {1'b0}};
      earlier_same    <= {SRC_N{1'b0}};
      hit             <= {SRC_N{1'b0}};
      lane_match_reg  <= {(SRC_N * LANE_N) {1'b0}};
      entry_new_reg   <= {ENTRY_N{1'b0}};
    end else begin
      valid_reg <= (valid_reg & ~(head_onehot_reg &{ENTRY_N{head_leaves}})) | entry_alloc;
      if (head_leaves) begin
        head_reg        <= head_next;
        head_onehot_reg <= head_onehot_next;
      end
      tail_onehot_reg <= tail_onehot_next;
      count_reg       <= count_next;
      stage_valid_reg <= in_valid;
      match_reg       <= match_next;
      same            <= same_next;
      earlier_same    <= earlier_same_next;
      hit             <= hit_old_next | hit_new_next;
      lane_match_reg  <= lane_match_next;
      entry_new_reg   <= entry_alloc;
    end
  end

  always @(posedge clk) begin : record_update
    integer s;
    integer e;

    for (s = 0; s < SRC_N; s = s + 1) begin
      stage_class_reg[s] <= in_class[s];
      stage_nid_reg[s]   <= in_nid[s];
      stage_data_reg[s]  <= data_of(in_flt[s*`MHN_FLT_W+:`MHN_FLT_W]);
      extra_reg[s]       <= extra_next[s];
    end
    stage_no_source_reg <= in_no_source;
    for (e = 0; e < ENTRY_N; e = e + 1) begin
      if (entry_alloc[e]) begin
        class_reg[e]     <= lane_class[e%LANE_N];
        nid_reg[e]       <= lane_nid[e%LANE_N];
        no_source_reg[e] <= lane_no_source[e%LANE_N];
        data_reg[e]      <= lane_data[e%LANE_N];
        merged_reg[e]    <= {{(MERGED_W - ADD_W) {1'b0}}, lane_extra[e%LANE_N]};
      end else if (entry_live[e]) begin
        merged_reg[e] <= merged_next[e];
      end
    end
  end

endmodule
