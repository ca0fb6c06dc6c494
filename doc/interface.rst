Manresa-HN interface specification
==================================

Manresa-HN is one home node slice. It is the point of coherence and the point
of ordering for the lines whose address hashes to its ``slice_id``. It keeps
an inclusive snoop filter over the caching requesters, serializes every
request to a line, sends snoops, and reads and writes memory over AXI4.
Requesters reach it over four credit-flowed channels (REQ, RSP, SNP, DAT),
software reaches it over APB4.

This document specifies what the ports and registers show. Everything a
reference model or a test needs is stated here once. The protocol is our own. Its
transaction names and meanings follow the reference documents *CHI
transaction classes: read and dataless*, *CHI advanced features: stashing,
DVM and I/O release* and *CHI transaction summary tables*, and its encodings
are ours. We do not claim compatibility with any other protocol.

Terms used throughout:

* A *line* is 64 bytes, addressed by PA[47:6].
* *R* is the requester of a transaction, *S* a stash target, *O* the owner
  recorded in the filter, *P* the presence vector recorded in the filter.
* A *caching slot* is a node-table slot 0 to 15, an *I/O slot* is 16 to 31.
  Only caching slots have presence bits.
* Cycle numbers count clock periods. Cycle 0 is the period that ends with
  the first rising edge at which ``rst_n`` is sampled high, and a port value
  "in cycle *t*" is the one sampled at the edge that ends cycle *t*. The
  CYCLE register reads *t* in cycle *t*.

Ports, clocking and reset
-------------------------

The slice has one clock and one reset. Every port is synchronous to ``clk``
(400 MHz), sampled on its rising edge. ``rst_n`` is synchronous and active
low, and the SoC synchronizes it, so the slice has no reset synchronizer and
no clock crossing.

Clock, reset, straps and interrupt
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 6 6 70

   * - port
     - dir
     - width
     - meaning
   * - ``clk``
     - in
     - 1
     - clock, 400 MHz
   * - ``rst_n``
     - in
     - 1
     - synchronous reset, active low, shared with every link partner and the
       AXI slave
   * - ``home_nid``
     - in
     - 11
     - node ID of this slice (SrcID of everything it sends), static
   * - ``slice_id``
     - in
     - 3
     - which of the eight slices this is, static
   * - ``irq``
     - out
     - 1
     - level interrupt, high while any enabled IRQ_STATUS bit is set

Flit channels
~~~~~~~~~~~~~

Each channel carries one flit a cycle with a valid bit and a link-credit
return pulse in the opposite direction. ``s_`` channels come into the slice,
``m_`` channels leave it. Flit layouts are in the next section.

RSP input comes in two lanes, each a link of its own with its own credits
and input queue. The acknowledgement lane (``s_rsp_ack``) carries CompAck.
The snoop-response lane (``s_rsp_snp``) carries SnpResp and SnpRespFwded,
with or without DataPull. The interconnect steers each RSP flit to its lane
by opcode, so a CompAck and a snoop answer from one node may arrive in
either order. A flit on the wrong lane, or with an opcode neither lane
carries, is logged as WRONG_LANE and dropped. The lane is checked before
anything else about the flit, so such a flit is WRONG_LANE whatever its
source, including an unknown or a quarantined one, and it gets no other
record.

.. list-table::
   :header-rows: 1
   :widths: 18 6 6 70

   * - port
     - dir
     - width
     - meaning
   * - ``s_req_flitv``
     - in
     - 1
     - REQ flit valid
   * - ``s_req_flit``
     - in
     - 129
     - REQ flit
   * - ``s_req_lcrdv``
     - out
     - 1
     - one REQ link credit granted to the partner
   * - ``s_rsp_ack_flitv``
     - in
     - 1
     - RSP flit valid, acknowledgement lane
   * - ``s_rsp_ack_flit``
     - in
     - 71
     - RSP flit, acknowledgement lane (CompAck)
   * - ``s_rsp_ack_lcrdv``
     - out
     - 1
     - one acknowledgement-lane link credit granted to the partner
   * - ``s_rsp_snp_flitv``
     - in
     - 1
     - RSP flit valid, snoop-response lane
   * - ``s_rsp_snp_flit``
     - in
     - 71
     - RSP flit, snoop-response lane (SnpResp, SnpRespFwded)
   * - ``s_rsp_snp_lcrdv``
     - out
     - 1
     - one snoop-response-lane link credit granted to the partner
   * - ``s_dat_flitv``
     - in
     - 1
     - DAT flit valid
   * - ``s_dat_flit``
     - in
     - 362
     - DAT flit
   * - ``s_dat_lcrdv``
     - out
     - 1
     - one DAT link credit granted to the partner
   * - ``m_rsp_flitv``
     - out
     - 1
     - RSP flit valid
   * - ``m_rsp_flit``
     - out
     - 71
     - RSP flit
   * - ``m_rsp_lcrdv``
     - in
     - 1
     - one RSP link credit granted to the slice
   * - ``m_snp_flitv``
     - out
     - 1
     - SNP flit valid
   * - ``m_snp_flit``
     - out
     - 113
     - SNP flit
   * - ``m_snp_lcrdv``
     - in
     - 1
     - one SNP link credit granted to the slice
   * - ``m_dat_flitv``
     - out
     - 1
     - DAT flit valid
   * - ``m_dat_flit``
     - out
     - 362
     - DAT flit
   * - ``m_dat_lcrdv``
     - in
     - 1
     - one DAT link credit granted to the slice

AXI4 master
~~~~~~~~~~~

The memory port is an AXI4 master with 256-bit data, 48-bit addresses and
6-bit IDs. The values it drives on the attribute signals and the meaning of
the USER signals are in the AXI4 mapping section.

.. list-table::
   :header-rows: 1
   :widths: 30 6 6 58

   * - port
     - dir
     - width
     - meaning
   * - ``m_axi_awvalid``, ``m_axi_awready``
     - out, in
     - 1
     - write address handshake
   * - ``m_axi_awid``
     - out
     - 6
     - write ID
   * - ``m_axi_awaddr``
     - out
     - 48
     - line address, PA[5:0] zero
   * - ``m_axi_awlen``, ``m_axi_awsize``, ``m_axi_awburst``
     - out
     - 8, 3, 2
     - burst shape, fixed
   * - ``m_axi_awlock``, ``m_axi_awcache``, ``m_axi_awprot``,
       ``m_axi_awqos``
     - out
     - 1, 4, 3, 4
     - attributes, fixed
   * - ``m_axi_wvalid``, ``m_axi_wready``
     - out, in
     - 1
     - write data handshake
   * - ``m_axi_wdata``
     - out
     - 256
     - write data beat
   * - ``m_axi_wstrb``
     - out
     - 32
     - byte strobes
   * - ``m_axi_wlast``
     - out
     - 1
     - last beat
   * - ``m_axi_wuser``
     - out
     - 4
     - poison, one bit per 64 data bits
   * - ``m_axi_bvalid``, ``m_axi_bready``
     - in, out
     - 1
     - write response handshake
   * - ``m_axi_bid``, ``m_axi_bresp``
     - in
     - 6, 2
     - write response ID and status
   * - ``m_axi_arvalid``, ``m_axi_arready``
     - out, in
     - 1
     - read address handshake
   * - ``m_axi_arid``
     - out
     - 6
     - read ID
   * - ``m_axi_araddr``
     - out
     - 48
     - line address, PA[5:0] zero
   * - ``m_axi_arlen``, ``m_axi_arsize``, ``m_axi_arburst``
     - out
     - 8, 3, 2
     - burst shape, fixed
   * - ``m_axi_arlock``, ``m_axi_arcache``, ``m_axi_arprot``,
       ``m_axi_arqos``
     - out
     - 1, 4, 3, 4
     - attributes, fixed
   * - ``m_axi_rvalid``, ``m_axi_rready``
     - in, out
     - 1
     - read data handshake
   * - ``m_axi_rid``, ``m_axi_rresp``, ``m_axi_rlast``
     - in
     - 6, 2, 1
     - read ID, status, last beat
   * - ``m_axi_rdata``
     - in
     - 256
     - read data beat
   * - ``m_axi_ruser``
     - in
     - 4
     - poison, one bit per 64 data bits

APB4 slave
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 6 6 58

   * - port
     - dir
     - width
     - meaning
   * - ``s_apb_psel``, ``s_apb_penable``, ``s_apb_pwrite``
     - in
     - 1
     - APB4 transfer control
   * - ``s_apb_paddr``
     - in
     - 12
     - byte address, word aligned
   * - ``s_apb_pwdata``, ``s_apb_pstrb``
     - in
     - 32, 4
     - write data and strobes
   * - ``s_apb_pprot``
     - in
     - 3
     - ignored
   * - ``s_apb_pready``
     - out
     - 1
     - high from cycle 1 until the next reset (no wait states)
   * - ``s_apb_prdata``
     - out
     - 32
     - read data
   * - ``s_apb_pslverr``
     - out
     - 1
     - error on an unmapped or unaligned address

Reset
~~~~~

``rst_n`` resets the slice, its link partners on the six flit channels, the
requesters behind them and the AXI slave together, as AXI requires. It must
be held low for at least one rising edge. There is no reset of part of the
slice, so a reset of the clock domain is a reset of everything described
here.

While ``rst_n`` is low the slice accepts no transfer on any port. Every
output valid (``m_*_flitv``, ``m_axi_awvalid``, ``m_axi_wvalid``,
``m_axi_arvalid``), every credit pulse (``s_*_lcrdv``), ``m_axi_rready``,
``m_axi_bready``, ``s_apb_pready`` and ``irq`` are low.

After reset:

* Control state, tracker entries, credit counters, AXI ID pools, the
  syndrome log, every counter and every register return to their reset
  values. The node table resets to all slots invalid, so software must
  program it before any requester sends traffic. APB transfers complete from
  cycle 0.
* The filter runs its init sweep, which writes every set invalid. It takes
  512 cycles (4,096 sets, eight banks at once). STATUS.INIT_DONE reads 0
  until the sweep ends.
* No input link credit is granted before the sweep ends. The first credit
  pulse on ``s_req_lcrdv``, ``s_rsp_ack_lcrdv``, ``s_rsp_snp_lcrdv`` and
  ``s_dat_lcrdv`` comes no earlier than cycle 512 and no later than cycle
  520. Each channel then gets one pulse a cycle until it has granted all its
  input slots (4 REQ, 8 on each RSP lane, 8 DAT). STATUS.INIT_DONE is 1 from the cycle of the first pulse.
* The slice holds no output credit after reset. The partners may pulse
  ``m_rsp_lcrdv``, ``m_snp_lcrdv`` and ``m_dat_lcrdv`` from cycle 0, and
  the slice counts those pulses even during the init sweep.
* A REQ flit may be sent in the cycle after the first REQ credit pulse, and
  it is served like any other. An APB access may start in cycle 0 and sees
  the reset values.

A reset in mid-traffic abandons everything in flight. Flits on the links,
tracker entries, posted writes, outstanding AXI transactions and the
contents of the filter are all dropped. Because every partner is reset in the
same cycle, no side keeps a credit the other side has forgotten, and no
response to an abandoned transaction can arrive afterwards. The requesters
must come out of reset holding no line of this slice, since the filter is
empty after the sweep. Memory keeps its contents, with one exception that
the reference model must follow: a line that had a posted write, an AXI
write outstanding or a dirty copy in a requester at the reset holds
unknown data afterwards, until it is written again.

Flit formats
------------

Bit positions are given inside each flit, bit 0 first. Every flit starts with
TgtID, SrcID and TxnID. Fields a message does not use are driven 0 by the
slice and ignored by it on input, except the TgtID of a REQ flit, which
must equal ``home_nid`` (see Request checks). The TgtID of RSP and DAT
input is not checked, because routing belongs to the interconnect.

REQ flit (129 bits)
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 12 8 60

   * - field
     - bits
     - width
     - meaning
   * - TgtID
     - 10:0
     - 11
     - ignored
   * - SrcID
     - 21:11
     - 11
     - requester node ID, looked up in the node table
   * - TxnID
     - 33:22
     - 12
     - requester's transaction ID, returned in every response
   * - Opcode
     - 40:34
     - 7
     - request opcode (table below)
   * - Addr
     - 88:41
     - 48
     - physical address
   * - Size
     - 91:89
     - 3
     - 2\ :sup:`Size` bytes, 7 is reserved
   * - MemAttr
     - 95:92
     - 4
     - field bit 0 EWA, bit 1 Device, bit 2 Cacheable, bit 3 Allocate
   * - SnpAttr
     - 96
     - 1
     - snoopable
   * - ExpCompAck
     - 97
     - 1
     - requester will send CompAck
   * - AllowRetry
     - 98
     - 1
     - 0 means the request uses a granted protocol credit
   * - PCrdType
     - 102:99
     - 4
     - must be 0
   * - StashNID
     - 113:103
     - 11
     - stash target node
   * - StashNIDValid
     - 114
     - 1
     - StashNID is valid
   * - StashLPID
     - 119:115
     - 5
     - logical processor inside the stash target
   * - StashLPIDValid
     - 120
     - 1
     - StashLPID is valid
   * - StashGroupID
     - 128:121
     - 8
     - group of a StashOnceSep request, PGroupID of a
       CleanSharedPersistSep, ignored otherwise

RSP flit (71 bits)
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 12 8 60

   * - field
     - bits
     - width
     - meaning
   * - TgtID
     - 10:0
     - 11
     - destination node
   * - SrcID
     - 21:11
     - 11
     - sending node
   * - TxnID
     - 33:22
     - 12
     - see the field-use table
   * - Opcode
     - 38:34
     - 5
     - response opcode
   * - RespErr
     - 40:39
     - 2
     - response error
   * - Resp
     - 43:41
     - 3
     - cache state (granted state, or the snoopee's final state)
   * - FwdState
     - 46:44
     - 3
     - in SnpRespFwded the state the owner gave the requester; in SnpResp
       bit 44 is DataPull and bits 46:45 are 0
   * - DBID
     - 58:47
     - 12
     - slice's tracker index; in a SnpResp with DataPull the stashee's
       TxnID for its data
   * - PCrdType
     - 62:59
     - 4
     - 0 in RetryAck and PCrdGrant
   * - GRP
     - 70:63
     - 8
     - StashGroupID in StashDone, PGroupID in Persist

SNP flit (113 bits)
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 12 8 60

   * - field
     - bits
     - width
     - meaning
   * - TgtID
     - 10:0
     - 11
     - snooped node
   * - SrcID
     - 21:11
     - 11
     - ``home_nid``
   * - TxnID
     - 33:22
     - 12
     - tracker index (bits 11:7 are 0)
   * - Opcode
     - 38:34
     - 5
     - snoop opcode
   * - Addr
     - 80:39
     - 42
     - line address PA[47:6]
   * - FwdNID
     - 91:81
     - 11
     - requester node, forwarding snoops only
   * - FwdTxnID
     - 103:92
     - 12
     - requester TxnID, forwarding snoops only
   * - RetToSrc
     - 104
     - 1
     - always 0
   * - DoNotGoToSD
     - 105
     - 1
     - set on every snoop that does not allow the final state SD
   * - DoNotDataPull
     - 106
     - 1
     - 0 on stash snoops, 1 on every other snoop
   * - StashLPID
     - 111:107
     - 5
     - stash snoops: the request's StashLPID
   * - StashLPIDValid
     - 112
     - 1
     - stash snoops: the request's StashLPIDValid

DAT flit (362 bits)
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 12 8 60

   * - field
     - bits
     - width
     - meaning
   * - TgtID
     - 10:0
     - 11
     - destination node
   * - SrcID
     - 21:11
     - 11
     - sending node
   * - TxnID
     - 33:22
     - 12
     - see the field-use table
   * - Opcode
     - 37:34
     - 4
     - data opcode
   * - RespErr
     - 39:38
     - 2
     - response error
   * - Resp
     - 42:40
     - 3
     - cache state
   * - FwdState
     - 45:43
     - 3
     - in SnpRespDataFwded the state the owner gave the requester; bit 43
       is DataPull in other snoop data and must be 0 there
   * - HomeNID
     - 56:46
     - 11
     - slice node ID, so the receiver of forwarded data knows where to
       send CompAck
   * - DBID
     - 68:57
     - 12
     - tracker index, the TxnID of the CompAck that follows
   * - DataID
     - 69
     - 1
     - beat: 0 carries line bytes 0 to 31, 1 carries bytes 32 to 63
   * - BE
     - 101:70
     - 32
     - byte enable, bit *j* for data bits 8\ *j*\ +7 to 8\ *j*
   * - Data
     - 357:102
     - 256
     - data beat
   * - Poison
     - 361:358
     - 4
     - poison, bit *i* for data bits 64\ *i*\ +63 to 64\ *i*

Encodings
~~~~~~~~~

REQ opcodes (7 bits). Every value not listed is reserved.

=====================  ======  =====================  ======
opcode                 value   opcode                 value
=====================  ======  =====================  ======
ReadNoSnp              0x01    StashOnceShared        0x18
ReadOnce               0x02    StashOnceUnique        0x19
ReadOnceCleanInvalid   0x03    StashOnceSepShared     0x1A
ReadOnceMakeInvalid    0x04    StashOnceSepUnique     0x1B
ReadClean              0x05    WriteNoSnpPtl          0x20
ReadNotSharedDirty     0x06    WriteNoSnpFull         0x21
ReadShared             0x07    WriteUniquePtl         0x22
ReadUnique             0x08    WriteUniqueFull        0x23
ReadPreferUnique       0x09    WriteUniquePtlStash    0x24
MakeReadUnique         0x0A    WriteUniqueFullStash   0x25
CleanUnique            0x10    WriteBackPtl           0x26
MakeUnique             0x11    WriteBackFull          0x27
Evict                  0x12    WriteCleanFull         0x28
CleanShared            0x13    WriteEvictFull         0x29
CleanSharedPersist     0x14    WriteEvictOrEvict      0x2A
CleanSharedPersistSep  0x15    AtomicStore            0x30-0x37
CleanInvalid           0x16    AtomicLoad             0x38-0x3F
MakeInvalid            0x17    AtomicSwap             0x40
\                              AtomicCompare          0x41
=====================  ======  =====================  ======

The low three bits of AtomicStore and AtomicLoad select the operation:
0 ADD, 1 CLR, 2 EOR, 3 SET, 4 SMAX, 5 SMIN, 6 UMAX, 7 UMIN.

RSP opcodes (5 bits): 0x01 SnpResp, 0x02 CompAck, 0x03 RetryAck, 0x04 Comp,
0x05 CompDBIDResp, 0x06 DBIDResp, 0x07 PCrdGrant, 0x08 ReadReceipt (never
sent, unexpected on input), 0x09 SnpRespFwded, 0x0A StashDone, 0x0B Persist.

SNP opcodes (5 bits):

======================  ======  ======================  ======
opcode                  value   opcode                  value
======================  ======  ======================  ======
SnpShared               0x01    SnpMakeInvalid          0x0A
SnpClean                0x02    SnpStashUnique          0x0B
SnpOnce                 0x03    SnpStashShared          0x0C
SnpNotSharedDirty       0x04    SnpPreferUnique         0x0D
SnpUniqueStash          0x05    SnpSharedFwd            0x11
SnpMakeInvalidStash     0x06    SnpCleanFwd             0x12
SnpUnique               0x07    SnpOnceFwd              0x13
SnpCleanShared          0x08    SnpNotSharedDirtyFwd    0x14
SnpCleanInvalid         0x09    SnpPreferUniqueFwd      0x15
\                               SnpUniqueFwd            0x17
======================  ======  ======================  ======

DAT opcodes (4 bits): 0x1 SnpRespData, 0x2 CopyBackWrData, 0x3
NonCopyBackWrData, 0x4 CompData, 0x5 SnpRespDataPtl, 0x6 SnpRespDataFwded,
0x7 WriteDataCancel.

Resp and FwdState (3 bits). In a grant (Comp, CompData) the value is the
state the receiver ends in. In a snoop answer it is the snoopee's final
state, and a _PD value says the answer passes dirty data to its receiver.
In CopyBackWrData it is the writer's state when it sends the data.

=====  =====  =========================================================
value  name   meaning
=====  =====  =========================================================
0      I      invalid
1      SC     shared clean
2      UC     unique clean (UCE in a dataless grant to a node that has
              lost its copy)
3      SD     shared dirty
4      I_PD   invalid, dirty data passed
5      SC_PD  shared clean, dirty data passed
6      UC_PD  in a grant: unique dirty (UD); in a snoop answer: unique
              clean after passing dirty data
7      SD_PD  in CopyBackWrData: shared dirty data written back
=====  =====  =========================================================

RespErr (2 bits): 0 OK, 1 EXOK (never sent), 2 DERR (data error, data
unusable), 3 NDERR (non-data error, the request had no effect).

Field use
~~~~~~~~~

Messages the slice sends always carry SrcID = ``home_nid``.

.. list-table::
   :header-rows: 1
   :widths: 22 16 20 42

   * - message
     - TgtID
     - TxnID
     - other fields
   * - Comp, CompDBIDResp, DBIDResp
     - R
     - R's request TxnID
     - DBID = tracker index (0 in a rejection), Resp = grant (I unless
       stated)
   * - RetryAck
     - R
     - R's request TxnID
     - PCrdType 0, DBID 0
   * - PCrdGrant
     - the owed source
     - 0
     - PCrdType 0
   * - StashDone
     - R
     - R's request TxnID
     - GRP = request's StashGroupID
   * - Persist
     - R
     - R's request TxnID
     - GRP = request's StashGroupID field (PGroupID), RespErr
   * - CompData from the slice
     - R, or S for a DataPull
     - R's request TxnID, or the DBID of S's DataPull answer
     - HomeNID = ``home_nid``, DBID = tracker index, BE all set, Resp =
       grant
   * - SNP
     - snooped node
     - tracker index
     - FwdNID, FwdTxnID = R's SrcID and TxnID on forwarding snoops

Messages the slice receives:

.. list-table::
   :header-rows: 1
   :widths: 28 24 48

   * - message
     - TxnID must be
     - notes
   * - SnpResp, SnpRespFwded
     - the snoop's TxnID
     - SrcID is the snooped node; DataPull and DBID in stash answers
   * - SnpRespData, SnpRespDataPtl, SnpRespDataFwded
     - the snoop's TxnID
     - two beats, same Opcode and Resp on both
   * - CompAck
     - the DBID of the grant (tracker index)
     - SrcID is R, or S after a DataPull
   * - CopyBackWrData, NonCopyBackWrData, WriteDataCancel
     - the DBID of the DBIDResp or CompDBIDResp
     - SrcID is R; beat count in the per-opcode rules
   * - CompData sent by an owner to R
     - FwdTxnID of the snoop
     - goes to R, not to the slice; it carries HomeNID = the slice and
       DBID = the snoop's TxnID, and Resp = the FwdState it reports

Link credits
------------

Every channel is credit-flowed. The receiver pulses its ``lcrdv`` for one
cycle per free input slot, at most one pulse a cycle. The sender holds a
count of credits, spends one per flit, and never sends a flit without one.
A credit pulsed in cycle *t* may be spent from cycle *t* + 1.

* The slice has 4 REQ, 8 acknowledgement-lane, 8 snoop-response-lane and
  8 DAT input slots. It returns a credit
  when the flit leaves its input slot.
* The slice keeps up to 15 credits on each output channel (RSP, SNP, DAT).
  A partner must never hold more than 15 of the slice's credits unused.
* A partner that sends a flit without a credit breaks the link contract.
  The slice drops that flit, and the testbench checker flags it. Link
  faults are not logged, because the interconnect is trusted at this layer.
* The slice drains RSP and DAT input whatever any tracker is doing, so a
  silent or flooding node never holds back the answers of other nodes.
* Channels are independent. A SNP flit may overtake an RSP or DAT flit sent
  earlier to the same node, and the protocol below never relies on order
  between channels.

Request checks
--------------

The ingress checks every REQ flit before it takes a tracker. A request that
fails a check is *rejected*: it gets exactly one Comp with RespErr NDERR and
Resp I, it changes no state, and no other message follows. The checks run in
the order below, and the first that fails gives the fault class that is
logged.

#. SrcID matches no valid node-table slot: UNKNOWN_SRC. The Comp goes to
   the SrcID anyway.
#. The source slot is quarantined: QUARANTINED.
#. TgtID differs from ``home_nid``: BAD_TGT.
#. Opcode is reserved: BAD_OPCODE.
#. Opcode is not allowed from the source's slot kind (table below):
   BAD_ATTR.
#. Stash fields break the valid-bit rules: BAD_STASH.
#. MemAttr Device is set, or the XOR fold of PA[47:6] in 3-bit groups
   (PA[8:6] ^ PA[11:9] ^ ... ^ PA[47:45]) differs from ``slice_id``:
   BAD_ADDR.
#. Size, alignment, SnpAttr, Cacheable, ExpCompAck or PCrdType break the
   table below: BAD_ATTR.
#. AllowRetry is 0 and the source holds no unused protocol credit:
   NO_CREDIT.

TgtID is checked right after the source, because the other fields of a
request sent to another node follow that node's rules, not ours. A
credited request (AllowRetry 0) that fails checks 2 to 8 spends its
credit.

Per-opcode fields
~~~~~~~~~~~~~~~~~

"C" is a caching slot, "IO" an I/O slot. "Snp" means SnpAttr 1 and
MemAttr Cacheable 1 are both required. "NoSnp" means SnpAttr 0 is
required and Cacheable may take either value. EWA and Allocate are never
checked. For Size 6 the address bits PA[5:0] are ignored.

.. list-table::
   :header-rows: 1
   :widths: 34 10 12 16 14 14

   * - opcode
     - sources
     - ExpCompAck
     - Size
     - attributes
     - stash fields
   * - ReadNoSnp
     - C, IO
     - 0 or 1
     - 6
     - NoSnp
     - none
   * - ReadOnce, ReadOnceCleanInvalid, ReadOnceMakeInvalid
     - C, IO
     - 0 or 1
     - 6
     - Snp
     - none
   * - ReadClean, ReadNotSharedDirty, ReadShared, ReadUnique,
       ReadPreferUnique, MakeReadUnique
     - C
     - 1
     - 6
     - Snp
     - none
   * - CleanUnique, MakeUnique
     - C
     - 1
     - 6
     - Snp
     - none
   * - Evict
     - C
     - 0
     - 6
     - Snp
     - none
   * - CleanShared, CleanSharedPersist, CleanSharedPersistSep,
       CleanInvalid, MakeInvalid
     - C, IO
     - 0
     - 6
     - Snp
     - none
   * - StashOnceShared, StashOnceUnique, StashOnceSepShared,
       StashOnceSepUnique
     - C, IO
     - 0
     - 6
     - Snp
     - stash
   * - WriteNoSnpPtl, WriteNoSnpFull
     - C, IO
     - 0
     - 6
     - NoSnp
     - none
   * - WriteUniquePtl, WriteUniqueFull
     - C, IO
     - 0
     - 6
     - Snp
     - none
   * - WriteUniquePtlStash, WriteUniqueFullStash
     - C, IO
     - 0
     - 6
     - Snp
     - stash
   * - WriteBackPtl, WriteBackFull, WriteCleanFull, WriteEvictFull,
       WriteEvictOrEvict
     - C
     - 0
     - 6
     - Snp
     - none
   * - AtomicStore, AtomicLoad, AtomicSwap
     - C, IO
     - 0
     - 0 to 3, PA aligned to 2\ :sup:`Size`
     - Snp
     - none
   * - AtomicCompare
     - C, IO
     - 0
     - 1 to 5, PA aligned to 2\ :sup:`Size`
     - Snp
     - none

PCrdType must be 0 on every request.

Stash fields. On an opcode marked "none", StashNIDValid and StashLPIDValid
must both be 0. On a stash opcode the pair (StashNIDValid, StashLPIDValid)
may be (0,0) no target, (1,0) a node, or (1,1) a node and a logical
processor. The pair (0,1) is reserved. Either violation is BAD_STASH. A
stash target is *usable* when StashNIDValid is 1, StashNID is the NID of a
valid caching slot that is not R, and (decided at L4) that slot is neither
quarantined nor in P. A stash without a usable target is served as the
plain request (StashOnce family: Comp, plus StashDone for the Sep forms;
WriteUnique*Stash: the WriteUnique without the stash). StashGroupID is
never checked.

What a requester must hold
~~~~~~~~~~~~~~~~~~~~~~~~~~

The slice cannot see a requester's cache, so the table and the answer sets
below assume the following. A requester that breaks them can lose its own
data or keep a stale copy, but the filter checks keep the damage to that
requester.

* ReadNoSnp and the ReadOnce family leave R without a cached copy.
* ReadClean, ReadNotSharedDirty, ReadShared and ReadPreferUnique are sent
  from I. ReadUnique is sent from I or SC. A copy R had earlier was dropped
  clean, so when the filter names R as owner of a line R reads, the slice
  takes R's copy as gone.
* MakeReadUnique is sent from SC or SD, and R keeps that copy until the
  grant arrives unless an invalidating snoop takes it. While it waits, R
  answers SnpOnce, SnpShared, SnpCleanShared and their forwarding forms
  without giving up its copy, and never drops it silently. The filter keeps
  R present after such snoops, so a copy given up there would get a
  dataless grant for a line R no longer holds (found by the message model).
  A requester that has dropped its copy sends ReadUnique instead.
* CleanUnique is sent from SC, SD or I (copy lost). MakeUnique may be sent
  from any state, and R then writes the whole line.
* Evict follows a silent drop of UC, UCE or SC.
* WriteBackFull is sent from UD, SD or UC, WriteBackPtl from UDP,
  WriteCleanFull from UD or SD, WriteEvictFull and WriteEvictOrEvict from
  UC.
* A caching requester sends WriteUnique*, WriteNoSnp*, CleanInvalid and
  MakeInvalid holding the line in I, and the CleanShared family holding it
  clean or in I.
* Atomics and stashes may be sent from any state.
* Software never mixes snoopable and non-snoopable accesses to one line.
  ReadNoSnp and WriteNoSnp are ordered with the other requests to their line
  but never snoop.

Message sequences
~~~~~~~~~~~~~~~~~

What R sees for each opcode, in order. "CompData x2" means the two beats of
one line. Beats of one line may arrive in either order and interleaved with
other data, and both carry the same Resp. RespErr is per beat.

.. list-table::
   :header-rows: 1
   :widths: 34 36 30

   * - opcode
     - R receives
     - R then sends
   * - ReadNoSnp, ReadOnceCleanInvalid, ReadOnceMakeInvalid
     - CompData x2 (Resp I) from the slice
     - CompAck if ExpCompAck
   * - ReadOnce
     - CompData x2 (Resp I) from the slice or the owner
     - CompAck if ExpCompAck
   * - ReadClean, ReadNotSharedDirty, ReadShared, ReadUnique,
       ReadPreferUnique
     - CompData x2 from the slice or the owner
     - CompAck
   * - MakeReadUnique
     - Comp (Resp UC or UC_PD) when R's copy is still recorded, else
       CompData x2
     - CompAck
   * - CleanUnique, MakeUnique
     - Comp (Resp UC)
     - CompAck
   * - Evict, CleanShared, CleanSharedPersist, CleanInvalid, MakeInvalid
     - Comp (Resp I)
     - nothing
   * - CleanSharedPersistSep
     - Comp, then Persist
     - nothing
   * - StashOnceShared, StashOnceUnique
     - Comp
     - nothing
   * - StashOnceSepShared, StashOnceSepUnique
     - Comp, then StashDone
     - nothing
   * - WriteNoSnp*, WriteUnique*, WriteUnique*Stash
     - DBIDResp, then Comp after the slice has R's data
     - NonCopyBackWrData x2 (or WriteDataCancel x2) after DBIDResp
   * - WriteBack*, WriteCleanFull, WriteEvictFull, WriteEvictOrEvict
     - CompDBIDResp
     - CopyBackWrData x2
   * - AtomicStore
     - DBIDResp, then Comp
     - NonCopyBackWrData x1 after DBIDResp
   * - AtomicLoad, AtomicSwap, AtomicCompare
     - DBIDResp, then CompData x2 (old line) once R's operand is in
     - NonCopyBackWrData x1 after DBIDResp
   * - any, when rejected
     - Comp (RespErr NDERR)
     - nothing
   * - any with AllowRetry 1, when retried
     - RetryAck, later PCrdGrant
     - the request again with AllowRetry 0

What a snooped node sees and sends:

* Non-forwarding snoop: SnpResp on RSP, or SnpRespData x2, or
  SnpRespDataPtl x2 on DAT.
* Forwarding snoop: CompData x2 to R and SnpRespFwded to the slice, or
  CompData x2 to R and SnpRespDataFwded x2 to the slice. An owner that
  cannot forward (it no longer holds the line, or holds it partial) answers
  as to the matching non-forwarding snoop instead, and the slice then sends
  R its data.
* Stash snoop (SnpStashShared, SnpStashUnique, SnpUniqueStash,
  SnpMakeInvalidStash): SnpResp with DataPull 0, or with DataPull 1 and DBID
  set to the TxnID it wants for the data. After a DataPull it receives
  CompData x2 from the slice and sends CompAck.

Write data rules
~~~~~~~~~~~~~~~~

* Every write sends two beats (DataID 0 and 1) with one opcode, except an
  atomic, which sends one beat with DataID = PA[5] and BE set exactly on
  the operand bytes.
* Full opcodes should set every byte enable. Bytes whose enable is clear are
  not written, which is not a fault. A Ptl opcode may clear any enables,
  including all of a beat.
* WriteDataCancel is allowed for WriteNoSnpPtl, WriteUniquePtl and
  WriteUniquePtlStash, sent as both beats. Nothing from R is written and the
  transaction completes normally.
* CopyBackWrData Resp must be one of: WriteBackFull UC_PD, SD_PD, UC, SC or
  I; WriteBackPtl UC_PD or I; WriteCleanFull UC_PD, SD_PD or I;
  WriteEvictFull and WriteEvictOrEvict UC or I. Resp I means R lost the line
  to a snoop after sending the request. Its data is dropped and BE is
  ignored.
* The opcode must match the request. The copy-backs (WriteBack*,
  WriteCleanFull, WriteEvictFull, WriteEvictOrEvict) send CopyBackWrData.
  WriteNoSnp*, WriteUnique*, WriteUnique*Stash and the atomics send
  NonCopyBackWrData, and the three Ptl writes above may send WriteDataCancel
  instead. A beat with any other opcode is UNEXP_DAT and is dropped before
  the checks below. It is not a beat of the write: its DataID stays free,
  the write data wait goes on, and the write ends with the beats that
  follow or with its write data timeout (see Timeouts).
* A beat that repeats a DataID, that arrives before the DBIDResp or
  CompDBIDResp, or whose opcode differs from the first beat's is UNEXP_DAT.
  So is a CopyBackWrData beat whose Resp differs from the first beat's
  (Resp has no meaning in the other write data opcodes and is not
  compared). The beat is dropped, and a write whose two beats disagree is
  treated as cancelled (a copy-back as Resp I), whichever beat came first.
  Its write data wait ends with the second beat, and nothing of either beat
  is written.

Request table
-------------

Every request that passes the checks takes a tracker entry. Requests to one
line are served one at a time in arrival order (see Ordering). When a request
becomes the active one for its line it looks the line up in the filter, and
at the end of the lookup (stage L4) the slice decides, from the request and
the filter state, which snoops to send, what to grant, what to write into the
filter and what to do with memory. The filter is written exactly once per
transaction, at L4. The only exception is a stash that is pulled, which looks
the line up a second time to record the stashee.

Filter state and terms
~~~~~~~~~~~~~~~~~~~~~~

A filter entry holds a presence bit for each caching slot and an optional
owner slot. The owner is the only node that may hold the line in UC, UCE,
UD, UDP or SD. Every other present node holds SC or I. With no owner, the
newest whole posted line, or else memory, holds the current data. The entry
is a superset of the holders that are not quarantined. A present node may
already have dropped a clean copy, and a recorded owner may by now hold SC
or I. The copies of a quarantined node are not tracked (see Quarantine).

At L4 the slice works with:

* P: the presence vector with quarantined slots removed.
* Oth: P without R (R's own slot is never snooped, except by an atomic).
* Ow: the owner if it is valid, not quarantined and not R, else none.
* Sh: Oth without Ow. These nodes hold the line clean or not at all.
* Fwd(X): the forwarding form of snoop X, sent to Ow, when Ow is trusted
  and, for SnpUniqueFwd and SnpPreferUniqueFwd, Sh is empty. Otherwise the
  non-forwarding X is sent to Ow.

Two rules apply before the table:

* When the recorded owner is quarantined, the slice first posts a write of
  the whole line with every poison bit set and clears the owner (fault
  OWNER_LOST). The request then proceeds with Ow none and sees that poisoned
  line as its memory data. The exception is a StashOnce whose stash is not
  pulled. It writes nothing and leaves the owner recorded, and the next
  lookup of the line, or the release sweep, posts the line and logs
  OWNER_LOST.
* When ReadClean, ReadNotSharedDirty, ReadShared, ReadUnique or
  ReadPreferUnique finds the owner equal to R, the owner is cleared and R's
  presence is kept. R's copy is taken as dropped clean. MakeReadUnique keeps
  an owner equal to R, because R may hold SD.

*Line data* is where the slice gets the line it sends or merges: snoop data
of this transaction, else the newest posted line if it is whole, else memory.
Memory is read only after every posted write to the line has its B response
when the newest posted line is partial (see Ordering). When a snoop goes
to Ow and the answer may carry data, the memory read waits for Ow's answer
and is made only if that answer carries no data and was not forwarded. When
only Sh is snooped, memory is read at L4.

Reads
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 17 20 17 15 13

   * - request
     - condition at L4
     - snoops
     - grant to R
     - filter written at L4
     - memory
   * - ReadNoSnp
     - any
     - none
     - CompData I
     - no change
     - read line data
   * - ReadOnce
     - Ow valid
     - Fwd(SnpOnce) to Ow
     - CompData I (from Ow if forwarded)
     - no change
     - read if no data, PD data written
   * -
     - Ow none
     - none
     - CompData I
     - no change
     - read line data
   * - ReadOnceCleanInvalid
     - any
     - SnpCleanInvalid to Oth
     - CompData I
     - Oth cleared, owner cleared unless it is R
     - read if no data, PD data written
   * - ReadOnceMakeInvalid
     - any
     - SnpUnique to Ow, SnpMakeInvalid to Sh
     - CompData I
     - Oth cleared, owner cleared unless it is R
     - read if no data; PD data goes to R and is never written
   * - ReadClean, ReadNotSharedDirty, ReadShared
     - Ow valid
     - Fwd(X) to Ow, X = SnpClean, SnpNotSharedDirty, SnpShared
     - CompData SC (from Ow if forwarded)
     - R added, owner kept
     - read if no data, PD data written
   * -
     - Ow none, Oth not empty
     - none
     - CompData SC
     - R added
     - read line data
   * -
     - Oth empty
     - none
     - CompData UC if R is trusted, else SC
     - P = {R}, owner R if UC granted
     - read line data
   * - ReadUnique
     - Oth empty
     - none
     - CompData UC
     - P = {R}, owner R
     - read line data
   * -
     - Oth not empty
     - Fwd(SnpUnique) to Ow, SnpUnique to Sh
     - CompData UC, or UC_PD when dirty data passed (from Ow if forwarded)
     - P = {R}, owner R
     - read if no data, never written
   * - ReadPreferUnique
     - Sh empty
     - as ReadUnique with SnpPreferUnique(Fwd)
     - as ReadUnique, also to an untrusted R
     - P = {R}, owner R
     - as ReadUnique
   * -
     - Sh not empty
     - as ReadShared
     - CompData SC
     - as ReadShared
     - as ReadShared
   * - MakeReadUnique
     - R in P
     - SnpUnique to Oth
     - Comp UC, or UC_PD when dirty data passed
     - P = {R}, owner R
     - none, dirty data dropped
   * -
     - R not in P
     - as ReadUnique
     - as ReadUnique (CompData)
     - P = {R}, owner R
     - as ReadUnique

A dataless Comp UC leaves R unique with its own dirtiness (SC becomes UC,
SD becomes UD, no copy becomes UCE). Comp UC_PD makes R's copy UD. R's SC
copy in MakeReadUnique equals the owner's data, so the dirty data the owner
passes is dropped and R takes over the duty to write it back.

Dataless requests
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 22 22 18 18

   * - request
     - snoops
     - response to R
     - filter written at L4
     - memory
   * - CleanUnique
     - SnpCleanInvalid to Oth
     - Comp UC
     - P = {R}, owner R
     - PD data written
   * - MakeUnique
     - SnpMakeInvalid to Oth
     - Comp UC
     - P = {R}, owner R
     - none, dirty data discarded
   * - Evict
     - none
     - Comp I
     - R removed, owner cleared if it is R
     - none
   * - CleanShared
     - SnpCleanShared to Oth
     - Comp once any write is posted
     - no change
     - PD data written
   * - CleanSharedPersist
     - SnpCleanShared to Oth
     - Comp once the persist condition holds, with its RespErr
     - no change
     - PD data written
   * - CleanSharedPersistSep
     - SnpCleanShared to Oth
     - Comp once any write is posted, then Persist once the persist
       condition holds, with its RespErr
     - no change
     - PD data written
   * - CleanInvalid
     - SnpCleanInvalid to Oth
     - Comp once any write is posted
     - line removed
     - PD data written
   * - MakeInvalid
     - SnpMakeInvalid to Oth
     - Comp after every answer
     - line removed
     - none, dirty data discarded

The persist condition: every snoop answer is in, and the write this
transaction posted (if any) and every posted write to the line older than the
request have their B response. RespErr is OK, or DERR when any of those B
responses was SLVERR, or NDERR when any was DECERR (NDERR wins). A write
whose B response came back before the request arrived has left the slice
and does not count. A write whose B response comes back after the request
arrived but before the first snoop or response the slice sends for it may
count or not, because the request can wait in the REQ input before it takes
a tracker entry. A write whose B response comes back later always counts.
A write that fails is written again poisoned, and only the B response of
its first attempt counts, whatever the rewrite gets. Poisoned
data does not change RespErr. It is written with its poison and stays
poisoned in memory.

A posted write is older than the request when it was posted before the
persist CMO's lookup. Every request holds its line until each write it
causes is posted, so the writes of every request that looked the line up
before the persist CMO count, also those posted after the persist CMO's REQ
arrived. These include an atomic's new line, the dirty
snoop data an atomic posts when it writes no new line, and the write of a
back-invalidation. A write that collapse cancelled before the lookup counts
through the newer posted line that took its bytes. From its lookup until its
Comp (CleanSharedPersist) or Persist (CleanSharedPersistSep) the persist CMO
holds the line, so no other write of the line is posted in that time, and
the reference model checks the condition against every write of the line
posted before that response.

When a line is removed, or a request leaves P empty, the filter way is
freed.

Stash requests
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 18 22 20 20

   * - request
     - condition at L4
     - messages
     - filter
     - memory
   * - StashOnceShared, StashOnceUnique (and the Sep forms)
     - target unusable, or S in P
     - Comp (and StashDone) at L4
     - no change
     - none
   * -
     - target usable
     - Comp at L4, then SnpStashShared or SnpStashUnique to S
     - no change at L4 (the declined state), way held for the line
     - read only on a pull
   * - WriteUniqueFullStash, WriteUniquePtlStash
     - target unusable
     - as WriteUniqueFull, WriteUniquePtl
     - as those
     - as those
   * -
     - target usable
     - as WriteUniqueFull, WriteUniquePtl, and at L4 also
       SnpMakeInvalidStash (Full) or SnpUniqueStash (Ptl) to S
     - line removed at L4 (the declined state), way held for the line
     - posted if declined, never written if pulled

Way held. A stash with a usable target holds one way of its set from its
first lookup to its end, and that way is pinned all the while. When the line
is in the filter, the stash holds the line's way, also after a
WriteUnique*Stash has taken the line out. When the line is absent, the first
lookup takes the way a new line would take: an invalid way, else the
replacement victim. A valid victim gets its back-invalidation and leaves the
filter at that lookup, and nothing else is written. A first lookup that
would pin too many ways of its set is retried (see Pinned ways), and one
that finds no entry for the victim's back-invalidation sends nothing and
looks the line up again later, as a read does. The second lookup of a pull
records the stashee in the held way and never takes another way or a
victim.

StashOnce. The stash ends when S declines (DataPull 0), when S's answer is
outside its set, when the stash snoop times out, or when a pull completes.
On DataPull the tracker entry looks the line up again as an implicit
ReadShared (StashOnce*Shared) or ReadUnique (StashOnce*Unique) with S as
its requester, following the read table above, including Fwd, the trusted
rule and the writes into the filter. The CompData goes to S with TxnID =
the DBID of S's answer, and S answers with CompAck. The Sep forms send
StashDone when the stash ends: at the decline, the stash snoop timeout, or
S's CompAck (or its timeout).

WriteUnique*Stash. The line is removed at L4, and the write is completed
exactly as the plain WriteUnique until the data is ready. On DataPull, once
every snoop answer and R's data are in and the line is whole (snoop data,
newest whole posted line, or memory), the entry looks the line up again,
records P = {S} and owner S, and sends S CompData UC_PD. Nothing is written
to memory. R gets its Comp when the CompData to S is sent. A declined or
timed-out offer posts the line as the plain WriteUnique would. When R
cancels its data, a pull gets the current line. When the memory read that
makes the line whole fails, S still gets the line, with RespErr DERR, or
NDERR when either beat got DECERR, and every chunk that needed memory bytes
poisoned. R's Comp carries no error from that read. It is OK, or NDERR
after a write data timeout.

Quarantined stashee. S may be quarantined after its DataPull and before the
pull's second lookup reaches L4. That lookup then ends the pull the way L4
ends a request of a quarantined node. S gets one Comp with RespErr NDERR and
TxnID = the DBID of its answer, and nothing else. No snoop is sent, nothing
is written into the filter, memory is not read, and no CompAck is awaited.
A StashOnce then ends, and the Sep forms send StashDone after that Comp. A
WriteUnique*Stash completes as a declined offer. Its line is posted as the
plain WriteUnique would post it, and R gets its Comp once the write is
posted. When S is quarantined before its answer, the answer is dropped and
the offer counts as declined (see Quarantine).

Writes
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 20 22 18 20

   * - request
     - snoops
     - response to R
     - filter written at L4
     - memory
   * - WriteNoSnpFull, WriteNoSnpPtl
     - none
     - DBIDResp at L4, Comp once the write is posted
     - no change
     - R's enabled bytes written
   * - WriteUniqueFull
     - SnpMakeInvalid to Oth
     - DBIDResp at L4, Comp once the write is posted
     - line removed
     - R's enabled bytes written
   * - WriteUniquePtl
     - SnpCleanInvalid to Oth
     - DBIDResp at L4, Comp once the write is posted
     - line removed
     - R's bytes over any snoop data, written with WSTRB of the valid bytes
   * - WriteBackFull, WriteBackPtl, WriteCleanFull
     - none
     - CompDBIDResp at L4
     - WriteBack: R removed, owner cleared if it is R; WriteClean: no change
     - PD data written when R was the owner at L4
   * - WriteEvictFull, WriteEvictOrEvict
     - none
     - CompDBIDResp at L4
     - R removed, owner cleared if it is R
     - UC data written when R was the owner at L4

A DBIDResp or CompDBIDResp can leave later than L4 when write data pacing
holds it (see Write data pacing).

Copy-back data with Resp I, or clean data (UC, SC) of WriteBack and
WriteClean, is dropped without a fault. PD data from a writer that was not
the owner at L4, and UC data of WriteEvict* from a writer that was not the
owner, is a contradicted dirty claim (DIRTY_CLAIM) and is dropped.

A WriteUniqueFull whose SnpMakeInvalid reached an owner has discarded that
owner's data. When R's data then leaves bytes unwritten (enables clear, or
a write-data timeout), every 64-bit chunk that is not fully written is
written to memory poisoned.

The rule for a quarantined owner applies to WriteNoSnpFull and WriteNoSnpPtl
as well. When a write request finds its owner's data lost (a quarantined
owner at L4, an owner snoop timeout or an owner answer outside its set), the
poisoned line is written first and R's write is issued after that write's
B. R's write then strobes every byte, and every chunk that R does not fully
write stays poisoned. The data bytes of the poisoned write carry no meaning
and may include R's bytes.

Atomics
~~~~~~~

An atomic sends SnpUnique to every node in P, R included, removes the line
from the filter at L4, and sends DBIDResp at L4. It takes the old line from
dirty snoop data, else the newest whole posted line, else memory. It then
performs the operation, returns the old line (AtomicLoad, AtomicSwap,
AtomicCompare send CompData x2 with Resp I) or Comp (AtomicStore), and
posts the new line.

* All data is little-endian. The operand is 2\ :sup:`Size` bytes at PA for
  AtomicStore, AtomicLoad and AtomicSwap.
* AtomicCompare carries N = 2\ :sup:`Size` bytes at PA (N from 2 to 32),
  the compare value in the lower N/2 bytes and the swap value in the upper
  N/2 bytes. The target is the N/2 bytes at PA. When the target equals the
  compare value it is replaced by the swap value, otherwise memory is
  unchanged and nothing is posted, except dirty snoop data, which is posted
  as it came. The old line is returned either way.
* ADD adds, CLR clears the operand's set bits, EOR is exclusive OR, SET is
  OR, SMAX and SMIN compare signed, UMAX and UMIN compare unsigned, and
  AtomicSwap replaces the target with the operand. Sums wrap.
* When any 64-bit chunk that holds target bytes is poisoned in the old line,
  or any operand chunk is poisoned, the operation is not performed: the
  response carries RespErr DERR (CompData still returns the old line), and
  the old line is posted unchanged if it came from dirty snoop data.
* When the memory read fails, the operation is not performed, the response
  carries DERR (SLVERR) or NDERR (DECERR), and dirty snoop data, if any, is
  posted as it came, with only the snoop bytes strobed. The read fails when
  either of its two beats fails, and NDERR is given when either beat got
  DECERR. Memory gets no byte of the beat that succeeded, so a later read
  returns memory as it was before the atomic, with the dirty snoop bytes
  written over it.
* When the operand does not arrive within the write data timeout, the
  operation is not performed and the response carries NDERR, also when the
  memory read fails as well.

Back-invalidation
~~~~~~~~~~~~~~~~~

When a lookup needs a way and takes a valid victim line, the victim's
presence and owner move into a back-invalidation entry at L4. It sends
SnpCleanInvalid to every node in the victim's P (owner included), posts any
PD data, and ends when every answer is in and the write is posted. A
quarantined owner gives a poisoned write instead (OWNER_LOST). The filter
together with the back-invalidation entries is a superset of the holders
that are not quarantined at every cycle.

The back-invalidation of a credited request takes its reserved entry, and
that of a request with AllowRetry 1 takes a free entry outside the credited
reserve or has its request retried (see Credits).

Completion after snoops
~~~~~~~~~~~~~~~~~~~~~~~

When every snoop of a transaction has been answered or has timed out, the
merged outcome decides the rest:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - outcome
     - action
   * - Ow forwarded (SnpRespFwded or SnpRespDataFwded)
     - the slice sends R no data; PD data from SnpRespDataFwded is written
   * - PD data received
     - ReadUnique, unique ReadPreferUnique and MakeReadUnique: passed to R
       as UC_PD, never written. ReadOnceMakeInvalid: sent to R, never
       written. Atomics: used as the old line. Every other request: written
       to memory, and sent to R as line data where R gets data
   * - clean snoop data received
     - used as line data, not written
   * - partial PD data (SnpRespDataPtl)
     - merged under memory data to make the line whole; otherwise handled as
       PD data
   * - no data
     - line data from the newest whole posted line or memory
   * - the owner timed out, or its answer was outside its set
     - the line is posted with every poison bit set (OWNER_LOST), and that
       poisoned line is the line data, except for MakeUnique and
       MakeInvalid, which discard the owner's data: nothing is posted and
       no OWNER_LOST is logged
   * - a non-owner timed out, or its answer was outside its set
     - taken as I without data
   * - the stashee asked for data
     - the pull flow of the stash tables above

Release
~~~~~~~

The active entry of a line *releases* the line when every one of these holds:

* the CompAck has arrived, when the request has ExpCompAck set (or the
  stashee's CompAck after a pull);
* every snoop answer and all of its data are in, or timed out;
* every memory write the transaction causes is posted, meaning its data is
  complete in the entry's buffer line and handed to the memory interface;
* the last response to R has been sent (for the persist CMOs, the Comp or
  Persist that waits for the persist condition), and a stash has ended (and
  sent StashDone in the Sep forms).

A CompAck may arrive before the owner's SnpRespFwded or its dirty data, and
is accepted then. The line stays held until the owner's data is posted. An
entry that posted a write stays in the address CAM as *posted* until its B
response, and then retires. Every other entry retires when it releases.

CompAck phases
~~~~~~~~~~~~~~

A transaction that awaits a CompAck (ExpCompAck set, or a pull awaiting the
stashee's CompAck) accepts one from its data target in these phases, judged
by the cycle the CompAck is valid at ``s_rsp_ack``:

* from the cycle its CompAck or pull wait starts (see Timeouts), which is
  the cycle the last beat of the CompData or the dataless grant leaves the
  slice, or the owner's SnpRespFwded or SnpRespDataFwded is in;
* from the cycle a forwarding snoop of the transaction is valid at
  ``m_snp`` to the cycle the owner's answer is in, both included, because
  the owner may already have sent the data target its CompData.

An answer is in in the cycle its RSP flit is valid at ``s_rsp_snp``, or its
last data beat is valid at ``s_dat``, whatever the slice then does with it.
The owner's answer is the first answer of the node that was sent the
forwarding snoop, as its opcode, source and TxnID show at the port. It
counts also when it is late, outside its set or sent without a link credit.
A SnpRespFwded or SnpRespDataFwded then starts the CompAck wait, and any
other answer ends the second phase. For a forwarding snoop that times out
with no answer, the second phase ends in the cycle before its expiry cycle
(see Timeouts).

Every other CompAck to the transaction is UNEXP_RSP and is dropped. This
covers a CompAck valid after the cycle in which the owner's answer without
forwarding is in, one that arrives while a read waits for a non-forwarding
snoop (an untrusted owner, or sharers), for memory or for a posted line,
while a dataless request waits for its snoops, and a stashee's CompAck
before its CompData. The transaction goes on as if the CompAck had not been
sent. Its grant is sent, its wait starts when the grant leaves, and it ends
with the real CompAck or with COMPACK_TIMEOUT (PULL_TIMEOUT for a stashee).
A request without ExpCompAck accepts no CompAck.

After a CompAck accepted while a forwarding snoop is open, the slice sends
the data target nothing more, whatever the owner answers. When the owner's
answer is then within its set but without forwarding, the data target has
acknowledged data that the owner did not send. The slice logs UNEXP_RSP for
that CompAck when it has checked the answer, within 64 cycles of the cycle
the answer is in, with SRC_NID the data target, TXNID and TRK the entry's
index and OPCODE CompAck. An owner's answer
outside its set or a snoop timeout is logged as DIRTY_CLAIM or SNP_TIMEOUT
as usual, with no UNEXP_RSP.

Snoop answers
-------------

Each snoop allows a fixed set of answers. The sets are chosen so that the
filter state written at L4 stays a superset of the holders, and names the
owner, whatever answer comes back. Ownership moves only where L4 records it:
to R on a unique grant (or on UC to a lone trusted reader), and to S when a
stash is pulled. Forwarded data is clean unless L4 made R the owner.

Notation: "Resp X" is SnpResp with Resp X (no data). "Data X" is
SnpRespData x2 with Resp X. "Ptl I_PD" is SnpRespDataPtl x2 with Resp I_PD
and the valid bytes enabled. "Fwded X/F" is SnpRespFwded with Resp X and
FwdState F, after the owner sent R CompData x2 with Resp F. "DataFwded X/F"
is SnpRespDataFwded x2 with Resp X and FwdState F, after the same CompData.
A PD answer carries the newest data and passes the duty to write it back to
the slice (or to R, where the tables say so).

Answers from the owner
~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - snoop sent to Ow
     - allowed answers
   * - SnpOnce
     - Resp I, SC, UC; Data I, SC, UC, SD, I_PD, SC_PD; Ptl I_PD
   * - SnpOnceFwd
     - as SnpOnce, or Fwded I/I, SC/I, UC/I, SD/I, or DataFwded I_PD/I,
       SC_PD/I
   * - SnpClean, SnpShared, SnpNotSharedDirty
     - Resp I, SC; Data I, SC, SD, I_PD, SC_PD; Ptl I_PD
   * - SnpCleanFwd, SnpSharedFwd, SnpNotSharedDirtyFwd
     - as the non-forwarding snoop, or Fwded I/SC, SC/SC, SD/SC, or
       DataFwded I_PD/SC, SC_PD/SC
   * - SnpUnique, SnpPreferUnique, SnpCleanInvalid
     - Resp I; Data I, I_PD; Ptl I_PD
   * - SnpUniqueFwd, SnpPreferUniqueFwd
     - as SnpUnique, or Fwded I/UC, I/UC_PD
   * - SnpMakeInvalid
     - Resp I
   * - SnpCleanShared
     - Resp I, SC, UC; Data I, SC, UC, I_PD, SC_PD, UC_PD; Ptl I_PD

Answers from other nodes
~~~~~~~~~~~~~~~~~~~~~~~~

* A present node that is not the owner holds the line clean or not at all.
  It answers Resp I to every snoop, or Resp SC to SnpCleanShared. It never
  sends data.
* A stashee is never in P when it is snooped. It answers SnpStashShared,
  SnpStashUnique, SnpUniqueStash and SnpMakeInvalidStash with Resp I and
  DataPull 0 or 1. DataPull 1 also sets DBID to the TxnID it wants on its
  CompData.
* DataPull may be set only in an answer to a stash snoop. Every other snoop
  carries DoNotDataPull 1, and a DataPull in its answer is BAD_DATAPULL and
  is ignored (the rest of the answer counts). A SnpResp with DataPull from a
  node that was not sent a stash snoop by that tracker is BAD_DATAPULL and
  is dropped.

Why the record holds
~~~~~~~~~~~~~~~~~~~~

* SnpOnce and SnpOnceFwd never raise a state, so the unchanged entry still
  covers the owner and the sharers.
* The SnpClean, SnpShared and SnpNotSharedDirty family leaves the owner in
  SC, SD or I, and R gets SC. Keeping the owner and adding R covers every
  answer. When the owner passes dirty data, the slice writes it before the
  line is released.
* The unique and invalidating snoops leave every target in I, so the entry
  keeps only R (or nothing).
* SnpCleanShared leaves every target clean or in I, and the owner may keep
  UC, so the entry is unchanged.
* The stashee is not in P and stays in I unless it pulls, and a pull is
  recorded by the second lookup before any data is sent.

Answers outside the set
~~~~~~~~~~~~~~~~~~~~~~~

Every answer is checked on arrival against the presence and owner recorded
when the snoop was sent. An answer outside its set, including PD or data
from a node that was not the owner, a wrong FwdState, or two beats that
disagree, is a contradicted dirty claim (DIRTY_CLAIM), logged at once. Its
data is neither written nor forwarded, and it counts as Resp I without data.
When it came from the owner the owner's data is taken as lost, as for a
timeout (see Completion after snoops). A stashee's bad answer counts as a
decline.

A second answer from the same node to the same snoop is DUP_SNPRESP while the
tracker is still waiting for answers, and is dropped. A second data answer
is a DUP_SNPRESP fault for each of its beats (two records, or one with
REPEAT 1).

A node with a copy-back (WriteBack*, WriteCleanFull, WriteEvict*) outstanding
for the line still answers snoops from the state it holds. Its later
CopyBackWrData carries the state it holds at that time, which is I after an
invalidating snoop.

Ordering
--------

The slice orders requests per line and nowhere else. The REQ port takes one
flit a cycle, so arrival order at the port is a total order. For one line the
slice behaves as if it served the requests one at a time in that order,
except where a request is retried or rejected (it then has no place) and
except for the posted writes described below.

Hazard chain
~~~~~~~~~~~~

A line has at most one *active* (non-posted) tracker entry. A request whose
line already has a non-posted entry is linked behind the last one and waits
without a lookup. When the active entry releases the line, the next entry
becomes active and looks the line up, so it sees the filter state and posted
data left by every earlier request. When a release and a new link to the same
line fall in the same cycle, the new entry becomes active at once. No entry
is ever left behind one that has gone.

A back-invalidation enters the chain of its victim line ahead of every entry
that has not yet looked the line up: right behind the active entry when one
exists, else as the active entry. The entries behind it find the line absent
from the filter and its dirty data posted.

Meeting points
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - requests meet on
     - outcome
   * - one line, any two requests
     - served in arrival order; each sees the complete effect of the one
       before (filter, posted data, discarded data)
   * - different lines, from any sources, including lines in one filter set
     - order is free; responses may come back in any order
   * - a grant to R and a later snoop to R for the same line
     - the snoop is sent only after R's CompAck (the line is held until
       then), so R always has its grant before the snoop arrives; a node
       has at most one snoop outstanding per line
   * - a CompAck and the owner's forwarded answer or dirty data
     - either may arrive first; the line is released only when both are in
       and the dirty data is posted
   * - R's copy-back request and an earlier request that snoops R
     - R answers from its current state; the earlier request takes R's
       dirty data (written or passed on per the table); the copy-back is
       served later with CompDBIDResp, and R's CopyBackWrData with Resp I is
       dropped. Memory ends with R's data exactly once
   * - R's copy-back and a back-invalidation of the same line
     - as above when the back-invalidation is first: it collects R's dirty
       data and posts it; the copy-back then finds the line absent and its
       Resp I data is dropped. When the copy-back is active first, a
       back-invalidation of the line waits behind it and snoops only the
       holders the copy-back left in the filter
   * - ReadOnceMakeInvalid with dirty data, then another read of the line
     - the dirty data goes to the ReadOnceMakeInvalid requester only; the
       later read gets memory (the data from before the discarded writes)
   * - MakeInvalid or MakeUnique and older posted writes
     - posted writes are never cancelled by a discard; they reach memory
   * - a read and an older posted write of the same line
     - the read takes the newest posted line when it is whole; when it is
       partial the read waits for the B of every posted write to the line
       and then reads memory. No read passes a write
   * - two posted writes of the same line
     - applied to memory in posting order; at most one AXI transaction per
       line is outstanding at any time (see Writeback collapse)
   * - a persist CMO and older posted writes of the line
     - the persist response waits for their B responses and reports their
       errors; from the persist's lookup on, those writes owe a response and
       are never cancelled by collapse
   * - a write error and later writes of the line
     - the poisoned rewrite is issued right after the failing B and before
       any newer write of the line
   * - a stash and later requests to the line
     - the stash's Comp is sent at L4, and every later request waits in the
       chain until the stash ends, so the stash is ordered first
   * - a request from a node and that node's quarantine
     - a request checked at the ingress after the quarantine is rejected; an
       accepted request that reaches L4 after it completes with one Comp
       NDERR and no other effect; a transaction past L4 stops waiting on the
       node at once
   * - the release sweep and requests to the same set
     - order is free; a line the sweep poisons is poisoned before any later
       lookup of it returns data
   * - a register write and traffic
     - timeout changes apply at once, also to running timers (see
       Timeouts); TRUSTED changes apply from the next L4 decision; NID and
       VALID may be changed only while the slot is invalid or quarantined
   * - messages of one transaction
     - as listed under Message sequences (DBIDResp before Comp, Comp before
       Persist and StashDone); across transactions the order on each
       channel is free

Writeback collapse
~~~~~~~~~~~~~~~~~~

When a write is posted and an older posted write of the same line has not
yet issued its AW and owes no response, the newer line takes the older
line's bytes wherever its own byte valid bits are clear, and the older write
is cancelled without reaching AXI. A write owes a response when a persist
CMO posted it or waits for it. Such a write is never cancelled. Memory
therefore always ends with the in-order merge of every posted write, while
the number of AXI writes may be smaller than the number of posted lines.
The reference model checks memory contents and never counts AXI writes.

The merged write strobes every byte that any of the collapsed lines wrote.
A chunk's poison bit is the one the in-order merge gives, with one
exception. When the collapsed writes together rewrite every byte of a chunk
but none of them does alone, the chunk takes the OR of their poison bits,
and a poison bit memory held for that chunk is cleared, because none of its
old bytes remain.

Forwarding from posted lines
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A posted line is used as line data only when it is the newest posted line of
its line and every byte of it is valid. It is not freed or cancelled while
data is being read from it. A partial posted line is never forwarded, so
every line the slice gives a requester or a stashee is whole.

Retry and protocol credits
--------------------------

The slice has 128 tracker entries, four of them kept for
back-invalidations, and eight atomic operand slots. A request sent with AllowRetry 1
may be refused for lack of resources with a RetryAck, after which its source
is owed one protocol credit. A request sent with AllowRetry 0 must spend a
credit the slice has granted, and is never retried.

When a request is retried
~~~~~~~~~~~~~~~~~~~~~~~~~

A request with AllowRetry 1 that passes the checks gets RetryAck (TxnID =
its TxnID, PCrdType 0) and takes no resource when, at the ingress:

* the free entries, less the four kept for back-invalidations and less the
  credited reserve (see Credits), are none, or a release sweep runs and the
  entries kept for it leave none;
* its line already has four or more non-posted entries (active or waiting).

A back-invalidation is one of these entries from the cycle it enters the
chain until its write is posted, or until it retires when it has nothing to
write. Its dirty data being in does not end the count. The write is posted
only once that data is whole in the buffer line and handed to the memory
interface, a few cycles later, so a request that arrives in between may be
retried.

An atomic is one of these entries until its operation has ended and its
new line, if it writes one, is posted. The operation of an AtomicLoad,
AtomicSwap or AtomicCompare starts only after its CompData has been sent
and its operand has come in, so such an atomic stays active for some cycles
after its last response. This holds also when it writes nothing, as for an
AtomicCompare that did not match, and a request to its line that arrives in
that time may be retried. The slice sends that CompData only once the
operand is in, and the operation of such an atomic ends within 137 cycles
of its last CompData beat at ``m_dat``. A request that arrives after that
is not retried on its account, except while the new line waits to be
posted.

An atomic claims one of the eight operand slots when it passes its lookup,
and gives the claim back when its operation ends. Atomics with AllowRetry 1
claim at most six, and the at most two credited requests in the tracker
claim the other two, so every claim finds a slot. An atomic holds its slot
within 8 cycles of its lookup, and its DBIDResp is queued then, so no atomic
waits for a slot longer than that.

The 137-cycle bound follows from the operand slots. The slice serves its
eight slots in turn, one poison check or operation at a time, and a slot waits for at
most one check or operation of every other slot. An operation takes at most
16 cycles: 8 of its own, at most 6 waiting for its read of the data buffer
and at most 2 waiting for its write. The 6 cycles are the bank order's
bound for an ALU read of a line whose data has landed, and a poison check
that finds its line still landing gives up its turn. The operation is
requested within 8 cycles of the last CompData beat and waits from the
cycle after, so it ends within 9 + 8 x 16 = 137 cycles. An AtomicStore
sends its Comp only after its new line is posted, so it never stays active
after its last response.

After the ingress, a request with AllowRetry 1 is retried at its lookup,
with the same RetryAck, when:

* it would pin an eleventh way of its set (see Pinned ways);
* it takes a victim, and no entry is free for the victim's
  back-invalidation beyond those reserved for credited requests and those
  kept for a release sweep (see Credits);
* it is an atomic and six operand slots are already claimed;
* it is a write, copy-back or atomic and four DBIDResps or CompDBIDResps
  are waiting to be sent (see Write data pacing).

Such a lookup writes nothing, sends nothing else and takes no resource.

A request with AllowRetry 0 that holds a credit is never retried: it takes
the entry its grant reserved.

Pinned ways
~~~~~~~~~~~

A pin is made by a lookup that leaves its line in the filter (a hit that
keeps the line, or a new line), or by a stash that takes or keeps a way to
hold (see Way held). The way stays pinned until that transaction releases
its line. A lookup that takes its line out of the filter pins nothing, and
neither does one whose request ends at L4 with RetryAck or Comp NDERR,
because such an entry writes nothing and holds no way. Replacement never
takes a pinned way. Lookups of one set run one at a time, so pins are added
one by one.

Two ways of every set are kept for credited requests:

* A request with AllowRetry 1 whose lookup would pin a way is retried at
  that lookup when ten or more ways of its set are pinned by other
  transactions. The pins are counted two cycles before L4. No pin of the
  set can be added in those cycles, but one that frees in them still
  counts. The request gets RetryAck (TxnID = its TxnID, PCrdType 0), its
  source is owed one credit, and the lookup writes nothing and sends
  nothing else. A request whose own node is quarantined gets Comp NDERR
  instead (see Errors and containment), and the second lookup of a pull is
  never retried.
* A lookup that pins no way, for example a WriteNoSnp or a CleanShared to
  a line absent from the filter, is never retried for pinned ways and never
  waits for them.
* A credited request is never retried, and it always finds a way it may
  take. Requests with AllowRetry 1 pin at most ten ways of a set, because
  the newest of their pins was taken with at most nine others in place.
  At most two credited requests have not released their line at a time
  (see Credits), so the other one pins at most one more way. A credited
  entry that has released its line may stay in the tracker while its write
  is posted, but it pins nothing then.

A request that needs a new filter way (a ReadClean, ReadNotSharedDirty,
ReadShared, ReadUnique, ReadPreferUnique, MakeReadUnique, CleanUnique or
MakeUnique whose line is absent, or the first lookup of a stash with a
usable target whose line is absent) and finds a valid victim in the way it
may take needs a free entry for the victim's back-invalidation. A request
with AllowRetry 1 that finds none outside the credited reserve is retried
(see When a request is retried). A credited request always finds its
reserved entry. No lookup waits for an entry.

Credits
~~~~~~~

* Every RetryAck adds one to the source slot's owed count. The count has
  13 bits and saturates at 8,191, more than the 4,096 TxnIDs of a source.
* The slice sends PCrdGrant (TgtID = the slot's NID, TxnID 0, PCrdType 0)
  to slots with a nonzero owed count in round-robin order of slot number,
  starting after the last slot granted. A grant is sent only when fewer than
  two grants count against the limit and a request entry is free beyond the
  back-invalidation reserve and the entries already reserved for grants.
  Each grant reserves one entry and moves one credit from the owed count to
  the slot's unused count.
* The tracker keeps a reserve of entries for credited requests. A grant is
  owed two entries, one for its request and one for the back-invalidation of
  that request's victim, from the grant until the request is accepted, and
  then one until the request's lookup is done. While any slot is owed a
  credit, the reserve holds two more entries for the next grant.
* A request with AllowRetry 1 is admitted only while more than four entries
  beyond the reserve are free (see When a request is retried). Its victim's
  back-invalidation takes an entry only while more than the reserve is
  free, and a line of the release sweep only while two more are free. A
  stream of new requests therefore never takes the entries that the next
  grant will need, and the entries owed to grants are free in every cycle.
* While a release sweep runs, the tracker also keeps entries for it. Let F
  be the free entries plus the entries that hold the sweep's poisoned
  writes, and C the entries owed to grants and credited lookups (the
  reserve less the next grant's two). A request with AllowRetry 1 is then
  admitted only while F > C + 21, its victim's back-invalidation takes an
  entry only while F > C + 17, and a grant is sent only while F > C + 19.
  The sweep reads a set only while it holds no entry and more than C + 16
  entries are free. From that point F >= C + 17 in every cycle of the
  sweep, which leaves an entry for each of the 12 lines a set can hand off,
  the next grant's two, one more, and two for a credited request waiting
  at the tracker's port, which C counts both with its grant and as
  waiting. The sweep's own entries count in F, so they never hold an entry
  that a grant needs.
* A request with AllowRetry 0 spends the oldest unused credit of its slot
  and takes an owed entry. It is accepted whenever two entries are free,
  and its lookup always finds an entry for its victim, so a credited
  request never waits for an entry.
  A request with AllowRetry 0 from a slot with no unused credit is rejected
  (NO_CREDIT).
* A grant counts against the limit of two from the PCrdGrant until its
  credited request releases its line (see Hazard chain), or is rejected, or
  the grant times out. Counting until the release keeps at most two
  credited requests in the tracker, which Pinned ways relies on, and keeps
  any chain short: when an entry joins a chain there are at most five
  requests ahead of it (the head, at most three that passed the cap check,
  and one other credited request). Back-invalidations come on top. One that
  enters at L4 in the cycle of a cap check is not yet seen by it, so an
  entry may join with six entries ahead, one of them a back-invalidation.
  The worst case counts every back-invalidation apart from the five.
* An invalid or quarantined slot is owed nothing. Its owed count is
  cleared, the grant pick skips it, and its unused credits end at once with
  no fault, which frees their reservations and their counts. The one
  exception is a credit whose request has already passed the ingress
  checks, which that request spends. A slot therefore starts with no credit
  after its release, and after its NID is changed.
* An unused credit expires CREDIT_TIMEOUT cycles after its PCrdGrant flit
  is valid at ``m_rsp`` (see Timeouts). The reservation is freed, the fault
  CREDIT_UNUSED is logged against the slot, and the node is quarantined at
  once, as for the other timeouts, which clears the credits it is still
  owed. Credits are not returned any other way.

Wait for a grant
~~~~~~~~~~~~~~~~

Every RetryAck is followed by a PCrdGrant to its source, unless the source
is quarantined first. A slot that is owed a credit is granted within

  G = 32 x (max(O + CREDIT_TIMEOUT, S + O + T) + 4,096 + 2)

cycles, from any cycle in which it is owed. With the register maxima and
the symbols of the worst case below (O = 32, S = 96, T = 128) this is
32 x (1,056 + 4,096 + 2) = 164,928 cycles. A slot stays owed until it has
been granted every credit it is owed, so a RetryAck that leaves its slot
owed k credits is followed by the slot's k-th grant within k x G. A
requester that resends its retried requests oldest first sees the grant
for a request within k x G of its RetryAck, where k counts its requests
waiting for a credit, that one included. The figure is checked by every
top-level test (``make test``).

The bound follows from these rules:

* Turn. The pick is round robin over the 32 slots and starts after the
  slot granted last. A slot stays eligible while it is owed, so at most 31
  grants to other slots come before its own, and its grant is the 32nd
  turn at the latest.
* A grant count is held from the grant until the PCrdGrant reaches
  ``m_rsp`` (within O), then until the credited request arrives (within
  CREDIT_TIMEOUT, or the grant expires), then until that request's entry
  releases its line (within 4,096 cycles of its REQ flit). Only two counts
  exist, so from any cycle one is free within O + CREDIT_TIMEOUT + 4,096.
* A free entry. While the slot is owed, requests with AllowRetry 1 leave
  the reserve and four more entries free, which is more than the grant
  needs, and credited requests take only entries owed to them. During a
  release sweep the same holds for F (see Credits), and the sweep's entries
  are outside it. Only a back-invalidation can take an entry that the grant
  needs. Every
  entry in the tracker retires within 4,096 cycles of its REQ flit, and a
  back-invalidation that its lookup starts ends within S + O + T, so from
  any cycle an entry is free for the grant within 4,096 + S + O + T.
* The pick is registered and a grant is followed by one cycle without a
  grant, which adds 2 cycles a turn.

The bound assumes the rules of the worst case below (M, O and the entry
life). It holds also while a release sweep runs, because the sweep's entries
are kept apart from the ones a grant needs.

Errors and containment
----------------------

Some requesters are third-party accelerators, so the slice checks every
message it receives and assumes nothing about a node's behaviour. Whatever a
node sends, the slice never hangs, never lets a bad message change another
node's data, and leaves a trace of every fault.

Fault classes
~~~~~~~~~~~~~

"Counts" says whether the fault adds to the source slot's NODE_FAULTS
counter, which drives quarantine. Every fault adds to CLASS_COUNT.

.. list-table::
   :header-rows: 1
   :widths: 5 17 27 33 8 10

   * - code
     - class
     - detected when
     - slice action, what the requester sees
     - counts
     - channel
   * - 1
     - BAD_OPCODE
     - REQ opcode reserved
     - rejected: Comp NDERR
     - yes
     - REQ
   * - 2
     - BAD_ATTR
     - REQ breaks the per-opcode table or the source-kind rule
     - rejected: Comp NDERR
     - yes
     - REQ
   * - 3
     - BAD_STASH
     - REQ breaks the stash valid-bit rules
     - rejected: Comp NDERR
     - yes
     - REQ
   * - 4
     - UNKNOWN_SRC
     - SrcID matches no valid slot
     - REQ rejected (Comp NDERR to SrcID); RSP and DAT dropped
     - no slot
     - any
   * - 5
     - BAD_ADDR
     - Device attribute, or address of another slice
     - rejected: Comp NDERR
     - yes
     - REQ
   * - 6
     - NO_CREDIT
     - AllowRetry 0 without an unused credit
     - rejected: Comp NDERR
     - yes
     - REQ
   * - 7
     - CREDIT_UNUSED
     - a grant expires unused
     - reservations freed; slot quarantined
     - yes
     - none
   * - 8
     - QUARANTINED
     - any flit from a quarantined slot
     - REQ rejected (Comp NDERR); RSP and DAT dropped
     - yes
     - any
   * - 9
     - UNEXP_RSP
     - RSP that no tracker expects: TxnID of no active entry, wrong phase,
       or wrong source
     - dropped
     - yes
     - RSP
   * - 10
     - UNEXP_DAT
     - DAT that no tracker expects, or that breaks the write data rules
     - dropped (a write whose beats disagree is cancelled)
     - yes
     - DAT
   * - 11
     - DUP_COMPACK
     - a second CompAck for a transaction that already has one
     - dropped
     - yes
     - RSP
   * - 12
     - DUP_SNPRESP
     - a second answer from one node to one snoop
     - dropped
     - yes
     - RSP, DAT
   * - 13
     - DIRTY_CLAIM
     - snoop answer outside its set, or copy-back dirty or unique data from
       a node that was not the owner
     - data neither written nor forwarded; the answer counts as Resp I
     - yes
     - RSP, DAT
   * - 14
     - BAD_DATAPULL
     - DataPull not allowed for that snoop, or from a node not sent a stash
       snoop
     - DataPull ignored
     - yes
     - RSP, DAT
   * - 15
     - SNP_TIMEOUT
     - a snoop is not fully answered within SNP_TIMEOUT
     - target taken as Resp I without data; owner's line poisoned; target
       quarantined
     - yes
     - none
   * - 16
     - WDATA_TIMEOUT
     - write data not complete within WDATA_TIMEOUT
     - see below; R quarantined
     - yes
     - none
   * - 17
     - COMPACK_TIMEOUT
     - CompAck not received within COMPACK_TIMEOUT
     - line released as if received; R quarantined
     - yes
     - none
   * - 18
     - PULL_TIMEOUT
     - stashee's CompAck not received within PULL_TIMEOUT
     - line released, StashDone sent; stashee quarantined
     - yes
     - none
   * - 19
     - AXI_RD_ERR
     - RRESP SLVERR or DECERR
     - RespErr DERR or NDERR on the data that used the beat
     - no
     - none
   * - 20
     - AXI_WR_ERR
     - BRESP SLVERR or DECERR
     - line written again with every poison bit set; irq
     - no
     - none
   * - 21
     - AXI_WR_LOST
     - BRESP error on that poisoned rewrite
     - nothing more is tried; the line holds unknown data; irq
     - no
     - none
   * - 22
     - OWNER_LOST
     - a line is written poisoned because its owner's data cannot be had
     - see Poison
     - no
     - none
   * - 23
     - QUARANTINE
     - a node is quarantined
     - see Quarantine; irq
     - no
     - none
   * - 24
     - WRONG_LANE
     - an RSP flit on the lane that does not carry its opcode, or with an
       opcode neither lane carries
     - dropped
     - yes
     - RSP
   * - 25
     - BAD_TGT
     - REQ TgtID is not ``home_nid``
     - rejected: Comp NDERR
     - yes
     - REQ

A fault names a *source* node: the SrcID of the flit for channel faults, the
node that was waited on for a timeout, the slot for CREDIT_UNUSED and
QUARANTINE, the owner for OWNER_LOST, and none for the AXI faults.

Duplicate CompAck. The CompAck that ends a transaction usually frees its
entry, so a duplicate is DUP_COMPACK while the entry has not been given to
another transaction, and UNEXP_RSP after that. A reference model, which
cannot see entry reuse, accepts either class for a duplicate CompAck unless
it has already seen that DBID in a newer transaction, when only UNEXP_RSP
is right. A duplicate that matches a newer transaction of the same source
with the same DBID is taken as that transaction's CompAck. It can only harm
the sender, because the filter checks its later copy-backs.

Timeouts
~~~~~~~~

Timers start and stop on port events, so a test can predict them. A wait of
T cycles that starts in cycle *s* is met by a flit valid at the port in cycle
*s* + T or earlier, and otherwise expires after cycle *s* + T.

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - register
     - starts
     - stops
   * - SNP_TIMEOUT
     - the SNP flit is valid at ``m_snp``
     - the answer and all its data beats are in
   * - WDATA_TIMEOUT
     - the DBIDResp or CompDBIDResp flit is valid at ``m_rsp``
     - the last write beat (or WriteDataCancel beat) is in
   * - COMPACK_TIMEOUT
     - the last beat of the CompData (or the dataless grant) leaves the
       slice, or the owner's SnpRespFwded or SnpRespDataFwded is in
     - the CompAck is in
   * - PULL_TIMEOUT
     - the last beat of the CompData to the stashee leaves the slice
     - the stashee's CompAck is in
   * - CREDIT_TIMEOUT
     - the PCrdGrant flit is valid at ``m_rsp``
     - the source's credited request arrives

A flit that arrives after its wait expired finds its node quarantined and is
logged as QUARANTINED. A snoop answer with data is in when its last beat is
valid at ``s_dat``, however long the beat then waits inside the slice.

The slice acts on an expired wait in its expiry cycle, which is cycle
*s* + T + 1 or later. An expiry waits while a flit valid at the port by
*s* + T is still at the head of the input queue that could end the wait,
and expired snoops are settled one a cycle, each when the snoop engine has
room for its fault record. A snoop wait that none of these holds back
expires in cycle *s* + T + 1. Every input refuses the node's flits from the
cycle after the expiry cycle. An input judges a flit in the cycle it shows
it, at the earliest the cycle after the flit was valid at the port, so:

* a flit valid at the port in the expiry cycle or later is logged as
  QUARANTINED, unless it answers a forwarding snoop that stays open (see
  Quarantine);
* a flit that an input shows in the expiry cycle or earlier is not refused
  for this timeout;
* a flit valid at the port after *s* + T of the value that holds in its
  port cycle is late, even when an input shows it in the expiry cycle. A
  late flit of a snoop answer is logged as QUARANTINED, also a late beat of
  an answer whose earlier beat was in time;
* a flit valid at the port before the expiry cycle is refused when it waits
  in an input queue past that cycle, except an answer to the expired snoop
  itself, which is judged by its port cycle as above.

A timeout written while waits of its register run applies to them. In the
first cycle that a new WDATA_TIMEOUT value holds, no write data wait
expires. In the first cycle that a new COMPACK_TIMEOUT or PULL_TIMEOUT
value holds, no CompAck or pull wait expires and no CompAck is refused as
late. An expiry on a lowered value can therefore come one cycle after the
cycle the new value gives, which is still *s* + T + 1 or later.

Write data timeout:

* WriteNoSnp*, WriteUnique* and WriteUnique*Stash complete as if R had sent
  WriteDataCancel, and R's Comp carries NDERR. A WriteUniqueFull that
  discarded an owner's data poisons the chunks R did not write (see
  Writes).
* WriteBack* and WriteCleanFull are taken as Resp I. When R was the owner
  at L4 the line is posted with every poison bit set (OWNER_LOST), because
  R may have held the only dirty copy. WriteEvict* are taken as Resp I.
* An atomic is not performed. Dirty snoop data, if any, is posted. The
  response carries NDERR (Comp, or CompData with the old line when it has
  not already been sent).

Write data pacing
~~~~~~~~~~~~~~~~~

Write data from every requester shares the one DAT input link, which
brings one beat a cycle. The slice therefore limits the write beats it is
owed. A write owes two beats and an atomic one. A beat is owed from the
cycle the write's DBIDResp or CompDBIDResp is valid at ``m_rsp`` until the
beat is valid at ``s_dat``, or until the write data wait ends without it
(a write data timeout, a quarantined requester, or beats that disagree).

The slice sends a DBIDResp or CompDBIDResp only when the beats owed,
together with those of the new write, number at most 8. DBIDResps and
CompDBIDResps that open a write data wait leave in the order they were
queued, so a held one is never passed by a newer one, and it goes out when
the owed beats allow it. A write, copy-back or atomic with AllowRetry 1
whose lookup finds four such responses waiting (an atomic that holds a
slot claim but no slot yet counts as one) is retried at its lookup (see
When a request is retried). With the at most two credited requests, at most
six wait. Every beat owed ends within W of its DBIDResp, and up to four
waiting writes can then go, so a held response is sent within 2 x (W + 2)
= 132 cycles of being queued. The slice counts a beat as owed until its own input has taken it, which
can be a few cycles after the beat was valid at ``s_dat``, so a held
DBIDResp may wait a few cycles longer than the count at the ports needs.
Other responses are not held. A DBIDResp that ends no wait (its requester
was quarantined after it was queued) owes nothing and is not held.

The limit keeps a well-behaved requester from being blamed for the link's
congestion when it and the interconnect meet these conditions:

* the requester's write beats can be valid at ``s_dat`` from 4 cycles after
  its DBIDResp or CompDBIDResp is valid at ``m_rsp``;
* the interconnect sends DAT flits toward the slice in the order they became
  ready, and never leaves the link idle while it holds such a flit and a
  credit.

While a write's two beats are owed, at most six other beats are owed, so
when its beats become ready at most six write beats are ahead of them in
the link's queue, and every beat that becomes ready later goes behind them.
For a DBIDResp valid in cycle *s* the write's last beat is therefore valid at
``s_dat`` by cycle *s* + 4 + 8 - 1 + X, where X counts the cycles in which
the link carries snoop data or the partner holds no DAT credit. That meets
the smallest WDATA_TIMEOUT (16) while X is at most 5. Snoop answers with
data are not limited, so a burst of them can still delay write data past
its deadline.

Quarantine
~~~~~~~~~~

A node is quarantined when a counted fault leaves its NODE_FAULTS count at
or above QUAR_THRESHOLD (a threshold of 0 turns this off), or at once when a
timeout blames it, an expired protocol credit included. The QUARANTINE fault
is logged and QUAR_STATUS shows the slot within 64 cycles
of the fault that caused it. While a node is quarantined:

* its requests are rejected and its RSP and DAT flits dropped (QUARANTINED);
* it is owed no protocol credit and its unused credits end with no fault
  (see Credits);
* its presence bits are masked out of every lookup, so it is never snooped,
  never forwarded to and never a stash target;
* every wait on it ends at once with no further record of the wait itself:
  a pending snoop counts as Resp I without data (poisoning the line and
  logging OWNER_LOST if it was the owner, except for MakeUnique and
  MakeInvalid, which discard the owner's data), awaited write data as a
  write data timeout, an awaited CompAck as received;
* the one exception is a forwarding snoop that was already sent to it. The
  node may have sent R its data already, so that snoop stays open until its
  answer or its SNP_TIMEOUT. The answer is checked and merged like any other
  and is not logged as QUARANTINED. On a timeout SNP_TIMEOUT is logged and
  the owner's line is poisoned, and when R's CompAck has already arrived the
  slice sends R nothing more;
* an accepted request of its own that reaches L4 completes with one Comp
  NDERR and no other effect, and so does a pull whose second lookup finds it
  quarantined (see Stash requests);
* the first lookup that finds it as a line's owner posts that line with
  every poison bit set and clears the owner (OWNER_LOST). A StashOnce whose
  stash is not pulled is the exception. It writes nothing and leaves the
  owner recorded for the next lookup of the line or the release sweep. A
  lookup whose L4 came before the quarantine wrote the filter as if the node
  were not quarantined. When its snoop to the owner is then dropped unsent,
  the line is posted poisoned with OWNER_LOST as for any pending snoop, and
  the owner record it left stays until the next lookup of the line or the
  release sweep finds that owner again. That next lookup follows the
  release of the entry that lost the line (see Hazard chain), so it always
  sees the quarantine;
* its copies are no longer tracked. Every filter write at L4 keeps no
  presence bit of any quarantined slot, whichever node's request made it,
  so a lookup of a line that a quarantined node still holds may drop that
  node's bit. The filter then stays a superset of the holders that are not
  quarantined, which is all that the lookups use.

Release. Software resets the node, so that it holds no line, then writes
QUAR_RELEASE with PSTRB[0] set and the slot in SLOT, which releases that
slot. The slice sweeps the whole filter,
one set at a time, in filter bank cycles that lookups and queued updates
leave free, so the sweep takes no lookup slot. A lookup to the set being
swept, or of a line waiting to be written poisoned, waits for it. For every
line the node still owns the sweep posts the line poisoned and logs
OWNER_LOST against the node, and it clears the owner and the node's presence
bit everywhere.

While a sweep runs, the tracker keeps entries for it (see Credits), and the
sweep reads a set only when it has no poisoned write open and the kept
entries are free, so every owned line of the set finds an entry. A set
waiting for that holds no lookup. A set that has waited 31 cycles for a free
cycle of its bank holds lookups to that bank until it is written. Once the
owned lines of a set have waited 31 cycles, every lookup is held until the
tracker has taken the last of them, one a cycle, so every line is handed to
a poisoned write within 47 cycles of its load into the hand-off buffer,
which ends the read of its set, and the sweep always progresses.

With every lookup reading the bank of the set being swept, a set takes at
most 45 cycles, or 78 when the sweep changes it, so the reads and writes of
a sweep take at most 319,488 cycles for the 4,096 sets. A set that neither
lookups, queued updates nor earlier swept lines hold up takes two cycles, or
three when the sweep changes it. A set with owned lines adds up to 47
cycles for their hand-off, and the next set then waits until the poisoned
writes have their B responses. The first set waits until the tracker's
entries outside the kept ones have freed enough of them. At the end the slot
leaves quarantine, its NODE_FAULTS count is cleared and
IRQ_STATUS.RELEASE_DONE sets. STATUS.RELEASE_BUSY clears when no other
release waits. The node stays quarantined until then. One
sweep runs at a time. A release write for a slot that is not quarantined,
or whose release is already waiting or running, is ignored. Other release
writes wait, and the waiting releases are swept in round-robin slot order,
starting after the slot swept last, each once the sweep before it has
ended. A slot whose node is quarantined and released again and again
therefore never keeps another waiting release from its turn.

Until its own sweep reaches a line, a node that waits for its release is
still the line's quarantined owner, so a lookup of that line in the
meantime posts it poisoned (OWNER_LOST) as above and the sweep finds
nothing more to do there. A sweep changes only the lines of its own node.
The owner records of other quarantined nodes stay until their own sweeps
or a lookup. Their presence bits stay only until a lookup writes the line,
as above. A bit that a lookup dropped leaves the sweep nothing to clear,
and after the reset the node holds nothing that such a bit would cover.

Poison
~~~~~~

Poison marks data that is known to be wrong. It is kept per 64-bit chunk,
carried unchanged through DAT (Poison), the data buffer and AXI (RUSER,
WUSER), and is data rather than an error: a read of a poisoned line returns
it with RespErr OK, a CMO writes it back unchanged, and a persist CMO over
it completes with OK.

* Merging. A chunk written by one source takes that source's poison bit. A
  chunk whose bytes come from several sources (a partial write over snoop or
  memory data) is poisoned when any of them is.
* The slice poisons every chunk of a line when the owner's data is lost: an
  owner snoop timeout, an owner answer outside its set, a quarantined owner
  found by a lookup or by the release sweep, and a write data timeout on a
  copy-back from the owner. The poisoned line is posted to memory and is the
  line data of the transaction that found the loss. The owner snoop timeout
  and the owner answer outside its set are the exception for MakeUnique and
  MakeInvalid, which discard the owner's data: nothing is posted and no
  OWNER_LOST is logged.
* A WriteUniqueFull that discarded an owner's data and then gets an
  incomplete line poisons the chunks not fully written. A stash pull whose
  make-whole read fails poisons the chunks that needed memory bytes.
* An atomic whose target or operand touches a poisoned chunk is not
  performed and answers DERR.
* Write error. On a B response with SLVERR or DECERR the slice logs
  AXI_WR_ERR, sets IRQ_STATUS.AXI_WR_ERR, and writes the same line again
  with WSTRB all set and every WUSER bit set, before any newer write of the
  line. A failure of that rewrite is AXI_WR_LOST and sets
  IRQ_STATUS.UNRECOVERABLE. A read ordered after the failed write sees
  either the written data (when it was forwarded from the posted line before
  the B came back) or every chunk poisoned. At the ports, a read whose
  request arrived before the B and before any newer write of the line was
  posted may get the written data, even when its CompData leaves after the
  B; a read that arrives after the B gets every chunk poisoned.
* An atomic whose old line was taken from the posted line before the B
  posts its whole new line. Any other line that took bytes from that posted
  line (a pulled write, a read merged over partial snoop data) and is posted
  or sent after the B has every chunk poisoned that its own data did not
  fill whole.
* Memory (the testbench model and any real controller) keeps poison per
  chunk: a fully strobed chunk takes the WUSER bit, a partly strobed chunk
  ORs it into the bit it had.

Logging
~~~~~~~

Every fault adds one to CLASS_COUNT of its class, and to NODE_FAULTS of its
source slot where the table says it counts. Every fault is written to the
syndrome log in a record, its own or a merged one, or, when the log holds
32 records, counted in LOG_STATUS.OVERFLOW_COUNT with LOG_STATUS.OVERFLOW
and IRQ_STATUS.LOG_OVERFLOW set. Either happens within 64 cycles of the cycle
the faulty flit was valid at its port, or of the cycle the timer expired, or
of the AXI response.

Several faults can show in one cycle (REQ, both RSP lanes, DAT, timers and
AXI), and the log writes at most one record a cycle. A fault first becomes
a waiting record, and the oldest waiting record is written in every cycle.
A fault of the same class and the same source node as a record that is
still waiting to be written merges into that record and adds one to its
REPEAT field. Faults with no source node (the AXI faults) merge by class
alone. The merged record keeps the fields of its first fault. When several
faults of one class and node become waiting records in the same cycle, the
record keeps the fields of one of them, and which one is not specified.

A fault becomes a waiting record when the unit that checks its input
reports it, a few cycles after its port cycle. That delay differs between
inputs (a CompAck and a snoop answer are checked by different units), so two
faults valid at their ports in one cycle merge only if the first is still
waiting when the second is reported. Either way each fault is counted and
has its own or a merged record within the bound above. REPEAT saturates at
255.

Counters count every fault, merged or not. CLASS_COUNT and NODE_FAULTS add
each fault when it is detected. OVERFLOW_COUNT adds every fault of a record
that finds the log full, so a refused record with REPEAT 255 can add more
than 256. A record written in the cycle in which a LOG_POP write removes the
oldest record is kept. Up to 45 records wait at a time, which is enough for
two nodes that show every class that names a node, together with the AXI
faults. A fault of a new class and node that finds 45 records waiting is
not written and is counted in OVERFLOW_COUNT at once, with
LOG_STATUS.OVERFLOW and IRQ_STATUS.LOG_OVERFLOW set.

Logging never stalls an input and never holds an AXI ID. The record's CYCLE
field is the CYCLE register value when it was written, so a test checks the
bound as CYCLE minus the port cycle. IRQ_STATUS.FAULT sets when a record of
a class other than QUARANTINE is written or refused, and when a fault is
counted in OVERFLOW_COUNT without a record. Handling a fault never stalls
another node's traffic. The record layout is in the register map.

Timeouts and tracker life
-------------------------

Every tracker entry must retire within 4,096 cycles of its REQ flit, whatever
the other nodes do. A test observes an entry's life as the time from the
cycle its REQ flit is valid at the port to the later of its last flit (sent
or received) and the B response of any write it posted. Back-invalidations
have no REQ flit, and their life starts at the victim's lookup.

Settings
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 14 14 44

   * - register
     - minimum
     - maximum
     - symbol in the derivation
   * - SNP_TIMEOUT
     - 16
     - 96
     - S
   * - WDATA_TIMEOUT
     - 16
     - 64
     - W
   * - COMPACK_TIMEOUT
     - 16
     - 64
     - A
   * - PULL_TIMEOUT
     - 16
     - 64
     - P
   * - CREDIT_TIMEOUT
     - 16
     - 1,024
     - part of the grant bound only (see Wait for a grant)

A register write is clamped to [minimum, maximum], and a read returns the
clamped value, so no setting can break the bound below. The clamp takes the
whole 32-bit value after the byte strobes, reserved bits included, so a
write of 0x1014 to SNP_TIMEOUT reads 96. The reset values
(register map) of the four waits equal their maxima, the largest settings the
bound allows.

Assumptions
~~~~~~~~~~~

* Memory service bound M = 64 cycles: from the cycle an access to a line
  may start (no other access to that line outstanding) to its last R beat or
  its B response, including the wait for an AXI ID. The 40-cycle testbench
  memory meets it while fewer than 12 line reads queue for the R channel.
  Reads take the AR in order and each entry has at most one read, so a
  read that finds the 64 read IDs busy has at most 63 reads ahead of it.
  If the memory holds an ID at most h cycles (latency and the wait for the
  R channel), the read has an ID within h + 64 cycles (one AR a cycle), so
  a read's M is at most 2h + 64 plus the few cycles from L4 to the AR.
* Activation overhead O = 32 cycles per active entry: replay through the
  lookup pipeline (6), same-set stall (3), waits behind other replays, and
  output arbitration and link credits for up to two beats. The link partners
  return credits without waiting on any requester.
* No AXI error responses. Each error on a line's write adds at most M to the
  life of every later entry of that line, because the poisoned rewrite goes
  first.

Waits
~~~~~

An entry's life is made of the waits below and nothing else. A request
never waits for a resource of the slice: where one is short, a request with
AllowRetry 1 is retried and a credited request has one reserved.

.. list-table::
   :header-rows: 1
   :widths: 30 14 56

   * - wait
     - bound
     - source of the bound
   * - snoop answer
     - S = 96
     - SNP_TIMEOUT
   * - write data
     - W = 64
     - WDATA_TIMEOUT
   * - CompAck
     - A = 64
     - COMPACK_TIMEOUT
   * - stashee's CompAck after a pull
     - P = 64
     - PULL_TIMEOUT
   * - memory access
     - M = 64
     - assumption
   * - posted writes of the line ahead
     - D = 2M = 128
     - at most two outstanding, one in flight and one queued that owes
       nothing (collapse merges any others)
   * - own posted write after release
     - T = 2M = 128
     - waits for the one in flight, then takes M
   * - replay, arbitration, link credits
     - O = 32
     - assumption
   * - operand slot
     - Q = 8
     - at most eight claims for eight slots (Retry and protocol credits)
   * - atomic operation after its last CompData
     - 137
     - ALU order (Retry and protocol credits)
   * - entry for a request or for its victim's back-invalidation
     - 0
     - retried, or reserved with the grant (Credits)
   * - filter way
     - 0
     - retried, or one of the two kept ways (Pinned ways)
   * - room in the filter write queue
     - part of O
     - the queue drains a row in every cycle in which L1 does not read its
       bank
   * - DBIDResp held by write data pacing
     - R = 2 x (W + 2) = 132
     - oldest first, at most six waiting (Write data pacing)
   * - lookup of the set being swept, or of a line waiting for its hand-off
     - 92
     - once in a life (Release sweep holds)
   * - lookup held by the sweep in another set
     - K = 2 x 14 + 2 x 16 = 60
     - per lookup (Release sweep holds)

Release sweep holds
~~~~~~~~~~~~~~~~~~~

A release sweep holds lookups in three ways (see Release):

* A lookup of the set being swept, or of the set after it, waits until the
  sweep has written the set, at most 78 cycles. The set is read and its
  owned lines loaded into the hand-off buffer within 45 of them, and each
  of those lines is handed to a poisoned write within 47 cycles of the load
  (see Release), so a lookup of such a line waits at most 45 + 47 = 92
  cycles. A set waiting for the
  sweep's entries is not held. A sweep takes at least two cycles a set, so
  it passes a set once in 8,192 cycles, and one life meets the sweep of its
  own set at most once. Every entry of a chain reads the same line, so the
  hold counts once for the whole chain.
* A sweep access that has waited 31 cycles for its bank holds the lookups
  of every set in that bank until it is done, at most 14 cycles (the
  lookups in L2 to L4 and the queued rows of the bank). The next access
  can hold the bank again only after 31 more cycles of waiting, so a lookup
  meets at most two such holds within O.
* The owned lines of a set that have waited 31 cycles hold every lookup
  until the tracker has taken the last of them. The tracker takes a line
  in every cycle without a lookup in L4, and an entry is kept for every
  line (see Credits), so L4 is empty within 4 cycles and the hold lasts at
  most 4 + 12 = 16 cycles. The next set's lines are read only after the
  buffer is empty and hold lookups only after 31 more cycles, so a lookup
  meets at most two such holds within O.

A lookup is therefore held at most K = 2 x 14 + 2 x 16 = 60 cycles in sets
other than the one being swept.

A line handed to a poisoned write is a posted write of the line, and a
later read of it waits for its B like for any posted write (D).

The RTL collapses only onto a whole newer line, so a run of partial writes
to one line can queue more than two posted writes (see the known issues).
Writes that owe a response exist only while a persist CMO is active, and
it releases after their B.

Building blocks
~~~~~~~~~~~~~~~

Let H be the time from the cycle an entry becomes active to the cycle it
releases its line, and T the time from release to retirement. A
back-invalidation has H = S + O = 128. A request with AllowRetry 1 that is
retried at its lookup releases within O of becoming active (its replay and
the RetryAck), less than any H below.

Per flow, with the defaults:

.. list-table::
   :header-rows: 1
   :widths: 30 44 12

   * - flow
     - sequential waits in H
     - H
   * - read with an owner snoop, CompAck
     - max(S, D) + M + A + O
     - 288
   * - read, data forwarded by the owner
     - S + A + O
     - 192
   * - CleanUnique, MakeUnique, MakeReadUnique (dataless)
     - S + A + O
     - 192
   * - CleanShared, CleanInvalid, MakeInvalid
     - S + O
     - 128
   * - persist CMO
     - max(S, D) + M + O
     - 224
   * - WriteUnique, WriteNoSnp
     - max(R + W, S) + O
     - 228
   * - copy-back
     - R + W + O
     - 228
   * - atomic
     - max(Q + R + W, S, D) + M + O + 137
     - 437
   * - WriteUnique*Stash, pulled
     - max(R + W, S, D) + M + O + P + O
     - 388
   * - StashOnce*, pulled (stash answer, second lookup, implicit read)
     - S + O + max(S, D - S - O) + M + P + O
     - 384
   * - back-invalidation
     - S + O
     - 128

So H\ :sub:`max` = 437 (the atomic). A write's data wait starts only when
its DBIDResp or CompDBIDResp is sent, so the pacing hold R comes before W.
In the stash flows the answer to the stash snoop and the invalidating
snoops of the implicit read are two sequential timed waits. An atomic that
returns the old line stays active until its operation ends, up to 137
cycles after its last CompData beat, so that tail is part of its H.

Worst case
~~~~~~~~~~

An entry E joins its line's chain with at most five requests ahead of it
(Retry and protocol credits). A back-invalidation can enter ahead of E only
while the line is in the filter, and the line leaves the filter with each
one, so at most one enters per lookup made by an entry ahead of E, plus one
for the line as E found it: at most six. No entry of the chain waits for a
tracker entry, a way or an operand slot beyond Q. Therefore:

.. list-table::
   :header-rows: 1
   :widths: 56 20 24

   * - term
     - formula
     - cycles
   * - entries ahead at join
     - 5 x H\ :sub:`max`
     - 2,185
   * - back-invalidations entering ahead
     - 6 x (S + O)
     - 768
   * - E's own activation
     - H\ :sub:`max`
     - 437
   * - E's tail
     - T
     - 128
   * - sweep of the chain's set and hand-off of its line
     - 45 + 47
     - 92
   * - sweep holds at the six lookups
     - 6 x K
     - 360
   * - total
     -
     - 3,970

The bound is 3,970 cycles, within 4,096 with 126 cycles to spare, and
3,518 while no sweep runs. Every added cycle of M adds at most 20 cycles to
it (three M in each of six activations, and two in the tail), so it holds
up to M = 70, and up to M = 92 while no sweep runs. A memory
slower than that, or AXI errors, can stretch a life past 4,096 cycles, and
the fault tests run with memory inside M.

Pinned sets and credited requests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The bound holds whatever the pins of the sets of E and of the entries ahead
of it, also when every entry of the chain meets a set with ten ways pinned
by others:

* An entry with AllowRetry 1 that meets the pinned-way limit, finds no
  entry for its victim's back-invalidation, is an atomic with six operand
  slots claimed, or would queue a DBIDResp behind four held ones, ends at
  its lookup with RetryAck, and it releases
  its line within O of becoming active. As one of the entries ahead of E it
  counts less than H\ :sub:`max`, and when it is E itself its life is
  shorter than the total above.
* A credited entry (AllowRetry 0) is never retried, so it has a bound of its
  own. Requests with AllowRetry 1 hold at most ten pins of a set and the
  other credited request at most one (see Pinned ways), so at least one way
  of the set is not pinned at a credited lookup, and the lookup hits its
  line or takes a way at once. Its entry, its victim's back-invalidation
  entry and its operand slot are reserved, so it waits for none of them,
  and its DBIDResp waits at most R,
  and it retires within the same bound.
* No lookup waits for a way or an entry, so no term of the total grows with
  the number of requests that meet a short resource.

A retried request comes back as a new entry with its own REQ flit. The time
from its RetryAck to its PCrdGrant, and from the PCrdGrant to the credited
REQ flit, is part of no entry's life. The first has a bound of its own (see
Wait for a grant), and the second is up to the requester within
CREDIT_TIMEOUT.

AXI4 mapping
------------

Every memory access is one whole-line burst:

=============  ==========  ===========================================
signal         value       note
=============  ==========  ===========================================
AxADDR         PA[47:6]    PA[5:0] zero
AxLEN          1           two beats
AxSIZE         5           32 bytes a beat
AxBURST        01          INCR; beat 0 carries bytes 0 to 31
AxLOCK         0
AxCACHE        0010        normal, non-cacheable, non-bufferable
AxPROT         000
AxQOS          0
=============  ==========  ===========================================

AxCACHE is non-bufferable so that a B response means the data has reached
memory, which the persist rule relies on.

* IDs. A read takes a free ID from 0 to 63 and holds it until its RLAST
  beat, a write takes a free write ID until its B. No ID is reused while
  outstanding, so the slice never relies on same-ID ordering. R beats of
  different IDs may interleave. Reads are sent on AR in the order the
  slice decides them, so a read waits for an ID only behind earlier reads.
  ``m_axi_rready`` and ``m_axi_bready`` are high from cycle 1 until the
  next reset.
* One line, one access. At most one AXI transaction (read or write) per
  line is outstanding at any time. Between lines the order is free.
* W channel. The W beats of a write are sent only after its AW has been
  accepted, and writes send their W beats in AW order. WLAST is set on beat
  1.
* WSTRB bit *j* of a beat is the valid bit of byte *j* of that beat in the
  posted line. A line with no valid byte makes no AXI write. A poisoned
  rewrite sets every strobe.
* USER. WUSER bit *i* of a beat is the poison bit of bytes 8\ *i* to
  8\ *i*\ +7 of that beat, and RUSER the same on reads. Poison from RUSER
  goes unchanged into the line and onto DAT.
* Read errors. RRESP SLVERR on a beat becomes RespErr DERR on the CompData
  beat that carries it, DECERR becomes NDERR, and OKAY or EXOKAY become OK.
  The data is passed on as received. The fault AXI_RD_ERR is logged once per
  burst, and memory is not changed. A read error on a line that is not sent
  straight to a requester (atomic, stash make-whole, partial merge) is
  handled as the tables say.
* Partial merge. A read whose line merges partial snoop data
  (SnpRespDataPtl) under memory data gets RespErr DERR on both CompData
  beats when the memory read fails, or NDERR when either beat got DECERR.
  The snoop bytes are sent as received and the other bytes as memory
  returned them, with only RUSER's poison. No poison is added for the
  failed read, so RespErr is the only sign R gets that those bytes are not
  the line's data, and it is the RespErr R would get for the whole line
  read from memory.
* Write errors. BRESP SLVERR or DECERR logs AXI_WR_ERR and triggers the
  poisoned rewrite (see Poison). A persist CMO waiting for that B reports
  DERR (SLVERR) or NDERR (DECERR).

Data output arbitration
~~~~~~~~~~~~~~~~~~~~~~~

R beats that go straight to a requester (cut-through) and buffered beats
(from snoop data, posted lines, or R beats that could not go straight out)
share ``m_dat``. Cut-through is preferred, so an unloaded read does not pay
for a buffer write and read. A buffered beat that has waited four cycles in
which DAT out had a credit takes DAT out in the next such cycle, and the R
beat arriving in that cycle goes to its own buffer line. ``m_axi_rready``
stays high. Buffered beats leave oldest first, so under a continuous R
stream each buffered beat waits at most 4 + 5k cycles with credits, where k
is the number of buffered beats ahead of it.

Registers
---------

The registers sit on APB4 with 32-bit data and 12-bit byte addresses. Every
transfer completes with no wait state. A transfer to an address that is not
listed, or not word aligned, completes with PSLVERR, reads 0 and changes
nothing. Writes honour PSTRB per byte, except where a register says "any
write". PPROT is ignored. Reserved bits read 0 and ignore writes. Access
types: RO read only, RW read and write, W1C write 1 to clear, WO write only
(reads 0). An IRQ_STATUS bit that sets in the cycle of its clearing write
stays set.

Register map
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 18 7 10 29

   * - offset
     - register
     - bits
     - field
     - access
     - reset
     - meaning
   * - 0x000
     - ID
     - 31:0
     - ID
     - RO
     - 0x4D484E01
     - block identifier and version
   * - 0x004
     - STATUS
     - 0
     - INIT_DONE
     - RO
     - 0
     - the filter init sweep has ended and input credits are granted
   * -
     -
     - 1
     - RELEASE_BUSY
     - RO
     - 0
     - a node release is pending or its sweep is running
   * - 0x010
     - IRQ_STATUS
     - 0
     - FAULT
     - W1C
     - 0
     - a fault other than QUARANTINE was detected
   * -
     -
     - 1
     - LOG_OVERFLOW
     - W1C
     - 0
     - a fault was counted as log overflow
   * -
     -
     - 2
     - AXI_WR_ERR
     - W1C
     - 0
     - an AXI write got an error response
   * -
     -
     - 3
     - UNRECOVERABLE
     - W1C
     - 0
     - a poisoned rewrite failed (AXI_WR_LOST)
   * -
     -
     - 4
     - QUARANTINE
     - W1C
     - 0
     - a node was quarantined
   * -
     -
     - 5
     - RELEASE_DONE
     - W1C
     - 0
     - a node release has completed
   * - 0x014
     - IRQ_ENABLE
     - 5:0
     - ENABLE
     - RW
     - 0
     - ``irq`` is high while any IRQ_STATUS bit with its enable set is 1
   * - 0x020
     - SNP_TIMEOUT
     - 11:0
     - CYCLES
     - RW
     - 96
     - snoop answer timeout, clamped (see Timeouts and tracker life)
   * - 0x024
     - WDATA_TIMEOUT
     - 11:0
     - CYCLES
     - RW
     - 64
     - write data timeout, clamped (see Timeouts and tracker life)
   * - 0x028
     - COMPACK_TIMEOUT
     - 11:0
     - CYCLES
     - RW
     - 64
     - CompAck timeout, clamped (see Timeouts and tracker life)
   * - 0x02C
     - PULL_TIMEOUT
     - 11:0
     - CYCLES
     - RW
     - 64
     - stashee CompAck timeout, clamped (see Timeouts and tracker life)
   * - 0x030
     - CREDIT_TIMEOUT
     - 11:0
     - CYCLES
     - RW
     - 512
     - unused credit timeout, clamped (see Timeouts and tracker life)
   * - 0x034
     - QUAR_THRESHOLD
     - 7:0
     - COUNT
     - RW
     - 8
     - NODE_FAULTS count that quarantines a node; 0 turns it off
   * - 0x038
     - QUAR_STATUS
     - 31:0
     - SLOTS
     - RO
     - 0
     - bit *s* set while slot *s* is quarantined
   * - 0x03C
     - QUAR_RELEASE
     - 4:0
     - SLOT
     - WO
     - \-
     - a write with PSTRB[0] set asks to release slot SLOT (see below)
   * - 0x040
     - LOG_STATUS
     - 5:0
     - COUNT
     - RO
     - 0
     - records in the log, 0 to 32
   * -
     -
     - 8
     - OVERFLOW
     - W1C
     - 0
     - a fault was not logged; clearing it also clears OVERFLOW_COUNT
   * -
     -
     - 31:16
     - OVERFLOW_COUNT
     - RO
     - 0
     - faults not logged, saturating at 0xFFFF
   * - 0x044
     - LOG_POP
     - \-
     - \-
     - WO
     - \-
     - any write removes the oldest record; no effect when empty
   * - 0x050
     - LOG_W0
     - 31:0
     - record word 0
     - RO
     - 0
     - oldest record (layout below), 0 when the log is empty
   * - 0x054
     - LOG_W1
     - 31:0
     - record word 1
     - RO
     - 0
     - as LOG_W0
   * - 0x058
     - LOG_W2
     - 31:0
     - record word 2
     - RO
     - 0
     - as LOG_W0
   * - 0x05C
     - LOG_W3
     - 31:0
     - record word 3
     - RO
     - 0
     - as LOG_W0
   * - 0x060
     - CYCLE
     - 31:0
     - CYCLE
     - RO
     - 0
     - cycle number since reset, wraps at 2\ :sup:`32`
   * - 0x080 + 4c
     - CLASS_COUNT[c]
     - 31:0
     - COUNT
     - RO, any write clears
     - 0
     - faults of class *c* (c = 0 to 31), saturating; classes 0 and 26
       to 31 always read 0
   * - 0x100 + 4s
     - NODE[s]
     - 10:0
     - NID
     - RW
     - 0
     - node ID of slot *s* (s = 0 to 31; 0 to 15 caching, 16 to 31 I/O)
   * -
     -
     - 16
     - VALID
     - RW
     - 0
     - the slot is in use
   * -
     -
     - 17
     - TRUSTED
     - RW
     - 0
     - forwarding snoops and UC on shared reads are allowed
   * - 0x180 + 4s
     - NODE_FAULTS[s]
     - 15:0
     - COUNT
     - RO, any write clears
     - 0
     - counted faults of slot *s*, saturating at 0xFFFF; also cleared when
       a release of the slot completes

Software rules:

* Program the node table before traffic. Valid slots must have distinct
  NIDs. When two valid slots share a NID, the lower slot number matches. NID
  and VALID may change only while the slot is invalid or quarantined.
  TRUSTED may change at any time.
* Release. Write QUAR_RELEASE with the slot number after the node has been
  reset. The request is ignored when the slot is not quarantined or already
  waiting. Requests wait and are served in round-robin slot order, starting
  after the slot swept last, and one sweep runs at a time. An I/O
  slot has no filter state, so its release completes at once without a
  sweep. RELEASE_BUSY reads 1 until no release is waiting or running. Each
  completed release clears the slot's QUAR_STATUS bit and NODE_FAULTS and
  sets IRQ_STATUS.RELEASE_DONE.
* Drain the log by reading LOG_W0 to LOG_W3 and then writing LOG_POP while
  LOG_STATUS.COUNT is nonzero.

Syndrome log record
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 10 18 62

   * - word
     - bits
     - field
     - meaning
   * - W0
     - 4:0
     - CLASS
     - fault class code
   * -
     - 6:5
     - reserved
     - 0
   * -
     - 7
     - TRK_VALID
     - the fault belongs to an active tracker entry
   * -
     - 14:8
     - TRK
     - that entry's index (its DBID), 0 when TRK_VALID is 0
   * -
     - 21:15
     - OPCODE
     - the opcode of the flit that shows the fault, else the request opcode
       of the entry when TRK_VALID, else 0
   * -
     - 31:22
     - LINE_HI
     - PA[47:38]
   * - W1
     - 11:0
     - TXNID
     - the TxnID of the flit that shows the fault, else the requester's
       TxnID of the entry when TRK_VALID, else 0
   * -
     - 22:12
     - SRC_NID
     - the source node of the fault, no meaning when SRC_VALID is 0
   * -
     - 23
     - SRC_VALID
     - the fault has a source node (0 for the AXI faults)
   * -
     - 31:24
     - REPEAT
     - the number of further faults merged into this record, saturating at
       255 (see Logging)
   * - W2
     - 31:0
     - LINE_LO
     - PA[37:6]
   * - W3
     - 31:0
     - CYCLE
     - CYCLE register value when the record was written

The address is the line of the flit for REQ faults, the line of the entry
when TRK_VALID is 1, and the swept line for the OWNER_LOST of a release
sweep, which names no entry. It is 0 when none of these applies.

A record names a tracker entry (TRK_VALID 1) in these cases.

* Timeouts, the OWNER_LOST of a lookup and the faults the tracker finds on
  an entry's own state name that entry.
* A CompAck fault names the entry its TxnID gives, when that entry is
  active.
* A fault of a snoop answer (RSP lane or snoop data) names the entry whose
  live snoop its TxnID gives, when its source was sent that snoop. An answer
  from a node that was not snooped names no entry, even when its TxnID is an
  active entry's index.
* AXI faults name the entry of the access.
* REQ faults and faults of write data beats name no entry. A write beat's
  TxnID is the entry's DBID, so the record's TXNID already gives it.
* WRONG_LANE, UNKNOWN_SRC and QUARANTINED records of RSP and DAT flits may
  or may not name the entry their TxnID gives.

Performance measurement
-----------------------

The targets are fixed here before any measurement and are never changed to
match a result. A figure reported for them names the make target and test
that measured it.

Unloaded latency
~~~~~~~~~~~~~~~~

Latency is the number of cycles from the cycle a REQ flit is valid at
``s_req`` (cycle *r*) to the first cycle ``m_axi_arvalid`` is 1 for its line
(cycle *a*), that is *a* - *r*. It is measured on an idle slice: no entry
active for 100 cycles, every output credit held, no posted write, and
``m_axi_arready`` high. The request is a ReadShared (and, separately, a
ReadNoSnp) to a line absent from the filter. The target is at most 6
cycles. The pipeline plans 5 (the flit is captured in L0 at *r*, the AR is
registered in L5). The test is lat_unloaded under ``make test``.

Throughput workload
~~~~~~~~~~~~~~~~~~~

The data-output target is 0.9 DAT-out beats a cycle (90% of one line per two
cycles), with this workload (test tput_mixed under ``make test``):

* Requesters. 16 caching requester models on slots 0 to 15, all trusted,
  each keeping up to six requests outstanding (96 in all) and issuing a new
  one whenever it has fewer. About 75 requests are in flight at the target,
  so 96 keeps the slice busy without running out of trackers, which would
  turn about every new request into a retry. A retried
  request is sent again with its credit when the PCrdGrant arrives.
* Mix, by count of requests issued: ReadShared 30%, ReadClean 10%, ReadUnique
  10%, ReadOnce 10% (reads 60%); CleanShared 25%, CleanInvalid 10%,
  CleanSharedPersist 5% (CMOs 40%). Each request draws its opcode
  independently.
* Addresses. Lines of this slice whose set index has PA[20:18] = 0 (512
  sets, spread over all eight banks), with 96 tags per set: 49,152 lines,
  eight times the 6,144 filter entries of those sets. A read picks a line
  uniformly. A CMO picks, with probability 0.9, a line held by another
  model (a model drawn uniformly among those holding lines, then one of its
  lines), else a uniform line, so a CMO finds about one holder.
* Caches. Each model holds up to 384 lines of this slice (SC or UC, never
  dirty) with random replacement, and drops clean lines silently, with no
  Evict and no copy-back. Stale presence bits therefore fill the filter,
  and allocating misses cause back-invalidations.
* Model timing. A snoop is answered 8 cycles after it arrives, with the
  allowed answer for the model's state. A trusted owner forwards when asked.
  CompAck goes 2 cycles after the last data beat.
* Interconnect. No added latency. It returns every output credit of the
  slice in the cycle after the flit, and sends a model's REQ flit as soon as
  a REQ credit is free, round robin over the models.
* Memory. ARREADY, AWREADY and WREADY always 1. The first R beat comes 40
  cycles after the AR handshake and beats follow back to back, one a cycle
  on the R channel, in AR order. B comes 40 cycles after WLAST.
* Warm-up and window. The first 40,000 cycles after the first REQ credit are
  warm-up (long enough to fill the filter). The next 40,000 cycles are the
  window.
* Figure. DAT-out beats a cycle = the number of window cycles with
  ``m_dat_flitv`` = 1, divided by 40,000. Data that an owner forwards goes
  from owner to requester and is not counted.
* Also reported from the same window, each per cycle: requests accepted,
  RetryAcks, back-invalidation snoops (SnpCleanInvalid for a line with no
  CleanInvalid outstanding), and the flits on RSP in, SNP out and RSP out. A
  channel above 0.9 is named as the limit.

Fault workload
~~~~~~~~~~~~~~

The containment targets use the same workload with four of the models
(slots 12 to 15) untrusted and faulty (test flt_mixed_1pct under ``make
test``). Models 0 to 11 keep the workload of tput_mixed. Each request,
CompAck and snoop answer that a faulty model sends is malformed with
probability 7%, with the kind drawn evenly from those that fit the message:

* a request carries a bad attribute combination or reserved stash valid
  bits;
* a CompAck is sent twice, or a response to a transaction not outstanding
  is sent beside it;
* a snoop answer makes a dirty claim the filter contradicts, or sets
  DataPull in an answer to a non-stash snoop.

A dirty claim fits only an answer from a node that holds the line in SC and
cannot be its owner, and a DataPull only an answer without data, so a snoop
answer with data is never malformed. Silence on a snoop is drawn apart, for
one snoop in 10,000, because a silent model is quarantined and sends nothing
until its release sweep has ended. The test also makes one model go silent
early in the window, so that a release sweep runs inside it. QUAR_THRESHOLD
is 0, so a faulty model is quarantined only when it goes silent. The test
then resets it and releases it over APB, and it reads the log while the
traffic runs, as software would.

The malformed share is measured over the window. Every flit valid at REQ
in, at both RSP lanes and at DAT in counts. Every malformed message counts
once, in the cycle its last flit is valid at the port or its snoop timer
expires. A flit refused as QUARANTINED counts as a flit but not as
malformed, because that class records the state of its source and not a
fault of the message. The test fails when fewer than 1% of the flits are
malformed. It also checks that every fault is logged within 64 cycles,
that every entry's life is within 4,096 cycles, and that the DAT-out beats
to models 0 to 11 are at least 90% of what the same models get in
tput_mixed.
