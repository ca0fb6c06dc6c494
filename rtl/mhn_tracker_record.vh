// Tracker record read port word.
`ifndef MHN_TRACKER_RECORD_VH
`define MHN_TRACKER_RECORD_VH

`define MHN_TR_W            133
`define MHN_TR_ADDR         41:0     // line address
`define MHN_TR_OPCODE       48:42
`define MHN_TR_NID          59:49    // requester
`define MHN_TR_TXN          71:60    // requester TxnID
`define MHN_TR_SLOT         76:72
`define MHN_TR_STASH_SLOT   80:77
`define MHN_TR_STASH_LPID   85:81
`define MHN_TR_STASH_GROUP  93:86
`define MHN_TR_PULL_OPCODE  100:94
`define MHN_TR_ATOMIC_OFFSET 106:101
`define MHN_TR_ATOMIC_BEAT  106      // offset bit 5, the beat that holds the operand
`define MHN_TR_ATOMIC_SIZE  109:107
`define MHN_TR_TARGET_NID   120:110  // stashee while a pull is served, else requester
`define MHN_TR_TARGET_TXN   132:121

// The stored word keeps the stashee node and the TxnID of a pull's answer
// where the read port word has the data target.
`define MHN_TR_STASH_NID    120:110
`define MHN_TR_PULL_TXN     132:121

`endif
