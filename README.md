# Gromwell-L2

Gromwell-L2 is a 2 MiB, 16-way, four-bank inclusive L2 cache shared by eight
cores, written in SystemVerilog. It keeps a MESI directory in its tags, holds
up to 32 transactions per bank, isolates eight partitions by ways, tracker
entries and memory bandwidth, reaches memory through two AXI4 masters, gives
I/O masters coherent access through an AXI4 slave, and cleans, invalidates
and flushes lines on command alongside traffic.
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
- A maintenance engine for Clean, Invalidate and Flush over an address range,
  a set and way range or the whole cache, one line operation per programmed
  interval in several banks at once, completing only after the memory writes
  it depends on are answered.
- APB registers for the partition map, way masks, slot quotas, bandwidth
  budgets and tracker timeout, with occupancy and miss counters, error logs
  and an interrupt.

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

It runs `lint` (Verilator `-Wall` and slang on `rtl/gw_l2.f`), `test` (every
unit and top-level test of `dv/tests.list` on its fixed seed),
`elab` (synthesis lint for latches, loops, undriven and multiply driven nets),
`formal` (the proofs in `dv/formal/`), `mutants` (the mutation table for the
units whose tests pass) and `coverage` (line, branch and cover-point coverage
in Verilator, described below). Other targets are `model` (protocol models,
outside CI),
`synth` (the full design at 480 MHz), `pnr` (one bank at 64 sets through
layout and equivalence checking) and `gls` (a top-level test on the
synthesized netlist). The tools behind each step are listed in
`tools/README.rst`.

A test list line can switch on the tracker's life bound assertion by adding
the plusarg `+GW_TRK_BOUND` and the environment's response times, for
example `+GW_T_SNP=200 +GW_T_ACK=200 +GW_T_RD=200 +GW_T_WR=200
+GW_T_CREDIT=100 +GW_T_TOKEN=0`. The progress section of the interface
specification gives the bound and the meaning of each time.

### Coverage

`make coverage` builds every testbench of `dv/tests.list` in Verilator with
line, branch and cover-point coverage, runs the tests four at a time, merges
the data of the tests that pass and fails below 90% of the lines or branches
of the RTL, or on a cover point of the test plan that no test reaches and
`dv/coverage_exclusions.txt` does not list with its reason. The cover points
are SystemVerilog cover properties in `dv/tb/gw_tb_cover.sv`, watching the
ports of `gw_l2`. The tests named in `dv/coverage_skip.txt` (the four
target measurements and seeds 2 to 8 of the random cases) are left out,
because their data added nothing to the rest. Verilator counts no line for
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
`ctrl_errors`, `io_data_error` and `error_data_shared` tests need those blocks
and stop with a failure there.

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
| Clock of the full design (`SETS=512`) at the slow corner | 480 MHz, no negative slack | worst slack +65 ps by the layout estimate, met; -459 ps with an ideal clock and wide nets unbuffered, on the tracker's issue pick | `make synth` |
| One bank (`SETS=64`) after layout, slow corner setup | no negative slack | -39 ps, missed, on the path from the tracker timeout input port to the tracker's timeout bound register | `make pnr` |
| One bank after layout, slow corner hold, fast corner setup and hold | no negative slack | +35, +413 and +9 ps | `make pnr` |
| One bank after layout, routing | every net routed, no DRC | met | `make pnr` |
| Routed bank against its RTL | equivalent | equivalent, with unknown array reads as don't-care | `make pnr` |
| Synthesized full design (`SETS=512`, 1,042,836 cells) from unknown values | passes one top-level test, control outputs known after reset | `smoke` passed (built and run in 25 s) | `make gls` |
| Coverage of the RTL over the test list, in Verilator | 90% of lines and branches, every cover point of the test plan | 99.5% of lines (3,383 of 3,400), 99.4% of branches (994 of 1,000), 83 of 83 cover points, 3 line exclusions with reasons | `make coverage` |
| I/O partition at a rate of 16 lines per 1,024 cycles (BURST 4), streaming full-line write misses | within the budget | 16 lines in each window after the first (35 in the first, after an idle spell), against 250 to 256 when unlimited | `make test` (`top_io_write_budget_s1`) |
| I/O port alone, 256-byte INCR bursts over the four banks (`SETS=16`) | none stated | reads 15.7 bytes per cycle on hits and 11.9 on misses, full-line writes 15.7 on hits and misses, reads and writes of hits together 15.7 each; memory 11.9 and 15.6 bytes per cycle in the miss phases | `make test` (`top_io_throughput`) |

The memory model behind the measurements has a fixed 60-cycle read latency.
The isolation test puts core 0 alone in partition 0 with way mask `0x000f` and
cores 1 to 7 in partition 1 with way mask `0xfff0`, with bandwidth budgets
unlimited and slot quotas at their reset value of 16. The synthesis figures
are from the design before the set reservation, which adds a reduction over
the tracker entries to the tracker's withheld-way mask, and were not
repeated after it. The layout estimate, which places the
netlist and buffers its wide nets, is the figure the 480 MHz check uses. With
an ideal clock and unbuffered wide nets every unit still shows negative slack
(tracker -459 ps, lookup pipeline -422 ps, data array -363 ps, ingress
-151 ps, egress -358 ps, memory interface -307 ps, regulator -299 ps,
maintenance engine -338 ps, I/O port -78 ps, control block -3 ps, each the
worst path ending in the unit). Most of the paths into the data array, the
egress, the memory interface, the regulator and the maintenance engine start
at the lookup pipeline's commit register. The layout, gate-level and coverage figures
are from runs of `make pnr`, `make gls` and `make coverage` on the design
before the wait reservations, and were not repeated after them.

## Known issues

Each test named here fails today and stays in the suite. The test runner
reports it as a known issue without failing the run.

No test fails today.

Other known issues:

- A partial I/O write to a clean line with a double-bit error in a word it
  does not fully overwrite keeps the word uncorrectable, as specified, but
  makes the line dirty, so its eviction writes the bad word over memory's
  good copy and later reads from memory see no error.
- An I/O read miss installs nothing, as specified, so I/O reads of one
  uncached line each read memory in turn, one behind the other.
- The full design meets 480 MHz in synthesis only by the layout estimate
  (+65 ps). With an ideal clock and unbuffered wide nets it misses by 459 ps,
  on the tracker's issue pick, and the paths from the lookup pipeline's
  commit decision into the data array, the egress, the memory interface, the
  regulator and the maintenance engine miss by 299 to 363 ps. One bank after layout
  (`make pnr`) misses slow-corner setup by 39 ps, on the path from the
  tracker timeout port (which carries 30% of the period as input delay)
  through the bound subtraction. The run before the write-budget change
  missed by 32 ps on the commit path to the writeback slot allocation port.
  Two rounds of retiming went into these paths earlier, so the misses stay
  listed.
- The tracker's one-owner-per-line proof is bounded (depth 14 at four
  entries). An unbounded attempt (property-directed reachability at three
  entries) was still undecided after about 40 minutes and is not part of
  `make formal`. The life bound of a tracker entry is argued in the
  specification and checked only in simulation, by an assertion that is off
  unless the testbench enables it. No test enables it by default. It was run
  on the bank test's random cases with every response time set to 100
  cycles and T_K to 0, and passed. Those times were chosen by reading the
  testbench, whose random stalls have no hard limit, and were not measured. Its
  token term holds only where the environment limits the writebacks charged
  to a partition, which the design does not, and the check does not tell a
  corrected error from others, so it must stay off in tests that inject
  errors.
- One finding of the tracker review, raised again in the review of the waits,
  is open: a double-bit tag error on a way
  claimed by a live entry has no defined outcome.
- While a miss holds a bank's set reservation, every request pass in that
  set from an entry without a claim is replayed or waits on the set, hits
  included, until the miss commits. The cost to hit latency in sets whose
  partition masks are small is not measured. The bank case `set_order`
  shows one overtaking of a waiting miss without the reservation and none
  with it, but no test shows a miss starved over many releases.
- The top-level tests never fill a bank's response buffer, so the response
  slot reservations run only in the bank unit test (`bank`).
- While a response slot holder's core has slots available, every other
  core's responses in that bank are refused until the holder commits. The
  bank unit test shows many such refusals under its random backpressure,
  and their cost to throughput is not measured.
- A request pass that would use a way withheld by a waiting set and way
  operation is replayed, not parked, so it takes an issue slot every pass
  until the operation frees.
- `gw_bank_pipe.sv` (about 990 lines) and `gw_tracker.sv` (about 870 lines)
  are past the 600-line guide for one file, and their split is left for
  later.
- Mutation row 27 (the retired-way check of a set and way Invalidate or
  Flush) survives and is waived: the mutant only adds a rewrite of the zero
  state of an invalid clean way. The equivalence is argued, not proved.
- At gate level only `smoke` runs by default. Given each test by name in
  `GLS_TEST`, the same run also passed `random_mix`, `reset_mid`, `mem_err`,
  `evict_dirty`, `latency`, `split_l1` and `ctrl_traffic` on seed 1, each in
  under 4 minutes, on a netlist of the design before the tracker was rebuilt.
  On the design before the wait reservations `smoke` and `io_random` (seed 1, cores and the
  I/O master together, 271 s) were run and passed. Cell delays are not
  simulated, and `data_error`, `ctrl_errors`, `io_data_error` and
  `error_data_shared` cannot run on the netlist.
- Simulator memory grows with simulated time even without assertions (about
  2.2 GB after 12,000 cycles of random traffic), so running the top-level
  tests with many parallel jobs needs several GB per job.
- The maintenance engine's completion waits for every writeback buffered when
  its last line operation ended, not only those of the lines it covers, and
  set and way operations on one set run one at a time in a bank.
- Under traffic, the scoreboard accepts either the latest value or memory's
  copy for lines covered by a running Invalidate, so a wrongly discarded line
  inside the range is caught only by the directed test.
- The I/O port's unit test drives INCR bursts that cross a 4 KiB boundary,
  which the specification leaves undefined, and a line whose write strobes
  are all zero is issued as a partial write.
- A write to TRK_TIMEOUT holds tracker frees for two cycles, and a new slot
  quota or partition map reaches admission one cycle later than before.
