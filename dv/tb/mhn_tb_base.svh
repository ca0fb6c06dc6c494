// BASIC TYPES
typedef bit [`MHN_REQ_W-1:0] req_flit_t;
typedef bit [`MHN_RSP_W-1:0] rsp_flit_t;
typedef bit [`MHN_SNP_W-1:0] snp_flit_t;
typedef bit [`MHN_DAT_W-1:0] dat_flit_t;
typedef bit [511:0] line_t;
typedef bit [63:0] bemask_t;
typedef bit [7:0] poison_t;
typedef bit [`MHN_LINE_W-1:0] laddr_t;
typedef bit [`MHN_NID_W-1:0] nid_t;
typedef bit [`MHN_TXN_W-1:0] txn_t;

typedef enum int {
  CH_REQ = 0,
  CH_RSP = 1,
  CH_SNP = 2,
  CH_DAT = 3
} chan_e;

// Cache line states held by a requester
typedef enum int {
  ST_I = 0,
  ST_UC = 1,
  ST_UCE = 2,
  ST_UD = 3,
  ST_UDP = 4,
  ST_SC = 5,
  ST_SD = 6
} cstate_e;

// FLIT FIELDS
typedef struct {
  nid_t tgt;
  nid_t src;
  txn_t txn;
  bit [6:0] opcode;
  bit [47:0] addr;
  bit [2:0] size;
  bit [3:0] memattr;
  bit snpattr;
  bit expcompack;
  bit allowretry;
  bit [3:0] pcrdtype;
  nid_t stashnid;
  bit stashnidv;
  bit [4:0] stashlpid;
  bit stashlpidv;
  bit [7:0] stashgrp;
} req_t;

typedef struct {
  nid_t tgt;
  nid_t src;
  txn_t txn;
  bit [4:0] opcode;
  bit [1:0] resperr;
  bit [2:0] resp;
  bit [2:0] fwdstate;
  txn_t dbid;
  bit [3:0] pcrdtype;
  bit [7:0] grp;
} rsp_t;

typedef struct {
  nid_t tgt;
  nid_t src;
  txn_t txn;
  bit [4:0] opcode;
  laddr_t addr;
  nid_t fwdnid;
  txn_t fwdtxn;
  bit rettosrc;
  bit dngtsd;
  bit dndp;
  bit [4:0] stashlpid;
  bit stashlpidv;
} snp_t;

typedef struct {
  nid_t tgt;
  nid_t src;
  txn_t txn;
  bit [3:0] opcode;
  bit [1:0] resperr;
  bit [2:0] resp;
  bit [2:0] fwdstate;
  nid_t homenid;
  txn_t dbid;
  bit dataid;
  bit [31:0] be;
  bit [255:0] data;
  bit [3:0] poison;
} dat_t;

function automatic req_flit_t pack_req(req_t r);
  req_flit_t f = '0;
  f[`MHN_REQ_TGT] = r.tgt;
  f[`MHN_REQ_SRC] = r.src;
  f[`MHN_REQ_TXN] = r.txn;
  f[`MHN_REQ_OPCODE] = r.opcode;
  f[`MHN_REQ_ADDR] = r.addr;
  f[`MHN_REQ_SIZE] = r.size;
  f[`MHN_REQ_MEMATTR] = r.memattr;
  f[`MHN_REQ_SNPATTR] = r.snpattr;
  f[`MHN_REQ_EXPCOMPACK] = r.expcompack;
  f[`MHN_REQ_ALLOWRETRY] = r.allowretry;
  f[`MHN_REQ_PCRDTYPE] = r.pcrdtype;
  f[`MHN_REQ_STASHNID] = r.stashnid;
  f[`MHN_REQ_STASHNIDV] = r.stashnidv;
  f[`MHN_REQ_STASHLPID] = r.stashlpid;
  f[`MHN_REQ_STASHLPIDV] = r.stashlpidv;
  f[`MHN_REQ_STASHGRP] = r.stashgrp;
  return f;
endfunction

function automatic req_t unpack_req(req_flit_t f);
  req_t r;
  r.tgt = f[`MHN_REQ_TGT];
  r.src = f[`MHN_REQ_SRC];
  r.txn = f[`MHN_REQ_TXN];
  r.opcode = f[`MHN_REQ_OPCODE];
  r.addr = f[`MHN_REQ_ADDR];
  r.size = f[`MHN_REQ_SIZE];
  r.memattr = f[`MHN_REQ_MEMATTR];
  r.snpattr = f[`MHN_REQ_SNPATTR];
  r.expcompack = f[`MHN_REQ_EXPCOMPACK];
  r.allowretry = f[`MHN_REQ_ALLOWRETRY];
  r.pcrdtype = f[`MHN_REQ_PCRDTYPE];
  r.stashnid = f[`MHN_REQ_STASHNID];
  r.stashnidv = f[`MHN_REQ_STASHNIDV];
  r.stashlpid = f[`MHN_REQ_STASHLPID];
  r.stashlpidv = f[`MHN_REQ_STASHLPIDV];
  r.stashgrp = f[`MHN_REQ_STASHGRP];
  return r;
endfunction

function automatic rsp_flit_t pack_rsp(rsp_t r);
  rsp_flit_t f = '0;
  f[`MHN_RSP_TGT] = r.tgt;
  f[`MHN_RSP_SRC] = r.src;
  f[`MHN_RSP_TXN] = r.txn;
  f[`MHN_RSP_OPCODE] = r.opcode;
  f[`MHN_RSP_RESPERR] = r.resperr;
  f[`MHN_RSP_RESP] = r.resp;
  f[`MHN_RSP_FWDSTATE] = r.fwdstate;
  f[`MHN_RSP_DBID] = r.dbid;
  f[`MHN_RSP_PCRDTYPE] = r.pcrdtype;
  f[`MHN_RSP_GRP] = r.grp;
  return f;
endfunction

function automatic rsp_t unpack_rsp(rsp_flit_t f);
  rsp_t r;
  r.tgt = f[`MHN_RSP_TGT];
  r.src = f[`MHN_RSP_SRC];
  r.txn = f[`MHN_RSP_TXN];
  r.opcode = f[`MHN_RSP_OPCODE];
  r.resperr = f[`MHN_RSP_RESPERR];
  r.resp = f[`MHN_RSP_RESP];
  r.fwdstate = f[`MHN_RSP_FWDSTATE];
  r.dbid = f[`MHN_RSP_DBID];
  r.pcrdtype = f[`MHN_RSP_PCRDTYPE];
  r.grp = f[`MHN_RSP_GRP];
  return r;
endfunction

function automatic snp_flit_t pack_snp(snp_t s);
  snp_flit_t f = '0;
  f[`MHN_SNP_TGT] = s.tgt;
  f[`MHN_SNP_SRC] = s.src;
  f[`MHN_SNP_TXN] = s.txn;
  f[`MHN_SNP_OPCODE] = s.opcode;
  f[`MHN_SNP_ADDR] = s.addr;
  f[`MHN_SNP_FWDNID] = s.fwdnid;
  f[`MHN_SNP_FWDTXN] = s.fwdtxn;
  f[`MHN_SNP_RETTOSRC] = s.rettosrc;
  f[`MHN_SNP_DNGTSD] = s.dngtsd;
  f[`MHN_SNP_DNDP] = s.dndp;
  f[`MHN_SNP_STASHLPID] = s.stashlpid;
  f[`MHN_SNP_STASHLPIDV] = s.stashlpidv;
  return f;
endfunction

function automatic snp_t unpack_snp(snp_flit_t f);
  snp_t s;
  s.tgt = f[`MHN_SNP_TGT];
  s.src = f[`MHN_SNP_SRC];
  s.txn = f[`MHN_SNP_TXN];
  s.opcode = f[`MHN_SNP_OPCODE];
  s.addr = f[`MHN_SNP_ADDR];
  s.fwdnid = f[`MHN_SNP_FWDNID];
  s.fwdtxn = f[`MHN_SNP_FWDTXN];
  s.rettosrc = f[`MHN_SNP_RETTOSRC];
  s.dngtsd = f[`MHN_SNP_DNGTSD];
  s.dndp = f[`MHN_SNP_DNDP];
  s.stashlpid = f[`MHN_SNP_STASHLPID];
  s.stashlpidv = f[`MHN_SNP_STASHLPIDV];
  return s;
endfunction

function automatic dat_flit_t pack_dat(dat_t d);
  dat_flit_t f = '0;
  f[`MHN_DAT_TGT] = d.tgt;
  f[`MHN_DAT_SRC] = d.src;
  f[`MHN_DAT_TXN] = d.txn;
  f[`MHN_DAT_OPCODE] = d.opcode;
  f[`MHN_DAT_RESPERR] = d.resperr;
  f[`MHN_DAT_RESP] = d.resp;
  f[`MHN_DAT_FWDSTATE] = d.fwdstate;
  f[`MHN_DAT_HOMENID] = d.homenid;
  f[`MHN_DAT_DBID] = d.dbid;
  f[`MHN_DAT_DATAID] = d.dataid;
  f[`MHN_DAT_BE] = d.be;
  f[`MHN_DAT_DATA] = d.data;
  f[`MHN_DAT_POISON] = d.poison;
  return f;
endfunction

function automatic dat_t unpack_dat(dat_flit_t f);
  dat_t d;
  d.tgt = f[`MHN_DAT_TGT];
  d.src = f[`MHN_DAT_SRC];
  d.txn = f[`MHN_DAT_TXN];
  d.opcode = f[`MHN_DAT_OPCODE];
  d.resperr = f[`MHN_DAT_RESPERR];
  d.resp = f[`MHN_DAT_RESP];
  d.fwdstate = f[`MHN_DAT_FWDSTATE];
  d.homenid = f[`MHN_DAT_HOMENID];
  d.dbid = f[`MHN_DAT_DBID];
  d.dataid = f[`MHN_DAT_DATAID];
  d.be = f[`MHN_DAT_BE];
  d.data = f[`MHN_DAT_DATA];
  d.poison = f[`MHN_DAT_POISON];
  return d;
endfunction

// LOGGING
class mhn_log;
  static int cycle;
  static int errors;
  static int warnings;
  static int max_errors = 20;
  static bit verbose;
  static bit stop_request;

  static function void info(string msg);
    $display("[%0d] %s", cycle, msg);
  endfunction

  static function void debug(string msg);
    if (verbose) $display("[%0d] %s", cycle, msg);
  endfunction

  static function void warn(string msg);
    warnings++;
    $display("[%0d] WARNING %s", cycle, msg);
  endfunction

  static function void error(string msg);
    errors++;
    $display("[%0d] ERROR %s", cycle, msg);
    if (errors >= max_errors) stop_request = 1;
  endfunction
endclass

// RANDOM SOURCE
// A private xorshift generator, so every model draws from its own seeded
// stream and the stimulus does not depend on process scheduling.
class mhn_rng;
  bit [63:0] s;

  function new(bit [63:0] seed);
    s = seed ^ 64'h9E37_79B9_7F4A_7C15;
    if (s == 0) s = 64'h1;
    void'(next());
    void'(next());
  endfunction

  function bit [63:0] next();
    s ^= s << 13;
    s ^= s >> 7;
    s ^= s << 17;
    return s;
  endfunction

  function int unsigned u32();
    bit [63:0] v = next();
    return v[47:16];
  endfunction

  // Inclusive range
  function int range(int lo, int hi);
    if (hi <= lo) return lo;
    return lo + int'(u32() % (hi - lo + 1));
  endfunction

  function bit pct(int p);
    return int'(u32() % 100) < p;
  endfunction

  function bit permille(int p);
    return int'(u32() % 1000) < p;
  endfunction

  function line_t line();
    line_t v;
    for (int i = 0; i < 8; i++) v[i*64+:64] = next();
    return v;
  endfunction
endclass

// ADDRESS HELPERS
function automatic bit [2:0] slice_of(bit [47:0] pa);
  bit [2:0] f = 0;
  for (int g = 0; g < 14; g++) f ^= pa[6+3*g+:3];
  return f;
endfunction

// Forces PA[8:6] so that the line hashes to the given slice
function automatic bit [47:0] fix_slice(bit [47:0] pa, bit [2:0] slice);
  bit [47:0] a = {pa[47:6], 6'd0};
  a[8:6] = 0;
  a[8:6] = slice_of(a) ^ slice;
  return a;
endfunction

function automatic bit [11:0] sf_set_of(bit [47:0] pa);
  return pa[20:9];
endfunction

function automatic laddr_t line_of(bit [47:0] pa);
  return pa[47:6];
endfunction

function automatic bit [47:0] pa_of(laddr_t l);
  return {l, 6'd0};
endfunction

// STATE HELPERS
function automatic string st_name(cstate_e s);
  case (s)
    ST_I: return "I";
    ST_UC: return "UC";
    ST_UCE: return "UCE";
    ST_UD: return "UD";
    ST_UDP: return "UDP";
    ST_SC: return "SC";
    ST_SD: return "SD";
    default: return "?";
  endcase
endfunction

function automatic string resp_name(bit [2:0] r);
  case (r)
    `MHN_ST_I: return "I";
    `MHN_ST_SC: return "SC";
    `MHN_ST_UC: return "UC";
    `MHN_ST_SD: return "SD";
    `MHN_ST_I_PD: return "I_PD";
    `MHN_ST_SC_PD: return "SC_PD";
    `MHN_ST_UC_PD: return "UC_PD";
    default: return "SD_PD";
  endcase
endfunction

function automatic bit st_unique(cstate_e s);
  return s == ST_UC || s == ST_UCE || s == ST_UD || s == ST_UDP;
endfunction

function automatic bit st_dirty(cstate_e s);
  return s == ST_UD || s == ST_UDP || s == ST_SD;
endfunction

// A state in which the node must be the filter owner
function automatic bit st_owner(cstate_e s);
  return st_unique(s) || s == ST_SD;
endfunction

// Full line data is present
function automatic bit st_full_data(cstate_e s);
  return s == ST_UC || s == ST_UD || s == ST_SC || s == ST_SD;
endfunction

// OPCODE TABLES
function automatic string req_op_name(bit [6:0] op);
  if (op >= `MHN_OP_ATOMIC_STORE && op < `MHN_OP_ATOMIC_LOAD)
    return $sformatf("AtomicStore.%0d", op[2:0]);
  if (op >= `MHN_OP_ATOMIC_LOAD && op <= 7'h3F) return $sformatf("AtomicLoad.%0d", op[2:0]);
  case (op)
    `MHN_OP_READ_NO_SNP: return "ReadNoSnp";
    `MHN_OP_READ_ONCE: return "ReadOnce";
    `MHN_OP_READ_ONCE_CLEAN_INV: return "ReadOnceCleanInvalid";
    `MHN_OP_READ_ONCE_MAKE_INV: return "ReadOnceMakeInvalid";
    `MHN_OP_READ_CLEAN: return "ReadClean";
    `MHN_OP_READ_NOT_SHARED_DIRTY: return "ReadNotSharedDirty";
    `MHN_OP_READ_SHARED: return "ReadShared";
    `MHN_OP_READ_UNIQUE: return "ReadUnique";
    `MHN_OP_READ_PREFER_UNIQUE: return "ReadPreferUnique";
    `MHN_OP_MAKE_READ_UNIQUE: return "MakeReadUnique";
    `MHN_OP_CLEAN_UNIQUE: return "CleanUnique";
    `MHN_OP_MAKE_UNIQUE: return "MakeUnique";
    `MHN_OP_EVICT: return "Evict";
    `MHN_OP_CLEAN_SHARED: return "CleanShared";
    `MHN_OP_CLEAN_SHARED_PERSIST: return "CleanSharedPersist";
    `MHN_OP_CLEAN_SHARED_PERSIST_SEP: return "CleanSharedPersistSep";
    `MHN_OP_CLEAN_INVALID: return "CleanInvalid";
    `MHN_OP_MAKE_INVALID: return "MakeInvalid";
    `MHN_OP_STASH_ONCE_SHARED: return "StashOnceShared";
    `MHN_OP_STASH_ONCE_UNIQUE: return "StashOnceUnique";
    `MHN_OP_STASH_ONCE_SEP_SHARED: return "StashOnceSepShared";
    `MHN_OP_STASH_ONCE_SEP_UNIQUE: return "StashOnceSepUnique";
    `MHN_OP_WRITE_NO_SNP_PTL: return "WriteNoSnpPtl";
    `MHN_OP_WRITE_NO_SNP_FULL: return "WriteNoSnpFull";
    `MHN_OP_WRITE_UNIQUE_PTL: return "WriteUniquePtl";
    `MHN_OP_WRITE_UNIQUE_FULL: return "WriteUniqueFull";
    `MHN_OP_WRITE_UNIQUE_PTL_STASH: return "WriteUniquePtlStash";
    `MHN_OP_WRITE_UNIQUE_FULL_STASH: return "WriteUniqueFullStash";
    `MHN_OP_WRITE_BACK_PTL: return "WriteBackPtl";
    `MHN_OP_WRITE_BACK_FULL: return "WriteBackFull";
    `MHN_OP_WRITE_CLEAN_FULL: return "WriteCleanFull";
    `MHN_OP_WRITE_EVICT_FULL: return "WriteEvictFull";
    `MHN_OP_WRITE_EVICT_OR_EVICT: return "WriteEvictOrEvict";
    `MHN_OP_ATOMIC_SWAP: return "AtomicSwap";
    `MHN_OP_ATOMIC_COMPARE: return "AtomicCompare";
    default: return $sformatf("op%02h", op);
  endcase
endfunction

// Accepts the names above and the AtomicStore/AtomicLoad operation names
function automatic int req_op_from_name(string n);
  string aops[8] = '{"ADD", "CLR", "EOR", "SET", "SMAX", "SMIN", "UMAX", "UMIN"};
  for (int op = 0; op < 128; op++) if (req_op_name(7'(op)) == n) return op;
  for (int i = 0; i < 8; i++) begin
    if (n == {"AtomicStore", aops[i]}) return `MHN_OP_ATOMIC_STORE + i;
    if (n == {"AtomicLoad", aops[i]}) return `MHN_OP_ATOMIC_LOAD + i;
  end
  return -1;
endfunction

function automatic string snp_op_name(bit [4:0] op);
  case (op)
    `MHN_SNP_SHARED: return "SnpShared";
    `MHN_SNP_CLEAN: return "SnpClean";
    `MHN_SNP_ONCE: return "SnpOnce";
    `MHN_SNP_NOT_SHARED_DIRTY: return "SnpNotSharedDirty";
    `MHN_SNP_UNIQUE_STASH: return "SnpUniqueStash";
    `MHN_SNP_MAKE_INVALID_STASH: return "SnpMakeInvalidStash";
    `MHN_SNP_UNIQUE: return "SnpUnique";
    `MHN_SNP_CLEAN_SHARED: return "SnpCleanShared";
    `MHN_SNP_CLEAN_INVALID: return "SnpCleanInvalid";
    `MHN_SNP_MAKE_INVALID: return "SnpMakeInvalid";
    `MHN_SNP_STASH_UNIQUE: return "SnpStashUnique";
    `MHN_SNP_STASH_SHARED: return "SnpStashShared";
    `MHN_SNP_PREFER_UNIQUE: return "SnpPreferUnique";
    `MHN_SNP_SHARED_FWD: return "SnpSharedFwd";
    `MHN_SNP_CLEAN_FWD: return "SnpCleanFwd";
    `MHN_SNP_ONCE_FWD: return "SnpOnceFwd";
    `MHN_SNP_NOT_SHARED_DIRTY_FWD: return "SnpNotSharedDirtyFwd";
    `MHN_SNP_PREFER_UNIQUE_FWD: return "SnpPreferUniqueFwd";
    `MHN_SNP_UNIQUE_FWD: return "SnpUniqueFwd";
    default: return $sformatf("snp%02h", op);
  endcase
endfunction

function automatic int snp_op_from_name(string n);
  for (int op = 0; op < 32; op++) if (snp_op_name(5'(op)) == n) return op;
  return -1;
endfunction

function automatic string rsp_op_name(bit [4:0] op);
  case (op)
    `MHN_RSP_SNP_RESP: return "SnpResp";
    `MHN_RSP_COMP_ACK: return "CompAck";
    `MHN_RSP_RETRY_ACK: return "RetryAck";
    `MHN_RSP_COMP: return "Comp";
    `MHN_RSP_COMP_DBID_RESP: return "CompDBIDResp";
    `MHN_RSP_DBID_RESP: return "DBIDResp";
    `MHN_RSP_PCRD_GRANT: return "PCrdGrant";
    `MHN_RSP_READ_RECEIPT: return "ReadReceipt";
    `MHN_RSP_SNP_RESP_FWDED: return "SnpRespFwded";
    `MHN_RSP_STASH_DONE: return "StashDone";
    `MHN_RSP_PERSIST: return "Persist";
    default: return $sformatf("rsp%02h", op);
  endcase
endfunction

function automatic string dat_op_name(bit [3:0] op);
  case (op)
    `MHN_DAT_SNP_RESP_DATA: return "SnpRespData";
    `MHN_DAT_COPY_BACK_WR_DATA: return "CopyBackWrData";
    `MHN_DAT_NON_COPY_BACK_WR_DATA: return "NonCopyBackWrData";
    `MHN_DAT_COMP_DATA: return "CompData";
    `MHN_DAT_SNP_RESP_DATA_PTL: return "SnpRespDataPtl";
    `MHN_DAT_SNP_RESP_DATA_FWDED: return "SnpRespDataFwded";
    `MHN_DAT_WRITE_DATA_CANCEL: return "WriteDataCancel";
    default: return $sformatf("dat%0h", op);
  endcase
endfunction

function automatic bit op_is_atomic(bit [6:0] op);
  return op >= `MHN_OP_ATOMIC_STORE && op <= `MHN_OP_ATOMIC_COMPARE;
endfunction

function automatic bit op_is_atomic_store(bit [6:0] op);
  return op >= `MHN_OP_ATOMIC_STORE && op < `MHN_OP_ATOMIC_LOAD;
endfunction

function automatic bit op_is_read(bit [6:0] op);
  return op >= `MHN_OP_READ_NO_SNP && op <= `MHN_OP_MAKE_READ_UNIQUE;
endfunction

function automatic bit op_is_read_once(bit [6:0] op);
  return op == `MHN_OP_READ_ONCE || op == `MHN_OP_READ_ONCE_CLEAN_INV ||
      op == `MHN_OP_READ_ONCE_MAKE_INV;
endfunction

// Reads that leave a copy at the requester
function automatic bit op_is_alloc_read(bit [6:0] op);
  return op >= `MHN_OP_READ_CLEAN && op <= `MHN_OP_MAKE_READ_UNIQUE;
endfunction

function automatic bit op_is_stash_once(bit [6:0] op);
  return op >= `MHN_OP_STASH_ONCE_SHARED && op <= `MHN_OP_STASH_ONCE_SEP_UNIQUE;
endfunction

function automatic bit op_is_stash_sep(bit [6:0] op);
  return op == `MHN_OP_STASH_ONCE_SEP_SHARED || op == `MHN_OP_STASH_ONCE_SEP_UNIQUE;
endfunction

function automatic bit op_is_write_unique(bit [6:0] op);
  return op >= `MHN_OP_WRITE_UNIQUE_PTL && op <= `MHN_OP_WRITE_UNIQUE_FULL_STASH;
endfunction

function automatic bit op_is_write_stash(bit [6:0] op);
  return op == `MHN_OP_WRITE_UNIQUE_PTL_STASH || op == `MHN_OP_WRITE_UNIQUE_FULL_STASH;
endfunction

function automatic bit op_is_write_nosnp(bit [6:0] op);
  return op == `MHN_OP_WRITE_NO_SNP_PTL || op == `MHN_OP_WRITE_NO_SNP_FULL;
endfunction

// Writes whose data goes as NonCopyBackWrData
function automatic bit op_is_noncopyback(bit [6:0] op);
  return op_is_write_nosnp(op) || op_is_write_unique(op) || op_is_atomic(op);
endfunction

function automatic bit op_is_copyback(bit [6:0] op);
  return op >= `MHN_OP_WRITE_BACK_PTL && op <= `MHN_OP_WRITE_EVICT_OR_EVICT;
endfunction

function automatic bit op_is_partial_write(bit [6:0] op);
  return op == `MHN_OP_WRITE_NO_SNP_PTL || op == `MHN_OP_WRITE_UNIQUE_PTL ||
      op == `MHN_OP_WRITE_UNIQUE_PTL_STASH || op == `MHN_OP_WRITE_BACK_PTL;
endfunction

function automatic bit op_is_persist(bit [6:0] op);
  return op == `MHN_OP_CLEAN_SHARED_PERSIST || op == `MHN_OP_CLEAN_SHARED_PERSIST_SEP;
endfunction

function automatic bit op_is_cmo(bit [6:0] op);
  return op >= `MHN_OP_CLEAN_SHARED && op <= `MHN_OP_MAKE_INVALID;
endfunction

function automatic bit op_known(bit [6:0] op);
  return req_op_name(op).substr(0, 1) != "op";
endfunction

// 2: ExpCompAck must be set, 1: either value, 0: must be clear
function automatic int op_compack_rule(bit [6:0] op);
  case (op)
    `MHN_OP_READ_CLEAN, `MHN_OP_READ_NOT_SHARED_DIRTY, `MHN_OP_READ_SHARED,
    `MHN_OP_READ_UNIQUE, `MHN_OP_READ_PREFER_UNIQUE, `MHN_OP_MAKE_READ_UNIQUE,
    `MHN_OP_CLEAN_UNIQUE, `MHN_OP_MAKE_UNIQUE:
    return 2;
    `MHN_OP_READ_ONCE, `MHN_OP_READ_ONCE_CLEAN_INV, `MHN_OP_READ_ONCE_MAKE_INV,
    `MHN_OP_READ_NO_SNP:
    return 1;
    default: return 0;
  endcase
endfunction

function automatic bit op_io_allowed(bit [6:0] op);
  if (op == `MHN_OP_READ_NO_SNP || op_is_read_once(op)) return 1;
  if (op_is_write_nosnp(op) || op_is_write_unique(op)) return 1;
  if (op == `MHN_OP_CLEAN_SHARED || op_is_persist(op)) return 1;
  if (op == `MHN_OP_CLEAN_INVALID || op == `MHN_OP_MAKE_INVALID) return 1;
  if (op_is_stash_once(op) || op_is_atomic(op)) return 1;
  return 0;
endfunction

function automatic bit op_nosnp(bit [6:0] op);
  return op == `MHN_OP_READ_NO_SNP || op_is_write_nosnp(op);
endfunction

// ATOMIC ARITHMETIC
// Applies one AtomicStore/AtomicLoad operation on a little-endian value of
// the given byte count.
function automatic bit [63:0] atomic_alu(bit [2:0] aop, bit [63:0] old_value,
                                         bit [63:0] operand, int bytes);
  bit [63:0] mask = (bytes >= 8) ? '1 : ((64'd1 << (8 * bytes)) - 1);
  bit [63:0] a = old_value & mask;
  bit [63:0] b = operand & mask;
  bit [63:0] sign = 64'd1 << (8 * bytes - 1);
  bit [63:0] as = (a ^ sign) & mask;
  bit [63:0] bs = (b ^ sign) & mask;
  case (aop)
    `MHN_AOP_ADD: return (a + b) & mask;
    `MHN_AOP_CLR: return a & ~b & mask;
    `MHN_AOP_EOR: return (a ^ b) & mask;
    `MHN_AOP_SET: return (a | b) & mask;
    `MHN_AOP_SMAX: return (as >= bs) ? a : b;
    `MHN_AOP_SMIN: return (as <= bs) ? a : b;
    `MHN_AOP_UMAX: return (a >= b) ? a : b;
    default: return (a <= b) ? a : b;
  endcase
endfunction

function automatic bit [63:0] byte_range_mask(int offset, int bytes);
  bit [63:0] m = 0;
  for (int i = 0; i < bytes; i++) if (offset + i < 64) m[offset+i] = 1;
  return m;
endfunction

function automatic line_t merge_bytes(line_t old_data, line_t new_data, bemask_t be);
  line_t r = old_data;
  for (int i = 0; i < 64; i++) if (be[i]) r[i*8+:8] = new_data[i*8+:8];
  return r;
endfunction

// Builds the NonCopyBackWrData line of an atomic. AtomicCompare carries
// the compare value in the lower half of its bytes at PA and the swap value
// in the upper half; its target is the lower half.
function automatic void atomic_fill(bit [6:0] op, int off, int bytes, bit [127:0] operand,
                                    bit [127:0] swap_value, ref line_t data, ref bemask_t be);
  data = 0;
  be = byte_range_mask(off, bytes);
  if (op == `MHN_OP_ATOMIC_COMPARE) begin
    int half = bytes / 2;
    for (int i = 0; i < half; i++) begin
      data[(off+i)*8+:8] = operand[i*8+:8];
      data[(off+half+i)*8+:8] = swap_value[i*8+:8];
    end
  end else begin
    for (int i = 0; i < bytes; i++) data[(off+i)*8+:8] = operand[i*8+:8];
  end
endfunction

// Line value after an atomic, from the old line value
function automatic line_t atomic_result(bit [6:0] op, int off, int bytes, line_t old_line,
                                        line_t payload);
  line_t n = old_line;
  if (op == `MHN_OP_ATOMIC_COMPARE) begin
    int half = bytes / 2;
    bit equal = 1;
    for (int i = 0; i < half; i++)
      if (old_line[(off+i)*8+:8] != payload[(off+i)*8+:8]) equal = 0;
    if (equal) for (int i = 0; i < half; i++) n[(off+i)*8+:8] = payload[(off+half+i)*8+:8];
  end else if (op == `MHN_OP_ATOMIC_SWAP) begin
    for (int i = 0; i < bytes; i++) n[(off+i)*8+:8] = payload[(off+i)*8+:8];
  end else begin
    bit [63:0] a = 0;
    bit [63:0] b = 0;
    bit [63:0] r;
    for (int i = 0; i < bytes; i++) begin
      a[i*8+:8] = old_line[(off+i)*8+:8];
      b[i*8+:8] = payload[(off+i)*8+:8];
    end
    r = atomic_alu(op[2:0], a, b, bytes);
    for (int i = 0; i < bytes; i++) n[(off+i)*8+:8] = r[i*8+:8];
  end
  return n;
endfunction

// Bytes an atomic may change
function automatic bemask_t atomic_target(bit [6:0] op, int off, int bytes);
  if (op == `MHN_OP_ATOMIC_COMPARE) return byte_range_mask(off, bytes / 2);
  return byte_range_mask(off, bytes);
endfunction
