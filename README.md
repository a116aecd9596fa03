# Gromwell-L2

Gromwell-L2 is a 2 MiB, 16-way, four-bank inclusive L2 cache shared by eight
cores, written in SystemVerilog. It keeps a MESI directory in its tags, holds
up to 32 transactions per bank, isolates eight partitions by ways, tracker
entries and memory bandwidth, and reaches memory through two AXI4 masters.
The top module is `gw_l2`.

```
 8 cores (req, wb, rsp up | fwd, rsp down)      I/O AXI4 slave     APB
        |                                        (not built)        |
   core ingress / egress                                          control
        |  (credit buffers, response buffers)                  (registers,
        v                                                       counters,
   +---------+  +---------+  +---------+  +---------+           error logs, irq)
   | bank 0  |  | bank 1  |  | bank 2  |  | bank 3  |  <-- maintenance engine
   +---------+  +---------+  +---------+  +---------+      (not built)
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
- APB registers for the partition map, way masks, slot quotas, bandwidth
  budgets and tracker timeout, with occupancy and miss counters, error logs
  and an interrupt.

The I/O-coherent AXI4 slave and the maintenance engine are specified but not
built yet. Until they are, the I/O slave holds its ready signals low and a
maintenance command completes at once with no effect.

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
`elab` (synthesis lint for latches, loops, undriven and multiply driven nets)
and `mutants` (the mutation table for the units whose tests pass). Other
targets are `model` (protocol models, outside CI), `formal`, `coverage`,
`synth` (the full design at 480 MHz) and `pnr` (one bank at 64 sets through
layout and equivalence checking). The tools behind each step are listed in
`tools/README.rst`.

## Measured results

Each figure names the make target that measured it.

| Measurement | Target | Result | Make target (test) |
|---|---|---|---|
| Unloaded hit latency, request accepted to first data beat | at most 14 cycles | 14 cycles | `make test` (`top_latency`) |
| Sustained hit bandwidth, eight cores, random hits, 20% rsp down backpressure | at least 85% of 128 bytes per cycle | 94.0% | `make test` (`top_bandwidth`) |
| Isolation, hit rate of a pointer-chasing core in a four-way partition against seven streaming cores | at least 98% of standalone | 100% of standalone | `make test` (`top_isolation`) |
| Isolation, mean latency of the same core | at most 1.25 times standalone | 1.17 times (16.4 against 14.0 cycles) | `make test` (`top_isolation`) |
| Fairness, random misses from eight cores, worst core in each 10,000-cycle window | at least 90% of an equal share | 99.5% (three windows) | `make test` (`top_fairness`) |
| Clock of the full design (`SETS=512`) at the slow corner | 480 MHz, no negative slack | worst slack -2039 ps by the layout estimate (-2805 ps with an ideal clock), missed on a path inside the tracker | `make synth` |
| One bank (`SETS=64`) after layout, slow corner setup | no negative slack | -621 ps, missed | `make pnr` |
| One bank after layout, slow corner hold, fast corner setup and hold | no negative slack | +37, +164 and +9 ps | `make pnr` |
| One bank after layout, routing | every net routed, no DRC | met | `make pnr` |
| Routed bank against its RTL | equivalent | equivalent, with unknown array reads as don't-care | `make pnr` |

The memory model behind the measurements has a fixed 60-cycle read latency.
The isolation test puts core 0 alone in partition 0 with way mask `0x000f` and
cores 1 to 7 in partition 1 with way mask `0xfff0`, with bandwidth budgets
unlimited and slot quotas at their reset value of 16. The timing and layout
synthesis figure is from the design as committed. Because the full design
misses the clock by far, `make synth` also builds each unit alone. With an
ideal clock the lookup pipeline, the data array, the core egress and the
memory interface then meet 480 MHz, while the tracker (-976 ps), the core
ingress (-69 ps), the bandwidth regulator (-46 ps) and the control block
(-14 ps) miss it. The layout figures are from one run on the design before the
last round of fixes, and that run was not repeated.

## Known issues

Each test named here fails today and stays in the suite. The test runner
reports it as a known issue without failing the run.

- `tracker`: the tracker's own testbench reports a claimed way missing from the
  busy-way mask around an unlist pass, and the I/O source passed over twice in
  admission. Most of its remaining errors come from its check that every entry
  older than a newly set timeout is reported within three cycles, which is
  stricter than the specification, and the testbench has not been changed yet.

- `top_mnt_directed`: a set and way or whole-cache Clean invalidates lines
  that an L1 held in E or M instead of snooping the owner and keeping the
  line, so their reloads read memory (the interface specification's "Not yet
  built" section describes the deviation).

Other known issues:

- The I/O-coherent AXI4 slave (`gw_io_port`) and the maintenance engine
  (`gw_maint`) are not built. The I/O slave accepts nothing, and a maintenance
  command completes at once without effect.
- The full design misses 480 MHz by 1826 ps in synthesis (the best of two
  attempts was 1823 ps), and one bank missed it by 621 ps after layout. The
  worst path runs from the tracker's entry state through the chain logic into
  its victim successor fields.
- The proof of the tracker's one-entry-per-line rule is not written. Only the
  age arbiter's proofs run under `make formal`.
- `make coverage` runs but is not part of CI yet, and branch coverage is below
  its 90% limit (85.9% over the unit tests alone, before the top-level tests
  were added).
- `make gls` fails because the gate-level test list `dv/tb/gls.f` does not
  exist yet.
- The banks report no tokens waiting to the bandwidth regulator, so every empty
  token stock counts as waiting for spare tokens.
- The bank's share of the mutation table (rows 17 to 31) is drawn but stays out
  of `make mutants` until the tracker's own test passes. Its last run killed 11
  rows and left 4 survivors without a test that catches them: rows 21 and 23
  (shared-pool accounting of the I/O source and of a freed entry, which no test
  exercises with a slot quota below 16), row 22 (the chain flag of a freed
  entry) and row 27 (the retired-way check of set and way maintenance, which
  cannot be reached until the maintenance engine lands).
