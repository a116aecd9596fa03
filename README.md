# Gromwell-L2

Gromwell-L2 is a 2 MiB, 16-way, four-bank inclusive L2 cache shared by eight
cores, written in SystemVerilog. It keeps a MESI directory in its tags, holds
up to 32 transactions per bank, isolates eight partitions by ways, tracker
entries and memory bandwidth, keeps a real-time partition's working set in
locked ways, fetches lines ahead of sequential readers, performs the
cores' atomic operations in its banks, reaches memory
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
- Far atomics. A core sends an atomic (ADD, CLR, EOR, SET, SMAX, SMIN, UMAX, UMIN, SWAP or CAS on an aligned 4-byte or 8-byte location) as one beat on its wb channel, and the bank that holds the line performs it and answers AtomicData, the line as it was before. The bank takes every L1 copy back with SnpInv, the requester's own included, keeps the operands of up to eight atomics in an operand store, computes the new value in an ALU stage of its own in the data array, and writes both beats back rewritten with their check bits. A row interlock in the data array lets an atomic on a dirty line release the line when its data command is queued, so atomics on one counter follow each other every nine cycles.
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
| Unloaded hit latency, request accepted to first data beat | at most 14 cycles | 14 cycles | `make regress` (`top_latency`) | 1def875 |
| Hit bandwidth, eight cores, random hits, 20% rsp down backpressure (each core returns a consumed rsp down credit in a cycle with probability 0.8, with eight rsp down and four fwd credits per core) | at least 85% of 128 bytes per cycle | 95.1% | `make regress` (`top_bandwidth`) | 1def875 |
| Isolation, hit rate of a pointer-chasing core in a four-way partition against seven streaming cores | at least 98% of standalone | 100% of standalone | `make regress` (`top_isolation`) | 1def875 |
| Isolation, mean latency of the same core | at most 1.25 times standalone | 1.18 times (16.6 against 14.0 cycles) | `make regress` (`top_isolation`) | 1def875 |
| Fairness, random misses of eight cores, worst core in each 10,000-cycle window | at least 90% of an equal share | 99.6% (three windows) | `make regress` (`top_fairness`) | 1def875 |
| Clock of the full design (`SETS=512`, 1,138,431 cells), slow corner | 480 MHz, no negative slack | +46.0 ps by the layout estimate, met, from the atomic ALU's operand register `operand_r` through its compare into its result `o_value`, and -1,030.4 ps with an ideal clock and wide nets unbuffered. The reset is timed: its worst path has +107.6 ps by the layout estimate and +150.9 ps with an ideal clock | `make synth` | 1def875 |
| One bank (`SETS=64`, 145,697 cells and 26 macros) after layout, slow corner setup, with the port delays counted from the clock tree's insertion delay at each corner | no negative slack | +162.16 ps, met, from the input `i_adm_core[231]` to the output `o_adm_entry[0]`; +215.49 ps into a register (the atomic ALU's `old_r[32]` to `o_value[30]`) | `make pnr` | 47d36bb |
| One bank after layout, slow corner hold, fast corner setup and hold | no negative slack | +42.77, +470.23 and +8.17 ps, with 2,613 hold buffers | `make pnr` | 47d36bb |
| One bank after layout, routing | every net routed, no DRC | met | `make pnr` | 47d36bb |
| Routed bank against its RTL | equivalent | equivalent, with unknown array reads as don't-care | `make pnr` | 47d36bb |
| Synthesized full design from unknown values | passes a top-level test, control outputs known after reset | `smoke`, `io_random` and `stash_burst` passed | `make gls` | 1def875 |
| Stashed line at its target, full-line stash write hit | none stated | 15 cycles from the B handshake to the first DataE beat, for each of 8 lines | `make regress` (`top_stash_measure`) | 1def875 |
| Coverage of the RTL over the test list | 90% of lines and branches, every cover point | 99.5% of lines (4,572 of 4,595), 99.4% of branches (1,348 of 1,356), 143 of 143 cover points, from all 275 tests in the coverage build | coverage part of `make regress` | 1def875 |
| I/O partition at 16 lines per 1,024 cycles (BURST 4), full-line write misses | within the budget | 16 lines in each window after the first | `make regress` (`top_io_write_budget_s1`) | 1def875 |
| I/O port alone, 256-byte INCR bursts over four banks (`SETS=16`) | none stated | reads 15.7 bytes per cycle on hits and 11.9 on misses, full-line writes 15.7 | `make regress` (`top_io_throughput`) | 1def875 |
| Locked working set, L2 hit rate of a real-time core in a four-way partition whose 64 KiB working set was loaded into two locked ways, against seven streaming cores and misses of its own | 100% | 100% (256 of 256 L2 reads of the 1,024 loaded lines hit, no line of the working set read from memory after the Load) | `make regress` (`top_lock_measure`) | 1def875 |
| I/O reads beside a Load of 64 KiB into partition 1 at SLOT_QUOTA1 4 and BW_RATE1 64 lines per 1,024 cycles | none stated | mean latency 104.5 cycles against 102.5 without the Load (worst 137 against 122), at most 4 Load refills outstanding in a bank | `make regress` (`top_lock_quota`) | 1def875 |
| `.ci/run` on two cores | passes within 90 minutes | not met: a clean clone of be43dea with an empty HOME, pinned to two cores of this machine with nothing else running, passed in 98 minutes 28 s (formal 16 minutes, 184 tests in 3,366 s, 94 mutants killed and the two waived rows survived, 25 coverage tests in 1,175 s with 99.5% of lines, 99.4% of branches and 143 of 143 cover points) | `make ci` | be43dea |
| Every test in both builds | passes | 275 of 275 in the simulator (4,620 s) and 275 of 275 in the coverage build (5,655 s), with five jobs on six cores of the shared machine while `.ci/run` ran on the other two | `make regress` | 1def875 |
| Sequential read of 4 MiB by one core, at most two reads outstanding, prefetching at DEGREE 4 and DISTANCE 32 against none (16 sets) | at most half the cycles, MISS_COUNT at most 10% of the lines | 0.239 (719,100 against 3,014,643 cycles), MISS_COUNT 3.12% (2,048 of 65,536) | `make regress` (`top_pf_seq_full`) | 1def875 |
| Isolation with the seven streaming cores' partition prefetching at DEGREE 4 and DISTANCE 32 | at least 98% of standalone hit rate, mean latency at most 1.25 times | 100% of standalone, 1.22 times (17.0 against 14.0 cycles) | `make regress` (`top_isolation_pf`) | 1def875 |
| Memory reads of a partition at BW_RATE 64 and BW_BURST 4 streaming with prefetching | within its budget, prefetches counted | worst window after the first 72 reads against 89, 56.8 per window on average | `make regress` (`top_pf_budget`) | 1def875 |
| Memory reads of a partition at BW_BURST 1 and 2 streaming misses, 4,096 cycles at each budget, every other partition unlimited | within its budget | BURST 1: 148, 344, 400 and 600 reads at RATE 37, 86, 100 and 150, exactly what the rate gives. BURST 2: 148, 344 and 600 at RATE 37, 86 and 150, also exact. Between any two reads at least 20.8 lines under the specification's bound of RATE x cycles / 1,024 + BURST + 20 | `make regress` (`top_bw_small_burst`) | 1def875 |
| Memory reads of two partitions streaming misses, 8,192 cycles at each budget: partition 1 at BURST 1 and RATE 86 or 150, BURST 2 and RATE 86 or 150, BURST 4 and RATE 150, and with its misses in one bank at BURST 1 to 3 and RATE 86, beside partition 2 at BURST 1 and RATE 16, every other partition unlimited | each within its budget, none of partition 1's gain lent to partition 2 | partition 1 read 688 or 1,200 lines, exactly its rate, and partition 2 128, exactly its rate, in every sub-case. Between any two reads of partition 1 at least 20.7 lines under the bound | `make regress` (`top_bw_wait_pair`) | 1def875 |
| Eight cores each keeping one atomic ADD outstanding on one shared counter | at least one atomic every 16 cycles | one every 9.00 cycles (middle 255 of 512), against one every 37.00 for the same increments as ReadUnique and a store in the L1 | `make regress` (`top_at_contended`) | 1def875 |
| Atomics spread over the lines of one bank, eight cores | at least one atomic every 8 cycles in that bank | one every 5.00 cycles (middle 383 of 768) | `make regress` (`top_at_bank`) | 1def875 |

The memory model behind the measurements has a fixed 60-cycle read latency, except in the row of BW_BURST 1 and 2, where it answers every read after 30 cycles. The worst slack of each unit and the port constraints of the layout are given in *Gromwell-L2 architecture*, Timing at sign-off.

## Release status

This is release 1.0 with stashing of I/O writes, way locking, the prefetcher and far atomics. Every feature of the requirements is built and tested at the top level. Of their later work, stashing, way locking, the prefetcher and far atomics are built, and the coherent uplink is not. In the last `make regress` (1def875) all 275 tests passed in the simulator and in the coverage build. `.ci/run` passed on two cores of this machine in 98 minutes 28 s (be43dea), over the 90 minutes it may take (see the known issues). One bank meets 480 MHz after layout at both corners (47d36bb), with its port delays counted from the clock tree's insertion delay at each corner, routed clean and equivalent to its RTL, and the full design meets 480 MHz by the layout estimate with +46.0 ps (1def875), with its reset timed. The bound on a tracker entry's life and the one-owner rule at the shipped 32 entries are not proved, and the full design misses 480 MHz with an ideal clock and unbuffered wide nets (see the known issues).

## Known issues

A test that fails is listed here as "- `name`: reason" (or "- `name` in the coverage build: reason"), stays in the suite, and is reported by the test runner as a known issue without failing the run. A test stopped at its wall-clock limit fails the run even when it is listed. No test is listed now.

Limits of the design and its checks:

- `.ci/run` takes 98 minutes 28 s on two cores of this machine (be43dea), over the 90 minutes allowed. Its tests took 3,366 s on two jobs, against 1,957 s for 184 tests of 929bdc0 on the machine of the previous figure, and no further seed may leave `make ci` under the rule of the test list. The proofs take 16 minutes of it (*Gromwell-L2 verification guide*, Test list and CI).
- A Load's displacement and replay are proved in the tracker harness at two and three entries only, and `make formal_full`'s four-entry proof with them has not closed, because its induction step ran past 900 s (*Gromwell-L2 verification guide*, Limits of the proofs).
- `make formal_progress` admits Loads in its harness but was not run again after they were added, so the unbounded step proof is shown only for the design before way locking (*Gromwell-L2 verification guide*, Limits of the proofs).
- A Load of an absent line that displaces a line takes its memory token at the displacement, so a replay that then ends short (its way unlocked or taken out of the mask meanwhile) has spent a token for nothing (*Gromwell-L2 architecture*, Way locking).
- Which locked way a Load displaces is not visible at the ports, so the directed cases accept any displacement the pseudo-LRU order allows, and `top_lock_stream` never displaced a loaded line in its run (*Gromwell-L2 verification guide*, Way locking).
- `top_lock_quota` sees a bank's Load entries only through their memory reads, so its quota check is a lower bound on the entries a bank holds (*Gromwell-L2 verification guide*, Way locking).
- `make model` fails on time: in its last full run, with the atomic configurations, `pipe_drain` and `pipe_load` ran past the five-minute limit in their liveness checks after every invariant and cover had passed, and `pipe_load` has passed only in a run by hand without the limit (489 s), so neither is cut down yet. The atomic configurations passed, except `msg_atomic_redo`, which found the fault that a clean line held through a failed atomic now fixes; the fixed model passed it in a run of that configuration alone, and `make model` was not run in full again (*Gromwell-L2 protocol models*).
- The atomic configurations of the models use one or two operand slots, and leave out the refill error, the miss in a set with a retired way, the dirty line's double-bit error and the values the operations compute (*Gromwell-L2 protocol models*).
- The pipeline model's `pipe_load` configuration leaves the four hand-off covers to `pipe_bank` and `pipe_drain`, because two Loads without Evicts cannot reach them (*Gromwell-L2 protocol models*).
- The regulator unit test's spare-pool cases tell a pool that loses the charge of a lend at its cap by their counts only at a lender rate of 300, and at 512 only through the assertion `a_spare_charged` (*Gromwell-L2 verification guide*, Bandwidth regulation tests).
- `top_bw_small_burst` starts each sub-case from a switch out of UNLIMITED, never from an idle spell with the spare pool filled, so its bound of BURST + 20 is never approached (worst margin 20 lines) and the pool's share of that bound is checked only in the regulator's unit test (*Gromwell-L2 verification guide*, Bandwidth regulation tests).
- At a BW_RATE above 1,024 (more than one line per cycle) a partition whose misses take a token every cycle is never counted full, so the gain above its burst that it cannot spend is cut away instead of reaching the spare pool. A probe of the regulator alone at BURST 1 and RATE 1,536 lent nothing to a borrower, and at RATE 2,048 and above the partition drew part of its own overflow back from the pool (*Gromwell-L2 architecture*, Bandwidth regulator).
- The spare pool held 20 lines for one cycle of intake beside a lender at RATE 4,096 in a probe of the regulator alone, above its 16. This is older than the full-bucket rule and was not traced.
- A probe of the regulator unit test found BURST + 1 own tokens in the stocks after a switch out of UNLIMITED at BURST 1 to 3. It was not traced, and it stays within the BURST + 20 that the specification allows after an idle spell.
- Mutation row 102 (a wait that leaves a partition's tokens parked) is caught only by the regulator unit test's busy spells after idle ones at BURST 2 (*Gromwell-L2 verification guide*, Mutation table).
- `top_bw_wait_pair` meets a partition with one miss waiting at a time only in the regulator's unit test (`bw_regulator_some_banks`), because a core's stream at the top level keeps several misses waiting in each bank (*Gromwell-L2 verification guide*, Bandwidth regulation tests).
- A StashHint waits while any bank has a snoop queued for its core, so under steady snoops its hints can wait without limit and later ones are dropped. Hints are advisory, so only the stash is lost (*Gromwell-L2 architecture*, Core ingress and egress).
- The full design meets 480 MHz only by the layout estimate, because synthesis leaves wide nets such as `merge_copy_r` and the tracker's `issue_r` for layout to buffer (*Gromwell-L2 architecture*, Budgets).
- The one-owner rule is proved unbounded at two to five tracker entries only, because larger proofs have not closed, and `make formal_full` fails on its undecided 32-entry proof (*Gromwell-L2 verification guide*, Limits of the proofs).
- No bound on a tracker entry's life is proved, because only its step properties close, at two entries (*Gromwell-L2 verification guide*, Limits of the proofs).
- The memory interface and I/O port checks are bounded at 10, 14 and 11 cycles, because deeper or unbounded runs did not finish (*Gromwell-L2 verification guide*, Limits of the proofs).
- The ingress proof covers one core's `gw_ingress_core` and proves delivery as safety only, because the shared streams were left to their assertions (*Gromwell-L2 verification guide*, Limits of the proofs).
- `make formal` can fail on a heavily loaded machine, because its proofs have wall-clock limits (*Gromwell-L2 verification guide*, Limits of the proofs).
- Mutation rows 46 and 94 are waived, the limit of two: row 46 disables an elaboration check that no legal depth trips, and row 94 changes only the reset value of a register that no output shows in the cycle after reset. Neither is proved equivalent (*Gromwell-L2 verification guide*, Mutation table).
- The full design meets 480 MHz by the layout estimate with +46.0 ps (1def875), from the atomic ALU's operand register through its compare into its result, which is less than the spread between texts that the synthesis notes give. Runs on earlier forms of this regulator, with the ALU comparing in halves, gave +18.0 and -19.0 ps on the same path (*Gromwell-L2 architecture*, Timing at sign-off).
- An atomic at the head of a core's wb channel whose bank has no free operand slot keeps that core's later PutMs and atomics to the bank behind it. Its requests pass it, because the ingress then offers the request instead. The message model has one or two operand slots and does not show this at eight (*Gromwell-L2 architecture*, Far atomics).
- An atomic decided again after a double-bit error on a clean line keeps its response slot while it waits for a token, a victim and a writeback slot. No cycle of waits was found by reading, and none is proved (*Gromwell-L2 architecture*, Far atomics).
- An atomic overtaking its core's Evict is shown at the top level only with the core's request channel held back by taking its credits, because the Evict sent beside the atomic reached the L2 first in every round of `top_at_states`; the bank unit test overtakes it directly (*Gromwell-L2 verification guide*, Far atomics).
- No directed case meets an atomic with an Invalidate or a set and way operation, the tracker unit test's random traffic has no atomics, malformed atomics come only from directed cases, and the rule that an atomic hit on a prefetched line counts no PF_USEFUL is not checked at the ports (*Gromwell-L2 verification guide*, Far atomics).
- The atomic throughput figures are measured at 16 sets per bank, the testbench's size (*Gromwell-L2 verification guide*, Far atomics).
- The life bound assertion must stay off in tests that inject errors, because it cannot tell a corrected error from others (*Gromwell-L2 verification guide*, Life bound).
- The `top_bound_*` tests catch starvation but not a slow path, because their bound at A = 31 is far above the lives seen (*Gromwell-L2 verification guide*, Life bound).
- The scoreboard lets an atomic's AtomicData return a line from before I/O writes of other bytes that were decided after it, unless data that left the L2 showed a line between. No planted wrong answer was run against that rule, I/O reads do not count as data that showed a line, and an atomic between another atomic and such an I/O write can be rejected falsely (*Gromwell-L2 verification guide*, Far atomics).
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
