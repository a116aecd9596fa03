Protocol models
===============

Two Murphi models check the coherence protocol and the bank pipeline
before their RTL. Both are checked with rumur under ``make model``, which
runs outside CI. The message model follows transactions between L1
agents, the I/O agent and one bank. The pipeline model follows one bank
cycle by cycle. Each model is one file in ``dv/model``, and each run
prepends a small constant block from ``dv/model/cfg`` that sets its size.

Running the models
------------------

Run ``make model`` from the repository root. For each configuration,
``dv/model/run_models.sh`` joins the constant block and the model, generates
the verifier with rumur (two threads, deadlock detection ``stuck``), and
compiles it with ``cc -O2 -mcx16``. It then runs the verifier with a
limit of five minutes. A run passes only if the verifier reports no error.
A rumur or compiler failure, an error trace or the time limit fails the
target. The script prints the state count and run time of every
configuration.

Message model
-------------

``dv/model/gw_msg.m`` models L1 agents that obey the core rules of the
specification, an I/O agent, and one bank. Each channel is a FIFO at the
depth of its buffer in the receiver: req 8, wb 4 and rsp up 4 per core in
the L2, and fwd 2 and rsp down 2 in the core (the minimum the
specification allows). A sender may send only into a free slot, so credits
are returned as soon as a slot frees. Delaying a credit only removes
behaviours, so nothing that the model shows safe depends on that delay.

The bank keeps the directory per way (I, S or X, with the sharer vector)
and one active tracker entry per line. Admission allocates a reserved
entry of the core or, once both of those are in use, a shared pool entry.
The I/O agent uses pool entries only. A message for a busy line waits
behind it, and every snoop, grant, WbAck, eviction and refill follows the
protocol table of the specification. The L1 agents send ReadShared,
ReadUnique, Upgrade, Evict and PutM, store into E or M lines, and answer
snoops as the core rules require. This includes a snoop that finds a PutM
pending and a SnpInv that finds an Upgrade pending. A message that the
receiving state does not expect is an error.

Data is reduced to one bit per copy that says whether the copy holds the
latest value of its line. A store by the owner, an I/O full-line write and
an I/O partial write mark every other copy stale, in the L1s, the way,
memory, the writeback buffer and every message in flight. A partial write
is an error if the line it merges into is stale.

The model checks these properties:

- single writer or many readers on every line;
- the sharer vector lists every L1 copy, and an E or M copy has the
  directory in X;
- the directory state matches its sharer count;
- every L1 copy, every data grant and every I/O read return the latest
  value;
- exactly one grant per request, because a second or unrequested grant is
  an unexpected message;
- from every reachable state, a state with no request outstanding, no
  message queued and no tracker entry held can be reached, and no state
  with work in flight has no enabled rule.

Pipeline model
--------------

``dv/model/gw_pipe.m`` models one set of one bank, cycle by cycle, from
admission to the release of the tracker entry. Each cycle takes one
admission choice, one environment event (CompAck, eviction end or refill)
and one victim choice among the eligible ways. The model covers the
following steps:

- Admission allocates an entry. The CAM and chaining run the next cycle,
  linking a request behind the last entry of its line.
- Issue takes tracker follow-ups and replays ahead of new work.
- Each lookup takes the set row at issue, including the writes of older
  operations by the set-row bypass, and compares tags at stage 5.
- The busy-way mask is registered at stage 6. At stage 7 it is merged with
  the claim of the operation in stage 8.
- At stage 7 a hit commits, or, if its way is claimed, it is linked
  behind the claiming entry. A miss at stage 7 chooses its victim
  (invalid way first) or waits on the set.
- Each entry has a successor for its request line and one for its victim
  line. The victim line is released when the tag invalidate reaches
  stage 8.
- Set-waits are replayed on every release of a way.

The model checks these properties:

- no way is held by two entries;
- a granted hit is never on a line that another entry is evicting;
- at most one entry holds a line, by request or as a live victim;
- the tag of every granted way names the line of its entry;
- every entry is freed. Because new work may stop at any cycle, a later
  request cannot hide a lost wake-up.

Results
-------

The figures below come from one run of ``make model`` on a shared machine,
which took about eight minutes with compilation. Run time depends on load.

.. list-table::
   :header-rows: 1

   * - Configuration
     - Size
     - States
     - Time
     - Result
   * - ``pipe_bank``
     - one set, 2 ways, 3 lines, 3 entries
     - 33,685
     - 23 s
     - pass
   * - ``msg_line``
     - 3 L1 agents, I/O agent, 1 line, no request limit
     - 656,491
     - 69 s
     - pass
   * - ``msg_recall``
     - 2 L1 agents, 2 lines in a one-way set, 2 requests per agent
     - 714,905
     - 65 s
     - pass
   * - ``msg_pool``
     - 3 L1 agents, I/O agent, 2 lines in a one-way set, 1 request per
       agent, a pool of 1 entry
     - 354,556
     - 62 s
     - pass

The full message configuration, with three L1 agents, the I/O agent, two
lines and no request limit, did not finish in five minutes. It had more
than nine million states when it was stopped, so it was cut down into the
three runs above. ``msg_line`` checks every race on one line with all
agents and no limit. ``msg_recall`` and ``msg_pool`` check recalls,
dirty victims, the writeback ordering of a line and the chains of both
lines of a miss. They are bounded by a request count per agent.

Decisions the RTL must follow
-----------------------------

Each of these came from a counterexample, and each has a directed test
case in ``dv/tests/cases``.

.. list-table::
   :header-rows: 1

   * - Counterexample
     - Decision
     - Test case
   * - A miss chose as victim the way of a line whose request had passed
       the CAM but not yet decided, leaving two entries active on the line.
     - The undecided request is linked behind the miss as the successor of
       its victim line.
     - ``model_victim_undecided``
   * - A PutM entry waiting for rsp down credit kept its line busy without
       holding a way, so the line could be chosen as a victim.
     - PutM and Evict entries are freed at their decision, and the WbAck
       leaves through the queue for responses without data.
     - ``model_putm_wback_credit``
   * - A hit on a claimed way, linked behind the last entry of its line,
       became the successor of its own successor, and neither was replayed.
     - The op is linked directly behind the claiming entry and keeps its
       own successors behind it.
     - ``model_claimed_way_chain``
   * - With the busy-way mask registered at stage 4 and merged at stage 5,
       two misses in consecutive cycles chose the same way.
     - The busy-way mask is registered at stage 6, and stage 7 merges the
       claim of the op in stage 8.
     - ``model_two_misses_adjacent``
   * - With the hit commit at stage 7, the mask still registered at stage 4,
       and only stage 8 compared, a claim made two cycles ahead was missed.
     - As above. Hits and victims commit at stage 7 against the stage 6
       mask and the stage 8 claim.
     - ``model_two_misses_two_apart``

Moving the mask register to stage 6 adds no cycle to the hit path, because
the hit already commits at stage 7. That commit puts the first data beat
at cycle 13, within the limit of 14.

The model also showed that no extra check is needed when a request's line
becomes a victim after the request passed the CAM and then misses. The tag
invalidate of the victim is issued ahead of the request, so its write at
stage 8 releases the victim line before the request can commit at stage 7.

What the models leave out
-------------------------

- Data values, the data array, ECC and error grants. Counters (ack counts,
  occupancy, performance and timeout counters) are replaced by masks or
  left out.
- More than one bank, the ingress arbitration between cores and the order
  of a core's messages to different banks. The age arbiter is replaced by
  a free choice of source.
- The order of the waiters on a busy line in the message model. Replay
  picks the oldest waiter of any source, which includes the chain order
  of the tracker. The pipeline model keeps the exact chains.
- Partitions, way masks, slot quotas, tokens and the regulator, the
  maintenance engine, set and way operations and retired ways.
- The response buffer, the writeback buffer and the data command queue
  as finite resources, and so replays for a missing resource.
- I/O burst splitting and AXI ordering per id. The I/O agent has one
  operation outstanding.
- In the pipeline model, more than one environment event per cycle. Two
  ways of one set released in the same cycle could leave a set-wait that
  registered with the older mask unwoken. If the RTL can release two ways
  of one set in one cycle, it must re-check set-waits against the current
  mask.
- In the message model, the full configuration described under Results.
