# Gromwell-L2

Gromwell-L2 is a 2 MiB, 16-way, four-bank inclusive L2 cache shared by eight
cores, written in SystemVerilog. It keeps a MESI directory in its tags, holds
up to 32 transactions per bank, isolates eight partitions by ways, tracker
entries and memory bandwidth, reaches memory through two AXI4 masters, gives
I/O masters coherent access through an AXI4 slave, can stash the lines an
I/O master writes into a chosen core's L1, and cleans, invalidates and
flushes lines on command alongside traffic.
The top module is `gw_l2`.

```
 8 cores (req, wb, rsp up | fwd, rsp down)      I/O AXI4 slave     APB
        |                                           |               |
   core ingress / egress                     I/O port (bursts   control
        |  (credit buffers, response buffers)   to line ops)   (registers,
        v                                           |           counters,
   +---------+  +---------+  +---------+  +---------+           error logs, irq)
   | bank 0  |  | bank 1  |  | bank 2  |  | bank 3  |  <-- maintenance engine
   +---------+  +---------+  +---------+  +---------+
        |            |            |            |
        +------ memory interface (refill queues, writeback buffers,
                 |               bandwidth regulator)    |
            AXI4 master 0 (banks 0, 1)          AXI4 master 1 (banks 2, 3)
```

## Features

- Eight core ports with credit-based req, wb, rsp up, fwd and rsp down
  channels, 256-bit data in two beats per line.
- Four banks of 512 sets by 16 ways, each with its own lookup pipeline, tracker
  of 32 entries (two reserved per core, a shared pool of 16), protocol engine,
  pseudo-LRU replacement under a per-partition way mask, and a data array of
  SRAM macros with SECDED and scrubbing.
- MESI directory with an 8-bit sharer vector per way, snoop forwarding,
  invalidation with acknowledgement counting, recalls of victims held in L1,
  and SECDED on tags with retirement of ways that lose their address.
- Two AXI4 masters with a 16-line writeback buffer per bank, same-line
  ordering of refills and writebacks, and a token-bucket bandwidth regulator
  per partition that lends idle budget.
- An I/O-coherent AXI4 slave with 128-bit data, 16 read and 16 write bursts
  outstanding, INCR, WRAP and narrow bursts split into line operations that
  run in all four banks at once. Reads snoop lines modified in an L1, full-line
  writes invalidate, partial writes merge in the bank's data path, and write
  order per id is kept.
- Stashing of I/O writes. A write burst names a target core in AWUSER, and
  each line it writes is offered to that core as a StashHint on fwd, which
  the core may answer with an ordinary ReadShared. A full-line stash write
  that misses is allocated in the L2 without a memory read, so that read
  hits. Hints are never waited for. Each bank holds one hint per core, sent
  only when no snoop for that core is queued, and drops a hint that finds
  it taken. STASH_CTRL enables targets, and STASH_SENT and STASH_DROPPED
  count the hints.
- A maintenance engine for Clean, Invalidate and Flush over an address range,
  a set and way range or the whole cache, one line operation per programmed
  interval in several banks at once, completing only after the memory writes
  it depends on are answered.
- APB registers for the partition map, way masks, slot quotas, bandwidth
  budgets, tracker timeout and stash targets, with occupancy, miss and stash
  counters, error logs and an interrupt.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | The design, with file lists `rtl/gw_l2.f` (synthesis) and `rtl/common/macro_models.f` (simulation models of the RAM macros) |
| `dv/` | Unit testbenches (`dv/unit/`), the top-level testbench (`dv/tb/`), protocol models (`dv/model/`), formal proofs (`dv/formal/`), mutation table (`dv/mutants/`) and test cases (`dv/tests/cases/`) |
| `doc/` | Interface specification, architecture, design review and protocol models |
| `sw/` | Register header `gw_l2_regs.h` |
| `syn/` | Timing constraints and layout settings |
| `tools/` | Everything that names the simulator, synthesis, layout and equivalence tools; see `tools/README.rst` |

## Running

The test command is:

```
make ci
```

It runs `lint` (Verilator `-Wall` and slang on `rtl/gw_l2.f`), `formal`
(the proofs and bounded checks in `dv/formal/`), `elab` (synthesis lint for
latches, loops, undriven and multiply driven nets), `test` (the unit and
top-level tests of the CI list, described below), `mutants` (the mutation
table for the units whose tests pass) and `coverage` (line, branch and
cover-point coverage in Verilator, described below). `make regress` runs
every test and seed of `dv/tests.list`, in the simulator and in the coverage
build. Other targets are `model` (protocol models, outside CI),
`formal_progress` (the unbounded proof of the tracker's step checks, outside
CI), `formal_full` (the tracker's one-owner rule at five entries and at its
shipped 32 entries, outside CI), `synth` (the full design at 480 MHz), `pnr`
(one bank at 64 sets through layout and equivalence checking) and `gls` (a
top-level test on the synthesized netlist). The tools behind each step are
listed in `tools/README.rst`.

### Continuous integration

`.ci/run` installs its packages with apt and runs `make ci`. The proofs of
`formal` run first, with `lint` and `elab` beside them at the lowest
priority (`nice -n 19`). Every proof has a wall-clock limit, and on a
machine with two cores the simulations beside it could push it past the
limit, so no simulation starts until the proofs end. Then `test`, `mutants`
and `coverage` run one after another, each with `JOBS` runs at once (every
core by default). A failing target fails `make ci` once the targets beside
it have ended, and the targets after it do not start.

`dv/tests.list` holds every test and seed. `make test` runs the CI list,
which is the same on every machine: the lines of `dv/tests.list` less the
seeds named in `dv/regress_only.txt`. Its rule is as follows. A test run on
one seed, and each seed of a test run on two, stays in the CI list. Of a
random test run on three seeds or more, the two lowest seeds stay, and so
does every other seed that a row of `dv/mutants/mutants.tsv` names or that
`make coverage` keeps (that `dv/coverage_skip.txt` does not name). Every
other seed may be named in `dv/regress_only.txt`. The CI list therefore
holds every directed and unit test, every test of the measured results,
every life bound test (`top_bound_*`), the test of every mutation row, every
test that `make coverage` runs and at least two seeds of every random test.
`make test` checks `dv/regress_only.txt` against the rule before it starts
and fails on a name that the rule keeps in the CI list. A line added to
`dv/tests.list` runs in `make ci` unless its name is added to
`dv/regress_only.txt`, and no line is ever taken out of `dv/tests.list`.

Of the 170 lines of `dv/tests.list`, the CI list holds 108. These 62 seeds
run only in `make regress`:

| Test | Seeds in `make ci` | Seeds only in `make regress` |
|---|---|---|
| `tracker` (unit) | 1, 2 | 3, 4 |
| `io_port` (unit) | 1, 2 | 3 |
| `top_random_mix` | 1, 2 | 3 to 8 |
| `top_credits_min` | 1, 2, 7 | 3, 4, 5, 6, 8 |
| `top_dr6_busy_set` | 1, 2 | 3 to 8 |
| `top_mem_err` | 1, 2 | 3 to 8 |
| `top_evict_mix` | 1, 2 | 3 to 8 |
| `top_evict_dirty` | 1, 2 | 3 to 8 |
| `top_evict_shared` | 1, 2 | 3 to 8 |
| `top_evict_hazard` | 1, 2 | 3 to 8 |
| `top_split_l1` | 1, 2 | 3 to 8 |
| `top_io_random` | 1, 2 | 3, 4 |
| `top_all_mix` | 1, 2, 6, 8 | 3, 4, 5, 7 |

Seed 7 of `top_credits_min` and seeds 6 and 8 of `top_all_mix` stay
because `make coverage` keeps them.

`make regress` runs every line of `dv/tests.list` in the simulator, and then
every line again in the coverage build of `make coverage` with no test left
out. Each part prints its results as they come and then its counts of tests
passed, failed and failed as known issues. The target ends with the counts
of both parts together, in the line `N passed, N failed`, and fails on any
failure that the known issues do not list and on a coverage report below
its limits. A known issue in the simulator is a line "- `name`: reason" of
the known issues below, and one in the coverage build a line "- `name` in
the coverage build: reason", so that each build has its own. You run
`make regress` in full on the final design of every change to the RTL or the
testbench. A seed that fails there is listed as a known issue and stays in
the list. The coverage data of its second part can write the skip list of
`make coverage` again:

```
python3 dv/coverage_gain.py build/regress/coverage --skip dv/coverage_skip.txt
```

The script drops the seeds of `dv/regress_only.txt` before the other tests,
so that the tests that `make coverage` keeps are tests that `make ci` runs
anyway. If it keeps one of those seeds all the same, `make test` names it,
and you take it out of `dv/regress_only.txt`.

`make test`, `make regress`, `make mutants` and `make coverage` start the
longest tests first, by the CPU seconds in `dv/test_times.txt`. A test that
the file does not list starts before the others. `dv/run_tests.sh` writes
the same table to `$(BUILD)/test/times.txt` after every run, and you refresh
`dv/test_times.txt` from the `make regress` run (in
`$(BUILD)/regress/test/times.txt`) when tests are added or change length.
A test's log may reach 1 GiB, and a run that passes it is stopped and
fails. In `make mutants` the simulator also ends a mutant's run at its
first error, which already fails the test. `make coverage` builds its
testbenches one at a time on every job and starts each test as soon as its
testbench is built. `TESTS` names another test list for `make test`,
`make regress` and `make coverage`, for example a few lines copied from
`dv/tests.list`.

The figures below were measured on this machine on the design as built.
`make regress` ran from a clean clone of commit efb331c under
`taskset -c 2-7` with `JOBS=6`, with layout, synthesis and gate-level runs
on the other two cores. `.ci/run` then ran from a clean clone of commit
5a09aff with an empty HOME under `taskset -c 0,1`, so that `nproc`, and
with it `JOBS`, was 2, while the other six cores were idle except for two
minutes of 20 extra random seeds. The two commits differ only in the
README, the documents, the message model, `dv/coverage_skip.txt` and
`dv/test_times.txt`, which were written again from that regress run. The
previous two-core figure (41.5 minutes, before stashing) was measured with
`make regress` running on the other six cores, which shared the machine's
memory bandwidth, so the two are not comparable.

| Run | Result | Time |
|---|---|---|
| `.ci/run` on two cores | passed | 27.4 minutes (1,642 s) |
| `formal` in it, with `lint` and `elab` beside, and the package install | every proof passed | 4.8 minutes |
| `test` in it | 108 passed, 0 failed, 1,790 CPU seconds of tests | 15.0 minutes |
| `mutants` in it | 52 killed, row 46 waived | 0.7 minutes |
| `coverage` in it | 18 passed, lines 99.6%, branches 99.4%, 87 of 87 cover points | 6.9 minutes |
| `make regress`, simulator part | 170 run, 170 passed, 0 failed, 0 known issues, 4,684 CPU seconds of tests | 13.1 minutes |
| `make regress`, coverage part | 170 run, 170 passed, 0 failed, 0 known issues, lines 99.6% (3,698 of 3,714), branches 99.4% (1,064 of 1,070), 87 of 87 cover points | 8.9 minutes |

All 170 tests in the coverage build and the 18 that `make coverage` keeps
hit the same 3,698 lines, 1,064 branches and 87 cover points. Each test now runs on one simulator
thread (see `tools/README.rst`), which took less CPU time than two threads
when as many tests run as there are cores.

### Mixed random test

`top_all_mix` runs every source of traffic and error together on eight
seeds. The eight cores, each with an instruction and a data L1, work on 60
shared lines and six private lines each, and the I/O master sends every
burst kind (INCR, WRAP, FIXED, narrow, unaligned, exclusive) to 44 of the
shared lines. Of its writes, 30% ask for a stash to a random core or to
one core, and each core reads the hinted lines at its own random rate or
drops the hints. Alongside run maintenance commands of every operation over
every kind of range, Loads of random ranges of the shared lines into random
partitions, register writes of the partition map, way masks, WAY_LOCK, slot
quotas, bandwidth budgets, tracker timeout and STASH_CTRL, memory read and write errors
(2% and 5% of transfers), and random ready, valid and credit backpressure on
every channel the testbench drives. Between maintenance commands the test
injects single-bit data errors into lines under traffic and, on lines of
sets that no traffic reaches, single- and double-bit tag errors and
double-bit data errors, each with its logged outcome checked. Halfway
through, the L2 is reset with the cores and the I/O master busy, and the
cores, the APB port and the I/O port are then accessed in the first cycle
each can take a transfer. The test prints its event counts every 5,000
cycles and fails when any kind of event stays below its minimum, listed at
the end of `dv/tb/gw_tb_all_cases.svh`.

From the tenth maintenance command on, a Load follows every command. A WAY_LOCK write locks a few random ways, none, or all of them,
and WAY_MASK writes mostly keep a way that is not locked. Every write of
either register is checked against its refusal rule (PSLVERR, and the value
read back). `top_mnt_traffic` also runs Loads among its commands, with ways
2 and 3 locked, into partition 0 or into partition 1, whose mask holds no
locked way, so that each Load of partition 1 must end with LOAD_SHORT.

The scoreboard expects the latest value of a line in its store order on
every read, with these exceptions, which the specification allows:

- After an Invalidate covering the line, or a memory write error of the
  line, a read may return memory's copy (with I/O writes merged after the
  refill), but only if memory was read for the line after that event. This
  stays allowed until the Invalidate completes, because a read can be
  performed before the command reaches the line, and a set and way or
  whole-cache walk can meet the line again in another way after its
  refill. After that, the next read settles it. A later Invalidate that
  covers the line before any read has settled the earlier one keeps the
  earlier start, because a refill in between may already hold memory's copy.
  A read that shows memory's copy settles only the Invalidates that had
  completed by the acceptance of an I/O read or the grant of a core
  request, because its line operation can come before that of a later
  Invalidate (Meeting requests, maintenance operation and traffic on one
  line). The window of the later Invalidate then stays open from its start.
  An I/O read that shows memory's copy makes that copy the line's value
  only if the line has not changed since the read was accepted. The
  interface specification leaves the order of an I/O read and the other
  accesses to its line free (I/O port, Ordering, and Meeting requests), so
  the read's line operation can have been performed before that change,
  and its beats can arrive after a later store.
- An I/O write answered after the line was seen with memory's copy may
  have been dropped with the line, and a partial write answered SLVERR may
  have failed on any of its lines that had a memory read error. Two such
  writes to one line may both have failed. The value without such a write
  stays possible until a read shows which one the line holds, and a write
  is taken as dropped when an L1 still holds the line at its response,
  because performing it would have taken that copy back.
- A burst that touches a line twice writes it with two partial line
  operations, even when their strobes together cover the line. The two are
  performed in either order, and a refill error can fail one of them alone,
  so a read may show the bytes of the second without those of the first,
  and the write is answered SLVERR (I/O port, Bursts and responses, Line
  operations, Ordering and Responses).
- An I/O read may return any value the line held while the read was open.

A memory write must carry the latest value, or an older one only when
full-line I/O write misses alone replaced it since, and never a value older
than memory's last write of the line. While a Clean covering the line runs,
it may also carry any value the line held since the Clean started, because
the Clean leaves the line valid and a later I/O write of it can be answered
before the Clean's writeback reaches memory (interface specification,
Maintenance, and Meeting requests). Every memory read error must be
answered by exactly one error grant or SLVERR of its line, and an error
grant or SLVERR with no memory read error or data error to answer fails.
Because a write response does not show which line failed, a write answered
SLVERR counts for at least one and at most all of the read errors of its
partial lines, and the total is checked at the end. A Load refill that
meets a memory read error ends the Load short and is answered by no grant,
so each read error of a line of a Load's range while the Load runs may stay
unanswered when the Load ends with LOAD_SHORT. An I/O write seen
performed implies that every earlier write of its id is performed too. The
error accounting is off in `ctrl_errors`, `io_data_error` and `tag_held`,
whose retired ways give error grants that no memory read error explains.

Every StashHint that reaches a core must name that core and a line of a
stash write accepted for it, arrive after the last W beat of the line's
data, and find the core enabled in STASH_CTRL at some cycle between that
beat and the hint. A STASH_CTRL write is taken as applying from four cycles
after its access phase, one more than the interface specification states,
because the testbench samples each port one edge late, and either value is
accepted until then. At the end of a test that sent stash writes,
STASH_SENT must equal the hints the cores received, and STASH_SENT plus
STASH_DROPPED must lie between the stash line operations that had to offer
a hint (answered OKAY with the target enabled throughout) and those that
may have (answered SLVERR, or with STASH_CTRL written meanwhile). A
hint-caused read is checked as any read. `random_mix`, `io_random`,
`all_mix` and the `top_bound_*` tests send stash writes, and `random_mix`
and `io_random` withhold one target's fwd credits now and then, so that
hints are dropped.

A test list line can switch on the tracker's life bound assertion by adding
the plusarg `+GW_TRK_BOUND` and all eight of the environment's response
times, for example `+GW_T_SNP=200 +GW_T_FWD=200 +GW_T_ACK=200
+GW_T_RD=200 +GW_T_WR=200 +GW_T_READY=100 +GW_T_CREDIT=100
+GW_T_TOKEN=0`. A missing time ends the run with a fatal error. The
progress section of the interface
specification gives the bound and the meaning of each time.

`top_bound_rsp_full`, `top_bound_wb_full` and `top_bound_tokens` run Loads
of one to four lines beside their traffic, so that the bound covers Load
entries: into partitions 0 and 1 on the lines of bank 0, into each of the
four partitions of `top_bound_wb_full`, each of which has one locked way,
and into the throttled partitions 1 and 3 of `top_bound_tokens`. WAY_LOCK
is written before the bound applies, because the bound assumes that no
configuration register is written during an entry's life, so these runs do
not change WAY_LOCK under traffic. `top_bound_mnt_claimed` runs no Load.

On release 1.0, seed 7 of `top_all_mix` failed in the coverage build, whose
random streams give other traffic than the simulator's on the same seed.
Its port trace showed two faults of the scoreboard and none of the design.
At cycle 15,665 the I/O port accepted write #912 (id 151, a 256-byte WRAP
burst from 0x120170), which touches line 0x4805 twice, as bytes 48 to 63
and then bytes 0 to 47. The refill of one of the two line operations met a
memory read error, the other was performed alone, core 5 read the line with
bytes 0 to 47 written at cycle 16,059, and the write was answered SLVERR.
The scoreboard had taken the two operations only in their burst order and,
because their strobes together cover the line, treated it as a full-line
write that cannot fail on a refill. At line 0x4825, an I/O read accepted at
cycle 19,571 returned memory's copy with partial write #1168 merged, as
refilled after whole-cache Invalidate 12. Its line operation came before
address Invalidate 13 discarded the line again, which the specification
allows (Meeting requests). The scoreboard had merged the two Invalidates
into one window and let that read close it, so a later read of memory's
copy at cycle 21,034 failed. The scoreboard now follows the two rules
listed above, and the seed passes in both builds.

The seeds of the three random tests were then run beyond the list, in the
coverage build `top_all_mix` 1 to 16, `top_random_mix` 1 to 16 and
`top_io_random` 1 to 12, and in the simulator the seeds that the list does
not hold (`top_all_mix` and `top_random_mix` 9 to 16, `top_io_random` 5 to
12). On the release's testbench, seeds 12 and 14 of `top_all_mix` failed
in the coverage build, and after the first fix seed 3 failed in the
simulator. Each was traced at the ports to the testbench. In seed 12 two
partial writes to one line both failed on refill errors, which the
scoreboard did not allow. In seed 3 a read during an address Invalidate
showed memory's copy and closed the window before the command discarded
the line. In seed 14 a tag case injected a double-bit error while core 7's
Evict of the line still waited for a tracker entry, so the way was retired
with an L1 copy listed, as the error rules require, and later misses in
the set got error grants. The tag cases now wait until core 7 has all of
its request credits back and then one lookup pass. On commit e7ff01f all
44 seeds passed in the coverage build and all 24 in the simulator. These
extra seeds are not in `dv/tests.list`.

With stash writes in their traffic, further seeds were run beyond the list
in the simulator on the design as built: `top_random_mix` 9 to 14,
`top_io_random` 5 to 10, `top_all_mix` 9 to 12 and seed 3 of each
`top_bound_*` test, 20 runs, all passed (761 CPU seconds). On the design
before the hint slots, the same seeds with seed 4 of each bound test (24
runs) had passed, and so had `top_random_mix` 1 to 8, `top_all_mix` 1 to
12, `top_io_random` 1 to 4 and the bound tests in the coverage build,
except `top_all_mix` seed 9, which ended with one memory write error
against the test's minimum of three while the combined test injected them
at 3%. The combined test now injects 5%, and its seeds 1 to 8 passed at
that rate.

### Coverage

`make coverage` builds every testbench of `dv/tests.list` in Verilator with
line, branch and cover-point coverage, runs the tests `JOBS` at a time, merges
the data of the tests that pass and fails below 90% of the lines or branches
of the RTL, or on a cover point of the test plan that no test reaches and
`dv/coverage_exclusions.txt` does not list with its reason. The cover points
are SystemVerilog cover properties in `dv/tb/gw_tb_cover.sv`, watching the
ports of `gw_l2`. The tests named in `dv/coverage_skip.txt` are left out,
because their data adds nothing to the rest. `dv/coverage_gain.py` writes
that list from a run of every test, such as the second part of
`make regress` (see Continuous integration). It
first drops whole file lists, so that their testbenches are not built, and
then single tests, the costliest first, as long as every line, branch and
cover point hit by all the tests keeps a test that hits it. A failing test
still runs but gives no data. The list was written again from the
regress run of the design with stashing, on the test list of 170 tests,
and keeps 18 tests, which hit the same 3,698 of 3,714 lines, 1,064 of
1,070 branches and 87 of 87 cover points as all the tests together (see
Continuous integration). A change of the design
or the tests can move a point to a test that is skipped. A lost cover point
fails `make coverage`, but lost lines and branches only lower its figures,
so you write the list again from a run of every test after such changes.
The model's evaluation code is compiled at -O1, the rest at -O0, and loops
of more than 1,000 statements are left rolled. Rolled loops make Verilator evaluate some
combinational blocks more often, so their hit counts differ from an
unrolled build, but on three tests the logs and the points hit were the
same. Verilator counts no line for
a continuous assignment, so the SECDED and ECC blocks have no line points,
and `top_random_init` runs from zero state there.

### Gate-level test

`make gls` runs one top-level test on the synthesized netlist of the full
design (`SETS=512`), with the simulation models of the standard cells and RAM
macros and no cell delays. Every register starts from an unknown value. The
target synthesizes the design first when `$(BUILD)/synth/netlist.v` is
missing. `GLS_TEST` selects the test (`smoke` by default) and `GLS_SEED` its
seed.

The gate-level build reads the testbench list `dv/tb/gls.f` and defines
`GW_GLS`. The netlist has no RTL hierarchy, so that build leaves out the
testbench blocks that read or flip bits of the RAM models. The `data_error`,
`ctrl_errors`, `io_data_error`, `error_data_shared`, `tag_held`,
`io_poison_evict` and entry life (`bound_*`) tests need those blocks or the
tracker probe and stop with a failure there.

In every build, the testbench asserts that the control outputs of `gw_l2`
are known (neither X nor Z) on each clock edge from the first one after reset
is released. These are the credits and valids of the core ports, the valids
and readies of the memory masters and the I/O slave, `o_apb_pready` and
`o_irq`, and also `o_mem_wlast` while its valid is high and `o_apb_pslverr`
while `o_apb_pready` is high.

## Measured results

Each figure names the make target that measured it.

| Measurement | Target | Result | Make target (test) |
|---|---|---|---|
| Unloaded hit latency, request accepted to first data beat | at most 14 cycles | 14 cycles | `make test` (`top_latency`) |
| Sustained hit bandwidth, eight cores, random hits, 20% rsp down backpressure | at least 85% of 128 bytes per cycle | 95.1% | `make test` (`top_bandwidth`) |
| Isolation, hit rate of a pointer-chasing core in a four-way partition against seven streaming cores | at least 98% of standalone | 100% of standalone | `make test` (`top_isolation`) |
| Isolation, mean latency of the same core | at most 1.25 times standalone | 1.18 times (16.6 against 14.0 cycles) | `make test` (`top_isolation`) |
| Fairness, random misses from eight cores, worst core in each 10,000-cycle window | at least 90% of an equal share | 99.6% (three windows) | `make test` (`top_fairness`) |
| Clock of the full design (`SETS=512`, 1,076,282 cells) at the slow corner | 480 MHz, no negative slack | worst slack +41.0 ps by the layout estimate, met, on a path of 28 cells from the tracker's allocation register `alloc_r` into the issue register `issue_r`; -985.8 ps with an ideal clock and wide nets unbuffered, on a path from the data array's `merge_copy_r` into a data macro's write data (units in the table below) | `make synth` |
| One bank (`SETS=64`, 145,355 standard cells and 26 macros) after layout, slow corner setup | no negative slack | +4.07 ps, met, on the path from the rsp up input port `i_rspup[256]` into the data array's line buffer write register `lb_wr_data_r` (see the known issues) | `make pnr` |
| One bank after layout, slow corner hold, fast corner setup and hold | no negative slack | +41.5, +423.5 and +8.4 ps | `make pnr` |
| One bank after layout, routing | every net routed, no DRC | met (no unrouted net, no router DRC violation, no open or dead end) | `make pnr` |
| Routed bank against its RTL | equivalent | equivalent, with unknown array reads as don't-care | `make pnr` |
| Synthesized full design (`SETS=512`, 1,076,282 cells) from unknown values | passes one top-level test, control outputs known after reset | `smoke` passed (run in 21 s), `io_random` on seed 1 passed (run in 74 s, with stash writes), `stash_burst` passed (run in 24 s) | `make gls` (`GLS_TEST=smoke`, `GLS_TEST=io_random`, `GLS_TEST=stash_burst`) |
| A stashed line at its target core, full-line stash write hit | none stated | 15 cycles from the write response (B handshake) to the first DataE beat at the target core, for each of 8 lines (the full-line miss gives the same). The core's first access to each line is an L1 hit, and its only request for the line is the hint-caused ReadShared | `make test` (`top_stash_measure`) |
| Coverage of the RTL over the test list, in Verilator | 90% of lines and branches, every cover point of the test plan | 99.6% of lines (3,698 of 3,714), 99.4% of branches (1,064 of 1,070), 87 of 87 cover points, 3 line exclusions with reasons; the 18 tests kept all passed | `make coverage` |
| I/O partition at a rate of 16 lines per 1,024 cycles (BURST 4), streaming full-line write misses | within the budget | 16 lines in each window after the first (35 in the first, after an idle spell), against 250 to 256 when unlimited | `make test` (`top_io_write_budget_s1`) |
| I/O port alone, 256-byte INCR bursts over the four banks (`SETS=16`) | none stated | reads 15.7 bytes per cycle on hits and 11.9 on misses, full-line writes 15.7 on hits and misses, reads and writes of hits together 15.7 each; memory 11.9 and 15.6 bytes per cycle in the miss phases | `make test` (`top_io_throughput`) |
| Locked working set, L2 hit rate of a real-time core in a four-way partition whose 64 KiB working set was loaded into two locked ways, against seven streaming cores and misses of its own in the set of each line ahead of its read | 100% | 100% (256 of 256 L2 reads hit, no line of the working set read from memory after the Load) | `make test` (`top_lock_measure`) |
| I/O read latency beside a Load of 64 KiB of absent lines into partition 1 with SLOT_QUOTA1 4 and BW_RATE1 64 lines per 1,024 cycles, with misses of two other partitions | none stated | mean 104.3 cycles against 102.5 without the Load (worst 134 against 122), at most 4 Load refills outstanding in each bank | `make test` (`top_lock_quota`) |

The latency, bandwidth, isolation and fairness rows were measured again by
`make test` in the two-core `.ci/run` on commit 5a09aff, on the design with
stashing, and are unchanged.
The memory model behind the measurements has a fixed 60-cycle read latency.
The isolation test puts core 0 alone in partition 0 with way mask `0x000f` and
cores 1 to 7 in partition 1 with way mask `0xfff0`, with bandwidth budgets
unlimited and slot quotas at their reset value of 16.

The locked working set case uses the same partitions with WAY_LOCK `0x0003`.
A Load into partition 0 refills the 1,024 lines of the working set into
ways 0 and 1 (one line in each of sets 0 to 255 of every bank). Cores 1 to 7
then stream misses over 8 MiB each, and core 0 reads 256 random lines of
the working set. Ahead of each read, core 0 misses once in the set of each
of the next four lines it will read, with tags spread over 64 MiB, so every
line read has met four misses of partition 0 in its set. A read is a miss
when memory is read for its line after the read was issued. Without the
lock (WAY_LOCK 0 and the working set read in by core 0 instead of the
Load), 2 of the 256 reads hit, in a run of the same case on a copy of the
test that is not kept.

The throttled Load case counts, in each bank, the refills of the Load's
lines from their AR handshake to their last R beat. A bank's Load entries
cannot be seen at the ports, and a Load entry that waits for a token has no
refill out, so this count is a lower bound on the Load entries of the bank
and shows only that no more than five of them held a refill at once. With
SLOT_QUOTA1 at 16 instead, six or seven Load refills were outstanding in
each bank, in a run with 100 I/O reads on a copy of the test. The
I/O reads are whole-line reads of random lines of a 1 MiB region, four at
a time, timed from the AR handshake to the last R beat, and the run without
the Load uses another region of the same size.

The synthesis, gate-level and layout figures are from one run each of
`make synth`, `make gls` and `make pnr` on the design as built. The layout
estimate, which places the netlist and buffers its wide nets, is the figure
the 480 MHz check uses. The coverage figures are from `make coverage` on the
design as built.

The table below gives the worst slack by unit from the same `make synth`
run, with an ideal clock and wide nets unbuffered. A path between two units
counts for both. Synthesis met its aim on the full design, so no unit was
built alone and no unit has a layout estimate of its own. By the layout
estimate the worst path (+41.0 ps, 28 cells) lies in the tracker, from the
allocation register `alloc_r`, which selects the new state of an entry's
213 bits in the cycle after admission, into the issue register `issue_r`.
Before stashing it ran from `alloc_r` into the order of the response slot
holders (`rsp_before_r`, +60 ps, 34 cells). With an ideal
clock the worst paths are wide nets that synthesis leaves to layout to
buffer: the data array's merge copy register driving the write data of the
macros, and the tracker's issue register driving 52 pins through one
inverter. No path from the commit result register `s6_res_r` is the worst
path of any unit. The worst path starting in the lookup pipeline was
-180 ps before stashing and is -236 ps with it. The run before the set reservation's
change gave -422 ps on the whole design by the ideal clock and +5 ps by the
layout estimate, and the run after it -645 and +62 ps.

| Unit | Paths ending in it (ps) | Paths starting in it (ps) | Worst path ending in it |
|---|---|---|---|
| Data array | -986 | -986 | `merge_copy_r` to a data macro's write data, 2.24 ns of it in one inverter driving 64 pins |
| Lookup pipeline | -429 | -236 | the tracker's `issue_r` to `s2_rel_r`, 1.71 ns of it in one inverter driving 53 pins |
| Tracker | -290 | -429 | the issue pick's `issue_r` back to itself, 1.71 ns of it in one inverter driving 52 pins |
| I/O port | -261 | -261 | read side `split_active_r` to `split_line_r` |
| Egress | -225 | -225 | a response cut register `cut_valid_r` to `rspdn_data_r` |
| Memory interface | -217 | -217 | a refill read queue's `rd_ptr_r` to another bank's queue's `empty_r` |
| Bandwidth regulator | -161 | -161 | `over_r` to `level_r` |
| Core ingress | -97 | -43 | the I/O port's write queue `rd_ptr_r` to a PutM job queue's `mem` |
| Maintenance engine | +23 | +344 | the I/O port's write queue `rd_ptr_r` to `valid_r` |
| Control block | +55 | +55 | the occupancy counters' `occ_inc_part_r` to `miss_count_r` |

By the RTL, the paths from `s6_res_r` ran through the write stage's
commit and claim flags, which were decoded from it, into the busy ways and
the way-written check of the commit decision, and from there into the slot,
token and command outputs. The set reservation's change added one replay
term (a claiming hit in a closed set) to that decision, the reserved flag to
the registered unusable ways, and in the tracker a count of newer claims
that reads the result's kind, claim flag, entry and set. The commit stage
was then changed so that the claim of a committing pass
is merged into the busy-way and way-written registers of the passes behind
it in the same cycle, and the write stage's commit and claim flags have
registers of their own. `s6_res_r` then feeds only the tracker and the
refill read (see the architecture description, bank lookup pipeline). The
`make synth` run of the unit table above includes this change. One bank alone (`gw_bank`,
`SETS=512`, the constraints of `make synth`) was synthesized on the design
before the set reservation's change, before this change and after it, with
`GW_UNITS="commit u_pipe.u_commit.* s6 u_pipe.u_commit.s6_*"
tools/synth.sh gw_bank rtl/gw_l2.f SETS=512 DIR`, because no make target
builds a bank alone at that size. The design before the set reservation's
change has no commit module, so its write stage registers were matched as
`u_pipe.s6_*`. With an ideal clock the runs gave:

| Worst path | Before the set reservation | Before this change | After this change |
|---|---|---|---|
| Starting at a write stage register (`s6_*`) | -52.7 ps, `s6_res_r` to the command queue's `cmd_count_r` | -187.9 ps, `s6_res_r` to the command queue's `cmd_mem_r`, 30 cells | +418.6 ps, `s6_op_r` to a tracker entry |
| Starting at `s6_res_r` | as above | as above | +477.9 ps, to `s3_tag_row_r`, 9 cells |
| Starting at any commit stage register | not measured | -187.9 ps, as above | +105.9 ps, `s5_row_r` to `o_rsp_slot_alloc`, 21 cells |
| Ending at a commit stage register | not measured | -68.5 ps, `s6_res_r` back to `s6_res_r` | +65.6 ps, `s4_op_r` to `s5_act_r`, 30 cells |
| Whole bank | -1,092 ps | -833.5 ps | -507.2 ps |
| Whole bank, layout estimate | +48 ps | +69 ps | +42 ps |

The worst path of the whole bank lies outside the commit stage in each run:
a data array register (`merge_copy_r`) driving the write data of the
macros in the first two runs, and after the change a bit of the tracker's issue register
that drives 52 pins through one inverter on its way to the pipeline's
`s2_rel_r` (-372.7 ps on the same path before the change). Both are wide
nets that synthesis leaves to layout to buffer, and they moved between runs
by more than the change explains.

The lookup pipeline after the change (`gw_bank_pipe`, with two sets) was
proved equal at its ports to the one before it by signal correspondence in
Yosys (`equiv_make` and `equiv_simple -seq 2`), with each new register
matched to the value it replaces, from registers at zero and a reset in the
first cycle. The check needs a copy of the old pipeline, so it is not kept in
the repository.

## Release status

This is release 1.0 with stashing of I/O writes, the first piece of the
requirements' later work. Every feature of the requirements is built and
tested at the top level, and so is stashing. Way locking, the next piece,
is not built (its plan's review is in the design review). In the last `make regress`, every test of the list passed
in the simulator and in the coverage build (see Continuous integration). One
bank meets 480 MHz after layout at both corners, routed clean and
equivalent to its RTL (`make pnr`), and the full design
meets 480 MHz by the layout estimate (`make synth`). The measured results
above are from runs on this design. These items are not proved or not
shown:

- The bound on a tracker entry's life is specified, built and checked in
  simulation by an assertion that the `top_bound_*` tests and
  `bank_reserved_hit` enable, but not proved. At two entries, and with the
  environment answering within the harness's times, the tracker is proved
  never to stall an entry that no other entry holds up, but the number of
  steps in an entry's life is not proved, and bounded runs of the life
  check at two entries do not confirm any bound (see the known issues).
- One owner per line is proved unbounded at two to five tracker entries,
  not at six or more. At the shipped 32 entries it is checked only to a
  depth of 10 cycles after reset (`make formal_full`).
- Stashing's message model (`make model`, configuration `msg_stash`)
  reaches every stash write path, a hint-caused read and a snoop behind a
  hint, but not a dropped hint or a hint held back by a waiting snoop (see
  *Gromwell-L2 protocol models*). Those are shown only in simulation.
- With an ideal clock and unbuffered wide nets the full design misses by
  986 ps, on wide nets that synthesis leaves to layout to buffer (see the
  unit table). The worst path starting in the lookup pipeline is -180 ps,
  against -157 ps from the commit result register `s6_res_r` before the set
  reservation's change, so the commit stage is not shown to be as short as
  it was before that change.

## Known issues

A test that fails is named here with its reason, stays in the suite, and
is reported by the test runner as a known issue without failing the run.
No test of the list fails in the simulator or in the coverage build.

Other known issues:

- A StashHint waits in its bank's hint slot while any bank has a snoop
  queued for its core, so under a steady flow of snoops to a core its hints
  can wait without limit, and later hints of that bank for the core are
  dropped. Hints are advisory, so this costs only the stash.
- The testbench takes a write of STASH_CTRL as applying from the fourth
  cycle after its access phase, one more than the interface specification
  states, because it samples each port one edge late, and accepts either
  value until then.
- The case of a hint that reaches a target whose Evict of the line still
  waits in the L2 (`top_stash_evict_queued`) cannot see at the ports when
  the L2 decides the Evict. It holds the target's answer to the stash
  write's SnpInv so that the Evict meets the line busy, and checks the
  directory afterwards through a store of a third core, which must snoop
  every holder.
- Four hint outcomes in one cycle, which STASH_SENT and STASH_DROPPED add
  up, are not reached at the top level, because the I/O port ends at most
  one line every four cycles. The control block's unit test (`ctrl_regs`)
  counts four outcomes in one cycle.
- In the random tests a hint never finds its target still holding the
  line, because the stash write takes every L1 copy back first. The core's
  rule for that case (drop the hint) is checked by the L1 agents only.
- The I/O port's formal write checker compares a hint's line with its line
  operation but not its target core, which the unit test and the
  top-level hint checks compare.

- `make formal` has wall-clock limits (300 s in
  `dv/formal/tracker/tracker.sby`, 900 s on its four-entry proof, and 600 s
  on the ingress, memory interface and I/O port proofs in the Makefile). On
  a machine shared with other work at a load average of about 50, the
  tracker's three-entry proof (47 s of CPU) and the ingress proof (118 s of
  CPU) ran past them and failed, and both passed when run again without the
  limits. In `make ci` the proofs run before the simulations for this
  reason, with only `lint` and `elab` beside them at the lowest priority.
- The coverage build of the top-level testbench needed 1.5 GB in its
  largest process at -O1 with large loops left rolled (4.7 GB before, at
  -O0). The peak of a whole `make coverage` run, with its tests running
  beside the builds, is not measured.
- A dirty line that keeps an uncorrectable word through a partial I/O write
  is written to memory as read when it is evicted, as specified, so later
  reads from memory see no error. DATA_UNCORR is logged at the write and at
  the eviction.
- An I/O read miss installs nothing, as specified, so I/O reads of one
  uncached line each read memory in turn, one behind the other.
- The full design meets 480 MHz in synthesis only by the layout estimate
  (+41.0 ps, +60 ps before stashing). With an ideal clock and unbuffered
  wide nets it misses by 986 ps. The worst paths are wide nets that
  synthesis leaves to layout to buffer: the data array's merge copy
  register `merge_copy_r` drives the write data of its macros with 2.24 ns
  in one inverter driving 64 pins, and the tracker's issue register drives
  52 pins through one inverter (1.71 ns) on its way back to itself and into
  the lookup pipeline's `s2_rel_r` (-290 and -429 ps). By the layout
  estimate the worst path starts at the tracker's allocation register
  `alloc_r`, which drives the new-state select of its entry's 213 bits. A
  run of the design with hints in the egress's snoop queues, before the
  hint slots, gave +40.0 ps with its worst path in the egress (`cut_core_r`
  into `rspdn_data_r`), so the margin moves by more than either change
  explains.
- One bank after layout (`make pnr`) meets 480 MHz at both corners with
  the least margin on paths from the bank's ports. The ports carry an input
  budget of 625 ps and a minimum input delay of 5% of the period, while the
  clock reaches the registers several hundred ps after the edge, so every
  short path from a port needs hold buffers, and where the port's net also
  starts a long path, those buffers lie on it. 17,349 of the 143,715 cells
  were hold buffers before stashing, and the run with stashing inserted
  17,934 (9,023 at clock tree synthesis and 8,911 after global routing) in
  145,355 cells. Earlier runs missed slow-corner setup by 28.5 to 69 ps
  on such paths into the tracker's age matrix and entry state, the line
  buffer's write data and `o_wb_slot_alloc`, and those paths were changed
  (first review, finding 11). With stashing, all 20 worst setup paths at
  the slow corner run from the rsp up ports `i_rspup` and `i_rspup_core`
  into the line buffer's write data registers `lb_wr_data_r` (+4.07 to
  +28.8 ps), paths whose logic stashing did not change. The margin of +4.07 ps
  is far below the spread seen between runs, so a run with no change to
  the design could miss. Before stashing, the 20 worst setup paths at the
  slow corner started at ports: the admission valids through the arbiter to
  `o_adm_entry` (+55.9 ps, with 236 ps in seven hold buffers at the port),
  `i_rspup` to `o_wbd_slot`, `o_wbd_valid` and `o_rspup_ready` (+69.1 ps
  and more), and `i_rspup` through the rsp up match into the line buffer's
  write data registers (+75.4 ps, with 696 ps in 22 hold buffers, 18 of
  them in front of the register for the data bit's own short path). A run
  of the same changes before the commit stage's registered claims were
  merged gave +51.4 ps, and two runs before the changes, with no timing
  change between them, gave -47 and -28.5 ps.
- The tracker's one-owner-per-line proof is unbounded at two, three and four
  entries in `make formal`. The four-entry proof (task `n4_prove`,
  k-induction with Boolector) took 259 s of wall time and 184 s of CPU at a
  load average of about 45. With two more invariants, `make formal_full`
  proves it unbounded at three, four and five entries (9 s, 53 s and 637 s
  on the idle machine).
  No unbounded proof has closed at six entries or more. At the shipped 32
  entries with two reserved per core, `make formal_full` checks the rule
  only to a depth of 10 cycles after reset (task `n32_bmc`, 21.5 minutes),
  which reaches at most eight live entries, and its unbounded proof (task
  `n32_prove`) is undecided at its limit of 3,600 s, so the target fails.
  The claim of a way by at most one entry is checked in simulation only,
  because it rests on the lookup pipeline's victim choice, which the harness
  leaves free.
- No bound on a tracker entry's life is proved. At two entries, with the
  environment answering within the harness's times and the pipeline's
  refusal rules in place of a retry count, `make formal_progress` proves
  unbounded that every entry that no other entry holds up changes state
  within 8 cycles and that some live entry always does so within 8 cycles
  (`a_entry_step` and `a_bank_step`, 13 and 21 minutes in two runs, and 29
  minutes, close to the target's 30-minute limit, at a load average of 25 to
  50). `make formal` checks the same two properties only to a depth of 24
  cycles, because the unbounded proof does not fit its time. The count of
  steps in an entry's life, which turns these into a life bound, is argued
  in the architecture and not proved. The life property itself
  (`a_entry_life`, task `n2_life` of `dv/formal/tracker/tracker_life.sby`)
  is not part of either target. Its task passes at depth 43 only because the
  check cannot see an entry 40 cycles old by then. Deeper bounded runs found
  entries live 64 cycles after allocation, each time through a pass result
  or an admission that the design cannot give, and the harness was corrected
  for each (see the architecture's progress section). With all of those
  rules an entry is still live 64 cycles after allocation at depth 68, in a
  trace that was not followed back and that includes a refill error, which
  is outside the specification's bound. No life bound is confirmed at any
  depth, and nothing is proved at three entries or more.
- A holder of a bank's set reservation whose pass ends without a claim
  reports its free as a way release of its set, so that the misses held
  back by the reservation are woken (review of the waits, finding 13). No
  directed case places a double-bit tag error, a relink or a steal on a
  reservation holder.
- A double-bit tag error on a way that a transaction holds is handled and
  logged only by the first lookup of the set after the transaction ends, so
  in a set that sees no more traffic it stays unreported. The bank case
  `tag_claimed` covers a fill waiting for its CompAck and a core read and
  an I/O read waiting for their snoops, and `top_tag_held` the victim way
  of a recall, a fill before its CompAck and the way of a PutM. The way of
  a maintenance operation has no directed case.
- Mutation row 46 (the elaboration check of the data command queue's
  depth) is waived. It was drawn before elaboration checks were left out of
  the draw, and the mutant only disables a parameter check that no legal
  depth trips. The equivalence is argued, not proved.
- The bank's error merge holds one report per source. A newer report from the
  lookup pipeline, the data array or the protocol checks is lost while an
  older one of the same source waits, which is at most four cycles. Only
  timeout reports wait for their turn.
- The memory interface's same-line order and refill checks are bounded in
  `make formal`, to a depth of 10 cycles counting the reset cycle. Within
  10 cycles no write response reaches the memory interface, so the release
  of a write held behind an older write of its line is checked only in
  simulation. Property-directed reachability on the memory interface, and
  k-induction of its writeback checks with invariants on the chain of
  same-line writes, were each still undecided after about five minutes and
  are not part of `make formal`.
- The I/O port's order and count checks are bounded in `make formal`, to a
  depth of 14 cycles on the read side and 11 on the write side, counting the
  reset cycle, so the 16-burst limits are reached only in simulation.
  Property-directed reachability on the write side was still undecided after
  about five minutes and is not part of `make formal`.
- The ingress proof covers one core's `gw_ingress_core`. The PutM data
  streams and the rsp up routing of `gw_core_ingress` are checked only by
  their own assertions in simulation, and message delivery is proved as a
  safety property, not as progress.
- The life bound of a tracker entry is argued in the
  specification and checked only in simulation, by an assertion that is off
  unless the testbench enables it. The `top_bound_*` tests enable it with
  the response times given in their lines of `dv/tests.list`. It was also run
  on the bank test's random cases with every response time set to 100
  cycles and T_K to 0, and passed. Those times were chosen by reading the
  testbench, whose random stalls have no hard limit, and were not measured. Its
  token term holds only where the environment limits the writebacks charged
  to a partition, which the design does not, and the check does not tell a
  corrected error from others, so it must stay off in tests that inject
  errors.
- While a miss holds a bank's set reservation, the misses in that set of
  entries allocated after it wait, and their passes that would claim a way
  of the set are replayed once two such claims have been taken, until the
  miss commits. The cost to hit latency in sets whose partition masks are
  small is not measured. The bank case `set_order` shows one overtaking of
  a waiting miss without the reservation and none with it, and
  `reserved_hit` shows two newer hits granted and a third held back while a
  miss holds the set, but no test shows a miss starved over many releases.
- While a response slot holder's core has slots available, every other
  core's responses in that bank are refused until the holder commits. The
  bank unit test shows many such refusals under its random backpressure,
  and their cost to throughput is not measured.
- A request pass that would use a way withheld by a waiting set and way
  operation is replayed, not parked, so it takes an issue slot every pass
  until the operation frees.
- At gate level only `smoke` runs by default. On the netlist of the design
  measured above, `smoke` and `io_random` (seed 1, cores and the I/O
  master together, given by name in `GLS_TEST`) passed. `random_mix`,
  `reset_mid`, `mem_err`, `evict_dirty`, `latency`, `split_l1` and
  `ctrl_traffic` passed on seed 1 only on a netlist of the design before
  the tracker was rebuilt and were not run again. Cell delays are not
  simulated, and the tests named in the gate-level section cannot run on
  the netlist.
- The reported growth of simulator memory with simulated time (about 2.2 GB
  after 12,000 cycles of random traffic) was not reproduced with the
  simulator version in `tools/README.rst`. The peak resident size was
  0.6 GB for `smoke`, 0.9 GB for `random_mix` (7,000 cycles) and 0.9 to
  1.3 GB, rising and falling, over 110,000 cycles of `io_random` with
  3,000 operations per core, and about 1.1 GB for `all_mix`. The testbench
  objects that still grow with simulated time are the port event logs of
  the tests that set `log_events`, the latency samples of the measured
  tests and the per-line tables of the model and the memory model, which
  grow with the number of distinct lines (the streaming measurement tests
  touch a new line with every miss).
- The scoreboard still allows some outcomes that it cannot tell apart at
  the ports. After a discard or a lost write it accepts memory's copy and
  that copy with any later I/O writes, a write answered SLVERR may have
  failed on any of its partial lines with a read error, and the maintenance
  completion check leaves out lines with an I/O write still unanswered. An
  I/O read that shows memory's copy after its line changed while the read
  was open settles nothing, so both the latest value and memory's copy stay
  possible until a core grant or a later read shows which one the line
  holds. The rule that an I/O write seen performed implies every earlier
  write of its id was never needed in the `all_mix` seeds, because no
  earlier write of the same id was still unanswered when a later one was
  seen, so that order is checked only through the response order.
- The tag entries' positions in a tag RAM row are not specified, so the
  tag cases of `all_mix` find the bits of a line's entry by the change the
  line's installation makes. The last write of a tag row can stay out of
  the RAM model until the next write of that RAM, so a second line is
  installed before the row is read, and a case is left out (and counted)
  when the row still shows no change. The way field of
  ERR_TAG_FATAL_LOC is not checked for the same reason.
- The entry life tests (`top_bound_*`) see each allocation at the tracker's
  admission ports but not the free, so a life is measured to the entry's last
  message at the tracker's ports, and a life that ends silently is caught
  only by TRK_TIMEOUT, which those tests set to the bound. The
  bound is taken at A = 31 because the probe cannot count live entries. It
  comes to about 100,000 cycles against worst lives of a few thousand, so
  these tests catch starvation, not a slow path within the bound. Their own
  check uses the first form of the bound (six passes, without the T_F, T_M
  and set-wait terms), which is smaller than the specification's, so it is
  stricter than the specification. The tracker's assertion uses the
  specification's form.
- `top_bound_mnt_claimed` checks each set and way Flush against 7 x L from
  START to MNT_DONE, the stated 6 x L for its wait and one more L for its
  own life.
- The maintenance engine's completion waits for every writeback buffered when
  its last line operation ended, not only those of the lines it covers, and
  set and way operations on one set run one at a time in a bank.
- The I/O port's unit test drives INCR bursts that cross a 4 KiB boundary,
  which the specification leaves undefined, and a line whose write strobes
  are all zero is issued as a partial write.
- A write to TRK_TIMEOUT holds tracker frees for two cycles. Because each
  bank registers its configuration inputs, a configuration write reaches a
  bank one cycle after the control block takes it.
- The 64-cycle bound on logging a timed-out entry rests on the tracker's own
  worst case (2 x 32 cycles when every entry owes a report at once). The
  bank's configuration register, the bank's error merge and the control
  block's event register add cycles before the log, so that worst case
  is not shown to meet the bound. The directed test checks one entry.
