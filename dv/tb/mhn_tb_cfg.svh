// TESTBENCH KNOBS
// Channel delay arrays are indexed by chan_e. Toward the slice REQ, RSP and
// DAT are used, toward the nodes RSP, SNP and DAT.
class mhn_cfg;
  int seed = 1;
  nid_t home_nid = 11'h7E0;
  bit [2:0] slice_id = 3'd5;

  // AGENTS
  int n_cache = 4;  // active caching slots 0..n_cache-1
  int n_io = 2;  // active I/O slots 16..16+n_io-1
  bit [31:0] untrusted = 0;  // slot mask
  nid_t slot_nid[32];

  // INTERCONNECT
  int home_dly_min[4] = '{1, 1, 1, 1};
  int home_dly_max[4] = '{1, 1, 1, 1};
  int node_dly_min[4] = '{1, 1, 1, 1};
  int node_dly_max[4] = '{1, 1, 1, 1};
  int peer_dly_min = 1;
  int peer_dly_max = 1;
  bit reorder = 0;  // flits of one source, target and channel may overtake
  int out_slots[4] = '{0, 15, 15, 15};
  int bp_pct[4] = '{0, 0, 0, 0};  // cycles a credit is withheld
  int bp_stall_pct = 0;  // chance per cycle to start a stall burst
  int bp_stall_max = 0;

  // MEMORY
  int rd_lat = 40;
  int wr_lat = 40;
  int lat_jitter = 0;
  int arready_pct = 100;
  int awready_pct = 100;
  int wready_pct = 100;
  int rgap_pct = 0;
  int bgap_pct = 0;
  bit mem_ooo = 1;
  bit mem_interleave = 0;
  int rd_err_pm = 0;
  int wr_err_pm = 0;
  bit strict_line_bursts = 1;

  // TRAFFIC
  int issue_pct = 0;  // chance per cycle an idle-capable agent issues
  int max_out = 4;
  int store_pct = 20;
  int evict_pct = 10;
  int silent_drop_pct = 0;
  bit use_stash = 1;
  bit use_atomics = 1;
  bit use_make_invalid = 1;
  int fault_pm = 0;  // malformed messages per thousand, faulty agents only
  bit [31:0] faulty = 0;  // slot mask of agents that inject faults
  bit [15:0] fault_kinds = 16'hFFFF;
  int max_life = 4096;  // cycles a request may stay outstanding

  // THROUGHPUT WORKLOAD
  bit tput_mode;  // fixed read and CMO mix, clean caches, no stores
  int tput_max_out = 8;
  int tput_capacity = 384;  // lines of this slice a model holds
  int snoop_delay = 0;  // cycles from a snoop to its answer
  int compack_delay = 0;  // cycles from the last data beat to CompAck
  int msg_fault_pct = 0;  // faulty models: chance a message is malformed
  bit icn_round_robin = 0;  // REQ toward the slice round robin over sources

  // TIMING
  int watchdog = 400000;
  int init_cycles = 512;  // filter init sweep, no input credit before it ends

  function new();
    for (int i = 0; i < 16; i++) slot_nid[i] = nid_t'(11'h010 + i * 3);
    for (int i = 16; i < 32; i++) slot_nid[i] = nid_t'(11'h100 + (i - 16) * 5);
  endfunction

  function void set_all_delays(int lo, int hi);
    for (int c = 0; c < 4; c++) begin
      home_dly_min[c] = lo;
      home_dly_max[c] = hi;
      node_dly_min[c] = lo;
      node_dly_max[c] = hi;
    end
    peer_dly_min = lo;
    peer_dly_max = hi;
  endfunction

  function void set_backpressure(int pct);
    for (int c = 1; c < 4; c++) bp_pct[c] = pct;
  endfunction

  function void plusargs();
    int v;
    if ($value$plusargs("SEED=%d", v)) seed = v;
    if ($value$plusargs("WATCHDOG=%d", v)) watchdog = v;
    if ($value$plusargs("MEMLAT=%d", v)) begin
      rd_lat = v;
      wr_lat = v;
    end
    if ($value$plusargs("BP=%d", v)) set_backpressure(v);
    if ($value$plusargs("SLICE=%d", v)) slice_id = 3'(v);
    if ($value$plusargs("MAXERR=%d", v)) mhn_log::max_errors = v;
    if ($test$plusargs("VERBOSE")) mhn_log::verbose = 1;
    if ($test$plusargs("NO_STASH")) use_stash = 0;
    if ($test$plusargs("NO_ATOMICS")) use_atomics = 0;
  endfunction
endclass

// ONE REQUEST OF AN AGENT
class mhn_txn;
  static int next_id;
  int id;
  int slot;
  txn_t txnid;
  bit [6:0] op;
  bit [47:0] addr;
  laddr_t line;
  req_t req;
  string tag;

  // progress
  int issue_cycle;
  int life_start;  // issue, or the resend with a credit
  int sent_cycle = -1;
  int first_sent_cycle = -1;
  int done_cycle = -1;
  bit sent;
  bit waiting_credit;
  bit [3:0] credit_type;
  int retries;
  int retry_cycle = -1;  // RetryAck at the agent
  int retry_rank;  // requests of the agent waiting for a credit, this one included
  int grant_wait = -1;  // RetryAck to the PCrdGrant it was resent with
  bit got_comp;
  bit got_dbid;
  bit got_persist;
  bit got_stashdone;
  bit got_receipt;
  bit data_sent;
  bit compack_sent;
  bit ack_delayed;
  bit done;
  bit rejected;
  bit any_response;
  txn_t dbid;
  nid_t home;

  // read data
  bit [1:0] beats;
  line_t rdata;
  bemask_t rbe;
  poison_t rpoison;
  bit [2:0] rresp;
  bit [1:0] rresperr;  // an error of either beat, else OK
  bit [1:0] rresperr_beat[2];
  nid_t rsrc;
  txn_t rdbid;
  bit [2:0] comp_resp;
  bit [1:0] comp_err;
  int comp_cycle = -1;
  bit [1:0] persist_err;
  int persist_cycle = -1;
  bit [1:0] dbid_err;
  int dbid_cycle = -1;

  // write and atomic payload
  bit cancel;  // WriteDataCancel instead of data
  line_t wdata;
  bemask_t wbe;
  poison_t wpoison;
  bit [2:0] wresp;
  int atomic_bytes;

  // expectations
  bit expect_reject;
  int fault_class;
  int fault_id = -1;
  int golden_lo;
  bit golden_writer;
  cstate_e start_state;
  bit poison_expected;
  bit no_data_check;

  function new();
    id = next_id++;
  endfunction

  function string describe();
    return $sformatf("%s txn=%0h addr=%012h", req_op_name(op), txnid, addr);
  endfunction
endclass

// REQUEST OPTIONS
class mhn_req_opts;
  bit has_data;
  line_t data;
  bemask_t be = '1;
  poison_t poison;
  int stash_slot = -1;  // -1: no stash target
  nid_t stash_nid_raw;
  bit stash_nid_raw_valid;
  bit [4:0] lpid;
  bit lpid_valid;
  bit [7:0] grp;
  int atomic_bytes = 8;
  int addr_offset;  // byte offset added by the random traffic
  bit [127:0] operand;  // compare value for AtomicCompare
  bit [127:0] swap;  // swap value for AtomicCompare
  bit operand_from_line;  // compare value taken from the newest known line value
  int expcompack = -1;  // -1: the legal value
  int memattr = -1;
  int snpattr = -1;
  int size = -1;
  int allowretry = -1;
  int tgt = -1;  // TgtID written in the flit; the interconnect still routes it home
  bit cancel;  // send WriteDataCancel
  bit expect_reject;
  int fault_class;
  string tag;
endclass

// FLIT IN THE INTERCONNECT
class mhn_flit;
  static int next_seq;
  chan_e ch;
  dat_flit_t bits;
  nid_t src;
  nid_t tgt;
  int ready;
  int seq;
  int born;
  int fault_id = -1;
  mhn_txn txn;
  bit to_home;

  function new();
    seq = next_seq++;
  endfunction
endclass

// INJECTED FAULT RECORD
class mhn_fault_rec;
  int id;
  int fclass;
  int alt_class;  // a second class the record may show
  nid_t src;
  bit src_valid = 1;
  txn_t txn;
  bit [47:0] addr;
  int made_cycle;
  int port_cycle = -1;  // cycle the flit was valid at the slice input, or the timer expired
  bit timer;
  bit logged;
  int log_cycle;
endclass

// APB TRANSFER REQUESTED BY A TEST
class mhn_apb_req;
  bit write;
  bit [11:0] addr;
  bit [31:0] wdata;
  bit [31:0] rdata;
  bit slverr;
  bit done;
endclass

// Shared with the top module: the negative clock edge the tests step on,
// the APB transfers they queue, and the reset cycles they ask for
event tb_negedge;
mhn_apb_req apb_queue[$];
int reset_request;
