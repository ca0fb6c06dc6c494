// Shared widths, flit layouts and encodings of the Manresa-HN slice.
`ifndef MHN_DEFS_VH
`define MHN_DEFS_VH

// SIZES
// The proofs under dv/formal set the guarded sizes smaller.
`define MHN_NID_W          11
`define MHN_TXN_W          12
`define MHN_PA_W           48
`define MHN_LINE_W         42   // PA[47:6]
`define MHN_DATA_W         256
`define MHN_BE_W           32
`define MHN_POISON_W       4    // one bit per 64 data bits
`define MHN_LPID_W         5
`define MHN_GRP_W          8
`ifndef MHN_TRK_N
`define MHN_TRK_N          128
`endif
`ifndef MHN_TRK_W
`define MHN_TRK_W          7
`endif
`define MHN_TRK_BI_RESERVE 4    // entries kept for back-invalidations
`define MHN_CHAIN_CAP      4    // new requests beyond this chain length are retried
`define MHN_PCRD_MAX       2    // outstanding protocol credit grants
`define MHN_PE_CLASS_W     5    // completion class of a protocol engine entry
`define MHN_PE_ACTIONS_W   24   // actions of the completion table
`define MHN_ALU_SLOT_PLAIN 4'd6  // operand slots that atomics with AllowRetry 1 may claim
`define MHN_WD_HELD_PLAIN  6'd4  // held DBIDResps at which a write with AllowRetry 1 is retried
`define MHN_SLOT_N         32   // node table slots, 0-15 caching, 16-31 I/O
`define MHN_SLOT_W         5
`ifndef MHN_CSLOT_N
`define MHN_CSLOT_N        16   // caching slots, one presence bit each
`endif
`ifndef MHN_CSLOT_W
`define MHN_CSLOT_W        4
`endif
`ifndef MHN_SF_SETS
`define MHN_SF_SETS        4096
`endif
`ifndef MHN_SF_SET_W
`define MHN_SF_SET_W       12   // PA[20:9]
`endif
`define MHN_SF_WAYS        12
`define MHN_SF_WAY_W       4
`define MHN_SF_PIN_LIMIT   4'd10  // other pins of a set at which a request with AllowRetry 1 is retried
`define MHN_SF_TAG_W       27   // PA[47:21]
`define MHN_SF_BANKS       8
`define MHN_SF_BANK_W      3
`define MHN_SF_ROW_W       9    // PA[20:12]
`define MHN_SF_WQ_N        8
`ifndef MHN_AXI_ID_W
`define MHN_AXI_ID_W       6
`endif
`ifndef MHN_AXI_ID_N
`define MHN_AXI_ID_N       64
`endif
`define MHN_LOG_N          32
`define MHN_CYCLE_W        32

// LINK CREDITS
`define MHN_REQ_IN_CRD     4
`define MHN_RSP_IN_CRD     8
`define MHN_ACK_IN_CRD     8    // RSP in, acknowledgement lane
`define MHN_ACK_WAIT_W     3    // queue wait of an acknowledgement-lane flit, up to MHN_ACK_IN_CRD - 1
`define MHN_SNPRSP_IN_CRD  8    // RSP in, snoop-response lane
`define MHN_DAT_IN_CRD     8
`define MHN_OUT_CRD_MAX    15
`define MHN_CRD_W          4

// REQ FLIT
`define MHN_REQ_W          129
`define MHN_REQ_TGT        10:0
`define MHN_REQ_SRC        21:11
`define MHN_REQ_TXN        33:22
`define MHN_REQ_OPCODE     40:34
`define MHN_REQ_ADDR       88:41
`define MHN_REQ_SIZE       91:89
`define MHN_REQ_MEMATTR    95:92
`define MHN_REQ_SNPATTR    96
`define MHN_REQ_EXPCOMPACK 97
`define MHN_REQ_ALLOWRETRY 98
`define MHN_REQ_PCRDTYPE   102:99
`define MHN_REQ_STASHNID   113:103
`define MHN_REQ_STASHNIDV  114
`define MHN_REQ_STASHLPID  119:115
`define MHN_REQ_STASHLPIDV 120
`define MHN_REQ_STASHGRP   128:121

// RSP FLIT
`define MHN_RSP_W          71
`define MHN_RSP_TGT        10:0
`define MHN_RSP_SRC        21:11
`define MHN_RSP_TXN        33:22
`define MHN_RSP_OPCODE     38:34
`define MHN_RSP_RESPERR    40:39
`define MHN_RSP_RESP       43:41
`define MHN_RSP_FWDSTATE   46:44   // FwdState, or DataPull in bit 44
`define MHN_RSP_DBID       58:47
`define MHN_RSP_PCRDTYPE   62:59
`define MHN_RSP_GRP        70:63   // StashGroupID of StashDone, PGroupID of Persist

// SNP FLIT
`define MHN_SNP_W          113
`define MHN_SNP_TGT        10:0
`define MHN_SNP_SRC        21:11
`define MHN_SNP_TXN        33:22
`define MHN_SNP_OPCODE     38:34
`define MHN_SNP_ADDR       80:39   // line address PA[47:6]
`define MHN_SNP_FWDNID     91:81
`define MHN_SNP_FWDTXN     103:92
`define MHN_SNP_RETTOSRC   104
`define MHN_SNP_DNGTSD     105     // DoNotGoToSD
`define MHN_SNP_DNDP       106     // DoNotDataPull
`define MHN_SNP_STASHLPID  111:107
`define MHN_SNP_STASHLPIDV 112

// DAT FLIT
`define MHN_DAT_W          362
`define MHN_DAT_TGT        10:0
`define MHN_DAT_SRC        21:11
`define MHN_DAT_TXN        33:22
`define MHN_DAT_OPCODE     37:34
`define MHN_DAT_RESPERR    39:38
`define MHN_DAT_RESP       42:40
`define MHN_DAT_FWDSTATE   45:43   // FwdState, or DataPull in bit 43
`define MHN_DAT_HOMENID    56:46
`define MHN_DAT_DBID       68:57
`define MHN_DAT_DATAID     69      // beat: 0 carries bytes 0-31, 1 carries bytes 32-63
`define MHN_DAT_BE         101:70
`define MHN_DAT_DATA       357:102
`define MHN_DAT_POISON     361:358

// REQ OPCODES
`define MHN_REQ_OP_W                7
`define MHN_OP_READ_NO_SNP          7'h01
`define MHN_OP_READ_ONCE            7'h02
`define MHN_OP_READ_ONCE_CLEAN_INV  7'h03
`define MHN_OP_READ_ONCE_MAKE_INV   7'h04
`define MHN_OP_READ_CLEAN           7'h05
`define MHN_OP_READ_NOT_SHARED_DIRTY 7'h06
`define MHN_OP_READ_SHARED          7'h07
`define MHN_OP_READ_UNIQUE          7'h08
`define MHN_OP_READ_PREFER_UNIQUE   7'h09
`define MHN_OP_MAKE_READ_UNIQUE     7'h0A
`define MHN_OP_CLEAN_UNIQUE         7'h10
`define MHN_OP_MAKE_UNIQUE          7'h11
`define MHN_OP_EVICT                7'h12
`define MHN_OP_CLEAN_SHARED         7'h13
`define MHN_OP_CLEAN_SHARED_PERSIST 7'h14
`define MHN_OP_CLEAN_SHARED_PERSIST_SEP 7'h15
`define MHN_OP_CLEAN_INVALID        7'h16
`define MHN_OP_MAKE_INVALID         7'h17
`define MHN_OP_STASH_ONCE_SHARED    7'h18
`define MHN_OP_STASH_ONCE_UNIQUE    7'h19
`define MHN_OP_STASH_ONCE_SEP_SHARED 7'h1A
`define MHN_OP_STASH_ONCE_SEP_UNIQUE 7'h1B
`define MHN_OP_WRITE_NO_SNP_PTL     7'h20
`define MHN_OP_WRITE_NO_SNP_FULL    7'h21
`define MHN_OP_WRITE_UNIQUE_PTL     7'h22
`define MHN_OP_WRITE_UNIQUE_FULL    7'h23
`define MHN_OP_WRITE_UNIQUE_PTL_STASH 7'h24
`define MHN_OP_WRITE_UNIQUE_FULL_STASH 7'h25
`define MHN_OP_WRITE_BACK_PTL       7'h26
`define MHN_OP_WRITE_BACK_FULL      7'h27
`define MHN_OP_WRITE_CLEAN_FULL     7'h28
`define MHN_OP_WRITE_EVICT_FULL     7'h29
`define MHN_OP_WRITE_EVICT_OR_EVICT 7'h2A
`define MHN_OP_ATOMIC_STORE         7'h30   // 7'h30 to 7'h37, low three bits are the operation
`define MHN_OP_ATOMIC_LOAD          7'h38   // 7'h38 to 7'h3F, low three bits are the operation
`define MHN_OP_ATOMIC_SWAP          7'h40
`define MHN_OP_ATOMIC_COMPARE       7'h41

// ATOMIC OPERATIONS (low three opcode bits of AtomicStore and AtomicLoad)
`define MHN_AOP_ADD                 3'd0
`define MHN_AOP_CLR                 3'd1
`define MHN_AOP_EOR                 3'd2
`define MHN_AOP_SET                 3'd3
`define MHN_AOP_SMAX                3'd4
`define MHN_AOP_SMIN                3'd5
`define MHN_AOP_UMAX                3'd6
`define MHN_AOP_UMIN                3'd7

// RSP OPCODES
`define MHN_RSP_OP_W                5
`define MHN_RSP_SNP_RESP            5'h01
`define MHN_RSP_COMP_ACK            5'h02
`define MHN_RSP_RETRY_ACK           5'h03
`define MHN_RSP_COMP                5'h04
`define MHN_RSP_COMP_DBID_RESP      5'h05
`define MHN_RSP_DBID_RESP           5'h06
`define MHN_RSP_PCRD_GRANT          5'h07
`define MHN_RSP_READ_RECEIPT        5'h08
`define MHN_RSP_SNP_RESP_FWDED      5'h09
`define MHN_RSP_STASH_DONE          5'h0A
`define MHN_RSP_PERSIST             5'h0B

// SNP OPCODES
`define MHN_SNP_OP_W                5
`define MHN_SNP_SHARED              5'h01
`define MHN_SNP_CLEAN               5'h02
`define MHN_SNP_ONCE                5'h03
`define MHN_SNP_NOT_SHARED_DIRTY    5'h04
`define MHN_SNP_UNIQUE_STASH        5'h05
`define MHN_SNP_MAKE_INVALID_STASH  5'h06
`define MHN_SNP_UNIQUE              5'h07
`define MHN_SNP_CLEAN_SHARED        5'h08
`define MHN_SNP_CLEAN_INVALID       5'h09
`define MHN_SNP_MAKE_INVALID        5'h0A
`define MHN_SNP_STASH_UNIQUE        5'h0B
`define MHN_SNP_STASH_SHARED        5'h0C
`define MHN_SNP_PREFER_UNIQUE       5'h0D
`define MHN_SNP_SHARED_FWD          5'h11
`define MHN_SNP_CLEAN_FWD           5'h12
`define MHN_SNP_ONCE_FWD            5'h13
`define MHN_SNP_NOT_SHARED_DIRTY_FWD 5'h14
`define MHN_SNP_PREFER_UNIQUE_FWD   5'h15
`define MHN_SNP_UNIQUE_FWD          5'h17

// DAT OPCODES
`define MHN_DAT_OP_W                4
`define MHN_DAT_SNP_RESP_DATA       4'h1
`define MHN_DAT_COPY_BACK_WR_DATA   4'h2
`define MHN_DAT_NON_COPY_BACK_WR_DATA 4'h3
`define MHN_DAT_COMP_DATA           4'h4
`define MHN_DAT_SNP_RESP_DATA_PTL   4'h5
`define MHN_DAT_SNP_RESP_DATA_FWDED 4'h6
`define MHN_DAT_WRITE_DATA_CANCEL   4'h7

// RESP AND FWDSTATE (cache state, with PD for passed-dirty)
`define MHN_ST_W                    3
`define MHN_ST_I                    3'd0
`define MHN_ST_SC                   3'd1
`define MHN_ST_UC                   3'd2
`define MHN_ST_SD                   3'd3
`define MHN_ST_I_PD                 3'd4
`define MHN_ST_SC_PD                3'd5
`define MHN_ST_UC_PD                3'd6   // UD granted or passed
`define MHN_ST_SD_PD                3'd7

// RESPERR
`define MHN_ERR_OK                  2'd0
`define MHN_ERR_EXOK                2'd1
`define MHN_ERR_DERR                2'd2
`define MHN_ERR_NDERR               2'd3

// MEMATTR BITS
`define MHN_MA_EWA                  0
`define MHN_MA_DEVICE               1
`define MHN_MA_CACHEABLE            2
`define MHN_MA_ALLOCATE             3

// FAULT CLASSES (syndrome log and counters)
`define MHN_FC_W                    5
`define MHN_FC_NONE                 5'd0
`define MHN_FC_BAD_OPCODE           5'd1
`define MHN_FC_BAD_ATTR             5'd2
`define MHN_FC_BAD_STASH            5'd3
`define MHN_FC_UNKNOWN_SRC          5'd4
`define MHN_FC_BAD_ADDR             5'd5
`define MHN_FC_NO_CREDIT            5'd6
`define MHN_FC_CREDIT_UNUSED        5'd7
`define MHN_FC_QUARANTINED          5'd8
`define MHN_FC_UNEXP_RSP            5'd9
`define MHN_FC_UNEXP_DAT            5'd10
`define MHN_FC_DUP_COMPACK          5'd11
`define MHN_FC_DUP_SNPRESP          5'd12
`define MHN_FC_DIRTY_CLAIM          5'd13
`define MHN_FC_BAD_DATAPULL         5'd14
`define MHN_FC_SNP_TIMEOUT          5'd15
`define MHN_FC_WDATA_TIMEOUT        5'd16
`define MHN_FC_COMPACK_TIMEOUT      5'd17
`define MHN_FC_PULL_TIMEOUT         5'd18
`define MHN_FC_AXI_RD_ERR           5'd19
`define MHN_FC_AXI_WR_ERR           5'd20
`define MHN_FC_AXI_WR_LOST          5'd21
`define MHN_FC_OWNER_LOST           5'd22
`define MHN_FC_QUARANTINE           5'd23
`define MHN_FC_WRONG_LANE           5'd24
`define MHN_FC_BAD_TGT              5'd25
`define MHN_FC_N                    26      // class codes in use, 0 to 25

// REGISTER OFFSETS (APB byte addresses)
`define MHN_APB_ADDR_W              12
`define MHN_REG_ID                  12'h000
`define MHN_REG_STATUS              12'h004
`define MHN_REG_IRQ_STATUS          12'h010
`define MHN_REG_IRQ_ENABLE          12'h014
`define MHN_REG_SNP_TIMEOUT         12'h020
`define MHN_REG_WDATA_TIMEOUT       12'h024
`define MHN_REG_COMPACK_TIMEOUT     12'h028
`define MHN_REG_PULL_TIMEOUT        12'h02C
`define MHN_REG_CREDIT_TIMEOUT      12'h030
`define MHN_REG_QUAR_THRESHOLD      12'h034
`define MHN_REG_QUAR_STATUS         12'h038
`define MHN_REG_QUAR_RELEASE        12'h03C
`define MHN_REG_LOG_STATUS          12'h040
`define MHN_REG_LOG_POP             12'h044
`define MHN_REG_LOG_W0              12'h050
`define MHN_REG_LOG_W1              12'h054
`define MHN_REG_LOG_W2              12'h058
`define MHN_REG_LOG_W3              12'h05C
`define MHN_REG_CYCLE               12'h060
`define MHN_REG_CLASS_COUNT         12'h080   // 32 words, one per fault class
`define MHN_REG_NODE                12'h100   // 32 words, one per node slot
`define MHN_REG_NODE_FAULTS         12'h180   // 32 words, one per node slot
`define MHN_ID_VALUE                32'h4D484E01

// IRQ STATUS BITS
`define MHN_IRQ_FAULT               0
`define MHN_IRQ_LOG_OVERFLOW        1
`define MHN_IRQ_AXI_WR_ERR          2
`define MHN_IRQ_UNRECOVERABLE       3
`define MHN_IRQ_QUARANTINE          4
`define MHN_IRQ_RELEASE_DONE        5
`define MHN_IRQ_W                   6

// NODE TABLE WORD
`define MHN_NODE_NID                10:0
`define MHN_NODE_VALID              16
`define MHN_NODE_TRUSTED            17

// TIMEOUT DEFAULTS AND CLAMPS (cycles)
`define MHN_TO_W                    12
`define MHN_TO_MIN                  12'd16
`define MHN_TO_SNP_DEFAULT          12'd96
`define MHN_TO_SNP_MAX              12'd96
`define MHN_TO_WDATA_DEFAULT        12'd64
`define MHN_TO_WDATA_MAX            12'd64
`define MHN_TO_COMPACK_DEFAULT      12'd64
`define MHN_TO_COMPACK_MAX          12'd64
`define MHN_TO_PULL_DEFAULT         12'd64
`define MHN_TO_PULL_MAX             12'd64
`define MHN_TO_CREDIT_DEFAULT       12'd512
`define MHN_TO_CREDIT_MAX           12'd1024
`define MHN_QUAR_THRESHOLD_DEFAULT  8'd8

// FAULT RECORD (unit fault ports into the error unit)
`define MHN_FLT_W          94
`define MHN_FLT_CLASS      4:0
`define MHN_FLT_NID        15:5
`define MHN_FLT_TXN        27:16
`define MHN_FLT_OPCODE     34:28
`define MHN_FLT_ADDR       82:35
`define MHN_FLT_TRK        89:83
`define MHN_FLT_TRKV       90
`define MHN_FLT_REPEAT     93:91   // further faults of the same class and node the record carries
`define MHN_FLT_REPEAT_W   3
`define MHN_FLT_REPEAT_LSB 91

// FAULT PORTS (index into the error unit's fault port vector)
`define MHN_FLT_PORTS      8
`define MHN_FLT_PORT_ING   0    // request ingress
`define MHN_FLT_PORT_TRK   1    // tracker
`define MHN_FLT_PORT_SE    2    // snoop engine, snoop-response lane and snoop data
`define MHN_FLT_PORT_SE2   3    // snoop engine, second fault of one answer
`define MHN_FLT_PORT_ACK   4    // acknowledgement lane
`define MHN_FLT_PORT_DB    5    // data buffer
`define MHN_FLT_PORT_MI    6    // memory interface
`define MHN_FLT_PORT_SF    7    // snoop filter

// WAITING FAULT RECORDS (error unit)
`define MHN_FLT_WAIT_N     45   // two nodes with every class that names a node, and the AXI classes
`define MHN_FLT_WAIT_W     6

// WRITE DATA MODES (protocol engine to tracker)
`define MHN_WD_W           2
`define MHN_WD_COPYBACK    2'd0    // written when passed dirty
`define MHN_WD_EVICT       2'd1    // written unless the line was dropped
`define MHN_WD_ALWAYS      2'd2    // non-copyback write data
`define MHN_WD_DISCARD     2'd3    // taken and dropped

// WRITE DATA PACING
`define MHN_WD_BUDGET      9'd8    // write beats owed at most, DBIDResp included
`define MHN_WD_OWED_W      9       // sum of every entry's owed beats

// FOLLOW-UP RESPONSE CONDITIONS
`define MHN_FU_W           2
`define MHN_FU_NOW         2'd0
`define MHN_FU_POSTED      2'd1
`define MHN_FU_B           2'd2
`define MHN_FU_ACK         2'd3

// CHECKED REQUEST (ingress to tracker)
`define MHN_RQ_W           124
`define MHN_RQ_OPCODE      6:0
`define MHN_RQ_ADDR        54:7
`define MHN_RQ_SIZE        57:55
`define MHN_RQ_SRCNID      68:58
`define MHN_RQ_TXN         80:69
`define MHN_RQ_SRCSLOT     85:81
`define MHN_RQ_EXPCOMPACK  86
`define MHN_RQ_CREDITED    87      // AllowRetry clear, holding a granted credit
`define MHN_RQ_MEMATTR     91:88
`define MHN_RQ_TRUSTED     92
`define MHN_RQ_CACHING     93      // source is a caching slot (0-15)
`define MHN_RQ_STASHOK     94      // stash target usable
`define MHN_RQ_STASHSLOT   98:95
`define MHN_RQ_STASHNID    109:99
`define MHN_RQ_STASHLPID   114:110
`define MHN_RQ_STASHLPIDV  115
`define MHN_RQ_STASHGRP    123:116

`endif
