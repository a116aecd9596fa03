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

The I/O agent can also send stash writes, full-line and partial, each to a
target core. A stash write is performed as the plain write of its size,
except that a full-line stash write that misses takes a victim like any
miss and then writes its line into the way without a memory read. The line
is left dirty with directory I. Once the write is done, the bank offers a
StashHint for the line to its hint slot for the target core. The hint fills
the slot when it is empty and is dropped when it is taken. The L1 agent
takes a hint at once, without an rsp up credit, and either drops it or
sends ReadShared. It may send the read only when it holds the line in I
with no request or PutM outstanding and has a request credit. Nothing waits
for a hint, and the tracker expects no answer to it. A read on a hint is not counted against the agent's request budget.
STASH_CTRL is not modelled, because a stash write to a core that is not
enabled is a plain write.

A bank keeps one hint slot for each core beside its snoop queue for that
core, and the model, with one bank, keeps one slot per core. The fwd
channel stands for the core's buffer at its minimum of 2, and its free
places are the core's fwd credits, which snoops and hints share. A snoop
that finds no credit waits in the tracker, which stands for the bank's
snoop queue. That queue is 2 deep in the RTL and never fills in the model,
because a bank has at most one snoop per line outstanding at a core and no
configuration has more than two lines. A hint leaves its slot under a
credit only when no snoop for its core is waiting. A snoop that is decided
while a hint waits in the slot is therefore sent first, and one that is
decided after the hint has left is queued behind it in the core. With two
lines, a snoop waits for a credit only while a hint holds one.

The slot empties only as fast as the core returns credits, and a hint may
stay in it for any time. A deeper core buffer empties it sooner, so the RTL
can keep a hint that the model drops. This loses no behaviour in a
configuration without a request budget, because the L1 agent may drop any
hint and can send the same ReadShared without one. With a budget, the model
does not try the read on such a hint.

Data is reduced to one bit per copy that says whether the copy holds the
latest value of its line. A store by the owner and every I/O write mark
every other copy stale, in the L1s, the way, memory, the writeback buffer
and every message in flight. A partial write is an error if the line it
merges into is stale.

A refill waits until no writeback of its line is queued. A full-line stash
miss reads nothing, so it can put its line into the L2 while an older
writeback of the line is still queued, and the line can then be evicted
again. The model therefore queues up to two writebacks per line and writes
them to memory in order. A miss does not choose as its victim a line that
already has two writebacks queued.

Atomics
~~~~~~~

With ``ATOMICS`` set, an L1 agent may send an atomic for a line that it
holds in I, S, E or M, with no request, PutM or atomic for that line
outstanding. The atomic is one message on the wb channel, takes one of the
core's four wb slots, and spends one request of the agent's budget. The
agent keeps its copy, may still store into an E or M copy, and answers
snoops as before, but it sends no request, Evict or PutM for the line until
its AtomicData arrives.

The bank admits an atomic only when a tracker entry and an operand slot are
free, and the wb slot frees at admission. The atomic is then serialized on
its line like a request. Its decision sends SnpInv to every core in the
sharer vector, the requester included. A miss takes a victim and refills
like a read, and the atomic is decided again on the filled way. Once every
snoop answer is in, the atomic is performed. The way becomes dirty with the
directory in I, and AtomicData, which carries the line as it was, waits in
the bank for an rsp down credit. The line is released at once, while the
entry and the operand slot stay held until the done report of the data
command, which is a free choice of the model. The L1 agent takes
AtomicData without an rsp up credit and sends no CompAck.

The bank takes a core's req and wb channels in either order. An Evict on
the req channel can therefore be overtaken by an atomic that the core sent
after it on the wb channel. The atomic's SnpInv then finds the core in I
and is answered SnpResp_I, and the Evict arrives after the atomic and is
dropped because the core is no longer listed. An atomic can also meet a
PutM of another core. If the atomic is decided first, its SnpInv finds
the other core waiting for WbAck and takes the data from its writeback
buffer, and the PutM is decided later as stale.

A malformed atomic (``AT_BAD``) is admitted without an operand slot,
decided without a snoop or any change, and answered with AtomicData
carrying the error flag. ``AT_REDO`` adds the data array's double-bit error
on a clean line, described under Decisions the RTL must follow.

The message model uses one or two operand slots per bank instead of eight,
so that an atomic can wait for a slot in a small configuration.

Properties
~~~~~~~~~~

The model checks these properties:

- single writer or many readers on every line;
- the sharer vector lists every L1 copy, and an E or M copy has the
  directory in X;
- the directory state matches its sharer count;
- at most one snoop for a line is outstanding at a core, and hints are not
  counted (the L1 agent answers a snoop when it takes it);
- every L1 copy, every data grant and every I/O read return the latest
  value;
- exactly one grant per request, because a second or unrequested grant is
  an unexpected message;
- an atomic is performed at most once, its AtomicData reaches the core only
  after it was performed, and AtomicData with the error flag only answers
  an atomic that was not performed, so that with the liveness property
  below every well-formed atomic is performed exactly once;
- AtomicData carries the value that the line held just before the atomic,
  because the way must hold the latest value when the atomic is performed
  (as for a partial write), and later writes do not change the answer;
- an Evict that an atomic of its core overtook finds the core unlisted and
  is dropped;
- from every reachable state, a state with no request outstanding, no
  message or hint queued and no tracker entry held can be reached, and no
  state with work in flight has no enabled rule.

The latest-value checks also cover the result of an atomic. Performing it
marks every other copy stale, so its result is the latest value of the
line from then on, and every later L1 copy, grant and I/O read must carry
it until a newer write. Together with the check that AtomicData follows the
perform, every access after AtomicData sees the atomic's result.

Covers mark the atomic paths: an atomic that snoops its own requester, an
overtaken Evict that is dropped, an atomic that takes the data of another
core's PutM, an atomic miss with a victim, an atomic waiting for an operand
slot, an atomic waiting behind another core's atomic, an atomic and an I/O
write on one line, a malformed atomic and the unlist after a double-bit
error. A run in which one of them is not reached fails, unless the
configuration cannot take that path (see What the models leave out).

Pipeline model
--------------

``dv/model/gw_pipe.m`` models one set of one bank cycle by cycle, from
admission to the free of the tracker entry. It follows the relations of the
transaction tracker in *Gromwell-L2 architecture*, section "Transaction
tracker", with their timing. In each cycle the model takes at most one
admission (a read or an Evict of any line), one environment event, one
follow-up to load into the issue register and one special choice (a missing
resource, the other victim or an issue pause).

The model covers these steps:

- Admission allocates an entry that was free at the start of the cycle, and
  the CAM runs in the next cycle. The new entry links behind a request tail,
  else behind a victim holder without a successor, else it becomes the head.
  A tail freeing in that cycle and a holder releasing in that cycle are
  masked out. A head is queued, or loaded into the issue register at once
  when no follow-up or queued head is waiting.
- The issue register loads a follow-up first, then the head of the
  new-work queue, then the head decided by the CAM. The round-robin pick
  among follow-ups is a free choice in the model. A pause holds the register
  for a cycle.
- A lookup reads the set row with the writes of older operations by bypass.
  The busy-way mask is read in cycle 4 and holds every way claimed by another
  live entry. Every stage from cycle 4 to cycle 7 merges the claim of the
  operation in the write stage, and collects way releases into the release
  flag.
- In cycle 7 a hit on a claimed way relinks, an Evict is decided without a
  claim, and a read that finds its resource missing waits. Otherwise a hit
  claims its way and a miss chooses an invalid way first, else either of the
  free ways, else it waits on the set.
- The result reaches the tracker in cycle 8. A commit records the claim. A
  miss with a victim holds the victim line and registers it, and its match
  vector covers every entry, including one in its CAM cycle. The next cycle
  acts on the vector unless the holder releases in that cycle. An
  uncommitted head is taken over (marked stolen when queued, in flight or
  loaded in that cycle, otherwise parked on the holder), and a committed
  head records the holder in ``hand``.
- The eviction ends with a snoop-end pass. Its tag invalidate reaches younger
  operations through the bypass, and its result releases the victim line,
  readies a parked successor, lets a stolen one carry on and clears every
  ``hand`` that names the holder.
- The free is picked a cycle ahead among done entries. The free passes the
  successor to the holder in ``hand``, else to the holder whose registration
  is acted on when the entry is in its match vector, else readies it. A
  holder that releases in the same cycle takes nothing. A way release wakes
  every set wait.
- CompAck, the end of the snoops, the refill data, a free resource and the
  free pick are environment events.

Way locking adds a WAY_LOCK mask over the model's ways, set at reset, and
Load line operations, which are admitted as entries of their line like any
request. Every way of the set is in the mask of every request, so the
victim choice of a miss is among the unlocked ways, and that of a Load is
among the locked ways.

- A Load whose line is in a locked way is decided without a claim, and
  nothing changes.
- A Load whose line is in an unlocked way, with an invalid locked way free,
  commits a move in cycle 7. The row write of cycle 8 puts the line into the
  locked way and clears the source way. The pass result carries both ways,
  and every stage from cycle 4 to cycle 7 merges both, but the tracker
  records only the locked way as the entry's claim. The Load is then done
  and holds that way until it frees.
- A Load whose chosen locked way is valid commits the displacement alone.
  The way is claimed and its line evicted as a miss evicts its victim, with
  the registration and steal of that line's heads. While it displaces, the
  Load owns the displaced line and not its own, so a miss that takes its own
  line as a victim marks it stolen. At the release, the Load replays its
  request pass with the claimed way as the target and moves its line there,
  or refills it there if the line is now absent.
- A Load of an absent line refills into an invalid locked way, and its fill
  ends the entry without a CompAck.
- A Load waits on its set while every locked way is claimed, and ends short
  without a claim when the set has no locked way.

Atomics and the data array
~~~~~~~~~~~~~~~~~~~~~~~~~~

With ``ATOMICS`` set, the model admits atomics beside reads and adds the
data command queue and the rows of the data array, one row per way. An
atomic runs one of three paths.

- A hit without L1 copies is performed by its lookup. It commits
  ``DC_ATOMIC`` in cycle 7 without a claim, and its result in cycle 8
  releases the line.
- A hit with L1 copies (a free choice in cycle 7) claims its way and waits
  for the end of its snoops, an environment event. A perform pass then
  commits ``DC_ATOMIC`` in its cycle 7, and its result releases the line
  and the way.
- A miss runs as a read miss. Its fill pass writes the tag in cycle 4,
  commits ``DC_ATOMIC_LB`` in cycle 7 and releases the line and the way in
  cycle 8.

A released atomic leaves every relation of its line. The CAM does not
link behind it and masks it in its release cycle, a victim registration
does not match it, and it is not a head. Its request successor is passed
on as at a free (to the holder in ``hand``, to the registration being acted
on, or made ready). The entry then waits for the done report of its data
command, and only after that for the free pick. A way release by an atomic
wakes set waits like a free.

The data command queue is ``DQ_DEPTH`` deep and takes at most one command
per cycle from cycle 7: the array read of a read hit, the line buffer
write of a read's fill, the victim read of an eviction's snoop-end pass
and the command of an atomic. Issue pauses while the queue and the
operations in cycles 3 to 7 would overflow it. The head issues at the
earliest in the cycle after it was queued, which for a hit is cycle 8.

.. list-table::
   :header-rows: 1

   * - Command
     - Row access from issue cycle q
     - Next issue
   * - Array read
     - reads in q and q+1
     - q+2
   * - Line buffer write
     - writes in q and q+1
     - q+2
   * - ``DC_ATOMIC``, ``DC_ATOMIC_LB``
     - reads in q and q+1 (``DC_ATOMIC`` only), writes in q+6 and q+7
     - q+3, but not in q+6 or q+7

A row counts as written when its second beat is written. The atomic's
done report comes with that write. The model takes the first write six
cycles after the first read, one more than a copy, for the ALU stage. A free choice holds an
atomic at the queue head for a cycle, which stands for an operand that is
not yet ready. The row interlock holds the head command while a late write
of its row is pending.

Each queued command counts the writes of its row that were queued before
it and are not yet in the array, and every write that lands takes one off
the count of each later command of its row. A command that issues with a
count above zero is an error: a read returns a row older than a committed
write, or a write overtakes an older write of its row. This check does not
use the interlock's pending-write record.

Where the design leaves the timing open, the model takes these readings.
An atomic performed by its lookup carries no claim to the passes behind
it, so a pass one cycle behind can hit its line or take its way as a
victim. The eviction queues its victim read in the cycle 7 of its
snoop-end pass. Copies and merges are not modelled with the data array,
although the design gives them the same interlock.

The model has no dirty bit, so one hazard of the first reading is not
checked. A miss one cycle behind such an atomic registers in cycle 6
whether each way needs a writeback, from the row that it read before the
atomic's row write. If the line was clean, the miss can take it as a victim
without a writeback slot, and the atomic's result is lost unless the
eviction reads the dirty bit again. The bank avoids this if
the atomic's commit merges its way into the passes behind it as a claim,
as every commit does, even though the tracker releases the line in cycle 8.
A copy of the model in which that pass carries its claim, and its result
sets the release flag of the passes behind, passes ``pipe_atomic`` with
84,092 states in 169 s.

Checked properties
~~~~~~~~~~~~~~~~~~

The model checks the properties below. A cover statement marks each path of
the relations (for example a steal of a queued head, a hand-off at free, a
CAM link behind a victim holder), and a run in which one of them is never
reached fails.

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - ownership
     - No way is claimed by two entries, and at most one entry owns a line.
       An entry owns its request line from its commit until it frees,
       except while it is done without a claimed way (a decided Evict), and
       its victim line until the release.
   * - granted tag
     - The tag of the way of a granted entry names the entry's line.
   * - placement
     - No line is valid in two ways of the set. A move finds its line in
       the source way and an invalid target way when it writes the row.
   * - relations
     - A request successor is chained on the same line. A victim successor
       belongs to an entry that holds the line and is chained or stolen. A
       ``hand`` names an entry that holds the line. No successor field is
       overwritten, and no entry frees while it holds a victim line or has a
       victim successor.
   * - order
     - Every chained or stolen entry is named by a successor field, a line
       has at most one head, and only the head commits. Links are made only
       at the tail, so entries of a line commit in the order of admission.
   * - no stranded entry
     - From every reachable state, a state without a chained, stolen or
       set-waiting entry can be reached. New work may stop at any cycle, so a
       later request cannot hide a lost wake-up. A state without an enabled
       rule is a deadlock.
   * - drain
     - From every reachable state, a state in which every entry is free can
       be reached. Only ``pipe_drain`` checks this.
   * - released atomic
     - A released atomic holds no way, no victim line, no successor and no
       ``hand``, and waits for its done report or its free.
   * - row order
     - No command issues to a row while a write of that row queued before it
       is not yet in the array. Only ``pipe_atomic`` checks this.

Configurations and copies
~~~~~~~~~~~~~~~~~~~~~~~~~

The four configurations share the model. ``pipe_bank`` has resource waits
and issue pauses. ``pipe_drain`` leaves both out and adds the drain check,
which costs about as much run time as the rest of the model. Neither has a
Load or a locked way. ``pipe_load`` locks one of the two ways and admits
reads of three lines and at most two Loads, with no Evict, resource wait or
pause. Its covers add a move, a move after a displacement, a miss one pass
behind a move, a displacement, a Load refill, a Load that finds its line
locked, a Load waiting on its set and a displacing Load taken over by a
miss.

``pipe_load`` leaves the four covers of the ``hand`` paths to ``pipe_bank``
and ``pipe_drain``: a hand recorded, a hand-off at free, a hand-off to the
registration being acted on and no hand-off to a releasing holder. The
constant ``HAND_PATHS`` is false in ``pipe_load`` and true in the other two,
which must still reach them. Every one of these paths needs a committed
head of a victim line that claims no way, because a claimed way cannot be
chosen as a victim. Such a head is a done entry decided without a claim.
In ``pipe_bank`` and ``pipe_drain`` it is a decided Evict. ``pipe_load`` has
no Evict, so it must be a Load that finds its line in the locked way, and
only a Load of another line can displace that line. With the Load that
first put the line into the locked way, this takes three Loads, and
``pipe_load`` admits two. No configuration therefore checks a hand whose
holder is a displacing Load.

``pipe_atomic`` has two lines in a one-way set, three entries, reads and
atomics, and a data command queue of three, with no Evict, Load, resource
wait or free-choice pause. Its covers add the three atomic paths, a
successor readied by an atomic's release, a read and an atomic held by the
row interlock, a victim read queued behind a late write of its row and an
atomic held at the queue head for its operand. It leaves the four
``hand`` covers to ``pipe_bank`` and ``pipe_drain``, and so does it with
the steal of a queued head and the steal of a head loaded in its steal
cycle (``STEAL_PATHS`` is false). Both steals need a third line. With three
lines, the search of ``pipe_atomic`` reached every cover in about 100 s,
but its liveness check still had about 55,000 constraints to prove when a
limit of four minutes ended it.

A copy of the model without the row interlock fails the row order check in
``pipe_atomic``. In the shortest trace, an atomic of line 1 misses, and its
fill pass queues ``DC_ATOMIC_LB`` in its cycle 7 (cycle T) into an empty
queue. A read of line 1 is admitted in cycle T. In T+1 the atomic's result
releases the line, the CAM masks the releasing atomic, and the read becomes
the head and enters the issue register at once. The atomic's operand is not
ready in T+1, so its command issues in T+2 (cycle q) with its row write due
in q+6 and q+7. The read hits, queues its array read in its cycle 7 and
issues it in its cycle 8, which is q+5, and returns the row as it was
before the atomic. With the interlock, the read waits at the queue head
until q+8.

A copy of the model in which the move's result carries only the locked way
fails the ownership check, in ``pipe_load`` with two lines. In the shortest
trace, a read of line 1 fills unlocked way 1 and frees, and a Load of line 1
that was chained behind it issues in the cycle the read's free readies it.
A read of line 0 is admitted in that cycle and issues one cycle behind the
Load. The Load hits way 1 and commits its move into invalid locked way 0 in
cycle 7. In the next cycle the row write moves line 1, and the read commits
in cycle 7 on the row it carries, in which way 1 still holds line 1 and is
not claimed. Way 1 is its only unlocked way, so it takes line 1 as its
victim, and when its result reaches the tracker both entries own line 1.
With both ways merged, the read finds way 1 claimed, has no candidate and
waits on its set until a way of the set is released. The bank case of this
timing has not been written.

Where the tracker section leaves the timing open, the model takes these
readings. A copy of the model changed to the other reading fails as shown.

.. list-table::
   :header-rows: 1

   * - Open point
     - Reading in the model
     - Other reading and its failure
   * - A steal and an issue-register load of one ready head in one cycle
     - The entry is in flight and is marked stolen.
     - Parked and loaded, the entry relinks as not stolen and runs again
       while it is the holder's victim successor.
   * - The end of an eviction that needs no snoop and no read
     - Every eviction ends with its own snoop-end pass.
     - Ending with the result that registers the victim, the registration
       is acted on in the next cycle and gives a successor to an entry that
       holds no victim.

Results
-------

The figures below come from one run of ``make model`` on a shared machine,
which took about 33 minutes with compilation at a load average between
about 5 and 36 on eight cores. Run time depends on load. The target failed
on the two time limits of earlier runs and on the counterexample of
``msg_atomic_redo`` in the model as first written. The model now holds a
clean line through a failed atomic, as the RTL does, and
``msg_atomic_redo`` was run again alone with it.

.. list-table::
   :header-rows: 1

   * - Configuration
     - Size
     - States
     - Time
     - Result
   * - ``pipe_bank``
     - one set, 2 ways, 3 lines, 3 entries, resource waits and issue pauses
     - 121,153
     - 259 s
     - pass
   * - ``pipe_drain``
     - one set, 2 ways, 3 lines, 3 entries, drain check
     - not given
     - 300 s
     - fail (time limit in the liveness check)
   * - ``pipe_load``
     - one set, 2 ways with one locked, 3 lines, 3 entries, reads and two
       Loads
     - not given
     - 300 s
     - fail (time limit in the liveness check)
   * - ``pipe_atomic``
     - one set, 1 way, 2 lines, 3 entries, reads and atomics, data command
       queue of 3
     - 84,156
     - 162 s
     - pass
   * - ``msg_line``
     - 3 L1 agents, I/O agent, 1 line, no request limit
     - 656,491
     - 65 s
     - pass
   * - ``msg_recall``
     - 2 L1 agents, 2 lines in a one-way set, 2 requests per agent
     - 710,498
     - 52 s
     - pass
   * - ``msg_pool``
     - 3 L1 agents, I/O agent, 2 lines in a one-way set, 1 request per
       agent, a pool of 1 entry
     - 354,740
     - 55 s
     - pass
   * - ``msg_stash``
     - 2 L1 agents, I/O agent with stash writes, 2 lines in a one-way set,
       1 request per agent
     - 118,819
     - 8 s
     - pass
   * - ``msg_atomic``
     - 3 L1 agents with atomics, I/O agent, 1 line, 1 request per agent,
       2 operand slots, malformed atomics
     - 80,785
     - 9 s
     - pass
   * - ``msg_atomic_miss``
     - 2 L1 agents with atomics, 2 lines in a one-way set, 2 requests per
       agent, 1 operand slot
     - 1,569,148
     - 137 s
     - pass
   * - ``msg_atomic_redo``
     - 2 L1 agents with atomics, 1 line, 2 requests per agent, 1 operand
       slot, double-bit error on a clean line
     - 26,754
     - 1 s
     - pass in the run of it alone, with the line held (7,277 states and a
       counterexample in the model as first written)

Both time limits fell in the liveness check. ``pipe_drain`` and
``pipe_load`` finished their search, reached every cover and broke no
invariant, but the liveness check was still running when the limit ended
it. It had 117,707 of its constraints left to prove at its start and
84,224 at the limit in ``pipe_drain``, and 77,573 and 54,455 in
``pipe_load``. The verifier prints its state count only at the end, so
neither run gives one. Their search took about 50 s and 100 s. In an
earlier run, ``pipe_load`` was run by hand without the limit under a
falling load average, and it found no error in 489 s with 165,731 states,
and ``pipe_drain`` passed once with 85,554 states in 298 s. The state
counts of ``pipe_bank``, ``msg_recall``, ``msg_pool`` and ``msg_stash``
differ slightly from those before atomics, although none of them has an
atomic. rumur's default symmetry reduction sorts the state data and does
not always find one canonical state, so new fields change the count.

``pipe_atomic`` spent about 35 s in its search and the rest in its
liveness check, which had 29,988 constraints to prove. The model as first
written stopped ``msg_atomic_redo`` at its first error, so its state count
depended on the order in which the two threads explored (4,861 states in a
second run).

The full message configuration, with three L1 agents, the I/O agent, two
lines and no request limit, did not finish in five minutes. It had more
than nine million states when it was stopped, so it was cut down into the
three runs above. ``msg_line`` checks every race on one line with all
agents and no limit. ``msg_recall`` and ``msg_pool`` check recalls,
dirty victims, the writeback ordering of a line and the chains of both
lines of a miss. They are bounded by a request count per agent.

Stash writes are enabled only in ``msg_stash``. With them, ``msg_line``
had more than 4.8 million states after six minutes, and ``msg_pool``
explored about 3.3 million states and after four minutes still had more
than three million of them to check for liveness. ``msg_stash`` is ``msg_pool`` with two L1 agents. It
reaches a full-line stash write that hits and snoops a sharer, a full-line
stash miss into an invalid way, with a recall and with a dirty victim, a
stash fill while a writeback of its line is queued, a partial stash miss,
a read on a hint, a snoop queued behind a hint and a snoop sent while a
hint waits in its slot. A copy of the model with an error statement or an
invariant on each of these paths fails in ``msg_stash``.

The atomic configurations were cut down in trial runs with one or two
threads. With two L1 agents, the I/O agent, two lines and two requests per
agent, the message model had more than 8.4 million states after 266 s.
``msg_atomic`` with two requests per agent had more than four million
states, with about 900,000 still queued, after 290 s. ``msg_atomic`` and
``msg_atomic_miss`` together reach every atomic cover. ``pipe_atomic``
with three lines in two ways gave no result within 290 s.

Decisions the RTL must follow
-----------------------------

Coherence and pipeline
~~~~~~~~~~~~~~~~~~~~~~

Each of these came from a counterexample, and each has a directed test
case in ``dv/tests/cases``.

.. list-table::
   :header-rows: 1

   * - Counterexample
     - Decision
     - Test case
   * - A miss chose as victim the way of a line whose request had passed
       the CAM but not yet decided, leaving two entries active on the line.
     - The miss takes the undecided request over as the successor of its
       victim line (a steal), and the request waits for the eviction.
     - ``model_victim_undecided``
   * - A PutM entry waiting for rsp down credit kept its line busy without
       holding a way, so the line could be chosen as a victim.
     - Evict entries are freed at their decision, and PutM entries once
       their data is written, holding their way until then. Neither waits
       for rsp down credit, because the WbAck leaves through the queue for
       responses without data.
     - ``model_putm_wback_credit``
   * - A hit on a claimed way, linked behind the last entry of its line,
       became the successor of its own successor, and neither was replayed.
     - A stolen op whose pass finds its way claimed relinks directly behind
       the claiming entry and keeps its own successors behind it.
     - ``model_claimed_way_chain``
   * - With the busy-way mask registered at stage 4 and merged at stage 5,
       two misses in consecutive cycles chose the same way.
     - Every stage from cycle 4 to cycle 7 merges the claim of the op in
       the write stage (cycle 8) into the mask read in cycle 4.
     - ``model_two_misses_adjacent``
   * - With the hit commit at stage 7, the mask still registered at stage 4,
       and only stage 8 compared, a claim made two cycles ahead was missed.
     - As above, so a hit and a victim choice in cycle 7 see the claim of
       every op ahead.
     - ``model_two_misses_two_apart``

The merge adds no cycle to the hit path, because the hit commits in cycle 7
in any case.

No extra check is needed when a stolen request carries on after the release
and then misses. The snoop-end pass that invalidates the victim issues ahead
of the request, so the release reaches the tracker before the result of the
request's commit.

Atomic configurations
~~~~~~~~~~~~~~~~~~~~~

Two counterexamples came from the atomic configurations. The first is
written as the data array unit case ``data_array_atomic`` (a read of the
row right behind an atomic) and the top-level case ``top_at_order``, and
the second as the clean-line double-bit case of ``top_at_errors`` with
two atomics behind the error. The first is the fault that the row interlock
fixes (see Pipeline model). The line of an atomic may be released at
commit only because the data array holds every later command of its row
until the atomic's write is done.

The second was a fault of the design as first written, and
``msg_atomic_redo`` failed on it. When an atomic's read of a clean line finds a double-bit
error, the entry unlists the way at the done report and decides the atomic
again as a miss. By then the line has been released at commit, and
another request may already hold a copy.

- Stimulus. Core 1 reads line A (a miss, DataE, CompAck), so A is clean
  in the L2. Core 1 evicts A and sends an atomic for A, and the Evict is
  decided first. The atomic hits with no L1 copy, commits ``DC_ATOMIC``
  and releases A. A ReadShared of A from core 0 then hits, and core 0
  takes DataE, with the directory in X and core 0 listed. The atomic's
  read finds a double-bit error, so its done report carries the error
  flag, and the entry invalidates the way without writeback.
- Expected. Core 0 stays listed while it holds A, and the atomic is
  performed once on the latest value of A.
- Seen. The way of A is invalid while core 0 holds A in E, which fails the
  invariant that the sharer vector lists every L1 copy. Had core 0 written
  A in the meantime, its data would be dropped by the unlist.

The model runs the unlist at the done report, as the design text gives it.
A copy of the model in which the unlist instead waits for its line, behind
the entries admitted after the release, fails in the same way (4,232
states). Core 0's read has been granted by then, so the unlist removes a
listed copy without a recall.

The fix, which the RTL and the model now follow, is for an atomic on a
clean line (L2 dirty bit clear at the decision) to hold its line until the
done report, as a merge does, so that only an atomic on a dirty line
releases its line at commit. Only a clean
line is ever decided again, and a line stays dirty after its first atomic,
so a counter shared by many cores keeps the release at commit. The message
model now holds the line of a failed clean-line atomic until its done
report, and then unlists the way and refills it, and it passes
``msg_atomic_redo`` with 26,754 states. The RTL holds the line for every
clean-line atomic, which only adds waits that the model does not check.

What the models leave out
-------------------------

- Far atomics in the message model, except in ``msg_atomic``,
  ``msg_atomic_miss`` and ``msg_atomic_redo``. These use one or two
  operand slots instead of eight, and leave out the operand beat stream,
  the response slot, the values that the operations compute (data is one
  bit per copy) and core transaction ids. Of the error answers, they cover
  only the malformed atomic and the clean line's double-bit error, and not
  the refill error, the miss in a set with a retired way or the dirty
  line's double-bit error.
- In ``msg_atomic``, one request per agent, so an atomic that snoops its
  own requester and an overtaken Evict are left to ``msg_atomic_miss``.
  ``msg_atomic_miss`` has one operand slot and no I/O agent, so a
  malformed atomic, an atomic waiting behind another core's atomic and an
  atomic meeting an I/O write are left to ``msg_atomic``.
- In the pipeline model, the data array except in ``pipe_atomic``, and
  there merges, copies, I/O commands, scrub rewrites, ECC, the operand
  store and the writeback and response slots. Loads and the data array are
  not modelled together. A row stands for both beats of a line, and an
  atomic's operand readiness is a free choice. The throughput targets of
  atomics are not modelled.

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
  maintenance engine, set and way operations and retired ways. The
  pipeline model has one resource wait that stands for the response slot,
  writeback slot and token waits, and whether the resource is missing or
  free is a free choice. The reservations of these resources and the
  withheld way of a waiting set and way operation are left out. The
  reservations only narrow which pass finds its resource, which the free
  choice already covers.
- In the message model, the response buffer, the writeback buffer and the
  data command queue as finite resources, and so replays for a missing
  resource. The pipeline model replaces the data command queue by a free
  choice of issue pause.
- I/O burst splitting and AXI ordering per id. The I/O agent has one
  operation outstanding.
- In the message model, STASH_CTRL, stash writes that end with an error
  (they send no hint), the STASH_SENT and STASH_DROPPED counters, and a
  core fwd buffer deeper than two. Core transaction ids are left out too,
  because an agent has at most one request or PutM outstanding per line,
  far fewer than the 16 ids of a core.
- In the pipeline model, an eviction that ends with the result that
  registers its victim. Every eviction ends with its own snoop-end pass,
  at least six cycles after the registration, so a registration is never
  dropped for a release in the model.
- In the pipeline model, PutM heads that wait for their data, I/O and
  maintenance entries, the timeout check and the hold it puts on frees.
  The free pick is a free choice among done entries, so a late free is
  covered.
- In the pipeline model, more than one environment event per cycle. The
  free pick shares its cycle's event with CompAck, the end of the snoops,
  the refill data and a free resource. An issue pause, a missing resource
  and the choice of the other victim never fall in one cycle.
- In the pipeline model, partitions, WAY_MASK, PART, retired ways and
  withheld ways. Every request may use every way, and WAY_LOCK is fixed from
  reset, so a write of WAY_LOCK under traffic is not checked. A Load ends
  short only in a set without a locked way, which no configuration has, so
  that path is not reached. Refill errors, the data copy and its ECC, the
  counters (OCCUPANCY, LOCK_REPLACED, MISS_COUNT), LOAD_SHORT, the slot
  quota of a Load and the maintenance engine's walk are left out.
- In ``pipe_load``, Evicts, resource waits, issue pauses, the drain check,
  a third Load and the four ``hand`` paths. Its two Loads reach every Load
  cover, and the hand covers are left to ``pipe_bank`` and ``pipe_drain``
  (see Pipeline model), so a hand whose holder is a displacing Load is not
  checked. No configuration tried reached both the hand paths and every Load
  cover within five minutes. With Evicts and one Load, the search took 284 s for 213,011
  states, reached all four hand covers but missed five Load covers (a
  displacement, a move after it, a displacing Load taken over, a Load that
  finds its line locked and a Load waiting on its set), and so stopped
  before its liveness check. With Evicts and two Loads, it had explored
  310,000 states with 33,390 more queued when the limit ended it. Runs made
  before these two gave the following figures. With Loads unlimited and no Evicts, every cover
  was reached in about 230,000 states and no invariant failed, but the
  liveness check had not ended after ten minutes. With three Loads, the
  liveness check was still running after five minutes. With two lines, a
  displacing Load taken over by a miss, which needs a third line, and the
  steal of a queued head were not reached.
- In the pipeline model, more than three entries on one set, and so
  chains longer than three entries.
- In ``pipe_bank``, the drain check, and in ``pipe_drain``, resource waits
  and issue pauses. No configuration has both within the time limit.
- In the message model, the full configuration described under Results,
  and stash writes in ``msg_line`` and ``msg_pool``.
- In ``msg_stash``, a dropped hint, a hint that waits in its slot for a
  fwd credit (and so a hint held back by a snoop that waits for one), and
  a second writeback of one line. Each needs more work than the
  configuration allows: a second hint, a core with two fwd messages queued
  when a hint is offered, or a line that is written back, filled by the
  stash write and evicted again. With two requests per agent,
  ``msg_stash`` explored more than ten million states in five minutes
  without reaching a hint that waits for a credit.
