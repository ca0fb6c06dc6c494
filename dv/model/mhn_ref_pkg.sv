`include "mhn_defs.vh"

package mhn_ref_pkg;

  // BASIC TYPES
  typedef bit [`MHN_LINE_W-1:0] rm_line_t;
  typedef bit [511:0] rm_data_t;
  typedef bit [63:0] rm_mask_t;  // one bit a byte
  typedef bit [15:0] rm_pois_t;  // poison per 64 data bits [7:0], and which of them are known [15:8]
  typedef bit [7:0] rm_chunk_t;  // one bit per 64 data bits
  typedef bit [`MHN_NID_W-1:0] rm_nid_t;
  typedef bit [`MHN_TXN_W-1:0] rm_txn_t;

  // Model cache states of a caching node
  typedef enum bit [2:0] {
    RM_I  = 3'd0,
    RM_SC = 3'd1,
    RM_SD = 3'd2,
    RM_UC = 3'd3,
    RM_UD = 3'd4
  } rm_cst_e;

  // Transaction status
  typedef enum int {
    TS_PEND    = 0,  // accepted or retried, not known yet
    TS_REJECT  = 1,  // rejection predicted, Comp NDERR owed
    TS_ACCEPT  = 2,
    TS_DONE    = 3,
    TS_RETRIED = 4
  } rm_ts_e;

  // Completion kinds
  typedef enum int {
    CK_COMPDATA      = 0,  // CompData to the requester
    CK_COMP          = 1,  // dataless Comp
    CK_COMPDBID      = 2,  // CompDBIDResp, then copy-back data
    CK_DBID_COMP     = 3,  // DBIDResp, write data, Comp
    CK_DBID_COMPDATA = 4,  // DBIDResp, operand, CompData (atomic load, swap, compare)
    CK_STASH         = 5,  // Comp first, stash snoop after
    CK_NONE          = 6   // back-invalidation
  } rm_ck_e;

  // FLIT FIELDS
  typedef struct packed {
    rm_nid_t   tgt;
    rm_nid_t   src;
    rm_txn_t   txn;
    bit [6:0]  op;
    bit [47:0] addr;
    bit [2:0]  size;
    bit [3:0]  memattr;
    bit        snpattr;
    bit        expcompack;
    bit        allowretry;
    bit [3:0]  pcrdtype;
    rm_nid_t   stashnid;
    bit        stashnidv;
    bit [4:0]  stashlpid;
    bit        stashlpidv;
    bit [7:0]  grp;
  } rm_req_s;

  typedef struct packed {
    rm_nid_t  tgt;
    rm_nid_t  src;
    rm_txn_t  txn;
    bit [4:0] op;
    bit [1:0] resperr;
    bit [2:0] resp;
    bit [2:0] fwdstate;
    rm_txn_t  dbid;
    bit [3:0] pcrdtype;
    bit [7:0] grp;
  } rm_rsp_s;

  typedef struct packed {
    rm_nid_t  tgt;
    rm_nid_t  src;
    rm_txn_t  txn;
    bit [4:0] op;
    rm_line_t line;
    rm_nid_t  fwdnid;
    rm_txn_t  fwdtxn;
    bit       rettosrc;
    bit       dngtsd;
    bit       dndp;
    bit [4:0] lpid;
    bit       lpidv;
  } rm_snp_s;

  typedef struct packed {
    rm_nid_t    tgt;
    rm_nid_t    src;
    rm_txn_t    txn;
    bit [3:0]   op;
    bit [1:0]   resperr;
    bit [2:0]   resp;
    bit [2:0]   fwdstate;
    rm_nid_t    homenid;
    rm_txn_t    dbid;
    bit         dataid;
    bit [31:0]  be;
    bit [255:0] data;
    bit [3:0]   poison;
  } rm_dat_s;

  // Port values of one clock edge
  typedef struct {
    bit                       rst_n;
    bit [`MHN_NID_W-1:0]      home_nid;
    bit [2:0]                 slice_id;
    bit [31:0]                cycle;
    bit                       s_req_flitv;
    bit [`MHN_REQ_W-1:0]      s_req_flit;
    bit                       s_req_lcrdv;
    bit                       s_rsp_flitv;
    bit [`MHN_RSP_W-1:0]      s_rsp_flit;
    bit                       s_rsp_lcrdv;
    bit                       s_rsp_ack_flitv;
    bit [`MHN_RSP_W-1:0]      s_rsp_ack_flit;
    bit                       s_rsp_ack_lcrdv;
    bit                       s_rsp_snp_flitv;
    bit [`MHN_RSP_W-1:0]      s_rsp_snp_flit;
    bit                       s_rsp_snp_lcrdv;
    bit                       s_dat_flitv;
    bit [`MHN_DAT_W-1:0]      s_dat_flit;
    bit                       s_dat_lcrdv;
    bit                       m_rsp_flitv;
    bit [`MHN_RSP_W-1:0]      m_rsp_flit;
    bit                       m_rsp_lcrdv;
    bit                       m_snp_flitv;
    bit [`MHN_SNP_W-1:0]      m_snp_flit;
    bit                       m_snp_lcrdv;
    bit                       m_dat_flitv;
    bit [`MHN_DAT_W-1:0]      m_dat_flit;
    bit                       m_dat_lcrdv;
    bit                       m_axi_awvalid;
    bit                       m_axi_awready;
    bit [`MHN_AXI_ID_W-1:0]   m_axi_awid;
    bit [`MHN_PA_W-1:0]       m_axi_awaddr;
    bit [7:0]                 m_axi_awlen;
    bit [2:0]                 m_axi_awsize;
    bit [1:0]                 m_axi_awburst;
    bit                       m_axi_awlock;
    bit [3:0]                 m_axi_awcache;
    bit [2:0]                 m_axi_awprot;
    bit [3:0]                 m_axi_awqos;
    bit                       m_axi_wvalid;
    bit                       m_axi_wready;
    bit [`MHN_DATA_W-1:0]     m_axi_wdata;
    bit [`MHN_BE_W-1:0]       m_axi_wstrb;
    bit                       m_axi_wlast;
    bit [`MHN_POISON_W-1:0]   m_axi_wuser;
    bit                       m_axi_bvalid;
    bit                       m_axi_bready;
    bit [`MHN_AXI_ID_W-1:0]   m_axi_bid;
    bit [1:0]                 m_axi_bresp;
    bit                       m_axi_arvalid;
    bit                       m_axi_arready;
    bit [`MHN_AXI_ID_W-1:0]   m_axi_arid;
    bit [`MHN_PA_W-1:0]       m_axi_araddr;
    bit [7:0]                 m_axi_arlen;
    bit [2:0]                 m_axi_arsize;
    bit [1:0]                 m_axi_arburst;
    bit                       m_axi_arlock;
    bit [3:0]                 m_axi_arcache;
    bit [2:0]                 m_axi_arprot;
    bit [3:0]                 m_axi_arqos;
    bit                       m_axi_rvalid;
    bit                       m_axi_rready;
    bit [`MHN_AXI_ID_W-1:0]   m_axi_rid;
    bit [`MHN_DATA_W-1:0]     m_axi_rdata;
    bit [1:0]                 m_axi_rresp;
    bit                       m_axi_rlast;
    bit [`MHN_POISON_W-1:0]   m_axi_ruser;
    bit                       s_apb_psel;
    bit                       s_apb_penable;
    bit                       s_apb_pwrite;
    bit [`MHN_APB_ADDR_W-1:0] s_apb_paddr;
    bit [31:0]                s_apb_pwdata;
    bit [3:0]                 s_apb_pstrb;
    bit                       s_apb_pready;
    bit [31:0]                s_apb_prdata;
    bit                       s_apb_pslverr;
    bit                       irq;
  } rm_ports_s;

  function automatic rm_req_s rm_dec_req(bit [`MHN_REQ_W-1:0] f);
    rm_req_s r;
    r.tgt        = f[`MHN_REQ_TGT];
    r.src        = f[`MHN_REQ_SRC];
    r.txn        = f[`MHN_REQ_TXN];
    r.op         = f[`MHN_REQ_OPCODE];
    r.addr       = f[`MHN_REQ_ADDR];
    r.size       = f[`MHN_REQ_SIZE];
    r.memattr    = f[`MHN_REQ_MEMATTR];
    r.snpattr    = f[`MHN_REQ_SNPATTR];
    r.expcompack = f[`MHN_REQ_EXPCOMPACK];
    r.allowretry = f[`MHN_REQ_ALLOWRETRY];
    r.pcrdtype   = f[`MHN_REQ_PCRDTYPE];
    r.stashnid   = f[`MHN_REQ_STASHNID];
    r.stashnidv  = f[`MHN_REQ_STASHNIDV];
    r.stashlpid  = f[`MHN_REQ_STASHLPID];
    r.stashlpidv = f[`MHN_REQ_STASHLPIDV];
    r.grp        = f[`MHN_REQ_STASHGRP];
    return r;
  endfunction

  function automatic rm_rsp_s rm_dec_rsp(bit [`MHN_RSP_W-1:0] f);
    rm_rsp_s r;
    r.tgt      = f[`MHN_RSP_TGT];
    r.src      = f[`MHN_RSP_SRC];
    r.txn      = f[`MHN_RSP_TXN];
    r.op       = f[`MHN_RSP_OPCODE];
    r.resperr  = f[`MHN_RSP_RESPERR];
    r.resp     = f[`MHN_RSP_RESP];
    r.fwdstate = f[`MHN_RSP_FWDSTATE];
    r.dbid     = f[`MHN_RSP_DBID];
    r.pcrdtype = f[`MHN_RSP_PCRDTYPE];
    r.grp      = f[`MHN_RSP_GRP];
    return r;
  endfunction

  function automatic rm_snp_s rm_dec_snp(bit [`MHN_SNP_W-1:0] f);
    rm_snp_s s;
    s.tgt      = f[`MHN_SNP_TGT];
    s.src      = f[`MHN_SNP_SRC];
    s.txn      = f[`MHN_SNP_TXN];
    s.op       = f[`MHN_SNP_OPCODE];
    s.line     = f[`MHN_SNP_ADDR];
    s.fwdnid   = f[`MHN_SNP_FWDNID];
    s.fwdtxn   = f[`MHN_SNP_FWDTXN];
    s.rettosrc = f[`MHN_SNP_RETTOSRC];
    s.dngtsd   = f[`MHN_SNP_DNGTSD];
    s.dndp     = f[`MHN_SNP_DNDP];
    s.lpid     = f[`MHN_SNP_STASHLPID];
    s.lpidv    = f[`MHN_SNP_STASHLPIDV];
    return s;
  endfunction

  function automatic rm_dat_s rm_dec_dat(bit [`MHN_DAT_W-1:0] f);
    rm_dat_s d;
    d.tgt      = f[`MHN_DAT_TGT];
    d.src      = f[`MHN_DAT_SRC];
    d.txn      = f[`MHN_DAT_TXN];
    d.op       = f[`MHN_DAT_OPCODE];
    d.resperr  = f[`MHN_DAT_RESPERR];
    d.resp     = f[`MHN_DAT_RESP];
    d.fwdstate = f[`MHN_DAT_FWDSTATE];
    d.homenid  = f[`MHN_DAT_HOMENID];
    d.dbid     = f[`MHN_DAT_DBID];
    d.dataid   = f[`MHN_DAT_DATAID];
    d.be       = f[`MHN_DAT_BE];
    d.data     = f[`MHN_DAT_DATA];
    d.poison   = f[`MHN_DAT_POISON];
    return d;
  endfunction

  // OPCODE GROUPS
  function automatic bit rm_op_atomic(bit [6:0] op);
    return op >= `MHN_OP_ATOMIC_STORE && op <= `MHN_OP_ATOMIC_COMPARE;
  endfunction

  function automatic bit rm_op_stash_once(bit [6:0] op);
    return op >= `MHN_OP_STASH_ONCE_SHARED && op <= `MHN_OP_STASH_ONCE_SEP_UNIQUE;
  endfunction

  function automatic bit rm_op_stash_sep(bit [6:0] op);
    return op == `MHN_OP_STASH_ONCE_SEP_SHARED || op == `MHN_OP_STASH_ONCE_SEP_UNIQUE;
  endfunction

  function automatic bit rm_op_stash_unique(bit [6:0] op);
    return op == `MHN_OP_STASH_ONCE_UNIQUE || op == `MHN_OP_STASH_ONCE_SEP_UNIQUE;
  endfunction

  function automatic bit rm_op_wu_stash(bit [6:0] op);
    return op == `MHN_OP_WRITE_UNIQUE_PTL_STASH || op == `MHN_OP_WRITE_UNIQUE_FULL_STASH;
  endfunction

  function automatic bit rm_op_write_unique(bit [6:0] op);
    return op >= `MHN_OP_WRITE_UNIQUE_PTL && op <= `MHN_OP_WRITE_UNIQUE_FULL_STASH;
  endfunction

  function automatic bit rm_op_write_nosnp(bit [6:0] op);
    return op == `MHN_OP_WRITE_NO_SNP_PTL || op == `MHN_OP_WRITE_NO_SNP_FULL;
  endfunction

  function automatic bit rm_op_copyback(bit [6:0] op);
    return op >= `MHN_OP_WRITE_BACK_PTL && op <= `MHN_OP_WRITE_EVICT_OR_EVICT;
  endfunction

  function automatic bit rm_op_ptl(bit [6:0] op);
    return op == `MHN_OP_WRITE_NO_SNP_PTL || op == `MHN_OP_WRITE_UNIQUE_PTL ||
        op == `MHN_OP_WRITE_UNIQUE_PTL_STASH || op == `MHN_OP_WRITE_BACK_PTL;
  endfunction

  function automatic bit rm_op_read(bit [6:0] op);
    return op >= `MHN_OP_READ_NO_SNP && op <= `MHN_OP_MAKE_READ_UNIQUE;
  endfunction

  function automatic bit rm_op_served(bit [6:0] op);
    if (op >= `MHN_OP_READ_NO_SNP && op <= `MHN_OP_MAKE_READ_UNIQUE) return 1;
    if (op >= `MHN_OP_CLEAN_UNIQUE && op <= `MHN_OP_STASH_ONCE_SEP_UNIQUE) return 1;
    if (op >= `MHN_OP_WRITE_NO_SNP_PTL && op <= `MHN_OP_WRITE_EVICT_OR_EVICT) return 1;
    return rm_op_atomic(op);
  endfunction

  // Requests an I/O slot may send
  function automatic bit rm_op_io_ok(bit [6:0] op);
    if (op >= `MHN_OP_READ_NO_SNP && op <= `MHN_OP_READ_ONCE_MAKE_INV) return 1;
    if (rm_op_write_nosnp(op) || rm_op_write_unique(op)) return 1;
    if (op == `MHN_OP_CLEAN_SHARED || op == `MHN_OP_CLEAN_SHARED_PERSIST ||
        op == `MHN_OP_CLEAN_SHARED_PERSIST_SEP || op == `MHN_OP_CLEAN_INVALID ||
        op == `MHN_OP_MAKE_INVALID)
      return 1;
    return rm_op_stash_once(op) || rm_op_atomic(op);
  endfunction

  // ExpCompAck rule: 2 = must be 1, 1 = either, 0 = must be 0
  function automatic int rm_op_ack_rule(bit [6:0] op);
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

  function automatic bit rm_st_pd(bit [2:0] s);
    return s[2];
  endfunction

  // State named by a Resp value, PD removed
  function automatic rm_cst_e rm_resp_cst(bit [2:0] resp);
    case (resp)
      `MHN_ST_I, `MHN_ST_I_PD: return RM_I;
      `MHN_ST_SC, `MHN_ST_SC_PD: return RM_SC;
      `MHN_ST_UC: return RM_UC;
      `MHN_ST_UC_PD: return RM_UD;
      default: return RM_SD;
    endcase
  endfunction

  function automatic bit rm_cst_unique(rm_cst_e s);
    return s == RM_UC || s == RM_UD;
  endfunction

  function automatic bit rm_cst_dirty(rm_cst_e s);
    return s == RM_UD || s == RM_SD;
  endfunction

  // DATA HELPERS
  function automatic rm_data_t rm_merge(rm_data_t old_data, rm_data_t new_data, rm_mask_t be);
    rm_data_t r = old_data;
    for (int i = 0; i < 64; i++) if (be[i]) r[i*8+:8] = new_data[i*8+:8];
    return r;
  endfunction

  // Chunk mask of the 64-bit chunks touched by a byte mask
  function automatic rm_chunk_t rm_chunks(rm_mask_t m);
    rm_chunk_t c;
    for (int i = 0; i < 8; i++) c[i] = |m[i*8+:8];
    return c;
  endfunction

  function automatic rm_mask_t rm_chunk_bytes(rm_chunk_t c);
    rm_mask_t m;
    for (int i = 0; i < 8; i++) m[i*8+:8] = {8{c[i]}};
    return m;
  endfunction

  // Poison of fully known chunks
  function automatic rm_pois_t rm_known(rm_chunk_t p);
    return {8'hFF, p};
  endfunction

  function automatic void rm_set_pois(ref rm_pois_t p, input int c);
    p[c]   = 1'b1;
    p[8+c] = 1'b1;
  endfunction

  // Byte mask of the bytes where two values differ, within a mask
  function automatic rm_mask_t rm_diff(rm_data_t a, rm_data_t b, rm_mask_t m);
    rm_mask_t d = '0;
    for (int i = 0; i < 64; i++) d[i] = m[i] && (a[i*8+:8] != b[i*8+:8]);
    return d;
  endfunction

  function automatic string rm_hex_bytes(rm_data_t v, rm_mask_t m);
    string s = "";
    int shown = 0;
    for (int i = 0; i < 64 && shown < 8; i++)
    if (m[i]) begin
      s = {s, $sformatf(" [%0d]=%02h", i, v[i*8+:8])};
      shown++;
    end
    return s;
  endfunction

  // ATOMICS
  // Width in bytes of the operand, by opcode and size field
  function automatic int rm_atomic_bytes(bit [6:0] op, bit [2:0] size);
    return 1 << size;
  endfunction

  function automatic bit [255:0] rm_get_bytes(rm_data_t v, int offset, int n);
    bit [255:0] r = '0;
    for (int i = 0; i < n; i++) r[i*8+:8] = v[(offset+i)*8+:8];
    return r;
  endfunction

  function automatic rm_data_t rm_put_bytes(rm_data_t v, int offset, int n, bit [255:0] x);
    rm_data_t r = v;
    for (int i = 0; i < n; i++) r[(offset+i)*8+:8] = x[i*8+:8];
    return r;
  endfunction

  function automatic bit [63:0] rm_aop(bit [2:0] aop, bit [63:0] a_in, bit [63:0] b_in, int n);
    bit [63:0] mask = (n >= 8) ? '1 : ((64'd1 << (8 * n)) - 1);
    bit [63:0] a = a_in & mask;
    bit [63:0] b = b_in & mask;
    bit [63:0] sgn = 64'd1 << (8 * n - 1);
    bit [63:0] sa = a ^ sgn;
    bit [63:0] sb = b ^ sgn;
    case (aop)
      `MHN_AOP_ADD: return (a + b) & mask;
      `MHN_AOP_CLR: return a & ~b;
      `MHN_AOP_EOR: return a ^ b;
      `MHN_AOP_SET: return a | b;
      `MHN_AOP_SMAX: return (sa > sb) ? a : b;
      `MHN_AOP_SMIN: return (sa < sb) ? a : b;
      `MHN_AOP_UMAX: return (a > b) ? a : b;
      default: return (a < b) ? a : b;
    endcase
  endfunction

  // New line value of an atomic. The operand sits in the write data at the
  // byte lanes of its address. AtomicCompare carries 2^Size bytes at PA,
  // the compare value in the lower half and the swap value in the upper
  // half, and its target is the lower half.
  function automatic rm_data_t rm_atomic_new(bit [6:0] op, bit [47:0] addr, bit [2:0] size,
                                             rm_data_t old_line, rm_data_t wdata);
    int off = addr[5:0];
    int n = 1 << size;
    if (op == `MHN_OP_ATOMIC_COMPARE) begin
      int half = n / 2;
      bit [255:0] cmp_v = rm_get_bytes(wdata, off, half);
      bit [255:0] swp_v = rm_get_bytes(wdata, off + half, half);
      bit [255:0] cur = rm_get_bytes(old_line, off, half);
      if (cur == cmp_v) return rm_put_bytes(old_line, off, half, swp_v);
      return old_line;
    end
    if (op == `MHN_OP_ATOMIC_SWAP)
      return rm_put_bytes(old_line, off, n, rm_get_bytes(wdata, off, n));
    begin
      bit [63:0] a = 64'(rm_get_bytes(old_line, off, n));
      bit [63:0] b = 64'(rm_get_bytes(wdata, off, n));
      return rm_put_bytes(old_line, off, n, {192'd0, rm_aop(op[2:0], a, b, n)});
    end
  endfunction

  // An AtomicCompare whose target equals its compare value
  function automatic bit rm_compare_match(bit [47:0] addr, bit [2:0] size, rm_data_t old_line,
                                          rm_data_t wdata);
    int off = addr[5:0];
    int half = (1 << size) / 2;
    return rm_get_bytes(old_line, off, half) == rm_get_bytes(wdata, off, half);
  endfunction

  // Bytes of the line an atomic reads and writes
  function automatic rm_mask_t rm_atomic_target(bit [6:0] op, bit [47:0] addr, bit [2:0] size);
    int off = addr[5:0];
    int n = 1 << size;
    rm_mask_t m = '0;
    if (op == `MHN_OP_ATOMIC_COMPARE) n = n / 2;
    for (int i = 0; i < n; i++) m[off+i] = 1;
    return m;
  endfunction

  // Bytes of the write data an atomic carries
  function automatic rm_mask_t rm_atomic_operand(bit [6:0] op, bit [47:0] addr, bit [2:0] size);
    int off = addr[5:0];
    int n = 1 << size;
    rm_mask_t m = '0;
    for (int i = 0; i < n; i++) m[off+i] = 1;
    return m;
  endfunction

  // Slice select: XOR fold of PA[47:6] in 3-bit groups
  function automatic bit [2:0] rm_slice_of(rm_line_t l);
    bit [2:0] h = '0;
    for (int i = 0; i < 14; i++) h ^= l[i*3+:3];
    return h;
  endfunction

  function automatic bit [11:0] rm_set_of(rm_line_t l);
    return l[14:3];  // PA[20:9]
  endfunction

  function automatic int rm_popcount16(bit [15:0] v);
    int n = 0;
    for (int i = 0; i < 16; i++) n += v[i];
    return n;
  endfunction

  function automatic string rm_st_name(bit [2:0] s);
    case (s)
      `MHN_ST_I: return "I";
      `MHN_ST_SC: return "SC";
      `MHN_ST_UC: return "UC";
      `MHN_ST_SD: return "SD";
      `MHN_ST_I_PD: return "I_PD";
      `MHN_ST_SC_PD: return "SC_PD";
      `MHN_ST_UC_PD: return "UD(UC_PD)";
      default: return "SD_PD";
    endcase
  endfunction

  function automatic string rm_req_name(bit [6:0] op);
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
      default: begin
        if (op >= `MHN_OP_ATOMIC_STORE && op < `MHN_OP_ATOMIC_LOAD)
          return $sformatf("AtomicStore.%0d", op[2:0]);
        if (op >= `MHN_OP_ATOMIC_LOAD && op <= 7'h3F) return $sformatf("AtomicLoad.%0d", op[2:0]);
        return $sformatf("REQ op %02h", op);
      end
    endcase
  endfunction

  function automatic string rm_snp_name(bit [4:0] op);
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
      default: return $sformatf("SNP op %02h", op);
    endcase
  endfunction

  function automatic bit rm_snp_is_fwd(bit [4:0] op);
    return op[4];
  endfunction

  function automatic string rm_fc_name(int fc);
    case (fc)
      `MHN_FC_BAD_OPCODE: return "BAD_OPCODE";
      `MHN_FC_BAD_ATTR: return "BAD_ATTR";
      `MHN_FC_BAD_STASH: return "BAD_STASH";
      `MHN_FC_UNKNOWN_SRC: return "UNKNOWN_SRC";
      `MHN_FC_BAD_ADDR: return "BAD_ADDR";
      `MHN_FC_NO_CREDIT: return "NO_CREDIT";
      `MHN_FC_CREDIT_UNUSED: return "CREDIT_UNUSED";
      `MHN_FC_QUARANTINED: return "QUARANTINED";
      `MHN_FC_UNEXP_RSP: return "UNEXP_RSP";
      `MHN_FC_UNEXP_DAT: return "UNEXP_DAT";
      `MHN_FC_DUP_COMPACK: return "DUP_COMPACK";
      `MHN_FC_DUP_SNPRESP: return "DUP_SNPRESP";
      `MHN_FC_DIRTY_CLAIM: return "DIRTY_CLAIM";
      `MHN_FC_BAD_DATAPULL: return "BAD_DATAPULL";
      `MHN_FC_SNP_TIMEOUT: return "SNP_TIMEOUT";
      `MHN_FC_WDATA_TIMEOUT: return "WDATA_TIMEOUT";
      `MHN_FC_COMPACK_TIMEOUT: return "COMPACK_TIMEOUT";
      `MHN_FC_PULL_TIMEOUT: return "PULL_TIMEOUT";
      `MHN_FC_AXI_RD_ERR: return "AXI_RD_ERR";
      `MHN_FC_AXI_WR_ERR: return "AXI_WR_ERR";
      `MHN_FC_AXI_WR_LOST: return "AXI_WR_LOST";
      `MHN_FC_OWNER_LOST: return "OWNER_LOST";
      `MHN_FC_QUARANTINE: return "QUARANTINE";
      `MHN_FC_WRONG_LANE: return "WRONG_LANE";
      `MHN_FC_BAD_TGT: return "BAD_TGT";
      default: return $sformatf("class %0d", fc);
    endcase
  endfunction

  // RECORDS

  typedef class rm_txn;
  typedef class rm_fault;

  // A line value the slice owes memory, newest last
  class rm_wver;
    int                seq;
    rm_data_t          d;
    rm_mask_t          k;  // bytes whose value is known
    rm_pois_t          p;
    rm_mask_t          need;  // bytes this version must write
    rm_mask_t          strb_max = '1;  // bytes its AXI write may strobe
    bit                any_data;  // poison rewrite, data bytes free
    bit                covered;  // an AXI write carried it
    bit                b_done;  // that write has its B response
    bit                b_err;
    int                aw_tag;  // AXI write that carried it
    int unsigned       c_made;
    int unsigned       c_req;  // REQ of the request that posted it
    bit                rewrite;  // poisoned rewrite after a write error
    int                owner_id;  // request that posted it
    rm_txn             owner;  // entry whose AXI write it is, when known
    bit          [1:0] b_code;
    int unsigned       c_b;  // cycle of its B response
  endclass

  // One line: filter mirror, node states, values
  class rm_line;
    rm_line_t line;
    bit [15:0] pres;
    bit own_v;
    bit [3:0] own;
    bit own_unsure;  // the slice may already have cleared the quarantined owner
    rm_cst_e cst[16];
    rm_data_t val;  // newest value the model has seen
    rm_mask_t vk;
    rm_pois_t vp;
    bit newer;  // the owner may hold a value newer than val
    rm_data_t ms;  // memory once every posted write has drained
    rm_mask_t msk;
    rm_pois_t msp;
    rm_data_t mem;  // memory image seen on AXI
    rm_mask_t memk;
    rm_pois_t memp;
    int wseq;
    // Line values just before a write error's B. A read that arrived
    // before that B may still get them while no newer version is posted.
    bit err_v;
    int unsigned err_c;
    int err_seq;
    rm_data_t err_val;
    rm_mask_t err_vk;
    rm_pois_t err_vp;
    rm_data_t err_ms;
    rm_mask_t err_msk;
    rm_pois_t err_msp;
    int wlast[64];  // newest version written per byte
    rm_wver wq[$];  // versions not yet done
    rm_txn q[$];  // chain: accepted or pending requests, oldest first
    int aw_open;  // AXI writes between AW and B
    int ar_open;  // AXI reads between AR and RLAST
    string hist[$];  // recent decisions, for failure messages
    int unsigned rel_c[$];  // last cycle each recent release of the line may still count
    function new(rm_line_t l);
      line = l;
      foreach (cst[i]) cst[i] = RM_I;
      foreach (wlast[i]) wlast[i] = 0;
    endfunction
    function void note(string s);
      hist.push_back(s);
      if (hist.size() > 6) void'(hist.pop_front());
    endfunction
    function string history();
      string s = "";
      foreach (hist[i]) s = {s, "\n    ", hist[i]};
      return s;
    endfunction
  endclass

  // One request, or a back-invalidation, or the implicit read of a DataPull
  class rm_txn;
    int                 id;
    int unsigned        c_req;
    int unsigned        c_first;  // first slice message seen
    int unsigned        c_rel;  // line released
    rm_req_s            r;
    rm_line_t           line;
    int                 slot;  // requester slot, -1 when unknown
    bit                 caching;
    bit                 trusted;
    rm_ts_e             st;
    int                 rej_fc;  // predicted rejection class
    bit          [31:0] rej_alt;  // further classes the log may show
    bit                 maybe_rej;  // may be rejected as quarantined
    bit                 credited;
    int                 trk;
    bit                 bi;  // back-invalidation of a filter victim
    bit                 pull;  // implicit read of a DataPull
    rm_txn              parent;
    rm_txn              child;
    bit                 skipped;  // a younger request to the line started first
    bit                 released;
    bit                 pin_full;  // its set may have had ten ways pinned by others since the REQ
    bit                 unloaded;  // nothing else outstanding at the REQ
    // plan at L4
    bit                 planned;
    int unsigned        c_plan;
    rm_ck_e             ck;
    bit          [15:0] pre_pres;
    bit                 pre_own_v;
    bit          [ 3:0] pre_own;
    bit          [15:0] tgt;
    bit          [ 4:0] sop                                                                [16];
    bit                 fwd;
    int                 fwd_slot;
    int                 err_pick;  // data after a write error: 1 as expected, 2 from before its B
    bit                 fwd_nomore;  // CompAck taken while the forward was open: R gets nothing more
    bit                 fwd_ans_in;  // the forwarding snoop's target has answered in full
    int unsigned        c_fwd_ans;  // port cycle of that answer
    int unsigned        c_fwd_beat;  // port cycle of the target's first data beat
    int                 c_fwd_end;  // last cycle of the phase of a timed-out forward
    bit          [ 1:0] fwd_nc_beats;  // target's data beats dropped for want of a link credit
    bit          [ 2:0] g_state;  // grant state, before a PD upgrade
    bit                 g_pd_ok;  // grant becomes UC_PD when dirty data passes
    bit                 coherent;  // data is the coherent value, not memory side
    bit                 need_data;  // a data source is needed
    bit                 mem_write;  // passes dirty snoop data to memory
    bit                 discard;  // dirty snoop data is dropped
    bit                 exp_ack;
    bit                 exp_wd;
    bit          [ 3:0] wd_op;
    int                 stash_slot;  // usable stash target, -1 when none
    bit                 stash_sent;
    // progress
    bit          [15:0] sent;
    bit          [15:0] ans;
    int unsigned        c_snp                                                              [16];
    bit          [ 1:0] sbeats                                                             [16];
    rm_data_t           sbuf                                                               [16];
    rm_chunk_t          spois                                                              [16];
    bit                 got_sdata;
    rm_data_t           sdata;
    rm_pois_t           sdp;
    bit                 spd;
    bit                 fwded;  // owner forwarded data to the requester
    bit          [ 2:0] fwd_state;
    bit                 pulled;
    bit                 declined;
    rm_txn_t            pull_txn;
    bit                 dbid_sent;
    bit                 comp_sent;
    bit                 cdbid_sent;
    bit          [ 1:0] cd_beats;
    bit                 cd_done;
    int unsigned        c_last_out;
    bit                 stashdone_sent;
    bit                 persist_sent;
    bit                 ack_got;
    bit          [ 1:0] wd_beats;
    rm_data_t           wdata;
    rm_mask_t           wbe;
    rm_chunk_t          wpois;
    bit          [ 2:0] wresp;
    bit                 wd_done;
    bit                 wd_cancel;
    int unsigned        c_wd_start;
    bit                 mem_err;  // AXI read error seen
    bit          [ 1:0] mem_err_code;
    bit          [ 1:0] mem_beat_err                                                       [ 2];
    bit                 ar_seen;
    int                 persist_seq;
    rm_data_t           exp_d;  // value fixed at the first CompData beat
    rm_mask_t           exp_k;
    rm_pois_t           exp_p;
    bit                 exp_fixed;
    bit          [ 1:0] exp_err;
    bit                 timed_out;
    bit                 w_applied;  // write, operand or copy-back data taken into the line
    bit                 posted_pd;  // dirty snoop data posted to memory
    bit          [15:0] lost;  // snoops settled without an answer
    bit                 st_sent;  // stash snoop sent
    bit                 st_ans;
    int unsigned        c_st;
    int unsigned        c_dbid;  // DBIDResp or CompDBIDResp sent
    int unsigned        c_ack_start;
    bit                 wu_ready;  // WriteUniqueStash line whole, ready to offer
    rm_data_t           wu_d;
    rm_mask_t           wu_k;
    rm_pois_t           wu_p;
    rm_mask_t           wu_own;  // bytes of the offer from R or snoop data
    rm_mask_t           wu_lost;  // bytes of discarded chunks R did not write
    rm_data_t           old_d;  // atomic: line before the operation
    rm_mask_t           old_k;
    rm_pois_t           old_p;
    bit                 a_poisoned;  // atomic not performed on poisoned data
    bit                 ar_done;  // memory read data complete
    bit                 rej_optional_fc;
    int                 maybe_fc;  // class of a possible rejection
    int                 gate_slot;  // owner whose answer gates the memory read
    bit                 pd_to_r;  // dirty snoop data passes to R as UC_PD
    bit                 ow_snooped;  // WriteUniqueFull discarded an owner's data
    bit                 q_reject;  // source quarantined before its L4
    bit                 lost_data;  // owner's data lost, line poisoned
    bit                 ptl_fill;  // partial snoop data merged under memory data
    rm_mask_t           sdk;
    rm_mask_t           sneed;  // bytes of the snoop data owed to memory
    bit          [ 3:0] wd_first_op;
    int                 sb_kind                                                            [16];
    bit          [ 2:0] sb_resp                                                            [16];
    bit          [ 2:0] sb_f                                                               [16];
    rm_mask_t           sbe                                                                [16];
    bit                 bad_ans                                                            [16];
    bit                 old_fixed;
    bit                 wd_timeout;
    bit                 ack_timeout;
    bit                 life_flagged;
    bit                 wu_posted;
    int                 n_ver;  // versions this request posted
    rm_mask_t           wu_need;
    bit          [ 1:0] wu_err;
    bit                 ack_armed;  // CompAck or pull timer running
    bit                 ack_waived;  // requester quarantined, CompAck no longer awaited
    bit                 served_anyway;  // reached L4 just before its source's quarantine
    bit                 plain_stash;  // no way held: served without the stash
    bit          [15:0] q_ambig;  // holders whose quarantine the lookup may not have seen
    bit                 reread_ok;  // may read again after posting an unsure owner's line
    bit                 refused;  // pull whose second lookup found the stashee quarantined
    bit                 g_alt_v;  // grant if the lookup saw those quarantines
    bit          [ 2:0] g_alt;
    int                 c_ended;  // a write data or snoop wait last ended without its answer
    bit                 wd_fuzzy;  // last write beat taken as its node's quarantine may have landed
    rm_fault            wd_fz_rec[$];  // QUARANTINED records its beats give when refused
    function new();
      trk = -1;
      slot = -1;
      fwd_slot = -1;
      stash_slot = -1;
      persist_seq = -1;
      c_ended = -1;
    endfunction
  endclass

  // AXI transactions
  class rm_axr;
    int                id;
    rm_line_t          line;
    rm_txn             t;
    int                beats;
    bit                err;
    bit          [1:0] code;
    int unsigned       c_ar;
  endclass

  class rm_axw;
    int          id;
    int          tag;
    rm_line_t    line;
    bit          have_aw;
    int          beats;
    rm_data_t    d;
    rm_mask_t    strb;
    rm_chunk_t   p;
    rm_wver      vers    [$];
    int unsigned c_aw;
    bit          rewrite;
    int          seq;  // newest version it writes, even one written before
  endclass

  // A fault the slice must log
  class rm_fault;
    int                 fc;
    int                 chan;  // CHANNEL field, -1 when not predicted
    bit                 src_valid;
    bit                 nid_known;
    bit                 txn_known;
    bit                 op_known;
    bit                 trk_known;  // TRK_VALID and TRK predicted
    bit                 line_known;
    int unsigned        window;  // cycles allowed from c_fault to the record
    bit          [31:0] alt;  // other classes accepted for the same event
    rm_nid_t            nid;
    rm_txn_t            txn;
    bit          [ 6:0] op;
    bit          [47:0] addr;
    int                 trk;
    rm_txn              tx;  // entry whose tracker index the record names
    int unsigned        c_fault;
    bit                 matched;
    bit                 merged;  // matched as a REPEAT of another record
    int unsigned        merged_rc;  // CYCLE of that record
    bit                 optional;  // the slice may or may not log it
    bit                 addr_known;
    bit                 at_release;  // OWNER_LOST predicted at a release ask
    bit                 rel_edge;  // flit fault near its node's release end
    bit                 edge_rel_v;
    int unsigned        c_edge_rel;  // end of that release, as the model saw it
    int                 matched_fc;  // class of the record that took it
    string              why;
  endclass

  // An OWNER_LOST record held until a victim write shows its fault
  class rm_early_lost;
    rm_line_t    line;
    bit          line_open;  // the named line's write is still to come
    rm_nid_t     nid;
    int unsigned rc;
    int          left;  // faults of the record still to be shown
    int          trk;  // entry, opcode and TxnID the record names
    bit [6:0]    op;
    rm_txn_t     txn;
  endclass

  // THE MODEL
  class mhn_ref_model;
    `include "mhn_ref_engine.svh"
  endclass

endpackage
