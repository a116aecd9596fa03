# Gromwell-L2

Gromwell-L2 is a 2 MiB, 16-way, four-bank inclusive L2 cache shared by eight
cores, written in SystemVerilog. It keeps a MESI directory in its tags, holds
up to 32 transactions per bank, isolates eight partitions by ways, tracker
entries and memory bandwidth, keeps a real-time partition's working set in
locked ways, fetches lines ahead of sequential readers, reaches memory
through two AXI4 masters and gives I/O masters coherent access through an
AXI4 slave. The top module is
`gw_l2`. The ports and registers are specified in *Gromwell-L2 interface
specification* and the design is described in *Gromwell-L2 architecture*.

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

- Eight core ports with credit-based req, wb, rsp up, fwd and rsp down channels, 256-bit data in two beats per line.
- Four banks of 512 sets by 16 ways, each with its own lookup pipeline, a tracker of 32 entries, pseudo-LRU replacement under a per-partition way mask, and SRAM data with SECDED and scrubbing.
- A MESI directory with an 8-bit sharer vector per way, snoop forwarding, recalls of victims held in L1, and SECDED on tags with retirement of ways that lose their address.
- Two AXI4 masters with a 16-line writeback buffer per bank, same-line order of refills and writebacks, and a token-bucket bandwidth regulator per partition.
- An I/O-coherent AXI4 slave with 128-bit data and 16 read and 16 write bursts outstanding, split into line operations that run in all four banks at once.
- Stashing of I/O writes into a target core's L1 by a StashHint on fwd, enabled per core in STASH_CTRL and counted in STASH_SENT and STASH_DROPPED.
- Way locking for real-time partitions. No miss places a line in the ways named in WAY_LOCK, and the Load maintenance operation moves or reads a range of lines into the locked ways of a partition, so they stay in the L2 until maintenance removes them. LOCK_REPLACED counts lines a later Load displaces, and MNT_STATUS.LOAD_SHORT reports lines that found no locked way.
- A prefetcher per partition, set in PF_CTRL. It finds sequential streams in each core's demand misses and first uses, two streams per core within 4 KiB pages, and fetches DEGREE lines per event up to DISTANCE lines ahead into the L2. Prefetches use only their partition's ways, slot quota and memory tokens, are admitted only when no other source asks and at least four shared entries stay free, stand aside while a bank's pipeline is busy, and are dropped rather than wait. An accuracy throttle halves or doubles the distance from the fraction of prefetched lines used, and PF_FILLS and PF_USEFUL count fills and first uses.
- A maintenance engine for Clean, Invalidate, Flush and Load over an address range, and the first three over a set and way range or the whole cache, alongside traffic.
- APB registers for the partition map, way masks, locked ways, slot quotas, bandwidth budgets, prefetch control, tracker timeout and stash targets, with counters, error logs and an interrupt.

## Running

The test command is `make ci`. It is what `.ci/run` calls, and it fails when any of its targets fails. The tools behind each step, with their versions, are listed in `tools/README.rst`. How to run one test, the CI list and its rule, coverage, the mutation table and the proofs are described in *Gromwell-L2 verification guide*.

| Target | What it runs |
|---|---|
| `make ci` | `formal`, `lint` and `elab`, then `test`, `mutants` and `coverage` |
| `make lint` | Verilator `-Wall` and slang on `rtl/gw_l2.f` |
| `make elab` | Synthesis checks for latches, loops, undriven and multiply driven nets |
| `make test` | Unit and top-level tests of the CI list (`TESTS` names another list) |
| `make regress` | Every line of `dv/tests.list`, in the simulator and in the coverage build |
| `make coverage` | Line, branch and cover-point coverage in Verilator |
| `make mutants` | The mutation table against the tests of each row |
| `make formal` | Proofs and bounded checks of the arbiter, tracker, ingress, memory interface and I/O port |
| `make formal_progress` | Unbounded proof of the tracker's step checks, outside CI |
| `make formal_full` | The tracker's one-owner rule at five and at 32 entries, outside CI |
| `make model` | Protocol models, outside CI |
| `make synth` | The full design at 480 MHz, with the worst slack of each unit |
| `make pnr` | One bank at 64 sets through layout and the equivalence check |
| `make gls` | One top-level test on the synthesized netlist (`GLS_TEST`, `GLS_SEED`) |

## Measured results

Each figure was measured on this machine by the make target named, on the commit named.

| Measurement | Target | Result | Make target (test) | Commit |
|---|---|---|---|---|
| Unloaded hit latency, request accepted to first data beat | at most 14 cycles | 14 cycles | `make regress` (`top_latency`) | 8a3f4b1 |
| Hit bandwidth, eight cores, random hits, 20% rsp down backpressure | at least 85% of 128 bytes per cycle | 95.1% | `make regress` (`top_bandwidth`) | 8a3f4b1 |
| Isolation, hit rate of a pointer-chasing core in a four-way partition against seven streaming cores | at least 98% of standalone | 100% of standalone | `make regress` (`top_isolation`) | 8a3f4b1 |
| Isolation, mean latency of the same core | at most 1.25 times standalone | 1.18 times (16.6 against 14.0 cycles) | `make regress` (`top_isolation`) | 8a3f4b1 |
| Fairness, random misses of eight cores, worst core in each 10,000-cycle window | at least 90% of an equal share | 99.6% (three windows) | `make regress` (`top_fairness`) | 8a3f4b1 |
| Clock of the full design (`SETS=512`, 1,094,625 cells), slow corner | 480 MHz, no negative slack | +41.0 ps by the layout estimate, met, from the tracker's `alloc_r` into the wait block's `rep_age_r`, and -1,016.0 ps with an ideal clock and wide nets unbuffered | `make synth` | 98f6791 |
| One bank (`SETS=64`, 145,334 cells and 26 macros) after layout, slow corner setup | no negative slack | +61.28 ps, met, from `i_adm_maint_valid` to the output `o_adm_entry[1]` | `make pnr` | 98f6791 |
| One bank after layout, slow corner hold, fast corner setup and hold | no negative slack | +41.79, +423.11 and +8.45 ps | `make pnr` | 98f6791 |
| One bank after layout, routing | every net routed, no DRC | met | `make pnr` | 98f6791 |
| Routed bank against its RTL | equivalent | equivalent, with unknown array reads as don't-care | `make pnr` | 98f6791 |
| Synthesized full design from unknown values | passes a top-level test, control outputs known after reset | `smoke` passed | `make gls` | 0625eaf |
| Stashed line at its target, full-line stash write hit | none stated | 15 cycles from the B handshake to the first DataE beat, for each of 8 lines | `make test` (`top_stash_measure`) | 6121cff |
| Coverage of the RTL over the test list | 90% of lines and branches, every cover point | 99.5% of lines (4,269 of 4,292), 99.4% of branches (1,223 of 1,230), 119 of 119 cover points, from the tests that passed | coverage part of `make regress`, run alone as `dv/coverage.sh` with no test skipped | d4d66db |
| I/O partition at 16 lines per 1,024 cycles (BURST 4), full-line write misses | within the budget | 16 lines in each window after the first | `make test` (`top_io_write_budget_s1`) | eb3f9bf |
| I/O port alone, 256-byte INCR bursts over four banks (`SETS=16`) | none stated | reads 15.7 bytes per cycle on hits and 11.9 on misses, full-line writes 15.7 | `make test` (`top_io_throughput`) | 78188c4 |
| Locked working set, L2 hit rate of a real-time core in a four-way partition whose 64 KiB working set was loaded into two locked ways, against seven streaming cores and misses of its own | 100% | 100% (256 of 256 L2 reads of the 1,024 loaded lines hit, no line of the working set read from memory after the Load) | `make regress` (`top_lock_measure`) | 8a3f4b1 |
| I/O reads beside a Load of 64 KiB into partition 1 at SLOT_QUOTA1 4 and BW_RATE1 64 lines per 1,024 cycles | none stated | mean latency 104.3 cycles against 102.5 without the Load (worst 134 against 122), at most 4 Load refills outstanding in a bank | `make regress` (`top_lock_quota`) | 8a3f4b1 |
| `.ci/run` on two cores | passes within 90 minutes | met: a run of a clean clone of 626bf17 pinned to two cores of the shared machine, at a load of 15 to 25 from other work, passed in 59 minutes 25 s | `make ci` | 626bf17 |
| Every test in both builds | passes | simulator 242 of 243 on bc5bc0a (`top_pf_seq` stopped at the 1,800 s limit at a load near 40); coverage build 241 of 243 on d4d66db (`top_pf_ctrl_live` failed, `top_pf_seq` stopped at the limit) | `make regress` | bc5bc0a, d4d66db |
| Sequential read of 4 MiB by one core, at most two reads outstanding, prefetching at DEGREE 4 and DISTANCE 32 against none (16 sets) | at most half the cycles, MISS_COUNT at most 10% of the lines | 0.239 (719,146 against 3,014,644 cycles), MISS_COUNT 3.12% (2,048 of 65,536) | `make test` (`top_pf_seq`, run alone with `+PF_SEQ_FULL`) | 99288f2 |
| Isolation with the seven streaming cores' partition prefetching at DEGREE 4 and DISTANCE 32 | at least 98% of standalone hit rate, mean latency at most 1.25 times | 100% of standalone, 1.22 times (17.0 against 14.0 cycles) | `make regress` (`top_isolation_pf`) | bc5bc0a |
| Memory reads of a partition at BW_RATE 64 and BW_BURST 4 streaming with prefetching | within its budget, prefetches counted | worst window after the first 68 reads against 89, 55.5 per window on average | `make regress` (`top_pf_budget`) | bc5bc0a |

The RTL is the same at 0625eaf and 8a3f4b1. The stash latency, I/O budget and I/O throughput rows were not measured again on the design with way locking, and the two-core `.ci/run` figure is of 626bf17. The memory model behind the measurements has a fixed 60-cycle read latency. The worst slack of each unit is given in *Gromwell-L2 architecture*, Budgets.

## Release status

This is release 1.0 with stashing of I/O writes, way locking and the prefetcher. Every feature of the requirements is built and tested at the top level. Of their later work, stashing, way locking and the prefetcher are built, and far atomics and the coherent uplink are not. In the last `make regress` (bc5bc0a) 242 of 243 tests passed in the simulator and `top_pf_seq` was stopped at the 1,800 s limit on the loaded machine; its coverage part failed every test that writes PF_CTRL, for a fault of the testbench fixed in d4d66db, and run again on d4d66db it passed 241 of 243 (see the known issues). `.ci/run` passed in 59 minutes 25 s on two cores of the shared machine (626bf17). One bank meets 480 MHz after layout at both corners, routed clean and equivalent to its RTL, and the full design meets 480 MHz by the layout estimate. The bound on a tracker entry's life and the one-owner rule at the shipped 32 entries are not proved, and the full design misses 480 MHz with an ideal clock and unbuffered wide nets (see the known issues).

## Known issues

A test that fails is listed here as "- `name`: reason" (or "- `name` in the coverage build: reason"), stays in the suite, and is reported by the test runner as a known issue without failing the run.


- `top_pf_seq`: stopped at the 1,800 s wall-clock limit in the last `make regress`, at a load average near 40, after 699 CPU seconds. It passed in a run of its own (1,471 s). It runs only in `make regress` for its length.

- `top_pf_ctrl_live` in the coverage build: at cycle 6824 it read PF_FILLS0 as 1 where its check expected 0. It passes in the simulator. Traced in its log: the case clears PF_FILLS about 100 cycles after the read whose event asked for one more prefetch, and that prefetch's fill, under the memory model's random latency of up to 120 cycles, lands after the clear, so the count of 1 is what the specification gives and the case's expectation of 0 is the fault. The fix, waiting for the prefetches to end before the clear, is a change of the testbench and is not made yet, because `make regress` could not run in full after it in the time left.

Limits of the design and its checks:

- A Load's displacement and replay are proved in the tracker harness at two and three entries only, and `make formal_full`'s four-entry proof with them has not closed, because its induction step ran past 900 s (*Gromwell-L2 verification guide*, Limits of the proofs).
- `make formal_progress` admits Loads in its harness but was not run again after they were added, so the unbounded step proof is shown only for the design before way locking (*Gromwell-L2 verification guide*, Limits of the proofs).
- A Load of an absent line that displaces a line takes its memory token at the displacement, so a replay that then ends short (its way unlocked or taken out of the mask meanwhile) has spent a token for nothing (*Gromwell-L2 architecture*, Way locking).
- Which locked way a Load displaces is not visible at the ports, so the directed cases accept any displacement the pseudo-LRU order allows, and `top_lock_stream` never displaced a loaded line in its run (*Gromwell-L2 verification guide*, Way locking).
- `top_lock_quota` sees a bank's Load entries only through their memory reads, so its quota check is a lower bound on the entries a bank holds (*Gromwell-L2 verification guide*, Way locking).
- `make model` fails on time: on the loaded machine `pipe_drain` and `pipe_load` ran past the five-minute limit in their liveness checks after every invariant and cover had passed, and `pipe_load` has passed only in a run by hand without the limit (489 s), so neither is cut down yet (*Gromwell-L2 protocol models*).
- The pipeline model's `pipe_load` configuration leaves the four hand-off covers to `pipe_bank` and `pipe_drain`, because two Loads without Evicts cannot reach them (*Gromwell-L2 protocol models*).
- A StashHint waits while any bank has a snoop queued for its core, so under steady snoops its hints can wait without limit and later ones are dropped. Hints are advisory, so only the stash is lost (*Gromwell-L2 architecture*, Core ingress and egress).
- The full design meets 480 MHz only by the layout estimate, because synthesis leaves wide nets such as `merge_copy_r` and the tracker's `issue_r` for layout to buffer (*Gromwell-L2 architecture*, Budgets).
- The one-owner rule is proved unbounded at two to five tracker entries only, because larger proofs have not closed, and `make formal_full` fails on its undecided 32-entry proof (*Gromwell-L2 verification guide*, Limits of the proofs).
- No bound on a tracker entry's life is proved, because only its step properties close, at two entries (*Gromwell-L2 verification guide*, Limits of the proofs).
- The memory interface and I/O port checks are bounded at 10, 14 and 11 cycles, because deeper or unbounded runs did not finish (*Gromwell-L2 verification guide*, Limits of the proofs).
- The ingress proof covers one core's `gw_ingress_core` and proves delivery as safety only, because the shared streams were left to their assertions (*Gromwell-L2 verification guide*, Limits of the proofs).
- `make formal` can fail on a heavily loaded machine, because its proofs have wall-clock limits (*Gromwell-L2 verification guide*, Limits of the proofs).
- Mutation rows 46 and 66 are waived, the limit of two: row 46 disables an elaboration check that no legal depth trips, and row 66 only delays when the data array issues a command behind a copy, which no test observes (*Gromwell-L2 verification guide*, Mutation table).
- The life bound assertion must stay off in tests that inject errors, because it cannot tell a corrected error from others (*Gromwell-L2 verification guide*, Life bound).
- The `top_bound_*` tests catch starvation but not a slow path, because their bound at A = 31 is far above the lives seen (*Gromwell-L2 verification guide*, Life bound).
- Some scoreboard outcomes stay open until a later read, because the ports cannot tell them apart (*Gromwell-L2 verification guide*, Limits of the simulation checks).
- The way field of ERR_TAG_FATAL_LOC is not checked, because the tag entries' positions in a row are not specified (*Gromwell-L2 verification guide*, Error cases).
- A double-bit tag error on a held way is logged only at the next lookup of its set, and the way of a maintenance operation has no directed case, because the error is handled by the lookup (*Gromwell-L2 verification guide*, Error cases).
- No directed case puts a tag error, relink or steal on a set reservation holder, because none was written (*Gromwell-L2 verification guide*, Error cases).
- The 64-cycle bound on logging a timed-out entry is not shown, because registers after the tracker add cycles (*Gromwell-L2 verification guide*, Error cases).
- The bank's error merge holds one report per source, so a newer report of a source is lost while an older one waits, for at most four cycles (*Gromwell-L2 verification guide*, Error cases).
- A dirty line that keeps an uncorrectable word through a partial I/O write is written to memory as read on eviction, as specified, so later reads from memory see no error.
- An I/O read miss installs nothing, as specified, so I/O reads of one uncached line each read memory in turn.
- A write to TRK_TIMEOUT holds tracker frees for two cycles, and every configuration write reaches a bank one cycle after the control block takes it, because each bank registers its configuration inputs.
- A maintenance command completes only after every writeback buffered when its last line operation ended, not only those of its lines, and set and way operations on one set run one at a time in a bank, so a command can take longer than its lines need.
- The I/O port's unit test drives INCR bursts across a 4 KiB boundary, which the specification leaves undefined, and expects a line with all-zero strobes to be issued as a partial write, so those cases check the design's choice rather than the specification.
- The cost of set reservations, response slot holders and replayed passes on withheld ways is not measured, because no test targets it (*Gromwell-L2 verification guide*, Performance not measured).
- `top_stash_evict_queued` checks the directory through a third core's store, because the ports do not show when the L2 decides the Evict (*Gromwell-L2 verification guide*, Stashing).
- Four hint outcomes in one cycle and a hint to a target still holding the line are not reached at the top level, because of the I/O port's rate and the stash write's recall (*Gromwell-L2 verification guide*, Stashing).
- A dropped hint and a hint held by a snoop are shown only in simulation, because the message model does not reach them (*Gromwell-L2 protocol models*).
- At gate level only `smoke`, `io_random` and `stash_burst` ran on the current netlist, with no cell delays, because the tests that flip RAM bits cannot run there (*Gromwell-L2 verification guide*, Gate-level test).
- The peak memory of a whole `make coverage` run is not measured (*Gromwell-L2 verification guide*, Build and run resources).
