====================================
Gromwell-L2 interface specification
====================================

Gromwell-L2 (module ``gw_l2``) is a 2 MiB, 16-way inclusive L2 cache shared by
eight cores. It keeps a MESI directory for the cores' L1 caches in its tags,
performs the cores' atomic operations in its banks, fetches and writes lines
through two AXI4 memory masters, lets an I/O master read and write coherently
through an AXI4 slave, and is configured through APB. This document specifies
everything you can see at those ports. You should be able to build a reference
model and a testbench from it alone. Types and constants named here come from
the package ``gw_pkg``.

Physical addresses are 40 bits and lines are 64 bytes. A line address is
PA[39:6] (``line_addr_t``, 34 bits). The four banks are selected by PA[7:6],
the set within a bank by PA[16:8], and the tag is PA[39:17]. Banks 0 and 1
use memory port 0, banks 2 and 3 use memory port 1. A bank has ``SETS`` sets
of 16 ways. ``SETS`` is a parameter of ``gw_l2`` with a default of 512 (the
full 2 MiB) and must be a power of two from 4 to 512. With fewer sets the set
index is the low bits of PA[16:8] and the tag grows to match.

The whole block runs on one clock. Nothing in this document depends on a
particular latency unless a number is given.


Ports
=====

Clock, reset and interrupt
--------------------------

========== ========= ===== ==================================================
Port       Direction Width Description
========== ========= ===== ==================================================
i_clk      in        1     Clock. Every port is sampled on its rising edge.
i_rst_n    in        1     Synchronous reset, active low.
o_irq      out       1     Interrupt, level, asserted while any enabled bit
                           of IRQ_STATUS is set.
========== ========= ===== ==================================================

Core ports
----------

Each of the eight cores has five channels. Every channel signal is a packed
array with one element per core, and element ``c`` belongs to core ``c``.
Each channel is a valid signal and a message, with a credit signal in the
other direction. There is no ready signal, and a message is taken in every
cycle in which its valid is high.

============== ========= ======================== ==================================
Port           Direction Type                     Description
============== ========= ======================== ==================================
i_req_valid    in        logic [7:0]              Request message valid
i_req          in        req_msg_t [7:0]          Request message
o_req_credit   out       logic [7:0]              One request credit per pulse
i_wb_valid     in        logic [7:0]              Writeback beat valid
i_wb           in        wb_msg_t [7:0]           Writeback beat
o_wb_credit    out       logic [7:0]              One writeback credit per pulse
i_rspup_valid  in        logic [7:0]              Response (core to L2) beat valid
i_rspup        in        rspup_msg_t [7:0]        Response (core to L2) beat
o_rspup_credit out       logic [7:0]              One rsp up credit per pulse
o_fwd_valid    out       logic [7:0]              Snoop message valid
o_fwd          out       fwd_msg_t [7:0]          Snoop message
i_fwd_credit   in        logic [7:0]              One snoop credit per pulse
o_rspdn_valid  out       logic [7:0]              Response (L2 to core) beat valid
o_rspdn        out       rspdn_msg_t [7:0]        Response (L2 to core) beat
i_rspdn_credit in        logic [7:0]              One rsp down credit per pulse
============== ========= ======================== ==================================

AXI4 memory masters
-------------------

The two memory masters are packed arrays of two elements. Element 0 carries
the lines of banks 0 and 1 (PA[7] = 0) and element 1 those of banks 2 and 3.
Signals not listed (AxLOCK, AxQOS, AxREGION, user signals) are absent and
must be taken as zero.

============== ========= ===== ================================================
Port           Direction Width Description
============== ========= ===== ================================================
o_mem_awvalid  out       1     Write address valid
i_mem_awready  in        1     Write address ready
o_mem_awid     out       6     Write id
o_mem_awaddr   out       40    Write address, line aligned
o_mem_awlen    out       8     Always 1 (two beats)
o_mem_awsize   out       3     Always 5 (32 bytes)
o_mem_awburst  out       2     Always INCR
o_mem_awcache  out       4     Always 4'b0011
o_mem_awprot   out       3     Always 0
o_mem_wvalid   out       1     Write data valid
i_mem_wready   in        1     Write data ready
o_mem_wdata    out       256   Write data
o_mem_wstrb    out       32    Always all ones
o_mem_wlast    out       1     High on the second beat
i_mem_bvalid   in        1     Write response valid
o_mem_bready   out       1     Always high once initialization has ended
i_mem_bid      in        6     Write response id
i_mem_bresp    in        2     Write response
o_mem_arvalid  out       1     Read address valid
i_mem_arready  in        1     Read address ready
o_mem_arid     out       6     Read id
o_mem_araddr   out       40    Read address, line aligned
o_mem_arlen    out       8     Always 1 (two beats)
o_mem_arsize   out       3     Always 5 (32 bytes)
o_mem_arburst  out       2     Always INCR
o_mem_arcache  out       4     Always 4'b0011
o_mem_arprot   out       3     Always 0
i_mem_rvalid   in        1     Read data valid
o_mem_rready   out       1     Read data ready
i_mem_rid      in        6     Read id
i_mem_rdata    in        256   Read data
i_mem_rresp    in        2     Read response
i_mem_rlast    in        1     Last read beat
============== ========= ===== ================================================

AXI4 I/O slave
--------------

The I/O slave has 128-bit data and 8-bit ids. AxREGION, AxQOS, ARUSER and
the W, B and R user signals are absent. AWUSER carries the stash request
described under the I/O port.

============== ========= ===== ================================================
Port           Direction Width Description
============== ========= ===== ================================================
i_io_awvalid   in        1     Write address valid
o_io_awready   out       1     Write address ready
i_io_awid      in        8     Write id
i_io_awaddr    in        40    Write address
i_io_awlen     in        8     Burst length minus one
i_io_awsize    in        3     Beat size, at most 4 (16 bytes)
i_io_awburst   in        2     Burst type
i_io_awlock    in        1     Exclusive access
i_io_awcache   in        4     Ignored
i_io_awprot    in        3     Ignored
i_io_awuser    in        4     Stash request: bit 3 asks for a stash, bits
                                 [2:0] name the target core
i_io_wvalid    in        1     Write data valid
o_io_wready    out       1     Write data ready
i_io_wdata     in        128   Write data
i_io_wstrb     in        16    Write byte strobes
i_io_wlast     in        1     Last write beat
o_io_bvalid    out       1     Write response valid
i_io_bready    in        1     Write response ready
o_io_bid       out       8     Write response id
o_io_bresp     out       2     Write response
i_io_arvalid   in        1     Read address valid
o_io_arready   out       1     Read address ready
i_io_arid      in        8     Read id
i_io_araddr    in        40    Read address
i_io_arlen     in        8     Burst length minus one
i_io_arsize    in        3     Beat size, at most 4 (16 bytes)
i_io_arburst   in        2     Burst type
i_io_arlock    in        1     Exclusive access
i_io_arcache   in        4     Ignored
i_io_arprot    in        3     Ignored
o_io_rvalid    out       1     Read data valid
i_io_rready    in        1     Read data ready
o_io_rid       out       8     Read id
o_io_rdata     out       128   Read data
o_io_rresp     out       2     Read response
o_io_rlast     out       1     Last read beat
============== ========= ===== ================================================

APB
---

============== ========= ===== ================================================
Port           Direction Width Description
============== ========= ===== ================================================
i_apb_psel     in        1     Select
i_apb_penable  in        1     Enable (access phase)
i_apb_pwrite   in        1     Write
i_apb_paddr    in        12    Byte address
i_apb_pwdata   in        32    Write data
i_apb_pstrb    in        4     Write strobes
i_apb_pprot    in        3     Ignored
o_apb_prdata   out       32    Read data
o_apb_pready   out       1     Ready
o_apb_pslverr  out       1     Error response
============== ========= ===== ================================================


Core messages
=============

Encodings
---------

Every message is a packed struct of ``gw_pkg``, listed below from the most
significant field down. Bit positions are those of the struct as it appears on
the port element.

=========== ==== ============ ===== =======================================================
Struct      Bits Field        Width Position and meaning
=========== ==== ============ ===== =======================================================
req_msg_t   40   op           2     [39:38] ``req_op_e``
req_msg_t        addr         34    [37:4] line address
req_msg_t        txn          4     [3:0] core transaction id
wb_msg_t    295  op           1     [294] ``wb_op_e``
wb_msg_t         addr         34    [293:260] line address
wb_msg_t         txn          4     [259:256] core transaction id
wb_msg_t         data         256   [255:0] one beat of the line, or the fields of an
                                    atomic
rspup_msg_t 266  op           3     [265:263] ``rspup_op_e``
rspup_msg_t      l2_txn.bank  2     [262:261] bank of the L2 transaction
rspup_msg_t      l2_txn.entry 5     [260:256] tracker entry of the L2 transaction
rspup_msg_t      data         256   [255:0] one beat, data messages only
fwd_msg_t   43   op           2     [42:41] ``fwd_op_e``
fwd_msg_t        addr         34    [40:7] line address
fwd_msg_t        l2_txn       7     [6:0] L2 transaction id (bank in [6:5], entry in [4:0])
rspdn_msg_t 271  hdr.op       3     [270:268] ``rspdn_op_e``
rspdn_msg_t      hdr.txn      4     [267:264] core transaction id of the request, PutM or
                                    atomic
rspdn_msg_t      hdr.l2_txn   7     [263:257] L2 transaction id (bank, entry)
rspdn_msg_t      hdr.err      1     [256] error flag
rspdn_msg_t      data         256   [255:0] one beat, data messages only
=========== ==== ============ ===== =======================================================

======== ===================================== ===== ==== =======
Channel  Opcode                                Value Data Sent by
======== ===================================== ===== ==== =======
req      REQ_READ_SHARED (ReadShared)          0     no   core
req      REQ_READ_UNIQUE (ReadUnique)          1     no   core
req      REQ_UPGRADE (Upgrade)                 2     no   core
req      REQ_EVICT (Evict)                     3     no   core
wb       WB_PUTM (PutM)                        0     yes  core
wb       WB_ATOMIC (Atomic)                    1     yes  core
rsp up   RSPUP_COMP_ACK (CompAck)              0     no   core
rsp up   RSPUP_SNP_RESP_I (SnpResp_I)          1     no   core
rsp up   RSPUP_SNP_RESP_S (SnpResp_S)          2     no   core
rsp up   RSPUP_SNP_RESP_DATA_I (SnpRespData_I) 3     yes  core
rsp up   RSPUP_SNP_RESP_DATA_S (SnpRespData_S) 4     yes  core
fwd      FWD_SNP_SHARED (SnpShared)            0     no   L2
fwd      FWD_SNP_INV (SnpInv)                  1     no   L2
fwd      FWD_STASH_HINT (StashHint)            2     no   L2
rsp down RSPDN_DATA_S (DataS)                  0     yes  L2
rsp down RSPDN_DATA_E (DataE)                  1     yes  L2
rsp down RSPDN_DATA_M (DataM)                  2     yes  L2
rsp down RSPDN_GRANT_M (GrantM)                3     no   L2
rsp down RSPDN_WB_ACK (WbAck)                  4     no   L2
rsp down RSPDN_ATOMIC_DATA (AtomicData)        5     yes  L2
======== ===================================== ===== ==== =======

Opcode values 5 to 7 on rsp up are never valid. Both values of the wb opcode
are valid. The L2 never sends values 6 and 7 on rsp down or value 3 on fwd.

SnpShared and SnpInv are snoops. StashHint is not. It tells a core that an
I/O master has just written the line and named the core as its stash target
(see the I/O port), so the core may want to fetch it. Its ``l2_txn`` is zero
and means nothing. It is never answered, and the L2 waits for nothing after
sending it.

The L2 transaction id ``l2_txn`` names the bank and the tracker entry that
handle a transaction. A core never interprets it. It copies ``l2_txn`` from a
grant into its CompAck and from a snoop into its snoop response, and the L2
routes those messages by it. The L2 copies the core transaction id ``txn`` of
a request into its grant, that of a PutM into its WbAck and that of an atomic
into its AtomicData. Nothing answers AtomicData, so its ``l2_txn`` is of no
use to the core.

Beats
-----

A message without data takes one cycle. A data message (PutM, SnpRespData_I,
SnpRespData_S, DataS, DataE, DataM, AtomicData) takes exactly two consecutive
cycles with valid high in both. Every header field is identical on both beats.
The first beat carries bytes 0 to 31 of the line and the second bytes 32 to
63, with byte ``n`` of a beat in ``data[8n+7:8n]``. A new message can start in
the cycle after the second beat. On a message without data, ``data`` is
undefined and must be ignored. The error flag is zero on GrantM and WbAck, and
it has the same value on both beats of a data message.

An atomic takes one cycle on the wb channel. Its ``data`` carries the
atomic's fields (see Atomics) instead of line data. A PutM can start in the
cycle after an atomic, and an atomic in the cycle after the second beat of a
PutM.

Credits
-------

Every channel is credit based and the receiver owns the buffer. The sender
starts with zero credits after reset and may send a message only while it
holds a credit. A message uses one credit, whether it has one beat or two.
The receiver returns one credit per pulse of its credit signal, and can
return one credit per cycle per channel.

============ =============== ============================================
Channel      Buffer          Credits returned
============ =============== ============================================
req          8 per core      by the L2 on ``o_req_credit``
wb           4 per core      by the L2 on ``o_wb_credit``
rsp up       4 per core      by the L2 on ``o_rspup_credit``
fwd          set by the core by the core on ``i_fwd_credit``, at least 2
rsp down     set by the core by the core on ``i_rspdn_credit``, at least 2
============ =============== ============================================

The L2 returns no credit until its initialization sweep has ended. It then
returns the full depth of each of its buffers (eight request, four writeback
and four rsp up credit pulses per core), and afterwards one credit for each
message slot it frees. A core returns its own buffer depth on ``i_fwd_credit``
and ``i_rspdn_credit`` at any time after reset, and one credit per message it
has consumed. A core's fwd and rsp down buffers can each be up to 16
messages deep. The L2 counts credit pulses from the first cycle after reset,
including during the sweep, and never sends a message without a credit.

A message that reaches the L2 without a credit is dropped and logged as a
protocol error (cause "no credit"), and no credit is returned for it.

The L2 never withholds rsp up credits. The buffer it returns them for is
drained by the tracker without waiting on any other channel.

An atomic uses one wb credit like a PutM. The L2 returns it once the atomic
has been admitted to its bank and its fields have reached the bank (a
malformed atomic's at its admission), so an atomic that waits in the bank
for its line, its snoops or a refill holds no wb credit.

Atomics
-------

An atomic asks the L2 to read, modify and write one naturally aligned 4-byte
or 8-byte location in the bank of its line, and to return the line as it was
before. It is sent on the wb channel with ``op`` = ``WB_ATOMIC``, ``addr``
the line address and ``txn`` a core transaction id, and carries the fields of
``atomic_t`` in ``data[139:0]``. The core sends ``data[255:140]`` as zero,
and the L2 ignores those bits.

========= ===== ========== =====================================================
Field     Width Position   Meaning
========= ===== ========== =====================================================
op        4     [139:136]  Operation (``atomic_op_e``), in the table below
size      2     [135:134]  log2 of the location's bytes: 2 for 4 bytes
                           (``AT_SIZE_4``), 3 for 8 bytes (``AT_SIZE_8``)
offset    6     [133:128]  Byte offset of the location in the line, a multiple of
                           the size
compare   64    [127:64]   Compare value, CAS only
operand   64    [63:0]     Operand
========= ===== ========== =====================================================

The location is little-endian. Byte ``k`` of the location is byte
``offset + k`` of the line, and byte ``n`` of the line is byte ``n mod 32`` of
beat ``n / 32``, so a location never spans the two beats. At size 4 only bits
[31:0] of operand and compare are used. In the table ``old`` is the location's
value before the operation and ``N`` is 32 or 64 bits, and all arithmetic is
modulo 2^N.

===== ===== ============================================= ==========================
Value Name  New value of the location                     Compared as
===== ===== ============================================= ==========================
0     ADD   old + operand                                 n/a
1     CLR   old AND NOT operand                           n/a
2     EOR   old XOR operand                               n/a
3     SET   old OR operand                                n/a
4     SMAX  the larger of old and operand                 signed, sign in bit N-1
5     SMIN  the smaller of old and operand                signed, sign in bit N-1
6     UMAX  the larger of old and operand                 unsigned
7     UMIN  the smaller of old and operand                unsigned
8     SWAP  operand                                       n/a
9     CAS   operand if old equals compare, otherwise old  all N bits
===== ===== ============================================= ==========================

Only the bytes of the location change. A CAS whose compare does not match
leaves the location as it was, and every other effect of the atomic on the
line and the directory (see Protocol) is the same as for a match. An atomic
with the error flag in its answer changes no data.

The L2 answers every atomic with AtomicData (``RSPDN_ATOMIC_DATA``), two beats
that carry the whole line as it was just before the operation, with ``hdr.txn``
the atomic's ``txn``. The core takes its old value from the location's bytes.
``hdr.err`` is set on both beats when the operation was not performed, and
the data must then be ignored. AtomicData is not a grant. The core installs
nothing from it and sends no CompAck for it.

An atomic is malformed when its op is 10 to 15, its size is 0 or 1, or its
offset is not a multiple of its size. The L2 checks this when the atomic
arrives, logs a protocol error (channel wb, opcode 1, cause 3) and answers it
with AtomicData whose error flag is set. Its data must be ignored, and the L2
sends zeros. Nothing else changes. The line is neither snooped nor written,
and the directory and the L2 state of the line stay as they were.


Core rules
==========

Each core has an instruction L1 and a data L1 behind one port, and the L2
keeps one sharer bit per core. The L2 therefore sees a core as one cache
whose state for a line is the stronger of the states of its two L1 caches.
A core's L1 controller must obey the following rules. A core that breaks one
can lose coherence or deadlock the cluster, and the L2 is not required to
detect it.

1. It consumes every rsp down and fwd message without waiting for any credit
   of its own except rsp up credits.
2. It returns at least two fwd credits and two rsp down credits after reset.
3. It has at most one request outstanding per line. A request is outstanding
   from its send until its grant.
4. It uses a core transaction id for at most one outstanding request or PutM
   at a time. The id of an Evict is ignored.
5. It sends no request and no Evict for a line whose PutM is awaiting WbAck,
   and it evicts no line that has a request outstanding.
6. It sends a request only when neither of its L1 caches holds the line with
   the permission it needs. A miss of one L1 on a line held by the other L1
   is resolved inside the core. A core that holds a line in S and needs to
   write it sends Upgrade. It never sends a request for a line it holds in E
   or M.
7. It notifies every eviction, and only when neither L1 keeps the line.
   A clean line (S, or E not written) is notified by Evict on the request
   channel and a modified line (M, or E after a write) by PutM on the
   writeback channel. Evict has no answer. PutM is answered by WbAck.
8. It may change E to M by writing, without telling the L2. It changes no
   other state on its own.
9. It sends exactly one CompAck for every grant (DataS, DataE, DataM, GrantM),
   including a grant with the error flag set, and none for WbAck or
   AtomicData.
10. A grant with the error flag set leaves the core without a copy of the
    line. It installs nothing and treats the line as invalid. GrantM never
    carries the error flag.
11. A snoop acts on both L1 caches, and its answer reflects the core as a
    whole. The answers are given in the table below.
12. A snoop that finds a PutM for the line awaiting WbAck is answered with
    SnpRespData_I carrying the data from the core's writeback buffer. The core
    then holds the line as invalid, and still waits for the WbAck.
13. A SnpInv that finds an Upgrade pending is answered with SnpResp_I. The
    core drops its S copy and must then accept DataM as the grant of its
    Upgrade.
14. A StashHint is consumed at once and its fwd credit returned, like any fwd
    message, and the core never waits on it. The core may answer it only by
    sending ReadShared for the line, and only if neither L1 holds the line,
    it has no request outstanding for the line and no PutM for it awaiting
    WbAck, and it holds a request credit and a free core transaction id.
    Otherwise it drops the hint, and dropping is always allowed. The read is
    an ordinary request under every rule above.
15. It sends an atomic for a line only when it has no request for the line
    outstanding and no PutM for it awaiting WbAck. The atomic is then
    outstanding until its AtomicData arrives, and counts as a request
    outstanding for its line under rules 3, 4 and 5. Its core transaction id
    comes from the same ids as those of requests and PutMs.
16. It may hold the line in any state when it sends the atomic, and an Evict
    of the line may still be on its way. Rule 6 does not apply to an atomic.
    While the atomic is outstanding the core keeps answering snoops for the
    line, including a SnpInv for its own copy, from its state at that moment.

======================= ============================== ================
Core state for the line Answer to SnpShared            Answer to SnpInv
======================= ============================== ================
M, or E after a write   SnpRespData_S or SnpRespData_I SnpRespData_I
E, not written          SnpResp_S or SnpResp_I         SnpResp_I
S                       not sent by the L2             SnpResp_I
I, no PutM pending      SnpResp_I                      SnpResp_I
PutM awaiting WbAck     SnpRespData_I                  SnpRespData_I
======================= ============================== ================

The state after the answer is S for the _S answers and I for the _I
answers. A core answers with data exactly when it holds modified data. The
L2 sends SnpShared only to the core it lists as the owner, so a core in S
never receives one. A snoop can find the line invalid when it has crossed the
core's Evict. An atomic sends SnpInv to every core the directory lists for
its line, and that includes the requester when it is listed. The requester
answers as the table gives for its state, so after an Evict it answers
SnpResp_I and in M it answers SnpRespData_I.

The L2 in turn guarantees the following to each core.

* Every request except Evict gets exactly one grant, every PutM exactly one
  WbAck and every atomic exactly one AtomicData.
* At most one snoop for a given line is outstanding at a core. The L2 sends
  no further snoop for the line until the core has answered. StashHints are
  not counted, and one can reach a core at any time, also between a grant
  and its CompAck.
* No snoop for a line reaches a core between its grant for that line and the
  CompAck it sends for that grant. The line stays busy in the L2 until the
  CompAck arrives. An atomic has no CompAck, and the L2 does not wait for its
  AtomicData to arrive before it lets other work use the line.
* Messages on one channel to one core arrive in the order the L2 sent them.
  There is no order between the fwd and rsp down channels, and none between
  messages from different banks.


Protocol
========

The directory keeps, for every line in the L2, one of three states: I (no
L1 copy), S (one or more sharers, listed in an 8-bit sharer vector) or X (one
owner, in E or M, named in the sharer vector). Each line also has an L2 dirty
bit against memory.

================= ============================= =============================================
Request           Directory when decided        Outcome
================= ============================= =============================================
ReadShared        I                             DataE, directory X at the requester
ReadShared        S                             DataS, requester added
ReadShared        X at another core             SnpShared to the owner, then DataS and both
                                                listed in S, or DataE and X at the requester
                                                if the owner answered _I
ReadUnique        I                             DataM, X at the requester
ReadUnique        S                             SnpInv to every other sharer, then DataM,
                                                X at the requester
Upgrade           S, requester listed           SnpInv to every other sharer, then GrantM,
                                                X at the requester
ReadUnique or     X at another core             SnpInv to the owner, then DataM, X at the
Upgrade                                         requester
Upgrade           requester not listed          handled as ReadUnique
Any read          line absent                   refill from memory, then as for directory I
                                                (DataE for ReadShared, DataM otherwise)
Evict             sender listed                 sender removed, no answer
Evict             sender not listed (stale)     dropped, no answer
PutM              sender is the owner           data written, L2 line dirty, sender removed
                                                (directory I), WbAck
PutM              sender not the owner (stale)  data dropped, WbAck
Atomic            I                             performed, AtomicData
Atomic            S, requester listed or not    SnpInv to every sharer, the requester
                                                included, then performed, AtomicData
Atomic            X at another core             SnpInv to the owner, then performed over any
                                                data it returns, AtomicData
Atomic            X at the requester            SnpInv to the requester, then performed over
                                                any data it returns, AtomicData
Atomic            line absent                   refill from memory into a victim way as for
                                                a read, then performed, AtomicData
Malformed atomic  any, or line absent           AtomicData with the error flag, nothing
                                                changed
================= ============================= =============================================

The directory state named in the table is the one the request finds when it
is decided, after every earlier transaction on the line has ended. An Upgrade
whose sender lost its S copy to a SnpInv of an earlier transaction is
therefore handled as ReadUnique and gets DataM.

After an atomic that is performed, the line is valid and dirty in the L2 with
directory I, whatever the table row. A line that the atomic's refill
installed is tagged with the requester's partition, and a line that was
present keeps its tag. An atomic from a core that the directory lists, as
owner or sharer, is never a protocol error.

Every data grant without the error flag carries the latest value of the
line, which is the value written by the last store in the line's global
order. Snoop data always returns to the L2. The L2 writes it into its line,
marks the line dirty and forwards it to the requester. A grant is sent only
after every snoop response of its transaction is in. The requester's line is busy
from the time its request is decided until its CompAck arrives. A request
from the core that the directory lists as the owner, a response for which no
transaction is waiting, and a message sent without a credit are protocol
errors. The L2 drops the message and logs it, and nothing else changes. A
malformed atomic is the one protocol error that is answered (see Atomics).

An atomic that is performed is a store in the line's global order, and
AtomicData carries the line's value just before that store. AtomicData is
also sent only after every snoop response of the atomic is in. The line is
busy from the atomic's decision until the bank has queued the atomic's work
for its data array, which is before the array has written the new value. A
transaction decided on the line after that point still sees the atomic's
result, because the data array holds every later read or write of the line
back until the atomic's write is done. Another core can therefore receive a
grant that carries the atomic's result before the requester receives its
AtomicData.

When a read misses and the set holds no invalid way in the requester's way
mask, a victim line is evicted first. Every L1 copy of the victim is recalled
with SnpInv, and dirty data (from the L2 line or from a recall answer) is
written to memory. A core can therefore receive SnpInv for a line no other
core has asked for.


Meeting requests
================

The L2 serializes all work on one line. At most one transaction per line is
active at a time, and a message for a busy line waits and is replayed once the
line is free. Every outcome below follows from that rule and the protocol
table. Where the order is free, a testbench must accept either order.

=========================================== ===================================================
Case                                        Outcome
=========================================== ===================================================
Two cores request one line                  The order is free. The first is decided and
                                            completes up to its CompAck before the second is
                                            decided.
Two cores send Upgrade for one line in the  The order is free. The first gets GrantM after
same cycle                                  the other core acknowledges its SnpInv. The
                                            other's Upgrade is then handled as ReadUnique,
                                            with SnpInv to the new owner and then DataM.
Evict crossing a snoop                      The core answers SnpResp_I (rule 11). The Evict,
                                            when decided, is stale and dropped.
PutM crossing a snoop                       The core answers SnpRespData_I from its writeback
                                            buffer (rule 12). The PutM, when decided, is stale
                                            and gets WbAck only. The data reaches the L2
                                            through the snoop answer.
Recall of a line whose owner has an         The core answers the SnpInv with SnpResp_I and
Upgrade pending                             drops its copy (rule 13). The Upgrade waits for
                                            the eviction, finds the line absent and is handled
                                            as ReadUnique (refill, then DataM).
Evict followed at once by a request for     The request finds the Evict done, because a core's
the same line                               requests to one bank are admitted in order and
                                            each waits behind the core's earlier messages for
                                            its line. Requests for other lines can be decided
                                            first.
A request for the victim line of a miss     It waits until the eviction ends and then misses.
A request for the line of a miss            It waits until the miss has ended with its CompAck.
Two misses to one set                       They choose different victims. A miss that finds
                                            every way of its mask busy waits until a way is
                                            released.
A hit on a line just chosen as victim       The hit waits for the eviction and then misses.
I/O write to a line an L1 holds in M        See the I/O port. The write is performed after
                                            the owner's SnpRespData_I, and its bytes are
                                            merged over the owner's data.
I/O access and a core request on one line   Serialized like two core requests. The order is
                                            free.
Atomic overtaking its core's Evict of the   The atomic can be decided first, with the core
line                                        still listed. It sends SnpInv to the core, which
                                            answers SnpResp_I (rule 16). The Evict, when
                                            decided, is stale and dropped.
Atomic crossing a PutM of the line from     The order is free. If the PutM is decided first,
another core                                its data is written and the atomic then finds
                                            directory I. Otherwise the owner answers the
                                            atomic's SnpInv with SnpRespData_I from its
                                            writeback buffer (rule 12), the atomic is
                                            performed over that data, and the PutM, when
                                            decided, is stale and gets WbAck only.
Atomics of two cores on one line in the     The order is free. The second is performed on the
same cycle                                  result of the first, and the AtomicData of the
                                            second carries that result.
Atomic and an I/O access, stash write, Load Serialized like two requests. The order is free.
or maintenance operation on one line        A Load decided first moves the line, and the
                                            atomic is performed in the locked way. An
                                            Invalidate decided after the atomic discards its
                                            result with the line, as it discards any dirty
                                            data.
A request decided right after an atomic on  It is decided once the atomic's work is queued
the same line                               for the data array and gets the line with the
                                            atomic's result, also when it reaches its core
                                            before the atomic's AtomicData.
Maintenance operation and traffic on one    Serialized like two requests, line by line. The
line                                        order is free. A line used after the operation
                                            reached it can be valid or dirty again.
Set and way operation on a way that a       It waits for that transaction and then acts on
transaction holds                           whatever line the way holds.
Way mask written with lines in flight       A miss chooses its victim under the mask current
                                            at its victim choice, so a miss admitted before
                                            the write can use the new mask. Lines outside
                                            the new mask stay valid and keep hitting.
WAY_LOCK written with misses or Loads in    Each victim choice uses the WAY_LOCK current at
flight                                      that choice. A line in a way that becomes locked
                                            stays, and a line in a way that becomes unlocked
                                            stays and can be a victim.
Load and a core request, PutM, Evict, I/O   Serialized like two requests. The order is free.
access or stash write on one line           A PutM decided after the move writes the locked
                                            way, and the data seen is the same in either
                                            order.
Load whose line becomes the victim of       The order is free. Either the Load moves the line
another line's miss                         first and the miss takes another way, or the miss
                                            evicts the line and the Load then reads it from
                                            memory into the locked way.
Load and a miss in one set                  The miss never takes a locked way, and the two
                                            never choose the same way.
Loads of more lines of one set than the     Each later Load displaces an earlier loaded line,
locked ways of the partition's mask         counted in LOCK_REPLACED.
A core request for a line whose prefetch    It waits until the prefetch ends. After the fill
is in flight                                it hits and is a first use. After a refill error
                                            it misses and reads the line itself.
Prefetch for a line that another            The prefetch is dropped when it is admitted.
transaction holds
Prefetch and an I/O access, stash write,    Serialized like two requests. The order is free.
Load or maintenance operation on one line   A prefetch that comes second finds the line
                                            held or present and is dropped.
Prefetch whose partition is at its slot     The prefetch is dropped at the head of its queue,
quota in the bank                           so the prefetches of other partitions behind it
                                            go on.
PF_CTRL written while streams run           See Writes under traffic. Every stream goes on
                                            under the new values from its next event.
Evicts from several sharers of one line     Decided in turn, each removing its sender.
A request sent right after the CompAck for  It waits, if it arrives first, until the CompAck
the same line                               is in. It never sees the earlier transaction
                                            unfinished.
StashHint for a line whose Evict from the   The hint-caused ReadShared follows the Evict on
target is still waiting in the L2           the target's request channel, so the Evict is
                                            decided first and the read finds the target
                                            removed.
StashHint for a line whose PutM from the    The target drops the hint (core rule 14).
target awaits WbAck
StashHint that arrives after its line was   The hint-caused read is decided like any read
written or requested again                  and gets the line's value at that time.
Sources competing for a bank's tracker      Every core keeps two entries in each bank. For the
entries                                     16 shared entries, a source with an admissible
                                            message is granted before any other source is
                                            granted twice, so a core waits at most nine grants
                                            of the bank. An atomic is admissible only while
                                            one of the bank's eight operand slots is free. It
                                            holds its slot until its work in the data array
                                            is done, so it can also wait for another atomic
                                            of the bank to end.
Refill read and writeback of one line       The L2 never has more than one transfer of a line
                                            outstanding on its memory ports. A refill waits
                                            for the write response of any buffered writeback
                                            of its line, and a writeback waits for any older
                                            write of its line.
=========================================== ===================================================


Progress
========

Every request gets exactly one grant, and every tracker entry frees within a
bound. The bound depends on the response times of the environment, counted
in cycles at the ports of the L2, and on the work that was in the bank when
the entry was allocated.

====== ======================================================================
Symbol Longest time
====== ======================================================================
T_S    A snoop on fwd to the last beat of its answer on rsp up
T_F    A message on fwd (a snoop or a StashHint) to the credit pulse that
       returns its fwd credit
T_A    The last beat of a grant on rsp down to its CompAck on rsp up
T_R    The AR handshake of a refill to its last R beat
T_W    The last W beat of a writeback to its B handshake
T_M    ARREADY, AWREADY or WREADY held low while the L2 holds the matching
       valid high
T_C    A message on rsp down to the credit pulse that returns it
T_K    The token term below (0 when every budget is unlimited)
====== ======================================================================

An entry allocated in a bank while A other entries of that bank are live
(counted in the cycle of the allocation, an entry freeing in that cycle
included) frees within

  L = (A + 4) x U cycles of its allocation, where
  U = 8 x P + 2 x T_S + 2 x T_F + T_A + T_R + T_W + 3 x T_M + T_K + 16 x T_C
  and P = ENTRIES + 48 (80 at 32 entries).

P bounds one pass through the lookup pipeline, from ready to result, with
the follow-up rotation and a full data command queue ahead of it. An entry
makes at most eight passes, besides those it repeats while it is held back
by a withheld way or the set reservation. A ReadShared that
takes every refusal in turn makes all eight: a refused hit, a pass woken and
stolen, refusals for a token and for a response slot, the commit, the end of
its snoops, a refused fill and the fill. U bounds the work of one entry once
nothing else holds what it needs, and A is at most 31. The four extra terms
cover newer work that can get ahead of an entry: a reservation holder chosen
before it waited, a miss that takes its line over as a victim, a set and way
operation that withholds its way, and the passes that commit while its wait
is being registered. A Load line operation makes all eight at most: a pass
refused for its set, a pass woken and stolen, two refusals for a token (the
set wait between them gives up its token reservation), a refusal for a
writeback slot, the displacement of a valid locked line, the replay that
moves its line or reads it from memory, and the fill. A Load of an absent
line takes its token at the displacement, so its replay is never refused
one. A prefetch line operation makes at most two passes, its request pass
and its fill, because the end of its victim's recalls takes no pass, as for
a core miss. It is never refused or replayed, because each refusal drops it. A stash line operation of
the I/O port (see the I/O port) makes no more passes than a partial write
miss, because a full-line stash write miss follows that path without its
refill, and its StashHint is sent from its done report without a pass of
its own. An atomic makes no more passes than a ReadUnique of the same case:
one on a hit without L1 copies, two on a hit with copies (the pass that
sends its SnpInvs and the pass at the end of its snoops, which performs it)
and two on a miss (the request pass and the fill), besides the refusals that
a core read can take. It waits for no CompAck. An atomic over a clean line
whose read meets a double-bit error adds the pass that drops the line and
then the passes of a miss, and a malformed atomic makes one pass. Both log an
error, so they lie outside the bound. The bound is argued from these rules
and checked in simulation. It is not proved.

A miss of a partition p with a limited budget can wait for every other
waiting miss of p in all four banks and for the writeback debt of p to be
repaid, so

  T_K = (4 x ENTRIES + D) x ceil(1024 / RATE) for the slowest limited
  partition,

where D is the debt of p in lines at the allocation plus the writebacks
charged to p during the entry's life. Writebacks are charged to the
partition of their line, so the evictions of other partitions can raise D.
The design does not limit them, and T_K is a bound only where the
environment limits them.

Waiting entries are served in age order. The response slots of each core,
the writeback slots and the token stock of each partition have one
reservation each, given to the oldest waiting entry, and no newer pass takes
that resource while the holder waits. Response slot holders of different
cores are ordered by the time each became a holder, and a free line goes to
the first of them whose core can take it. The sixteen lines of a bank's
response buffer are shared, so two cores at eight lines each hold back the
responses of every other core in that bank until their lines leave. That
wait is covered by T_C.

A set and way operation that finds its way held by a transaction waits for
it. From two cycles after that wait starts until the operation frees, the
way is never chosen as a victim and every request pass that would use the
way is replayed, unless its entry already holds a claim. The operation therefore
commits within 6 x 35 x U cycles of the start of its wait (six times the
bound L at A = 31), and frees within L + 6 x 35 x U cycles of its
allocation. The six covers the transaction that holds the way and at most
five passes that were between issue and commit when the wait began. An entry
held back by the operation is counted in its own bound as one of the four
extra terms.

A miss that finds every way of its partition's mask in its set claimed waits
on the set. The oldest such miss of a bank holds the bank's set reservation.
From two cycles after it takes the reservation until it commits or is
refused for anything but its set, a token or a writeback slot, the
reservation holds back every entry that was allocated after the holder and
holds no claim. A miss of such an entry in that set is refused a victim and
waits on the set. A request pass of such an entry that would claim a way of
the set (a hit that is granted data or GrantM, that snoops, or that writes a
PutM or I/O data, and a maintenance operation by address that hits) goes
ahead until N = 2 such claims have been taken in the set since the holder
took the reservation, and is replayed after that. A request pass that claims
no way (an Evict, a stale PutM) is never held back, and neither are a set
and way operation and the entries older than the holder. A miss gives up its
token reservation when it waits on its set.

The reservation holder therefore waits only for the claims held when it
took the reservation, for the claims of entries older than it, and for at
most N + 4 claims of newer entries (the N counted, and up to four more
passes that checked the count before it reached N). Each such claim ends
within 7 x 35 x U cycles (a set and way operation included), an older entry
takes at most one claim in its life, and each older miss that waits on a set
adds a wait of its own. An entry that is live while any miss of its bank
waits on its set therefore frees within

  L + (A + 1) x (N + 6) x 7 x 35 x U cycles of its allocation.

The bound assumes the following:

* The cores obey the core rules and the memory returns every response.
* No configuration register is written during the entry's life. PF_CTRLp
  is the exception, because it reaches no bank.
* No error is logged during the entry's life, and TRK_TIMEOUT is 0 or at
  least L.

The testbench can check the bound in simulation. The tracker then asserts,
in every cycle and for every live entry, that the number of cycles since
its allocation is below its bound (L, plus 6 x 35 x U for a set and way
operation and (A + 1) x (N + 6) x 7 x 35 x U for an entry live beside a
miss that waits on its set). It is off by default and is enabled by the
plusarg ``+GW_TRK_BOUND`` together with ``+GW_T_SNP=``, ``+GW_T_FWD=``,
``+GW_T_ACK=``, ``+GW_T_RD=``, ``+GW_T_WR=``, ``+GW_T_READY=``,
``+GW_T_CREDIT=`` and ``+GW_T_TOKEN=``, which give T_S, T_F, T_A, T_R, T_W,
T_M, T_C and T_K in cycles. A missing time with ``+GW_TRK_BOUND`` ends the
run with a fatal error. The testbench must not enable the check in a test
that breaks the other assumptions.


Memory ports
============

Each memory master sends only whole-line transfers with the fixed attribute
values shown in the port table. Read ids are ``{bank bit, tracker entry}``
(PA[6] of the line, then the 5-bit entry) and write ids are ``{bank bit, 0,
writeback slot}``. Read and write ids are independent. No two reads with the
same id are outstanding on a port, and the same holds for writes, so memory
may return responses in any order across ids. The L2 keeps RREADY high once
reset has ended and BREADY high once initialization has ended. It sends the
write data of a transfer in the order of the write addresses and never
before its address.

A line is never read and written at the same time, and never written twice
at the same time, as stated under meeting requests. A memory model can assert
this.

RRESP of SLVERR or DECERR on either beat is a memory read error, and BRESP of
SLVERR or DECERR is a memory write error. The outcomes are given under errors.


I/O port
========

The I/O slave gives an I/O master coherent access to the cached address
space. Its accesses use the shared tracker entries and the partition that the
IO_PART register assigns to the port.

Bursts and responses
--------------------

The port accepts up to 16 read bursts and 16 write bursts that have not been
answered. Beyond that it holds ARREADY or AWREADY low. Every burst is split at
64-byte boundaries into line operations, and each line operation is atomic
with respect to every other access to that line.

================================ ==============================================
Access                           Behaviour
================================ ==============================================
INCR or WRAP burst               split into line operations and performed
FIXED burst                      not performed. A read returns AxLEN + 1 beats
                                 with SLVERR, a write takes all its beats and is
                                 answered SLVERR.
Exclusive access (AxLOCK = 1)    performed as a normal access and answered OKAY.
                                 By the AXI rules the master sees the exclusive
                                 as failed.
Narrow beat (AxSIZE below 4)     supported, with data on the AXI byte lanes
AxCACHE, AxPROT                  ignored. Every access is coherent.
================================ ==============================================

A burst that breaks the AXI4 rules (AxSIZE above 4, a WRAP length other than
2, 4, 8 or 16, an INCR burst crossing 4 KiB) has an undefined result.

The port takes write data only for a burst whose address it has accepted, so
WREADY stays low until the AW handshake of the burst that the next beat
belongs to. A write strobe outside the byte lanes of its beat's address and
size is ignored. A WRAP burst that wraps over more than one line and starts
inside a line touches that line twice, as two line operations.

Line operations
---------------

A read line operation returns the line's current value. If an L1 holds the
line in E or M, the L2 sends SnpShared to it first and takes any modified data
into the L2 line, which becomes dirty. A read that misses is served from
memory without allocating. A read miss counts as a miss of the I/O partition
and needs a memory token of it.

A write line operation whose strobes cover all 64 bytes of the line is a
full-line write. It invalidates every L1 copy with SnpInv and discards any
data they return. If the line is in the L2 it is overwritten and marked
dirty with directory I. Otherwise the line goes to memory through the
writeback buffer and is not allocated, unless it is a stash write (see
Stashing). Such a write miss needs a memory token
of the I/O partition, as a read miss does, but reads nothing and is not
counted as a miss.

Any other write line operation is a partial write. It takes every L1 copy
back with SnpInv and merges its bytes over the result (the L1 owner's data
if one answered with data, otherwise the L2 line). On a miss the line is
first refilled and allocated in a way of the I/O partition's way mask. The
line is left dirty with directory I. The merge writes the whole line and
computes new check bits.

When the merge is over the L2 line, a 64-bit word of it can read with a
double-bit error. A word whose eight bytes the write all replaces is written
normally and reads clean from then on. For any other such word the outcome
depends on the line's state before the write:

* Clean: the write is not performed and is answered SLVERR. The L2 drops the
  line without writing it back, so memory keeps its copy, which holds the
  line's value, and later reads get that copy. L1 copies stay invalidated.
* Dirty: the write is performed and answered OKAY. The word keeps
  uncorrectable check bits and the line stays dirty, so later reads of the
  line still see the error until it is evicted (see errors).

In both cases the read of the word logs DATA_UNCORR with the line address.
A merge over an L1 owner's data or a refill meets no such word.

Stashing
--------

A write burst can ask for its lines to be stashed in one core's L1. AWUSER
bit 3 asks for it and AWUSER[2:0] names the target core, both taken with the
AW handshake. The request applies to a line operation only when the target's
bit is set in the value of STASH_CTRL that the port takes for the line
operation as it queues it for its bank, once the beat that ends the line
has been accepted (see Writes under traffic for when a write of STASH_CTRL
reaches that value). Such a line operation is a stash line operation. Any other write, including one
with AWUSER bit 3 set for a disabled target, is performed exactly as
described above and sends no hint.

A stash line operation is performed as the write of its kind, with one
difference. A full-line stash write that misses allocates the line in a way
of the I/O partition's way mask instead of sending it to memory. A victim
is chosen, its L1 copies are recalled and dirty data is written back as for
any miss, and the write spends one memory token of the I/O partition and
waits for it as a miss does. The line's data is written into the way
without a memory read, and the line is left dirty with directory I, tagged
with the I/O partition. It is not counted in MISS_COUNT. A partial stash
write is performed exactly as a partial write, refill and all.

Once a stash line operation has been performed, the L2 offers a StashHint
for its line to the target core. Each bank holds at most one hint for each
core, beside its snoops and apart from them, so hints never take the place
of a snoop. A hint that finds its bank's hint for that core still unsent is
dropped and counted in STASH_DROPPED, otherwise it is counted in
STASH_SENT. The L2 sends a core's hints only while no snoop for that core
waits in any bank, and each uses one fwd credit. A line operation whose
done report carries the error flag (one that was not performed, or a
partial write that met a refill error) sends no hint, while the other line
operations of its burst still do. A partial stash write over a dirty line
that keeps an uncorrectable word is performed and answered OKAY, so it
sends one. The write response never waits for a hint.

A hint only invites the core to read the line (core rule 14). The line
reaches the core through the core's own ReadShared, which usually hits in
the L2 and gets DataE when no other core holds the line. When the line has
changed between the hint and the read, the read gets the newer value.

Ordering
--------

Reads with the same id return their data in the order the bursts were
accepted, and writes with the same id are performed and answered in the order
they were accepted. A write line operation is performed only after every line
operation of earlier writes with the same id. Between different ids, and
between reads and writes, the order is free. Within one burst the line
operations can be performed in any order, and the write response is sent once
all of them are performed. Once the write response is sent, every later access
from any agent sees the written data.

Responses
---------

A read beat carries RRESP SLVERR when its line operation met a memory read
error, a double-bit data error or a miss in a set with a retired way (see
errors), and OKAY otherwise. A write is answered SLVERR when any of its line
operations could not be performed (a FIXED burst, a refill error on a
partial-write miss, a miss in a set with a retired way, a partial write
over a clean line that keeps a word with a double-bit error), and OKAY
otherwise. A line operation that could not
be performed leaves the line unchanged. EXOKAY and DECERR are never sent.


Maintenance
===========

The maintenance engine runs one command at a time, alongside traffic. A
command is one operation over one range.

============ ==================================================================
Operation    Effect on each line in the range
============ ==================================================================
Clean        Dirty data is written to memory and the line stays valid. An L1
             owner is sent SnpShared first, and its modified data is written
             back with the line.
Invalidate   Every L1 copy is recalled with SnpInv, and the line is discarded
             without being written back, including modified L1 data.
Flush        Every L1 copy is recalled with SnpInv, dirty data (from the L1 or
             the L2) is written to memory, and the line is invalidated.
Load         The line is placed in a locked way of partition MNT_CTRL.PART
             (see way locking). Address range only.
============ ==================================================================

============ ==================================================================
Range        Lines covered
============ ==================================================================
Address      Every line from the line holding MNT_ADDR_START to the line
             holding MNT_ADDR_END, inclusive, in increasing order. A line that
             is not in the L2 costs a tag lookup and is otherwise untouched.
Set and way  Ways MNT_WAY_RANGE.FIRST to .LAST of sets MNT_SET_RANGE.FIRST to
             .LAST in every bank selected by MNT_WAY_RANGE.BANKS, acting on
             whatever line each way holds.
Whole cache  Every way of every set of every bank.
============ ==================================================================

The engine issues at most one line operation every MNT_RATE.INTERVAL cycles,
counted between the cycles in which banks take them, and its operations go
through the shared tracker entries like any other work. An address range
sends each line to the bank that PA[7:6] selects. A set and way range is
walked set by set, within a set way by way, and each way is sent to every
selected bank in turn. The engine does not wait for one operation to end
before it issues the next, so operations run in several banks at once.
MNT_STATUS.BUSY is set while a command runs and MNT_COUNT counts its line
operations as the banks take them.

A command completes when every one of its line operations has ended and, for
Clean, Flush and Load, when every writeback that was buffered at the moment its
last line operation ended has received its write response or was dropped
unwritten. A writeback counts as buffered from the cycle its bank decides
the eviction. Those writebacks include every memory write the command caused
and every earlier writeback still buffered for a line it covers, and they
can include writebacks of other lines too. Writebacks buffered after that
moment are not waited for. When the command completes, MNT_STATUS.BUSY is
cleared and MNT_STATUS.DONE and IRQ_STATUS.MNT_DONE are set. After a whole-
cache Flush with no traffic running, memory therefore holds every line that
was dirty, and you can remove power. A memory write error during a command
is logged as usual and does not stop the command.

On a retired way (see errors), a set and way Invalidate or Flush clears the
way and discards its data, and a Clean leaves it retired. A whole-cache
command acts way by way, so it does the same. An Invalidate or Flush whose
own lookup finds a double-bit tag error on a way that is dirty or has an L1
copy retires the way like any other operation and leaves it retired, and a
second one clears it.


Way locking
===========

WAY_LOCK names ways that hold lines for real-time partitions. The same ways
are locked in every set of every bank. A miss never places its line in a
locked way, so a line there stays in the L2 until maintenance or a later Load
removes it. A miss of partition p, an atomic's miss, an I/O partial-write miss
and a full-line stash write that allocates all choose their victim among the
ways of WAY_MASKp that are not locked. A line in a locked way is otherwise an
ordinary line. It hits for every partition and agent, is snooped, written by
PutM, atomics, I/O writes and stash writes, and is dropped by an Evict from
the directory as usual. Its L1 copies are recalled only when maintenance or a
Load displaces it.

You fill locked ways with the Load operation over an address range. Each
line operation of a Load looks its line up in its bank and acts as follows.

====================== ==========================================================
Line found             Effect
====================== ==========================================================
In a locked way        Nothing changes. The line keeps its partition tag.
In a way that is not   The line moves to a locked way of the same set. Its tag,
locked                 L2 state, directory state and sharers move with it, and
                       its data is copied inside the bank. L1 copies stay valid,
                       no snoop is sent and memory sees no transfer of the line.
                       The old way becomes invalid.
Absent                 The line is read from memory into a locked way, clean
                       with no L1 copy. The read spends a memory token of
                       partition PART and waits for one like a miss.
====================== ==========================================================

The locked way is chosen among the ways of WAY_MASK[PART] that are locked,
leaving out retired ways and ways that a transaction holds or withholds. An
invalid way is taken first, and otherwise the pseudo-LRU order decides. A
valid line in the chosen way is displaced first, exactly as a miss evicts
its victim. Its L1 copies are recalled, it is written to memory if it is
dirty in the L2 or modified in an L1, and LOCK_REPLACED counts it. When
every candidate way is held, the Load waits on its set like a miss. A line
that a Load moves or reads is tagged with partition PART, so OCCUPANCY of
its old partition falls by one and OCCUPANCY[PART] rises by one. MISS_COUNT
does not count the memory reads of a Load.

A Load line operation ends without placing its line, which stays where it
was, and sets MNT_STATUS.LOAD_SHORT in these cases:

* the set has no locked way of WAY_MASK[PART] that is not retired;
* a displacement emptied the chosen way, and by the replay that follows it
  the way is no longer locked or no longer in WAY_MASK[PART]. The way is
  left invalid, and a memory token taken for the line is spent;
* the line is absent and the set holds a retired way, where a miss would
  get an error grant;
* the memory read of an absent line fails. MEM_READ is logged with the
  line's address as for any refill, and the locked way is left invalid
  after any displacement that already took place.

LOAD_SHORT therefore means that some line of the range could not be placed
in a way that was locked at its victim choice. A WAY_LOCK write that unlocks
a way after that choice does not undo the placement. A word that a move reads with a single-bit
error is corrected in the copy and counted and logged as a corrected data
error. A word read with a double-bit error stays uncorrectable in the locked
way, as a partial write keeps it, and the move logs DATA_UNCORR with the
line's address.

A Load line operation is admitted with partition PART and counts against
SLOT_QUOTA[PART] in each bank like a core request of that partition. The
maintenance engine may always hold one shared entry in each bank, so a quota
of zero slows a Load and never stops it. Clean, Invalidate and Flush are
admitted outside the quotas as before.

Clean, Invalidate and Flush act on locked ways as on any other, by address,
by set and way and over the whole cache, so a whole-cache Flush before
power-down empties the locked ways too. A way emptied this way stays locked,
and only a Load fills it again. Clearing a WAY_LOCK bit unlocks the way. Its
line stays and becomes an ordinary victim.


Prefetching
===========

The L2 can fetch lines ahead of a core that reads sequentially, so that its
later reads hit. Prefetching is set per partition in PF_CTRLp and is off
after reset. A partition's prefetches use only that partition's ways, shared
tracker entries and memory tokens, and they give way to every other request,
so they never take a guarantee from another partition.

Training
--------

Each bank reports a training event for two kinds of work of a core:

* a demand miss: a ReadShared, ReadUnique or Upgrade of a core that finds
  its line absent and commits its refill (an error grant is no miss);
* a first use: a ReadShared, ReadUnique or Upgrade of a core that finds its
  line present with its prefetched bit set (below) and is granted.

Atomics, I/O operations, maintenance operations and prefetches never train.
A bank reports at most one event per cycle, and the prefetcher keeps a queue
of four events per bank and drops an event that finds its queue full, so
training can lose events.

An event trains only while PF_CTRL.EN of its core's partition (CORE_PART at
the time the prefetcher takes the event) is set, and then runs under that
partition's DEGREE and distance. Each core has two streams of its own. A
stream covers one 4 KiB page (PA[39:12]) and holds the last line index it
has seen in the page, a direction, whether it is confirmed, and the next
line it will ask for. An event at line index i of page G from core c acts
as follows.

* No stream of c covers G: the older stream of c (an unused one first) is
  replaced by an unconfirmed stream of G with last index i.
* An unconfirmed stream covers G: an event at i = last + 1 confirms it
  upwards and an event at i = last - 1 downwards, with last set to i and the
  next line set to i + 1 or i - 1. Any other event sets last to i.
* A confirmed stream covers G: an event at or ahead of last in the stream's
  direction moves last to i. An event behind last leaves the stream as it is,
  and the stream then asks for lines as below.

A stream that is confirmed after the event then asks for lines from its next
line onwards in its direction, at most DEGREE of them, only lines no further
than the distance in use (below) from last, and never past either end of
the page. The next line moves past every line asked for and never moves
back, so a stream never asks for a line twice. If the next line is not
ahead of last, it first moves to the line after last. Every stream is used
the newest of its core when it takes an event.

Each line asked for goes to the prefetch queue of its bank, four entries per
bank, with the partition of its core as the prefetcher took the event. A line that finds its queue full is
dropped. The lines of one event lie in different banks.

Prefetch line operation
-----------------------

A bank admits the head of its prefetch queue only in a cycle in which no
core, the I/O port or the maintenance engine has an admissible message for
it, into a shared tracker entry, while its partition is below SLOT_QUOTA in
that bank (a prefetch counts against the quota like a core request), while
at least four shared entries stay free after it, and while at most 8 of the
bank's last 16 cycles started a pass through its lookup pipeline. A head
whose partition is at its quota in the bank is dropped, so one partition's
limits never hold back another partition's prefetches. A prefetch therefore
never delays the grant of a source of another partition, and the wait bound
of nine grants (see Meeting requests) is unchanged. Like a core request of
its partition, it can hold the last entry of the partition's quota, so a
core of that partition can wait for it to free.

A prefetch never waits. It is dropped, freeing its entry with nothing
changed, in each of these cases:

* its line is held by another transaction when the prefetch is admitted;
* its line is present in the L2;
* its partition has no memory token of its own in the bank (a token lent
  from the spare pool does not count), or a waiting miss of its partition
  holds the bank's token reservation;
* no way of WAY_MASKp that is not locked can be claimed in its set, or the
  set is reserved for a waiting miss, or its pass would be held back by a
  withheld way;
* no writeback slot is free when its victim needs one, or another entry is
  waiting for one;
* the set holds a retired way.

Otherwise it commits as a miss does. It spends one token of its partition
(so BW_RATE and BW_BURST count prefetches with the partition's misses),
never marks its partition as waiting and never draws on the spare pool. It
chooses its victim among the ways of WAY_MASKp that are not locked, like any
miss, evicts the victim with its recalls and writeback, and reads the line
from memory. The fill installs the line clean, with directory I, tagged with
partition p and with its prefetched bit set, and sends nothing to any core.
It leaves the set's pseudo-LRU order as it was, so a prefetched line that
took its way by that order is the next victim of its set until an access
moves the order. A refill error installs nothing and logs MEM_READ with the
line's address, as for any refill. The memory read of a prefetch is not
counted in MISS_COUNT, and its installed fill is counted in PF_FILLSp.

The prefetched bit of a way is set only by a prefetch fill. A first use clears
it and is counted in PF_USEFULq, where q is the partition tag of the line.
Every other operation that writes the way's state (an eviction, an I/O write,
a stash write, a PutM, an atomic, a maintenance operation, a Load moving the
line) clears it without counting. A line whose bit is set is an ordinary line
for every other purpose: it hits for every partition and agent, and an I/O
read of it leaves the bit set.

Accuracy throttle
-----------------

Each partition has a distance in use, read in PF_CTRLp.CUR_DISTANCE. A write
of PF_CTRLp sets it to DISTANCE. With ADAPT clear it stays there. With ADAPT
set, the partition counts its prefetch fills (PF_FILLS events) and first
uses (PF_USEFUL events) over a window that ends at its 256th fill. At the
end of a window with fewer than 64 first uses the distance in use is halved,
rounding down, to no less than 1, and at the end of a window with at least
192 it is doubled, to no more than DISTANCE. Both counts then restart at
zero, and fills after the 256th in the same cycle count in the next window.
A write of PF_CTRLp also restarts them. The counts run while ADAPT is set,
whatever EN holds.

Registers
---------

================= ============ ======= ================================================
Register          Field        Bits    Description
================= ============ ======= ================================================
PF_CTRLp          EN           [0]     Prefetching on for partition p
PF_CTRLp          ADAPT        [1]     Accuracy throttle on
PF_CTRLp          DEGREE       [6:4]   Lines asked for per event, 1 to 4
PF_CTRLp          DISTANCE     [13:8]  Lines ahead of the last line seen, 1 to 32
PF_CTRLp          CUR_DISTANCE [21:16] RO. Distance in use. Writes are ignored.
PF_FILLSp         COUNT        [31:0]  Lines installed by prefetches of partition p
PF_USEFULp        COUNT        [31:0]  First uses of lines prefetched for partition p
================= ============ ======= ================================================

A write of PF_CTRLp with EN set and DEGREE outside 1 to 4 or DISTANCE
outside 1 to 32 is refused. A write with EN clear is taken as written. The
two counters follow the rules of the correctable error counters: they
count every event, up to four in one cycle, saturate at 0xFFFFFFFF and are
cleared by any write, and events of the cycle of that write are counted
after the clear.


Registers
=========

The register block is an APB slave with 32-bit registers at word-aligned byte
offsets. It inserts no wait states except in the reset case below. PSLVERR is
returned, and nothing changes, for an access to an unmapped or unaligned
offset, a write with PSTRB other than 4'b1111, a write to a read-only
register, and each refused write named in the tables. A read that gets PSLVERR returns zero. Reserved bits read as zero
and ignore writes. The register block works from the first cycle after reset.
A transfer whose setup phase was sampled while ``i_rst_n`` was low completes
with PSLVERR and changes nothing. Its access phase sees ``o_apb_pready`` low
until the first edge that samples ``i_rst_n`` high, so it takes one wait
state, and one more for each later edge in reset.

Access types: RO is read-only, RW is read and write, W1C clears the bits
written as one, WC clears the register on any write, and W1S starts an action
when written with one and reads as zero.

Register map
------------

====== ==================== ====== ============ ===============================
Offset Name                 Access Reset        Description
====== ==================== ====== ============ ===============================
0x000  ID                   RO     0x47570005   Block identifier and version
0x004  CONFIG               RO     see below    Geometry
0x008  INIT_STATUS          RO     0x00000000   Initialization sweep status
0x010  IRQ_STATUS           W1C    0x00000000   Event status
0x014  IRQ_ENABLE           RW     0x00000000   Interrupt enable per status bit
0x020  CORE_PART            RW     0x00000000   Partition of each core
0x024  IO_PART              RW     0x00000000   Partition of the I/O port
0x028  TRK_TIMEOUT          RW     0x00000000   Tracker timeout in cycles
0x02C  STASH_CTRL           RW     0x00000000   Stash targets enabled
0x030  WAY_LOCK             RW     0x00000000   Locked ways
0x100  WAY_MASK0..7         RW     0x0000FFFF   Way mask of partition p at
                                                0x100 + 4p
0x120  SLOT_QUOTA0..7       RW     0x00000010   Shared entries per bank of
                                                partition p at 0x120 + 4p
0x140  BW_RATE0..7          RW     0x80000000   Memory token rate of
                                                partition p at 0x140 + 4p
0x160  BW_BURST0..7         RW     0x00000040   Token bucket size of
                                                partition p at 0x160 + 4p
0x180  PF_CTRL0..7          RW     0x00000000   Prefetch control of
                                                partition p at 0x180 + 4p
0x200  MNT_CTRL             RW     0x00000000   Maintenance command
0x204  MNT_ADDR_START_LO    RW     0x00000000   Start address PA[31:6]
0x208  MNT_ADDR_START_HI    RW     0x00000000   Start address PA[39:32]
0x20C  MNT_ADDR_END_LO      RW     0x00000000   End address PA[31:6]
0x210  MNT_ADDR_END_HI      RW     0x00000000   End address PA[39:32]
0x214  MNT_SET_RANGE        RW     0x00000000   First and last set
0x218  MNT_WAY_RANGE        RW     0x00000000   First and last way, banks
0x21C  MNT_RATE             RW     0x00000001   Cycles between line operations
0x220  MNT_STATUS           RO     0x00000000   Maintenance status
0x224  MNT_COUNT            RO     0x00000000   Line operations of the command
0x300  OCCUPANCY0..7        RO     0x00000000   Lines held by partition p at
                                                0x300 + 4p
0x320  MISS_COUNT0..7       WC     0x00000000   Misses of partition p at
                                                0x320 + 4p
0x340  STASH_SENT           WC     0x00000000   StashHints taken for a core
0x344  STASH_DROPPED        WC     0x00000000   StashHints dropped
0x348  LOCK_REPLACED        WC     0x00000000   Lines displaced from locked ways
0x360  PF_FILLS0..7         WC     0x00000000   Prefetch fills of partition p
                                                at 0x360 + 4p
0x380  PF_USEFUL0..7        WC     0x00000000   First uses of prefetched lines
                                                of partition p at 0x380 + 4p
0x400  ERR_TAG_CORR_COUNT   WC     0x00000000   Corrected tag errors
0x404  ERR_DATA_CORR_COUNT  WC     0x00000000   Corrected data errors
0x408  ERR_DATA_CORR_LO     RO     0x00000000   Logged address PA[31:6]
0x40C  ERR_DATA_CORR_HI     RO     0x00000000   Logged address PA[39:32]
0x410  ERR_DATA_UNCORR_LO   RO     0x00000000   Logged address PA[31:6]
0x414  ERR_DATA_UNCORR_HI   RO     0x00000000   Logged address PA[39:32]
0x418  ERR_TAG_FATAL_LOC    RO     0x00000000   Logged bank, set and way
0x41C  ERR_MEM_READ_LO      RO     0x00000000   Logged address PA[31:6]
0x420  ERR_MEM_READ_HI      RO     0x00000000   Logged address PA[39:32]
0x424  ERR_MEM_WRITE_LO     RO     0x00000000   Logged address PA[31:6]
0x428  ERR_MEM_WRITE_HI     RO     0x00000000   Logged address PA[39:32]
0x42C  ERR_PROTOCOL_INFO    RO     0x00000000   Logged core, channel, opcode,
                                                cause
0x430  ERR_TIMEOUT_INFO     RO     0x00000000   Logged bank and entry
0x434  ERR_TIMEOUT_LO       RO     0x00000000   Logged address PA[31:6]
0x438  ERR_TIMEOUT_HI       RO     0x00000000   Logged address PA[39:32]
0x43C  ERR_OVERFLOW         RO     0x00000000   Events not logged, per status
                                                bit
====== ==================== ====== ============ ===============================

Identification and status
-------------------------

=========== ========= ======= ======================================================
Register    Field     Bits    Description
=========== ========= ======= ======================================================
ID          PART      [31:16] 0x4757
ID          VERSION   [15:0]  0x0005
CONFIG      SETS      [15:0]  Sets per bank (the ``SETS`` parameter, 512 by default,
                              so the reset value is 0x04100200)
CONFIG      WAYS      [23:16] Ways per set, 16
CONFIG      BANKS     [31:24] Banks, 4
INIT_STATUS DONE      [0]     Every bank has finished its initialization sweep
INIT_STATUS BANK_DONE [7:4]   Bank ``b`` has finished its sweep (bit 4 + b)
=========== ========= ======= ======================================================

Interrupts
----------

An event sets its IRQ_STATUS bit whatever IRQ_ENABLE holds. ``o_irq`` is high
while ``IRQ_STATUS & IRQ_ENABLE`` is non-zero, and follows a change of either
register within two cycles. IRQ_ENABLE has the same bit layout and resets to
zero.

==== =============== =====================================================
Bit  Name            Set by
==== =============== =====================================================
0    TAG_CORR        a corrected single-bit tag error
1    TAG_FATAL       a double-bit tag error
2    DATA_CORR       a corrected single-bit data error
3    DATA_UNCORR     a double-bit data error, or PutM data lost to a
                     retired way
4    MEM_READ        a memory read error
5    MEM_WRITE       a memory write error
6    PROTOCOL        a protocol error from a core
7    TRK_TIMEOUT     a tracker entry older than TRK_TIMEOUT
8    MNT_DONE        completion of a maintenance command
==== =============== =====================================================

Error logs
----------

Each log register belongs to one status bit. It captures the event that sets
that bit from zero and then holds its value. Further events of the same kind,
while the bit is set, set the bit of the same number in ERR_OVERFLOW instead.
Clearing the status bit clears its ERR_OVERFLOW bit and arms the log again.
When several events of one kind arrive in one cycle, which of them is logged is
free and ERR_OVERFLOW is set. TAG_CORR and MNT_DONE have no log, so bits 0
and 8 of ERR_OVERFLOW are never set.

A write of one to an IRQ_STATUS bit in the same cycle as an event of that kind
clears the bit first. The event then finds the bit clear, so it is logged and
the bit stays set.

The correctable counters count every event, saturate at 0xFFFFFFFF, and are
cleared by any write. Events that arrive in the cycle of that write are
counted after the clear, so the counter reads their number. Address logs hold a
line address, with PA[31:6] in bits [31:6] of the _LO register (bits [5:0]
read zero) and PA[39:32] in bits [7:0] of the _HI register.

================== ======= ======= ==================================================
Register           Field   Bits    Description
================== ======= ======= ==================================================
ERR_TAG_FATAL_LOC  WAY     [3:0]   Way
ERR_TAG_FATAL_LOC  SET     [24:16] Set
ERR_TAG_FATAL_LOC  BANK    [29:28] Bank
ERR_PROTOCOL_INFO  CORE    [2:0]   Core
ERR_PROTOCOL_INFO  CHANNEL [5:4]   0 req, 1 wb, 2 rsp up
ERR_PROTOCOL_INFO  OPCODE  [10:8]  Opcode of the message (on wb, 0 for PutM and
                                   1 for an atomic)
ERR_PROTOCOL_INFO  CAUSE   [13:12] 0 no credit, 1 no waiting transaction,
                                   2 request from the current owner,
                                   3 malformed atomic
ERR_TIMEOUT_INFO   ENTRY   [4:0]   Tracker entry
ERR_TIMEOUT_INFO   BANK    [9:8]   Bank
================== ======= ======= ==================================================

Partitions
----------

=========== ========= ========= =======================================================
Register    Field     Bits      Description
=========== ========= ========= =======================================================
CORE_PART   COREc     [4c+2:4c] Partition of core ``c`` (bit 4c+3 reserved)
IO_PART     PART      [2:0]     Partition of the I/O port
TRK_TIMEOUT CYCLES    [31:0]    Age in cycles at which a tracker entry is logged as
                                timed out, 0 for off
WAY_MASKp   MASK      [15:0]    Ways in which a miss of partition p may place its line,
                                less the locked ways. A write of zero, or of ways that
                                are all locked, is refused.
WAY_LOCK    LOCK      [15:0]    Locked ways, the same in every set and bank. A write
                                that leaves any partition's WAY_MASK without a way
                                that is not locked is refused.
SLOT_QUOTAp QUOTA     [4:0]     Shared tracker entries that partition p may hold in
                                each bank, 0 to 16. A write above 16 is refused.
BW_RATEp    RATE      [15:0]    Token rate in lines per 1024 cycles
BW_RATEp    UNLIMITED [31]      The partition is not regulated. A write with
                                UNLIMITED and RATE both zero is refused.
BW_BURSTp   BURST     [15:0]    Bucket size in lines. A write of zero is refused.
OCCUPANCYp  COUNT     [31:0]    Valid lines in the L2 tagged with partition p
MISS_COUNTp COUNT     [31:0]    Lines read from memory for requests of partition p,
                                wrapping. Reads of Loads and prefetches are not
                                counted.
=========== ========= ========= =======================================================

Stashing registers
------------------

============= ========= ========= ====================================================
Register      Field     Bits      Description
============= ========= ========= ====================================================
STASH_CTRL    ENABLE    [7:0]     Bit ``c`` lets core ``c`` be named as a stash target
STASH_SENT    COUNT     [31:0]    StashHints taken for their target core
STASH_DROPPED COUNT     [31:0]    StashHints dropped because their bank still held
                                  an unsent hint for the target core
============= ========= ========= ====================================================

LOCK_REPLACED (COUNT, bits [31:0]) counts the lines that Loads displace from
locked ways. It and the two stash counters follow the rules of the correctable error
counters. They count every event, up to four in one cycle, saturate at
0xFFFFFFFF and are cleared by any write, and hints of the cycle of that
write are counted after the clear.

A line is tagged with the partition of the request that installed it, and
keeps that tag until it leaves the L2. OCCUPANCYp counts the lines so tagged
in all four banks. A miss counts once for every line read from memory on
behalf of a core or I/O request, whether it allocates or not, and the refill
of an atomic is such a read.

Each core and the I/O port belong to one partition. A miss places its line
only in the ways of its partition's mask, and a hit can use any way. Each
bank's shared tracker entries (16) are shared among partitions up to their
quotas, beyond the two entries every core has in every bank. The I/O port may
always hold one shared entry in each bank, even when its partition's quota is
zero or used up.

Memory bandwidth is regulated per partition by a token bucket that gains RATE
tokens per 1024 cycles up to BURST tokens. Every refill read spends one
token of the requester's partition, and a miss waits for a token before it
claims a victim. A full-line I/O write miss spends one token of the I/O
partition in the same way and waits for it before it takes a writeback slot,
and a full-line stash write miss spends one like a miss.
Tokens a partition would gain while its bucket is full go
to a shared spare pool, from which partitions with misses waiting draw after
their own tokens run out. A partition has a miss waiting in a bank from the
moment a miss of it finds no token there until a token reaches that bank,
and spare tokens go only to such banks. Writebacks are never held. They
charge their line's partition and can drive its bucket negative, except the
write of a full-line I/O write miss, which has already spent its token and
is not charged again. A partition
with UNLIMITED set neither waits nor charges, and its gain does not go to
the spare pool. A partition switched from UNLIMITED to a rate starts with a
full bucket.

The spare pool holds at most 16 lines. After an idle spell a partition can
take at most BURST + 20 lines beyond its rate and beyond the spare tokens
that the full buckets of other partitions pass to the pool meanwhile.

Maintenance registers
---------------------

================= ========== ======= ====================================================
Register          Field      Bits    Description
================= ========== ======= ====================================================
MNT_CTRL          OP         [2:0]   1 Clean, 2 Invalidate, 3 Flush, 4 Load
MNT_CTRL          RANGE      [5:4]   0 address, 1 set and way, 2 whole cache
MNT_CTRL          PART       [10:8]  Partition of a Load
MNT_CTRL          START      [31]    W1S. Starts the command in OP and RANGE.
MNT_ADDR_START_LO ADDR       [31:6]  PA[31:6] of the first line
MNT_ADDR_START_HI ADDR       [7:0]   PA[39:32] of the first line
MNT_ADDR_END_LO   ADDR       [31:6]  PA[31:6] of the last line
MNT_ADDR_END_HI   ADDR       [7:0]   PA[39:32] of the last line
MNT_SET_RANGE     FIRST      [8:0]   First set
MNT_SET_RANGE     LAST       [24:16] Last set
MNT_WAY_RANGE     FIRST      [3:0]   First way
MNT_WAY_RANGE     LAST       [11:8]  Last way
MNT_WAY_RANGE     BANKS      [19:16] Bank mask, bit 16 + b selects bank b
MNT_RATE          INTERVAL   [15:0]  Minimum cycles between line operations (0 acts as 1)
MNT_STATUS        BUSY       [0]     A command is running
MNT_STATUS        DONE       [1]     The last command has completed. Cleared by START.
MNT_STATUS        LOAD_SHORT [2]     A Load line operation ended without placing its line
                                     in a locked way. Cleared by START.
MNT_COUNT         COUNT      [31:0]  Line operations issued by the running or last
                                     command. Cleared by START.
================= ========== ======= ====================================================

A write to MNT_CTRL with START set is refused while BUSY is set, when OP is
zero or above 4, when OP is Load and RANGE is not address, when RANGE is 3, when an address range ends before it starts, and when a
set and way range has LAST below FIRST, a set at or above ``SETS`` or no bank
selected. A write with START clear only updates OP, RANGE and PART. Writes to the
range registers and MNT_CTRL are refused while BUSY is set. MNT_RATE can be
written at any time and applies from the next line operation.

Writes under traffic
--------------------

A write to CORE_PART, IO_PART, WAY_MASKp, WAY_LOCK, SLOT_QUOTAp or TRK_TIMEOUT takes
effect for work admitted to a bank from the third cycle after the access
phase of the write. Work already admitted keeps the values it was admitted
with, except that a miss or Load chooses its victim under the way mask and
WAY_LOCK current at its victim choice and a new TRK_TIMEOUT applies to every live entry. The table
gives the effect of each register.

==================== ===========================================================
Register             Effect on work in flight
==================== ===========================================================
CORE_PART, IO_PART   Transactions already admitted keep their partition for
                     quota, way mask, tokens and counters. Installed lines keep
                     their partition tag.
WAY_MASKp            Applies to every victim choice from the third cycle
                     after the write, also for a miss admitted before it.
                     Lines outside the new mask stay valid.
WAY_LOCK             Applies to every victim choice from the third cycle
                     after the write, also for a miss or Load admitted
                     before it. Lines in newly locked ways stay and are no
                     longer victims of misses. Lines in newly unlocked ways
                     stay and become ordinary victims.
SLOT_QUOTAp          Applies to admissions from the third cycle after the
                     write. Entries already held above a lowered quota are
                     kept until they are freed.
BW_RATEp, BW_BURSTp  The new rate and burst reach the bucket one cycle after
                     the register takes the write. A bucket above a lowered
                     burst is cut to it. Tokens already handed to a bank are
                     kept.
TRK_TIMEOUT          Applies to every entry from the third cycle after the
                     write, measured from its allocation. Each entry is
                     logged at most once, never before its age reaches the
                     timeout, and no later than 64 cycles after the later of
                     the write and the cycle its age reaches the timeout.
                     While its bank reports other errors in that time, the
                     limit is 256 cycles.
STASH_CTRL           Applies to write line operations that the I/O port queues
                     from the third cycle after the write. A line operation
                     queued earlier keeps the value it was queued with, for
                     both its allocation and its hint.
PF_CTRLp             Applies, with all its fields, to training events that
                     the prefetcher takes from the first cycle after the
                     access phase of the write. Streams keep their state,
                     and prefetches already queued or admitted go on.
IRQ_ENABLE           Applies at once.
==================== ===========================================================


Errors
======

========================== ===================================================== ====================
Event                      Behaviour                                             Status bit and log
========================== ===================================================== ====================
Tag single-bit error       Corrected. The corrected set row is written back with TAG_CORR, count
                           the operation's own update.
Tag double-bit error,      The way is invalidated, and the operation continues   TAG_FATAL, location
clean way with no L1 copy  as if it were empty.
Tag double-bit error,      The way is retired (below).                           TAG_FATAL, location
any other way
Tag double-bit error,      The transaction finishes unaffected, and the way is   TAG_FATAL, location,
way held by a transaction  handled by the two rows above once it ends (below).   when handled
Data single-bit error      Corrected in the data sent, and the line is           DATA_CORR, count,
                           rewritten corrected.                                  address
Data double-bit error      The data is sent with the error flag set (SLVERR on   DATA_UNCORR, address
                           the I/O port) and the line stays in place as it is.
                           A requester core gets no copy (core rule 10) and is
                           removed from the directory. A partial I/O write
                           over the word is described in the I/O port section,
                           and an atomic below.
Memory read error          The requester gets a grant with the error flag set,   MEM_READ, address
                           nothing is installed and the victim's way is left
                           invalid. An I/O read gets SLVERR.
Memory write error         The data is lost. Nothing else changes.               MEM_WRITE, address
Protocol error from a core The message is dropped, except a malformed atomic,    PROTOCOL, info
                           which is answered (see Atomics).
Tracker timeout            Nothing. The transaction continues.                   TRK_TIMEOUT, info
========================== ===================================================== ====================

A grant with the error flag is a data message. Its opcode is the one the
request would have had without the error, and after a memory read error or a
retired way it is DataE for ReadShared and DataM for ReadUnique or Upgrade.
Its data must be ignored. The requester sends CompAck as usual. The L2 removes
the requester from the directory before the transaction ends, so the next
request from that core is handled as a request from a core holding nothing.

A retired way holds a line whose address is lost while the line may be dirty
or held by an L1. The way never hits, is never chosen as a victim, and is
never written back or snooped. Every miss in its set gets an error grant
(SLVERR for an I/O access) with nothing installed. A PutM that finds no line
in that set gets WbAck, its data is dropped, and it is logged as DATA_UNCORR
with its address, because it can be the lost line's data. The way stays
retired until a set and way Invalidate or Flush clears it. L1 copies of the
lost line are not recalled by that, so a TAG_FATAL event must be treated by
software as loss of coherence for the set.

A transaction holds a way from the lookup that decides it until the
transaction ends. The ways held are the way a request hits while it waits for
snoop answers or its CompAck, the victim way of a miss until the fill, the way
of a PutM until its data is written, the way of an I/O line operation until it
is done, the way of an atomic until its work is queued for the data array,
and the way a maintenance operation acts on until it ends. The
transaction keeps its own copy of the line address, so a double-bit error in
the tag of its way changes none of its snoops, grants, writebacks or I/O
responses, and none of them carries the error flag because of it. While the
way is held, other lookups in the set neither hit it nor correct it, and
nothing is logged. After the transaction ends, the first lookup of the set
applies the first two tag rows to the way as it then is, and logs TAG_FATAL.
That lookup is at the latest the one of a request that reaches the L2 16
cycles or more after the transaction's last message at the ports. If the way
is retired, that request is handled as in any set with a retired way. A
maintenance Clean that looks its line up again after its snoops applies the
rows in that lookup. A double-bit error in the tag of a way that holds no
valid line, such as the victim way of a miss before its fill, is overwritten
by the next write of the set and is not logged.

Every lookup writes back the whole set row it read, with its own changes. A
tag error that enters a row after a lookup has read it, and before that
lookup's write, is therefore replaced by the correct tag. The line is kept
with its data, and nothing is logged. Only an error present when a lookup
reads the row is seen.

A dirty victim read with a double-bit data error is written to memory as read
and logged as DATA_UNCORR, because memory cannot hold the error. This also
applies to a dirty line that kept an uncorrectable word through a partial I/O
write or an atomic. Reads from memory after such an eviction see no error.

An atomic reads both beats of its line and writes both back, so it meets the
errors of either beat. Its outcomes are given below, where the atomic's own
word is the 64-bit word that holds its location. A line is clean here when
its L2 dirty bit is clear when the atomic is decided. An atomic performed over
an owner's snoop data or over a refill reads no array data and meets none of
the data errors.

========================== ===================================================== ====================
Event                      Outcome of the atomic                                 Status bit and log
========================== ===================================================== ====================
Memory read error on its   AtomicData with the error flag. Nothing is installed  MEM_READ, address
refill                     and the victim's way is left invalid.
Miss in a set with a       AtomicData with the error flag. Nothing is            none
retired way                installed.
Double-bit error in any    The L2 drops its copy of the line without writing it  DATA_UNCORR, address
word of a clean line       back, refills the line from memory and performs the
                           atomic on that copy. AtomicData carries memory's copy
                           and no error flag, unless the refill fails as above.
Double-bit error in the    Not performed. AtomicData with the error flag. The    DATA_UNCORR, address
atomic's own word, dirty   line keeps its data, stays dirty and keeps its
line                       uncorrectable words.
Double-bit error in        Performed. AtomicData without the error flag. Each    DATA_UNCORR, address
another word, dirty line   such word keeps uncorrectable check bits and the
                           line stays dirty, as after a partial I/O write.
Single-bit error           Corrected in AtomicData and in the line, because      DATA_CORR, count,
                           both beats are written back.                          address
========================== ===================================================== ====================

In every case the L1 copies that the atomic's SnpInvs removed stay removed.
The returned line of a performed atomic can hold words with a double-bit
error, which its flag does not show, so a core must take only its location
from AtomicData.


Reset and initialization
========================

``i_rst_n`` resets the whole block. From the first clock edge that samples it
low, every valid and credit output is low, every ready output of the I/O slave
is low, ``o_apb_pready`` and ``o_irq`` are low, and every transaction in
flight is dropped. A reset in the middle of traffic therefore requires the
cores, the memory and the I/O master to be reset with the L2, and the
testbench must reset its agents and models with it. The registers return to
their reset values.

After ``i_rst_n`` rises, each bank sweeps its tag, state and sharer arrays to
invalid, one set per cycle (``SETS`` cycles). Until every bank has finished,
no port accepts a transfer. No credit is returned to the cores, AWREADY,
WREADY and ARREADY of the I/O slave stay low, and the memory masters send
nothing. INIT_STATUS shows the progress. When the sweep ends, the L2 returns
the initial credits to every core and the I/O slave starts accepting. A core
can send its first message in the cycle after it receives a credit. The APB
port works from the first cycle after reset, so you can configure partitions
during the sweep. The data array is not swept. A line's data is undefined
until the line is filled.

Reset values of the configuration put every core and the I/O port in
partition 0 with all 16 ways, a slot quota of 16, unlimited memory bandwidth,
the tracker timeout off and stashing disabled for every core.


The protocol models
===================

The protocol was model-checked before the bank was written. The message model
was checked in three reduced configurations (one line, a recall between two
agents, and a pool of one entry), and a fourth with stash writes and hints was
added with stashing. The pipeline model covers one set of one bank cycle by
cycle. Both models gain far atomics, in the configurations ``msg_atomic`` and
``pipe_atomic``. What they check, what had to be decided and what they leave
out are described in the document *Gromwell-L2 protocol models*. Every
decision recorded there is part of this specification, except that a PutM
entry frees after its data is written to the array rather than at its decision
(it still never waits for an rsp down credit).
