// Waiting fault records, merged by class and source node and written oldest first.

`include "mhn_defs.vh"

module mhn_err_merge #(
    parameter integer SRC_N    = 9,
    parameter integer ENTRY_N  = 45,
    parameter integer PTR_W    = 6,
    parameter integer MERGED_W = 9
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire [           SRC_N-1:0] in_valid,
    input  wire [SRC_N*`MHN_FLT_W-1:0] in_flt,
    output wire [           SRC_N-1:0] in_lost,    // no record could take the fault
    output wire                        out_valid,
    output wire [      `MHN_FLT_W-1:0] out_flt,
    output wire [        MERGED_W-1:0] out_merged
);

  localparam integer KEY_W = `MHN_FC_W + `MHN_NID_W;
  localparam integer RANK_W = 4;
  localparam integer ADD_W = RANK_W + `MHN_FLT_REPEAT_W;  // faults of one cycle, with repeats
  localparam [PTR_W:0] ENTRIES = ENTRY_N[PTR_W:0];
  localparam [PTR_W:0] LAST_WIDE = ENTRIES - 1'b1;
  localparam [PTR_W-1:0] LAST = LAST_WIDE[PTR_W-1:0];
  localparam [MERGED_W-1:0] MERGED_MAX = {MERGED_W{1'b1}};

  integer s;
  integer q;
  integer e;
  integer d;

  // The AXI faults have no source node, so they merge by class alone.
  function automatic [KEY_W-1:0] key_of;
    /* verilator lint_off UNUSEDSIGNAL */  // the key is the class and the source node only
    input [`MHN_FLT_W-1:0] flt;
    /* verilator lint_on UNUSEDSIGNAL */
    reg [`MHN_FC_W-1:0] class_code;
    reg has_source;
    begin
      class_code = flt[`MHN_FLT_CLASS];
      has_source = class_code != `MHN_FC_AXI_RD_ERR && class_code != `MHN_FC_AXI_WR_ERR &&
          class_code != `MHN_FC_AXI_WR_LOST;
      key_of = {class_code, has_source ? flt[`MHN_FLT_NID] : {`MHN_NID_W{1'b0}}};
    end
  endfunction

  // WAITING RECORDS
  // The key of a record is kept beside it, and the tail is kept one-hot, so that the compare and
  // the allocation need no decoding of their own in the cycle of a fault.
  reg [ENTRY_N-1:0] valid_reg;
  reg [`MHN_FLT_W-1:0] flt_reg[0:ENTRY_N-1];
  reg [KEY_W-1:0] key_reg[0:ENTRY_N-1];
  reg [MERGED_W-1:0] merged_reg[0:ENTRY_N-1];
  reg [PTR_W-1:0] head_reg;
  reg [ENTRY_N-1:0] tail_onehot_reg;
  reg [PTR_W:0] count_reg;

  // The head leaves in every cycle it is valid, so it takes no more merges.
  wire head_leaves = count_reg != {(PTR_W + 1) {1'b0}};
  wire [PTR_W:0] free_slots = ENTRIES - count_reg + {{PTR_W{1'b0}}, head_leaves};

  assign out_valid  = head_leaves;
  assign out_flt    = flt_reg[head_reg];
  assign out_merged = merged_reg[head_reg];

  // KEYS
  // Class and node are compared apart, and a record without a source node
  // ignores the node, so the compares need no key select on the input side.
  /* verilator lint_off UNUSEDSIGNAL */  // only the class and the source node are read
  reg [`MHN_FLT_W-1:0] in_word;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [KEY_W-1:0] in_key[0:SRC_N-1];
  reg [ADD_W-1:0] in_repeat[0:SRC_N-1];
  reg [ADD_W-1:0] in_faults[0:SRC_N-1];
  reg [`MHN_FC_W-1:0] in_class[0:SRC_N-1];
  reg [`MHN_NID_W-1:0] in_nid[0:SRC_N-1];
  reg [SRC_N-1:0] in_no_source;
  reg [KEY_W-1:0] entry_key[0:ENTRY_N-1];
  reg [`MHN_FC_W-1:0] entry_class[0:ENTRY_N-1];
  reg [`MHN_NID_W-1:0] entry_nid[0:ENTRY_N-1];
  reg [ENTRY_N-1:0] entry_no_source;
  reg [ENTRY_N-1:0] entry_live;

  always @(*) begin
    for (s = 0; s < SRC_N; s = s + 1) begin
      in_word = in_flt[s*`MHN_FLT_W+:`MHN_FLT_W];
      in_key[s] = key_of(in_word);
      in_class[s] = in_word[`MHN_FLT_CLASS];
      in_nid[s] = in_word[`MHN_FLT_NID];
      in_no_source[s] = in_class[s] == `MHN_FC_AXI_RD_ERR || in_class[s] == `MHN_FC_AXI_WR_ERR ||
          in_class[s] == `MHN_FC_AXI_WR_LOST;
      in_repeat[s] = {
        {(ADD_W - `MHN_FLT_REPEAT_W) {1'b0}},
        in_flt[s*`MHN_FLT_W+`MHN_FLT_REPEAT_LSB+:`MHN_FLT_REPEAT_W]
      };
      in_faults[s] = in_repeat[s] + 1'b1;
    end
    for (e = 0; e < ENTRY_N; e = e + 1) begin
      entry_key[e] = key_reg[e];
      entry_class[e] = entry_key[e][`MHN_NID_W+:`MHN_FC_W];
      entry_nid[e] = entry_key[e][0+:`MHN_NID_W];
      entry_no_source[e] = entry_class[e] == `MHN_FC_AXI_RD_ERR ||
          entry_class[e] == `MHN_FC_AXI_WR_ERR || entry_class[e] == `MHN_FC_AXI_WR_LOST;
      entry_live[e] = valid_reg[e] && !(head_leaves && head_reg == e[PTR_W-1:0]);
    end
  end

  // MATCH AGAINST WAITING RECORDS
  reg [SRC_N*ENTRY_N-1:0] match;
  reg [SRC_N-1:0] hit;

  always @(*) begin
    for (s = 0; s < SRC_N; s = s + 1) begin
      hit[s] = 1'b0;
      for (e = 0; e < ENTRY_N; e = e + 1) begin
        match[s*ENTRY_N+e] = in_valid[s] && entry_live[e] && entry_class[e] == in_class[s] &&
            (entry_no_source[e] || entry_nid[e] == in_nid[s]);
        hit[s] = hit[s] || match[s*ENTRY_N+e];
      end
    end
  end

  // SAME KEY IN ONE CYCLE
  // The lowest source of a new key opens the record, and the others with that key are merged into
  // it at once. A record that carries repeats brings them along.
  reg [SRC_N*SRC_N-1:0] same;
  reg [SRC_N-1:0] earlier_same;
  reg [SRC_N-1:0] first;
  reg [ADD_W-1:0] extra[0:SRC_N-1];

  always @(*) begin
    for (s = 0; s < SRC_N; s = s + 1) begin
      for (q = 0; q < SRC_N; q = q + 1) begin
        same[s*SRC_N+q] = in_valid[s] && in_valid[q] && in_class[s] == in_class[q] &&
            (in_no_source[s] || in_nid[s] == in_nid[q]);
      end
    end
    for (s = 0; s < SRC_N; s = s + 1) begin
      earlier_same[s] = 1'b0;
      extra[s] = in_repeat[s];
      for (q = 0; q < SRC_N; q = q + 1) begin
        if (q < s) begin
          earlier_same[s] = earlier_same[s] || same[s*SRC_N+q];
        end
        if (q > s) begin
          extra[s] = extra[s] + (in_faults[q] & {ADD_W{same[s*SRC_N+q]}});
        end
      end
      first[s] = in_valid[s] && !hit[s] && !earlier_same[s];
    end
  end

  // ALLOCATION
  // The first sources of new keys take the free records from the tail on, in source order. Each
  // rank is counted on its own from the first sources below it, which keeps the counts off a chain,
  // and whether a rank finds room depends on the free count alone.
  reg [RANK_W-1:0] rank[0:SRC_N-1];
  reg [SRC_N-1:0] rank_room;
  reg [SRC_N-1:0] room;
  reg [SRC_N-1:0] alloc;
  reg [RANK_W-1:0] alloc_count;
  reg [SRC_N-1:0] lost;

  // The ranks are prefix counts of the first sources, summed by doubling
  // spans, so the count behind the waiting record compare is log deep.
  reg [RANK_W-1:0] prefix[0:SRC_N-1];
  integer span;

  // A rank is below SRC_N, so it always finds room when SRC_N records are
  // free, and otherwise the low bits of the free count decide.
  wire free_many = free_slots >= SRC_N[PTR_W:0];
  wire [RANK_W-1:0] free_low = free_slots[RANK_W-1:0];

  always @(*) begin
    for (s = 0; s < SRC_N; s = s + 1) begin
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
      rank_room[s] = s < free_slots;
      room[s]      = free_many || rank[s] < free_low;
      alloc[s]     = first[s] && room[s];
      alloc_count  = alloc_count + {{(RANK_W - 1) {1'b0}}, alloc[s]};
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

  // NEW RECORDS BY DISTANCE FROM THE TAIL
  reg [SRC_N-1:0] new_valid;
  reg [`MHN_FLT_W-1:0] new_flt[0:SRC_N-1];
  reg [KEY_W-1:0] new_key[0:SRC_N-1];
  reg [ADD_W-1:0] new_extra[0:SRC_N-1];
  reg pick;

  always @(*) begin
    for (d = 0; d < SRC_N; d = d + 1) begin
      new_valid[d] = 1'b0;
      new_flt[d]   = {`MHN_FLT_W{1'b0}};
      new_key[d]   = {KEY_W{1'b0}};
      new_extra[d] = {ADD_W{1'b0}};
      for (s = d; s < SRC_N; s = s + 1) begin
        pick         = first[s] && rank_room[d] && rank[s] == d[RANK_W-1:0];
        new_valid[d] = new_valid[d] || pick;
        new_flt[d]   = new_flt[d] | (in_flt[s*`MHN_FLT_W+:`MHN_FLT_W] & {`MHN_FLT_W{pick}});
        new_key[d]   = new_key[d] | (in_key[s] & {KEY_W{pick}});
        new_extra[d] = new_extra[d] | (extra[s] & {ADD_W{pick}});
      end
    end
  end

  // ENTRY UPDATE
  // Entry e lies at distance d from the tail when the tail bit (e - d) mod ENTRY_N is set, which
  // is a fixed wire for each pair.
  reg [ENTRY_N-1:0] entry_alloc;
  reg [`MHN_FLT_W-1:0] alloc_flt[0:ENTRY_N-1];
  reg [KEY_W-1:0] alloc_key[0:ENTRY_N-1];
  reg [MERGED_W-1:0] alloc_merged[0:ENTRY_N-1];
  reg [MERGED_W-1:0] merged_next[0:ENTRY_N-1];
  reg [MERGED_W:0] merged_sum;
  reg [ADD_W-1:0] merge_add;
  reg select;

  always @(*) begin
    for (e = 0; e < ENTRY_N; e = e + 1) begin
      entry_alloc[e]  = 1'b0;
      alloc_flt[e]    = {`MHN_FLT_W{1'b0}};
      alloc_key[e]    = {KEY_W{1'b0}};
      alloc_merged[e] = {MERGED_W{1'b0}};
      for (d = 0; d < SRC_N; d = d + 1) begin
        select = new_valid[d] && tail_onehot_reg[(e+ENTRY_N-d)%ENTRY_N];
        entry_alloc[e] = entry_alloc[e] || select;
        alloc_flt[e] = alloc_flt[e] | (new_flt[d] & {`MHN_FLT_W{select}});
        alloc_key[e] = alloc_key[e] | (new_key[d] & {KEY_W{select}});
        alloc_merged[e] = alloc_merged[e] |
            ({{(MERGED_W - ADD_W) {1'b0}}, new_extra[d]} & {MERGED_W{select}});
      end
      merge_add = {ADD_W{1'b0}};
      for (s = 0; s < SRC_N; s = s + 1) begin
        merge_add = merge_add + (in_faults[s] & {ADD_W{match[s*ENTRY_N+e]}});
      end
      merged_sum = {1'b0, merged_reg[e]} + {{(MERGED_W + 1 - ADD_W) {1'b0}}, merge_add};
      merged_next[e] = merged_sum[MERGED_W] ? MERGED_MAX : merged_sum[MERGED_W-1:0];
    end
  end

  // POINTERS
  reg [ENTRY_N-1:0] tail_onehot_next;

  always @(*) begin
    for (e = 0; e < ENTRY_N; e = e + 1) begin
      tail_onehot_next[e] = 1'b0;
      for (d = 0; d <= SRC_N; d = d + 1) begin
        tail_onehot_next[e] = tail_onehot_next[e] ||
            (alloc_count == d[RANK_W-1:0] && tail_onehot_reg[(e+ENTRY_N-d)%ENTRY_N]);
      end
    end
  end

  wire [PTR_W-1:0] head_next = (head_reg == LAST) ? {PTR_W{1'b0}} : head_reg + 1'b1;
  wire [PTR_W:0] count_next = count_reg - {{PTR_W{1'b0}}, head_leaves} +
      {{(PTR_W + 1 - RANK_W) {1'b0}}, alloc_count};

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg       <= {ENTRY_N{1'b0}};
      head_reg        <= {PTR_W{1'b0}};
      tail_onehot_reg <= {{(ENTRY_N - 1) {1'b0}}, 1'b1};
      count_reg       <= {(PTR_W + 1) {1'b0}};
    end else begin
      for (e = 0; e < ENTRY_N; e = e + 1) begin
        if (entry_alloc[e]) begin
          valid_reg[e] <= 1'b1;
        end else if (head_leaves && head_reg == e[PTR_W-1:0]) begin
          valid_reg[e] <= 1'b0;
        end
      end
      if (head_leaves) begin
        head_reg <= head_next;
      end
      tail_onehot_reg <= tail_onehot_next;
      count_reg       <= count_next;
    end
  end

  always @(posedge clk) begin
    for (e = 0; e < ENTRY_N; e = e + 1) begin
      if (entry_alloc[e]) begin
        flt_reg[e]    <= alloc_flt[e];
        key_reg[e]    <= alloc_key[e];
        merged_reg[e] <= alloc_merged[e];
      end else if (entry_live[e]) begin
        merged_reg[e] <= merged_next[e];
      end
    end
  end

endmodule
