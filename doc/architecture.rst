========================
Gromwell-L2 architecture
========================

Gromwell-L2 is a 2 MiB, 16-way inclusive L2 cache shared by eight cores.
Four banks, interleaved on line address, each form a complete cache with
their own lookup pipeline, transaction tracker, protocol engine, replacement
logic and data array. Around them sit the core ingress and egress, the memory
interface with two AXI4 masters, the I/O-coherent AXI4 slave, the maintenance
engine and the APB control block. The whole design runs on one clock
(``i_clk``, 480 MHz) with one synchronous active-low reset (``i_rst_n``).

This document describes how the design works inside. What you see at the
ports and registers is specified in *Gromwell-L2 interface specification*,
and where the two differ that document decides.

::

      8 cores: req, wb, rsp up in / fwd, rsp down out     I/O AXI4 slave    APB
             |                                                 |             |
      core ingress and egress  <---------------------------  I/O port     control
      (credit buffers, response buffers)                       |        (registers,
             |                                                 |         counters,
             v                                                 v         error logs)
      +---------+   +---------+   +---------+   +---------+
      | bank 0  |   | bank 1  |   | bank 2  |   | bank 3  |  <--  maintenance engine
      +---------+   +---------+   +---------+   +---------+
           |             |             |             |
      memory interface (refill queues, writeback buffers, bandwidth regulator)
                 |                                 |
         AXI4 master 0 (banks 0, 1)        AXI4 master 1 (banks 2, 3)


Units
=====

========================= ====================================================== =============
Unit                      Modules                                                State
========================= ====================================================== =============
Top level                 ``gw_l2``                                              in the design
Core ingress and egress   ``gw_core_ingress``, ``gw_ingress_core``,              in the design
                          ``gw_core_egress``
Bank                      ``gw_bank``, ``gw_bank_pkg``, ``gw_bank_errors``,      in the design
                          ``gw_atomic_store``
Bank lookup pipeline      ``gw_bank_pipe``, ``gw_pipe_commit``,                  in the design
                          ``gw_pipe_write``, ``gw_tag_ecc``
Transaction tracker       ``gw_tracker``, ``gw_trk_admit``, ``gw_trk_chain``,    in the design
                          ``gw_trk_checks``, ``gw_trk_entry``, ``gw_trk_issue``,
                          ``gw_trk_pkg``, ``gw_trk_snoop``, ``gw_trk_wait``
Protocol engine           ``gw_protocol``                                        in the design
Replacement, partitioning ``gw_repl``                                            in the design
Data array                ``gw_data_array``, ``gw_data_queue``,                  in the design
                          ``gw_data_ecc``, ``gw_data_merge``,
                          ``gw_data_atomic``
Memory interface          ``gw_mem_if``, ``gw_wb_buffer``                        in the design
Bandwidth regulator       ``gw_bw_regulator``                                    in the design
Control block             ``gw_ctrl_regs``, ``gw_ctrl_errors``,                  in the design
                          ``gw_ctrl_counters``
I/O-coherent port         ``gw_io_port``, ``gw_io_rd``, ``gw_io_wr``             in the design
Maintenance engine        ``gw_maint``                                           in the design
Prefetcher                ``gw_prefetch``                                        in the design
Common blocks             ``gw_pkg``, ``gw_ram_pkg``, ``gw_ram_1p``,             in the design
                          ``gw_ram_2p``, ``gw_regfile``, ``gw_fifo``,
                          ``gw_secded_enc``, ``gw_secded_dec``,
                          ``gw_age_arbiter``
========================= ====================================================== =============


Geometry
========

A line is 64 bytes and a line address is PA[39:6]. PA[7:6] selects the
bank, PA[16:8] the set and PA[39:17] is the 23-bit tag, so PA[7] also selects
the memory port. A bank has ``SETS`` sets (512 by default) of 16 ways. Tests
run smaller caches through ``SETS``, and the layout run builds one bank with
64 sets (a 64 KiB data array) and all of its control logic.


Core ingress and egress
=======================

The ingress holds, for every core, a credit buffer per channel (eight
requests, four writeback messages and four rsp up messages). The request
buffer keeps a core's messages to one bank in order but lets a request to an
idle bank pass one to a blocked bank. Every bank sees one candidate per core,
and within a core the request and writeback channels alternate. PutM data
follows its grant into the bank's line buffer, and the beat of an atomic
follows its grant into the bank's operand store (see Far atomics). Rsp up
messages bypass admission and go straight to the tracker of the bank named in
their L2 transaction id, one beat per cycle per bank under round-robin, so
they never wait on requests. Each bank takes them from a two-entry queue, so
that the tracker's ready, which depends on the beat, ends at the queue and the
beats leave from registers.

The egress has, per bank, a response buffer of sixteen lines for data
responses and a queue for responses without data (GrantM, WbAck). A bank
reserves a response slot at its commit stage and writes the two beats as the
data array delivers them. Each bank's buffer is two flop arrays of 16 x 256,
one for each beat, behind the ``gw_regfile`` wrapper. They are read without a
register, and ``o_rspdn``, ``o_fwd`` and their valids are driven straight from
flops. At most eight of a bank's slots may belong to one core, so a core that
returns credits slowly cannot fill the buffer. Beat 0 of a slot is always
written before beat 1. The data array announces beat 1 one cycle before it
writes it (``o_rsp_next_valid`` and ``o_rsp_next_slot``), and the egress
registers the slot and its core from that notice. A slot completed by beat 1
therefore enters egress arbitration in the cycle of the write with no logic
between the write and the arbiter. The reservation of a slot, which comes late
from the commit stage, only selects between two offers that the egress
prepares with and without it. Slots drain out of order by destination. For
each core, one round-robin arbiter over the four banks feeds rsp down and
another feeds fwd, and every message waits for a credit from the core. Snoops
are queued per bank and per core, two for each core, so a core that is slow
to return credits holds no other core's snoops while its queues have room.
A bank has one snoop output register, though, so a third snoop of a bank
for a core whose queue in that bank is full holds the bank's later snoops
for every core until that core returns a credit, which it must do within
T_F.

StashHints come from the I/O port, at most one per bank per cycle, each
with its target core and line. They never enter the snoop queues, so the
snoop path is that of a design without stashing. Each bank has a hint slot
for each core (valid and line). A hint fills its slot when the slot is
empty and is dropped otherwise, and the egress pulses one of two outcome
signals per bank, which the control block counts in STASH_SENT and
STASH_DROPPED. A core's fwd arbiter picks among the banks' snoop queues
round-robin as before, and only when no bank has a snoop for the core does
it pick among their hint slots, round-robin too. A hint then leaves under
the core's fwd credits like a snoop. Nothing in the bank waits for it.

Credits into the L2 are returned only after every bank has finished its
initialization sweep.

Ingress proof
-------------

The checker ``gw_ingress_core_check`` is bound into every ``gw_ingress_core``
in the ingress and top-level testbenches and in ``make formal``. It counts the
credits that the core holds from the core's own port, follows every request
and PutM from its slot to its grant, and counts rsp up messages from their
acceptance to the pop of their last beat. It checks that:

* for each channel, the credits at the core, the messages buffered, the
  credits owed and the credit on the wire add up to the channel's depth
  (8, 4 and 4),
* a message is accepted exactly when the core holds a credit, and never into
  a slot that is still held,
* every grant hands on a held message to the bank of its address, with its
  op, address and transaction unchanged, and the message is no longer held
  afterwards, and
* a writeback slot is released only after its PutM was granted.

``make formal`` proves these properties for one ``gw_ingress_core`` at full
size by k-induction of depth 2 (smtbmc with Bitwuzla, about one minute), so
they hold in every reachable state. The harness gives the core an eight-line
address space and zero data, lets the core send without a credit, and has the
banks take only offered candidates and release only granted writeback slots.
Strengthening invariants in the harness tie the checker's record to the slot
bits, the per-bank order FIFOs and the rsp up queue. A cover run reaches a
full request buffer and a delivery of each channel by cycle 12.

The proof does not cover the PutM data streams or the rsp up routing of
``gw_core_ingress``, which the eight cores share. Delivery is proved as a
safety property, so a message that a bank never grants is not found by it.


Bank
====

Admission
---------

Each bank has one admission arbiter over ten sources, which are the eight
cores, the I/O port and the maintenance engine. It is an age matrix, so a source with an
admissible message is granted before any other source is granted twice, and a
core waits at most nine grants of that bank. It grants at most one message
per cycle, only to a source for which a tracker entry is free, and allocates
the entry in the same cycle, so a message never reaches a bank that cannot
hold it. The partition is sampled here and kept in the entry. The way mask is
read again at the victim choice.

In its own cycle the grant reaches only narrow registers: the CAM stage's copy
of the message, a register of the allocated entry, and the quota counts, each
of which selects between two counts prepared before the grant is known. The
entry itself takes the message from those registers in the next cycle. In
that cycle its outputs and its next state are formed from the new state, so
every reader sees the entry as if it had been loaded in cycle 1, and the age
order is handled in the same way (see the waits below). The admission ports
therefore never reach the state of the 32 entries.

The bank registers the partition map, way masks, slot quotas and tracker
timeout where they enter it, so that the input delay of those ports ends at a
register and never reaches the tracker's quota and timeout logic. A
configuration write therefore reaches admission one cycle after the control
block takes it. When the write applies is given in the interface
specification.

Lookup pipeline
---------------

Every operation on a bank passes through one in-order pipeline. It is the
only reader and writer of the tag, state and sharer arrays and, through the
data command queue, of the data array. It issues at most one operation per
cycle. Tracker follow-ups (snoop completions, fills, victim reads and replays)
have priority over new work, and because follow-ups are bounded by the
tracker, new work is never starved.

The tag, state and sharer arrays have one read and one write port, since every
operation reads its set and writes it back later and the pipeline must issue
every cycle. Each write is a whole set row built from the row as read plus
the operation's changes, and the wrapper ties the macros' write mask high. An
operation that reads a set with an older write still in flight takes the newer
row by bypass.

The pipeline never stalls after issue. An operation that needs data movement
puts a command into the data command queue at its commit stage, with a
response or writeback slot reserved at the same point, and the data array
serves the queue one beat per cycle. Issue pauses only while the queue cannot
take the worst case of the operations already between issue and commit. An
operation that finds a resource missing at its commit stage is returned to
the tracker and waits for it, as described under waits and reservations.

Operations on one line or one way are ordered at the commit stage (cycle 7).
The tracker's busy-way mask for the set is read in cycle 4. A claim reaches
the tracker only from the write stage (cycle 8), so an operation must merge
the claims of the four operations ahead of it when they are for its set. Cycle
4 merges the claim of the operation in the write stage. The claim that the
commit stage makes is merged in the same cycle into the busy-way registers
that carry the operations of cycles 4 to 6 into their next stage, so cycles 5
to 7 read their busy ways from a register. An operation therefore reaches
cycle 7 with every way claimed by the operations ahead of it, including the
victim that the operation one ahead chose in the previous cycle. A hit and a
miss both commit in cycle 7. The miss excludes the claimed ways from its
victim choice. A hit on a claimed way is returned to the tracker and waits
behind the entry that claimed it (see the transaction tracker). A set and way
operation on a claimed way waits on the set instead, and its way is withheld
until it frees. Cycle 4 reads the withheld ways of the set and the set
reservation flags together with the busy-way mask and merges nothing into
them. A miss leaves a withheld way out of its victim choice, and a first pass
that hits a withheld way is replayed, unless it is a set and way operation or
its entry already holds a claimed way.

The write stage takes its tag row ready encoded. Cycle 7 encodes the row as
carried and the tag that a miss installs, and cycle 8 only places that tag in
its way. The write address is registered in cycle 7 as well, one copy for each
array. So are the write stage's commit and claim flags, and the check that
replays a set and way operation when an operation ahead changes its way, which
takes the change of the operation in cycle 7 into the register of the
operation behind it. The commit decision thus reads no register of the write
stage, and the pass result register feeds only the tracker and the refill
read. The bypass into earlier stages takes committed writes alone, because no
operation issues before the initialization sweep ends. The write stage, with
the row write, the bypass registers and the events of a committed pass, is
placed in its own module (``gw_pipe_write``). So is the commit stage
(``gw_pipe_commit``), from the registers that take the decision of cycle 6 to
those that carry the row change into the write stage. It holds the claimed-way
check, the victim choice, the outcome, the data command and the slot and token
claims. ``gw_bank_pipe`` keeps the array reads, the tag correction and the
decision, and connects the two stage modules.

The commit stage drives the writeback slot allocation out of the bank in
the cycle of its decision, so its path to that port is kept short. The claim
of the write stage is held as a way mask register loaded from the commit
decision, the victim choice also gives its way as a one-hot mask in which
every leaf checks the turns of the nodes above it at once, and whether each
way would need a writeback is registered in cycle 6. The victim's need for
a writeback slot is then one AND-OR of two masks.

The pipeline model reads the mask in cycle 4 and merges the write stage's
claim in cycles 4 to 7. Each cycle then sees the same busy ways as in the
RTL.

The plan below is for an unloaded ReadShared hit, counted from the cycle the
core's request is accepted. It puts the first data beat in cycle 14, the
specification's limit, which is what the latency test (``top_latency`` in
``make test``) measures. A response slot starts only once both beats are in
the response buffer, so that the two beats leave on consecutive cycles, and
beat 1 is written a cycle after beat 0. Every stage must close timing at
480 MHz.

===== ===========================================================================
Cycle Work
===== ===========================================================================
0     Request accepted into the core's request buffer
1     Bank admission arbiter grants and allocates the tracker entry
2     Bank input, tracker CAM match and chaining
3     Issue, tag, state and sharer arrays read
4     Array outputs registered, busy-way mask of the set read
5     Tag SECDED correction
6     Way compare, hit and directory decision
7     Claimed-way check, token check and victim choice for a miss, commit
      with its data command and response or writeback slot (each checked
      against the reservation flags registered in cycle 6), tag row of the
      write encoded
8     Set row written, result to the tracker, data array read of beat 0
9     Macro outputs registered
10    Macro output select
11    Data SECDED correction
12    Beat 0 written into the response buffer, beat 1 announced to the egress
13    Beat 1 written, the slot completes and wins egress arbitration
14    First beat on the core's rsp down channel
===== ===========================================================================

Tag errors
----------

Each way's tag entry holds the 23-bit tag and the line's 3-bit partition
under six SECDED check bits. A single-bit error is corrected in cycle 5, and
the corrected row goes back with the operation's own write. A double-bit
error on a way that is clean and has no L1 copy invalidates the way, because
the state and sharer arrays show that nothing is lost. On any other way the
address of a dirty or shared line is gone, so the way is retired. The state
array marks it with valid low and dirty high. A retired way never hits, is
never a victim and is never written back or snooped, and every miss in its set
gets an error grant until a set and way invalidate clears it.

Neither rule applies to a way that a live entry holds, which is a way in the
busy-way mask or, for a follow-up pass, the entry's own way. Its tag is written
back with the check bits of a double-bit error (the two lowest bits flipped
before encoding, as the data array poisons a word), so the error survives every
row write of the set and the bypass into the operations behind it. A fresh
code over the wrong tag would let the way hit for another line once the entry
frees. The entry itself needs no tag, because it carries its request line and
its victim line, and its follow-up passes name the way directly. The first
operation that reads the set after the release applies the rules above. A
way that holds no valid line is encoded without poison, because its tag has
no meaning. This covers a miss's victim way between its commit and its fill,
whose fill installs a fresh tag.

Transaction tracker
-------------------

The tracker has 32 entries per bank. Entries 0 to 15 are reserved, two per
core, and entries 16 to 31 form a shared pool used by cores beyond their
reservation, by the I/O port and by the maintenance engine. A partition may
hold at most its slot quota of shared entries in each bank. The I/O port may
always hold one shared entry per bank, whatever its partition's quota, so a
quota of zero cannot hang I/O. The quota check is registered behind the
bank's configuration register, so a new slot quota applies to admissions from
the third cycle after the access phase of its write.

Every event that acts on entries is first turned into a flag vector with one
bit per entry (a one-hot vector for an event that names one entry, a mask for
one that can act on several). Each entry is a ``gw_trk_entry`` instance, and
its next state is a short priority over its own flags and the shared fields
of the event (the pass result, the snoop response). No entry field is written
through a run-time index, so the logic in front of a field is the same small
priority for every entry, however many events arrive in one cycle.

============== ==================================================================
Module         Contents
============== ==================================================================
gw_tracker     Instances of the modules below, event vectors, result decode,
               protocol error report, stolen heads, the formal one-owner check
gw_trk_admit   Admission arbiter (``gw_age_arbiter`` over ten sources), slot
               quota and I/O counts, entry choice
gw_trk_chain   Line CAM, link decision, relations of a newly registered victim
               line, steal and hand-off vectors, busy-way mask
gw_trk_checks  Simulation assertions (one owner per line, one claim per way,
               entry and life bounds, live results and done reports) and the
               trace names the bank testbench reads, left out of synthesis
gw_trk_entry   One entry, instantiated once per entry
gw_trk_issue   Issue pick, issue register, new-work queue
gw_trk_pkg     Entry types, and the helpers shared by the modules: lowest set
               bit, round-robin pick, one-hot encode and decode, and the state
               or issue of the entry a one-hot vector names
gw_trk_snoop   Rsp up matching, snoop sender, sender of responses without data,
               writeback slot commits
gw_trk_wait    Reservations, wake-ups of waiting entries, the free pick, the
               timeout check
============== ==================================================================

The parameter ``ENTRIES`` (32 by default) sets the entry count of all eight
modules, and ``RESERVED`` (two) the entries reserved per core. The helpers of
``gw_trk_pkg`` work on vectors of ``TRK_ENTRIES`` (32) bits, because a
package function cannot take a module parameter, and a module casts its own
vectors to and from that width. ``gw_tracker`` therefore stops elaboration
when ``ENTRIES`` is larger. The unbounded formal proofs run the tracker at
two, three and four entries with no reserved entries, so every entry is then
in the shared pool. The checks at the shipped size (32 entries, two reserved
per core) are described under Proof at the shipped size.

Entry state
~~~~~~~~~~~

================= ===============================================================
Field             Meaning
================= ===============================================================
valid, phase      Entry in use, and its phase: chained, ready to issue, waiting,
                  snooping, missing, waiting for CompAck, done
pass, wait        Pass to issue next, and the resource a waiting entry watches
                  (token, set, response slot, writeback slot)
request           Source, partition, quota use, operation, line, core
                  transaction id, way of a set and way operation
age               Cycles since allocation
in_chain          The entry is on the list of its line
req_succ          Successor on the request line (valid and entry)
victim            Victim line and partition, writeback slot, victim read and
                  data flags, eviction running, slot commit pending, line held.
                  A full-line I/O write miss keeps its own line and slot here.
vic_succ          Successor on the victim line (valid and entry)
hand              Holder of this entry's line as a victim (valid and entry)
claim             Claimed set and way
follow-up         Waiting for issue, or taken over while queued or in flight
                  (stolen)
snoop             Pending and awaited cores, snoop opcode, recall, data taken,
                  owner kept
data              Refill and PutM beats, refill error, data commands in flight,
                  data error, error grant, response without data pending
timeout seen      The entry has been reported as timed out
================= ===============================================================

Lines and chains
~~~~~~~~~~~~~~~~

At most one entry is active on a line. The other entries of the line wait on a
list behind it, linked through ``req_succ``. An entry with a victim covers two
lines, and the list of its victim line starts at its ``vic_succ``. The last
entry of a list is its tail.

In the cycle after admission the CAM compares the new line with the request
line of every entry that is a tail and with the victim line of every holder
without a successor. The new entry links behind a request tail first, then
behind a victim holder, and becomes the head of its line when neither
matches. A tail that frees and a holder whose victim line is released in the
same cycle are masked out of the match, so the new entry never links behind
a line that is being let go. A new entry whose CAM runs in the cycle in which
its line is registered as a victim becomes a head, and the holder takes it
over in the next cycle as described below. A head goes into the new-work
queue, except a PutM head, which waits as a follow-up for its data. The CAM is
the only address compare that acts in the cycle of its result.

Relations that the free, hand-off and steal paths need are kept as state,
so none of them compares addresses in the cycle that acts on the result:

* A link writes the new entry into the tail's successor field.
* When a pass result registers a victim line, the tracker compares that line
  with the request line of every entry and registers the match vector. In the
  next cycle it acts on it, unless the holder releases its victim line in
  that cycle, in which case the vector is dropped. An uncommitted head of the
  line (one whose request pass has not committed, after any number of
  replays and waits) is taken over as the successor of the victim line,
  together with its own list (a steal). A committed head records the victim
  holder in its ``hand`` field. A holder's eviction end clears every ``hand``
  that names it.
* The entry to free is picked a cycle ahead, among entries whose work is
  done and that owe no timeout report, and frees in the next cycle from that
  register. A done entry stays done, so the pick never goes stale.

When a head frees, its successor goes to the victim holder named by its
``hand`` field (a hand-off), or to the holder whose registration is being
acted on in that cycle when the head is in its match vector, and otherwise
the successor becomes ready to issue. A holder that releases its victim line
in the same cycle takes no hand-off, and the successor becomes ready instead.
The free reads the successor and ``hand`` fields as they are in the cycle of
the free, so a link made in the cycle of the pick is not lost.

When a victim line is released, at the end of its eviction (tag invalidated
and any data in a writeback slot), the successor on the victim line becomes
ready. A successor taken over while queued or in flight carries on instead,
since its pass sees the line free.

Link and free remain one atomic step. The CAM masks its matches with the
registered free vector, so a new entry that matches only the entry freeing in
that cycle becomes the head at once (or links to the victim holder of the
line), and the freeing entry's successor field is never written as it frees.
The CAM results and every release are reported as flag vectors and applied
by the entries in the same cycle.

Issue
~~~~~

The pipeline addresses the tag, state and sharer arrays from the tracker's
issue register, which holds the whole ``issue_t`` of one entry. In every cycle
in which the register is empty or the pipeline takes it, it loads the first
of the following:

#. a follow-up (snoop end, fill, replay, woken wait), chosen round-robin,
#. the head of the new-work queue,
#. a head decided by the CAM in this cycle, straight from the CAM stage.

An entry leaves the follow-up set or the queue when it is loaded into the
register, and from then on the tracker treats it as in flight. The unloaded
timing is unchanged. Admission allocates in cycle 1, the CAM decides the head
in cycle 2 and loads the register at its end, and the pipeline issues in
cycle 3, so an unloaded hit still sends its first beat 14 cycles after the
request is accepted (``top_latency``). The register reloads in the cycle it is
taken, and its pick excludes the entry it holds, so the pipeline can issue in
every cycle and the hit bandwidth (``top_bandwidth``) is kept.

Pass results
~~~~~~~~~~~~

A pass result is decoded into a one-hot vector for its entry and a few flags
of its kind. A commit moves the entry to snooping, missing, waiting for
CompAck or done, records its claim and counts its data command. A miss with a
victim holds the victim line until the eviction ends. A wait result sets the
wait kind, and a set wait checks the way release of the same cycle and the
release flag that the pipeline collected during the pass, so no wake-up is
lost. A relink puts a stolen entry back on its chain and lets any other entry
run again.

Waits, frees and the busy-way mask
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A set wait is woken by every way release in its set. At most one entry frees
per cycle, so at most one way of a set is released per cycle. The release set
is driven from the register of the free pick.

Waits are served through reservations. The bank has eighteen of them: the
response slots of each core (eight), the writeback slots, the token stock of
each partition (eight) and one set, described with the busy-way mask below.
Each is a register that names the entry holding it. Every cycle, the oldest waiting entry whose
resource has no holder becomes its holder. Age is allocation order, kept in an
age matrix over the entries, so the pick is the oldest entry of its own
resource as well. The matrix is written in the cycle after an allocation,
from a register of the allocated entry, and in that cycle every reader of the
matrix takes the entry allocated in the previous cycle as younger than all
others. The order that the readers see is therefore the same as if the matrix
were written at the allocation, and the admission ports reach only the
register, not the matrix's 496 bits. A holder is woken, with no
other entry, while it waits on the resource it holds and that resource is
available. A miss that keeps its token reservation while it waits for a
writeback slot is therefore woken by the slot and never by the token. Its issue carries a flag for
each reservation it holds, copied from the holder registers when the issue
register loads.

The commit stage takes a resource only when it is available and the pass
either holds its reservation or finds the resource free of claims. A
resource is free of claims when it has no holder and no entry waits on it.
The tracker derives these flags from the holder registers and the wait
phases of the entries, and the pipeline registers the ones for its
operation in cycle 6, so the commit stage only combines them with the
resources it finds available. Response slots add one rule, because the
sixteen lines of the buffer are shared by the cores. The holders of
different cores are ordered by the cycle each became a holder, in a matrix
that is updated at every pick. A pass for core c is also refused while a
holder for another core d that is ahead of c exists and the slots of d are
available, so the next free line goes to that holder. A pass of a core with
no holder is behind every holder, and the first holder is behind none, so
two holders never refuse each other. Nothing else spends a
bank's response slots, writeback slots or token stock, so a woken holder finds
its resource at the commit stage.

A refused pass waits on the resource it missed. Passes check the response
slot first, then the token, the victim and the writeback slot. A holder keeps
its reservation when it is refused for the same resource or for one checked
after it, except that a miss waiting on its set releases its token, so a
miss that holds a token keeps it while it waits for a writeback slot. Any
other result (a commit, a relink, a replay, a refusal
for a resource checked earlier), a steal and a free release the
reservation. A hit that returns behind a claimed way gets a relink and so
releases its reservation too.

The wait flags lag a refusal by two cycles (the result register and the
phase). A pass that reaches the commit stage in that window can take the
resource if it comes back at once, so a waiter can be passed by at most two
newer passes before it is covered. From then on it is passed
only by holders, and holders are chosen by age. Passes for other cores are
held back from the response buffer by a holder alone, so in the cycles
between one holder's commit and the next pick they can take a free line.

The busy-way mask for the set that the pipeline names in cycle 4 has a bit
for every way claimed by another live entry, including an entry on its
unlisting pass, whose claim stays until it frees. The withheld mask of the
same set has a bit for the way of every other entry that is a set and way
operation and has waited on its way. The entry sets its withhold flag with
the wait result and clears it at its free, which releases the set as a
claimed way does, so that a miss that waited because of the withheld way is
woken. An entry that holds a claim is never held back, since the operation
may be waiting for it (a Clean by address replays its request pass with its
claim still held). Every request pass that would use a withheld way is
replayed, a replayed pass included, so no newer request commits on the way
while the operation waits for a writeback slot or a holder ahead of it.

A miss that waits on its set can take the bank's set reservation, through
the same oldest-first pick. The holder register names the entry, and the set
is the one in the entry's fields. While it is held, the age matrix marks the
entries allocated after the holder, and only those are held back, so the
holder never waits for an endless stream of newer work, while the entries
older than it are not held back at all. For such an entry without a claim
the tracker raises two flags with the busy-way mask of that set in cycle 4.
The first (reserved) leaves every way out of the entry's victim choice, so a
newer miss waits on the set. The second (closed) replays a request pass that
would claim a way. A pass that claims nothing, such as an Evict or a stale
PutM, commits. A set and way operation is never held back, because the
holder may be waiting for the way it withholds.

The set is closed only after ``SET_NEWER_CLAIMS`` (two) claims of newer
entries have committed in it since the holder was picked. A counter beside
the holder register counts them from the pass results and restarts at every
pick. These first hits keep lines of the set shared while a miss waits,
which matters in a set whose partition masks are small and whose misses
wait almost all the time. Because the count reaches the flags four passes
after the commit that completes it, at most four more newer claims
follow. The holder is woken by every release in its set, as before, and
keeps the reservation while it is refused for its set, a token or a
writeback slot. Any other result, a steal and a free release it. A holder
whose reservation ends without a claim (an error grant, a relink or a steal)
reports its own free as a way release of its set, as an entry with a claim
does, because the newer misses held back by the reservation wait for a
release that no claim of the holder will make. A miss
releases its token reservation when it waits on its set, since that wait can
last as long as the claims ahead of it.

====================== ==========================================================
Output                 Meaning
====================== ==========================================================
``o_tok_wait[p]``      High while a live entry of partition ``p`` waits for a
                       memory token of ``p``. The regulator lends a spare
                       token to the bank only while the bank's stock of ``p``
                       is empty.
``o_mnt_done``         One-cycle pulse when an entry admitted from the
                       maintenance source frees, once per entry
====================== ==========================================================

Timeout check
~~~~~~~~~~~~~

Every entry counts its own age from its allocation, and the tracker compares
each age with ``TRK_TIMEOUT`` in every cycle. The compare registers whether the
entry's age in the next cycle will be at least ``TRK_TIMEOUT``, so the flag is
exact in the cycle it is used. It is ignored in the cycle after an
allocation, when it still belongs to the previous owner, and the timeout is
registered ahead of the compare, so no entry is picked to free in the two
cycles after a new timeout is written.

An entry that is due and not yet seen owes a report. A pick loads the report
register (entry, bank and line) with one such entry, which drives the report
in the next cycle and marks the entry as seen when it goes out. The report is
checked again against the timeout of the cycle it goes out in and is dropped
if a new timeout no longer covers the entry, which then owes a report only
under the new timeout. The report register holds until the bank's error
merge (``gw_bank_errors``) takes the report. The merge serves its four
sources (lookup pipeline, data array, protocol errors and timeout reports)
round-robin and holds one report of each, so it takes a waiting timeout
report within four cycles whatever else the bank reports. The other sources
do not wait for the merge, and a newer report of theirs is lost while an
older one waits. An entry that owes a report is never picked to free, so
every allocation that reaches its timeout while live is reported, and
exactly once, even when it is about to free. The pick is round-robin
within two groups, entries that wait only for their report to free and all
others, and the groups take turns when both have entries, so neither frees
nor the reports of live entries stall.

Once ``TRK_TIMEOUT`` is set to a nonzero T, an entry whose age reaches T is
therefore reported within ``ENTRIES`` + 2 cycles (34 at 32 entries) of the
later of the write and the cycle its age reached T when no other entry owes a
report, and within 2 x ``ENTRIES`` cycles (64) when every other entry owes one
at the same time. While the bank reports other errors, a report can wait up
to four cycles for the merge, so the bounds grow fourfold (136 and 256
cycles). An entry already reported under an earlier setting is not reported
again, because each entry is logged at most once. With a T shorter than the life of
an entry every entry is reported once before it frees, so frees are held to
about one per report cycle while the timeout is that short.

Other behaviour
~~~~~~~~~~~~~~~

Snoop responses and CompAcks are absorbed by the tracker without a pipeline
pass, with snoop data written into the entry's line buffer slot or, for a
recall, into the victim's writeback slot. An entry whose line buffer slot is
still to be read by a queued data command is freed only after that command is
done. Every entry owns one line of a 32-line line buffer, which holds its
refill data, PutM data and snoop data.

Worked cases
~~~~~~~~~~~~

Link and free in one cycle.
  Entry F is the only entry of line L and frees in cycle t, picked in cycle
  t-1. The CAM of a new entry N on L in cycle t matches F, masks it with the
  registered free vector and finds no tail, so N becomes the head and is
  queued, and nothing is written into F. If F had a successor S, S is the tail
  and N links behind S, while F's free makes S ready (or hands it to the
  victim holder of L).

A steal during a release.
  Miss M registers line V as its victim in cycle t while F, the committed head
  of V with successor S, frees in t. F has no ``hand`` yet, so S becomes
  ready in t. In t+1 the registered match vector contains S, S is now an
  uncommitted head of V, and M takes it over. If S was already in the issue
  register, it is marked stolen, its pass finds its way claimed by M and
  relinks, and it waits on M's victim line. If M's eviction ends while S is
  still stolen and in flight, S keeps running and M's successor field is
  cleared. If S's relink arrives in the cycle of that release, S runs again.

A hand-off while a victim registers.
  F is the committed head of V without a claim (an Evict decided and waiting
  to send nothing more), with successor S, and miss M registers V in cycle t.
  If F frees in t, the steal above applies. If F frees in t+1, F is in the
  match vector being acted on, so S goes to M's victim successor. If F frees
  later, F's ``hand`` names M from t+1 and its free hands S to M. If M's
  eviction ends first, F's ``hand`` is cleared and S becomes ready when F
  frees.

A set wait registered as the set's last way frees.
  Entry W gets a set wait for set s in cycle t, and entry F, which holds the
  last claimed way of s, frees in t. The release set comes from the free
  register, so the result decode compares it with W's set and W goes straight
  back to ready. A release during W's pass arrives as the pipeline's release
  flag, and a later release wakes W through its own set compare.

A hit refused for a response slot that frees a cycle later.
  Hit H of core c is refused at the commit stage in cycle t because the
  buffer is full. A slot frees in t+1, and hit G, newer and also of core c,
  reaches the commit stage in t+2. The wait flag of c is not yet registered,
  so G takes the slot and H waits on. H becomes the holder in t+3, and from
  then on every other pass for c, and every pass for another core while
  slots of c are available, is refused. The next slot that
  frees goes to H.

Proof and assertions
~~~~~~~~~~~~~~~~~~~~

Each module ends with concurrent assertions on its handshakes, its one-hot
picks and its invariants, among them at most one owner per line and at most
one claim per way. The simulator also checks that every successor and
``hand`` field names an entry that still holds the line, and that no entry
frees while it holds a victim line. A simulation can also check the life
bound of every entry, as the interface specification describes.

An entry owns its request line from the commit of its request pass until it
frees, except while it is done without a claimed way, and it owns its victim
line until the eviction ends. ``make formal`` proves with SymbiYosys that at
most one entry owns a line in every reachable state, at two, three and four
entries. All three are unbounded proofs by k-induction at an induction depth
of 3. The proofs at two and three entries use smtbmc with Yices, and the proof
at four entries uses smtbmc with Boolector and has its own limit of 900 s.
All three admit Loads, but only the proofs at two and three entries admit a
Load's displacement. At four entries it is left out (``DISPLACE`` at 0),
because with it the induction step was still running at the limit of 900 s.
That form stays as task ``n4_load_prove`` of ``tracker.sby``, outside ``make
formal``, with a limit of 3,600 s that it has not yet been run to. One at a
time, at a load average of about 35 on eight cores, the proofs took 26 s,
211 s and 584 s, the cover run 162 s and ``n2_step_bmc`` 201 s. The same
tasks before the harness admitted Loads took 9 s, 43 s, 395 s, 29 s and 235 s
on the same machine, so the tracker's part of ``make formal`` grew from about
12 to about 20 minutes. Two entries is the smallest tracker in which two
entries meet on one line, three is the smallest in which a hand-off occurs,
and four is the smallest in which the successor fields of three chained
entries can close a loop while a fourth entry heads their line or holds it as
its victim. The induction at four entries fails on such a loop unless
``a_one_predecessor`` rules it out, as it now does. With two more
invariants ``make formal_full`` proves the rule unbounded at five entries as
well. No unbounded proof has closed at six entries or more, and at 32
entries the rule is checked to a bound only (see Proof at the shipped size).

The induction needs the invariants below. They are assertions of the same
run, proved with it, and they sit in the bound module ``gw_trk_props``
(``dv/formal/tracker/gw_trk_props.sv``). The tracker, bank and top-level
testbenches include that module, so every simulation checks them at 32
entries as well. To save simulator time it compares a pair of entries only in
a cycle in which one of the two changed, while the proof compares every pair
in every cycle.

======================== ============================================================
Assertion                Rule
======================== ============================================================
``a_links_live``         A free entry holds no chain, claim, victim, snoop, data
                         command or send state. A held victim implies an eviction,
                         and a victim successor implies a held victim.
``a_evict_in_miss``      An evicting entry is a head in the miss phase or a Load that
                         holds a claim and a victim, refills nothing yet and is
                         displacing, chained, done, or ready or waiting on its
                         request pass. A displacing entry is such a Load, an
                         unstolen head on its request pass. Its victim is another
                         line, and a pending writeback commit follows the victim
                         read and the recalls.
``a_req_succ_waits``     A request successor is another live entry of the same line,
                         chained, not stolen, with no follow-up pending, and holds no
                         claim or victim.
``a_vic_succ_waits``     A victim successor is a live entry of the victim line, either
                         chained or stolen and still running.
``a_hand_done_head``     A ``hand`` record belongs to a head that is done without a
                         claim, and names an entry that holds its line as a victim
                         and has no victim successor yet.
``a_stolen_named``       A stolen entry is an open head, ready and in flight, and its
                         holder's victim successor names it.
``a_follow_up_head``     A pending follow-up belongs to a ready head that is neither
                         queued nor in the issue register.
``a_queue_heads``        The new-work queue's pointers agree with its count, and it
                         holds distinct open heads that are ready and no PutM.
``a_issue_head``         The issue register holds a ready head with the pass it has
                         now.
``a_cam_entry``          An entry outside every chain is the entry in the CAM stage,
                         fresh from allocation, and the CAM stage names such an entry.
``a_victim_register``    A victim being registered is held by its entry, an unstolen
                         head that misses or displaces, and the entries recorded
                         with it that are still live are on its line.
``a_free_pick_ready``    The registered free pick is a head ready to free that holds
                         no victim.
``a_one_head_per_line``  Two heads never share a line.
``a_victim_line_heads``  A head of a line held as another entry's victim is the one
                         the holder registers now, the one it has stolen, or a done
                         head without a claim whose ``hand`` names the holder.
``a_load_holder_takes``  An entry that holds as its victim the line of a Load that
                         evicts and does not own its line has that Load as its
                         victim successor, or registers it now as an open head.
``a_one_predecessor``    No entry is named by two successor fields, a walk back
                         from a named entry through the fields that name it ends
                         at an entry that no field names, and a chained entry is
                         named and sits behind a head or a victim holder of its
                         line.
======================== ============================================================

The harness ``tracker_formal`` keeps every line in a space of four lines
(``LINE_BITS`` at 2) and behaves as the pipeline. Three lines are the fewest
in which a miss takes over a Load that displaces another line. It takes only what is offered, answers only passes in flight,
relinks a request pass whose entry is stolen when its result arrives, and
finishes only counted data commands. A victim comes only with a request pass
that goes on to a miss, an eviction or a displacement. A Load commits only its
end, a refill into a way it claims, or a displacement (``NX_DISP``), which
needs a Load without a claim and brings a claim and a held victim. The request
pass of a Load that holds a claim replays into that way and takes no victim. The pipeline's claim rules enter as
assumptions: a request pass does not commit on a line held as another entry's
victim, and no owned line is chosen as a held victim. A full-line write miss
and an address-range eviction name their own line in the victim fields without
holding it, so the proof covers them as well. The harness also asserts that a
pass in flight belongs to a ready head that the tracker no longer holds, that
every other ready head waits in the queue or the issue register, and that its
count of data commands matches the entry's. The claim of a way by at most one
entry depends on the pipeline's victim choice, which the harness leaves free,
so it is checked in simulation only. A cover run at three entries in ``make
formal`` reaches a steal and a displacement within seven cycles of reset, a
hand-off, the wake of a victim successor and the steal of a displacing Load
within eight, the replay of a Load into its claimed way within ten, and that
replay while the displacement still runs within twelve.

Proof at the shipped size
~~~~~~~~~~~~~~~~~~~~~~~~~

``make formal_full`` runs the same harness on the tracker as it ships, with
``ENTRIES`` at 32 and ``RESERVED`` at two (``dv/formal/tracker/tracker_full.sby``).
It keeps all 32 entries and all of the shared logic (admission with its
reserved entries, line CAM, age matrix, waits and issue), so nothing is cut,
and the harness assumes only what it assumes at the smaller sizes. The slot
quota is held at 31, the largest value its field holds, so it never refuses
an entry. At the smaller sizes it equals the entry count, with the same
effect.

Two assertions of the harness are added for these runs. ``a_one_free_pick``
(parameter ``ONE_STEP``) states that the registered free pick names at most
one entry. Without it the invariants need an induction depth of 3, because
a start state may free two entries at once. With it the proofs at three,
four and five entries close at a depth of 2, so there the invariants are
inductive in one step. ``a_two_lines`` (parameter
``LINE_CHECK``) states that every live entry's line and victim line and the
line in the CAM stage lie in the line space, which narrows the states
the induction starts from. Both are proved with the other invariants in the
tasks at three, four and five entries below. These runs keep two lines
(``LINE_BITS`` at 1), so they never see a miss take over a displacing Load,
and they were last run before the harness admitted Loads.

=============== ========================================= ==========================================
Task            Method                                    Result
=============== ========================================= ==========================================
``n3_one_step`` k-induction at depth 2, three entries,    Proved, 9 s.
                smtbmc with Yices
``n4_one_step`` k-induction at depth 2, four entries,     Proved, 61 s (``n4_prove`` took 259 s
                smtbmc with Yices                         at depth 3 with Boolector).
``n5_one_step`` k-induction at depth 2, five entries,     Proved, 694 s.
                smtbmc with Yices
``n32_prove``   k-induction at depth 2, 32 entries,       Undecided. The base case passes, and the
                smtbmc with Boolector                     induction step was still running at the
                                                          limit of 3,600 s.
``n32_bmc``     Bounded check of ``a_one_owner_proof``    No violation to a depth of 10 cycles,
                alone, 32 entries, abc bmc3               counting the reset cycle.
=============== ========================================= ==========================================

The times were taken at a load average of 20 to 32 on eight cores. The
three tasks at three to five entries were run again one after another, as
the first three steps of ``make formal_full`` run them, on the idle machine,
and passed in 9, 53 and 637 s. The bounded check reached its depth of 10 after 21.5 minutes, in a run to a
greater depth that was stopped in its eleventh cycle after 42 minutes. It
removes every other assertion, because it needs no invariant and they make
each step about five times larger. It is a weak check. One entry is
allocated per cycle at most and the first in cycle 2, so in 10 cycles it
sees at most eight live entries of the 32. A run with all assertions reached
a depth of 7 cycles in 27 minutes, and one of the owner rule alone with
smtbmc and Yices was stopped in its third cycle after 9 minutes. Three more inductions were undecided. One
at 32 entries and depth 3 without ``a_one_free_pick`` was stopped after 26
minutes, 22 of them in its induction step. One at five entries and depth 2
without ``a_two_lines`` reached the limit of 3,600 s, and two with both
assertions were stopped, at six entries after 30 minutes and at eight
entries after 12 minutes. With both
assertions the time grows about tenfold with each entry from three to five,
so a direct proof at 32 entries is not expected to close with these solvers.

A proof over two symbolic entries, with the other 30 cut to what those two
see, has not been built. The wake of one of the two comes from a third entry
that names it as a successor, so the cut entries need invariants that relate
three entries, and the invariants of the new-work queue, the CAM stage and
the walk back through successor fields are stated over all entries at once.
Each would have to be restated per entry and proved on the cut model first.

Progress
~~~~~~~~

With ``PROGRESS`` set, the harness also stands in for the environment and for
the lookup pipeline of the specification's bound, at two entries. It answers
every wait on the environment within the times of the first table below, and
it gives a pass only a result that the pipeline could give for what the pass
saw between its issue and its result. Three checks are written on it.

==================== ==========================================================
Assertion            Rule
==================== ==========================================================
``a_entry_step``     A live entry that no other entry holds up changes state
                     within ``STEP_BOUND`` cycles.
``a_bank_step``      While any entry is live, some entry changes state within
                     ``STEP_BOUND`` cycles.
``a_entry_life``     Every entry frees within ``LIFE_BOUND`` cycles of its
                     allocation.
==================== ==========================================================

An entry changes state when its phase, pass, wait kind, snoop, refill, PutM,
data command or eviction fields or its claim change, when it enters or
leaves the new-work queue, the issue register or the pipeline, and when it
takes or gives up a reservation. It is held up while it is chained behind
another entry that names it as a successor, while it waits on a set in which
another entry claims a way, withholds a way or holds the set reservation, and
while it waits on a resource whose reservation another entry holds.

``make formal`` checks ``a_entry_step`` and ``a_bank_step`` to a depth of 24
cycles (task ``n2_step_bmc`` of ``dv/formal/tracker/tracker_life.sby``, abc
bmc3, 146 s and 175 s in two runs here, and 160 s in the last run). ``make
formal_progress`` proves both unbounded by property-directed reachability
(task ``n2_step``, abc pdr, 772 s and 1,268 s in two runs on a machine shared
with other jobs, and 1,726 s in the last run at a load average of 25 to 50,
close to the target's limit of 1,800 s), with ``STEP_BOUND`` at 8. The same
run proves the invariants of the one-owner proof and the harness's own
assertions under the progress assumptions. The unbounded proof is left out of
``make formal`` because it alone takes longer than that target's budget of
about ten minutes. To show that the assumptions leave the waits reachable,
task ``n2_cover`` (run by hand) reaches a refusal for a response slot that was
available, a commit by a reservation holder, the set reservation, a replay on
a held-back way and the free of a miss that waited on its set, all within 13
cycles of reset (7 minutes here, and 9 minutes in the last run). The last runs
of ``n2_step`` and ``n2_cover`` were made before the harness took its rule on
replays, and that of ``n2_step`` also before the rules on refusals by
operation, on misses refused for a token or a writeback slot and on the source
of each operation. Those rules only add assumptions, while the covers were not
rerun with the rule on replays. The progress harness now also admits Loads,
over two lines, in which no miss can take over a displacing Load. That adds
behaviour and invariants, so ``n2_step`` and ``n2_cover`` have not been run on
the harness as it stands, and only the bounded ``n2_step_bmc`` covers Loads.

``a_entry_life`` is not proved. Task ``n2_life`` (abc bmc3, ``LIFE_BOUND`` at
40, depth 43) passes in 96 s, but at that depth the check cannot yet see an
entry 40 cycles old, because the first allocation comes in cycle 2 and the
clocked check samples the cycle before. The same check one cycle deeper fails,
and bounded runs with ``LIFE_BOUND`` at 64 reach an entry still live 64 cycles
after its allocation at depth 68 (5 to 10 minutes of bmc3). Each such trace
was followed back to a result or an admission that the pipeline or the source
cannot give, and the harness now has the rules for those: the pass that takes
back an error grant, the refusals by operation and pass, the misses refused
for a token or a writeback slot, the source of each operation and the replay
of a Clean. With all of these rules the run at 64 cycles still fails at depth
68 (14 minutes of bmc3). In its trace a ReadShared allocated in cycle 2 is
refused a response slot three times and a token once on its first pass and a
response slot twice on its fill pass, while four newer entries come and go,
and its refill ends in an error grant that a later pass takes back. That trace
was not followed further, so it is not known whether the design can give it. A
refill error is outside the specification's bound, and the harness does not
rule it out. An unbounded run of ``a_entry_life`` by abc pdr, with
``LIFE_BOUND`` at 40 and before those rules, was stopped undecided after 24
minutes (18 minutes of CPU).

The two step checks give a life bound once the changes of state are counted.
By ``a_bank_step``, some entry changes state in every ``STEP_BOUND`` cycles
while any entry is live, so an entry's life is at most ``STEP_BOUND`` cycles
for each change of state that it or the other entries make during its life,
plus ``STEP_BOUND``. ``a_entry_step`` adds that the changes are the entry's
own while nothing holds it up, so no wake-up is lost. The count of changes
is not proved. A pass and the waits around it make a bounded number of
changes, so the count follows from the specification's argument: at most
eight passes per entry besides those repeated while held back, and the work
of A + 4 entries ahead of it, which at two entries (A at most 1) is the work
of five entries, with the passes repeated while an entry is held back by a
withheld way or the set reservation under the specification's longer bounds
for those waits. The specification's pass time P is 50 cycles at two entries,
while the harness's pipeline answers a pass within two cycles of its issue,
so the harness's ``STEP_BOUND`` of 8 stands for P and the response times
together and is not derived from U. ``a_entry_life`` states the property
that the tracker's ``a_life_bound`` assertion checks in simulation at full
size (the age of every live entry below its bound), but ``LIFE_BOUND`` is not
computed from the specification's L.

==================== ======= ===================================================
Parameter            Value   Assumption, in cycles of waiting at most
==================== ======= ===================================================
``ISSUE_WAIT``       0       The pipeline takes an issue in the cycle it is
                             offered.
``RESULT_WAIT``      1       A pass gets its result after it is taken.
``DONE_WAIT``        1       A counted data command is done.
``SNOOP_WAIT``       1       An entry with a snoop out gets its next response.
``ACK_WAIT``         1       An entry waiting for CompAck gets it.
``MEMORY_WAIT``      1       A refill delivers its next beat.
``PUTM_WAIT``        0       A PutM delivers its next beat.
``SEND_WAIT``        0       The snoop and response channels take a message.
``RESOURCE_WAIT``    1       A token, response slot or writeback slot that an
                             entry waits for becomes free.
==================== ======= ===================================================

These times stand for the specification's response times at the harness's
scale. The results follow the pipeline's rules as the RTL has them, and each
rule is written with its reason above its assumption in the harness:

* Only a commit of the bank spends a response slot, a writeback slot or a
  token, and only a pass that holds the reservation or saw no holder or
  waiter of it while in flight. A resource that is available therefore goes
  away only in the two cycles after such a commit.
* A pass is refused a resource only when the resource is missing, when it
  lacks the reservation while a holder or waiter blocks it, or, for a
  response slot, when a holder ahead of its core can use a slot.
* A pass is refused only for a resource that its action uses, as the
  protocol engine and the commit stage decide it. Only reads of cores are
  refused a response slot. Only a first pass is refused a token or a
  writeback slot, and only that of a read or a partial write that misses, of
  an I/O read or full write that misses or, for a writeback slot, of a
  maintenance operation that evicts. A set wait comes only to a miss of a
  read or a partial write and to a set and way operation. A PutM and an
  Evict are never refused for these, and neither is the pass that takes back
  an error grant or drops the line of an undone partial write, which also
  issues no data command.
* A set wait comes only to a first pass without a claim. A set and way
  operation waits on a way that another entry claims, and a miss also on
  ways held back from it by a withheld way or the set reservation. The
  result flags a release of the set exactly when one came between the
  pass's issue and its result.
* A first pass is replayed only on a way held back by another entry, or, for
  a set and way operation, on a way that a pass ahead of it has just
  written. It relinks only when stolen or, unless it is a set and way
  operation, when it returns behind a way that another entry claims.
* A miss that waited on its set heads its line, so its line stays out of
  the cache until it refills it. The same holds for a read of a core or a
  partial I/O write whose first pass waited on a token or a writeback slot,
  because only a miss of these is refused for those. Its first pass misses
  again, is refused only for a token, its set or a writeback slot, claims a
  victim when it commits, and its line is never chosen as a victim. Errors
  are outside the bound, so no retired way turns it into an error grant.
* A line whose eviction an entry waited for is not chosen as a held victim
  again while that entry can be stolen (``STEALS`` is 1), for the same
  reason.
* Only a Clean replays its first pass, from the pass that ends its snoops,
  and only once, because every core that could take the line back in E or M
  is chained behind it.
* Each source admits only its own operations. The cores send reads, Evicts
  and PutMs, the I/O port its reads and writes, and the maintenance engine
  its three operations, which are the only ones by set and way.
* The two lines lie in set 0 or 1, each always in the same one, and a victim
  lies in the set of its miss.
* Grants and CompAcks go to cores, a miss refills or writes its own line, an
  eviction has a victim, a victim read comes with a data command and is the
  entry's only one while it runs, and a pass other than the first one ends
  the entry, waits for its CompAck or replays a Clean.

``SNOOP_CORES`` (1) limits snoops and recalls to core 0, a reduced size like
the entry count. The harness does not limit the number of waits, replays
and relinks of an entry, so the checks include a woken waiter whose resource
a newer pass takes first (finding 4 of the review of the rebuilt tracker).

Protocol engine
---------------

The directory lives in the tag-side arrays. Per way the bank keeps the L2 line
state (valid and dirty against memory), the directory state (I, S or X) and an
8-bit sharer vector, which names the owner in state X. The protocol engine
decides each transaction from the request, these fields and the tracker, as
the protocol table of the interface specification gives. A grant leaves the
line busy until its CompAck arrives, which keeps any snoop from overtaking a
grant on its way to a core. An atomic has no CompAck and releases its line
when its data command is committed (see Far atomics). A PutM or Evict that
reaches a busy line waits like any request. A PutM entry is freed once its
data is written to the array and its WbAck has been handed to the egress queue
for responses without data, and an Evict entry is freed after its decision.
Neither waits for an rsp down credit, so such an entry never keeps its line
busy without holding the way. Because the core answers snoops without waiting
for WbAck, a crossing writeback always ends as a snoop answered from the
core's writeback buffer followed by a stale PutM. A grant sent with the error
flag removes the requester from the directory before the entry is freed.

Misses, victims and recalls
---------------------------

A miss checks for a memory token of its partition in cycle 7, before it
chooses a victim. A miss without a token claims neither a victim nor a
writeback slot and waits in its entry until its bank's stock for that
partition refills, so a throttled partition never holds another partition's
line. A miss with a token chooses its victim among the ways of its
partition's way mask that no entry holds, and spends the token only in the
cycle it commits, so a miss that must still wait for a victim or a writeback
slot keeps the token in the stock. An invalid way
is taken first, and otherwise tree pseudo-LRU over the candidates picks one.

The refill read goes to the memory interface at once, in parallel with the
eviction. If the victim has L1 copies, the entry sends SnpInv to every listed
core (a recall). Recall data goes into a writeback slot reserved before the
snoops are sent, and a dirty victim with no newer L1 data is read from the
data array into that slot. The fill then writes the refill into the freed
way, writes the tag and state, and sends the grant from the line buffer, so
the requester does not wait for a data array read.

Replacement and partitioning
----------------------------

Every core and the I/O port belong to one of eight partitions. A partition has
a 16-bit way mask, a slot quota and a bandwidth budget. Way masks limit only
victim choice, so a line stays usable wherever it sits, and a mask that
changes while its lines are in flight applies to every victim choice from the
third cycle after the write, also for misses admitted before it. The tag carries the line's partition, so the
bank reports occupancy changes and misses per partition to the control block.

Way locking
-----------

WAY_LOCK names ways that only a Load fills. The bank registers it where it
enters, beside the way masks, and the commit stage reads one mask register
per pass that is loaded in cycle 6 from both. For a miss or any other
allocation (a core miss, a partial I/O write miss, a full-line stash write
miss) the register holds ``WAY_MASK[p] & ~WAY_LOCK``, and for a Load
``WAY_MASK[PART] & WAY_LOCK``, so victim choice in cycle 7 gains no logic and
a new WAY_LOCK applies from the third cycle after its write, as a new way mask
does. Busy, withheld and retired ways and the set reservation are left out of
a Load's choice as they are for a miss, an invalid way is taken first, and
pseudo-LRU picks among valid ones. A line in a locked way hits, takes snoops
and is written as before, and is only chosen as a victim by a Load.

A Load (``OP_MNT_LOAD``) comes from the maintenance source by address. It is
admitted with partition MNT_CTRL.PART (registered as ``mnt_part_r``), which
selects its mask, tokens, tag and counters, and it counts against
SLOT_QUOTA[PART] as a core request of that partition does. Like the I/O port,
the maintenance source may always hold one Load entry per bank, so a quota of
zero slows Loads and never stops them. Clean, Invalidate and Flush are still
admitted with partition 0 outside the quotas.

Load flow
~~~~~~~~~

The request pass looks up the line and ends in one of the outcomes below.
Every pass changes at most one occupancy count up and one down.

===================================== ==============================================
Line found                            Work of the pass
===================================== ==============================================
In a locked way                       Nothing. The entry frees, and the line keeps
                                      its partition tag.
In an unlocked way, chosen locked     Move. One row write gives the locked way the
way invalid                           line's tag (partition PART), L2 state,
                                      directory state and sharers and clears the
                                      source way. One ``DC_COPY`` command copies the
                                      data inside the bank (``way`` the locked way,
                                      ``src_way`` the source). Old partition -1,
                                      PART +1.
Absent, chosen locked way invalid     Refill. A miss into the locked way with no
                                      requester: one token of PART, no response,
                                      not counted in MISS_COUNT. The fill pass
                                      writes the line clean in directory state I
                                      with tag PART (PART +1).
Present or absent, chosen locked way  Displacement (below), then a replay of the
valid                                 request pass.
===================================== ==============================================

A move commits in one pass that changes two ways. The passes behind it read
the row before its write and see only claims, so the commit puts both ways in
the claim mask that those passes merge, and a miss one pass behind cannot
choose the line in its old way. The tracker records only the locked way as the
entry's claim. From the write on, the source way is invalid for every pass,
and a miss may take it at once: the copy was queued first and the data command
queue is served in order, so the copy reads the source before any fill writes
it.

Displacement and replay
~~~~~~~~~~~~~~~~~~~~~~~

When the chosen locked way holds a valid line, the Load first commits the
displacement alone. The way is claimed and its line evicted exactly as a miss
evicts its victim (recall, victim read, writeback), the displaced partition
counts -1, and ``o_lock_replaced`` pulses once. The entry then waits in phase
``PH_DISP``, which counts as an uncommitted request pass, so the entry is an
open head of its line. A miss that takes the Load's line as its victim
meanwhile therefore takes the Load over as it takes any open head. When the
eviction ends, the Load replays its request pass with its claimed way as the
only candidate and moves its line there, or refills it if the line is now
absent. A taken-over Load replays once the miss has evicted the line, and its
fill still waits for the end of its own eviction.

The replay reads WAY_LOCK and WAY_MASK[PART] again, as every victim choice
does. If its claimed way has left either mask meanwhile, the Load ends short,
its line stays where it was, and the emptied way stays invalid until the
claim is released at the free. A double-bit tag error in the emptied way does
not make it unusable for the replay that holds it, because the install
writes a fresh check code and no other pass could free the way.

A Load of an absent line takes its memory token at its first commit. When
that commit is a displacement, the entry records the token (``tok_taken``)
and the replay refills without asking for one, so the replay is never
refused a token. A replay that finds its line gone after a displacement that
moved nothing (a miss took the line over) still takes its token then. A
token taken by a displacement is spent even if the replay ends short.

A Load whose candidates are all claimed or withheld waits on its set like a
miss, and only then. It ends short, with ``o_mnt_short`` beside
``o_mnt_done`` as it frees, when:

* the set has no locked way of WAY_MASK[PART] that is not retired, including a
  way that its own lookup retires;
* its line is absent and the set holds a retired way;
* its refill met a memory read error. MEM_READ is logged with the line's
  address, and the locked way stays invalid.

The tracker's checks count a Load's passes as the progress rule does. Every
pass counts except a replay, which only a withheld way causes for a Load,
and a set wait after the first, which the set reservation holds back. The
worst case is eight: refused for its set, woken and stolen (the line is now
absent), refused a token, refused a token again after its set filled and
emptied (the set wait drops the token reservation), refused a writeback slot
for the displacement that another Load's fill made necessary, the
displacement with the token, the replay and the fill. Without the second
token refusal it is seven. The check allows eight, and the life bound covers
Load entries (``bank_load_victim_steal`` and ``bank_load_replay_lock`` run
with it).

Data array
----------

Each bank's data array holds 512 KiB in single-port macros, as rows of 256
data bits and 32 check bits (SECDED per 64-bit word) addressed by set, way
and beat. A line moves in two consecutive cycles, so the bank reads or writes
32 bytes per cycle and data operations issue at most every other cycle on
average, with tag-only operations in between. The data command queue serves
six kinds of command for the protocol, besides the I/O commands, the copy
described below and the atomic commands (see Far atomics).

* Array to response slot, for a hit.
* Array to writeback slot, for a dirty victim.
* Line buffer to array, for a fill, and to a response slot as well when the
  fill carries a grant.
* Line buffer to array alone, for PutM and snoop data.
* Line buffer to response slot, for data taken from a snoop.
* Line buffer to writeback slot, for line buffer data that goes straight to
  memory.

The data array is built from two modules. ``gw_data_queue`` holds the command
queue, reads the line buffer ahead of issue, stages each beat read with its
check bits, and issues one beat per cycle from the head command.
``gw_data_array`` holds the line buffer and the macros, the read path, the
merge of I/O write data and the scrub, and holds the queue's issue in the
cycle in which it rewrites a row.

A beat taken into the line buffer (refill, snoop data or PutM data) is
written into the macro a cycle later, from registers, because its selects
come from the bank's ports through the tracker's rsp up match. A row is read
only after its entry has counted both beats and made a pass through the
pipeline, which is several cycles later, so the delay is never seen.

The read path registers the macro outputs, selects the macro and corrects each
64-bit word in separate stages. Each macro tile selects its own write data
between the line buffer stage and a corrected beat, under its own copies of
the rewrite select, so that no gate drives the data pins of every macro of the
bank. The command queue keeps its free count as a register and prepares both
the next count with a new command and the next count without one, so a command
from the commit stage only selects between them. The tail entry is written in
every cycle that the queue has room, for the same reason. A single-bit error
is corrected and counted, and the data array then rewrites the corrected beat
by itself, ahead of every later command. The rewrite is skipped when a newer
write to the same row is already in flight, because that write replaces the
row. The pipeline never issues a scrub. A double-bit error sends the beat with
the error flag and leaves the row as it is.

When a partial I/O write is merged, a word that was read with a double-bit
error and is not completely overwritten is written back with uncorrectable
check bits, so the error stays visible. The encoder ``gw_data_ecc`` takes a
poison bit per word for this, which computes the check bits over the data
with two bits flipped while the data itself is stored unchanged. When the
command's ``clean_base`` flag is set and either beat keeps such a word, the
merge reports its done with the error flag.

A copy (``DC_COPY``) moves a line from way ``src_way`` to way ``way`` of the
same set for a Load. It runs through the merge stage with every byte strobe
clear, so it costs two reads, two writes and one idle cycle like a merge.
A word read with a single-bit error is written corrected, and one read with a
double-bit error is written with uncorrectable check bits. Each beat read
with an error is logged with the Load's line address, and the done report
comes with the second write and never carries the error flag. The source
way is not rewritten, because the move leaves it invalid. A copy writes its
target five cycles after reading its source, and the next command can issue
three cycles after the copy's first read.

A merge, a copy and an atomic therefore each write a row some cycles after
the commands behind them have started to issue. The queue keeps a row
interlock over them. A command that reads or writes a row whose merge, copy
or atomic write is still pending waits at the head of the queue until that
write is done, and for a copy the interlock covers the source line as well
as the target. Because the queue is in order, the commands behind the held
one wait too. An assertion in ``gw_data_array`` checks that no command
issues to a row with such a write pending. The interlock lets the tracker
release an atomic's line when its command is committed (see Far atomics).
Merges keep their line until their command is done.

Open points
-----------

The protocol models decided that a PutM entry frees at its decision. The RTL
frees it after its array write instead. It still never waits for an rsp down credit, which is what
the decision is for, but it holds its way for the few cycles of the write.
The directed cases written from the model counterexamples run as the
``top_model_*`` tests.

The data array's command queue, the egress slot counters and the writeback
buffer only select between values prepared from their registers, so the
longest paths of the bank lie inside the lookup pipeline and the tracker. The
README's measured results give the worst paths of the last synthesis and
layout runs.


Memory interface
================

The memory interface has, for each bank, a queue of refill reads that can
hold one read per tracker entry and a writeback buffer of 16 lines. It drives
two AXI4 masters with 256-bit data and 6-bit ids, banks 0 and 1 on the first
and banks 2 and 3 on the second, arbitrating fairly between the two banks of a
port. Every transfer is one line of two beats. Read ids carry the bank and
tracker entry, so refills may return out of order. A refill read waits while a
write of the same line sits in its bank's writeback buffer, and a write waits
while an older write of the same line is outstanding. Refill beats go straight
to the entry's line buffer slot, with a small beat buffer per bank, so RREADY
is never held low for long. BREADY is high from the end of reset. The writeback buffer
offers its lowest free slot from a register. It finds the next offer both
with and without an allocation in the current cycle, and the allocation, which
comes late from the commit stage, selects between the two.

The checker ``gw_mem_if_check`` is bound into ``gw_mem_if`` in the memory
interface and top-level testbenches and in ``make formal``. It follows every
committed write from its commit to its write response, and every refill read
from the bank's request to its second fill beat. It checks that:

* a refill leaves its read queue only while no write of its line is
  buffered or waiting for its response, and not in the cycle such a write is
  committed,
* a write address reaches the AXI port only for a committed write not yet
  sent, with its line, and only when no older write of the same line is
  still unanswered,
* a write response answers a write that was sent,
* a bank asks for one refill per tracker entry at a time, and the refill
  address leaves once, for the line that the entry asked for, and
* the two fill beats reach the entry that asked, beat 0 then beat 1, once
  each.

``make formal`` checks these properties by bounded model checking with ABC
``bmc3`` to a depth of 10 cycles, counting the reset cycle (about two minutes
with the cover run). This is a bounded check, not an unbounded proof. The
harness drives banks 0 and 1 on the first port, with four tracker entries and
four lines each, and leaves the second port idle, because it is the same
logic. Its memory answers each read with two
beats and each write once after the write's data, and holds what it offers.
The harness also lets a bank ask for one refill per entry at a time, so that
check is tested only in simulation.
Within the bound a refill completes, a refill is held behind a write of its
line and a second write of a line is linked behind the first. The first
write response can arrive only in cycle 10, just past the bound, which the
cover run shows, so the release of a held write is checked only in
simulation.

The bandwidth regulator keeps one token bucket per partition, counted in
lines, which fills at the partition's rate up to its burst size. It hands
tokens out to a small stock per partition in each bank, and a miss spends one
from its bank's stock before it claims a victim. Every read that reaches the
memory interface therefore already holds its token, and the read queues never
wait on the regulator. An own token handed to a stock while no miss of its
partition waits in any bank is parked there, and counts toward the burst, so
the bucket of a partition whose misses find their tokens is full once its
level and its parked tokens reach BURST. Once a miss of the partition waits,
none of its tokens in the stocks counts again, and its bucket is full only
when its level alone holds BURST. A partition whose misses wait for their
tokens therefore keeps its whole gain, even while the woken miss takes its
token to the commit stage or its own tokens sit in banks that its misses do
not reach. Tokens in the stocks that no longer count add at most one line
per bank beyond the burst. The full flag is registered from the level after
the cycle's hand-outs and any cut. A full-line
I/O write miss spends a token in the same commit stage before it reserves
its writeback slot, and the commit of that slot carries ``o_wb_commit_paid``, so the regulator does not charge the write
a second time. A partition whose bucket is full passes the tokens it
would gain to a shared spare pool, and spare tokens go to partitions with
misses waiting after those partitions have used their own. Other writebacks
are never held, because a held writeback would fill the shared buffer and stall
every partition. They charge their line's partition and may drive its bucket
into debt. At reset every budget is unlimited. The stock of an unlimited
partition is never needed, because its misses never wait, and its gain does
not go to the spare pool. Its bucket is held full, so a partition switched to
a rate starts with a full bucket.
Budgets are registered at the regulator's input, so a change reaches the
bucket one cycle after the register write.

Each bank reports, per partition, whether one of its misses waits for a
token, and the regulator lends spare tokens only to partitions with a miss
waiting in some bank.


Prefetcher
==========

The prefetcher fetches lines ahead of a core that reads sequentially. It has
three parts: training in ``gw_prefetch`` at the top level, the admission of
prefetches in each bank's tracker, and the prefetch line operation in each
bank's pipeline. Every part gives way to demand work, so a partition that
prefetches never takes another partition's guarantees.

Training and streams
--------------------

Each bank's write stage reports at most one event per cycle from a register,
two cycles after the commit decision: a demand miss (``PF_EV_MISS``, with the
requester's partition), a first use (``PF_EV_USE``, with the partition of the
line's tag) or an installing prefetch fill (``PF_EV_FILL``, with the
prefetch's partition). Misses and first uses enter that bank's training
queue in ``gw_prefetch``, four entries of line address and core (37 bits),
and an event that finds its queue full is dropped. The throttle and the
counters take fills and first uses straight from the event ports, so none of
them is lost to a full queue.

Training runs in two registered stages. The take stage picks the head of one
training queue by a round-robin pointer, reads the core's partition, its EN
and DEGREE and its distance in use (the written DISTANCE in the cycle a
PF_CTRL write arrives), and compares the event's page with the core's two
streams. The page, valid bit and age of the event in the second stage are
forwarded into that compare, so events of one core can follow each other in
every cycle. The update stage applies the event to its stream, bounds the
lines by DEGREE, the distance in use and the page end, writes the stream back
and appends at most one line to each bank's prefetch queue (four entries of
line address and partition, 37 bits). With empty queues a line is at the head
of its queue three cycles after its event was at the port. The 16 streams
hold 45 bits each (page 28, last index 6, next line 8, valid, direction,
confirmed) with one age bit per core. The next line is a signed position, so
it can stand one line past either end of the page. Both kinds of queue shift
towards entry 0, so the heads leave the unit from flops.

The throttle keeps, per partition, the distance in use (6 bits), the fills of
the window (8 bits) and its first uses (8 bits, held at 192). It counts the
events of one cycle in bank order, so fills after a window's 256th fill open
the next window.

Admission
---------

The head of a bank's prefetch queue is admitted outside the age arbiter, so
the arbiter's wait bound and its proof are unchanged. It is granted only in a
cycle in which no other source asks with an entry it may take, into the
lowest free shared entry, and counts against its partition's slot quota like
a core request. Three registered flags gate the grant: its partition is below
its quota, at least five shared entries are free (four stay free after it),
and at most 8 of the last 16 cycles started a pass, counted in a shift
register. A head whose partition is at its quota is taken and dropped, so the
heads behind it go on.

The grant depends only on whether any source asks and on those registers, so
it is known before the arbiter's. Its count increment is folded into the base
count ahead of the per-partition mux that the arbiter's grant selects, and the
allocation fields are an OR of the arbiter's choice and the prefetch, which is
chosen only when there is no grant. The path from the core valids through the
arbiter into the quota registers passes through the same logic as before.

A prefetch is never linked. Where the CAM would link a request behind a tail
or a victim holder, the prefetch is marked done outside every chain and frees
with no pass. A prefetch head whose line later becomes another entry's victim
is not taken over. It records the holder, so that its successors go there
when it frees, and is marked stolen, so that the pipeline drops its request
pass. A prefetch never waits or sends to a core, so its source indexes no
per-core reservation, slot or CompAck wait.

Prefetch line operation
-----------------------

A prefetch entry (``OP_PREFETCH``) runs the passes of a core read miss with
no requester. A hit, or a retired way in the set, makes its request pass
decide nothing, and the pass commits and frees the entry. A miss is checked
at the commit stage for a token, a victim and a writeback slot as a core miss
is. A prefetch holds no reservation, so a stock, set or slot kept for a
waiting entry refuses it, and every refusal, replay or relink of a prefetch
is a drop. The commit stage treats a dropped pass as refused, so nothing is
claimed, spent or written, and the write stage hands the result to the
tracker as a commit with ``NX_FREE``. Otherwise the prefetch commits as a
miss. It spends a token of its partition, chooses its victim among
``WAY_MASK[p] & ~WAY_LOCK``, evicts it and sends the refill read, which
``o_miss`` leaves out. As for a core miss, no pass runs at the end of the
recalls. The fill pass writes the line from the line buffer (``DC_WRITE``),
clean in directory state I with partition p in its tag, and leaves the
pseudo-LRU bits alone. A refill error installs nothing and logs MEM_READ.

A prefetch spends only a token of its partition's own. The regulator sends
each bank, beside its stock, the stock less the tokens it lent from the spare
pool, and the commit stage's registered token refusal includes a prefetch
whose partition has no own token. The refusal is registered a stage ahead,
which is exact, because a token cannot be spent and lent again between the
two stages.

The state row holds a prefetched bit per way above the pseudo-LRU bits. At 95
bits it still fits the eight 128 x 64 register file macros at 512 sets, and
the initialization sweep clears it with the rest of the row. A prefetch fill
sets the bit, and every other write of the way's state clears it, a first use
included. A first use is a core's ReadShared, ReadUnique or Upgrade granted on
a hit of a way with the bit set.

Victim choice and the commit decision are unchanged. The prefetch decode
comes from the operation registered for the commit stage, and the drop flag
is loaded beside the commit flag from the same decision. The drop costs one
AND gate on six result fields between the result register and the tracker.
The prefetched bits are read only in the write stage, so the wider row adds
flops but no logic to the decision.

Control block
-------------

PF_CTRLp, PF_FILLSp and PF_USEFULp sit beside the other per-partition
registers in ``gw_ctrl_regs`` and ``gw_ctrl_counters``. A PF_CTRLp write with
EN set is refused in the setup phase when DEGREE is outside 1 to 4 or
DISTANCE outside 1 to 32. The register drives ``i_ctrl[p]`` of
``gw_prefetch``, and a taken write raises ``i_ctrl_write[p]`` for the one
cycle after the access phase, in which the new value first reaches the
prefetcher. The prefetcher loads the new DISTANCE into its distance in use
only at the end of that cycle, while a read takes its value in the setup
phase, so CUR_DISTANCE is read from the register's DISTANCE while
``i_ctrl_write[p]`` is high and from ``o_cur_distance[p]`` otherwise. A read
in the transfer right after the write thus returns the new distance.
Each bank's event is sorted by kind and partition on its way into a register
of ``gw_ctrl_counters``, so the adds behind it are as short as those of the
StashHint counters.


Far atomics
===========

A core's atomic is performed in the bank that holds its line. It reaches the
bank on the core's writeback channel and then follows the flow of a partial
I/O write, with a core as requester and an ALU stage in place of the byte
merge. Its fields wait in an operand store of the bank, and one data command
reads the line, computes the new value of the location and writes the line
back. The package ``gw_pkg`` holds the message types (``wb_op_e``,
``atomic_op_e``, ``atomic_t``, ``AT_SIZE_4``, ``AT_SIZE_8``), the bank
operations ``OP_ATOMIC`` and ``OP_ATOMIC_BAD``, the data commands
``DC_ATOMIC`` and ``DC_ATOMIC_LB`` and the command's slot field ``at_slot``.

Ingress and admission
---------------------

The ingress decodes the op field of each writeback beat. An atomic takes one
slot of the core's wb buffer and keeps its beat in the slot's beat-0 row. Its
fields are checked on arrival. A malformed atomic is logged as a protocol
error (channel 1, opcode 1, cause 3) and offered to its bank as
``OP_ATOMIC_BAD``, and a well-formed one as ``OP_ATOMIC``, each with its line
address and core transaction id and with the same fairness as a PutM.
The ingress keeps each core's wb messages to a bank in order, so an atomic
whose bank has no free operand slot keeps the core's later PutMs and atomics
to that bank behind it. It does not keep the core's requests behind it: each
bank's flag of a free operand slot reaches the ingress one cycle late, and
while it is low the ingress offers the core's request candidate in place of
such an atomic.

The bank admits ``OP_ATOMIC`` only when a tracker entry is free for the core
(its reserved entries, then the pool under its partition's slot quota, as for
a request) and one of its eight operand slots is free. The slot is allocated
with the entry at the grant, and the entry keeps its number. The ingress then
streams the atomic's one beat to the bank on the PutM data path
(``o_putm_valid``, ``o_putm_entry``, ``o_putm_beat`` at 0 and ``o_putm_data``)
with ``o_putm_atomic`` high, and the bank writes ``data[139:0]`` into the
slot and marks it ready. The wb slot is freed when the bank takes that beat,
as a PutM's slot is freed after its second beat, so an atomic never holds a
wb credit while it waits in the bank. ``OP_ATOMIC_BAD`` needs only an entry.
No beat is streamed for it, and its wb slot is freed at the grant.

The operand store (``gw_atomic_store``) holds eight slots of ``atomic_t``
(140 bits) with a ready bit each, in flops. It drives all eight field sets
and the ready mask to the data array, which picks the slot of its head
command by ``at_slot``. A slot stays ready with stable fields until its
entry frees.

=============== ============== ========= ============================ ==========================================
Module          Port           Direction Type                         Description
=============== ============== ========= ============================ ==========================================
gw_core_ingress o_putm_atomic  out       ``logic [NUM_BANKS-1:0]``    The beat on ``o_putm_*`` of bank ``b`` is
                                                                      the operand beat of an atomic's entry
gw_bank         i_putm_atomic  in        ``logic``                    The same, at the bank
gw_data_array   i_at_fields    in        ``atomic_t [AT_SLOTS-1:0]``  Fields of every operand slot
gw_data_array   i_at_ready     in        ``logic [AT_SLOTS-1:0]``     Slots whose beat has arrived
=============== ============== ========= ============================ ==========================================

Flow in the bank
----------------

An atomic is serialized on its line like any request. The protocol engine
never treats an atomic from a core that the directory lists as a protocol
error, so the owner check that drops a request from the listed owner does not
apply to ``OP_ATOMIC``.

================== ========================================================================
Case               Work in the bank
================== ========================================================================
Hit, no L1 copy    ``DC_ATOMIC`` over the array line, from the request pass
Hit, L1 copies     SnpInv to every listed core, the requester included, in any directory
                   state. At the end of the snoops, ``DC_ATOMIC_LB`` over an owner's snoop
                   data in the line buffer, or ``DC_ATOMIC`` over the array line when no
                   data came back.
Miss               Token of the requester's partition, victim among
                   ``WAY_MASK[p] & ~WAY_LOCK``, recall and writeback as for a core miss,
                   refill into the line buffer, then ``DC_ATOMIC_LB`` in the fill pass,
                   which installs the line
Malformed          One pass that changes nothing, then ``DC_LB_RSP`` with ``io_err`` set,
                   which sends AtomicData with the error flag and zero data
================== ========================================================================

A performed atomic leaves the line valid and dirty with directory I and no
sharers. A hit keeps the line's partition tag, and an install takes the
requester's partition. The pass that sends the data command reserves a
response slot of the requester core as a data grant does, and the header
carries ``RSPDN_ATOMIC_DATA``, the atomic's transaction id and the error
flag. The egress sends AtomicData from the slot as any two-beat data
message.

An atomic on a line that is dirty at its decision, and an atomic performed
from the line buffer (after snoop data or a refill), releases its line when
its data command is committed to the queue, not when the array is written,
and no CompAck is awaited. From then
on a successor on the line may issue and the way leaves the busy-way mask.
The entry stays live until the done report of its data command and then
frees with its operand slot. This is safe only because of the data array's
row interlock, which holds the next command on the line until the atomic's
write is done. An atomic on a line that is clean at its decision holds the
line and its way until the done report, as a merge does, because its command
can still end with the clean-base error below, and a second atomic decided
in between would have its result discarded by the first one's unlist. A line
stays dirty after its first atomic, so a counter shared by many cores runs
with the release at commit.

Errors follow the partial write. A refill error on a miss sends AtomicData
with the error flag, logs MEM_READ and leaves the victim's way invalid, and a
miss in a set with a retired way gets AtomicData with the error flag too. Each
of these answers, like that of a malformed atomic, comes from ``DC_LB_RSP``
with ``io_err`` set. When the line was clean at the decision, the command
carries ``clean_base``. If its read then finds a double-bit error in any word
of either beat, the data array sends nothing, writes nothing and reports done
with the error flag. The entry runs ``PASS_UNLIST``, which invalidates the way
without a writeback, and the atomic is then decided again as a miss and
performed in its fill pass on memory's copy.

Data command
------------

``DC_ATOMIC`` reads both beats of the line from the array way, and
``DC_ATOMIC_LB`` reads them from the entry's line buffer line and writes the
array way. The command waits at the head of the queue until its operand slot
is ready. Both beats are read and corrected, and the word of the location
with the slot's fields goes through the ALU stage (``gw_data_atomic``). The
stage has registered inputs and outputs and takes a full cycle at 480 MHz,
because a 64-bit add or a compare and select takes over half the period, and
it lies on neither the read path nor the merge path. It adds in 32-bit
halves, with the upper half's sum formed for either carry in, and compares
in 16-bit quarters, because a 64-bit carry chain through the op select is
too slow for the layout estimate of the full design at 480 MHz, and so is a
32-bit compare that selects every bit of a MIN or MAX. Both beats are then
written back through the merge stage with their check bits encoded again,
so the command costs two reads, two writes and one idle cycle, like a merge.
The two beats as read (corrected) are written to the response slot only
once both have been checked. The command is done with its last array write.

======================================== ==================================================
Read finds                               Result
======================================== ==================================================
No error                                 Performed, both beats written back, old line sent
Single-bit error in either beat          Corrected, counted and logged as a read. Both
                                         beats are written back corrected, so no separate
                                         rewrite is started.
Double-bit error anywhere, with          Nothing sent, nothing written, done with the error
``clean_base``                           flag
Double-bit error in the location's word, Not performed. Both beats written back as read,
without ``clean_base``                   with uncorrectable check bits on the words that
                                         had them. The response beats carry
                                         ``o_rsp_wr_err``.
Double-bit error in another word,        Performed. Those words keep uncorrectable check
without ``clean_base``                   bits (poison), as in a partial write.
======================================== ==================================================

A double-bit error logs DATA_UNCORR with the line address as a read does. The
line buffer holds no check bits, so ``DC_ATOMIC_LB`` meets no data error.

Throughput
----------

Atomics on different lines of a bank are limited by the data array, at about
five array cycles each. Atomics on one line are limited by how soon the next
one can be decided. With the release at commit, the next atomic on the line
commits about nine cycles after the previous one, and the interlock holds its
command only if it reaches the head of the queue before the previous atomic's
write is done. Held until its array write instead, an atomic would free its
line about 17 cycles after the previous one. The figures are compared with the
targets under Budgets.

Open points
-----------

A failed clean-line atomic that is decided again keeps its response slot
while it waits for a token, a victim and a writeback slot, so a bank's
response slots can be held by such passes. No cycle of waits was found by
reading, because a token's return never waits on a response slot, but none
is proved.


I/O-coherent port
=================

The I/O port (``gw_io_port``) is an AXI4 slave with 128-bit data and 8-bit
ids. Its read side (``gw_io_rd``) and write side (``gw_io_wr``) each keep a
table of 16 bursts, split INCR and WRAP bursts into line operations at
64-byte boundaries, and hand them to the four banks through each bank's I/O
admission source. Line operations of any bursts run in all four banks at
once, because each bank has a queue, buffers and an admission offer of its
own.

Read side
---------

Read bursts are taken into any free row of the table, and their rows are
queued in acceptance order for the splitter. The splitter takes the oldest
burst that still has line operations to issue and issues one line operation
per cycle. Before a line operation is queued for its bank, the splitter
reserves one line of that bank's read buffer, so read data from the bank can
always be taken. A line operation whose bank has no free buffer line waits,
and the splitter with it. Each bank's queue offers its oldest line operation
for admission, and the grant returns the tracker entry that the port keeps
as the operation's tag. Read data is written into the buffer line of its
entry.

Bursts are answered one at a time, and the beats of two bursts never
interleave. A burst may start once every older burst of its id has sent its
last beat and the bank has reported its first line operation done. The
oldest open burst may then start at once. A younger burst must also have all
its line operations in buffer lines, because it could otherwise hold the R
channel while waiting for a buffer line that only the oldest burst can free.
An age arbiter chooses among the bursts that may start, one burst ahead of
the one being sent, so bursts follow each other without a gap. A read whose
bank is slow therefore holds back later reads of its own id, and reads of
other ids only while the splitter waits for a buffer line.

Within a burst, each line is sent once the bank has reported it done. All
beats of a line carry SLVERR if either of its bank beats or its done report
carried an error. A FIXED burst issues no line operation and returns AxLEN +
1 beats of SLVERR once its turn comes. The read data leaves through a
three-entry queue, so RVALID, RDATA and the other R signals come from flops.

Because buffer lines are reserved in acceptance order, the oldest open burst
always holds a buffer line or gets the next one freed in its bank, so the
read side cannot deadlock on its buffers.

Write side
----------

Write bursts are taken into any free row of the table, and their rows are
queued in acceptance order for the write data. WREADY is held low until the
address of the burst that the next beat belongs to has been accepted. Each
beat is merged into a line assembly register under its strobes, masked to
the byte lanes that its address and size allow. The beat that ends a line
(the last beat of the burst, or the last beat before the burst leaves the
line) writes the whole line, data and strobes, into a free line of the
write buffer of the line's bank and queues the line operation there, as
``OP_IO_WRITE_FULL`` if all 64 strobes are set and ``OP_IO_WRITE_PART``
otherwise. That beat is held off with WREADY low while its bank has no free
write buffer line. A WRAP burst that starts inside a line and wraps back to
it writes that line in two line operations. Beats of a FIXED burst are taken
and dropped.

AWUSER is kept in the burst's table row beside the burst. The port
registers STASH_CTRL where it enters, and the beat that ends a line reads
the stash bit and target of its burst's row and the target's enable from
that register. A line operation whose burst asks for a stash to an enabled
core is queued with its stash flag, and a full-line one is offered as
``OP_IO_STASH_FULL``. The flag, the target and the line stay with the write
buffer line. When the bank reports the line operation done without error,
the port registers a StashHint for the target in the next cycle and drives
it to the egress from that register, with the line taken from the buffer
line. A done report with the error flag drops the hint, so only the line
operations that were performed send one.

Each burst records the older bursts of the same id that were open when it
was accepted. Its line operations stay in their queues until each of those
bursts has all its line operations done, so writes with one id are
performed in acceptance order. A bank's queue keeps write data order, so a
line operation held for an older burst blocks only younger ones, and the
older burst never waits behind it. Younger line operations of other ids in
the same bank wait as well. A burst is complete when all its beats are in
and all its line operations are done. Complete bursts whose older same-id
bursts have been answered are answered oldest first through an age arbiter,
with SLVERR for a FIXED burst or when any line operation reported an error.
A write buffer line is freed when its operation is done.

Admission and sizes
-------------------

Each bank offers a read and a write line operation to the admission arbiter
in turn. An offer that is not granted is held unchanged until it is, so the
bank always sees a stable message. A line operation's message carries the
line address, with the transaction and way fields zero.

========================== ======================================================
Resource                   Size
========================== ======================================================
Read burst table           16 bursts (``IO_MAX_READS``)
Write burst table          16 bursts (``IO_MAX_WRITES``)
Read buffer                8 lines per bank (``IO_RD_LINES``), 16 x 256 flops
Write buffer               4 lines per bank (``IO_WR_LINES``), data and strobes,
                           2 x 4 x 288 flops, and per line the stash flag, the
                           target and the line address
Line assembly register     64 bytes and 64 strobes
R output queue             3 beats
========================== ======================================================

AWREADY and ARREADY rise two cycles after ``i_init_done`` is first seen high,
and WREADY follows the first accepted write address. All three are low in
reset. A burst that breaks the AXI4 rules is walked with its size clamped to
16 bytes and an illegal WRAP length taken as INCR, and an INCR burst that
crosses 4 KiB simply runs on. Both sides then split it alike and nothing
hangs, although its result is undefined.

Interface to the banks
----------------------

Bank ``b`` connects to element ``b`` of these packed arrays.
``IO_WD_LATENCY`` and ``beat_strb_t`` are in ``gw_pkg``. The port also takes
``i_init_done``, which the top level drives high once every bank has
finished its sweep.

================= ==== ================ ====================================================
Port on the port  Dir  Type             Description
================= ==== ================ ====================================================
o_adm_io_valid    out  logic            Line operation offered to the I/O admission source
o_adm_io          out  adm_msg_t        Op (``OP_IO_READ``, ``OP_IO_WRITE_FULL``,
                                        ``OP_IO_STASH_FULL`` or ``OP_IO_WRITE_PART``) and
                                        line address. The transaction, ``by_way`` and way
                                        fields are zero.
i_adm_io_grant    in   logic            Granted, and a tracker entry allocated in this cycle
i_adm_entry       in   trk_id_t         Entry allocated with any grant of this cycle
i_io_rd_valid     in   logic            Read data beat, never refused
i_io_rd_entry     in   trk_id_t         Entry of the read line operation
i_io_rd_beat      in   logic            0 for bytes 0 to 31 of the line, 1 for bytes 32 to 63
i_io_rd_data      in   beat_t           Data
i_io_rd_err       in   logic            The beat's line operation met an error (SLVERR)
i_io_wd_req_valid in   logic            Write data fetch
i_io_wd_req_entry in   trk_id_t         Entry of the write line operation
i_io_wd_req_beat  in   logic            Beat to fetch
o_io_wd_data      out  beat_t           Data, exactly ``IO_WD_LATENCY`` (2) cycles after
                                        the fetch
o_io_wd_strb      out  beat_strb_t      Byte strobes with that data, all ones for
                                        ``OP_IO_WRITE_FULL`` and ``OP_IO_STASH_FULL``
i_io_done_valid   in   logic            Line operation done, never refused
i_io_done_entry   in   trk_id_t         Entry of the line operation
i_io_done_err     in   logic            Not performed or met an error (SLVERR)
================= ==== ================ ====================================================

The bank must observe these rules:

* A read line operation delivers both beats, and reports done with or
  after its second beat.
* A write line operation fetches its beats between its grant and its done
  report. It may fetch a beat more than once. The fetch has no handshake,
  and the port answers each fetch.
* A write is reported done only when it is performed, so that every later
  access from any agent sees its bytes.
* An entry may be used again after its done report.

The port checks these rules with assertions, together with the AXI handshake
rules on both sides and the stability of the admission offers.

I/O port checks
---------------

The checkers ``gw_io_rd_check`` and ``gw_io_wr_check`` are bound into
``gw_io_rd`` and ``gw_io_wr`` in the I/O port and top-level testbenches and
in ``make formal``. They follow every accepted burst by its table row, with
its id, its length and the bursts accepted before it, and check that:

* no burst is taken into a row that is still open, and at most 16 read and
  16 write bursts are outstanding,
* every read beat leaves the buffer for the oldest open read burst of its
  id, the last beat is beat AxLEN + 1, and RLAST ends only a burst whose last
  beat was sent,
* write data goes to the bursts in address order, with WLAST on beat
  AxLEN + 1,
* every write response answers the oldest open write burst of its id, once,
  after all its beats are in and its line operations are done, and
* a StashHint leaves for a bank exactly in the cycle after each done report
  without error of a stash line operation of that bank, naming its line,
  and at no other time.

``make formal`` checks the read side and the write side each on its own, with
the admission mux of ``gw_io_port`` replaced by the bank rules above. Both
are bounded model checks with ABC ``bmc3``, to a depth of 14 cycles on the
read side (about 75 seconds) and 11 cycles on the write side (about 35
seconds), counting the reset cycle. They are not unbounded proofs. The harnesses use four ids, four
tracker entries per bank, bursts of one to four beats and a 256-byte address
space, and the write side leaves out data fetches, because no check looks at
data. The write harness drives WLAST from the checker's beat count and sends
data only for accepted addresses, so the WLAST part of the data order check
is tested only in simulation. AWUSER and STASH_CTRL are left free. Cover runs reach four open bursts on each side by cycle 7, the last
beat of a read burst that follows an older burst of its id by cycle 11, and
a write response that follows an older burst of its id by cycle 9 and a
StashHint by cycle 8, so the
order checks are exercised within the bounds. The 16-burst limit itself is reached
only in simulation.

Serving line operations in the bank
-----------------------------------

A granted line operation takes a shared tracker entry and enters the lookup
pipeline like a core request. The address CAM serializes it against every
other transaction on the line, so each line operation is atomic. An I/O entry
has no CompAck phase. It is freed once its last data command is done, and
the bank pulses ``o_io_done_valid`` with the entry and the error flag in the
cycle the entry frees, from the registered free pick. The entry can be
granted again from the next cycle.

=================== ================================= ==========================================
Operation           Case                              Work in the bank
=================== ================================= ==========================================
Read                Hit, no L1 owner                  ``DC_READ_IO``: array to the port
Read                Hit, L1 owner in E or M           SnpShared, then ``DC_WRITE_IO`` (snoop data
                                                      into the array and to the port, line dirty)
                                                      or ``DC_READ_IO`` without data
Read                Miss                              Token of the entry's partition, no victim,
                                                      refill into the line buffer, then
                                                      ``DC_LB_IO`` (line buffer to the port)
Full-line write     Hit                               SnpInv to every sharer, answers' data
                                                      dropped, then ``DC_IO_WRITE`` (port to array)
Full-line write     Miss                              Token of the entry's partition, no victim.
                                                      A writeback slot is reserved at commit and
                                                      ``DC_IO_WB`` fills it from the port, then
                                                      the slot is committed to memory with
                                                      ``o_wb_commit_paid`` set
Partial write       Hit                               SnpInv to every sharer, then ``DC_MERGE_LB``
                                                      over the owner's data or ``DC_MERGE`` over
                                                      the array line
Partial write       Miss                              Victim from the entry's way mask, token,
                                                      recall and refill as for a core miss, then
                                                      ``DC_MERGE_LB`` over the refill, installing
                                                      the line
Full-line stash     Hit                               As a full-line write hit
write
Full-line stash     Miss                              As a partial write miss up to the refill,
write                                                 which is not sent. The entry takes no
                                                      beats, and its fill pass sends
                                                      ``DC_IO_WRITE`` (port to array) and
                                                      installs the line
=================== ================================= ==========================================

Every write leaves the line dirty with directory I and no sharers, and a read
that took snoop data leaves it dirty with the owner in S when the owner kept a
copy. I/O hits and the partial-write fill update the pseudo-LRU order as core
hits do. A read that misses installs nothing, so reads of one uncached line
each read memory in turn.

A read miss in a set with a retired way sends ``DC_LB_IO`` with the command's
``io_err`` flag, and the data array sends both beats as zero with the error
flag, because the line buffer may still hold the entry's previous line. A
refill error on a read miss does the same and logs MEM_READ, as a core miss
does. A write miss in a set with a retired way, and a refill error on a
partial-write miss, leave the line unchanged (the victim's way stays
invalid) and report done with the error flag. The entry keeps "not
performed" in its error-grant flag and a data error from the done report of
its data command, and the done report carries the OR of the two.

A partial write hit that merges over the array line (``DC_MERGE``) sets
``clean_base`` in its command when the line was clean at the decision. If the
merge then keeps an uncorrectable word, its done report carries the error and
the entry runs one more pass instead of freeing. That pass (``PASS_UNLIST``)
invalidates the way without a writeback and lowers the partition's
occupancy, and the entry's done report carries the error. The merged beats
are already in the array, but the way is invalid, and the entry held the
line and the way until then, so no other operation saw them. Memory still
holds the line's value, because the line was clean.

A full-line stash write miss is a partial write miss without the memory
read. Its commit marks the result ``no_fetch``, so the write stage sends no
refill read, and the entry enters the miss phase with both refill beats
already counted. Its fill pass therefore follows the end of the eviction as
a refill's would, and sends ``DC_IO_WRITE``, which takes every byte from the
port and reads no array base, so the stale contents of the victim way are
never read, corrected or logged. It installs the line dirty with directory
I and the entry's partition and updates the pseudo-LRU order as the partial
write fill does. The entry makes the same passes as a partial write miss,
and it cannot meet a refill error. A stash line operation of any other kind
is performed by its plain operation, because the port offers it as
``OP_IO_WRITE_PART``, and the bank knows nothing of its hint.

A full-line write miss keeps its writeback slot in the entry's victim fields,
naming its own line without holding it as a victim line. It commits the slot
at least one cycle before it frees, so the writeback buffer holds back every
later refill of the line from the moment the port may see the done report.

The data array serves the seven I/O kinds with the read path it already has.
The port read kinds send both beats on ``o_io_rd_*`` from the output stage.
The write kinds fetch each port beat from the macro register stage, so that
it arrives ``IO_WD_LATENCY`` cycles later while the base beat is being
corrected, and register it. The cycle after the output stage merges the
strobed bytes over the corrected base and encodes the beat, with the poison
bit set for a word of an array base that was read with a double-bit error
and whose eight strobes are not all set. The cycle after that writes the
merged beat into the array ahead of the queue, as a scrub does. A merge
therefore costs the array two reads, two writes and one idle cycle, which
keeps a scrub of the next command from meeting the second merged write, and
other commands issue in between. ``DC_IO_WRITE`` passes through the merge
with every strobe set, and ``DC_IO_WB`` sends the registered port beat to the
writeback slot. The base read of a merge never starts the separate
single-bit rewrite, because the merged write replaces the row, but its
single-bit and double-bit errors are corrected and reported as usual. A
merge or full-line write hit is done with its last array write, and a port
read or ``DC_IO_WB`` with its second beat. Only the port read kinds, and a
merge over a clean base that keeps an uncorrectable word, report a data
error in their done report.

The I/O paths add these modules and functions:

=================== ==========================================================
Unit                Addition
=================== ==========================================================
Tracker             I/O entries without CompAck, freed with their done report.
                    Read-miss fills that install nothing. A writeback slot
                    held and committed by a full-line write miss.
Lookup pipeline     Token check without victim choice for read misses and
                    full-line write misses, writeback slot reservation at
                    commit for full-line write misses, the retired-set error
                    for I/O misses, and the new data commands.
Protocol engine     Decisions for the three operations in the request, snoop
                    and fill passes.
Data array          The port read and fetch paths, and the merge stage
                    (``gw_data_merge``), which selects bytes by strobe and
                    encodes through ``gw_data_ecc`` with its poison bits.
=================== ==========================================================


Maintenance engine
==================

The maintenance engine (``gw_maint``) runs one command at a time alongside
traffic. The control block starts it and holds the command registers stable
while it runs. The engine walks the range and offers each line operation to
one bank through the maintenance source of that bank's admission arbiter,
where it takes a shared tracker entry like any other work. An offer is held
until the bank takes it, and the next offer is made once MNT_RATE.INTERVAL
cycles have passed since the last one was taken. Because the engine does not
wait for an operation to end before offering the next, operations run in
several banks at once, up to the 16 shared entries of each bank.

An address range is offered line by line, each to the bank of its address.
A set and way range, and the whole cache, is offered set by set and way by
way, and each way goes to every selected bank in turn.

A set and way operation has no line address of its own. It carries its set
in the address, with the bank bits of the next bank and a zero tag, and
names its way separately. No line of its own bank has that address, so in
the tracker's line CAM it is chained only behind set and way operations of
the same set, and the lookup pipeline uses only the set. The operations of
one set therefore run one after another in each bank, while the banks work
in parallel. Because it is not chained with the work on the line its way
holds, the pipeline protects it in two ways. It finds its way claimed
whenever a live entry holds a claim on it, whether or not the way holds a
valid line, and then waits on the set until a way of the set is released.
And when an operation just ahead of it in the pipeline changes that way
after its decision read the row (an Evict removing a sharer, for example),
it is replayed. It then acts on whatever the way holds. Invalidate and Flush
clear a retired way, and Clean leaves it.

Clean sends SnpShared to an L1 owner, takes any modified data into the line
and writes the dirty line to a writeback slot, leaving it valid and clean.
Invalidate recalls every L1 copy and drops the line. Flush recalls, writes
dirty data back and drops the line. A set and way operation snoops and writes back with the line its way
holds. Its request pass returns that line (tag, set and bank) with the
result, and the entry keeps it in its victim address field, so its snoops and
its writeback carry the line instead of the placeholder. Snoop answers are
matched to the entry by the L2 transaction id and carry no address. The entry
keeps its claim on the way from the request pass until it frees, so no other
operation reaches the line in between.

Each bank pulses a done signal when an entry of the maintenance source is
freed, and the engine counts operations taken against operations ended. A
line operation takes its writeback slot when it commits, long before its
entry is freed and before the memory write completes. The engine therefore
follows every writeback slot of every bank from its allocation to its write
response (routed by write id as in the memory interface) or its release
unwritten. When the last operation of a Clean or Flush has ended, it records
the slots then open and completes once each of them has closed. This covers
the command's own writebacks and every earlier writeback of its lines, at
the cost of also waiting for unrelated ones, and later traffic cannot delay
it. An Invalidate completes when its last operation ends. Status and the
completion interrupt are raised only then.

A Load walks an address range like the other operations and offers each line
to its bank with the bank operation ``OP_MNT_LOAD``. The bank finds MNT_CTRL.PART
on its own port, registered like the way mask, and admits the line operation
in that partition. Because a Load can displace a line from a locked way and
write it back, it completes by the rule of Clean and Flush. A bank that ends
a Load without its line in a locked way raises its short signal with the
line operation's done. The engine registers the OR of the four banks and
passes it to the control block, so two short lines in one cycle arrive as
one report. The report therefore reaches the control block at least a cycle
before the command completes.

Control block
=============

The control block is an APB slave holding the partition map, the per-partition
way masks, slot quotas and bandwidth budgets, the maintenance registers, the
tracker timeout, the per-partition occupancy and miss counters, the error
logs and the interrupt status and enable. It also keeps the maintenance
command registers and status, and starts the maintenance engine. Banks, the memory interface and the
ingress report events to it (error kind, line address and a short info field),
and it keeps the logs and counters. The partition map and slot quotas are
sampled by work at admission. The way mask is read at each victim choice, and
the tracker timeout applies to every live entry. The register
map and the error behaviour are in the interface specification.

================== ==========================================================
Module             Contents
================== ==========================================================
gw_ctrl_regs       APB phases, address decode and read values, the
                   configuration and maintenance registers
gw_ctrl_errors     Event sort by kind, interrupt status, enable and overflow,
                   the error logs and the correction counts, ``o_irq``
gw_ctrl_counters   Occupancy and miss counters of each partition, the
                   StashHint counters and LOCK_REPLACED
================== ==========================================================

STASH_CTRL goes to the I/O port, which registers it again, so a write
applies to line operations queued from the third cycle after its access
phase. The egress's sent and dropped pulses of the four banks are
registered in ``gw_ctrl_counters`` and added to their counters in the next
cycle. The lock replacement pulses of the banks take the same path into
LOCK_REPLACED. Every event counter, including the correction counts of
``gw_ctrl_errors``, adds its events with the one saturating function
``count_saturate`` of ``gw_pkg``.

WAY_LOCK leaves the control block from its register, like the way masks,
and each bank registers it again, so a write applies to every victim choice
from the third cycle after its access phase. The refusals of WAY_LOCK and
WAY_MASK writes are decided in the setup phase from the registers and the
write data. A WAY_LOCK write is compared with the masks of all eight
partitions at once, and a WAY_MASK write with the current lock.

LOAD_SHORT is set by a short report and cleared by an accepted START. If the
two fell in one cycle, the START would win. They cannot meet, because a
report only arrives while a command runs and START is refused while BUSY,
and an assertion in ``gw_ctrl_regs`` checks this.

``gw_ctrl_regs`` decodes every write from the address taken in the setup
phase and passes the two submodules a write strobe for each register they
hold. Every register, counter and status bit that a write changes is loaded
at the end of the write's access phase, so a read in the next transfer
returns the new value. CUR_DISTANCE is the only read value held in another
unit (see Prefetcher, Control block).


Reset and initialization
========================

Reset clears all control state. After ``i_rst_n`` rises each bank writes its
tag, state and sharer arrays to invalid, one set per cycle, and no port
accepts a transfer until every bank has finished. The data array, line
buffers and the other data RAMs are not cleared, because nothing reads them
before writing them.


RAMs
====

Every RAM sits behind ``gw_ram_1p`` (single port), ``gw_ram_2p`` (one read
and one write port) or ``gw_regfile`` (a flop array of up to 4,096 bits with an
unregistered read). In ``gw_ram_1p`` and ``gw_ram_2p`` an array of up to 4,096
bits is built from flops. A larger one is tiled onto the ASAP7 macro shape
that gives the smallest area, ``fakeram7`` macros for single-port arrays and
``fakeregfile`` macros for two-port arrays. The ``fakeregfile`` macros have a
per-bit write mask (``wmask_in``), which the wrappers tie high because every
write is a whole row. Only the ``fakeram7`` macros lack a write mask. The
project has its own simulation models of those macros, in which the storage
array is named ``mem``. The counts below are per bank at the default of 512
sets.

===================== ============= ====== =======================================
Array                 Size          Ports  Implementation
===================== ============= ====== =======================================
Tags with SECDED      512 x 512     1R1W   32 fakeregfile 128x64
State and pseudo-LRU  512 x 79      1R1W   8 fakeregfile 128x64
Sharer vectors        512 x 128     1R1W   8 fakeregfile 128x64
Data                  16,384 x 256  single 64 fakeram7 256x256
Data check bits       16,384 x 32   single 8 fakeram7 2048x39
Line buffer           64 x 256      1R1W   4 fakeregfile 64x64
Writeback buffer      32 x 256      1R1W   6 fakeregfile 32x46
Response buffer       2 x 16 x 256  1R1W   2 ``gw_regfile`` flop arrays
===================== ============= ====== =======================================

A tag row holds 16 ways of 32 bits (23 tag, 3 partition, 6 check). A state
row holds 16 ways of 4 bits (valid, dirty, directory state), the 15
pseudo-LRU bits and 16 prefetched bits. A sharer row holds 16 vectors of 8 bits. The ingress credit
buffers, the operand stores (8 x 141 bits per bank) and the other small
queues are flops.


Budgets
=======

These estimates size the design against the specification's targets. The
measured figures come from the tests that the README lists.

Hit bandwidth
   The target is 85% of 128 bytes per cycle, 1.7 lines per cycle, or 0.425
   hits per cycle in each bank. A hit costs one pipeline operation and the
   core's later Evict another, so a bank issues 0.85 operations per cycle
   against a limit of one. The data array spends two cycles per hit and is
   85% busy. On the egress each core needs 0.425 beats per cycle against the
   0.8 its channel offers at 20% backpressure, and a response slot is held
   about ten cycles, so a bank uses about 4.3 of its sixteen on average.

Tracker occupancy
   A hit holds its entry for about 30 cycles, until its CompAck. At about 0.5
   transactions per cycle per bank, with the Evicts, that is about 15 of the
   32 entries.

Misses
   The two memory ports carry one line per cycle between them. With 60 cycles
   of memory latency and about 20 inside the block, 80 lines must be in
   flight, 20 per bank, within the 32 entries.

Isolation
   A 192 KiB working set is 3,072 lines, well within the 8,192 lines of a
   four-way partition, and victims never leave the requester's way mask, so
   the pointer-chasing core keeps its lines. With memory saturated, each bank
   takes 0.25 streaming fills per cycle, which keeps its data array 50% busy,
   and its pipeline runs about 75% busy with the lookup, fill and Evict of
   each miss. The chaser's hit then waits about 1.5 cycles at issue and about
   one cycle at the data array, about 2.5 cycles on a 14-cycle hit, a ratio
   of about 1.18 against the limit of 1.25. Follow-ups ahead of new work and
   a full data command queue are what can break this, and the isolation test
   reports the measured ratio with the partition configuration it uses.

Prefetching
   A streamed line costs three passes without prefetching (lookup, fill and
   the core's Evict) and four with it (the prefetch's lookup, its fill, the
   demand hit and the Evict). At memory saturation that is 0.75 against 1.0
   passes per cycle per bank, so a bank admits a prefetch only while at most
   8 of its last 16 cycles started a pass. With seven cores streaming, the
   banks' pipelines are above that limit most of the time and the
   prefetcher mostly stands aside, which keeps the isolation figures. A
   prefetch holds a shared entry for about 80 cycles, and the rule of four
   free shared entries and the partition's quota keep a prefetching
   partition to no more entries in flight than its misses would hold.

Fairness
   Each bank grants admissible cores in age order, each core keeps two entries
   in every bank, and with equal budgets the regulator serves partitions
   evenly.

Far atomics
   An atomic costs one pipeline pass on a hit and adds no Evict, and it holds
   its entry for that pass and its data command. The command costs the data
   array about five cycles (two reads, two writes and one idle cycle), so
   atomics spread over the lines of one bank are limited to about one every
   five cycles, against the target of at least one every 8. With the release
   at commit, atomics on one line follow each other about every nine cycles,
   against the budget of 16 cycles per atomic for eight cores each keeping one
   ADD outstanding on a shared counter. Held until the array write, the loop
   would be about 17 cycles and miss it. The operand stores are eight slots of
   about 140 bits per bank, 4.5 Kbits of flops in all.

Timing at sign-off
------------------

The figures of this section are of the latest ``make synth`` and
``make pnr`` runs, which the README's results name.

The full design meets 480 MHz in ``make synth`` only by the layout estimate,
which places the netlist and buffers its wide nets (+46.0 ps, from the
atomic ALU's operand register ``operand_r`` through its compare to its
result ``o_value``). With an ideal clock and wide nets unbuffered it misses
by 1,030 ps. The table gives the worst slack by unit in that view. A path
between two units counts for both.

==================== ========= ========== ===============================================
Unit                 Ending    Starting   Worst path ending in the unit
==================== ========= ========== ===============================================
Data array           -1030 ps  -1030 ps   ``merge_copy_r`` to a data macro's write data
Lookup pipeline      -427 ps   -167 ps    the tracker's ``issue_r`` to ``s2_rel_r``
Tracker              -328 ps   -427 ps    ``issue_r`` to itself
Prefetcher           -315 ps   -315 ps    ``update_core_r`` to ``pf_r``
Egress               -197 ps   -197 ps    ``cut_core_r`` to ``rspdn_data_r``
I/O port             -197 ps   -197 ps    the read side's ``split_active_r`` to a bank
                                          queue
Memory interface     -188 ps   -188 ps    a read queue's ``rd_ptr_r`` to another bank's
                                          ``empty_r``
Core ingress         -160 ps   -100 ps    an I/O write queue's ``rd_ptr_r`` to a PutM
                                          job queue
Bandwidth regulator  -143 ps   -143 ps    ``full_r`` through the gain's adder to
                                          ``level_r``
Maintenance engine   -91 ps    +331 ps    an I/O write queue's ``rd_ptr_r`` to
                                          ``valid_r``
Control block        -42 ps    -42 ps     ``pf_useful_count_r`` to itself
==================== ========= ========== ===============================================

The regulator's full flag takes the spends of parked tokens from the banks'
commit stages in the same cycle. That path, from a commit stage's
``s5_way_r`` through ``o_tok_spend`` and the count of parked spends to
``full_r``, has -6 ps with an ideal clock and is not among the worst of
either unit.

``make synth`` times the release of the reset as well. The constraints leave
``i_rst_n`` untimed until the placer has buffered the net, and synthesis
takes that exception back because its layout estimate buffers the net in the
same way. The reset runs from the port to every register of the design with
no register stage on the way, so each of its paths starts at the port's input
delay. The estimate of the whole design counts these paths, and the summary
of ``make synth`` gives the worst of them by the estimate, where the estimate
lists one, and with an ideal clock. In the latest run they were +107.6 ps by
the estimate and +150.9 ps with an ideal clock.

Port constraints
~~~~~~~~~~~~~~~~

The constraints (``syn/constraints.sdc``) serve both ``make synth`` of the
full design and ``make pnr`` of one bank. The clock ``i_clk`` has a period of
2,083 ps (480 MHz), a setup uncertainty of 60 ps and a hold uncertainty of
20 ps. Every data port has a budget of 30% of the period for the logic
outside, and the hold limits assume that an input changes no earlier than
5% of the period after the edge and that the register taking an output has
no hold time:

==================  ========  =========
Port delay          Maximum   Minimum
==================  ========  =========
Inputs              624.9 ps  104.15 ps
Outputs             624.9 ps  0 ps
==================  ========  =========

The registers that drive the inputs and take the outputs hang on the same
clock tree as the bank's own, so the port delays count from the edge at
those registers, not from the edge at ``i_clk``. They are referenced to the
virtual clocks ``port_clk`` (input delays and the maximum output delay) and
``output_hold_clk`` (the minimum output delay), of the same period, whose
source latency stands for the insertion delay of the tree. Before the tree
is built, ``i_clk`` has the same value as ideal latency (a nominal 300 ps),
so synthesis and placement see the two cancel. After clock tree synthesis a
hook of the layout (``syn/cts_latency.tcl``) measures the tree at each
corner and sets the latency before it repairs timing, and the sign-off sets
it again from the routed tree for each corner in turn
(``syn/port_latency.tcl``). The insertion delay of a corner is taken as the
middle of the earliest and the latest arrival of ``i_clk`` at the register
clock pins, so a register outside is assumed to sit in the middle of the
tree, and the clock uncertainty stands for its skew to the bank's registers.

Repair takes one latency for all corners. It uses the slow corner's for
``port_clk``, where setup is at stake, and the fast corner's for
``output_hold_clk``, which would otherwise pad every output at the fast
corner. Input hold at the fast corner and output hold at the slow corner
therefore read better during repair than they are, and only the sign-off,
which times each corner with its own insertion delay, shows them exactly.
The hook also measures the tree on estimated wires. In the latest run it
found 432.94 ps at WC and 267.16 ps at BC, and the routed tree came out 39
and 28 ps earlier.

A reference pin (``set_input_delay -reference_pin``) on a register's clock
pin would follow each corner by itself, but it ties every port to one
register, whose arrival moves with any local change of the tree and whose
name differs between the bank and the full design. The virtual clocks work
unchanged in synthesis and layout and need only the two scripts above.

Layout of one bank
~~~~~~~~~~~~~~~~~~

``make pnr`` lays out one bank (``gw_bank`` at ``SETS=64``) and signs it off
at the slow corner WC and the fast corner BC. In the latest run it was
routed with no unrouted net and no DRC violation, and the routed netlist was
proved equivalent to the RTL. It holds 26 macros and 145,697 standard cells,
of which 2,613 are hold buffers (2,011 inserted after clock tree synthesis
and 602 after global routing). The insertion delays and worst slacks were:

=======================  ==================================  ==================================
Figure                   WC                                  BC
=======================  ==================================  ==================================
Insertion delay          393.49 ps (360.60 to 426.37 ps)     239.56 ps (214.17 to 264.95 ps)
Worst setup              +162.16 ps, ``i_adm_core[231]`` to  +470.23 ps, ``i_adm_core[140]`` to
                         ``o_adm_entry[0]``                  ``o_adm_entry[0]``
Setup, into a register   +215.49 ps, the atomic ALU's        +831.00 ps, ``i_rspup[259]`` to
                         ``old_r[32]`` to ``o_value[30]``    the data array's
                                                             ``lb_wr_data_r[175]``
Worst hold               +42.77 ps, the pipeline's           +8.17 ps, the data array's
                         ``s4_op_r[15]`` to the commit       ``mac_ctl_r[17]`` to
                         stage's ``s5_op_r[15]``             ``sel_ctl_r[17]``
Hold, register to port   +71.25 ps, to ``o_pf_event[24]``    +18.73 ps, to ``o_pf_event[24]``
=======================  ==================================  ==================================

The worst setup path of the slow corner runs through the bank from the
admission port of a core to the entry it is given. Half the span of the
tree is 33 ps at WC and 25 ps at BC, so a register outside at either end of
the tree would move a port's slack by up to that much. At WC this is less
than the setup uncertainty of 60 ps. At BC it is 5 ps more than the hold
uncertainty of 20 ps, and the worst port hold slack there (+18.73 ps) leaves
room for it.

Protocol models
===============

The protocol and the bank pipeline were model-checked with two Murphi models
before the bank was written, as described in *Gromwell-L2 protocol models*.
Each counterexample found there was written up as a directed test case, and
the open points of the bank section list the model decisions that the RTL
does not yet follow.
