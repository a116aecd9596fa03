===============================
Gromwell-L2 verification guide
===============================

Gromwell-L2 is verified by self-checking simulation of its units and of the
whole block, by bounded and unbounded proofs of a few units, by line,
branch and cover-point coverage and by a table of planted faults. The
simulations run in the simulator named in the tool layer's README, and the
coverage build runs in Verilator. The ports and the rules that every check
follows are those of *Gromwell-L2 interface specification*, and this guide
cites that document by section.


Running tests
=============

Every test is one line of ``dv/tests.list``, with its name, its testbench
file list, its seed and any plusargs:

::

   top_all_mix_s1 dv/tb/tb.f 1 +TEST=all_mix

To run a few tests, copy their lines into a file of your own and name it in
``TESTS``:

::

   grep -E '^top_stash_hit ' dv/tests.list > build/mine.list
   make test TESTS=build/mine.list JOBS=2

A test passes when the simulator exits with status 0 and one of the last
five lines of its log reads ``TEST PASSED``. The log is written to
``build/test/<name>.log``, with the test's wall and CPU seconds beside it. A
run is stopped after 1,800 s or when its log reaches 1 GiB, and either
fails the test. A line can set a longer wall-clock limit with the marker
``@LIMIT=s`` among its plusargs, which the runner takes out before it starts
the simulator. A run stopped at its limit is reported as
``FAIL name (wall-clock limit of s s, ...)`` and fails the run even when the
README lists the test as a known issue, in the simulator and in the coverage
build. ``top_pf_seq`` and ``top_pf_seq_full`` carry such limits, because
they run for 15 and 35 CPU minutes in the simulator and longer in the
coverage build. ``make test`` leaves out the seeds named in
``dv/regress_only.txt``, so you run one of those with
``make regress TESTS=...``, which runs it in the simulator and then in the
coverage build.

Useful plusargs are ``+VERBOSE`` (a note for every message, memory access
and I/O burst), ``+WATCHDOG=n`` (cycles without progress before the test
fails, 4,000 by default) and ``+MAX_ERRORS=n`` (errors before the run stops,
10 by default). A line can switch on the tracker's life bound assertion with
``+GW_TRK_BOUND`` and all eight of the environment's response times, for
example ``+GW_T_SNP=200 +GW_T_FWD=200 +GW_T_ACK=200 +GW_T_RD=200
+GW_T_WR=200 +GW_T_READY=100 +GW_T_CREDIT=100 +GW_T_TOKEN=0``. A missing
time ends the run with a fatal error. The bound and the meaning of each time
are given in the interface specification, Progress.

``top_bound_rsp_full``, ``top_bound_wb_full`` and ``top_bound_tokens`` run
Loads of one to four lines beside their traffic, so that the bound covers
Load entries: into partitions 0 and 1 on the lines of bank 0, into each of
the four partitions of ``top_bound_wb_full``, each of which has one locked
way, and into the throttled partitions 1 and 3 of ``top_bound_tokens``.
WAY_LOCK is written before the bound applies, because the bound assumes
that no configuration register is written during an entry's life, so these
runs do not change WAY_LOCK under traffic. ``top_bound_mnt_claimed`` runs no
Load.

Every ``top_bound_*`` test also runs page streams on two or three cores with
prefetching on for their partitions, leaving out core 0 of
``top_bound_rsp_full``, whose credits are held, and the cores that run the
test's own streams. Their lines set ``+AT_PCT=8``, so 8% of the random
operations are atomics (see Far atomics). During the traffic a random
PF_CTRL value, taken or refused, is written every 300 to 2,000 cycles.
PF_CTRL is the one configuration register that the bound allows to change
under traffic, because it reaches no bank.


Testbenches
===========

Unit testbenches
----------------

Each unit has its own testbench under ``dv/unit``:

============ ===================================================================
Testbench    Unit
============ ===================================================================
secded       SECDED encoder and decoder
fifo         ``gw_fifo``
age_arbiter  ``gw_age_arbiter``
ram          Single-port RAM wrapper, for one shape
data_array   Data array
mem_if       Memory interface
ingress      Core ingress credit buffers
egress       Core egress, with the snoop queues and hint slots
ctrl_regs    APB control block, counters and error logs
bw_regulator Bandwidth regulator, with one group of cases selected by ``+TEST``
maint        Maintenance engine
bank         One bank, with directed cases selected by ``+TEST``
tracker      Transaction tracker
io_port      I/O port
prefetch     Prefetcher, with groups of cases selected by ``+TEST``
============ ===================================================================

The prefetcher testbench compares the unit with a reference model written
from the interface specification, Prefetching. The unit may take any number
of cycles from an event to its lines, so the directed cases leave twelve
idle cycles after each training event and compare the lines that enter
each bank's queue, in order and with their tags, and every change of
CUR_DISTANCE. ``+TEST`` names one case or a group: ``train``, ``control``,
``queues``, ``throttle``, ``reset``, ``random``, ``ordered`` and
``readings``.

A few checks are looser, because the specification leaves the unit's
timing open:

* ``train_full`` drives an event into every bank in each of 13 cycles. It
  checks that the first four events of every bank are taken, that the
  taken ones keep their order, and that at least one is dropped. The queue
  is bounded from above only through the latency of an idle unit, which
  the case measures first: an event must not be kept while four earlier
  events of its bank came out later than that latency after its arrival.
* ``random`` holds the queues at random and checks each line only for
  what it may be: its page had two neighbouring training events, its tag
  is a partition that trained the page or that an event named, it lies
  within the largest distance in use since 64 cycles before the page's
  first event, and it is asked for once. A core moves to new pages only
  after 64 idle cycles and never returns, so a line asked for twice means
  that a stream asked twice. CUR_DISTANCE is followed exactly, because no
  first use shares a cycle with the fill that ends its partition's window.
* ``ordered`` spaces each core's events by at least 16 cycles and never
  holds a queue, so that the model follows every line. It assumes that the
  unit takes each event within 16 cycles and keeps a window's end 16
  cycles away from the training events of its partition. Lines of
  different cores may enter a queue in either order. The traffic includes
  events behind last, and the case fails if none of them asked for a line.

``readings`` holds the cases that depend on a reading the specification
leaves open, so that the other tests pass under either reading. It expects
a line's tag to be the partition of CORE_PART when the event is taken, a
next line equal to last to move past it as the specification states, an odd
distance to be halved downwards, fills after the 256th of a cycle to
count in the next window, ADAPT to count while EN is clear, and a write
with EN clear to set CUR_DISTANCE to DISTANCE as written.

Top-level testbench
-------------------

The top-level testbench (``dv/tb``) instantiates ``gw_l2`` with 16 sets per
bank, so that traffic on a few lines reaches evictions quickly. ``tb.sv``
selects the case named by ``+TEST``, and ``gw_tb_env`` runs every agent once
per clock cycle in a fixed order. It samples the ports right after the
rising edge and stamps every handshake with the count of that edge, then
lets each agent answer and drive the next cycle, and finally runs the
scoreboard's end-of-cycle checks.

======================== =======================================================
Class or module          Role
======================== =======================================================
``gw_tb_l1``             One L1 per core port, or an instruction and a data L1
                         that share the port. It follows the core rules of the
                         specification, sends atomics, answers snoops and hints,
                         and checks every data beat against the model.
``gw_tb_mem``            AXI4 memory on each master port, with a latency of 60
                         plus up to 60 cycles, random ready and injected read
                         and write errors.
``gw_tb_io_master``      AXI4 I/O master with every burst kind, its reference
                         memory and the response checks.
``gw_tb_io_scoreboard``  I/O checks against the cluster model.
``gw_tb_apb``            APB driver for the registers and maintenance commands,
                         with single transfers or chains of back-to-back ones.
``gw_tb_stash``          StashHint checks and the stash counters.
``gw_tb_pf``             Port monitor for the prefetch rules, the PF_CTRL
                         register model and the counter check.
``gw_tb_model``          Reference model and scoreboard of line values, L1
                         states, snoops and memory errors.
``gw_tb_cover``          Cover points of the test plan on the ports of
                         ``gw_l2``.
``gw_tb_life_probe``     Tracker probe for the entry life bound.
``gw_tb_data_probe``     Error injection into the RAM models.
======================== =======================================================

In every build the testbench asserts that the control outputs of ``gw_l2``
are known (neither X nor Z) on every edge from the first one after reset is
released. These are the credits and valids of the core ports, the valids
and readies of the memory masters and of the I/O slave, ``o_apb_pready`` and
``o_irq``, and also ``o_mem_wlast`` while its valid is high and
``o_apb_pslverr`` while ``o_apb_pready`` is high.

Mixed random test
-----------------

``top_all_mix`` runs every source of traffic and error together. Eight cores,
each with an instruction and a data L1, work on 60 shared lines and six
private lines each, and the I/O master sends every burst kind (INCR, WRAP,
FIXED, narrow, unaligned and exclusive) to 44 of the shared lines. 30% of its
writes ask for a stash, and each core reads hinted lines at its own rate or
drops them. Maintenance commands of every operation and range, register
writes of every configuration register including STASH_CTRL, and memory
read and write errors (2% and 5% of transfers) run alongside. Between
commands the test injects single-bit data errors into lines under traffic
and, in sets that no traffic reaches, single- and double-bit tag errors and
double-bit data errors, each with its logged outcome checked. Halfway
through, the L2 is reset with the cores and the I/O master busy, and every
port is then used in the first cycle it can take a transfer. The test prints
its event counts every 5,000 cycles and fails when any kind of event stays
below its minimum, listed at the end of ``dv/tb/gw_tb_all_cases.svh``.
Its lines in the test list set ``+AT_PCT=8``, which turns 8% of the cores'
random operations into atomics and adds a minimum of 100 atomics.

From the tenth maintenance command on, a Load of a random range of the I/O
lines, or of one other line of the traffic, into a random partition follows
every command. A WAY_LOCK write locks a few random ways, none, or all of
them, and WAY_MASK writes mostly keep a way that is not locked. Every write
of either register is checked against its refusal rule (PSLVERR, and the
value read back). ``top_mnt_traffic`` also runs Loads among its commands,
with ways 2 and 3 locked, into partition 0 or into partition 1, whose mask
holds no locked way, so each Load of partition 1 must end with LOAD_SHORT.

Two to four cores also read in line order through 4 KiB pages beside their
random accesses, upwards or downwards from a random line, with one to four
reads of the stream outstanding. One of the pages holds the I/O lines, so
that prefetches meet I/O writes, stash writes, Loads and maintenance on the
same lines. PF_CTRL0 to PF_CTRL3 are written with random fields at the start
and again after the reset, and the register writes include random PF_CTRL
writes, about a third of which must be refused for their DEGREE or
DISTANCE. Each PF_CTRL write is checked for PSLVERR and read back by the
prefetch register model (see Prefetching), CUR_DISTANCE included, and the
prefetch counters are checked at the end. The streams read only
lines 0 to 43 of a page, and DISTANCE is kept at 12 or below, because a
prefetch of line 56 or above of a page would fill the quiet sets 14 and 15
and disturb the error cases there. Early in the run every seed makes a
refused WAY_LOCK write, three WAY_MASK writes and a refused PF_CTRL write,
so the minimums of these kinds hold in both builds whatever the random
writes reach.

``top_random_mix`` streams in the same way from two to five cores over whole
pages. Each streaming core is placed in one of partitions 1 to 3 and the
other cores in one of partitions 0 to 3, and each partition of a streaming
core gets a PF_CTRL write with random fields, EN clear in about one write in
seven.


Measurement tests
-----------------

The tests behind the README's measured results print each figure in a line
that begins with ``measure:``, and the test fails when a figure misses its
stated target. The memory model behind them has a fixed
60-cycle read latency. ``top_isolation`` puts core 0 alone in partition 0
with way mask ``0x000f`` and cores 1 to 7 in partition 1 with way mask
``0xfff0``, with bandwidth budgets unlimited and slot quotas at their reset
value of 16.

``top_lock_measure`` uses the same partitions with WAY_LOCK ``0x0003``. A
Load into partition 0 refills the 1,024 lines of the 64 KiB working set into
ways 0 and 1 (one line in each of sets 0 to 255 of every bank). Cores 1 to 7
then stream misses over 8 MiB each, and core 0 reads 256 random lines of
the working set. Ahead of each read, core 0 misses once in the set of each
of the next four lines it will read, with tags spread over 64 MiB, so every
line read has met four misses of partition 0 in its set. A read is a miss
when memory is read for its line after the read was issued. Without the
lock (WAY_LOCK 0 and the working set read in by core 0 instead of the
Load), 2 of the 256 reads hit, in a run of the same case on a copy of the
test that is not kept.

``top_lock_quota`` loads 64 KiB of absent lines into partition 1 (WAY_MASK
``0x000f``, ways 0 and 1 locked, SLOT_QUOTA1 4, BW_BURST1 64 and BW_RATE1 64
lines per 1,024 cycles) while the cores stream misses of partitions 0 and 2
and the I/O port (partition 3) reads. It counts, in each bank, the refills
of the Load's lines from their AR handshake to their last R beat. A bank's
Load entries cannot be seen at the ports, and a Load entry that waits for a
token has no refill out, so this count is a lower bound on the Load entries
of the bank and shows only that no more than five of them (the quota and
the maintenance engine's own entry) held a refill at once. With SLOT_QUOTA1
at 16 instead, six or seven Load refills were outstanding in each bank, in
a run with 100 I/O reads on a copy of the test. The I/O reads are
whole-line reads of random lines of a 1 MiB region, four at a time, timed
from the AR handshake to the last R beat, and the run without the Load uses
another region of the same size. No target is stated for their latency.

Three tests measure the prefetcher. Each writes PF_CTRL of its prefetching
partition with EN set, ADAPT clear, DEGREE 4 and DISTANCE 32
(``0x00002041``, which reads back as ``0x00202041``), and ``+PF_DEGREE``,
``+PF_DISTANCE`` and ``+PF_ADAPT`` change it for a run by hand.

``top_pf_seq`` has core 0 alone read 65,536 lines (4 MiB) in address order
with at most two reads outstanding, first with prefetching on and then
with it off. The second run reads another 4 MiB range after a whole-cache
Flush, so both runs start from an empty cache. The test fails when the
run without prefetching takes less than twice the cycles of the run with
it, or when MISS_COUNT0 of the run with it exceeds 10% of the lines read.
It also checks that the run without prefetching counts one miss per line
and no prefetch. That run starts no read after twice the cycles of the
first, because the target is then met, and the test prints the lines it
read by then. ``top_pf_seq_full`` runs the same test with
``+PF_SEQ_FULL``, so that the run without prefetching reads all 65,536 lines
and the test gives the exact ratio. It runs about 3.7 million cycles
instead of 2.2 million, and its line sets a wall-clock limit of 10,800 s.
The README's figure is that of ``top_pf_seq_full``. Both tests use 16 sets
per bank to keep their runs short. A read in order meets each line once, so
the cache size does not change the figure.

``top_isolation_pf`` repeats ``top_isolation`` with PF_CTRL1 set and with
cores 1 to 7 reading their 8 MiB regions in address order, so that the
streams train the prefetcher. Its targets are those of ``top_isolation``.
The test prints MISS_COUNT1, PF_FILLS1 and PF_USEFUL1 at the end and fails
if partition 1 installed no prefetched line.

``top_pf_budget`` puts cores 0 and 1 in partition 1 with BW_RATE1 64 lines
per 1,024 cycles and BW_BURST1 4, and every other partition unlimited. Each
core reads its own region in address order with at most two reads
outstanding. Without prefetching such a core reads one line per 46 cycles
(the second run of ``top_pf_seq``), so the two cores alone would read about
44.5 lines per window, below the rate, and the prefetches raise the reads
toward it. The test counts the AR handshakes of the streams' lines in 24
windows of 1,024 cycles from the start of the streams. Every window must
stay within RATE + BURST + 20 + 1 lines and windows 0 to k within
BURST + 20 + 1 + (k + 1) x RATE, as in ``io_write_budget``. The streams then run four more windows with BW_RATE1
unlimited, and they must read more than the window bound in each of them
on average, which shows that the budget held them back. The test fails as
a corner not reached when that comparison fails or when no prefetched line
was installed in the limited windows. At the end, the count of the streams'
reads must equal MISS_COUNT1 plus PF_FILLS1.

Two tests measure far atomics. Both run with no credit or processing holds
and with the memory ready on every cycle, and their figure is the cycles per
AtomicData at the core ports over the middle half of the answers, sorted by
arrival, leaving out a quarter at each end for the start and the drain.
Every answer must come without the error flag. ``+AT_MEASURE_OPS=n`` sets
the atomics per core.

``top_at_contended`` brings one line into the L2, and eight cores each send
64 ADDs of 1 to one 8-byte word of it. A core keeps one atomic outstanding,
because it may have only one request open for a line. The target is at
least one atomic every 16 cycles, and the counter must read its start plus
512. The test then makes the same 512 increments as a ReadUnique and a
store in the L1, each core waiting until another core has taken the line,
and prints that rate for comparison with no target.

``top_at_bank`` places 64 lines of bank 2 in the L2 with no L1 copy, eight
for each core, and each core sends 96 atomics (ADD or EOR, 4 or 8 bytes)
that walk its own lines, so it can keep one atomic open on each of them.
The target is at least one atomic every 8 cycles in that bank.

Bandwidth regulation tests
--------------------------

``top_bw_small_burst`` places core 1 alone in partition 1 (CORE_PART
``0x00000010``) and leaves every other partition unlimited. The memory
answers every read 30 cycles after its address and is always ready, and the
cores hold no credit and delay no response. Core 1 sends a ReadShared for a
line that no cache holds in every cycle in which it has a request credit and
fewer than 12 requests outstanding, stepping through all four banks and two
sets, and sends an Evict for each line as soon as its data has arrived. A
line whose data arrives without a memory read fails the test. The
test counts the AR handshakes of core 1's lines in 1,024-cycle windows from
200 cycles after the BW_RATE1 write and prints each window as it closes.
Each sub-case writes BW_BURST1 and then BW_RATE1 while the partition is
unlimited, so its bucket starts full. BW_RATE1 is written unlimited again as
soon as the last window ends, so the drain adds nothing to the spare pool,
and the partition stays idle for 200 cycles before the next sub-case.

===== ==== ======= ===================================
BURST RATE Windows Other traffic
===== ==== ======= ===================================
1     86   4       none
1     37   4       none
1     100  4       none
1     150  4       none
2     86   4       none
2     150  4       none
2     37   4       none
1     86   8       core 0 streams misses in partition 0
===== ==== ======= ===================================

Each sub-case must pass two checks:

* For every two reads i < j at cycles t_i and t_j, reads i to j must
  number at most RATE x (t_j - t_i) / 1024 + BURST + 21. This is the
  BURST + 20 lines that the specification allows after an idle spell, and
  one more for the read at t_i.
* The sub-case must read at least 95% of RATE lines per window, because its
  misses wait for every token. The gains of a window can fall one either
  side of it, and the reads lag their tokens at both ends, which comes to
  about three lines. The 5% margin allows 7 lines at RATE 37 over four
  windows.

The test then streams for two windows with BW_RATE1 unlimited. It fails as
a corner not reached unless the stream reads more per window than the
largest window bound of the sub-cases (173 lines), because otherwise the
stream and not the rate would have limited the reads.
``top_bw_small_burst_full`` runs the same test with 512 sets.

``top_bw_wait_pair`` runs the stream of ``top_bw_small_burst`` on core 1
in partition 1 and a second one on core 2 in partition 2 (CORE_PART
``0x00000210``), which is held at BURST 1 and RATE 16 while core 2 streams.
Every other partition is unlimited. Both streams run through five sub-cases,
each of which writes BW_RATE1 unlimited, then BW_BURST1 and BW_RATE1, and
counts the reads of each core's lines over 8 windows from 300 cycles after
the last write. Partition 1 takes (BURST, RATE) 1 and 86, 1 and 150, 2 and
86, 2 and 150, and 4 and 150. Core 1 keeps 12 misses outstanding throughout,
so both partitions wait for every token and neither may pass gain to the
spare pool.

Both budgets are then lifted and the streams stopped, and core 1 streams
alone with BW_RATE1 unlimited on fresh lines of bank 0 only. Every line
address is then a multiple of four. The lines step through sets 8 to 11,
because the bank bits also select the L1 set and two sets would leave 8 L1
ways for 12 misses. The test fails as a corner not reached unless that
stream reads more per window, over two windows from 200 cycles on, than the
largest window bound of the sub-cases that follow (110 lines). Partition 2
is then set back to RATE 16, core 2 streams again, and three more sub-cases
run at RATE 86 with BURST 1, 2 and 3. In each of them core 1's stream stops
once BW_RATE1 is written unlimited, and it starts again on bank 0 alone 100
cycles after the last write. The regulator can therefore hand the tokens of
the full bucket to the stocks of banks that partition 1's misses never
reach. Those misses then wait in bank 0 alone, and the tokens parked in the
other three banks must not count the bucket as full. Each of the eight
sub-cases must pass these checks:

* Partition 1 passes both checks of ``top_bw_small_burst`` and reads at
  least 97% of its rate.
* Partition 2 reads at least 97% of its rate and at most its rate plus
  BURST + 21 lines.
* The two together read at most both rates and both bursts, the pool's 16
  lines, and 4 lines and the read at the window's start for each partition.

``top_bw_wait_pair_full`` runs the same test with 512 sets.

``top_bw_burst_random`` draws BW_BURST1 from 1 to 4 and BW_RATE1 from 20 to
150 lines per 1,024 cycles, a rate that does not divide 1,024, from the
seed. The other seven cores are placed in random partitions other than 1,
all unlimited. Core 0 and some of the others stream misses, and core 2 and
the rest make random loads, stores and evictions on 48 shared lines. The
memory latency is 30 plus up to 8 cycles, the memory is ready in 90% of
cycles, and every core holds credits and responses 5% of the time. Core 1
runs the stream of ``top_bw_small_burst`` for six windows, with the same
two checks. The rate stays at 150 or below because the stream reads about
200 lines per window when it is unlimited.

The regulator's unit test (``bw_regulator``) runs the same small budgets at
its ports: BURST 1 at RATE 37, 86, 100 and 150 and BURST 2 at 86 and 150,
with partition 3 alone and with every partition streaming, and checks the
count over 32 windows against the rate within six lines as well as the
bound on every two spends. It then lets a borrower at RATE 1 and BURST 1
draw on a pool that a full lender at RATE 512 or 300 keeps at its cap, in
200 idle and busy spells. Its count checks tell a pool that loses the
charge of a lend at its cap only at RATE 300. The assertions
``a_bucket_charged`` and ``a_spare_charged`` in the regulator, which check
that no level rises by more than its gain less the tokens taken, fire at
both rates on such a pool.

The next cases of the unit test model the banks' waiting misses. A miss
that finds no token in its bank raises that bank's wait for its partition,
the token's arrival drops the wait, and the woken miss spends the token 7
cycles later, when it reaches the commit stage. Each bank holds one miss of
each streaming partition and takes a new one in the cycle after the last
one spent. Partition 1 streams at each budget of the table below beside
partition 2 at BURST 1 and RATE 16, and every other partition is unlimited
and idle.

===== ====
BURST RATE
===== ====
1     86
1     150
2     86
2     150
4     150
===== ====

Both partitions wait all the time, so neither has an idle budget or passes
gain to the pool. Over 32 windows each must spend at least 97% of its rate,
and at most its rate and burst plus 22 lines. The 22 lines are a full pool
of 16, one token in each of the partition's four bank stocks and one at
either edge of the count. The pair must spend at most both rates and both
bursts plus 28 lines, which are the one pool and the twelve stock and edge
tokens of the two partitions. Partition 1 must also meet the bound on every
two spends. The plusarg ``+WAKE_DELAY`` sets the delay from token to spend,
and ``+MISSES`` sends that number of misses per partition to the banks in
turn instead. Note that a stream of few misses with a long delay spends
less than RATE, so these cases then fail on their stimulus.

The test ``bw_regulator_some_banks`` (``+TEST=some_banks``) runs the same
pair with the misses of partition 1 sent to some banks only, one miss in each,
so that own tokens of partition 1 can stay in the stocks of banks that its
misses never reach. Partition 2 keeps one miss in every bank. Both
partitions idle for two windows before they stream, with partition 1 at
the fill burst of the table below, which is its BURST except in the last
row. That row places an own token of partition 1 in each of the four stocks
and then writes BURST 2, and it must find all four tokens before the write.

===== ==== ========== ==========
BURST RATE Banks      Fill burst
===== ==== ========== ==========
1     86   0          1
2     86   0          2
3     86   0          3
2     86   0 and 1    2
2     86   0          8
===== ==== ========== ==========

Each miss of partition 1 still waits for its token once the token parked in
its bank is spent, so the checks of the waiting pair apply unchanged.

The final case of the default run streams partition 1 alone at RATE 1,024,
one line per cycle, in 200 busy spells of 64 cycles, each after an idle
spell of 64 cycles. The bucket refills in each idle spell and parks its last
tokens in the bank stocks, and each busy spell spends those first. From then
on the bucket is below its burst and must gain in every cycle. At this rate
every gain is a whole line, so the partition's own tokens over all spells
must come within six lines of 200 x (BURST + 64). It runs at BURST 1 and 2.
Larger bursts are left out, because at one line per cycle the bucket gains
as fast as the regulator hands out own tokens, so the part of a burst that
stays in the bucket is never spent.


Scoreboard
==========

Line values
-----------

The scoreboard expects every read to return the latest value of the line in
its store order. The specification allows a few other outcomes, and the
scoreboard accepts exactly these:

* After an Invalidate covering the line, or a memory write error of the
  line, a read may return memory's copy, with I/O writes merged after the
  refill, but only if memory was read for the line after that event. The
  window stays open until the Invalidate completes, because a read can be
  performed before the command reaches the line and a set and way or
  whole-cache walk can meet the line again after its refill. The next read
  after completion settles it. A later Invalidate before any settling read
  keeps the earlier start, because a refill in between may already hold
  memory's copy. A read that shows memory's copy settles only the
  Invalidates that had completed when the I/O read was accepted or the core
  request granted, and the window of a later Invalidate stays open from its
  start (Meeting requests, maintenance operation and traffic on one line).
* An I/O read that shows memory's copy makes it the line's value only if
  the line has not changed since the read was accepted, because the order
  of an I/O read and other accesses to its line is free (I/O port,
  Ordering, and Meeting requests).
* An I/O write answered after the line was seen with memory's copy may have
  been dropped with the line. A partial write answered SLVERR may have
  failed on any of its lines that met a memory read error, and two such
  writes of one line may both have failed. The value without such a write
  stays possible until a read decides it. A write is taken as dropped when
  an L1 still holds the line at its response, because performing it would
  have taken that copy back. It can still have been performed before the
  drop, so an I/O read accepted before the line was seen with memory's copy
  may return it over any value the line held while the write was in flight.
* A burst that touches a line twice writes it with two partial line
  operations, even when their strobes together cover the line. They are
  performed in either order and a refill error can fail one alone, so a read
  may show the bytes of the second without those of the first (I/O port,
  Bursts and responses, Line operations, Ordering and Responses).
* An I/O read may return any value the line held while the read was open.

Memory writes and errors
------------------------

A memory write must carry the latest value of its line. It may carry an
older one only when full-line I/O write misses alone replaced it since, and
never a value older than memory's last write of the line. While a Clean
covering the line runs, a memory write may also carry any value the line
held since the Clean started, because the line stays valid and a later I/O
write can be answered before the Clean's writeback reaches memory
(Maintenance, and Meeting requests).

Every memory read error must be answered by exactly one error grant or
SLVERR of its line, and an error grant or SLVERR with no error to answer
fails. Because a write response does not show which line failed, a write
answered SLVERR counts for at least one and at most all of the read errors
of its partial lines, and the total is checked at the end. A Load refill
that meets a memory read error ends the Load short and is answered by no
grant, so each read error of a line of a Load's range while the Load runs
may stay unanswered when the Load ends with LOAD_SHORT. An I/O write
seen performed implies that every earlier write of its id is performed. The
error accounting is off in ``ctrl_errors``, ``io_data_error`` and
``tag_held``, whose retired ways give error grants that no memory read error
explains.

After every cycle the scoreboard checks each line whose L1 state changed for
one writer or many readers.

Memory reads
------------

Every memory read must be explained by something open at its AR handshake:
a read request of a core for the line (from the request to its grant), an
I/O burst over the line (from its address handshake to its last read beat
or write response), or a Load whose range holds the line (until a read of
MNT_STATUS or IRQ_STATUS shows the command ended). The testbench takes all
of these from the ports, so reads of requests driven outside the L1 agents
are explained too.

Once any partition has had PF_CTRL.EN set since reset, a read that nothing
else explains is accepted as a prefetch where the specification allows one.
Some core must have sent read requests in the line's 4 KiB page at two
adjacent indices, and one at an index L at or past the second of them in
their direction, with the line ahead of L in that direction and no further
from it than the largest DISTANCE taken with EN set for a partition the
core has belonged to. The rule follows from the
streams (Interface specification, Prefetching). A stream is confirmed only
by events at adjacent indices, its last line only moves forward after that,
it asks only for lines ahead of its last line within the distance in use,
and every event is a core's read request. The rule holds in whatever order
the prefetcher takes the events, because the pair can be read in either
direction. It counts neither DEGREE nor lost events, so it is looser than
the streams, and the directed cases check those exactly. A read that no
request explains when prefetching has been off since reset fails.

A memory read error of a read that only a prefetch explains is answered by
no grant, so it is not owed one. One of a read that a request and a prefetch
can both explain is owed as before, but may be left unanswered at the end.
After a read error of a read that a prefetch may have made, the next data
grant of the line without the error flag needs a memory read of the line
after the error (or an I/O write of the line in between, which can install
it), because a failed prefetch installs nothing (Errors). The counter check
below also checks the log of such an error.

Stash hints
-----------

Every StashHint that reaches a core must name that core and a line of a
stash write accepted for it, and it must arrive after the last W beat of the
line. The core's bit in STASH_CTRL must be set in a value that the line
operation can have taken. A line operation is queued no earlier than the
cycle of its last W beat and before its hint, and a STASH_CTRL write applies
to line operations queued from the third cycle after its access phase
(Writes under traffic). Both handshakes are stamped from the same sample of
the ports, so the testbench compares their cycles directly and accepts
either value of a write whose third cycle falls in that window.

At the end of a test with stash writes, STASH_SENT must equal the hints the
cores received, and STASH_SENT plus STASH_DROPPED must lie between the stash
line operations that had to offer a hint (answered OKAY with the target
enabled in every value they can have taken) and those that may have
(answered SLVERR, or with STASH_CTRL written in their window). A
hint-caused read is checked as any read. ``random_mix``, ``io_random``,
``all_mix`` and the ``top_bound_*`` tests send stash writes, and
``random_mix`` and ``io_random`` withhold one target's fwd credits now and
then, so that hints are dropped.


Prefetching
===========

Counter check
-------------

A test calls ``pf_counters_check`` (``counters_check`` of ``gw_tb_pf``) at
its end. It waits until no memory read has started for 200 cycles, so that
queued prefetches have been issued, then reads PF_FILLSp, PF_USEFULp and
MISS_COUNTp of every partition and PF_CTRLp of every partition against the
register model. ``pf_counters_clear`` clears the 24 counters once memory
reads have been quiet for 100 cycles.

The check works from units that the ports show since each register's last
write (or reset). A memory read that a core request explains counts as a
miss of that request's partition. A read that only a prefetch explains
counts as a fill of the prefetch's partition. A read that both explain is
either, and if it was a fill, the core request that waited for it is a first
use, so it adds one to MISS_COUNT or one to PF_FILLS and one to PF_USEFUL.
A core read granted with no memory read of its line since the request is a
first use when the line's last read was one that only a prefetch explains
and nothing has used the line since. A read error adds nothing to PF_FILLS,
and one to MISS_COUNT when a request explains it. Which of these a unit is
cannot always be told at the ports, so the check is exact or a bound as
follows:

* Each of the 24 registers must lie between the least and the greatest
  count its units allow. It is exact when every unit is unambiguous.
* For each partition and over all partitions, MISS_COUNT plus PF_FILLS and
  PF_FILLS less PF_USEFUL must lie within the bounds their units allow.
  These sums are exact whenever every read has a known partition and no
  prefetch error or Load read is involved, whatever mix of misses and
  prefetches the ambiguous reads were. They are checked only when the two
  registers were cleared with no read or first use between the clears, and
  the run says so when they are not.
* A partition of a core request is any that CORE_PART can have given it
  between its request and its grant (with three cycles for a write to
  apply), and that of a prefetch is any partition that had EN set and to
  which a core whose requests allow the read has belonged.
* A unit that lies within 48 cycles before or 24 cycles after a register's
  clear may or may not be counted after the clear.
* A read error that a prefetch may have caused, since MEM_READ was last
  cleared, requires IRQ_STATUS.MEM_READ, ERR_MEM_READ holding the first
  error's line (any of those within 16 cycles of the first) and
  ERR_OVERFLOW bit 4 exactly when a second error came. Errors within 64
  cycles of the clear relax these checks to the lines that may have been
  logged.

A miss whose memory read met an error is counted in MISS_COUNT, because the
line was read from memory for the request (Registers, MISS_COUNTp).

``pf_ctrl_write`` writes PF_CTRLp and checks PSLVERR against the refusal
rule (EN set with DEGREE outside 1 to 4 or DISTANCE outside 1 to 32) and the
value read back. The model expects the fields as taken, reserved bits zero
and CUR_DISTANCE equal to DISTANCE, or, with ADAPT set once 256 fills of
the partition can have happened since the write, a value that halving and
doubling reach from DISTANCE.

Directed cases
--------------

The ``top_pf_*`` tests run with 16 sets per bank and one core in each
stream, which reads one line at a time and waits 100 cycles after each
grant. A reference of the streams (``gw_tb_pf_streams``) takes the events
the case expects, and after each read every line of the case's pages and
the lines just past their ends must have been read from memory exactly as
often as the reference and the case's drops say. At the end each case
checks its own expected PF_FILLS, PF_USEFUL and MISS_COUNT of every
partition exactly, then runs the counter check.

======================== ==============================================================
Test                     Stimulus and expected outcome
======================== ==============================================================
``top_pf_stream_up``     24 reads upwards (DEGREE 2, DISTANCE 6). Nothing is read
                         after the first read, and each event asks for the lines the
                         reference gives, at most DEGREE, up to DISTANCE ahead.
``top_pf_stream_down``   24 reads downwards (DEGREE 3, DISTANCE 5).
``top_pf_page_end``      Streams up to index 63 and down to index 0 (DEGREE 4,
                         DISTANCE 8). No line of the next or previous page is read.
``top_pf_drop_busy``     The prefetch's line is held by core 1's miss, whose read is
                         held, and then by an I/O partial write miss whose refill is
                         held. The line is read once, by its holder.
``top_pf_drop_hit``      The line is already in the L2. It is not read again, and
                         reading it later is no first use.
``top_pf_drop_token``    BW_BURST0 1 and BW_RATE0 1. The event comes from a miss that
                         took the partition's token while younger misses of the
                         partition wait in the banks of both lines asked for, which
                         are never read. With the budget lifted the stream goes on
                         from its next line.
``top_pf_drop_victim``   WAY_MASK0 with one way, held by core 1's miss in the set.
``top_pf_drop_wb``       WAY_MASK0 with one way holding a dirty line, and 17 full-line
                         I/O write misses in the bank while write addresses on its
                         memory port are not taken.
``top_pf_drop_retired``  Two bits of a dirty line's tag entry flipped, and a hit in the
                         set retires the way (TAG_FATAL checked). The prefetch into the
                         set is dropped.
``top_pf_drop_queue``    Cores 1 to 7 hold 14 shared entries of bank 3 with misses
                         whose reads are held. The bank keeps the first four lines
                         asked for, drops the fifth and sixth, and fetches the four
                         once its misses end.
``top_pf_quota``         Partition 3 (cores 3 and 4) prefetches at SLOT_QUOTA3 0, then
                         at 2 with core 3 holding two shared entries of bank 0. Its
                         prefetches there are dropped, while partition 0's stream in
                         the same banks fetches every line and hits on every read
                         after its first two (design review P4). The partitions'
                         PF_FILLS are exact.
``top_pf_evict_unused``  WAY_MASK0 with two ways. The prefetched line takes the older
                         line's way, and the next miss in the set evicts it unused:
                         the other line still hits, and the prefetched and the older
                         line are read again.
``top_pf_meet_inflight`` Core 0 reads a line whose prefetch read is held. No grant
                         comes while the read is held, the line is read once, and the
                         grant is a first use.
``top_pf_fill_error``    A prefetch read with SLVERR: MEM_READ logged with the line,
                         no error grant, and the line's read then misses. Then the same
                         while core 0 waits for the prefetch: the request reads the
                         line itself and gets it without the error flag, ERR_OVERFLOW
                         bit 4 is set and the log keeps the first line.
``top_pf_ctrl_live``     Reset values, ID, refused and taken PF_CTRL writes with the
                         values read back, then a stream under writes: new DEGREE and
                         DISTANCE from the next event, refused writes changing
                         nothing, EN clear training nothing while first uses still
                         count, and EN set again continuing the stream's state.
                         PF_FILLS and PF_USEFUL clear on any write.
``top_ctrl_readback``    Every RW register, PF_CTRL0 to PF_CTRL7 with EN set and
                         clear, the write-to-clear counters, IRQ_STATUS and the
                         read-only registers, each written and read in the very next
                         transfer. The read must show the write (CUR_DISTANCE equal to
                         DISTANCE, a counter zero), and a refused write must change
                         nothing. A START is followed at once by MNT_STATUS (BUSY only),
                         MNT_COUNT (at most 1), MNT_CTRL and refused range writes.
                         ``top_ctrl_readback_full`` runs it with 512 sets. Neither
                         runs a stream or the counter check.
``top_pf_lock``          WAY_LOCK 0x0003 and WAY_MASK0 0x000F. A Load of 128 lines into
                         partition 0 runs beside three streams of 64 lines (DEGREE 4,
                         DISTANCE 16), and three more streams follow. No loaded line is
                         read from memory after the Load, and each still hits. Its
                         counters get the general check only.
``top_pf_throttle``      ADAPT with DEGREE 4 and DISTANCE 32. Four cores each touch two
                         lines of fresh pages until at least 256 fills came, none used,
                         then one core reads whole pages until 544 fills. CUR_DISTANCE
                         must match a window count of the fills and first uses seen at
                         the ports (16 after the unused window, 32 again after the used
                         one). A window that ends within four first uses of 64 or 192,
                         or a fill that may have been a demand read, fails the case as
                         undecidable.
======================== ==============================================================

The cover points ``c_pf_ctrl_taken``, ``c_pf_ctrl_refused``,
``c_pf_fills_read`` and ``c_pf_useful_read`` record a PF_CTRL write taken and
refused and a non-zero read of PF_FILLS and of PF_USEFUL.


Far atomics
===========

Scoreboard
----------

An atomic is a store of the requester into its line's store order. The
model opens an entry for every atomic when the core queues it, and the L2
decides where the atomic falls among the other writes of the line, so the
scoreboard places it in one of two ways:

* When data leaving the L2 shows a value that the line's value does not
  explain, the scoreboard searches for the shortest sequence of open
  atomics and pending I/O writes (the I/O writes in their own order) that
  gives the data seen, and takes that sequence into the line's order. An
  atomic that would not change the line is left out of the search.
* An atomic that no data has shown yet is placed by its AtomicData. The line
  it returns must be the line's latest value, or that value with open
  atomics and I/O writes that nothing has shown yet. It may also be a value
  the line held since the atomic was sent when only I/O writes followed it,
  which are then applied again over the atomic's result.

An atomic that was placed before its AtomicData arrived must return the line
as it was before it. It may instead return a line held earlier when only I/O
writes lie between that give the same line in either order, such as writes
of other bytes, because the search takes one of two equal orders. The
atomic is then moved ahead of those writes. In ``top_bound_rsp_full_s2``
(coverage build) a SWAP of word 0 is answered after a later atomic on its
line, and returns word 5 from before a partial I/O write that the search
had placed ahead of the SWAP.

When an atomic is placed or moved ahead of I/O writes in this way, every
line between them that data leaving the L2 showed (a grant, a memory write
or the data that placed an atomic) must also occur in the new order, so an
answer that matches no order of the writes still fails.
Each mismatch is reported with the first word that differs, and the model
then continues from the returned line. An I/O read may see the line with up
to three open atomics performed.

AtomicData must answer an atomic of that core and id, and an atomic must be
answered by AtomicData alone. The L1 agent sends no CompAck for it, and the
requester must hold no copy of the line when AtomicData arrives, because the
L2's SnpInv takes the requester's own copy. A malformed atomic must be
answered with the error flag. The error flag on a well-formed atomic must be
explained by a memory read error of the line that is still owed an answer,
or by a line that the case marks as poisoned, and it must not follow data
that already showed the atomic's result. The outcomes that the scoreboard
accepts beyond these are listed in Limits of the simulation checks.

Directed cases
--------------

The eight directed cases run with 16 sets per bank and no random evictions.
Each keeps its own copy of the line values it expects, apart from the
scoreboard, checks every answer's old value and whole line against it, and
reads the line back from another core after the atomic.

======================== ==============================================================
Test                     Stimulus and expected outcome
======================== ==============================================================
``top_at_ops``           Every operation at both sizes over 36 pairs of old value and
                         operand drawn from 0, 1, the largest positive, the most
                         negative, all ones and a random value. A SWAP of one core sets
                         the location, the operation of a second core follows and a
                         third core reads the line. The upper half of a 4-byte operand
                         and compare is filled with noise, CAS matches on every other
                         pair, and six 4-byte CAS have a compare that differs from the
                         location only in that upper half. Offsets lie at the start
                         and end of each beat.
                         Every fifth read keeps its copy, so the next atomic meets a
                         holder.
``top_at_states``        One ADD of 8 bytes on a line that is absent, present with no
                         copy, S at other cores (also with a failing CAS), S at the
                         requester, E or M at another core, and E or M at the
                         requester. Each holder gets exactly one SnpInv and no core a
                         SnpShared, no L1 keeps a copy, memory is read once for the
                         absent line only, and MISS_COUNT0 counts that miss alone.
                         Then the requester's Evict goes one cycle ahead of its
                         atomic, four times on an E or S line with the request channel
                         held so that the atomic arrives first, and four times on an E
                         line with the channel free, where the Evict may arrive first
                         and unlist the requester.
``top_at_putm_cross``    48 rounds in which an M holder's PutM and another core's ADD
                         leave 0 to 3 cycles apart. The answer must be right in every
                         round, and the case fails as a corner not reached unless at
                         least one SnpInv finds the PutM waiting for its WbAck and at
                         least one PutM is decided first.
``top_at_victim``        Partition 1 holds one way. An atomic miss of core 0 evicts a
                         victim that is modified in core 3, or dirty in the L2 and
                         shared by cores 4 and 5. Every holder of the victim gets one
                         SnpInv, the victim is written to memory once with its data,
                         and the atomic's line is read once.
``top_at_errors``        A refill error (error flag, MEM_READ logged with the line,
                         line unchanged), misses in a set with a retired way (error
                         flag, TAG_FATAL, success after a set and way Invalidate), six
                         malformed atomics, double-bit errors on clean and dirty
                         lines, two atomics behind a clean line's double-bit error,
                         and single-bit errors in the beat the atomic does not target.
                         The outcomes are listed below.
``top_at_order``         24 rounds in bank 1. Cores 5 to 7 queue hits on other lines,
                         cores 0 to 3 each send an ADD to one line and core 4 reads
                         it 0 to 3 cycles later. The four old lines must chain from the
                         line's value in some order, and a read that kept its copy
                         must have seen a value of that order.
``top_at_counter``       Eight cores each add 1 to one 8-byte word 40 times
                         (``+AT_COUNT`` changes the count). No answer has the error
                         flag, every old value is different and within the count, and
                         the word reads as its start plus 320.
``top_at_meet``          Two cores on one location in the same round, with and without
                         copies (one pair in one cycle is required). An atomic 0 to 3
                         cycles from an I/O write or a stash write of its line, whose
                         answer must show one of the two orders, and the line must end
                         in that order. An atomic 0 to 5 cycles from a Load (with
                         WAY_LOCK ``0x0003``), a Clean or a Flush of its line, with
                         memory checked after a final Flush.
======================== ==============================================================

``top_at_errors`` expects these outcomes:

* A malformed atomic (op 10 or 15, size 0 or 1, an 8-byte location at offset
  4, a 4-byte location at offset 34) is answered with the error flag. No
  core is snooped, the holder keeps its E copy, memory is neither read nor
  written, the line is unchanged and ERR_PROTOCOL_INFO holds the core,
  channel 1, opcode 1 and cause 3.
* A double-bit error on a clean line, in the other beat, in another word of
  the beat or at the location, makes the atomic read its line once more from
  memory. The answer has no error flag and carries memory's copy,
  DATA_UNCORR is logged with the line, and memory holds the atomic's result
  after a Flush. With two atomics behind the error, neither answer has the
  error flag and the two old lines must chain from memory's copy.
* A double-bit error on a dirty line in another word leaves the atomic
  performed without the error flag. The old value and every other word must
  be as before, and the case prints the bad word without checking it. After
  a Flush, memory holds the atomic's result beside the bad word and
  DATA_UNCORR is set.
* A double-bit error on a dirty line at the location gives the error flag.
  A sharer still loses its copy, DATA_UNCORR is logged with the line, and a
  Flush writes the line as it was read. An atomic on memory's copy then
  succeeds.
* A single-bit error in the beat the atomic does not target, on a clean and
  on a dirty line, sets ERR_DATA_CORR_COUNT to 1, logs DATA_CORR with the
  line and leaves the row written back corrected.

Random traffic
--------------

``top_at_random`` (seeds 1 and 2) runs 400 random operations per core on
six shared lines and 20 lines of set 3 in bank 2, which the L2 and the L1s
keep evicting. A quarter of the operations are atomics, random evictions
come at 30 per mille and 1% of memory reads fail. Three of ten random
evictions are followed at once by an atomic on the same line, so that the
atomic can overtake its Evict. An atomic takes any operation and size at an
aligned offset, a quarter of the operands are small values and a quarter
are small values inverted, and half of the CAS compare with the location's
value. The test fails as a corner not reached unless every operation at
each size is answered, and unless some atomic was sent with its line held,
some right behind an Evict of its line, and some had its requester's copy
taken by a SnpInv.

``+AT_PCT=n`` turns n% of the random operations of any top-level test into
atomics on the same lines, and ``+AT_EVICT_PCT=n`` sets the share of
evictions followed by an atomic (30% by default). Every ``top_all_mix`` line
sets ``+AT_PCT=8``, and the test then requires at least 100 atomics and
prints the atomics answered, those with the error flag and those whose
result was seen before their AtomicData. Every ``top_bound_*`` line sets
``+AT_PCT=8`` too, so atomics run under the life bound.

Unit tests
----------

============================ ==========================================================
Test                         What it checks
============================ ==========================================================
``data_array``,              Every operation, size and limit pair through DC_ATOMIC and
``data_array_atomic``        DC_ATOMIC_LB against the testbench's own result function,
                             which is first checked on worked values. The error cases
                             of the data command (nothing sent or written for a clean
                             base with a double-bit word, the error answer and kept
                             poison for a dirty location, poison kept beside a
                             performed atomic, a 4-byte location beside a double-bit
                             half word, scrubbed single-bit errors, a line buffer base
                             over a poisoned way). The order cases check 7 cycles from
                             the queue to the first response beat and 9 to done,
                             atomics on one line issued 9 cycles apart, 16 atomics on
                             different lines issued within 75 cycles, a read and a
                             write held behind an atomic's write, copies beside
                             atomics, merges and an atomic with no tracker hold, and a
                             head that waits for its operand.
                             A random run mixes atomics with reads, writes, merges and
                             copies of three sets. ``+TEST=atomic`` runs only these
                             cases with four times the random commands.
``bank_atomic_paths``        Miss in the fill pass, dirty and clean hits, L1 copies of
                             another core, of the requester and shared, every operation
                             and size from eight cores, an atomic ahead of its Evict and
                             across a PutM, a Clean or Flush between atomics, and the
                             install in the requester's partition. The line must end
                             valid, dirty and directory I with no sharer. A miss, a
                             dirty hit and a hit on a modified copy must leave their
                             line at commit, and a clean hit must hold it until done.
``bank_atomic_errors``       Malformed atomic, refill error, clean line redone from
                             memory, dirty location and dirty other word with a
                             double-bit error, and a miss in a set with a retired way.
``bank_atomic_counter``      Eight cores with one ADD each outstanding on one counter,
                             400 atomics at one every 16 cycles or fewer, then 300 with
                             two cores reading the line.
``bank_atomic_spread``       400 atomics spread over lines of the bank, at one every 8
                             cycles or fewer.
``bank_atomic_random``,      Random traffic with 15% atomics from any L1 state, one in
``bank_atomic_random_s2``    16 malformed, then beside Loads and beside stash writes.
                             The expected line changes at the atomic's data command and
                             is restored when the command reports a clean-base error.
                             An atomic's miss must raise no training event, and each
                             part must reach answers with and without the error flag
                             and an early release.
``tracker_atomic_admit``     An atomic waits while no operand slot is free and other
                             requests pass it, a malformed atomic needs no slot, and the
                             slot given at the grant reaches the atomic's issue.
``ingress``, ``ingress_s2``  Atomics and malformed atomics among PutMs, wb order per
                             core and bank, the operand beat as beat 0 with the atomic
                             flag, cause 3 reports with core and line, a malformed
                             atomic dropped for want of a credit reported as cause 0,
                             and the wb credit returned within 3 cycles after the beat
                             is taken (at the grant for a malformed atomic).
``egress``, ``egress_s2``    AtomicData sent as any data message, with the error flag
                             on both beats when either beat was written with it.
============================ ==========================================================

Cover points
------------

The cover points ``c_at_<op>_4`` and ``c_at_<op>_8`` record an atomic of
each operation and size on the writeback channel, ``c_atomic_malformed`` a
malformed one, ``c_atomic_data`` and ``c_atomic_data_error`` AtomicData
without and with the error flag, and ``c_atomic_from_holder`` a SnpInv that
reaches a core whose own atomic of the line is open.


Test list and CI
================

``dv/tests.list`` holds every test and seed, 275 lines. ``make test`` runs
the CI list, which is the same on every machine. It is the list less the
seeds named in ``dv/regress_only.txt``, under this rule:

* The lowest seed of every test stays, unless that seed takes more than
  600 CPU seconds in ``dv/test_times.txt``.
* Every seed that a row of ``dv/mutants/mutants.tsv`` names or that
  ``make coverage`` keeps stays.
* Every ``top_bound_*`` seed stays.

The rule is there to bring ``make ci`` within the 90 minutes it may take on
a machine of two cores (the README gives the measured time), and every seed
it leaves out runs in ``make regress``, which runs in full before any change
of the RTL or the testbench lands. ``make test`` checks
``dv/regress_only.txt`` against the rule before it starts and fails on a
name that the rule keeps. A new line of ``dv/tests.list`` runs in ``make
ci`` unless its name is added to ``dv/regress_only.txt``, and no line is
taken out of ``dv/tests.list``. The CI list holds 184 tests. These 91
seeds run only in ``make regress``:

============================ ================ =========================
Test                         Seeds in CI      Seeds only in regress
============================ ================ =========================
``tracker`` (unit)           1                2 to 4
``top_random_mix``           1                2 to 8
``top_credits_min``          1                2 to 8
``top_dr6_busy_set``         1                2 to 8
``top_mem_err``              1                2 to 8
``ingress`` (unit)           1                2
``egress`` (unit)            1                2
``io_port`` (unit)           1                2, 3
``prefetch`` (unit)          1                2, 3
``prefetch_ordered`` (unit)  1                2
``top_evict_mix``            1                2 to 8
``top_evict_dirty``          1                2 to 8
``top_evict_shared``         1                2 to 8
``top_evict_hazard``         1                2 to 8
``top_split_l1``             1                2 to 8
``top_mnt_traffic``          1                2
``top_io_random``            1                2 to 4
``top_io_reset``             1                2
``top_io_write_budget``      1                2
``top_apb_first_cycle``      1                2
``top_way_mask_shrink``      1                2
``top_all_mix``              1, 7             2 to 6, 8
``top_at_random``            1                2
``top_bw_burst_random``      1                2
``top_pf_seq``               none             1
``top_pf_seq_full``          none             1
============================ ================ =========================

``top_pf_seq`` and ``top_pf_seq_full`` leave the CI list for their run
times (about 1,100 and 2,100 CPU seconds). The seeds that stay beyond the
lowest are named by mutation rows or kept by ``make coverage``.

``make ci`` runs the proofs of ``make formal`` first, with only ``lint`` and
``elab`` beside them at the lowest priority, because each proof has a
wall-clock limit that simulations on the same cores could push it past. It
then runs ``test``, ``mutants`` and ``coverage`` one after another, each
with ``JOBS`` runs at once (every core by default). A failing target fails
``make ci`` once the targets beside it have ended, and the targets after it
do not start.

``make test``, ``make regress``, ``make mutants`` and ``make coverage``
start the longest tests first, by the CPU seconds in ``dv/test_times.txt``,
and a test that the file does not list starts first. The runner writes the
same table to ``build/test/times.txt`` after every run. Refresh
``dv/test_times.txt`` from the table of a ``make regress`` run
(``build/regress/test/times.txt``) when tests are added or change length.

Regression
----------

``make regress`` runs every line of ``dv/tests.list`` in the simulator and
then again in the coverage build with no test left out. Each part prints its
results as they come and then its counts of tests passed, failed and failed
as known issues. The target ends with the two parts together in the line
``N passed, N failed``. It fails on any failure that the known issues do
not list and on a coverage report below its limits. A known issue in the
simulator is a line "- `name`: reason" of the README's known issues, and one
in the coverage build a line "- `name` in the coverage build: reason". You
run ``make regress`` in full on the final design of every change to the RTL
or the testbench. A seed that fails there is listed as a known issue and
stays in the list.


Coverage
========

``make coverage`` builds every testbench of the test list in Verilator with
line, branch and cover-point coverage, runs the tests ``JOBS`` at a time and
merges the data of the tests that pass. It fails below 90% of the lines or
branches of the RTL, and on a cover point of the test plan that no test
reaches and that ``dv/coverage_exclusions.txt`` does not list with its
reason. The 122 cover points are SystemVerilog cover properties in
``dv/tb/gw_tb_cover.sv`` on the ports of ``gw_l2``. Each testbench is built
once, one at a time on every job, and its tests start as soon as it is
built.

The model's evaluation code is compiled at -O1, the rest at -O0, and loops
of more than 1,000 statements are left rolled. Rolled loops make Verilator
evaluate some combinational blocks more often, so hit counts differ from an
unrolled build. Verilator counts no line for a continuous assignment, so the
SECDED and ECC blocks have no line points. ``top_random_init`` runs from
zero state in this build.

Exclusions
----------

``dv/coverage_exclusions.txt`` lists the lines that no test can reach and
the cover points that may stay unmet, each with its reason. An unmet cover
point is given as ``cover:name``. A block of lines is given by its file and
the text of each of its lines after a ``|``, not by line numbers, and the
comparison ignores leading and trailing blanks:

::

   rtl/bank/gw_protocol.sv default arm of the first-pass case, whose items name every bank operation code
   | default: begin
   | end

The report finds that text in the file and leaves out the lines and
branches of the lines found, which it prints with each reason. It fails when
the text is not in the file, when it occurs more than once and when it
leaves out no coverage point, so an exclusion cannot slide onto other code
as the file changes. When you change excluded code, you change its text in
the list to match. The check compares text only, so after a change around an
excluded block, such as a new item of that case, you also check that its
reason still holds.

Skip list
---------

``make coverage`` leaves out the tests named in ``dv/coverage_skip.txt``,
because their data adds nothing to the rest. ``dv/coverage_gain.py`` writes
the list from a coverage run of every test, such as the second part of
``make regress``:

::

   python3 dv/coverage_gain.py build/regress/coverage --skip dv/coverage_skip.txt

The script first drops the seeds of ``dv/regress_only.txt``, then whole file
lists, so that their testbenches are not built, and then single tests, the
costliest first, as long as every line, branch and cover point hit by all
the tests keeps a test that hits it. A failing test gives no data. If the
script keeps a seed of ``dv/regress_only.txt``, ``make test`` names it, and
you take it out of that file. The list in the repository was written from
the coverage part of ``make regress`` on 1def875 and keeps 25 tests, which
hit the same 4,572 lines, 1,348 branches and 143 cover points as all 275
tests. A change of the design or the tests can move a point to a skipped
test. A lost cover point fails ``make coverage``, but lost lines and
branches only lower its figures, so you write the list again after such
changes.


Mutation table
==============

``dv/mutants/mutants.tsv`` lists one-line faults, each with the test that
must catch it. ``make mutants`` applies each row to a copy of the
repository under the build folder and runs its test there, for the units
named in ``MUTANT_UNITS`` of the Makefile. A unit is listed once its own
tests pass.

The rows were drawn once with ``shuf`` by ``dv/mutants/mutate.py draw``
from the lines that synthesis reads, leaving out assertions,
simulation-only code, loop headers and elaboration checks, half of them
from control logic. The fault is the first operator of the script's fixed
list that applies to the line. Rows 52 to 61 were drawn with ``--since``
from the lines that stashing added. Rows 54 and 55 named lines that the hint
slots replaced, so they left the table, and rows 60 and 61 were drawn on the
new lines. Rows 62 to 69 were drawn with ``--since`` from the lines that
way locking added. Rows 70 to 78 were drawn with ``--since`` from the lines
that the prefetcher added, in the tracker's admission and chain, the
protocol engine, ``gw_prefetch`` and the control block's counters. Rows 70
and 72 survived their first tests (``bank_pf_admit`` and ``bank_pf_fill``)
and name ``tracker`` and ``bank_pf_drops``, which kill them. Row 43 left the table, because the
prefetcher rewrote its line in the tracker's chain (the head flag of a new
entry now follows the CAM's busy match), and rows 19, 48 and 51 name the
lines their text moved to. The table is
committed before any run, later draws only add
rows, and a row leaves the table only if it does not build or its line is
gone.

Rows 79 to 96 come from the lines that far atomics added. Rows 79 to 82
were drawn with ``--since`` in the ingress, rows 83 to 88 in the data array
and rows 91 to 96 in the bank (the operand store, the release of a line at
commit, the response slot check and the fill pass's data command). Rows 89
and 90 were picked by hand on the data array's error rules for atomics,
because the draw gave no row there, and each takes the first operator of
the list as a drawn row does. Row 96 names ``bank_atomic_paths``, which
checks that a fill-pass atomic leaves its line at its commit. Row 88 left
the table when the ALU came to add and compare in halves, because its line
is gone. Rows 97 and 98 were drawn with ``--since`` from the lines of the
bandwidth regulator's cut of its buckets and spare pool, and rows 99 and 100
from the lines of the ALU's halves. Row 98 left the table when the
regulator's full-bucket mend moved its compare into the bucket's cut flag.
Rows 101 to 106 were drawn with ``--since`` from the final lines of that
mend, and the existing cases of ``bw_regulator`` kill all six, so none
needed a new case. Row 102 parks the tokens of a partition whose misses wait,
where they should leave the parked ones, and only the busy spells after
idle ones at BURST 2 catch it. Row 100 left the table when the ALU came
to compare in 16-bit quarters, because its line is gone. Rows 107 and 108
were drawn with ``--since`` from the lines of the quarters, both from data
logic, because none of those lines is control logic by the script's rule.
They turn the unsigned compare of every quarter and the signed compare of
the top quarter into less-or-equal. The directed atomic cases of
``data_array`` kill both, because a MIN or MAX of two values with the same
top quarter can then return the wrong one, and an output beat of the data
array differs from the testbench's model.

A mutant is killed when its test fails on its own, by a failed check or
assertion or by the testbench's watchdog. A build error, a wall-clock
time-out or a log that reaches 1 GiB is no kill. The simulator stops a
mutant's run at its first error. A survivor needs a new test or a proof of
equivalence. At most two rows may be waived, each with its reason in the
table. Row 46 is waived. It is the elaboration check of the data command
queue's depth, drawn before such checks were left out of the draw, and it
only disables a parameter check that no legal depth trips. Its equivalence
is argued, not proved. Row 94 is waived too, so the limit is reached. It
changes only the reset value of the tracker wait unit's ``detach_r``, which
no output shows in the cycle after reset. Its equivalence is argued, not
proved. Row 66
was waived before far atomics, because it only widened the data array's hold
of a command behind a copy. The data array now holds every command behind a
pending merge, copy or atomic write of its row, so the fault delays a
merge's second beat, which a ``data_array`` check catches, and its waiver
was taken out. Row 64 survived ``bank_load_random``, its first test, and
names ``top_lock_load_absent``, which kills it.


Formal
======

``make formal`` runs in CI. Each proof has a wall-clock limit, 300 s in
``dv/formal/tracker/tracker.sby`` (900 s for its four-entry proof) and
600 s for the others in the Makefile.

===================================== ======================================= ================
Target and tasks                      Property                                Depth
===================================== ======================================= ================
age_arbiter n4_prove, n10_prove       Grant rules and wait bound of           Unbounded (PDR)
                                      ``gw_age_arbiter`` at 4 and 10 sources
age_arbiter n4_cover                  A steal and a hand-off                  Cover, 12
tracker n2_prove, n3_prove, n4_prove  One owner per line at two, three and    Unbounded
                                      four entries, with a Load's             (k-induction, 3)
                                      displacement, replay and steal and
                                      with prefetches at two and three
                                      entries (``n4_prove`` runs without
                                      either)
tracker n3_cover                      Covers of the one-owner harness,        Cover, 14
                                      a displacement, its steal, the
                                      replay and three prefetch covers
                                      among them
tracker_life n2_step_bmc              Every entry that no other entry holds   Bounded, 24
                                      up steps within 8 cycles, and some
                                      live entry always does
                                      (``a_entry_step``, ``a_bank_step``)
ingress prove                         Credits and delivery of one             Unbounded
                                      ``gw_ingress_core``                     (k-induction, 2)
ingress cover                         A full request buffer and a delivery    Cover, 20
                                      of each channel
mem_if bmc                            Same-line order of refills and          Bounded, 10
                                      writebacks
mem_if cover                          Covers of the memory interface harness  Cover, 12
io_port rd_bmc                        Read order and counts                   Bounded, 14
io_port wr_bmc                        Write order and counts, and each        Bounded, 11
                                      hint's line and target core
io_port rd_cover, wr_cover            Covers of both sides                    Cover, 14 and 11
===================================== ======================================= ================

Depths count the reset cycle. To run one proof, call its sby file from its
folder as the Makefile does, for example:

::

   cd dv/formal/io_port && sby -f -j 2 --prefix ../../../build/formal/io_port io_port.sby wr_bmc

Two more targets run outside CI. ``make formal_progress`` proves the two
step properties of tracker_life unbounded at two entries (task ``n2_step``,
13 to 29 minutes against its limit of 30). ``make formal_full`` proves one
owner per line with stronger invariants at three, four and five entries
(about 13 minutes), checks it at the shipped 32 entries to a depth of 10
(task ``n32_bmc``, about 22 minutes), and then attempts the unbounded proof
at 32 entries (task ``n32_prove``), which is undecided at its limit of
3,600 s, so the target fails. It ends with ``n4_load_prove``, the
four-entry one-owner proof with a Load's displacement, whose induction step
did not finish within 900 s in two runs and which has not been run to its
limit of 3,600 s.

The tracker harness admits prefetch heads of any line and partition, and
stands in for the pipeline's prefetch results (a drop, a commit as a miss,
the fill). It admits them with ``PF_FREE`` at 0, because at two to four
entries the shipped rule of four free shared entries would never grant
one, and with a fixed large quota, so the quota drop is left to
simulation. At four entries the induction step with prefetches ran past
its 900 s limit twice, so ``n4_prove`` runs with ``PREFETCH`` at 0.

The tracker harness admits Loads as the pipeline produces them. A Load's
committed request pass ends it, refills into a claimed way, or displaces a
valid line (``NX_DISP``) when the entry holds no claim yet, and a replay
commits only its end or a refill into its claimed way. The steal of a
displacing Load needs a third line, so the proof tasks use a four-line
address space. The rule that only a miss evicts is stated once, in
``gw_trk_props``, for simulation and the proofs alike, and admits a Load that
holds a claim while it displaces.

Limits of the proofs
--------------------

* A Load's displacement is proved at two and three entries only. At four
  entries ``make formal`` proves the rule without displacements.
* Prefetch entries are proved at two and three entries only, with the
  rule of free shared entries at zero and no quota drop. At four entries
  the induction step did not finish within 900 s.
* ``make formal_progress`` was not run again after its harness began to
  admit Loads, so its unbounded step proof is shown only for the design
  before way locking. ``tracker_life n2_step_bmc`` covers Loads to its depth.
* No unbounded one-owner proof has closed at six entries or more. The depth
  of 10 at 32 entries reaches at most eight live entries. The claim of a way
  by at most one entry is checked only in simulation, because it rests on
  the lookup pipeline's victim choice, which the harness leaves free.
* No bound on a tracker entry's life is proved. The step properties hold at
  two entries only with the environment answering within the harness's
  times and with the pipeline's refusal rules in place of a retry count.
  The count of steps in an entry's life, which would turn them into a life
  bound, is argued in *Gromwell-L2 architecture*, Progress, and not proved.
  The life property itself (task ``n2_life``) is in neither target. It
  passes at depth 43 only because no entry can be 40 cycles old by then, and
  at depth 68 an entry is still live 64 cycles after allocation, in a trace
  that includes a refill error and was not followed back.
* The memory interface's checks reach no write response within 10 cycles,
  so the release of a write held behind an older write of its line is
  checked only in simulation. PDR on the memory interface and k-induction of
  its writeback checks were each undecided after about five minutes.
* The I/O port's 16-burst limits are not reached at depths 14 and 11 and are
  checked only in simulation. PDR on the write side was undecided after
  about five minutes.
* The ingress proof covers one core's ``gw_ingress_core``. The PutM data
  streams and the rsp up routing of ``gw_core_ingress`` are checked by their
  own assertions in simulation, and delivery is proved as a safety property,
  so a message that a bank never grants is not found by it.
* Under a load average of about 50, the tracker's three-entry proof (47 s of
  CPU) and the ingress proof (118 s of CPU) ran past their limits and
  failed, and both passed when run again without the limits.


Gate-level test
===============

``make gls`` runs one top-level test on the synthesized netlist of the full
design (``SETS=512``) with the simulation models of the standard cells and
RAM macros and no cell delays. Every register starts from an unknown value.
The target synthesizes the design first when ``build/synth/netlist.v`` is
missing. ``GLS_TEST`` selects the test (``smoke`` by default) and
``GLS_SEED`` its seed.

The gate-level build reads the testbench list ``dv/tb/gls.f`` and defines
``GW_GLS``. The netlist has no RTL hierarchy, so that build leaves out the
blocks that read or flip bits of the RAM models. The ``data_error``,
``ctrl_errors``, ``io_data_error``, ``error_data_shared``, ``tag_held``,
``io_poison_evict``, ``at_errors`` and ``bound_*`` tests need those blocks
or the tracker probe, and they stop with a failure there.


Limits of the simulation checks
===============================

Scoreboard
----------

* The scoreboard accepts some outcomes that it cannot tell apart at the
  ports. After a discard or a lost write it accepts memory's copy and that
  copy with any later I/O writes, a write answered SLVERR may have failed on
  any of its partial lines, and the maintenance completion check leaves out
  lines with an I/O write still unanswered.
* An I/O read that shows memory's copy after its line changed while the
  read was open settles nothing, so both values stay possible until a core
  grant or a later read decides.
* The rule that an I/O write seen performed implies every earlier write of
  its id was never needed in the ``all_mix`` seeds, so that order is checked
  only through the response order.

Error cases
-----------

* The positions of the tag entries in a tag RAM row are not specified, so
  the tag cases of ``all_mix`` find the bits of a line's entry by the change
  that its installation makes. The last write of a tag row can stay out of
  the RAM model until the next write of that RAM, so a second line is
  installed before the row is read, and a case is left out (and counted)
  when the row still shows no change. The way field of ERR_TAG_FATAL_LOC is
  not checked for the same reason.
* A double-bit tag error on a way that a transaction holds is handled and
  logged only by the first lookup of the set after the transaction ends, so
  in a set without further traffic it stays unreported. The bank case
  ``tag_claimed`` and ``top_tag_held`` cover fills, snooping reads, a recall
  victim and a PutM. The way of a maintenance operation has no directed
  case.
* No directed case places a double-bit tag error, a relink or a steal on the
  holder of a bank's set reservation.
* The bank's error merge holds one report per source. A newer report from
  the lookup pipeline, the data array or the protocol checks is lost while an
  older one of the same source waits, which is at most four cycles. Only
  timeout reports wait for their turn.
* The 64-cycle bound on logging a timed-out entry rests on the tracker's own
  worst case of 2 x 32 cycles. The bank's configuration register, its error
  merge and the control block's event register add cycles, so that worst
  case is not shown to meet the bound. The directed test checks one entry.

Life bound
----------

* The life bound assertion is off unless a test line enables it. The
  ``top_bound_*`` tests and ``bank_reserved_hit`` enable it. It also passed
  on the bank test's random cases with every response time at 100 cycles
  and T_K at 0, times chosen by reading the testbench, whose random stalls
  have no hard limit. Its token term holds only where the environment limits
  the writebacks charged to a partition, which the design does not, and the
  check does not tell a corrected error from others, so it must stay off in
  tests that inject errors.
* The ``top_bound_*`` tests see each allocation at the tracker's admission
  ports but not the free, so a life is measured to the entry's last message,
  and a life that ends silently is caught only by TRK_TIMEOUT, which those
  tests set to the bound. The bound is taken at A = 31 because the probe
  cannot count live entries. It comes to about 100,000 cycles against worst
  lives of a few thousand, so these tests catch starvation, not a slow path.
  Their own check uses the first form of the bound (six passes, without the
  T_F, T_M and set-wait terms), which is stricter than the specification's
  form that the tracker's assertion uses.
* ``top_bound_mnt_claimed`` checks each set and way Flush against 7 x L from
  START to MNT_DONE, the stated 6 x L for its wait and one more L for its
  own life.

Stashing
--------

* The case of a hint that reaches a target whose Evict of the line still
  waits in the L2 (``top_stash_evict_queued``) cannot see at the ports when
  the L2 decides the Evict. It holds the target's answer to the stash
  write's SnpInv so that the Evict meets the line busy, and checks the
  directory afterwards through a store of a third core, which must snoop
  every holder.
* Four hint outcomes in one cycle are not reached at the top level, because
  the I/O port ends at most one line every four cycles. The control block's
  unit test (``ctrl_regs``) counts four in one cycle.
* In the random tests a hint never finds its target still holding the line,
  because the stash write takes every L1 copy back first. The core's rule
  for that case (drop the hint) is checked by the L1 agents only.
* Stashing's message model reaches every stash write path, a hint-caused
  read and a snoop behind a hint, but not a dropped hint or a hint held back
  by a waiting snoop (*Gromwell-L2 protocol models*). Those are shown only in
  simulation.

Way locking
-----------

* Which way a miss fills and which locked way a Load chooses are not
  visible at the ports. The lock model marks a line that was in the L2 before
  a WAY_LOCK write as possibly locked, and the directed cases accept every
  displacement that such lines and the loaded lines allow, while requiring a
  displacement where the known loaded lines fill the locked ways. Each
  displaced line must be recalled from its holders, written to memory when
  dirty and missed on its next read. In its run, ``top_lock_stream``
  displaced only lines from before the lock, never a loaded line.
* ``top_lock_write_in_flight`` takes the WAY_LOCK write's cycle from its
  readback, a few cycles after the access phase, so misses sent in that gap
  count as possible fills of the newly locked ways. The check is looser than
  the specification by those cycles.
* ``top_lock_quota`` sees a bank's Load entries only through their memory
  reads, so its limit of five per bank is checked on a lower bound of the
  entries held.
* No test changes WAY_LOCK or WAY_MASK during a Load's displacement at the
  top level. The bank's unit test ``bank_load_replay_lock`` does.

Prefetching
-----------

* Training events, prefetch queues and drops are not visible at the ports.
  The scoreboard's rule for prefetch reads ignores DEGREE, lost events and
  stream replacement, and the counter check gives bounds where a read can
  be a miss or a prefetch. Only the directed cases, which run one read at a
  time, check DEGREE and the lines asked for exactly.
* The drop for a full prefetch queue is shown in one bank held by misses;
  a queue held by the load limit of 8 passes in 16 cycles is not.
* The token drop is shown with younger misses of the partition waiting in
  the prefetches' banks. A drop with no token in a bank and no miss waiting
  there depends on how tokens are handed to banks, which the specification
  does not state, so it has no case.
* ``top_pf_quota`` holds partition 3's shared entries with misses whose
  memory reads are held, not with misses waiting for tokens as the review
  case P4 describes. The effect on the bank's queue is the same.

Far atomics
-----------

* An atomic whose result no data shows before its AtomicData is placed in
  the line's order by the line it returns, so the order of such atomics
  against each other and against I/O writes is checked only through those
  lines. An atomic that does not change the line, such as a failing CAS,
  may be placed on any value the line held since it was sent.
* After the line was seen with memory's copy, an atomic sent before that
  may return any value the line held since it was sent, because it may have
  been performed on a copy that was then lost.
* The search that explains data by open atomics takes at most eight pending
  I/O writes and 4,096 steps, and an I/O read is compared with at most three
  open atomics performed (256 values). An outcome beyond these is not
  explained by atomics.
* A double-bit error outside the location on a dirty line is set up only in
  ``top_at_errors`` and in the unit tests. The case leaves the bad word out
  of its own check and prints it, but the scoreboard compares the whole
  returned line with the line as the case stored it, so it expects that word
  to carry exactly the stored bits, two of them flipped. It does not accept
  any other value for that word, although the design lets such words
  differ. The random tests place no double-bit data error on a line that
  atomics reach.
* The random tests send only well-formed atomics. Malformed atomics reach
  the top level only in ``top_at_errors``, which prints, without failing, a
  note when their AtomicData carries data other than zeros. The bank's unit
  test requires zeros.
* ``top_at_meet`` runs atomics beside a Load, a Clean and a Flush of their
  line, but not beside an Invalidate. At the top level an Invalidate can
  meet an atomic only in the random maintenance of ``top_all_mix``.
* The prefetch checks see an atomic as a ReadUnique of its line from the
  cycle the L2 samples it to its AtomicData, so they accept a prefetch that
  the atomic could have trained, although atomics never train the
  prefetcher. That rule is checked only in the bank's unit test.
* ``top_at_contended`` and ``top_at_bank`` time AtomicData at the core
  ports, not the data array's writes, and their figure leaves out the first
  and last quarter of the answers.

Performance not measured
------------------------

* While a miss holds a bank's set reservation, later misses in that set wait
  and their claiming passes are replayed once two claims have been taken.
  The cost to hit latency in sets with small partition masks is not
  measured. The bank cases ``set_order`` and ``reserved_hit`` show the
  ordering, but no test shows a miss starved over many releases.
* While a response slot holder's core has slots available, every other
  core's responses in that bank are refused until the holder commits. The
  bank test shows many such refusals, and their cost to throughput is not
  measured.
* A request pass that would use a way withheld by a waiting set and way
  operation is replayed, not parked, so it takes an issue slot every pass
  until the operation frees.

Build and run resources
-----------------------

* The coverage build of the top-level testbench needs 1.5 GB in its largest
  process. The peak of a whole ``make coverage`` run is not measured.
* A growth of simulator memory with simulated time (about 2.2 GB after
  12,000 cycles) was reported and not reproduced with the simulator version
  of the tool layer. Peaks were 0.6 GB for ``smoke``, 0.9 GB for
  ``random_mix``, 0.9 to 1.3 GB over 110,000 cycles of ``io_random`` and
  about 1.1 GB for ``all_mix``. The port event logs of tests that set
  ``log_events``, the latency samples of the measurement tests and the
  per-line tables of the model and the memory model still grow with the
  run.
