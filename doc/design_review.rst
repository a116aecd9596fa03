==========================
Gromwell-L2 design review
==========================

The plan was reviewed before design work by reviewers who had no part in it
and who read only the requirements and the plan. They worked concrete cases
through it step by step (operations meeting on one line, set or resource, full
queues, errors and resets in mid-operation), recomputed its budgets, and
reported only faults they could show with a failing case.

Every finding below was accepted, and the fix is part of the architecture
described in *Gromwell-L2 architecture* and of the rules in *Gromwell-L2
interface specification*. The last column names the tests and runs that
cover each one and gives their status on the design today. Runs that are
not lines of the test list are marked as one-off runs. A failing test stays
in the suite and is listed among the known issues of the repository.
"Not built" names a test that cannot be written until the block it needs
exists, or that has not been written yet.

First review
============

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - A miss picks way 3 (line V) as its victim while a ReadShared for V,
       which passed the tracker CAM a few cycles earlier, hits way 3 and is
       granted DataS. The fill then overwrites way 3 and the core holds V with
       no directory entry. Two misses in one set can also pick the same way,
       and a set and way flush can act on a way that a live entry owns.
     - High
     - The busy-way mask is read one stage before the decision and the claims
       of operations still ahead are merged by bypass. A hit on a claimed way
       is linked behind the claiming entry, and a set and way operation on
       one waits on the set with its way withheld. Victim choice excludes
       the same ways.
     - Bank case ``hit_on_victim`` (a hit just after its way is chosen as
       victim, two misses to one set back to back), passing.
       ``top_dr1_victim_hit``, passing. Pipeline model in ``make model``,
       passing. Random set and way commands under traffic run in
       ``top_mnt_traffic_s1`` and ``_s2``, passing. Bank case
       ``withheld_flush`` (a set and way Flush behind a hit) and
       ``top_bound_mnt_claimed`` (set and way Flushes on ways that misses
       keep claiming), passing.
   * - 2
     - An I/O write of 16 bytes to a line held in M by a core is placed in the
       entry's line buffer slot. The owner's snoop data then overwrites the
       whole slot, because the slot is written in whole beats, and the I/O bytes are
       lost while OKAY is returned. A partial-write miss loses its bytes to the
       refill the same way.
     - High
     - Write data and strobes stay in the I/O port. The merge is a
       read-modify-write in the bank's data path once the base line is
       complete, and the check bits of the line are re-encoded.
     - ``top_io_directed`` (partial writes to a line in M in an L1, to an L2
       hit and to a miss, each checked byte by byte against the reference
       model), passing. Bank case ``io_lines``, passing.
   * - 3
     - Banks published only an "admissible" flag, so two sources seeing one
       free shared entry both sent, and one message found no entry. With every
       core busy on a bank, the I/O port and the maintenance engine lost every
       race for a freed entry. A slot quota of zero for the I/O partition hung
       every I/O transfer.
     - High
     - One admission arbiter per bank (an age matrix over the cores, the I/O
       port and the maintenance engine) grants only when an entry is free and
       allocates it in the same cycle. The I/O port may always hold one shared
       entry per bank.
     - ``top_dr3_bank_saturate`` (every core on one bank), passing.
       ``top_dr3_mnt_saturate`` (address and set and way maintenance
       commands complete while every core saturates bank 0), passing.
       ``top_io_saturate`` (I/O reads and writes complete while every core
       saturates one bank, and again with the I/O partition's slot quota at
       zero), passing.
       ``age_arbiter`` and the proof of the arbiter's wait bound in ``make
       formal``, passing.
   * - 4
     - A partition with a low rate misses on a set holding another
       partition's hot line V, claims V as victim, recalls it and then waits
       for tokens. Every access to V waits behind the throttled partition, and
       a FIFO read queue stalls all partitions behind one read without tokens.
     - High
     - Tokens go to a per-bank stock for each partition and are spent at the
       decision stage before a victim or writeback slot is claimed. A miss
       without a token waits holding nothing. Every read queued at the memory
       interface already holds its token. A zero rate is refused.
     - Not built: a top-level test of a throttled partition missing on sets
       that hold another partition's hot lines, with that partition's latency
       checked. ``bw_regulator`` (rates, bursts, spare lending and writeback
       debt), passing. ``top_isolation`` passes with budgets unlimited.
   * - 5
     - A double-bit tag error hits a way holding a dirty line owned in M by a
       core. Treated as a miss, the owner's PutM is dropped as stale, another
       core gets the old line from memory, and the later eviction writes the
       data to whatever address the corrupted tag names.
     - High
     - A double-bit tag error on a clean way with no L1 copy invalidates the
       way. Any other way is retired, misses in its set get error grants, a
       PutM finding no line in the set is logged and dropped, and a set and
       way invalidate clears the way. Both cases log a fatal error.
     - Bank case ``tag_errors`` (double-bit tag errors on a clean unshared way
       and on a dirty way owned by a core), passing. Bank case
       ``set_way_tag_error`` (a set and way Invalidate that finds the error on a
       dirty way leaves it retired, and a second one clears it), passing.
   * - 6
     - Entry E0 misses on A with victim V and has a single successor field. A
       request for V links behind E0, a request for A then also finds E0 as
       the last entry, and one of the two is never replayed. A request that
       matches an entry in its freeing cycle, or a set-wait registered as the
       set's last entry frees, loses its wake-up the same way.
     - High
     - Two successor fields per entry, one per line. The victim line is
       released when the eviction ends. Link and free are one atomic step, and
       a match on a freeing entry goes straight to replay. Set-waits are
       re-checked on every way release in the set.
     - Bank cases ``chains`` (requests to the request line and the victim
       line of one miss, a request in the cycle its blocker frees) and
       ``set_full``, passing. ``top_dr6_busy_set``, passing. ``tracker``, passing.
       The step checks of the tracker's progress harness at two entries,
       bounded to 24 cycles in ``make formal`` and unbounded in ``make
       formal_progress``, passing. They show that no entry waits for a
       wake-up that never comes while no other entry holds it up. Not
       built: a proof that every entry is freed within a bound.
   * - 7
     - With one in-order bank input and a data pair reserved at issue, a read
       cannot issue right after another read and the Evict behind it cannot
       overtake, so a read and Evict pair costs 2.5 cycles. That caps hit
       bandwidth at 80% of 128 bytes per cycle against the 85% target.
     - High
     - A data command queue fed from the decision stage serves the data array,
       so issue runs at one operation per cycle and tag-only operations issue
       while the data array is busy.
     - ``top_bandwidth`` in ``make test``, passing.
   * - 8
     - Every lookup reserved a data pair at issue in case it hit, so a
       streaming miss used four data cycles. At memory saturation that filled
       every bank's data array, and the pointer-chasing core's hits waited
       behind the streams at about three times their standalone latency.
     - High
     - Data is scheduled at the decision stage only for operations that move
       data, so a miss costs only its fill, 50% of the data array at memory
       saturation. The isolation arithmetic is part of the budgets.
     - ``top_isolation`` in ``make test``, passing, with its partition
       configuration printed.
   * - 9
     - The egress budget counted 6.4 beats per cycle as lines. Acknowledgements
       of clean evictions doubled the rsp down load, an eight-line response
       buffer reserved at issue was full about 30% of the time, and two rsp
       down credits per core cannot carry 0.425 messages per cycle over a
       credit loop of four to five cycles.
     - High
     - A clean eviction is an Evict with no answer, kept in order with the
       core's later requests to the bank. The response buffer holds sixteen
       lines reserved at the decision stage, with a separate queue for
       responses without data. Targets are measured with eight rsp down and
       four fwd credits per core.
     - ``top_bandwidth`` at eight rsp down and four fwd credits per core,
       ``top_evict_race`` (Evict followed at once by a request for the same
       line, and Evict crossing a snoop) and ``top_credits_min``, passing.
   * - 10
     - The decision stage of a miss had the set-row bypass, the busy-way mask,
       the way mask, invalid-first selection, pseudo-LRU under the mask, the
       victim field select and the recall decision in series, about 30 logic
       levels against about 25 that fit in 2.083 ns at the slow corner.
     - High
     - The busy-way mask is registered a stage earlier, victim choice has its
       own stage after the hit decision, and the set row is written a stage
       later with the bypass extended to match.
     - ``make synth`` of the full design and ``make pnr`` of one bank. Their
       latest figures, and the paths that still miss, are in the README's
       measured results and known issues.
   * - 11
     - Found in layout, not by the review. The bank's ports have a minimum
       input delay of 5% of the period while the clock reaches the registers
       several hundred ps after the edge, so every short path from a port
       gets hold buffers, and where a port's net also starts a long path into
       wide state, those buffers sit on the long path. The admission valids
       reached the tracker's 496-bit age matrix and the 6,816 bits of entry
       state in the grant's cycle, the rsp up match selected the line buffer
       macro's write data, and the commit stage decoded the write stage's
       claim and walked the victim tree before the writeback slot port.
       ``make pnr`` missed slow-corner setup by 28.5 ps, on a path from
       ``i_adm_core_valid[6]`` into the age matrix through 39 buffers
       (1,291 ps, mostly from hold repair).
     - High
     - The age matrix and the entries take an allocation a cycle later from
       registers, and until then their readers see the new entry as if it
       were loaded (the entry allocated in the previous cycle is the
       youngest). The line buffer's write port is registered. The write
       stage's claim is a mask register, the victim is also given one-hot,
       and each way's writeback need is registered a stage ahead.
     - ``make pnr``: slow-corner setup +55.9 ps, hold +41.9 ps, fast-corner
       setup +420.1 ps and hold +9.2 ps, routed clean and equivalent, and
       +51.4 ps at the slow corner before the commit stage's registered
       claims were merged. The clock tree stage's hold repair found 2,367
       endpoints below the margin and added 11,120 buffers, against 4,321
       and 13,296 in a run on the design before the change that was
       stopped after that stage. Every line of the test list, run in parts
       through the test runner, passing before the merge, and ``bank``, ``top_latency`` (14 cycles) and
       ``top_bandwidth`` (95.1%), ``tracker``, ``bank_reserved_hit``,
       ``data_array``, ``top_all_mix_s1``, ``top_evict_hazard_s1`` and
       ``top_bound_tokens`` after it. The tracker tasks of ``make formal``,
       passing before and after the merge. Before it, ``n2_step_bmc`` ran
       past its 600 s limit on the loaded machine and passed when run again
       without the limit.

Second review
=============

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - Miss M and hit Y are in one set, and Y issues one cycle after M. Y hits
       clean way 3, which has no L1 copy. Y decides in the same cycle in which
       M chooses its victim, so it cannot see the choice, and M can choose way
       3. Y grants DataE while M evicts way 3 without a recall, and the core
       holds a line the directory has lost.
     - High
     - A hit commits (data command, grant, directory change) one stage later,
       after its way is compared with the registered victims of the
       operations ahead. A hit on such a way waits behind the miss. The first
       beat then leaves in cycle 14, the limit.
     - Bank case ``hit_on_victim`` (hits one cycle behind a miss in the same
       set), passing. Pipeline model in ``make model``, passing.
   * - 2
     - A core has two L1 caches behind one port and one sharer bit. Its data
       cache evicts line A, still held by its instruction cache, and the Evict
       removes the core from the directory, so a later write by another core
       never invalidates the stale instructions. When the data cache owns A in
       M and the instruction cache misses on it, the ReadShared comes from the
       owner, is dropped as a protocol error, and the fetch hangs.
     - High
     - New core rules. Evict or PutM is sent only when neither L1 keeps the
       line, a snoop acts on both L1 caches, and a miss on a line held by the
       other L1 is resolved inside the core.
     - ``top_split_l1_s1`` to ``_s8`` (eight directed rounds of this case,
       then random traffic, with an instruction and a data cache per core),
       passing.
   * - 3
     - A core reads a line with a double-bit data error and gets DataE with
       the error flag, and the directory lists it as owner. If it discards the
       line, its next ReadShared comes from the owner and hangs as a protocol
       error. If it keeps flagged lines, a memory read error (nothing
       installed) leaves it with an unlisted E copy while another core can
       also get E.
     - High
     - A grant with the error flag leaves the requester without a copy, and
       the L2 removes the requester from the directory before the transaction
       ends.
     - ``top_mem_err`` and bank case ``mem_error``, passing.
       ``top_data_error`` (a line with a double-bit data error read twice by
       one core, then by another, then written), passing.
   * - 4
     - Software starts a whole-cache flush before power-down. An eviction
       counts as ended once the data is in a writeback slot, so the last line
       operation can end with up to 64 lines still waiting for their memory
       writes. The completion interrupt is raised and power is removed before
       they reach memory. A line evicted by traffic just before the flush
       reached its set is lost the same way.
     - High
     - A Clean or Flush completes only after the write responses of its own
       writebacks, and of every earlier writeback still buffered for the lines
       it covers, have arrived.
     - ``top_mnt_flush_all`` (a whole-cache Flush with write responses
       delayed up to 200 cycles, memory checked when the interrupt rises),
       passing. The ``maint`` unit test checks the completion rule against
       writebacks open at the last line operation, passing.
   * - 5
     - A line has a double-bit error in word 0 and an I/O master writes four
       bytes of word 1. The merge re-encodes the check bits of the whole line,
       so word 0 keeps wrong data with matching check bits and the next load
       of it gets wrong data without the error flag.
     - High
     - The merge writes uncorrectable check bits for every word that was read
       with a double-bit error, unless the write replaces all eight of its
       bytes.
     - ``top_io_data_error`` (a partial I/O write into a line with a
       double-bit error in another word, then a core read of both words),
       passing. ``data_array`` unit cases on words partly and fully
       overwritten, passing.
   * - 6
     - Way 5 holds dirty line A and its tag takes a double-bit error. The
       pipeline rule retires the way, but the error table said it is the first
       victim. Built from the table, the next miss in the set evicts way 5 and
       either writes the data to a wrong address or discards it, and a later
       read of A gets old data from memory with no error flag.
     - High
     - The error table now follows the pipeline rule. A clean way with no L1
       copy is invalidated, and any other way is retired and never chosen as
       a victim.
     - Bank case ``tag_errors`` (a dirty owned way is retired and misses in
       its set get error grants), passing.

Review of the rebuilt tracker
=============================

The tracker was rebuilt as one module per entry, driven by per-entry event
vectors, with the relations between entries of one line kept as state. Its
structure (the transaction tracker section of *Gromwell-L2 architecture*) was
reviewed before the RTL by a reviewer who read only the requirements, the
specification and that section, and who worked link and free in one cycle, a
steal during a release, a hand-off while a victim registers and a set wait
registered as the set's last way frees, among other cases.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - A miss ends its eviction of V in the cycle a new request for V passes
       the CAM. The request links behind the releasing holder, whose release
       read the empty successor field, so the request is never run and V
       hangs.
     - High
     - The CAM leaves out victim holders releasing in that cycle, so the
       request becomes the head of V.
     - Assertions ``a_vic_link_free`` and ``a_vic_succ_line`` in every
       simulation. ``tracker``, ``bank`` and the pipeline model in ``make
       model``, passing. The one-owner proof of ``make formal``, unbounded at
       two and three entries, with ``a_vic_succ_waits`` and
       ``a_victim_line_heads`` among its invariants, passing.
   * - 2
     - A committed head frees and hands its successor to the victim holder
       named in its ``hand`` field, while that holder's eviction ends in the
       same cycle. The successor is written into a field nobody reads.
     - High
     - A hand-off to a holder releasing in the same cycle makes the successor
       ready instead.
     - Assertion ``a_hand_held``, and the cover of a hand-off in ``make
       formal`` (three entries), passing. The one-owner proof of ``make
       formal``, unbounded at three entries, with ``a_hand_done_head`` among
       its invariants, passing.
   * - 3
     - A clean victim is released in the cycle after it registers. The steal
       or ``hand`` step acts on the registration one cycle later and parks a
       head behind an entry that no longer holds the line.
     - High
     - The step is skipped when the holder is releasing or has released.
     - As for finding 2. Pipeline model in ``make model``, passing.
   * - 4
     - A waiter woken by a freed response slot, writeback slot or token holds
       no reservation, and hits already in the pipeline can take the resource
       first, so an entry's life has no stated bound.
     - Medium
     - The response slots of each core, the writeback slots and the tokens
       of each partition have one reservation each, given to the oldest
       waiting entry. The commit stage refuses the resource to every other
       pass while its holder or any waiter exists, and the holder alone is
       woken. A set and way operation that waits on its way withholds it
       from victim choice and from new requests. The specification states
       the life bound, and the tracker can assert it in simulation.
     - Assertions on the holders and wakes in every simulation. ``bank``
       and ``tracker`` on four seeds, passing. ``top_random_mix_s1`` and
       ``top_credits_min`` were run once with the bound assertion enabled,
       before the set reservation and the T_F and T_M terms, and passed (a
       one-off run; their lines in the test list run without it). The stress tests ``top_bound_rsp_full``
       (one core's response slots used up), ``top_bound_wb_full`` (every
       writeback slot of a memory port busy) and ``top_bound_tokens`` (one
       partition starved of tokens while others lend), each on two seeds
       with the bound assertion enabled, passing. Misses waiting on a set
       hold the set reservation of the later review. The step checks of
       ``make formal`` (bounded) and ``make formal_progress`` (unbounded), at
       two entries, passing. Their harness lets newer passes take a woken
       waiter's resource as the pipeline can, and they show that no entry
       stalls, not that a waiter is served within a bound.
   * - 5
     - The timeout reporting bound was not stated. With a short timeout the
       reports of freeing entries starved the sweep, and a flood of protocol
       errors stops timeout reports.
     - Medium
     - The specification states the bound (64 cycles, or 256 while the bank
       reports other errors). Each entry counts its age, and an entry that
       owes a report is freed only after the report. Timeout reports are a
       source of their own in the bank's error merge, which serves its
       sources round-robin, and the report waits until the merge takes it,
       so other errors delay it but never drop or starve it.
     - ``tracker`` (three timeout settings under traffic, every report
       checked against the bound, and a stretch with reports taken one cycle
       in four, checked against 256 cycles), passing. Bank case
       ``timeout_flood`` (a timeout during 500 stray CompAcks), passing.
       ``top_timeout_flood`` (a core floods one bank with stray CompAcks
       while its own entry there times out, checked against 256 cycles),
       passing. Assertion ``a_pick_within_sources`` in every simulation.
   * - 6
     - The sweep has a report pending for an entry while the entry frees,
       and the entry is reported twice.
     - Low
     - One reporter with a masked report register.
     - ``tracker`` (a second report of one allocation fails), passing.
   * - 7
     - A double-bit tag error hits a way that a live entry has claimed (a
       victim being evicted, or a fill before its CompAck). The retire rule
       leaves the outcome undefined.
     - Medium
     - The entry finishes with its own copy of the line address. The held way
       is neither invalidated nor retired, and its tag is written back with
       double-bit check bits, so the error survives until the release. The
       first lookup after the release applies the retire rule and logs
       TAG_FATAL. The specification states the rule.
     - Bank case ``tag_claimed`` (a fill waiting for its CompAck, and a hit
       and an I/O read waiting for their snoops, with misses in the set
       meanwhile), passing. ``top_tag_held`` (the victim way of a recall,
       a fill before its CompAck and the way of a PutM at sixteen delays,
       each checked at the ports for the error grant, TAG_FATAL and its
       location), passing. An error that enters the row while a lookup of
       the set is between its read and its write is replaced by that
       write, and the specification now says so. The way of a maintenance
       entry has no directed case.
   * - 8
     - A miss that holds a token and then waits on its set or a writeback
       slot spends a second token when it runs again.
     - Low
     - None needed in the RTL. The lookup pipeline already spends the token
       only in the cycle the miss commits, so a miss that waits spends
       nothing. The lookup pipeline section now says so.
     - Assertion that a token is spent only when one is available, and the
       rate checks of ``top_ctrl_traffic``, passing. No test counts tokens
       against misses.
   * - 9
     - The hit latency plan counts 13 cycles while the test measures 14.
     - Low
     - The 14th cycle was traced to the egress waiting for the second beat,
       and the pipeline's cycle table now shows it.
     - ``top_latency``, passing, at 14 cycles.
   * - 10
     - A head past its first pass is neither stolen nor handed, so a hit
       waiting after its second pass replays until the recall ends.
     - Low
     - The text now says that every uncommitted head is stolen, as the RTL
       already did.
     - Pipeline model in ``make model``, passing.

Review of the banks' I/O line operations
========================================

The plan for serving I/O line operations in the banks (the I/O port section
of *Gromwell-L2 architecture*, with the data command kinds) was reviewed
before the RTL by a reviewer who read only the requirements, the
specification's I/O, protocol and error sections and the architecture's bank,
memory interface and I/O sections. The reviewer worked an I/O write against a
core request, a partial-write miss whose victim an L1 holds, an I/O read miss
racing a core miss, a full-line write miss behind a buffered writeback of its
line, a PutM crossing an I/O snoop, full queues, errors and resets.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - A partial write hit whose base beat has a single-bit error. The data
       array's own rewrite of the corrected old beat lands after the merged
       write of the same row and undoes it, while the write is answered OKAY.
     - High
     - The base read of a merge never starts the separate rewrite. The
       merged write replaces the row, and the error is still corrected and
       counted.
     - ``data_array`` unit cases with single-bit errors in a merge base,
       passing.
   * - 2
     - A full-line write miss reports done at the done of its writeback-slot
       fill, before the slot is committed. A core miss of the line admitted in
       the gap can read memory ahead of the write after OKAY.
     - Medium
     - The entry commits its slot at least one cycle before it frees and
       reports done.
     - Bank case ``io_lines`` checks the commit before the done report,
       passing. ``top_io_random`` on four seeds, passing. The memory
       interface check that a refill waits while a committed write of its
       line is unanswered, in every simulation and bounded to a depth of 10
       cycles in ``make formal``, passing.
   * - 3
     - A partial write to a clean line with a double-bit error in a word it
       does not fully overwrite. The merge poisons the word and makes the line
       dirty, so its eviction writes the bad word over memory's good copy,
       and later reads from memory see no error.
     - Medium
     - Over a clean line the write is not performed. The merge reports the
       kept word in its done report, the entry drops the line without a
       writeback in one more pass, and the write is answered SLVERR, so
       memory keeps the line's value. Over a dirty line the write is
       performed and the word stays uncorrectable, as before. The
       specification states both.
     - ``data_array`` case of a clean base that keeps a double-bit word,
       bank case ``io_merge_error``, ``top_io_data_error`` (clean and
       dirty lines) and ``top_io_poison_evict`` (the line flushed and read
       back from memory byte by byte), passing.
   * - 4
     - Full-line write misses go to memory as writebacks, which are never held
       and spend no token, so a partition that only writes whole uncached
       lines is not limited by its bandwidth budget.
     - Medium
     - A full-line write miss checks and spends a token of its partition at
       commit, as a read miss does, and waits without one. Its memory write
       is marked as paid and not charged again.
     - Bank case ``io_write_tokens`` and the ``bw_regulator`` case on paid
       writebacks, passing. ``top_io_write_budget_s1`` and ``_s2`` measure the written lines
       per window at a limited rate.
   * - 5
     - The documents timed the done report in three ways, so an entry could be
       granted again before the port saw its done, or the port could free a
       write buffer line while the bank still fetched from it.
     - Medium
     - One rule: the done report goes out in the cycle the entry frees, from
       the registered free pick, never before the done of the entry's last
       data command or its slot commit.
     - Assertions ``a_io_done_frees`` and ``a_io_no_ack`` and the port's own
       rules on entry reuse in every simulation. ``tracker`` matches every
       done report to a freed I/O entry, passing.
   * - 6
     - A read miss in a set with a retired way sends the entry's line buffer,
       which may still hold another partition's line from its previous user.
     - Low
     - Port read beats with the error flag carry zero data.
     - ``data_array`` unit cases, passing.

Review of the waits and the progress bound
==========================================

The reservations for waiting entries, the withheld way of a set and way
operation and the life bound of a tracker entry were reviewed by a reviewer
who read only the requirements, the specification (the progress section of
*Gromwell-L2 interface specification*) and the architecture's section on waits, frees and
the busy-way mask, as first written. The reviewer worked two cores filling a
bank's response buffer under two response slot holders, a miss starved on
its set, a set and way Flush behind a hit and a writeback slot wait, a
double-bit tag error on a claimed way, token waits at the slowest rate, slow
fwd credits, a ReadShared taking every refusal, and the wake and release
rules. Each case was then worked through the RTL. Cases 1, 3, 9 and part of
10 were already handled by the RTL and held only for the text. Case 12 was
found later by a failing top-level test, not by the review.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - Cores 0 and 1 fill all sixteen response lines, hits of cores 2 and 3
       become response slot holders, and when one line leaves each holder
       is refused because the other's core has slots available, so the bank
       sends no more responses.
     - High
     - None needed in the RTL. Holders of different cores are ordered by
       the cycle each became a holder, and a pass yields only to holders
       ahead of it, so the first holder takes the line. The text now gives
       the order.
     - Bank case ``rsp_holders``, passing. With the order removed from the
       rule, the case hangs on a modified copy of the design (a one-off run). That
       fault is not a row of the mutation table, whose rows are drawn.
   * - 2
     - A miss that finds every way of its partition's mask claimed waits on
       its set without a reservation, and a newer miss timed to the release
       takes the way each time, without limit. A token reservation that it
       holds blocks the other misses of its partition in the bank as well.
     - High
     - The oldest miss waiting on a set in the bank holds a set
       reservation. While it is held, the other entries without a claim see
       every way of that set withheld, so hits are replayed and misses wait
       on the set. A miss releases its token reservation when it waits on
       its set. The specification covers set waits with a longer bound.
     - Bank case ``set_order``, passing. It sends the newer miss at 40
       delays after the first grant, and on the design before the fix the
       waiting miss is overtaken at one of them (a one-off run).
   * - 3
     - A set and way Flush waiting for a writeback slot loses its way to a
       replayed hit on the line, releases its writeback reservation when
       refused for the way, and never commits.
     - High
     - None needed in the RTL. Every request pass that would use a withheld
       way is replayed, a replay included, unless its entry already holds a
       claim, and the way stays withheld until the operation frees. The
       architecture now says so.
     - Bank case ``withheld_flush``, passing. With the replay on a withheld
       way removed, the case fails on ``a_withheld_not_decided`` (a
       one-off run on a modified copy, not kept).
   * - 4
     - A double-bit tag error on a way claimed by a live entry retires or
       invalidates the way under the claimant, so dirty data can be lost.
     - High
     - The way held by a transaction is neither invalidated nor retired. Its
       tag is written back with the error kept, the transaction finishes
       with its own copy of the line address, and the first lookup after the
       release applies the retire rule and logs TAG_FATAL (finding 7 of the
       tracker review). A PutM's data in a way retired that way is lost to
       memory, but the loss is logged and every later miss in the set gets
       an error grant.
     - Bank case ``tag_claimed`` and ``top_tag_held``, passing.
   * - 5
     - The gain time of one token does not bound a token wait, because a
       miss can wait for the misses of its partition in all four banks and
       for writeback debt.
     - Medium
     - T_K is now (4 x ENTRIES + D) x ceil(1024 / RATE), with D the debt at
       allocation plus the writebacks charged during the entry's life. The
       design does not limit D, and the specification says so.
     - None. The bound check takes T_K from the testbench.
   * - 6
     - Slow fwd credit return and memory ready signals held low are not
       covered by any term.
     - Medium
     - U gains 2 x T_F for fwd credits and 3 x T_M for ARREADY, AWREADY and
       WREADY, with plusargs ``+GW_T_FWD=`` and ``+GW_T_READY=``.
     - Bank random cases with ``+GW_TRK_BOUND``, every time at 100 cycles
       and T_K at 0, passed in a one-off run. The times were chosen by reading the
       testbench (a 24-cycle memory latency and short random stalls, which
       have no hard limit), not measured.
   * - 7
     - The bound check cannot pass. It checks L for every entry, so a set
       wait or a set and way operation trips it, and T_K is unknowable.
     - Medium
     - A set and way operation is checked against L + 6 x 35 x U, and an
       entry that is live beside a miss waiting on its set against a further
       (A + 1) x 7 x 35 x U. The error assumption is unchanged, so the check
       must stay off in tests that inject errors.
     - As for case 6.
   * - 8
     - "A core whose own slots are all in use holds back only its own
       responses" is false, since two cores at eight lines each hold back
       every other core in the bank.
     - Medium
     - The text now says that the buffer is shared and that this wait is
       covered by T_C.
     - Bank case ``rsp_holders``, passing.
   * - 9
     - A token holder refused for a writeback slot is woken by the token
       every few cycles, and the wait of the misses it blocks draws spare
       tokens into a bank whose stock is not empty.
     - Medium
     - None needed in the RTL. A holder is woken only for the resource it
       waits on, and the regulator lends only to an empty stock. The
       architecture now states both.
     - None new.
   * - 10
     - The release list leaves out a stolen holder and a hit returned behind
       a claimed way, the snoop unit spends response slots around the
       reservation, and the busy-way paragraph appears twice.
     - Low
     - None needed in the RTL. A steal and every result other than the
       kept waits release a reservation, and only the commit stage
       allocates response slots. The list is corrected and the duplicate
       paragraph deleted.
     - ``bank``, passing.
   * - 11
     - Six passes undercount an entry's passes, since one ReadShared can
       make eight.
     - Low
     - U counts eight passes, in the text and in the check.
     - As for case 6.
   * - 12
     - Every request pass in a reserved set from an entry without a claim is
       replayed, hits included, and entries older than the holder as well.
       The eviction hazard mix gives every partition one way and three lines
       per set, so a miss waits on its set almost all the time. Traced on
       seed 1, each bank held its set reservation for about 22,000 of about
       23,000 cycles and replayed about 80 request passes under it, nearly
       all ReadShared hits that would snoop the line's owner, a third of them
       from entries older than the holder. No DataS was granted, so no core
       held a line in S to send an Upgrade that a recall could find pending.
     - Medium
     - The reservation holds back only entries allocated after the holder.
       Their misses in the set find no victim. Their request passes that
       would claim a way go ahead until two such claims have committed in
       the set since the holder was picked, and are replayed after that.
       Passes that claim no way are not held back. The set wait term of the
       bound becomes (A + 1) x (N + 6) x 7 x 35 x U with N = 2, in the
       specification and in the check.
     - ``top_evict_hazard_s1`` to ``_s8``, passing, with 3 to 8 recalls
       finding an Upgrade pending. With the age rule alone (no newer claim
       let through) seed 5 still missed the corner. Bank case
       ``reserved_hit`` (in ``bank``, and alone with the bound check in
       ``bank_reserved_hit``), passing. On the design before the fix it
       fails, because the newer hits are not granted (a one-off run).
   * - 13
     - The end of the set reservation wakes no entry. A holder whose pass
       ends without a claim (an error grant after a double-bit tag error
       retires a way of the set, a relink or a steal) releases the
       reservation, and a newer miss that waited on the set only because
       the reservation held back its ways waits until some other claim in
       the set is released, which in an idle set never happens. Found by
       reading the RTL while writing the progress harness.
     - Medium
     - A holder whose reservation ends without a claim reports its free as
       a way release of its set, as an entry with a claim does, so the
       waiters are woken and passes in flight are replayed.
     - No directed case. ``bank``, ``tracker`` on four seeds,
       ``top_evict_hazard_s1`` and ``_s5``, ``top_all_mix_s1``,
       ``top_bound_tokens``, ``top_dr6_busy_set``, ``top_tag_held`` and
       ``top_bound_mnt_claimed``, passing with the change.

Protocol models
===============

The protocol models checked the plan before the bank was written. Each
counterexample below held for the plan and changed it. The directed cases
written from them runs as a top-level test.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - A miss chose as its victim the way of a line whose request had passed
       the CAM but not yet decided, so two entries were active on the line.
     - High
     - The undecided request is taken over as the successor of the miss's
       victim line.
     - ``make model``, passing. ``tracker``, passing. ``top_model_victim_undecided``, passing.
   * - 2
     - A PutM entry waiting for an rsp down credit kept its line busy without
       holding a way, so a miss could choose the line as its victim.
     - High
     - The WbAck leaves through the queue for responses without data, so a
       PutM or Evict entry never waits for a credit.
     - ``make model``, passing. ``top_credits_min``, passing. ``top_model_putm_wback_credit``, passing.
   * - 3
     - A hit on a claimed way, linked behind the last entry of its line,
       became the successor of its own successor, and neither was replayed.
     - High
     - The hit waits directly behind the claiming entry and keeps its own
       successors.
     - ``make model``, passing. Bank case ``chains``, passing. ``top_model_claimed_way_chain``, passing.
   * - 4
     - With the busy-way mask registered at cycle 4 and merged only at cycle
       5, two misses in consecutive cycles chose the same way.
     - High
     - Every claim made after the mask is read is merged before the commit
       in cycle 7.
     - ``make model``, passing. Bank case ``hit_on_victim``, passing. ``top_model_two_misses_adjacent``, passing.
   * - 5
     - With the hit committed at cycle 7 but only the claim in cycle 8
       compared, a claim made two cycles ahead was missed.
     - High
     - As for case 4.
     - ``make model``, passing. Bank case ``hit_on_victim``, passing. ``top_model_two_misses_two_apart``, passing.

Review of the plan for stashing
===============================

The stashing part of *Gromwell-L2 after release 1.0: stashing and way
locking* was reviewed before any of it was built, by a reviewer who had no
part in the plan, against the requirements and the released interface
specification and architecture. All five findings were in the first form of
the plan, which pushed the written line into the target core's L1 with an
unasked grant after a snoop and an accept. The plan was changed to send a
StashHint on fwd that the core may answer with its own ReadShared, which
removes all five, and stashing is built that way (see the interface
specification, I/O port, Stashing, and core rule 14). A second reviewer
then read the RTL of stashing as first built against the specification
and found S6. The hint is built by
the I/O port from the bank's done report, so the stash entry makes no pass
for it at all.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - S1
     - A 256-byte stash write to core 2 is accepted in all four banks, and
       the pushed lines reach core 2 in any order. A rsp down message carries
       no address and no core transaction id for an unasked line, so the
       core cannot tell which line each one holds.
     - Critical
     - No line is pushed. The core fetches a hinted line with its own
       ReadShared, whose grant carries its transaction id.
     - ``top_stash_burst`` (a 256-byte INCR stash burst to one core, four
       hints, every line read by the core and checked in its L1), passing.
   * - S2
     - Core T holds X in E and sends Evict(X), which waits in the L2. A
       stash write's SnpInv crosses it, the stash gives X back to T in E,
       and then the stale Evict is decided with T listed, so T is removed
       while it holds E, and a later ReadUnique of another core gets DataM
       with no snoop to T.
     - Critical
     - The line reaches T only through T's own request channel, in order
       behind its Evict, so the Evict is decided first.
     - ``top_stash_evict_queued`` (a hint reaching a target whose Evict of
       the line still waits in the L2, with the directory checked after the
       hint-caused read), passing.
   * - S3
     - T accepts a push while every way of its L1 set holds an M line and
       its wb credits are spent, so it must send a PutM before it can take
       the data and stops consuming rsp down. Its reserved entries wait on
       its response slots and nothing returns a wb credit.
     - High
     - A hint may always be dropped and is never waited on. The read it
       causes is an ordinary request.
     - ``top_stash_fwd_full`` (hints to a core that withholds its fwd
       credits, dropped and counted in STASH_DROPPED, snoops delivered once
       the credits return), and the random tests with L1 agents that read
       or drop hints at random (``top_random_mix``, ``top_all_mix``,
       ``top_io_random``), passing.
   * - S4
     - A pushed line whose read meets an uncorrectable word goes out with
       the error flag after the row write has set the directory to X at T.
       T installs nothing, and its next ReadShared is a request from the
       listed owner, dropped as a protocol error.
     - High
     - No push. An error on the core's read is an ordinary error grant,
       handled as in release 1.0.
     - ``top_stash_poison`` (a stash partial write over a dirty line that
       keeps an uncorrectable word, then the target's read gets the error
       grant and no protocol error follows), passing.
   * - S5
     - A stash partial-write miss uses every pass that the life bound
       allows, and the push added a refused response slot, the data pass and
       an error take-back, so the entry outlives L and every entry behind it
       can exceed its bound.
     - Medium
     - The stash entry makes exactly the passes of the plain write of its
       kind (a full-line stash miss those of a partial write miss without
       the refill), and the hint is sent by the I/O port from the done
       report. The specification's progress section states this.
     - The ``top_bound_*`` tests with stash writes in their I/O traffic,
       with the life bound checked, passing.
   * - S6
     - Found in a review of stashing as first built. Hints entered the
       bank's fwd queue for their core, which holds two messages. Two hints
       to a core that withholds its fwd credits filled it, the next snoop
       of that bank for the core waited in the bank's single snoop output
       register, and every later snoop of the bank, for any core, waited
       behind it. A store of core 4 whose SnpInv was for core 5 waited
       until core 6 returned its credits.
     - High
     - Hints never enter the snoop queues. Each bank keeps a one-entry hint
       slot per core beside them, drops a hint that finds the slot taken,
       and sends a core's hints only while no bank has a snoop for it.
     - ``top_stash_fwd_other_core`` (the case above, with core 5's SnpInv
       required within a bound while core 6 withholds its credits), failing
       on the design as first built and passing on the design with hint
       slots.


Review of the plan for way locking
==================================

The way locking part of *Gromwell-L2 after release 1.0: stashing and way
locking* (section "Way locking for real-time partitions") was reviewed
before any of it was built, against the requirements, *Gromwell-L2
interface specification* and *Gromwell-L2 architecture*. The RTL of victim
choice, the commit stage, the admission arbiter, the maintenance engine,
the data command queue and the partition counters was read to check how
each is built. The cases worked were a Load that moves a line while a miss,
a core request, a PutM or another Load meets it in the same set, a Load
past the locked capacity of a set whose locked lines are dirty, data and
tag errors, retired ways and refill errors under a Load, Loads of a
throttled partition beside I/O traffic, WAY_LOCK and WAY_MASK written
around misses in flight, partitions of one way and with shared ways, and
the budgets of capacity, victim choice timing, passes, pass time, tokens
and occupancy. The locked capacity of the measured case (1,024 lines
against the 4,096 lines of two ways) and the timing of victim choice, with
WAY_MASK and WAY_LOCK combined in cycle 6 into the mask register that the
commit stage reads, hold as planned. Each fix below is a corrected rule of
the plan and is built as stated, except where the row says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - Partition 1 has WAY_MASK 0x000F, WAY_LOCK is 0x0003, and every way
       of set s is valid. Line L is dirty in unlocked way 5 and core 2
       holds it in M. A Load of L chooses way 0 and commits its move in
       cycle t, claiming way 0, and the row write of cycle t+1 puts L in
       way 0 and clears way 5. A ReadShared miss of core 4 (partition 0,
       mask 0xFFFF) to another line of set s is one pass behind. It commits
       in cycle t+1 on the row it read before that write, in which way 5
       still holds L and is not claimed, and the pseudo-LRU order can pick
       way 5. The miss recalls L from core 2 and writes core 2's data to
       memory, while way 0 still lists core 2 as the owner of L with older
       data. Core 2's next ReadShared of L is dropped as a request from the
       owner and never granted, and a read by core 3 gets the older data.
       If the move claims way 5 instead, a Load one pass behind can choose
       way 0 the same way and overwrite L at its fill.
     - High
     - A move changes two ways in one row write, and the passes behind it
       see only claims, so its commit puts both ways in the claim mask that
       those passes merge. The tracker records the locked way alone as the
       entry's claim, and the source way is invalid for every pass that
       reads the row after the write.
     - ``bank_load_move_race`` (fails with the source way left out of the
       claim, run on a copy). The pipeline model's ``pipe_load``
       configuration, whose one-owner check fails on a copy without the
       fix (*Gromwell-L2 protocol models*).
   * - 2
     - WAY_LOCK is 0x0003, and locked ways 0 and 1 of set s hold loaded
       lines A and B, both dirty in the L2 after the real-time core's
       PutMs. A Load of C, found in unlocked way 4, chooses way 0. The pass
       must read A from way 0 into a writeback slot and then copy C from
       way 4 into way 0, in that order. The commit stage sends one data
       command per pass and the tracker holds one claimed way per entry.
       Sending only the copy loses A's data, sending only the victim read
       leaves A's data under C's tag, and moving the row while the copy
       waits for a later pass leaves way 4, whose data the copy still
       needs, invalid and unclaimed for another miss to fill first.
     - High
     - A Load whose chosen locked way holds a valid line first commits the
       displacement alone. The way is claimed and evicted as a miss evicts
       its victim (victim read, recall, writeback, LOCK_REPLACED). The
       Load's own line stays where it is and its request pass counts as
       uncommitted, so a miss that takes that line as its victim meanwhile
       takes the Load over as it takes any uncommitted head. When the
       eviction ends, the Load replays its request pass with the claimed
       way as its target, and moves its line there (one pass, one data
       command) or refills it there if it is now absent. A move into an
       invalid locked way is that one pass from the start. A Load makes at
       most seven passes (refused for its set, woken and stolen, refused a
       writeback slot, the displacement, the replay refused a token, the
       replay, the fill), within the eight of the progress section.
     - ``top_lock_over_capacity``, ``bank_load_capacity`` and
       ``bank_load_victim_steal``. The tracker proofs of ``make formal``
       admit a Load's displacement, its replay and its steal, at two and
       three entries. A Load can make eight passes, not seven (see the
       review of the built design below).
   * - 3
     - Line C is dirty in unlocked way 4 with a double-bit error in one
       64-bit word, and a Load moves it to a locked way. A copy through the
       line buffer, which holds no check bits, written as a fill writes,
       gives the word fresh check bits over its wrong data. Later reads of
       C return that data without the error flag, and its eviction writes
       it to memory as good.
     - High
     - The copy is one data command that reads the source way and writes
       the locked way through the merge stage with no byte replaced, so
       every word read with a double-bit error is written with
       uncorrectable check bits, as a partial write keeps it, and the read
       logs DATA_UNCORR. A single-bit error is corrected in the copy and
       the source way is not rewritten. The copy costs the array two reads,
       two writes and one idle cycle, as a merge does, so no data command
       grows longer and the pass time P is unchanged.
     - ``data_array`` (copies with single-bit and double-bit words) and
       ``top_lock_move_uncorr``.
   * - 4
     - Partition 1 has WAY_MASK 0x000F and WAY_LOCK is 0x0001. Way 0 of set
       s holds a loaded dirty line whose tag takes a double-bit error, and
       the way is retired. Software loads its working set again. The Load
       of a line found in unlocked way 2 of set s has no candidate, because
       a retired way is never chosen, and waits on its set as a miss would.
       No release gives it a way, so the command never completes, and while
       BUSY is set every START is refused, so the set and way Invalidate
       that would clear way 0 cannot run until a reset. The plan also gives
       no outcome for a Load of an absent line in a set with a retired way
       (a miss there gets an error grant, and a Load has no requester) or
       for a refill error, and in both the command ends with DONE although
       the line is not locked.
     - High
     - A Load waits on its set only while a locked way of WAY_MASK[PART]
       that is not retired is claimed or withheld. When there is no such
       way, when its line is absent from a set with a retired way, or when
       its refill fails (MEM_READ logged, the way left invalid), it
       installs nothing, leaves its line where it is and sets LOAD_SHORT,
       which the bank reports with the line operation's done. LOAD_SHORT
       then means that some line of the range was not in a locked way when
       its line operation ended.
     - ``top_lock_retired``, ``top_lock_refill_error`` and
       ``bank_load_short``.
   * - 5
     - The maintenance source is admitted with partition 0 and outside the
       slot quotas. A Load of a 64 KiB range of absent lines into partition
       1, at BW_RATE 16 lines per 1024 cycles, BW_BURST 64 and
       MNT_RATE.INTERVAL at its reset value of 1, gets at most 84 lines at
       once (BW_BURST plus 20) and then fills all sixteen shared entries of
       every bank with Loads waiting for tokens. The remaining 940 lines or
       more take about 60,000 cycles, and a bank frees a Load about every
       256 cycles. The I/O port and every core beyond its two reserved
       entries wait for those frees, so the cores keep at most 16 misses in
       flight per bank against the 20 that memory saturation needs. The budget of partition 1 then limits every other partition.
       If the entry kept partition 0, the Load would also use WAY_MASK0,
       the tokens of partition 0 and its tag.
     - Medium
     - A Load's entry is admitted with partition PART, which selects its
       way mask, tokens, tag and counters, and counts against
       SLOT_QUOTA[PART] in each bank as a core request of PART does. Like
       the I/O port, the maintenance source may always hold one shared
       entry per bank, so a quota of zero slows a Load and never stops it.
       Clean, Invalidate and Flush are admitted as today.
     - ``top_lock_quota``, and the ``top_bound_*`` tests with Loads among
       their work.
   * - 6
     - Line C of partition 0 is moved into locked way 0, which holds loaded
       line A of partition 1. That pass needs two decrements (C from
       partition 0, A from partition 1) and one increment (C for partition
       1), and a bank reports one of each per cycle, so OCCUPANCY1 stays a
       line too high. A line that a Load finds already in a locked way
       keeps the partition of the request that installed it, against the
       rule that a loaded line is tagged with PART.
     - Low
     - With the displacement in a pass of its own (case 2), each pass
       reports at most one decrement and one increment. The displacement
       lowers the count of the displaced line's partition, and the move
       lowers the count of the line's old partition and raises that of
       PART. A line found in a locked way keeps its tag, and the plan says
       so.
     - Every ``top_lock_*`` case compares OCCUPANCY0 to 7 with the
       reference model after each command.


Review of the built way locking
===============================

The first build of way locking in the bank was reviewed by a reviewer who
had no part in it, against the interface specification, the architecture
and the corrected rules above. The reviewer worked each of those rules
through the RTL, a move with misses, requests, PutMs and Loads one or two
passes behind, the replay after a displacement, WAY_LOCK and WAY_MASK
written during a Load, tag errors on both ways of a move, the quota of Load
entries and the pass count, and showed four of the faults below in
simulation. Each is fixed.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - L1
     - A Load displaces a line from locked way 0 of a set, and the tracker's
       rule that only a miss evicts fails in every cycle of the eviction,
       because the displacing Load is a head in its own phase. The proof
       harness never produced a displacement, so the proofs did not see it.
     - High
     - The rule admits a Load that holds a claim while it displaces, in
       the same form in simulation and in the proofs, and the proof harness
       admits the displacement, the replay and the steal of a displacing
       Load.
     - ``top_lock_over_capacity``, ``bank_load_capacity``, and the tracker
       tasks of ``make formal``, which prove the rule with displacements at
       two and three entries and without them at four. The four-entry proof
       with displacements (``make formal_full``) has not closed.
   * - L2
     - WAY_LOCK is 0x0001 and core 0 holds line A in M in locked way 0. A
       Load of an absent line of the set displaces A, and software writes
       WAY_LOCK = 0 before the recall ends. The replay fills the line into
       way 0, now unlocked, and the command ends without LOAD_SHORT. The
       same happens when way 0 leaves WAY_MASK[PART].
     - Medium
     - The replay takes its claimed way only if it is still in
       WAY_MASK[PART] and WAY_LOCK. Otherwise the Load ends short and the
       way stays invalid.
     - ``bank_load_replay_lock`` (cases 0 and 1).
   * - L3
     - In the same case, a double-bit tag error strikes the emptied way
       before the replay. The replay's only candidate is its own claimed
       way, which the error marks unusable, so it waits on its set for a
       release that only its own claim blocks, and the command never ends.
     - Medium
     - A double-bit tag error on an invalid way that the replay holds does
       not make the way unusable, because the fill writes a fresh code.
     - ``bank_load_replay_lock`` (case 2), which hung before the fix.
   * - L4
     - A Load of an absent line is refused a token, loses its invalid locked
       way while it waits, displaces a line from another locked way and is
       refused a token again at the replay. With a relink and a writeback
       slot refusal it makes more passes than the seven the plan counted.
     - Low
     - A Load of an absent line takes its token at the displacement, so the
       replay is never refused one. Two token refusals before the
       displacement remain possible, because a set wait gives up the token
       reservation, so a Load makes at most eight passes, which the
       progress bound counts. The bank asserts the count.
     - ``bank_load_replay_lock`` (case 3), the pass-count assertion in every
       test, and the ``top_bound_*`` tests with Loads.



Review of the plan for prefetching
==================================

The prefetcher part of *Gromwell-L2 after release 1.0: prefetching and far
atomics* was reviewed before any of it was built, by a reviewer who had no
part in the plan, against the requirements and the interface specification
and architecture as built. The reviewer found the state row with the
prefetched bits, the prefetch entries under the rule of four free shared
entries, the pipeline load figures and the sequential-read figure sound,
and found the fault below. It also counted three passes, not two, for a
prefetch whose victim has L1 copies. As built, the end of a victim's
recalls takes no pass, as for a core miss, so a prefetch makes two passes,
which the specification states.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - P4
     - Partition 3 prefetches with SLOT_QUOTA3 at 2 (or 0) and its entries
       in bank 0 held by misses waiting for tokens. Its prefetch at the head
       of bank 0's queue can never be granted, the queue fills, and every
       other partition's prefetches to bank 0 are dropped.
     - Medium
     - The queue waits only on conditions of the whole bank. A prefetch at
       its head whose partition is at its slot quota is dropped.
     - ``top_pf_quota`` (partition at quota 0 and at 2 beside another
       partition's stream into the same bank, its PF_FILLS and hits
       checked), ``bank_pf_admit``.
   * - Passes
     - A prefetch whose victim has L1 copies makes more passes than the
       plan first counted.
     - Low
     - The progress section counts a prefetch's passes as built (two), and
       the tracker asserts at most three.
     - The pass-count assertion in every test, ``bank_pf_recall``,
       ``top_pf_bound`` and the ``top_bound_*`` tests with prefetching.


Review of the built prefetcher
==============================

The built prefetcher was reviewed by a reviewer who had no part in it,
against the interface specification and the release rules it must keep.
The reviewer worked a prefetch meeting every kind of core, I/O, stash, Load
and maintenance work on its line and on its victim line, from four cycles
before to 70 after its admission (``bank_pf_meet``, 792 cases), the quota
and free-entry flags with frees and grants in one cycle, the set
reservation, tag errors and reset in mid-prefetch, and found the faults
below. Each is fixed.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - F1
     - Misses of a throttled partition wait for tokens, the regulator lends
       the bank a spare token, and both misses are then refused for their
       set and give up the token reservation. The lent token sits in the
       stock with nobody waiting, and a prefetch of the partition spends it,
       although a prefetch must never draw on the spare pool.
     - Medium
     - The regulator sends each bank its stock less the lent tokens, and
       the commit stage's registered token refusal includes a prefetch
       whose partition has no own token.
     - ``top_pf_spare`` (counts prefetch spends of lent tokens, which
       failed before the fix).
   * - F2
     - A prefetch holds its partition's only quota entry while a core of
       that partition has both reserved entries in use, and the core's next
       request waits until the prefetch frees, against the specification's
       "never delays the grant of another source".
     - Low
     - The specification states that a prefetch never delays a source of
       another partition, and that like a core request it can hold its own
       partition's last quota entry.
     - ``bank_pf_quota_delay``.
   * - F3
     - A PF_CTRL write applies its EN and DEGREE to events taken in the
       first cycle after the access phase but its distance only from the
       second, so an event in that cycle trains its stream and asks for no
       line.
     - Low
     - The take stage uses the written DISTANCE in the cycle the write
       reaches the prefetcher, and the specification states that every
       field applies from that cycle.
     - Found by reading. ``top_pf_ctrl_live`` writes PF_CTRL under running
       streams, and no case puts an event in that exact cycle.


Review of the plan for far atomics
==================================

The far atomics part of *Gromwell-L2 after release 1.0: prefetching and far
atomics* was reviewed in the same review as its prefetcher part (P4 above),
before any of it was built, by the same reviewer and against the same
documents. The reviewer found the operand stores (about 4.5 Kbits of flops),
the rate of one atomic every 8 cycles in a bank and the wait bound of nine
grants sound, and found the four faults below. Each fix is part of far
atomics as the interface specification and the architecture describe them,
and a row says where the fix differs from the one the review proposed. The
tests named are written with the feature and have no result yet. Their
status is entered once they have run on the merged design.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - P1
     - Core 2 holds lock line X in E and is listed as its owner. To use a
       far atomic it gives up E with Evict(X) on the request channel and
       sends CAS(X) on the writeback channel a cycle later. The two channels
       are not ordered, so the bank can decide the CAS first, with X still
       listed at core 2. A request from the listed owner is a protocol
       error, so the CAS is dropped, no AtomicData is sent, and core 2
       hangs.
     - Critical
     - An atomic from a listed holder is never a protocol error. It sends
       SnpInv to every L1 holder of the line, the requester included, and
       each answers from its state at that moment, so core 2 answers
       SnpResp_I. The stale Evict then finds core 2 unlisted and is
       dropped. Core rules 15 and 16, the snoop table's note and the
       meeting-requests table state this.
     - ``top_at_states`` (the line in E at the requester with its Evict
       sent just before the atomic and the atomic decided first, and the
       line in M at the requester, with the snoops of every core checked)
       and the message model's ``msg_atomic`` configuration (atomics and
       Evicts crossing). Written with the feature, no result yet.
   * - P2
     - Line Y is clean in the L2 with a double-bit error in word 2. An ADD
       to word 6 is performed, word 2 keeps its uncorrectable check bits,
       and the line becomes dirty. Its eviction writes it to memory as
       read, and later reads see no error, so memory's good copy of word 2
       is lost.
     - High
     - On a clean line, a double-bit error in any word of either beat, the
       atomic's own word included, stops the command before it sends or
       writes anything, and the data array reports done with the error
       flag. The entry invalidates the way without a writeback
       (``PASS_UNLIST``), and the atomic is decided again as a miss,
       refilled from memory and performed in its fill pass. DATA_UNCORR is
       logged. The review's fix covered only words other than the atomic's
       own, and the plan's command sent the old line before it was checked,
       which the redo would send again. The response beats are now written
       only once both beats are checked. A dirty line keeps the plan's
       rule.
     - ``top_at_errors`` (an atomic on a clean line and on a dirty line,
       each with a double-bit error in another word, with memory's copy and
       the returned value checked after a Flush) and ``data_array_atomic``
       (a clean base with a double-bit error sends nothing and writes
       nothing). Written with the feature, no result yet.
   * - P3
     - Counter C is in beat 1 of line X. Atomic A1 commits with hits queued
       ahead, reads in cycles 12 and 13 and writes beat 1 about cycle 20,
       while the reads of later commands issue in between. If X is released
       at commit, atomic A2 commits in cycle 16 and reads beat 1 in cycle
       18, so both return the same old value and an increment is lost. If
       X is held until the write, the loop is about 17 cycles, against the
       figure of 16.
     - High
     - A row interlock in the data array. A command that reads or writes a
       row whose merge, copy or atomic write is still pending waits at the
       head of the queue until that write is done, which generalizes the
       hold behind a copy, and an assertion checks that no command issues
       to such a row. With it an atomic releases its line when its command
       is committed, about nine cycles per atomic on one line. Merges keep
       their line until done. The review also allowed a bypass of the new
       beat from the merge stage, which is not used.
     - ``top_at_order`` (back-to-back atomics and a ReadShared on one line
       with hits queued ahead, every old value checked),
       ``top_at_contended`` (eight cores each keeping one ADD outstanding
       on one counter, at least one atomic every 16 cycles),
       ``data_array_atomic`` (back-to-back atomics on one row with reads
       between) and the pipeline model's ``pipe_atomic`` configuration (the
       release at commit with the interlock, no read returning a row older
       than a committed write). Written with the feature, no result yet.
   * - P5
     - An atomic on beat 1 of a line whose beat 0 has a single-bit error
       writes only beat 1. Beat 0 is corrected in AtomicData and counted,
       but it stays wrong in the array, so a second upset makes the word
       uncorrectable, against the requirement of a scrub on every
       correctable error.
     - Medium
     - The atomic writes both beats back through the merge stage (two
       reads, two writes and one idle cycle), so the line is rewritten
       corrected and no separate rewrite is started.
     - ``data_array_atomic`` and ``top_at_errors`` (an atomic on one beat
       with a single-bit error in the other, with the array's check bits
       read back clean). Written with the feature, no result yet.

Review of the sign-off
======================

The released design was reviewed against the interface specification and
its sign-off runs, looking for rules that the RTL breaks at the ports and
for checks that are weaker than the README claims. Each finding below was accepted and mended in the RTL, the
constraints or the checks, with a test or run that fails before the mend.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R1
     - PF_CTRL1 holds DISTANCE 15. A write of DISTANCE 14 has its access
       phase in cycle T+1 and a read of PF_CTRL1 its setup phase in T+2.
       The read returns CUR_DISTANCE 15, because the prefetcher loads the
       distance in use from the control block's registered write strobe,
       one cycle after the register block takes the read value.
     - Medium
     - The control block returns the written DISTANCE as CUR_DISTANCE
       while that partition's write strobe is set. No other register reads
       a value that another unit loads from a delayed write.
     - ``ctrl_regs`` (every register written and read in the next
       transfer, PF_CTRLp of each partition with EN set and clear) and
       ``top_ctrl_readback`` and ``top_ctrl_readback_full`` (the same at the
       ports at 16 and 512 sets), failing before the mend and passing
       after it.
   * - R2
     - The bank's port delays were referenced to the ideal edge of
       ``i_clk``, while after clock tree synthesis its registers are
       clocked several hundred ps later. Every input setup path was
       credited with the insertion delay and every input hold path charged
       with it, although the registers outside hang on the same tree. The
       sign-off's worst setup path ran from ``i_adm_core`` with a margin
       the chip would not have, through hold buffers that answered a
       violation it would not have.
     - High
     - The port delays are referenced to virtual clocks whose source
       latency is the insertion delay of the tree, set after clock tree
       synthesis and again at sign-off for each corner from the tree that
       was built (architecture, Timing at sign-off).
     - ``make pnr``: met at both corners under the new constraints, with
       2,121 hold buffers against 18,250 before.
   * - R3
     - ``make synth`` read the reset's false path, which the constraints
       keep until the placer buffers the net, although synthesis has no
       placer. The full design was timed without the release of its
       synchronous reset.
     - Medium
     - Synthesis takes the exception back, because its layout estimate
       buffers the net, and reports the worst reset path, failing when the
       figure is missing.
     - ``make synth``: the reset met by the layout estimate.
   * - R4
     - A known-issue entry for ``top_pf_seq`` named a wall-clock stop of
       one run, while the test runner excuses every failure of a listed
       test, so any later failure of the sequential-read measurement, its
       scoreboard included, would have passed as known.
     - Medium
     - The entry is gone. The runner reports a test stopped at its
       wall-clock limit apart from other failures and never as a known
       issue, and a test line can raise its own limit. The 4 MiB
       measurement is a line of the test list, run by ``make regress``.
     - ``make regress`` (``top_pf_seq_full``).
   * - R5
     - A coverage exclusion named lines 254 and 255 of the protocol table
       as the default arm of its case. After the table grew, those lines
       were the error path of an atomic that misses in a set with a
       retired way, and the real default arm was counted.
     - Low
     - Exclusions name the text of their lines, and the coverage report
       fails when that text is missing, found more than once, or excludes
       no point.
     - The coverage part of ``make regress``, and a shifted and an edited
       exclusion on a copy, each failing with its message.
