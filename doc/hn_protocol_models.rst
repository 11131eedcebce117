Home node protocol models
=========================

We model-checked the home node's protocol and its snoop filter lookup
pipeline before the tracker flows were written. There are two Murphi models
in ``model/``, both checked with rumur:

* ``amu_hn_protocol.m`` works at the level of messages. It holds the home
  node with its snoop filter, per-line chains and memory, a core-like
  requester, an AMU-like requester and two lines that share the one way of
  one filter set, so back-invalidations meet requests.
* ``amu_hn_pipeline.m`` works cycle by cycle. It holds H1 with the line CAM,
  H2, S1 to S4 on one bank with its one-port RAM and write queue, the
  forwarding compare, the victim check, the BI tracker and the waiting
  queue.

Each model carries switches that are all true in the checked model. Setting
one false brings back the rule as it stood before a fix, and the checker then
finds the counterexample listed under `Counterexamples and tests`_. One
switch of the protocol model, ``AMU_FETCH_SNOOP_ALLOWED``, is not a fix. Set
false, it turns the case of HM3 into an error.

Running the models
------------------

``make model`` runs the home node's models together with the AMU's. To run
only these two::

   make model MODELS="amu_hn_protocol amu_hn_pipeline"

For each model the target runs rumur with ``--pack-state off --threads 4``,
compiles the C with ``cc -O2 -mcx16`` and runs the verifier under a
five-minute limit. It fails on any error, on a cover that was never hit and
on a run that reaches the limit.

.. list-table:: Results of ``make model`` (rumur v2025.02.02, gcc -O2 -mcx16, 4 threads, on an 8-core machine shared with other builds at a load of 7 to 13, two runs)
   :header-rows: 1

   * - model
     - states
     - rules fired
     - run time
     - result
   * - ``amu_hn_protocol``
     - 1,759,750
     - 10,517,812
     - 154 s to 199 s
     - no error, 12 covers hit
   * - ``amu_hn_pipeline``
     - 57,742
     - 919,152
     - 27 s to 30 s
     - no error, 7 covers hit

Run times are wall clock for the verifier alone, and the liveness pass runs
on one thread. The protocol model needs half to two thirds of the
five-minute limit, so a heavier load, fewer threads or a slower machine can
push it over. With GrantAck, snoop answers and memory reads as steps of
their own, the model passed 6.4 million states without finishing in five
minutes. With the step cuts under `Steps and channels`_ but no value shift
it passed 4.8 million.

Protocol model
--------------

Contents
~~~~~~~~

Node 0 is the core. It sends ReadShared, ReadUnique (also from Shared),
ReadOnce, WriteUnique (from Invalid or Shared), WriteBack of a dirty line and
Evict of a clean one, drops clean lines without telling the home, and writes
a line it holds Unique. Its snoop answers are free within the rules: an owner
may give its data or not, a dirty owner always gives it, and an owner may
keep Shared after SnpShared. While its WriteBack is outstanding it gives that
data to every snoop.

Node 1 is the AMU. It sends only ReadUnique, WriteBack and Evict, never drops
a line silently, treats every snoop as SnpUnique and gives data when dirty. A
snoop while its WriteBack or Evict is outstanding is answered from the line
being given back, with data to every snoop while a WriteBack is outstanding.

The home node keeps one filter entry (one set of one way), one chain of
trackers per line in order of acceptance, and the memory of both lines. The
active tracker of a line looks the line up and decides its snoops, data
source, grant and filter update at once, following the flow table of the
home node architecture and the cases the specification adds to it. A ReadShared or ReadUnique
that misses the filter while the other line holds the way takes that line as
victim if it has no tracker. A BI tracker then snoops its holders and the request writes
its own entry. Otherwise the lookup waits and looks up again when any
tracker of the set ends. The tracker of a Grant that wants a GrantAck holds
the line until the GrantAck. WriteBack and Evict are answered at the lookup,
and WriteUnique is answered Comp once its write is made.

Values are modulo 2. A core or AMU write increments the line, and a
WriteUnique increments whatever line it is merged over, so a merge over stale
data is seen. After each write the model subtracts the last written value
from every value of the line, which keeps one state of each pair that differs
only by that shift.

Steps and channels
~~~~~~~~~~~~~~~~~~

We cut the steps that only add orderings the checks cannot tell apart:

* A REQ or WB flit is accepted in the step it is sent. One that waits in the
  channel or front FIFO behaves as one chained behind the active tracker,
  because the home orders a line only by acceptance.
* A GrantAck and a snoop answer reach the home in the step they are sent.
  Nothing else of the line can happen in between, because the tracker waits
  for them.
* A memory read returns in the step it is sent. No other tracker reads or
  writes the line meanwhile.
* GNT, RSP and SNP hold one message per node and line, and every send asserts
  that its slot is empty. They keep no order across lines, which only adds
  runs.

Retry is kept. The home may answer any REQ with Retry, and the requester
then gives the request up and may send it again later. A memory read may
return an error.

Checks
~~~~~~

.. list-table::
   :header-rows: 1

   * - property
     - how
   * - single owner or clean sharers
     - invariant over the requesters, and a Unique Grant in flight only while
       no other node has a copy
   * - filter covers every copy
     - invariant, every copy is in the entry (as owner if Unique) unless its
       snoop is still on SNP or its Grant on GNT
   * - data
     - every Grant carries the last written value, every copy holds it, a
       clean copy equals memory, snoop data and a WriteBack that is not stale
       carry it, and a masked WriteUnique merges over current memory
   * - AMU home rules
     - assertions at each snoop (no second snoop to a node for a line, none
       before the GrantAck of a Grant that wants one), at each WbAck (no
       snoop of the line to that node unanswered), the stale WriteBack cover
       and the data checks above
   * - every request answered exactly once
     - ``error`` at every requester for an answer it does not expect, and
       liveness that every request can be answered
   * - unexpected message at the home
     - ``error`` for a GrantAck no Grant waits for, an answer no tracker
       waits for, and SnpRespData with state Shared from a node found Shared
   * - order and trackers
     - invariant of one active tracker per line, and a valid entry names its
       holders (exactly one if Unique)
   * - deadlock
     - rumur deadlock check and the liveness property

What it leaves out
~~~~~~~~~~~~~~~~~~

* A second core. ReadShared and ReadOnce on owner B need a requester A other
  than B, and only the core sends them, so B is always the AMU in the checked
  model. Setting ``NODES`` to 3 adds a reader (ReadShared, ReadOnce and
  silent drops) that makes the core an owner B which may keep Shared. That
  model is needed for the counterexample of ``OWNER_SNOOP_KEEPS_OWNER``. It
  does not finish in five minutes (see `Runs with a third node`_).
* Coarse holder fields, NODE_MASK and the NODE and DECODE errors.
* Credits, front FIFO sizes and the reservation queue. A Retry is given up,
  not resent, and the home may Retry at any time.
* Memory write acks, write slots and write errors (the subject of HR5).
* More than one set, more than one way, and the absence of a free BI tracker,
  which the model cannot reach with one way.
* Latency and throughput.

Runs with a third node
~~~~~~~~~~~~~~~~~~~~~~

With ``NODES`` 3 and every switch true, the model ran for 300 s on two
threads and explored 3.23 million states with 716,000 still in the queue. It
found no error in that part, and the run was stopped at the limit, so this
is not a pass. The reader's cases of HR1 rest on that partial run, on the
counterexample of ``OWNER_SNOOP_KEEPS_OWNER`` and on
``hn_owner_snoop_states``.

Pipeline model
--------------

Contents
~~~~~~~~

One rule firing is one clock cycle. Its parameters are the inputs of the
cycle: a flit popped into H1 (line, REQ or WB), the tracker whose work after
its lookup ends in this cycle, and the ready tracker that S1 takes. Three
lines share one set of one way, on one bank. There are three trackers for
REQ and WB and one BI tracker.

* H1 searches the line CAM as registered, compares its line with the
  allocation in H2 and with the victim S4 moves this cycle, and picks a free
  tracker from the registered free vector, leaving out the one that H2
  allocates in this cycle. With no free tracker the flit is Retried.
* H2 allocates the tracker. It chains it behind the tail that H1 found, or
  makes it the line's active tracker on a CAM miss or when that tail ends in
  the H2 cycle. Chain head and tail are written in one place.
* S1 takes a ready lookup, trackers that became active through a chain or a
  wake first. It reads the bank unless the write queue is full. In a cycle
  without a read the head of the write queue is written.
* S2 registers the RAM data. S3 forwards, newest first, the update S4 makes
  in this cycle, the newest queued update, the newest written update if the
  bank was written since the read, and last the RAM data. In the model's one
  set the newest written update is the RAM word.
* S4 decides. A hit or a miss into a free way queues an update. A miss into
  the full set takes the line in the way as victim if no tracker holds it,
  it is not in H2, and the BI tracker is free. The BI tracker takes the
  victim line and the request writes its own entry. A request for the victim
  line in H1 of the same cycle chains behind the BI tracker through the H1
  compare. Otherwise the lookup waits in the queue. A WriteBack hit frees the way, and a WriteBack miss
  changes nothing.
* Every tracker end wakes the oldest waiting lookup. An end that wakes no
  older lookup wakes the one that starts to wait in the same cycle.

After its lookup a tracker stands for its snoops, memory and GrantAck, and
ends in any later cycle. The ghost set is changed by every S4 decision in
order, which is the filter as the architecture intends it.

Checks
~~~~~~

.. list-table::
   :header-rows: 1

   * - property
     - how
   * - one active tracker per line
     - invariant over READY, in pipeline, waiting and working trackers
   * - no lost update
     - assertion at S4 that the forwarded set equals the ghost set
   * - filter equals the ghost set
     - invariant that the newest queued update, or the RAM word with the
       queue empty, equals the ghost set
   * - no victim of a line in the filter
     - invariant that the BI tracker never holds a line in the ghost set
   * - chains
     - assertion that a request never chains behind a tracker of another
       line
   * - write queue
     - assertion that it never overflows with lookups held only while it is
       full
   * - deadlock
     - rumur deadlock check, and liveness that every tracker can end

What it leaves out
~~~~~~~~~~~~~~~~~~

* More than one set and bank. The forwarding compare by set index is not
  exercised, and a hold entry is the RAM word.
* Tracker states other than the lookup. Snoops, memory, GrantAck, Retry
  reservations and the front FIFOs are one end event per tracker.
* Two ends in one cycle, for example a BI end and a GrantAck together.
* The filter state and holders. An entry is a tag, and a hit rewrites the
  same set, which is enough to show a lost update.
* Throughput and the oldest-first order under load (HR4), beyond the FIFO of
  waiting lookups.

Decisions for the specification
-------------------------------

HM1. A snoop may overtake the Grant of a ReadOnce
   A ReadOnce tracker ends with its Grant, so the next tracker of the line
   may snoop the same node while that Grant is still on GNT. The rule of no
   snoop before the GrantAck applies to Grants that want a GrantAck. A
   requester answers a snoop while its ReadOnce is outstanding as for a line
   not held, and the ReadOnce data is the line as it was at the Grant.

HM2. Grant with error leaves the requester Invalid
   A ReadUnique sent from Shared that gets Grant with error drops its Shared
   copy. The entry is written without the requester, so its copy is not
   recorded between the Grant and its receipt. This is safe because the
   tracker holds the line until the GrantAck.

HM3. Stale AMU records reach an AMU fetch
   ReadShared and ReadOnce on an owner B that is the AMU leave the AMU in the
   entry after it answered Invalid. A later back-invalidation, ReadUnique or
   WriteUnique of the line snoops the AMU, and that snoop can arrive while
   the AMU's own ReadUnique for the line is outstanding or Retried. The AMU's
   interface specification counts this as a protocol error, answers it as a
   miss and goes on with the fetch. Nothing is lost, and the home cannot
   avoid it without an update that depends on the answer. The specification
   of the joined system must say that ERR_STATUS.PROTOCOL of the AMU can be
   set this way, or the AMU's check must be narrowed.

HM4. Victim choice in the message model
   A victim is taken only from a line with no tracker. A lookup that finds
   none waits and looks up again after an end in its set.

HM5. Memory write of snoop data
   The model writes SnpRespData to memory when the answer arrives. Its order
   against the Grant is free, because the tracker holds the line until its
   write is made.

HM6. Forwarding covers every queued update
   The architecture's rule takes the newest update made after the lookup's
   RAM read. An update made in S4 just before a lookup of the same set reads
   the bank is still in the write queue at the read, because the read keeps
   the queue from writing. It is written in a later cycle, so it is neither
   newer than the read nor in the RAM data. The compare must take every
   update still in the write queue, whenever it was made, and every update
   written since the read.

HM7. A CAM hit whose tail ends in the H1 cycle is a miss
   H2 makes a chained request active when its tail ends in the H2 cycle. A
   tail that ended in the H1 cycle is free in the H2 cycle, and if it is the
   BI tracker, S4 may take it again in that cycle for another victim. H2
   would then chain the request behind the new BI tracker. H1 therefore
   treats a hit on a tail that ends in its own cycle as a miss.

HM8. An end wakes the lookup that starts to wait in its cycle
   S4 reads the registered tracker lines, so a lookup can decide to wait in
   the cycle in which the last tracker of its victim line ends. If that end
   wakes no older lookup, it wakes this one. Otherwise the lookup can wait
   for an end that never comes.

HM9. The victim check leaves the line in H1 to the H1 compare
   The architecture has the victim check cover the lines in H1 and H2, and
   has H1 compare its line with the victim of the cycle. The two close the
   same window for H1. Counting the line in H1 in the victim check can hang
   its set. The lookup waits because of the flit in H1, that flit is Retried
   for want of a tracker, and no tracker of the set is left to end and wake
   the lookup. The victim check therefore covers the registered tracker lines
   and the line in H2 only, and a request in H1 for the victim chains behind
   the BI tracker.

HM10. Tracker pick and write queue
   The H1 pick leaves out the tracker that H2 allocates in the same cycle,
   because the free vector is registered. S1 reads nothing while the write
   queue is full. S4 adds at most one update per cycle and a cycle without a
   read writes one, so the queue never overflows. The model uses a depth of
   2.

Counterexamples and tests
-------------------------

Each row is a counterexample that the checker finds with the switch set
false, applied to a copy of the model and run with one thread. The test is
the directed test that the home node testbench must have.

.. list-table::
   :header-rows: 1

   * - switch (model)
     - counterexample
     - fix
     - test
   * - ``OWNER_SNOOP_GRANTS_SHARED`` (protocol)
     - The AMU owns L. The core's ReadShared snoops it, the entry becomes
       Shared {core, AMU}, the AMU answers Invalid and the core is granted
       Unique. It writes L unseen. Found as ``filter covers every copy``
       after 15,134 states.
     - HR1
     - ``hn_owner_snoop_states``
   * - ``OWNER_SNOOP_KEEPS_OWNER`` (protocol, ``NODES`` 3)
     - The core owns L. The reader's ReadShared writes Unique {reader}, the
       core answers and keeps Shared, and no later ReadUnique would snoop it.
       Found as ``filter covers every copy`` after 89,232 states.
     - HR1
     - ``hn_owner_snoop_states``
   * - ``SNOOP_AFTER_GRANT_ACK`` (protocol)
     - A tracker ends with its Grant. The next tracker of the line may snoop
       the node before its GrantAck, and the GrantAck finds no tracker.
       Found as ``GrantAck that no Grant waits for`` after 552 states.
     - GrantAck rule of the specification
     - ``hn_model_grant_ack_holds_line``
   * - ``VICTIM_SKIPS_BUSY_LINE`` (protocol)
     - A miss takes as victim a line whose tracker is still working, and the
       BI tracker works beside it. Found as ``one active tracker per line``
       after 373 states.
     - victim rule of the architecture
     - ``hn_full_filter``
   * - ``AMU_FETCH_SNOOP_ALLOWED`` (protocol)
     - The core's ReadOnce on owner AMU leaves Shared {AMU}. The AMU sends
       ReadUnique and is Retried. The core's ReadShared of the other line
       back-invalidates the AMU's line while the AMU is fetching it. Found as
       ``snoop to a line the AMU is fetching`` after 50,291 states.
     - none in the home node (HM3)
     - ``hn_model_stale_amu_snoop``
   * - ``H1_SEES_H2`` (pipeline)
     - Two requests to L in consecutive cycles both miss the CAM and both
       become active. Found as ``one active tracker per line`` after 18
       states.
     - HR2
     - ``hn_same_line_back_to_back``
   * - ``CHAIN_ON_ENDING`` (pipeline)
     - A request to L hits the CAM on L's only tracker, which ends in the
       request's H2 cycle. The request chains behind the dead tracker and L
       hangs. Found as ``deadlock`` after 8,558 states.
     - HR2
     - ``hn_chain_on_ending_tracker``
   * - ``H1_SEES_END`` (pipeline)
     - The BI tracker of L ends in the H1 cycle of a request to L. In the H2
       cycle S4 takes the free BI tracker for another victim, and the request
       chains behind it. Found as ``chain behind a tracker of another line``
       after 17,364 states.
     - HM7
     - ``hn_model_bi_reuse_under_chain``
   * - ``H1_SEES_VICTIM`` (pipeline)
     - A request to V is in H1 in the cycle S4 picks V as victim. It misses
       the CAM and becomes active beside the BI tracker. Found as ``one
       active tracker per line`` after 4,275 states.
     - HR2
     - ``hn_writeback_meets_victim``, with a ReadUnique as well as a
       WriteBack in H1
   * - ``VICTIM_SEES_H2`` (pipeline)
     - S4 picks V as victim while a request to V is being allocated in H2 as
       V's active tracker. Found as ``one active tracker per line`` after
       1,784 states.
     - HR2
     - ``hn_writeback_meets_victim``, with the request in H2
   * - ``VICTIM_IGNORES_H1`` (pipeline)
     - Every tracker is busy on L0 and the set holds L1 with no tracker. The
       miss of L0 waits because a request to L1 is in H1, and that request is
       Retried. Nothing of the set is left to end, so L0 waits for good.
       Found as ``deadlock`` after 8,002 states.
     - HM9
     - ``hn_model_victim_in_h1_retried``
   * - ``FORWARD_WRITTEN`` (pipeline)
     - T1 queues an update of the set in S4 in the cycle T2 reads the bank.
       It is written while T2 is in S2 and leaves the compare. T2 decides
       on its stale RAM data. Found as ``lookup decided on a set that lost
       an update`` after 3,967 states.
     - HR3
     - ``hn_set_spacing``
   * - ``FORWARD_QUEUE_ALL`` (pipeline)
     - T1 queues an update in S4 and T2 reads the bank in the next cycle
       (reads 4 cycles apart). The update was made before T2's read and is
       written after it, so the rule as worded forwards nothing. Found as
       ``lookup decided on a set that lost an update`` after 8,526 states.
     - HM6
     - ``hn_set_spacing``, spacing 4 with the bank idle otherwise
   * - ``WAKE_SEES_JOIN`` (pipeline)
     - The set holds L1 with one tracker. A miss of L0 decides to wait in the
       cycle that tracker ends, and that end finds the queue empty. L0 and
       every later request to it wait for good. Found as ``deadlock`` after
       10,080 states.
     - HM8
     - ``hn_model_wake_in_end_cycle``

Stimulus for the tests that the models added:

* ``hn_model_grant_ack_holds_line``: Grants of ReadShared and ReadUnique
  with the requester model delaying its GrantAck by 1 to 20 cycles, and a
  request of another node to the same line queued behind. Expect no SNP or
  MRD of the line before the GrantAck. Also ReadOnce Grants followed at once
  by a snoop of the same node and line (HM1), which must be accepted.
* ``hn_model_stale_amu_snoop``: the AMU owns L. A core's ReadOnce of L, then
  the AMU's ReadUnique of L held back by Retry, while a core's miss to
  another line of the same set back-invalidates L. Expect the snoop
  answered, no data lost, and the AMU's PROTOCOL bit as the specification
  decides under HM3.
* ``hn_model_bi_reuse_under_chain``: a small filter, full. A request to a
  victim line V timed so that its H1 falls in the cycle V's back-invalidation
  ends, with another miss at S4 in the next cycle that needs a victim. Sweep
  the request over 3 cycles either side. Expect every request answered in
  order.
* ``hn_model_victim_in_h1_retried``: a full set, every REQ tracker busy on
  one line L0 whose lookup needs the way held by L1, and a request to L1
  arriving in each cycle from 3 before to 3 after that lookup's S4, which
  gets Retry. Expect the lookup of L0 to back-invalidate L1 and the Retried
  request to be granted when sent again.
* ``hn_model_wake_in_end_cycle``: a full set whose only candidate line has
  one tracker, and a miss to the set timed so that its S4 falls in the cycle
  of that tracker's GrantAck, swept over 3 cycles either side. Expect the miss
  to back-invalidate and be granted.

Neither model covers HR5. ``hn_write_error_reused_tracker`` stays the only
check of write slots.
