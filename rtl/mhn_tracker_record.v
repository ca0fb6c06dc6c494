// Tracker request record: per-entry fields, opcode attributes and the read ports of their users.

`include "mhn_defs.vh"
`include "mhn_tracker_record.vh"

module mhn_tracker_record (
    input  wire                               clk,
    input  wire                               rst_n,
    input  wire [             `MHN_NID_W-1:0] home_nid,
    // writes
    input  wire                               req_accept,
    input  wire [             `MHN_TRK_W-1:0] alloc_index,
    /* verilator lint_off UNUSEDSIGNAL */  // the flags of a request are kept in the chain
    input  wire [              `MHN_RQ_W-1:0] ing_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                               victim_alloc,
    input  wire                               sweep_alloc,
    input  wire [             `MHN_TRK_W-1:0] spare_index,
    input  wire [            `MHN_LINE_W-1:0] sf_res_victim_addr,
    input  wire [            `MHN_LINE_W-1:0] sf_pz_addr,
    input  wire                               st_cmp_valid,
    input  wire [             `MHN_TRK_W-1:0] st_cmp_trk,
    input  wire                               st_cmp_pull,
    input  wire [          `MHN_REQ_OP_W-1:0] st_cmp_pull_opcode,
    input  wire                               pull_lookup_fire,
    input  wire [             `MHN_TRK_N-1:0] pull_lookup_grant,
    input  wire                               se_done_valid,
    input  wire                               se_done_pull,
    input  wire [             `MHN_TRK_W-1:0] se_done_trk,
    input  wire [             `MHN_TXN_W-1:0] se_done_pull_txn,
    input  wire [             `MHN_TRK_N-1:0] pull_reg,
    // fields every entry needs
    output wire [ `MHN_TRK_N*`MHN_LINE_W-1:0] addr_flat,
    output wire [ `MHN_TRK_N*`MHN_SLOT_W-1:0] slot_flat,
    output wire [`MHN_TRK_N*`MHN_CSLOT_W-1:0] stash_slot_flat,
    output wire [             `MHN_TRK_N-1:0] is_atomic_reg,
    output wire [             `MHN_TRK_N-1:0] atomic_data_reg,
    output wire [             `MHN_TRK_N-1:0] write_unique_full_reg,
    output wire [             `MHN_TRK_N-1:0] full_stash_reg,
    output wire [             `MHN_TRK_N-1:0] copy_back_reg,
    output wire [             `MHN_TRK_N-1:0] cancel_allowed_reg,
    // read ports
    input  wire [             `MHN_TRK_W-1:0] replay_index_next,              // a cycle ahead
    output wire [            `MHN_LINE_W-1:0] replay_record_addr,
    input  wire [             `MHN_TRK_W-1:0] l3_index_next,                  // a cycle ahead
    input  wire [             `MHN_TRK_W-1:0] l3_index,
    output wire [            `MHN_LINE_W-1:0] l3_record_addr,
    output wire [          `MHN_REQ_OP_W-1:0] l3_record_opcode,
    output wire [          `MHN_REQ_OP_W-1:0] l3_record_pull_opcode,
    output wire [            `MHN_SLOT_W-1:0] l3_record_slot,
    output wire [           `MHN_CSLOT_W-1:0] l3_record_stash_slot,
    input  wire [             `MHN_TRK_W-1:0] l4_index,
    output wire [              `MHN_TR_W-1:0] l4_record,
    input  wire [             `MHN_TRK_W-1:0] snoop_index,
    output wire [            `MHN_LINE_W-1:0] snoop_record_addr,
    output wire [          `MHN_REQ_OP_W-1:0] snoop_record_opcode,
    output wire [             `MHN_TXN_W-1:0] snoop_record_txn,
    input  wire [             `MHN_TRK_W-1:0] check_index,
    output wire [            `MHN_LINE_W-1:0] check_record_addr,
    output wire [             `MHN_NID_W-1:0] check_record_target_nid,
    output wire [             `MHN_TXN_W-1:0] check_record_target_txn,
    output wire [          `MHN_REQ_OP_W-1:0] check_record_opcode,
    output wire [             `MHN_TXN_W-1:0] check_record_txn,
    input  wire [             `MHN_TRK_W-1:0] memory_write_index,
    output wire [            `MHN_LINE_W-1:0] memory_write_record_addr,
    input  wire [             `MHN_TRK_W-1:0] post_index,                     // a cycle after
    output wire [          `MHN_REQ_OP_W-1:0] post_record_opcode,
    output wire [             `MHN_TXN_W-1:0] post_record_txn,
    input  wire [             `MHN_TRK_W-1:0] data_send_index,
    output wire [             `MHN_NID_W-1:0] data_send_record_target_nid,
    output wire [             `MHN_TXN_W-1:0] data_send_record_target_txn,
    input  wire [             `MHN_TRK_W-1:0] response_index,
    output wire [             `MHN_NID_W-1:0] response_record_nid,
    output wire [             `MHN_TXN_W-1:0] response_record_txn,
    output wire [             `MHN_NID_W-1:0] response_record_target_nid,
    output wire [             `MHN_TXN_W-1:0] response_record_target_txn,
    output wire [             `MHN_GRP_W-1:0] response_record_stash_group,
    output wire [            `MHN_SLOT_W-1:0] response_record_slot,
    input  wire [             `MHN_TRK_W-1:0] atomic_index,
    output wire [          `MHN_REQ_OP_W-1:0] atomic_record_opcode,
    output wire [                        5:0] atomic_record_offset,
    output wire [                        2:0] atomic_record_size,
    input  wire [             `MHN_TRK_W-1:0] compack_index,
    output wire [            `MHN_LINE_W-1:0] compack_record_addr,
    output wire [          `MHN_REQ_OP_W-1:0] compack_record_opcode,
    output wire [             `MHN_TXN_W-1:0] compack_record_txn,
    output wire [             `MHN_NID_W-1:0] compack_record_target_nid,
    input  wire [             `MHN_TRK_W-1:0] write_data_index,
    output wire [             `MHN_NID_W-1:0] write_data_record_nid,
    output wire                               write_data_record_atomic_beat,
    input  wire [             `MHN_TRK_W-1:0] fault_index,
    output wire [            `MHN_LINE_W-1:0] fault_record_addr,
    output wire [          `MHN_REQ_OP_W-1:0] fault_record_opcode,
    output wire [             `MHN_NID_W-1:0] fault_record_nid,
    output wire [             `MHN_TXN_W-1:0] fault_record_txn,
    output wire [             `MHN_NID_W-1:0] fault_record_target_nid,
    input  wire [             `MHN_TRK_W-1:0] write_error_read_index,         // a cycle ahead
    output wire [            `MHN_LINE_W-1:0] write_error_addr
);

  localparam integer N = `MHN_TRK_N;
  localparam integer TW = `MHN_TRK_W;
  localparam integer LW = `MHN_LINE_W;

  // ENTRY ATTRIBUTES
  localparam integer ATTRIBUTE_W = 6;
  localparam integer ATTRIBUTE_ATOMIC = 0;
  localparam integer ATTRIBUTE_ATOMIC_DATA = 1;  // every atomic but AtomicStore
  localparam integer ATTRIBUTE_WRITE_UNIQUE_FULL = 2;  // WriteUniqueFull or WriteUniqueFullStash
  localparam integer ATTRIBUTE_FULL_STASH = 3;  // WriteUniqueFullStash
  localparam integer ATTRIBUTE_COPY_BACK = 4;  // write beats are CopyBackWrData
  localparam integer ATTRIBUTE_CANCEL_ALLOWED = 5;  // WriteDataCancel may replace NonCopyBackWrData

  // STORAGE
  reg [`MHN_TR_W-1:0] record_reg[0:N-1];
  reg [ATTRIBUTE_W-1:0] attribute_reg[0:N-1];

  // OPCODE DECODE
  wire [`MHN_PA_W-1:0] request_addr = ing_req[`MHN_RQ_ADDR];
  wire [`MHN_REQ_OP_W-1:0] request_opcode = ing_req[`MHN_RQ_OPCODE];
  reg [ATTRIBUTE_W-1:0] request_attribute;

  always @(*) begin
    request_attribute = {ATTRIBUTE_W{1'b0}};
    request_attribute[ATTRIBUTE_ATOMIC] = (request_opcode >= `MHN_OP_ATOMIC_STORE);
    request_attribute[ATTRIBUTE_ATOMIC_DATA] = (request_opcode >= `MHN_OP_ATOMIC_LOAD);
    request_attribute[ATTRIBUTE_WRITE_UNIQUE_FULL] = (request_opcode == `MHN_OP_WRITE_UNIQUE_FULL) ||
        (request_opcode == `MHN_OP_WRITE_UNIQUE_FULL_STASH);
    request_attribute[ATTRIBUTE_FULL_STASH] = (request_opcode == `MHN_OP_WRITE_UNIQUE_FULL_STASH);
    request_attribute[ATTRIBUTE_COPY_BACK] = (request_opcode >= `MHN_OP_WRITE_BACK_PTL) &&
        (request_opcode <= `MHN_OP_WRITE_EVICT_OR_EVICT);
    request_attribute[ATTRIBUTE_CANCEL_ALLOWED] = (request_opcode == `MHN_OP_WRITE_NO_SNP_PTL) ||
        (request_opcode == `MHN_OP_WRITE_UNIQUE_PTL) || (request_opcode == `MHN_OP_WRITE_UNIQUE_PTL_STASH);
  end

  // WRITE WORDS
  wire [`MHN_TR_W-1:0] request_word = {
    {`MHN_TXN_W{1'b0}},
    ing_req[`MHN_RQ_STASHNID],
    ing_req[`MHN_RQ_SIZE],
    request_addr[5:0],
    {`MHN_REQ_OP_W{1'b0}},
    ing_req[`MHN_RQ_STASHGRP],
    ing_req[`MHN_RQ_STASHLPID],
    ing_req[`MHN_RQ_STASHSLOT],
    ing_req[`MHN_RQ_SRCSLOT],
    ing_req[`MHN_RQ_TXN],
    ing_req[`MHN_RQ_SRCNID],
    request_opcode,
    request_addr[`MHN_PA_W-1:6]
  };
  wire [LW-1:0] spare_addr = victim_alloc ? sf_res_victim_addr : sf_pz_addr;

  // ENTRY UPDATE
  // A back-invalidation or sweep entry takes the home node as requester and
  // zero opcode, TxnID and slot. A pull keeps the opcode of the first lookup.
  function automatic [`MHN_TR_W-1:0] next_record;
    input [`MHN_TR_W-1:0] stored;
    input request_write;
    input spare_write;
    input pull_lookup_write;
    input pull_opcode_write;
    input pull_txn_write;
    begin
      next_record = stored;
      if (request_write) begin
        next_record                      = request_word;
        next_record[`MHN_TR_PULL_OPCODE] = stored[`MHN_TR_PULL_OPCODE];
        next_record[`MHN_TR_PULL_TXN]    = stored[`MHN_TR_PULL_TXN];
      end
      if (spare_write) begin
        next_record[`MHN_TR_ADDR]   = spare_addr;
        next_record[`MHN_TR_OPCODE] = {`MHN_REQ_OP_W{1'b0}};
        next_record[`MHN_TR_NID]    = home_nid;
        next_record[`MHN_TR_TXN]    = {`MHN_TXN_W{1'b0}};
        next_record[`MHN_TR_SLOT]   = {`MHN_SLOT_W{1'b0}};
      end
      if (pull_lookup_write) begin
        next_record[`MHN_TR_PULL_OPCODE] = stored[`MHN_TR_OPCODE];
      end else if (pull_opcode_write) begin
        next_record[`MHN_TR_PULL_OPCODE] = st_cmp_pull_opcode;
      end
      if (pull_txn_write) begin
        next_record[`MHN_TR_PULL_TXN] = se_done_pull_txn;
      end
    end
  endfunction

  // Read port word, with the data target of a pull
  function automatic [`MHN_TR_W-1:0] port_word;
    input [`MHN_TR_W-1:0] stored;
    input pull;
    begin
      port_word = stored;
      if (!pull) begin
        port_word[`MHN_TR_TARGET_NID] = stored[`MHN_TR_NID];
        port_word[`MHN_TR_TARGET_TXN] = stored[`MHN_TR_TXN];
      end
    end
  endfunction

  // WRITES
  wire [N-1:0] request_write;
  wire [N-1:0] spare_write;
  wire [N-1:0] pull_opcode_write;
  wire [N-1:0] pull_txn_write;
  genvar g;
  generate
    for (g = 0; g < N; g = g + 1) begin : g_write
      localparam [TW-1:0] INDEX = g;
      assign request_write[g]     = req_accept && (alloc_index == INDEX);
      assign spare_write[g]       = (victim_alloc || sweep_alloc) && (spare_index == INDEX);
      assign pull_opcode_write[g] = st_cmp_valid && st_cmp_pull && (st_cmp_trk == INDEX);
      assign pull_txn_write[g]    = se_done_valid && se_done_pull && (se_done_trk == INDEX);
    end
  endgenerate
  wire [N-1:0] pull_lookup_write = pull_lookup_fire ? pull_lookup_grant : {N{1'b0}};

  // Fields are qualified by the chain state and need no reset.
  always @(posedge clk) begin : seq_fields
    integer i;
    for (i = 0; i < N; i = i + 1) begin
      record_reg[i] <= next_record(
          record_reg[i],
          request_write[i],
          spare_write[i],
          pull_lookup_write[i],
          pull_opcode_write[i],
          pull_txn_write[i]
      );
    end
  end

  always @(posedge clk) begin : seq_attributes
    integer i;
    for (i = 0; i < N; i = i + 1) begin
      if (!rst_n) begin
        attribute_reg[i] <= {ATTRIBUTE_W{1'b0}};
      end else if ((victim_alloc || sweep_alloc) && (spare_index == i[TW-1:0])) begin
        attribute_reg[i] <= {ATTRIBUTE_W{1'b0}};
      end else if (req_accept && (alloc_index == i[TW-1:0])) begin
        attribute_reg[i] <= request_attribute;
      end
    end
  end

  // ENTRY WORDS
  wire [`MHN_TR_W-1:0] entry_word[0:N-1];
  generate
    for (g = 0; g < N; g = g + 1) begin : g_entry
      assign entry_word[g] = port_word(record_reg[g], pull_reg[g]);
      assign addr_flat[g*LW+:LW] = record_reg[g][`MHN_TR_ADDR];
      assign slot_flat[g*`MHN_SLOT_W+:`MHN_SLOT_W] = record_reg[g][`MHN_TR_SLOT];
      assign stash_slot_flat[g*`MHN_CSLOT_W+:`MHN_CSLOT_W] = record_reg[g][`MHN_TR_STASH_SLOT];
      assign is_atomic_reg[g] = attribute_reg[g][ATTRIBUTE_ATOMIC];
      assign atomic_data_reg[g] = attribute_reg[g][ATTRIBUTE_ATOMIC_DATA];
      assign write_unique_full_reg[g] = attribute_reg[g][ATTRIBUTE_WRITE_UNIQUE_FULL];
      assign full_stash_reg[g] = attribute_reg[g][ATTRIBUTE_FULL_STASH];
      assign copy_back_reg[g] = attribute_reg[g][ATTRIBUTE_COPY_BACK];
      assign cancel_allowed_reg[g] = attribute_reg[g][ATTRIBUTE_CANCEL_ALLOWED];
    end
  endgenerate

  // REPLAY, L3 AND L4 READ
  // The replay and L3 words are read a cycle ahead at the index the front end
  // will hold, with the writes of that cycle applied, so each register equals
  // the stored word at its index. The lookup index moves from L3 to L4 every
  // cycle, so the L4 word is the L3 word with the writes of the L3 cycle.
  /* verilator lint_off UNUSEDSIGNAL */  // only the address is taken
  wire [`MHN_TR_W-1:0] replay_stored_next = next_record(
      record_reg[replay_index_next],
      request_write[replay_index_next],
      spare_write[replay_index_next],
      pull_lookup_write[replay_index_next],
      pull_opcode_write[replay_index_next],
      pull_txn_write[replay_index_next]
  );
  /* verilator lint_on UNUSEDSIGNAL */
  reg [LW-1:0] replay_addr_reg;
  reg [`MHN_TR_W-1:0] l3_stored_reg;
  reg [`MHN_TR_W-1:0] l4_stored_reg;
  always @(posedge clk) begin
    replay_addr_reg <= replay_stored_next[`MHN_TR_ADDR];
    l3_stored_reg <= next_record(
        record_reg[l3_index_next],
        request_write[l3_index_next],
        spare_write[l3_index_next],
        pull_lookup_write[l3_index_next],
        pull_opcode_write[l3_index_next],
        pull_txn_write[l3_index_next]
    );
    l4_stored_reg <= next_record(
        l3_stored_reg,
        request_write[l3_index],
        spare_write[l3_index],
        pull_lookup_write[l3_index],
        pull_opcode_write[l3_index],
        pull_txn_write[l3_index]
    );
  end
  assign replay_record_addr = replay_addr_reg;
  assign l3_record_addr = l3_stored_reg[`MHN_TR_ADDR];
  assign l3_record_opcode = l3_stored_reg[`MHN_TR_OPCODE];
  assign l3_record_pull_opcode = l3_stored_reg[`MHN_TR_PULL_OPCODE];
  assign l3_record_slot = l3_stored_reg[`MHN_TR_SLOT];
  assign l3_record_stash_slot = l3_stored_reg[`MHN_TR_STASH_SLOT];
  assign l4_record = port_word(l4_stored_reg, pull_reg[l4_index]);

  // WRITE ERROR READ
  // Only the address is taken, after the writes of the read cycle.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`MHN_TR_W-1:0] write_error_stored = next_record(
      record_reg[write_error_read_index],
      request_write[write_error_read_index],
      spare_write[write_error_read_index],
      pull_lookup_write[write_error_read_index],
      pull_opcode_write[write_error_read_index],
      pull_txn_write[write_error_read_index]
  );
  /* verilator lint_on UNUSEDSIGNAL */
  reg [LW-1:0] write_error_addr_reg;
  always @(posedge clk) begin
    write_error_addr_reg <= write_error_stored[`MHN_TR_ADDR];
  end
  assign write_error_addr = write_error_addr_reg;

  // FIELD READS
  // These reads give only the fields their users take, so the unit mapped
  // alone carries no multiplexers for the rest of the word.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`MHN_TR_W-1:0] snoop_word = entry_word[snoop_index];
  wire [`MHN_TR_W-1:0] check_word = entry_word[check_index];
  wire [`MHN_TR_W-1:0] memory_write_word = entry_word[memory_write_index];
  wire [`MHN_TR_W-1:0] post_word = record_reg[post_index];
  wire [`MHN_TR_W-1:0] data_send_word = entry_word[data_send_index];
  wire [`MHN_TR_W-1:0] response_word = entry_word[response_index];
  wire [`MHN_TR_W-1:0] atomic_word = entry_word[atomic_index];
  wire [`MHN_TR_W-1:0] compack_word = entry_word[compack_index];
  wire [`MHN_TR_W-1:0] write_data_word = entry_word[write_data_index];
  wire [`MHN_TR_W-1:0] fault_word = entry_word[fault_index];
  /* verilator lint_on UNUSEDSIGNAL */
  assign snoop_record_addr = snoop_word[`MHN_TR_ADDR];
  assign snoop_record_opcode = snoop_word[`MHN_TR_OPCODE];
  assign snoop_record_txn = snoop_word[`MHN_TR_TXN];
  assign check_record_addr = check_word[`MHN_TR_ADDR];
  assign check_record_target_nid = check_word[`MHN_TR_TARGET_NID];
  assign check_record_target_txn = check_word[`MHN_TR_TARGET_TXN];
  assign check_record_opcode = check_word[`MHN_TR_OPCODE];
  assign check_record_txn = check_word[`MHN_TR_TXN];
  assign memory_write_record_addr = memory_write_word[`MHN_TR_ADDR];
  assign post_record_opcode = post_word[`MHN_TR_OPCODE];
  assign post_record_txn = post_word[`MHN_TR_TXN];
  assign data_send_record_target_nid = data_send_word[`MHN_TR_TARGET_NID];
  assign data_send_record_target_txn = data_send_word[`MHN_TR_TARGET_TXN];
  assign response_record_nid = response_word[`MHN_TR_NID];
  assign response_record_txn = response_word[`MHN_TR_TXN];
  assign response_record_target_nid = response_word[`MHN_TR_TARGET_NID];
  assign response_record_target_txn = response_word[`MHN_TR_TARGET_TXN];
  assign response_record_stash_group = response_word[`MHN_TR_STASH_GROUP];
  assign response_record_slot = response_word[`MHN_TR_SLOT];
  assign atomic_record_opcode = atomic_word[`MHN_TR_OPCODE];
  assign atomic_record_offset = atomic_word[`MHN_TR_ATOMIC_OFFSET];
  assign atomic_record_size = atomic_word[`MHN_TR_ATOMIC_SIZE];
  assign compack_record_addr = compack_word[`MHN_TR_ADDR];
  assign compack_record_opcode = compack_word[`MHN_TR_OPCODE];
  assign compack_record_txn = compack_word[`MHN_TR_TXN];
  assign compack_record_target_nid = compack_word[`MHN_TR_TARGET_NID];
  assign write_data_record_nid = write_data_word[`MHN_TR_NID];
  assign write_data_record_atomic_beat = write_data_word[`MHN_TR_ATOMIC_BEAT];
  assign fault_record_addr = fault_word[`MHN_TR_ADDR];
  assign fault_record_opcode = fault_word[`MHN_TR_OPCODE];
  assign fault_record_nid = fault_word[`MHN_TR_NID];
  assign fault_record_txn = fault_word[`MHN_TR_TXN];
  assign fault_record_target_nid = fault_word[`MHN_TR_TARGET_NID];

endmodule
