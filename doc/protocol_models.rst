Protocol models
===============

We model-checked the ownership protocol of the home port and the pipeline
that reads and writes line state before the snoop and retry logic of
``amu_coh_req`` was written. There are two Murphi models in ``model/``, both
checked with rumur:

* ``amu_protocol.m`` works at the level of messages. It holds one line, two
  requesters that both follow the rules of this unit, the home directory with
  its memory, and the six home channels of each requester.
* ``amu_pipeline.m`` works cycle by cycle. It holds I1 and I2, P1 and P2, E1
  to E5 with forwarding, the line directory with its chains, the evictor, the
  snoop close and release, and the line store read port.

Each model carries a set of switches, all true in the checked model. Setting
one false brings back the rule as it stood before a fix, and the checker then
finds the counterexample listed under `Counterexamples and tests`_.

Running the models
------------------

``make model`` builds and runs both models outside CI. For each model it runs::

   rumur --pack-state off --threads 4 --output build/model/X.c model/X.m
   cc -O2 -mcx16 -o build/model/X build/model/X.c -lpthread
   timeout 300 build/model/X

and prints the states, the rules fired and the wall-clock time of the run.
The target fails on any error and on a model that reaches the five-minute
limit. The verifier exits non-zero on any error, including a cover property
that was never hit, so every cover below is also a check that its case is
reachable.

.. list-table:: Results of ``make model`` (rumur v2025.02.02, gcc -O2 -mcx16, 4 threads, on an 8-core machine shared with other runs)
   :header-rows: 1

   * - model
     - states
     - rules fired
     - run time
     - result
   * - ``amu_protocol``
     - 2,850,176
     - 12,385,984
     - 56 s
     - no error
   * - ``amu_pipeline``
     - 630,304
     - 4,206,699
     - 252 s
     - no error

Run times are wall clock, as printed by ``make model``, for the verifier
alone. The ``amu_protocol`` row is from ``make model MODELS="amu_pipeline
amu_protocol"`` before the last change to the pipeline model, and the
``amu_pipeline`` row from ``make model MODELS=amu_pipeline`` after it, on a
machine running a layout beside it. With a synthesis running as well (load
average 13) the same model took 277 s, so it is less than half a minute
inside the limit under heavy load. The liveness pass runs on one thread and
takes about four fifths of the pipeline run. The pipeline model runs at
HIT_YIELDS = 2 and SNOOP_BOUND = 27 (see `Hits, the issue hold and
turns`_) to stay inside the limit.

Protocol model
--------------

Contents
~~~~~~~~

Each requester has one line with its line store value, fill buffer, fetch
slot, writeback, snoop state and a chain of up to 2 waiting ops, of which one
can be in flight. An op either increments the value modulo 4 or writes
nothing (a failed compare-and-swap). Both requesters run the rules of this
unit, so the competitor is as aggressive as we are and the model is
symmetric in the two.

Requester rules:

* A request joins the chain. A miss starts a fetch. A request to an Evicting
  line waits for the WbAck, and one to a snoop-closed line waits for the
  release. Both then refetch.
* ReadUnique, Retry into backoff (the length is nondeterministic), resend.
* Grant or Grant with error. GrantAck goes out with both. A Grant with error
  answers every chained op with an error. A Grant makes the line Filling.
* The head op of a Filling line issues with its fill. Its write makes the line
  UniqueClean or UniqueDirty.
* Eviction of a held, quiet line sends WriteBack (dirty) or Evict (clean). The
  data stay until WbAck.
* Snoop: answered at once for an Evicting line (with data if dirty). A held
  or Filling line is closed, waits for its op in flight, issues its Filling
  head or one waiting op if needed, then answers and invalidates. A remaining
  chain refetches.
* Drain: intake stops, the ops finish and the line is written back. A reset
  may follow once the unit is drained.

Home rules:

* A ReadUnique is refused with Retry while the line is being granted or
  snooped, and may be refused at any time.
* Otherwise the home grants from memory (Grant or Grant with error), or
  snoops the owner and grants once it has the answer.
* No snoop to a requester before its GrantAck.
* A WriteBack or Evict from the owner updates memory (WriteBack only) and is
  acked. One that arrives while the home's snoop to that requester is
  unanswered waits until the answer. One from a requester that is no longer
  the owner is stale. It is dropped and acked.

Channels
~~~~~~~~

Each requester has REQ, WB and SRSP towards the home and GNT, RSP and SNP from
it. We assume the fabric keeps order within a channel and gives none across
channels. The model holds one message per channel and every send asserts that
the channel is empty. That assertion holds, so for one line no channel ever
holds two messages, and a deeper FIFO would add no behaviour. A message that
the receiving state does not expect is an ``error``.

Checks
~~~~~~

.. list-table::
   :header-rows: 1

   * - property
     - how
     - result
   * - at most one owner
     - invariant, no two requesters Filling, UniqueClean or UniqueDirty
     - pass
   * - holder is the owner at the home
     - invariant
     - pass
   * - data
     - every op reads the last written value (ghost), a held line carries it,
       a clean line equals memory, memory holds it when nobody owns the line
     - pass
   * - per-requester order
     - ghost sequence number per op, checked when the op is answered
     - pass
   * - unexpected message
     - ``error`` in every receive rule
     - pass
   * - progress per tenure
     - a line is never released without an op performed since its Grant
     - pass
   * - progress per snoop
     - a snoop that finds ops pending is answered only after one of them
       completed
     - pass
   * - no fetch while our writeback is outstanding
     - assertion at ReadUnique and at fetch start
     - pass
   * - drain and reset
     - at reset after drain, no home message to us is in flight and the home
       counts us as owner of nothing, unless our snoop answer is still on SRSP
     - pass
   * - deadlock
     - rumur stuttering deadlock check
     - pass
   * - liveness
     - from every reachable state, a state with no op pending at either
       requester is reachable
     - pass

The liveness property is of the form "can always complete", not "always
completes". The home may refuse a ReadUnique forever in the model, so fair
eventual completion does not hold without a fairness assumption on the home.
The two progress checks cover what our side controls: every tenure and every
snoop that finds work does at least one op.

What it leaves out
~~~~~~~~~~~~~~~~~~

* One line, and two requesters that follow our rules. A competitor with other
  rules reaches us only through the home, whose behaviour towards us is
  already nondeterministic.
* Backoff length, latencies and credits, beyond one message per channel.
* Values modulo 4, sequence numbers modulo 4, two waiting ops and one op in
  flight per requester.
* Fetch slots, writeback ids and their exhaustion, which need several lines.
* Reset without drain, and the APB registers.
* A snoop that the home sends without a reason (a recall). Every snoop in the
  model comes from the other requester's ReadUnique.

Pipeline model
--------------

Contents
~~~~~~~~

One rule firing is one clock cycle, and its parameters are the inputs of that
cycle: a request on the port, one home event (Grant, snoop, snoop to another
line, WbAck), whether the evictor starts an eviction, and what other lines do.
Every register holds what the architecture gives it:

* Port and I1 (head register, CAM search, compare with the allocation in I2),
  I2 (re-read of the line record, entry allocation, miss allocation, append
  or fast path).
* P1 picking from the registered ready vector (fills and snooped lines first,
  round robin with other lines). The vector is loaded from the line records
  of the cycle, so it lags them by a cycle. The pick registers the head entry
  for P2. A line picked in the cycle its P2 op issues takes the entry after
  that op (the head bypass), and a line picked in the cycle its P2 op is
  dropped takes its head again. A line whose P2 op is its last entry, its
  fill head or its forced op is masked in the pick of that cycle and in the
  vector loaded at its end.
* P2 checking the picked line's record of its own cycle and issuing the
  registered head entry, or dropping the op, which stays at the head. Under
  a yield or the issue hold P2 keeps its op and P1 makes no pick, except on
  the turn of the op in P2.
* E1 line store read (read-old), E2 forwarding from E3, E4, E5 and the retire
  register and the ALU, E3 response and entry release, E5 write and line
  event.
* Line records with state, chain head and tail, in-flight count, fill buffer,
  snoop state, forced op and release read wait. Entries with their next
  pointer.
* The evictor check with pin, chain, in-flight and snoop conditions, marking
  the line Evicting at the end of the check cycle, and the eviction register
  that sends the request in the next cycle. Evict goes out in the send cycle,
  and a WriteBack after its victim read, made from the cycle after the send.
* Snoop lookup on its own CAM port (a request in I1 to the snooped line
  waits), and the classify in the next cycle, which closes the line, sets
  its forced op and loads its snoop-first bit (see `Snoop classify`_). Then
  the release read on the read port (op reads first, and a release read
  that has waited 3 cycles holds issue) and the answer.
* The release, as in the snoop tracker's SENT phase. A closed line that has
  been answered stays closed for one more cycle and is given up in the
  cycle after its answer (SnpResp) or after its release read (SnpRespData),
  which is also the cycle in which the answer is counted on SRSP.
  It is then invalidated, or refetched if its chain, counting an append of
  that cycle, is not empty. A SnpResp that gives up its line is not taken in
  a cycle in which a line read for another line's answer is granted, so only
  one line is given up per cycle. A snoop to an Evicting line is answered
  without a release, as in the RTL.

Sizes: 2 line slots, 3 entries, one line address. Other lines are abstracted
as inputs: a line in the same priority class as ours that P1 serves in turn,
a fast-path hit of another line that takes E1 and the read port unless E1 is
claimed and the claim is firm, a snoop to another line that takes the CAM
port, the issue hold of a release read of another line (see `Hits, the issue
hold and turns`_), and a line read for the answer of another line. The last
one is granted only in a cycle in which E1 needs no read and a SnpResp that
gives up our line is ready, which it then holds back by one cycle, and at
most once per snoop of our line (see `Snoop answer order`_). A further input
drops the P2 op in a cycle in which an op of the same line is in E1, which
stands for the hold behind an FP add on the same lanes. Values are modulo 2
and sequence numbers modulo 4. Ops with an even sequence number increment
the word and the others write nothing, so runs hold both clean and dirty
lines and two writers can be in flight for forwarding.

Hits, the issue hold and turns
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

E1 takes one op per cycle, and two claims compete with a fast-path hit in
I2 for it: the op in P2, of our line or of another, and the issue hold of a
release read. A hit takes E1 from either claim unless the claim is firm.
The claim then yields. P2 keeps its line and head entry, P1 makes no pick
and the round robin is held. One counter for the whole issue stage
(``yield_run``) counts the cycles in a row in which a hit took E1 from a
claim, and a cycle without such a yield clears it. At HIT_YIELDS the claim
is firm, and a hit in I2 appends to its chain. Every op in P2 counts alike,
so the forced op, the fill head of a closed line and an op picked while a
snoop-first bit is set have no rule of their own. The model has these
yields:

* a hit of another line (the fast-path input) takes E1 from our op in P2 or
  from the hold,
* our own hit takes E1 from the op of another line in P2 or from the hold,
* a hit of another line takes E1 from the op of another line in P2, which
  our line sees only as a cycle in which P1 makes no pick.

A release read of our dirty snooped line that has been refused the port for
3 cycles holds issue. A hit that takes E1 under the hold reads the line
store in the next cycle and refuses the read again, so the hold is raised
again in that cycle. The read is granted in the cycle after a hold cycle in
which no line op entered E1. The hold of another line's release read is an
input, and it is raised again in the same way while line ops enter E1
under it.

In a hold cycle that no hit takes, the hold wins over the op in P2 and sets
``p2_turn``. In the next such cycle with the same op in P2 the op has its
turn. It issues in spite of the hold and P1 picks as usual. The flag clears
whenever P2 takes a new op. A line op that issues on its turn reads in E1
in the next cycle, so the hold is raised again, as after a hit. The issue
is not a yield and clears the counter. The switch ``HOLD_TURNS`` holds the
turn.

Another line's hold starts in the classify cycle of our snoop and in every
cycle in which our forced op in P2 meets a firm claim, as often as that
happens. The second case is the one in which, without turns, holds of other
lines keep the forced op from issuing at all. With ``OTHER_HOLD_ANYWHERE``
set, the hold may start in any cycle of our snoop in which no hold is on,
at most 3 times (once for each other snoop tracker) in one unbroken run of
hold cycles. That copy is too large for the limit, and we ran it as a
scratch run (see Checks below).

The model runs with HIT_YIELDS = 2, against 7 in the design, to stay inside
the limit. A release read then waits at most 4 + HIT_YIELDS cycles: 3
before the hold, the first hold cycle, and HIT_YIELDS hits under the hold.
An assertion at the read checks this and the cover ``release read waited
4 + HIT_YIELDS cycles`` shows that it is reached. The design allows 5 + 2 x
HIT_YIELDS, because the op in P2 can already be due its turn when our hold
starts, and then issues once between two runs of hits. In the model the
flag is only set in a hold cycle in which no op enters E1, and the port is
then free for our read in the next cycle, because the model leaves out the
read of the line that held. The longer wait is therefore not reached.

These covers show that the cases are reached:

* ``the hold keeps our op in P2 once`` and ``the hold keeps an op of another
  line in P2 once``
* ``our forced op issues on its turn`` and ``another line's hold raised
  again by an op on its turn``
* ``hit of another line takes E1 under our release read's hold`` and ``our
  hit takes E1 under another line's hold``
* ``a run of yields carries into the hold`` and ``issue hold with the claim
  firm``
* ``our op in P2 yields HIT_YIELDS times in a row`` and ``forced op yields
  HIT_YIELDS times in a row``
* ``the classified line's op yields in the classify cycle`` and ``issue hold
  in the classify cycle with the line's op in P2``

Snoop classify
~~~~~~~~~~~~~~

A snoop is looked up on its own CAM port in the cycle after it arrives on
SNP, so a request in I1 waits only when it is to the snooped line, and it is
classified in the cycle after that, as in the snoop tracker. The evictor
leaves the looked-up line and the classified line alone. The lookup only
registers the slot it found. The classify reads the line record of its own
cycle. It closes a held or Filling line at the end of that cycle, or marks
an Evicting line for its answer. It sets the forced op of a held line with
ops waiting when no op of the line is in E1 to E5 and none issues in the
classify cycle. The issue is the op that enters E1, P2's or I2's, so an op
of the line that stays in P2 because it yields or the issue hold stops it
becomes the forced op. P2 keeps it, and it issues as the forced op in a
later cycle. The classify also loads the line's snoop-first bit at once when
no op of the line is in E1 to E5, in P2, or in I2 while P2 is empty, all
read from registers as the tracker reads them.

The switch ``FORCE_FROM_ISSUE`` holds this rule. Set false, the classify
judges the force from P2's registered slot, or I2's when P2 is empty, and
the checker finds a line released with ops pending and none performed.

The model's I2 can wait for a free entry with a hit, which the RTL never
does, because its intake needs a second free entry. Such a request can
append to our line in the classify cycle, so the model takes the chain
after that cycle's append when it sets the forced op. In the RTL no request
of the snooped line is in I2 in the classify cycle, so the chain is the
same.

The issue hold of another line's release read can start in the classify
cycle of our snoop (see `Hits, the issue hold and turns`_), which makes the
case of a hold in that cycle with our op in P2 reachable.

Eviction request register
~~~~~~~~~~~~~~~~~~~~~~~~~

The evictor's check still takes its line from the records of its own cycle
and turns it Evicting at the end of that cycle. The request then waits a
cycle in the eviction register, and the coherent requester sees it in the
send cycle that follows (design notes, Line states). In the model the
writeback state of the line is ``WB_REGISTERED`` in the send cycle. An Evict
goes to the home in that cycle and can be acked from the next one, and a
dirty line makes its victim read from the cycle after the send, so both
reach the home port a cycle later than before.

Nothing else changes for the line, because it is already Evicting in the
send cycle. A snoop looked up in that cycle is answered without a release,
and a request whose CAM search falls in it chains on the line. Two covers
show that both cases are reached:

* ``snoop finds the line Evicting in the send cycle``
* ``request hits an Evicting line in the send cycle``

The RTL now compares the line that a snoop pins in its classify cycle with
the held candidate at the end of the check, instead of taking the pin into
the eviction vector of every line. The rule is the same. The model closes a
snooped line at the end of its classify cycle, so the check compares the
classify slot in that cycle and the closed-line condition keeps the evictor
off the line from the next cycle on. Both are under ``EVICT_SKIPS_LOOKUP``.

We applied two deliberate bugs to scratch copies of the model and ran them
with the options of ``make model``.

.. list-table::
   :header-rows: 1

   * - deliberate test bug
     - result
   * - A snoop looked up in the send cycle finds the line not yet Evicting
       and closes it as a held line
     - ``line fetched again while its writeback is outstanding`` after
       41,880 states
   * - The register is left out, so the request goes out in the check
       cycle, and the check may take the line that a snoop looks up in the
       same cycle, which answers from the line's held state
     - ``eviction of a snoop-closed line`` after 16,537 states

Snoop answer order
~~~~~~~~~~~~~~~~~~

A SnpRespData is not picked while an older SnpResp is ready (design notes,
Snoop answer order). We checked the input for a line read of another line
against this rule and left it unchanged.

The input stands for the read of the one competing line's SnpRespData. It
is granted only in a cycle in which a SnpResp that gives up our line is
ready and E1 needs no read, and that SnpResp then goes in the next cycle.
With the rule, a read granted while our SnpResp waits belongs to an answer
ahead of ours, and the competing line has at most one answer ahead per snoop
of ours. Before the rule, a younger SnpRespData could load its read in the
grant cycle of the read ahead and hold the SnpResp back again, so the limit
of one hold per snoop was a limit of the model. It now follows from the
design. A read of an answer picked before ours became ready can be granted
in the first cycle in which our SnpResp is ready, so every hold the model
makes is one that the design can have.

For a dirty line of ours, the rule keeps our SnpRespData from being picked
while an older SnpResp of another line is ready and cannot go. That SnpResp
can only be stopped by a third answer, and the model has no other line's
answer in the way of our release read, as before.

Checks
~~~~~~

.. list-table::
   :header-rows: 1

   * - property
     - how
     - result
   * - no op writes a line that is not Filling, UniqueClean or UniqueDirty
     - ``error`` at E5, also a check that the slot still holds the op's line
     - pass
   * - release after every op issued up to the close has written
     - at the answer and again at the release, no op of the line in E1 to
       E5 and none issuing, and the in-flight count matches the pipeline
       (invariant)
     - pass
   * - the home owns no line we hold
     - invariant that a held line is owned at the home, except in the cycle
       between its answer and its release
     - pass
   * - every chained entry issues
     - invariant that every table entry lies on exactly one chain, invariant
       that a line with a chain is never Invalid, and liveness that a state
       with no chained entry is always reachable
     - pass
   * - no eviction of a pinned line, a line with an op in flight or a
       snoop-closed line
     - assertions at the pick, and a check that no fetch of a line starts
       while its writeback is outstanding
     - pass
   * - a Filling line snooped before its head issued still performs one op,
       and so does a held line with ops waiting and none in flight, also
       when its op stays in P2 in the classify cycle
     - progress-per-snoop assertion at the release, and covers of the cases
     - pass
   * - per-line order
     - ghost sequence number checked in E2
     - pass
   * - data
     - the old value in E2 equals the ghost value, the snoop answer, the
       WriteBack and the Grant carry it
     - pass
   * - one slot per line
     - invariant
     - pass
   * - yields
     - assertion that no claim on E1 gives way more than HIT_YIELDS times in
       a row, and invariant that a turn belongs to an op in P2
     - pass
   * - release read wait
     - ``error`` when a release read is refused the port more than 4 +
       HIT_YIELDS cycles, and a cover that 4 + HIT_YIELDS is reached
     - pass, tight
   * - snoop bound
     - snoop age counter, at most 27 cycles from SNP to SRSP at HIT_YIELDS =
       2, and a cover that 27 is reached
     - pass, tight
   * - deadlock
     - rumur stuttering deadlock check
     - pass

The smallest SNOOP_BOUND that passes depends on HIT_YIELDS and on where
another line's hold may start. In each row the bound one lower fails with
``snoop not answered within the bound``.

.. list-table:: Snoop bound runs
   :header-rows: 1

   * - HIT_YIELDS
     - another line's hold starts
     - SNOOP_BOUND
     - states
     - run time
   * - 2
     - in the classify cycle and in firm cycles of our forced op (checked
       model)
     - 27
     - 630,304
     - 252 s, ``make model``
   * - 3
     - as the checked model (scratch run)
     - 32
     - 918,288
     - 439 s on 2 threads beside another run
   * - 2
     - in any cycle, at most 3 in one run of hold cycles
       (``OTHER_HOLD_ANYWHERE``, scratch run)
     - 37
     - 3,536,170
     - 1,639 s on 4 threads, 376 s before the liveness pass
   * - 2
     - as the checked model, with ``HOLD_TURNS`` false (scratch run)
     - none, fails at 60
     - 1,274,264 at the error
     - 165 s on 2 threads

The worst case of the checked model is a line whose fill head writes in E5
in the snoop's lookup cycle, with one more op waiting. The snoop is on SNP
in cycle 0 and looked up in cycle 1. In cycle 2 the classify finds the line
UniqueClean with nothing in flight, forces the waiting op and sets the
snoop-first bit. Another line's hold starts in the same cycle, hits of
another line take E1 under it in cycles 2 and 3, and in cycle 4 the hold
keeps E1 empty, so P1 makes no pick until cycle 5. The round robin then
serves another line of the top class, whose op yields to hits in cycles 6
and 7 and issues in cycle 8, when our forced op is picked. The forced op
yields in cycles 9 and 10, is kept by another line's hold in cycle 11,
which sets its turn, yields again in cycles 12 and 13, and issues in cycle
14 with the claim firm. It writes in E5 in cycle 19. Hits take the read
port in cycles 20 to 22, our hold starts in cycle 23, hits take E1 under it
in cycles 23 and 24, and cycle 25 holds with E1 empty. The release read
takes the port in cycle 26, and the answer is on SRSP in that cycle, the
cycle in which the line is given up. A bound of 26 fails and 27 passes.

Hits stretch four parts of this run: the hold in the classify cycle (1 +
HIT_YIELDS cycles), the other line's op (1 + HIT_YIELDS), our forced op (2
+ 2 x HIT_YIELDS) and the release read (4 + HIT_YIELDS). The bound of the
checked model is therefore 17 + 5 x HIT_YIELDS, which the runs at 2 and 3
confirm. At the design's 7 that gives 52, which we did not run. A clean
line needs no read, so a SnpResp held back by another line's read stays
well inside the bound.

With the hold of another line allowed in any cycle, the worst case starts
the same way, but three holds of other lines follow each other from cycle
3, each stretched by two hits under it, so P1 makes no pick until cycle 12.
The other line's op that P1 then serves is also kept once by a hold, which
costs it 1 + HIT_YIELDS more cycles, and the answer is on SRSP in cycle 36.
This fits 21 + 8 x HIT_YIELDS, which we did not run at 3. Every hold while
our snooped line waits for its pick with P2 empty costs 1 + HIT_YIELDS
cycles, and only the limit of three holds in one run of hold cycles bounds
their number.

With ``HOLD_TURNS`` false, another line's hold keeps the forced op in every
cycle in which its claim is firm. The op gives way to HIT_YIELDS hits, is
kept again, and never issues, so the same cycles repeat and no bound holds.
This is the run that turns fix, and the checked model, which allows a hold
in every such cycle, passes with them.

Reductions
~~~~~~~~~~

Three reductions keep the pipeline model inside the limit. None removes a
property, a cover or a switch, and none leaves out a run. Every state that
the model reached before is still reached, or is stored as its partner under
the symmetry below.

Inputs that change nothing. In most cycles several values of the clock
rule's inputs lead to the same next state, and the checker used to compute
each of them. The guard now leaves out an input value in these cases:

* a request while the head register stays full, which the port drops,
* an eviction when the evictor has no line to take or the CAM serves a snoop,
* a fast-path hit of another line when E1 is claimed and the claim is firm,
* a ready line of another address when our line wins the round robin, or
  when P1 makes no pick because of the hold or because our hit takes E1
  from P2,
* the FP hold when P2 would not issue anyway or its op yields,
* a line read of another line when no SnpResp that gives up our line is
  ready, or E1 needs the read port,
* the issue hold of another line while a hold is already on.

Each case is a function next to the guard (``port_free``, ``evict_takes``,
``other_fast_issues``, ``other_ready_wins``, ``p2_issues`` and
``other_read_blocks``). In every
cycle the clock rule asserts that the function agrees with what the rule
itself computed, for example that the head register is free at the end of
the cycle exactly when ``port_free`` says so. The firing with every input
idle is enabled in every state, so these assertions are checked in every
state reached, and by induction the reachable states are the same as without
the functions. A change to the clock rule must be made in the matching
function too, or the checker stops at the assertion that names the input.
This step took the rules fired from 8,632,304 to 3,499,026 at the same
541,880 states, and the run from 234 s to 153 s at a similar load.

Value and sequence symmetry. Values are only incremented and compared, and
sequence numbers are only incremented, compared and tested for parity.
Adding a constant to every value, or 2 to every sequence number, therefore
turns each run into another run that fails the same assertions and hits the
same covers. After each cycle the model subtracts the ghost value of the line
from every value, and the even part of the next sequence number to execute
from every sequence number, so it keeps one state of each pair. With one
address the value follows from the sequence numbers executed (even ones
increment), so the two shifts move together and each pair holds exactly two
states. The model then reached 270,940 states, exactly half of the 541,880
reached before, as it must when every state has its partner. The invariants, the liveness property and the
deadlock check read no value or sequence number except through these
comparisons, so they hold on the kept states exactly when they hold on all of
them. A counterexample trace lists the kept states, so a value or sequence
number may jump by the shift between two steps. The normalization assumes one
line address and an even SEQS.

Idle fields. At the end of each cycle the model clears a field that no
later cycle reads before it is written again: the retire register unless an
op of its slot is in E2 next cycle, the fill buffer once its op has passed
E2, the result of an op that neither writes nor fills, the flag of another
line's op in E1 unless a release read or victim read may need the port, and
memory while the home counts a dirty line of ours as owned (the answer or
the WbAck writes it before anything reads it). Rumur stops at any read of
an undefined value, so a field cleared while still needed would be
reported. With the hold of another line allowed in any one cycle of the
snoop, this took the model from 1,099,796 to 650,874 states.

We did not narrow the FP hold. Its guard allows it only while an op of the
P2 line is in E1. That op was issued by P2 in the cycle before, because the
fast path needs an empty chain, so the hold falls only in the cycle after the
line was picked again through the head bypass. A dropped op leaves no op of
its line in E1, so the hold is never asserted in two cycles running. A
scratch copy of the reduced model that asserts this ran with no error at the
same 270,940 states.

Deliberate test bugs
~~~~~~~~~~~~~~~~~~~~

To check that the reductions hide no error, we applied each bug below to a
scratch copy of the model from before the reductions and to one from after,
and ran both with the options of ``make model``. Where the bug changes a rule
that one of the functions above repeats, it was applied to the function as
well. No bug is in the committed model.

.. list-table::
   :header-rows: 1

   * - deliberate test bug
     - rule it breaks
     - before the reductions
     - after the reductions
   * - E2 forwarding takes the retire register ahead of E3, E4 and E5
     - data, every op reads the last value written
     - ``op read a stale value`` after 127,450 states
     - ``op read a stale value`` after 69,204 states
   * - The I2 fast path also issues a request whose line has ops waiting on
       its chain
     - per-line order
     - ``ops of one line out of order`` after 18,078 states
     - ``ops of one line out of order`` after 7,138 states
   * - The evictor ignores the pin of I2 (also in ``evict_takes``)
     - no eviction of a pinned line or a line with an op in flight
     - ``eviction of a line with an op in flight`` after 15,672 states
     - ``eviction of a line with an op in flight`` after 12,866 states
   * - A fast-path op of another line ignores the issue hold of a release
       read that has waited 3 cycles (also in ``other_fast_issues``)
     - snoop bound, a release read waits at most 4 cycles
     - ``release read waited more than 4 cycles`` after 9,816 states
     - ``release read waited more than 4 cycles`` after 4,000 states

Applied to the clock rule alone, without ``other_fast_issues``, the last bug
stops the reduced model at ``fast-path input left out wrongly`` after 13,350
states, which is the check described above.

Two more bugs were tried and are not found, before or after the reductions:
E2 forwarding that takes E4 ahead of E3, and one that takes E5 ahead of E3
and E4. Both runs end with no error at 541,880 states before and 270,940
after. The reason is given under What it leaves out, below.

Each of the nine switches of the pipeline model, set false in a scratch copy,
stops the checker with the same message before and after the reductions,
within 18 s each.

After the release moved to the cycle after the answer, we applied two of the
bugs above again to scratch copies of the model and ran them with the options
of ``make model``. The retire register ahead of E3, E4 and E5 stops the
checker at ``op read a stale value`` after 60,204 states, and the evictor
that ignores the pin of I2 at ``eviction of a line with an op in flight``
after 16,848 states. Each of the nine switches, set false in a scratch copy,
still stops the checker within 3 s. Two messages changed. ``P2_RECHECK`` now
stops at ``snoop answered with an op of the line in flight``, the check made
at the answer. ``EVICT_SKIPS_CLOSED`` stops at ``WbAck for a line not
held``, because the victim read of the line picked by the evictor goes out
in the cycle between the answer and the release, and the slot freed by the
release then receives the WbAck. A copy whose ``other_read_blocks`` also
offers the line read of another line while E1 reads stops at ``other-line
read input left out wrongly`` after 7,244 states.

For the shared yield count, the hold and turns, we applied the bugs below
to scratch copies of the checked model and ran them with the options of
``make model`` on 2 threads.

.. list-table::
   :header-rows: 1

   * - deliberate test bug
     - result
   * - A hit that takes E1 under the hold neither advances nor clears the
       count
     - ``release read waited more than 4 + HIT_YIELDS cycles`` after 39,854
       states. Hits keep the hold raised without end.
   * - The turn flag stays set when P2 issues on its turn and takes a new op
     - ``release read waited more than 4 + HIT_YIELDS cycles`` after 466,406
       states. Each new op issues on its first hold cycle and refuses the
       read again.
   * - The turn flag is not cleared when P2 issues on its turn, also when P2
       is then empty
     - invariant ``a turn belongs to an op in P2`` after 143,576 states
   * - After a yield, P2 takes the entry after its op, as the head bypass
       does after an issue
     - a read of the undefined next pointer of P2's entry after 210 states
   * - After a yield, P2 is emptied instead of held
     - ``snoop not answered within the bound`` after 503,372 states. The
       forced op goes back to the pick, where the round robin and further
       hits delay it again.

For the separate classify cycle, we ran the bugs below on scratch copies
with the options of ``make model``.

.. list-table::
   :header-rows: 1

   * - deliberate test bug
     - result
   * - The classify takes P2's op as issued whenever P2 holds an op of the
       line, as the force was judged before
     - ``snooped line released with ops pending and none performed since the
       snoop`` after 17,430 states. The op of the line waits in P2 under the
       issue hold of the classify cycle, no op is forced, and P2 drops the
       op at the close.
   * - ``FORCE_FROM_ISSUE`` false, so the classify judges the force from
       P2's registered slot, or I2's when P2 is empty
     - The same message after 40,140 states. The shortest run has a request
       of the line waiting in I2 for an entry, which only the model can have.

Each of the eleven switches, set false in a scratch copy of this model and
run on 2 threads, stops the checker within 20 s, except ``HOLD_TURNS``,
which takes 80 s:

.. list-table::
   :header-rows: 1

   * - switch set false
     - checker stops at
   * - ``EVICT_SKIPS_CLOSED``, ``EVICT_SKIPS_LOOKUP``
     - ``line fetched again while its writeback is outstanding``
   * - ``FILL_HEAD_FIRST``, ``FORCE_ONE_OP``, ``FORCE_FROM_ISSUE``
     - ``snooped line released with ops pending and none performed since the
       snoop``
   * - ``P2_RECHECK``
     - ``snoop answered with an op of the line in flight``
   * - ``BYPASS_AFTER_ISSUE``
     - a read of the undefined next pointer of the popped entry
   * - ``PICK_MASK``
     - ``P2 finds its pick empty``
   * - ``APPEND_POP_ONE_PLACE``, ``FREE_SEES_APPEND``
     - invariant ``every chained entry is on one chain``
   * - ``HOLD_TURNS``
     - ``snoop not answered within the bound``

What it leaves out
~~~~~~~~~~~~~~~~~~

We tried two line addresses with 2 entries and values modulo 2. The search
passed 8.8 million states in 10 minutes without finishing, and more than 3.6
million states lie within 25 cycles of reset, so we replaced the second line
by the inputs above. This leaves out:

* The second line's own fills, releases and victim reads on the read port,
  and its entries. Its share in holding issue for a release read is the
  hold input, which the checked model starts only in the classify cycle of
  our snoop and in firm cycles of our forced op (see `Hits, the issue hold
  and turns`_). The read grant that follows that hold is left out, so the
  port is free for our read after it. The model therefore never reaches
  the design's wait of 5 + 2 x HIT_YIELDS cycles for a release read, in
  which the op in P2 is due its turn when our hold starts.
* P1 picking into an empty P2 under the hold, which the design does so that
  a standing hold cannot keep a snooped line out of P2 (design review, RT1).
  The model stops the pick under every hold, so it waits longer than the
  design in that case and its bound is the higher for it.
* The round-robin turn after three picks of snooped or filling lines. The
  one competing line is always in the top class.
* Snooped lines picked in batches. The model has one snooped line of ours,
  and other snooped lines appear only as the one line of the top class that
  P1 serves in turn, so the batch order of the snoop-first bits is not
  expressed.
* Side-chain ops (barrier ops and decode errors). The fast-path input of
  another line is always a line op that reads the line store. A side-chain
  op that takes E1 under the hold reads nothing, so it does not raise the
  hold again and is not counted as a yield of it. The model checks neither
  rule.
* HIT_YIELDS = 7. The model runs at 2 and, as a scratch run, at 3.
* The I2 wait for an Invalid slot, which one address cannot reach.
* Lanes and words (one word per line), the FP adder (its issue stall only as
  the drop input above, and only one cycle after an op of the line), the
  payload RAM, the response sender and response credits.
* The Grant loading its line's fill-ready bit in its own cycle, which the
  RTL does to keep the fill head on time. In the model that bit comes from
  the records a cycle later. The snoop classify does load its line's
  snoop-first bit at once, as in the RTL.
* Fetch slots and Retry (a Grant may arrive in any cycle after the fetch
  starts), writeback ids and WB and SRSP credits (always available).
* Grant with error, wait-on-address monitor keys and the APB drain.
* The ingress FIFO. The fabric sends a request only in a cycle after which the
  head register is free.
* The evictor's low-water condition and its sweep cycle. The check may take
  any eligible line in any cycle, which covers every setting.
* Snoops more than one at a time. A snoop arrives only when the previous one
  has been looked up. Other lines' answers reach ours only through the one
  line read above, so the model does not show a SnpResp held back by more
  than one of them. It also leaves out the pick cycle of a SnpRespData of
  another line and the SRSP flit register that this answer holds in the
  cycle after its read, which the design notes count as two more cycles of
  hold (Snoop answer order).
* The answer in the classify cycle. The tracker answers in its classify
  cycle when nothing is left to wait for, and then counts the op in P2, by
  its registered slot, as one that may issue. The model answers from the
  line record in the cycle after the close at the earliest, so it needs no
  such term and cannot check it.
* The answer in the cycle of the last write. The tracker can take an answer
  in the cycle of the line's last E5 write, and the model takes it in the
  cycle after. A SnpResp and its release therefore come a cycle later in the
  model than in the RTL. A SnpRespData is read, and its line given up, in
  the same cycles in both, but its flit reaches SRSP a cycle after the
  release in the RTL, and the model counts it on SRSP in the cycle of the
  release. The model's snoop bound is therefore one cycle short of the RTL
  for a dirty line.
* Stale reads two writes back, which values modulo 2 cannot show.
* Latency. P2 holds a pointer to the chain head, so an op that leaves P2
  without issuing stays at the head and is picked again, and only the snoop
  bound measures time.
* The forwarding priority among E3, E4 and E5. Ops of a line in adjacent
  stages have consecutive sequence numbers, so only one of them writes. An
  entry is held until E3, so with 3 entries no four ops of a line issue in
  consecutive cycles, and E3 and E5 never both hold a write for the op in E2.
  A bug that puts the retire register ahead of these stages is found (see
  `Deliberate test bugs`_).

Decisions for the specification
-------------------------------

D1. Evictor
   The evictor picks only a line that is UniqueClean or UniqueDirty, not
   pinned by I1 or I2, with an empty chain, no op in E1 to E5 and no snoop
   close. It leaves alone the line that a snoop looks up and, in the next
   cycle, the line that the snoop classifies, because the classify closes
   that line from the records of its own cycle. The check marks
   the line Evicting at the end of its cycle, so a snoop looked up from the
   next cycle on follows the rule for a writeback outstanding. This holds in
   the send cycle too, while the WriteBack or Evict is still in the eviction
   register.

D2. Snoop to a Filling line
   The line is closed at its classify, the cycle after its lookup. If its
   head has not issued, the head issues with its fill in the top priority
   class, and the release waits for that op's E5 write. GrantAck is not
   delayed.

D3. Snoop to a held line
   The line is closed at its classify, the cycle after its lookup. Ops
   issued up to and including the classify cycle, by P2 or by the I2 fast
   path, complete before the release. If there are none and the chain is
   not empty, exactly one waiting op issues in the top priority class and
   the release waits for its E5 write. The classify judges this from the op
   that issues in its cycle, so an op of the line that stays in P2 (it gives
   way to a hit, or the issue hold stops it) is the one forced. No other op
   of the line issues after the close. With D2 every ownership tenure already
   performs one op, so two requesters cannot take the line from each other
   without work even without the forced op. The forced op is what makes
   every snoop that finds ops pending complete one of them.

D4. P2 checks the line record of its own cycle
   The ready vector is registered, so P2 acts on readiness that is two cycles
   old. P2 issues its pick only if in its own cycle the line is UniqueClean or
   UniqueDirty and not closed, or closed with its one allowed op still to
   issue, or Filling with its head not yet issued (the head then issues with
   the fill). Otherwise P2 issues nothing that cycle. A line picked twice in a
   row while Filling, or closed between pick and issue, must not issue a
   second op.

D5. A slot freed in the cycle of an append
   When a WbAck or a snoop release frees a slot in the cycle in which I2
   appends a request to that line, the slot becomes a fetch of the line with
   its chain, not Invalid. The next state is decided from the chain after
   that cycle's append.

D6. Release read
   The release read is made no earlier than the cycle after the line's last
   E5 write, because the line store returns old data for a read in the cycle
   of a write. A clean line is answered without a read. A release read that
   has been refused the port for 3 cycles holds issue. Hits may still take
   E1 under the hold until the stage has given way HIT_YIELDS times in a
   row, counting yields of the op in P2 before the hold, and each of them
   raises the hold again. The op in P2 takes its turn in spite of the hold
   as `Hits, the issue hold and turns`_ gives it. The read is granted in the
   cycle after a hold cycle in which no line op entered E1. The model shows
   a wait of at most 4 + HIT_YIELDS cycles, and the design allows 5 + 2 x
   HIT_YIELDS with the turn.

D7. Snoop bound
   P1 serves the top priority class (fills and snooped lines) round robin. A
   fixed order would let a stream of fills to other lines hold back a snooped
   line without limit. Hits may take E1 from every claim, so runs of 7 hits
   separated by one free cycle leave snoop work one cycle in 8. Four snoops
   to four dirty lines with ops waiting then take about 64 cycles whatever
   the design, so the requirement's 32 cycles cannot hold together with a
   6-cycle answer for every hit of such a run, and the bound is restated for
   the specification.

   The model gives 17 + 5 x HIT_YIELDS cycles (27 at 2, 32 at 3) with one
   competing line of the top class and another line's hold in the classify
   cycle and in firm cycles of our forced op, and 37 at HIT_YIELDS = 2 with
   that hold in any cycle. At full size the other snoops queued at the
   CAM, the other lines of the top class, and the release reads and answers
   ahead of ours add to these figures, because the model leaves them out.

D8. Snoop to a line not held
   A snoop that finds no slot and no writeback outstanding is answered at
   once with SnpResp without data and sets no error bit, as the snoop cases
   of the interface specification give. Only a snoop to a line we are
   fetching is a protocol error. A home that keeps the rules of the model
   sends no such snoop, and the model reaches it only with the WbAck rule
   broken, where it stops with an error.

D9. Home rules
   The home sends no snoop for a line to us until it has our GrantAck. A
   WriteBack or Evict of ours that reaches the home while its snoop to us on
   that line is unanswered waits for the answer, is then stale, is dropped
   and is WbAcked. The home accepts our WriteBack or Evict before our GrantAck
   for the same line, because they travel on different channels. It may
   Retry any ReadUnique, answers each ReadUnique with exactly one Grant, and
   treats a ReadUnique from a requester it counts as owner as an error. Our
   side never sends one, because it never fetches a line while its writeback
   is outstanding, and a ReadUnique sent after our snoop answer is Retried
   until the home has the answer.

D10. Channel order
   For one line at most one message is outstanding on each home channel of a
   requester. The protocol therefore relies on no order within a channel and
   none across channels.

D11. Grant and GrantAck
   A Grant is taken from GNT only when GrantAck can be sent on SRSP. Holding
   GNT is safe because the home takes SRSP messages without waiting for
   anything else.

D12. Drain and reset
   At DRAIN_DONE our answer to a snoop can still be on SRSP. DRAIN_DONE
   therefore also waits until the credits of SRSP, WB and REQ are all back,
   which shows that the home has taken every message we sent. The home
   processes every message it took before our link-up falls.

D13. Grant with error in the line directory
   This is not model-checked. The line states have no state for a slot whose
   chain is being failed. We propose that at a Grant with error the slot stops
   matching in the CAM and P1 treats it as ready. P2 issues each of its
   entries with ERR_FETCH and no line access, and the slot turns Invalid when
   its chain is empty. Requests that matched the slot in I1 or I2 before that
   append and fail, and later requests miss and fetch the line again in a new
   slot. This gives the order-free window after the Grant beat.

D14. Head bypass and pick mask
   The pick registers the head entry for P2. A line picked in the cycle in
   which its P2 op issues takes the entry after that op, and a line picked in
   the cycle in which its P2 op is dropped takes its head, the dropped op,
   again. A line whose P2 op is its last entry, its fill head or its forced
   op is not picked in that cycle or in the next, because the ready vector
   cannot show the pop until the cycle after. P2 also checks that the chain
   is not empty.

Counterexamples and tests
-------------------------

Each row is a counterexample that the checker finds with the switch set
false. The fix is the decision named, and the test is the directed test that
the top-level testbench must have.

.. list-table::
   :header-rows: 1

   * - switch (model)
     - counterexample
     - fix
     - test and stimulus
   * - ``EVICT_SKIPS_CLOSED`` (both)
     - A snoop closes dirty line L with an empty chain. The evictor then picks
       L and sends WriteBack. The answer carries the data and the release
       frees the slot. A new request for L fetches it while the WriteBack is
       outstanding, or the WbAck finds the slot already free.
     - D1
     - ``snoop_then_evict_dirty``: small build, one add to L, then a stream
       of misses to other lines so the evictor runs every cycle, and a snoop
       of L at each offset from 0 to 20 cycles after the add. Then an add to
       L. Expect one answer for L with the latest value, no ReadUnique for L
       while its WriteBack is unacked, and the right old value for the last
       add.
   * - ``EVICT_SKIPS_LOOKUP`` (pipeline)
     - The snoop lookup of dirty line L and the eviction pick of L fall in one
       cycle. L ends up Evicting and closed, the release frees the slot, and
       a request fetches L with the WriteBack outstanding.
     - D1
     - ``snoop_meets_eviction_pick``: as above, with the snoop swept over
       every cycle from 3 before to 3 after the WriteBack of L leaves, in a
       run where L is the only eligible victim.
   * - ``FILL_HEAD_FIRST`` (both)
     - A snoop reaches a Filling line before its head issued. It is answered
       clean and invalidated with no op done, and the requester can lose the
       line every time.
     - D2
     - ``snoop_right_after_grant``: the home model snoops D in the cycle
       after it receives our GrantAck, while fills of three other lines
       arrive in the same cycles. Expect the first op of D answered with the
       memory value before the snoop answer, and the answer carrying its
       result.
   * - ``FORCE_ONE_OP`` (both)
     - A snoop finds a held line with ops waiting and none in flight. It is
       released with no op done.
     - D3
     - ``snoop_held_line_with_waiting_ops``: four requests to L, the home
       model sends the snoop at each offset from 0 to 10 cycles after the
       Grant. Expect at least one of the four answered before the snoop
       answer, the rest after a refetch, and old values continuing from the
       answer's data.
   * - ``P2_RECHECK`` (pipeline)
     - Two requests to a cold line. P1 picks the Filling line in two
       consecutive cycles from the old ready vector. P2 issues the head with
       its fill and then the second op, which reads the line store before the
       fill is written.
     - D4
     - ``cold_line_back_to_back``: 2, 3 and 4 requests in consecutive cycles
       to a cold line, and the same with a snoop of the line at each offset
       from 0 to 6 cycles after the Grant. Expect each old value to be the
       previous op's result.
   * - ``APPEND_POP_ONE_PLACE`` (pipeline)
     - The append of B meets the issue of A, the last chained entry. B is
       dropped from the chain.
     - head and tail written in one place, with the append taking the head
       (already specified)
     - ``append_meets_last_issue``: one held line, request A, then B timed so
       its I2 falls in the cycle P2 issues A, swept over 3 offsets. Expect
       both answered in order.
   * - ``FREE_SEES_APPEND`` (pipeline)
     - A snoop release frees L in the cycle I2 appends a request to L. The
       entry is left on a chain of a free slot and never issues. The same
       happens with a WbAck.
     - D5
     - ``request_meets_release`` and ``request_meets_wback``: a request to L
       at each offset from 3 cycles before to 3 cycles after the snoop answer
       (or the WbAck) of L. Expect the request answered after a refetch with
       the right old value.
   * - ``PICK_MASK`` (pipeline)
     - A line with one op is picked while that op is in P2, or a Filling
       line is picked while its fill head is in P2. P2 then finds the chain
       empty and has no entry to issue. With a stale head instead, the op
       would issue twice.
     - the two-cycle pick mask, and P2 checks that the chain is not empty
     - ``append_meets_last_issue`` and ``cold_line_stream`` with the
       assertions ``P2LineHasChain``, ``ReadyHasChain`` and ``BypassNotLast``
   * - ``BYPASS_AFTER_ISSUE`` (pipeline)
     - The P2 op of line L is dropped behind an FP add while L is picked
       again. The bypass hands the next P2 the entry after the dropped one,
       which issues, and the dropped op is unlinked and never answered.
     - the bypass only after a P2 op that issued
     - ``fp_hold_other_line``, ``same_line_fp_lanes`` and the directed test
       of an op held in P2 behind an FP add with its line picked again,
       with ``DroppedOpStaysHead`` and ``DroppedOpPickedFirst``
   * - ``FORCE_FROM_ISSUE`` (pipeline)
     - The op of held line L waits in P2 in the classify cycle of a snoop of
       L, because the issue hold of another line's release read stops issue
       (or the op gives way to a hit). The classify counts it as issued and
       forces nothing, P2 then finds L closed and drops the op, and L is
       released with ops pending and none performed. The shortest run with
       the switch false has a request of L waiting in I2 for an entry
       instead, which only the model can have. The run above is the one
       found when only P2's op is counted (`Deliberate test bugs`_).
     - D3, the force judged from the op that issues
     - ``snoop_classify_op_in_p2``: L with two ops waiting, the snoop timed
       so that the first op is in P2 in its classify cycle, once with a hit
       to another held line in I2 in that cycle and once with another line's
       release read holding issue in it. Expect one op of L answered before
       the snoop answer, the rest after a refetch, and the cover
       ``ClassifiedOpYields`` hit.
   * - ``HOLD_TURNS`` (pipeline)
     - Our forced op waits in P2 while hits of another line take E1 from it.
       In each cycle in which its claim is firm, another line's release read
       holds issue, and the hold wins. The op gives way to HIT_YIELDS hits
       again and is kept again, so it never issues and the snoop is never
       answered.
     - the turn of the op in P2 under the hold
     - ``snoop_bound_contended``, with runs of 7 hits to another held line
       separated by one free cycle, and another line's release read timed
       to hold issue in each free cycle while the forced op of the snooped
       line is in P2. Expect the forced op to issue at the second such
       hold and the snoop answered within the bound of D7.
   * - ``HOME_ACK_WAIT`` (protocol)
     - The home acks our WriteBack before its snoop reaches us. We free the
       slot, and the snoop finds a line not held, or a refetch of it.
     - D9
     - ``writeback_crosses_snoop``: the home model delays its SNP delivery
       and sends the snoop while our WriteBack of L is in flight. Expect
       SnpRespData, the stale WriteBack dropped and acked after the answer,
       and no protocol error.
   * - ``HOME_SNP_WAIT`` (protocol)
     - The home snoops before our GrantAck. The snoop overtakes the Grant and
       finds the line Fetching.
     - D9
     - ``snoop_waits_for_grant_ack``: the home model delays GNT by 1 to 5
       cycles after granting. Its own check fails if it snoops a line before
       our GrantAck, and our protocol error bit must stay clear.

Further tests that follow from the decisions:

* ``snoop_not_held``: the home model snoops lines that were never fetched,
  lines given back by eviction and lines given back by an earlier snoop.
  Expect SnpResp without data and ERR_STATUS.PROTOCOL clear (D8). Snoops of
  lines being fetched, in the same test, set the bit.
* ``snoop_bound_contended``: snoops to held lines with ops waiting, under fills
  of other lines and fast-path traffic on other lines. Expect every snoop
  answered within the bound of D7.
* ``drain_with_snoop_answer``: start a drain while the home snoops a held line,
  and reset in the cycle after DRAIN_DONE. Expect the home model to have taken
  the snoop answer and no data lost (D12).
