Tresco-AMU formal verification
==============================

We check four properties of ``amu_top`` at its ports. SymbiYosys runs them
as bounded proofs on the smallest legal build, inside a harness that plays
the fabric, the home and the APB master. The same four properties run as
concurrent assertions in every top-level simulation, at the sizes of each
build. Both are written from the Tresco-AMU interface specification and look
only at the ports.

Harness
-------

``formal/amu_formal_tb.sv`` instantiates ``amu_top`` with both features
built and drives every input from free solver choices, limited by
assumptions that follow the rules the specification sets for the peers. Each
property is an immediate assertion over a little bookkeeping in the harness,
which is the form ``read_slang`` takes. ``make formal`` runs every task of
``formal/amu.sby`` as a sby run of its own, ``JOBS`` runs at a time (the
core count by default) and the longest first.

.. list-table:: Build in the proofs
   :header-rows: 1
   :widths: 30 15 55

   * - parameter
     - value
     - note
   * - ``FP_EN``, ``SYNC_EN``
     - 1, 1
     - both features built
   * - ``LINES``, ``ENTRIES``
     - 8, 8
     - least legal
   * - ``FETCH_SLOTS``, ``WB_IDS``, ``EVICT_LOW_WATER``
     - 2, 2, 2
     - least legal
   * - ``FILL_BUFS``, ``BARRIERS``, ``MONITOR_KEYS``
     - 2, 2, 2
     - least the RTL accepts at elaboration

The build is the one that synthesis sees (``SYNTHESIS`` defined), with two
cell models from ``formal/amu_formal_cells.sv``:

- The ASAP7 clock gate is a latch and an AND gate. ``formalff -declockgate``
  turns every flop behind a gate into a flop on ``clk_i`` with the gate's
  enable as its clock enable, so gated units behave as in silicon. It runs
  twice, because a gate fed by another gate is only found once the first
  has been removed.
- The line store macro keeps 8 rows, the only ones an 8-line build uses, and
  asserts that no access goes above them. Tasks that drive every operand and
  every granted line as zero read zero from it instead
  (``AMU_FORMAL_ZERO_LINES``), since the line store can then hold nothing
  else.

Registers without reset start at zero (``setundef -zero -init``), so that
constants carry through the unrolled steps. Reset is low in the first cycle
only.

Environment
-----------

Every assumption below is a rule of the peers in the interface
specification. Section names refer to that document.

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - assumption
     - rule
   * - The fabric sends a request only while it holds a request credit.
     - Flow control
   * - The fabric keeps the ids of its outstanding requests distinct.
     - Operations (responses are matched to requests by ``src`` and ``txn``
       alone and come back in any order)
   * - The fabric, and the home on REQ, WB and SRSP, return a credit only for
       a free receive entry, one per cycle, from the cycle after link-up is
       seen. The solver chooses when a receiver frees an entry.
     - Flow control, Link-up
   * - Grant, Grant with error and Retry only for a fetch id with a
       ReadUnique outstanding, one answer per ReadUnique, and on a held GNT
       or RSP credit.
     - Home port (rules of the home, messages we accept)
   * - WbAck only for an outstanding writeback id, and never while a Snoop
       of that line to us is unanswered.
     - Home port
   * - A Snoop only on a held SNP credit, never between a Grant of the line
       and our GrantAck, never while we fetch the line (ReadUnique
       outstanding or retried), and at most one per line outstanding. A line
       we do not hold, or are giving back, may be snooped.
     - Home port, Snoops, Decisions from the protocol models
   * - Grant data is the home's memory, which a WriteBack that is not stale
       and SnpRespData write. A WriteBack or Evict that follows our snoop
       answer for its line is taken as stale.
     - Home port
   * - APB writes follow APB4, one at a time: a setup cycle, then the access
       until PREADY.
     - Registers

Within those rules each task narrows the choices to what its property needs,
so that the depth reaches the events the property is about:

- Requests address word 0 of one or two fixed lines, which differ in the
  lowest and highest bits of the line address. Word 1 of each granted line
  carries a free value that no op may change, and words 2 to 7 are zero.
- Barrier ops name barrier 0 or barrier 2, which is out of range.
- Values carry ``VALUE_BITS`` free low bits in each 32-bit half. With
  ``VALUE_BITS`` = 0 every operand and every line is zero, and only bit 0 of
  the compare value is free, which still lets a CAS fail and a wait either
  park or answer at once.
- The APB master may start the drain, write RETRY_BACKOFF with 0 to 3, or set
  up barrier 0 (BAR_CONFIG and BAR_GEN).
- A fixed start has the fabric send one 8-byte ADD to line 0 on its first
  credit and the home grant it at once, with nothing else happening until
  the start ends. Every input is free after that, and the unrolled steps of
  the start cost the solver nothing. The ADD is sent in cycle 6, its Grant
  arrives in cycle 10 and the GrantAck leaves by cycle 12, so a start of 12
  cycles ends with the line Filling and the ADD not yet written. The ADD is
  answered in cycle 17, so a start of 18 cycles ends with the ADD done and
  the line held.

.. list-table:: Tasks
   :header-rows: 1
   :widths: 16 84

   * - task
     - environment
   * - ``responses``
     - two lines, zero values, 16 ids, every opcode, size and offset (so
       decode errors, CREDIT_RETURN and barrier errors are in), Grants with
       error, Retries, snoops, APB drain, backoff and barrier setup, and the
       fabric and home free to hold back credits
   * - ``order``
     - 18-cycle start, one line, one free value bit per half, 4 ids, integer
       ops, FADD and WAIT_ADDR of 2, 4 and 8 bytes at any offset, Grants with
       error and snoops, no Retry
   * - ``ownership``
     - as ``order``, with the APB drain, which gives lines back early
   * - ``snoop_fill``
     - 12-cycle start, one line, zero values, any number of requests, aligned
       ADD, CAS, FADD and WAIT_ADDR of 4 and 8 bytes, snoops, fabric and home
       return credits at once, no Retry or Grant with error
   * - ``snoop_held``
     - as ``snoop_fill`` with the 18-cycle start

Each ``reach_*`` task runs the covers of its property task in the same
environment, in cover mode, and gives the first cycle at which each checked
event can happen. ``reach_snoop`` uses the environment of ``snoop_fill``.

Properties
----------

Property 1, no response lost or duplicated
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The harness keeps one open flag per request id.

- ``response_has_request``: every response carries the id of an accepted
  request that has had no response. A response to no request, a second
  response and a response with a changed id fail it.
- ``requests_held``: the credits the fabric holds plus the requests without
  a response never exceed 8 plus ``ENTRIES``. A request dropped while its
  ingress entry or table entry is reused shows here once the table fills.

The channel checks run in this task too: no credit counter above its
specification's count (8 request, ``FILL_BUFS`` GNT, 4 RSP, 4 SNP credits),
and no flit on an outbound channel without a credit.

A request that simply stays in the unit is not caught within the depth.
Simulation checks that every request other than a wait is answered within
50,000 cycles.

Property 2, same-source, same-address order
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A is the request with a symbolic id, sent once. B is the next write to any
byte of A. When B has A's address and size, and both are integer ops that
were performed (OK or CMP_FAIL), ``order_same_address`` checks that B's old
value is A's result, computed from A's old value by a reference ALU in the
harness. The check holds whatever the sources of A and B, so two requests of
one source are covered, and it holds across a give-back and refetch between
them, because the home's memory takes our data back. ``cas_status``,
``int_op_status`` and ``old_zero_extended`` check A's own status and data.

Property 3, no line modified unless held Unique
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The harness keeps the home's view of each line (free, fetching, held, being
given back) from the port traffic.

- ``fetch_line_free``, ``fetch_id_free``: a ReadUnique only for a line that
  is free at the home, on a free fetch id. A resend after Retry names its
  line again.
- ``grant_ack_due``: a GrantAck only for a Grant not yet acknowledged.
- ``give_line_held``, ``give_id_free``: a WriteBack or Evict only for a line
  the home granted us and we have not given back, on a free writeback id,
  or once after our snoop answer released the line. That crossing one may
  be a WriteBack only if the answer carried data.
- ``answer_has_snoop``, ``answer_data_held``, ``srsp_kind_known``: a snoop
  answer only for an unanswered Snoop, with data only for a line we held or
  are giving back.
- ``untouched_word_kept``, ``untouched_word_answered``: words 1 to 7, which
  no op addresses, go back to the home as it granted them.
- ``write_makes_dirty``: once a write of the current hold has been answered
  OK, the line goes back with data.
- ``last_write_given_back``: when A was the last write to its bytes and was
  performed in the hold that ends, the data going back holds A's result.

A line-store write outside Filling, UniqueClean and UniqueDirty is seen at
the ports only through what it changes there:

- A write to a slot of another line changes that line's data, which shows in
  its give-back (untouched words, A's result) or in a later op's old value
  (property 2).
- A write to a slot that is Evicting is lost or leaks. It is missing from the
  give-back (``last_write_given_back``, ``write_makes_dirty``), or the next
  hold after the refetch sees the old value (property 2).
- A write to a slot that is Invalid or Fetching is overwritten by the fill,
  which writes all 512 bits. The write is then lost, and property 2 catches
  that when the op that made it is A and the next write to its address is
  B.

What the port view leaves out is a stray write that no response and no
give-back ever reads, such as one into a slot that is filled afterwards, or
into a slot not reused within the depth.

Property 4, snoop bound
~~~~~~~~~~~~~~~~~~~~~~~

``snoop_answered_in_time``: the answer to a Snoop is valid on SRSP at most
30 cycles after the Snoop was valid on SNP. The harness counts the cycles
since the Snoop in which we held an SRSP credit, which is how the
specification adds the cycles in which an SRSP beat waits for a credit.

The specification states 256 cycles, most of which cover hits to other lines
that take the issue slot from the snooped line's op and its release read. The
snoop tasks address one line, so no request of another line reaches the fast
path there, and their opcodes and aligned sizes give no decode errors. No
claim on E1 gives way in these tasks, and they hold the snoop to 30 cycles
(``SNOOP_BOUND``), a tighter figure than the specification's that keeps the
depths within reach. The 256 cycles are derived in the design notes (Budgets)
and checked in simulation, where the same property runs at 256 cycles.

With credits held, a Snoop valid in cycle s fails the check in cycle s + 30
if it is still unanswered, so a proof checks that Snoop only when cycle
s + 30 lies within its depth. ``reach_snoop_deadline`` counts the cycles
after a Snoop in the same way but goes on after the answer, and gives the
first cycle in which a Snoop's bound falls due.

Results
-------

Every proof is bounded. The depth is the number of cycles from reset that
were checked, the reset cycle included, and nothing is claimed past it.
The proof tasks run ``abc bmc3`` and the cover tasks ``smtbmc`` with yices,
one solver process per task.

.. list-table:: ``make formal JOBS=2``
   :header-rows: 1
   :widths: 18 9 8 9 14 14 14

   * - task
     - mode
     - depth
     - result
     - wall time, first run
     - wall time, second run
     - process time, second run
   * - ``responses``
     - bmc
     - 16
     - pass
     - 17 s
     - 19 s
     - 22 s
   * - ``order``
     - bmc
     - 30
     - pass
     - 1 min 40 s
     - 1 min 28 s
     - 1 min 33 s
   * - ``ownership``
     - bmc
     - 30
     - pass
     - 1 min 5 s
     - 1 min 5 s
     - 1 min 12 s
   * - ``snoop_fill``
     - bmc
     - 45
     - pass
     - 4 min 7 s
     - 4 min 8 s
     - 4 min 6 s
   * - ``snoop_held``
     - bmc
     - 51
     - pass
     - 12 min 45 s
     - 13 min 24 s
     - 13 min 21 s
   * - ``reach_responses``
     - cover
     - 16
     - pass
     - 28 s
     - 29 s
     - 33 s
   * - ``reach_order``
     - cover
     - 30
     - pass
     - 1 min 1 s
     - 1 min 0 s
     - 1 min 13 s
   * - ``reach_ownership``
     - cover
     - 30
     - pass
     - 1 min 42 s
     - 1 min 32 s
     - 1 min 34 s
   * - ``reach_snoop``
     - cover
     - 45
     - pass
     - 1 min 59 s
     - 2 min 7 s
     - 2 min 21 s

.. list-table:: First cycle of each covered event
   :header-rows: 1
   :widths: 26 12 62

   * - cover
     - cycle
     - event
   * - ``reach_drain``
     - 3
     - the APB write that starts the drain completes
   * - ``reach_error_response``
     - 12
     - an error response leaves
   * - ``reach_retry_resend``
     - 12
     - a ReadUnique is sent again after a Retry
   * - ``reach_table_full``
     - 14
     - 8 requests are without a response, so ``requests_held`` meets a full
       table
   * - ``reach_pair``
     - 25
     - A and B both performed and answered, which checks
       ``order_same_address``
   * - ``reach_given_write``
     - 23
     - the line goes back with data after A's write, which checks
       ``last_write_given_back``
   * - ``reach_answer_data``
     - 23
     - a snoop releases a held line with SnpRespData
   * - ``reach_writeback``
     - 27
     - a WriteBack of a held line, from the drain
   * - ``reach_snoop_after_grant``
     - 13
     - a Snoop in the cycle after our GrantAck, with the line Filling
   * - ``reach_snoop_busy``
     - 13
     - a Snoop while two or more requests are without a response
   * - ``reach_snoop_data``
     - 21
     - a snoop answered with SnpRespData
   * - ``reach_snoop_deadline``
     - 43
     - the bound of the first Snoop, from cycle 13, falls due

Why each depth covers its property:

- ``responses``: the first response can leave in cycle 12 and the table can
  be full from cycle 14, so the depth checks every response of cycles 12 to
  15 and a full table in its first two cycles. It is the shallowest proof,
  as its environment is the widest.
- ``order``: after the 18-cycle start the first pair completes in cycle 25.
  Depth 30 checks every pair that completes by cycle 29, with snoops and FP
  adds allowed among the requests. A pair that straddles a give-back and
  refetch needs more cycles than that and is not reached.
- ``ownership``: the first give-back with A's write is in cycle 23 and the
  first WriteBack from the drain in cycle 27, and both are checked up to
  cycle 29.
- ``snoop_fill``: the first Snoop can come in cycle 13, with the line
  Filling and requests queued behind the fill. The bound of a Snoop in cycle
  s falls due in cycle s + 30, so depth 45 (cycles 0 to 44) checks the
  Snoops of cycles 13 and 14. These arrive between the Grant and the first
  op. ``reach_snoop`` runs at the same depth, and its
  ``reach_snoop_deadline`` in cycle 43 confirms the count for cycle 13.
- ``snoop_held``: with the 18-cycle start the line is held and its first
  op done. Depth 51 checks the Snoops of cycles 18 to 20, whose bounds fall
  due in cycles 48 to 50, with any requests sent from cycle 18 on. This
  covers a held line that is idle or has new requests in the pipeline or
  waiting when the Snoop arrives. No task of ``make formal`` runs the covers
  in this environment. Run once by hand at depth 51, they gave
  ``reach_snoop_deadline`` in cycle 48, so the first Snoop is in cycle 18 as
  counted.

The checks are live at these depths. With ``SNOOP_BOUND`` set to 10 by hand,
``snoop_fill`` fails ``snoop_answered_in_time`` in cycle 27.

The times are from the CI run of this tree, eight tasks at once on the eight
cores of the machine. The whole target took 527 s. ``snoop_held`` took 526 s
and ``snoop_fill`` 358 s. The other tasks took 19 s to 143 s each. Wall time counts from the start of the task's own sby run
and includes about 20 s of model building. Runs of the two snoop tasks alone,
two at a time on a machine running layouts, took 721 s to 771 s each.

Every task has a time-out of 1,800 s in ``formal/amu.sby`` and must finish
within half of it. The longest, ``snoop_held``, took 526 s in the run above
and up to 771 s under load, which leaves little margin. Its last two steps
take most of that, so a deeper held proof is unlikely to stay within half
its time-out. A time-out
counts from the start of its sby run, which is why each task is a run of its
own. In one sby run of all tasks, a task waiting for a free core uses up its
time-out while it waits, and a loaded machine can then stop a task that
would have passed.

What the proofs leave out
-------------------------

- Snoops that arrive after cycle 14 on a Filling line, or after cycle 20 on
  a held one, and so every state that needs more than one fetched line, more
  than one snoop in progress, a Retry, a writeback or an APB write before the
  snoop. Up to four snoops contend in the unit, and the specification derives
  its bound from that case. The ``snoop_bound`` test measures those cases in
  simulation, and the bound assertion runs in every test.
- Hits and side-chain ops beside a snoop, which take the issue slot from its
  forced op and its release read. They need a second line or a decode error.
  ``hit_run_beside_snoop`` and ``snoop_trackers_beside_hits`` aim at these
  cases in simulation.
- A clean snoop answer held back by a younger SnpRespData. The snoop tasks
  address one line and allow one unanswered Snoop per line, so two snoops are
  never outstanding together at any depth. The ``snoop_answer_order`` test
  aims at this case in simulation.
- Every start other than the fixed one in the tasks that have it, such as a
  first request that misses with an error or is Retried.
- Requests that are never answered and never block the table (a request
  stuck in the unit), past the depth of ``responses``.
- The words 1 to 7 of a line as targets of ops, and more than two lines in
  any task. Evictions by the evictor need seven held lines at these sizes
  and lie past every depth, so give-backs come from snoops and the drain.
- Registers without reset start at zero, so a design that reads an
  uninitialized register is not caught here. The simulations start every
  flop at a random value.
- A reset in the middle of traffic, and a competing requester that writes the
  home's memory between our holds.
- The features one at a time (``FP_EN`` or ``SYNC_EN`` at 0). Those builds
  run the simulation properties.

Simulation
----------

``dv/tb/amu_tb_props.sv`` holds ``amu_tb_props`` and a bind statement that
places it in every ``amu_top`` of the top-level testbench, so the four
properties run in every top-level test of every build. It watches the ports
only, and records every request accepted on a credit with its arrival order
per 16-bit lane and the number of give-backs its line has seen.

.. list-table::
   :header-rows: 1
   :widths: 8 92

   * - no.
     - assertions
   * - 1
     - ``RspHasRequest``, ``ReqIdFree``, ``RspStatusMatchesOp`` and
       ``RspWithinAgeLimit`` (50,000 cycles, waits excepted)
   * - 2
     - ``OrderSameAddress``, for every pair of integer ops to one address
       and size with no other write to their bytes between them
   * - 3
     - ``FetchOnlyFreeLine``, ``GiveBackOnlyHeldLine``,
       ``SnoopAnswerMatchesLine`` and ``GivenDataMatchesWrites`` (every lane
       given back is the granted value or the result of its last write)
   * - 4
     - ``SnoopAnsweredInTime``, 256 cycles plus the cycles without an SRSP
       credit

The simulation home lets a competing requester write a line while we do not
hold it, so a pair is left unchecked when its line was given back between
A's arrival and B's response. Flits sent without a credit, and home messages
the unit must drop, are not tracked, so the protocol-error tests do not trip
the checks. A reset clears the bookkeeping. Each failure prints its case and
fails its assertion. At the end of a test one line gives the number of
responses, pairs, give-backs and snoop answers checked.

We ran every line of the test list for the default and small builds (76
and 40 tests), the random tests of the nofp and nosync builds, and one
random run of the base build, which has no random line of its own, all with
the bind file in the testbench file list. All 119 passed and no property
assertion fired. Together they checked 525,599 responses, 9,358
same-address pairs, 106,324 give-backs and 37,631 snoop answers. The
``snoop_bound`` test measured 16 cycles at the default sizes and 13 at the
small ones, against the bound of 25 that held then. These runs predate the
present bound and the rule by which hits take E1 beside snoops (Tresco-AMU
design notes, Hits beside fills and snoops), and their counts were not
taken again. In the CI run of this tree every top-level test ran with the
properties bound at the 256-cycle bound, and none fired.
After the merge of the area cuts from the main branch the small build was
built again and six of its tests (``random``, ``snoop_bound``,
``evict_hits``, ``snoop_crosses_writeback``, ``drain`` and ``fp_random``)
passed with the properties bound. The other builds were not
run again after that merge.
