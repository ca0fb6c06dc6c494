// Snoop job fields: answer classes and the per-target row.
`ifndef MHN_SE_JOB_VH
`define MHN_SE_JOB_VH

// ANSWER CLASSES
// One-hot, decoded once from the snoop opcode when a job is written.
// A vector with none of the class bits set marks an opcode no answer fits.
`define MHN_SC_W           8
`define MHN_SC_ONCE        0   // SnpOnce
`define MHN_SC_SHARED      1   // SnpClean, SnpShared, SnpNotSharedDirty
`define MHN_SC_UNIQUE      2   // SnpUnique, SnpPreferUnique, SnpCleanInvalid
`define MHN_SC_MAKE_INV    3   // SnpMakeInvalid
`define MHN_SC_CLEAN_SHARED 4  // SnpCleanShared
`define MHN_SC_STASH       5   // SnpStashShared, SnpStashUnique
`define MHN_SC_STASH_INV   6   // SnpMakeInvalidStash, SnpUniqueStash
`define MHN_SC_FWD         7   // forwarding variant of its class

// PER-TARGET ROW
// Sent, waiting, half and presence, one bit per caching slot each.
`define MHN_SE_TARGET_W    4

`endif
