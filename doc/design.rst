Tresco-AMU design notes
=======================

Tresco-AMU sits beside one home slice. Requests enter through a credited
ingress FIFO, are decoded and looked up in a 256-entry tag CAM, and take a
request table entry until their response leaves. Requests to one line form a
chain and issue in arrival order into a five-stage execute pipeline that
reads and writes a 16 KB line store. Lines are held Unique, fetched from the
home and given back through the coherent requester. Everything runs on one
533 MHz clock (1.876 ns) with one reset.

What the ports and registers do is given in the Tresco-AMU interface
specification. These notes cover how we build it.

Block diagram
-------------

::

   fab_req ──► amu_ingress ──► amu_line_dir ───────────────────────────┐
   (credits)   (FIFO, decode)  (tag CAM, line states, chains, evictor) │
                    │                 │                                │
                    ▼                 ▼                                ▼
   fab_rsp ◄── amu_req_table ◄──► amu_exec ──► amu_line_store     amu_coh_req ◄──► home port
               (entries, issue,   (E1..E5)     (1R1W, 8 banks,    (fetch slots,    REQ, WB, SRSP out
                responses)           ▲          16-bit lanes)      fill buffers,   GNT, RSP, SNP in
                    ▲                │                             writebacks,
                    │           amu_fp_add                         snoops, drain)
               amu_sync
               (barriers, monitor)
                    ▲
   APB4 ──► amu_regs               amu_power_ctrl ──► one amu_clock_gate per unit

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 18 50 32

   * - unit
     - job
     - state it owns
   * - amu_pkg
     - types, opcodes, status codes, flit structs, default sizes
     - none
   * - amu_ports
     - always-on link-up, credit counters, request and snoop front buffers
     - counters, FIFO head, snoop capture
   * - amu_ingress
     - ingress FIFO behind the head, decode and error classification
     - 7 flits
   * - amu_line_dir
     - tag CAM, line states, chain head and tail per line, free-slot pool,
       pins, evictor
     - 256 line records
   * - amu_req_table
     - 128 entries, free list, payload and result RAMs, chain links, table
       issue, parked waiters, response sender
     - entry records
   * - amu_exec
     - line store read, lane forwarding, integer ALU, fill merge, line store
       write, monitor notify
     - pipeline registers
   * - amu_fp_add
     - three-stage FP32 and BF16 adder, round to nearest even
     - pipeline registers
   * - amu_line_store
     - 256 x 512 RAM as 8 word banks of 256 x 64 with 16-bit lane masks
     - line data
   * - amu_coh_req
     - home port, fetch slots, fill buffers, retry backoff, writebacks,
       snoop handling, drain
     - fetch slots, writeback ids, snoop queue
   * - amu_sync
     - 64 barriers and the 32-key wait monitor
     - barrier and key records
   * - amu_power_ctrl
     - quiet counters, clock enable per unit, wake
     - counters
   * - amu_apb_port
     - always-on APB transfer control, read data and PSLVERR registers
     - read data
   * - amu_regs
     - APB4 registers, error capture, interrupt
     - configuration, error state
   * - wrappers
     - amu_ram_1r1w, amu_clock_gate, amu_reset_sync
     - none

Every size is a parameter of amu_top, so proofs and models can run small.
FP_EN and SYNC_EN remove amu_fp_add and amu_sync. Their opcodes are then
answered ERR_UNSUPPORTED by the ingress decode.

Issue and pipeline
------------------

A request that hits a held line with an empty chain issues straight from I2
without touching the payload RAM, and so does a barrier op or decode error
that finds the side chain empty. This fast path sets the hit latency. Every
other request appends to its line's chain and issues from the table in two
stages. P1 picks a line from the registered pick bits (fills and snooped
lines first, then round robin) and registers the line's head entry with the
pick, so P2 starts its table read from a flop. P2 drives the issue and
advances the head.

Two things can claim E1 when a fast-path op reaches I2: the op in P2, of any
kind, and the snoop hold (Snoop answer order). A line op on the fast path
takes E1 from either claim. P2 then keeps its op and P1 makes no pick, and
the op tries again in the next cycle. We hold the op in P2 instead of
dropping it, because a dropped op goes back behind the round robin, where
every one of its picks could meet a hit. One counter, ``yield_run_q``,
counts the cycles in a row in which a line op took E1 from a claim. At 7
(``HIT_YIELDS``) the claim is firm: the op in I2 appends to its chain, and
the claim takes the cycle. Any cycle without such a yield clears the count.
So every hit of a run of up to 7 hits on consecutive cycles answers in 6
cycles, whatever waits, and the 8th and later hit of a longer run may not.

A barrier op or a decode error on the fast path takes E1 from the op in P2
only as the first yield of a run, and it is not counted. Two of them ahead of
a run of hits therefore leave the hits their 7 yields, and a run of yields
is at most 8 cycles long. Such an op reads no line, so it passes the snoop
hold freely.

When the hold and the op in P2 both claim a cycle that no fast-path op
takes, the hold wins it, unless it has already kept this same P2 op in such
a cycle (``p2_turn_q``). The op then issues in spite of the hold, and its
read makes the snoop raise the hold again. Without the turn, release reads
of snoop trackers that are used again and again could take every cycle that
hits leave and keep the op in P2, and the pick behind it, waiting without
bound. An op in P2 therefore gives way for at most 8 + 1 + 8 = 17 cycles
and issues in the next.

The yield decision reads flops and reductions of flops only, never the P2
head read or its FP hazard, so P2's decision does not feed I2's.

The line records take every event in the cycle it happens, so I2, the snoop
lookup, the evictor and the Grant and WbAck logic read them current. The pick
bits (ready, fill-ready and snoop-first, one of each per line) are loaded at
the end of each cycle from the records of that cycle, so they lag the records
by one cycle and no event decided in a cycle reaches them in that cycle. Two
events that come from registers load their line's bits at once: a Grant sets
fill-ready, and a snoop in its classify cycle sets snoop-first when its line
has nothing in flight and no op in P2 or I2. The fill head and the forced op
are therefore picked in the cycle they were before the bits lagged, and the
snoop bound is unchanged.

Because the pick may see a line one cycle late, P2 checks the picked line's
record again. Under a yield, or under the snoop hold without its turn, P2
keeps its op and issues nothing. Otherwise it issues only when the chain is not empty, the line may
issue (held or failed and not closed, or closed with its forced op or fill
head waiting) and no FP add overlaps the op. Else it drops the op, which
stays at the head of its chain. The fill head and the forced op pass a
close, and the release waits for them.

- A line picked in the cycle its P2 op issues takes the entry after that op
  through a bypass. After a drop the next
  P2 op is the line's head, which is the dropped op, so it is picked again
  first.
- A line whose P2 op is its last entry, its fill head or its forced op is
  masked in the pick of that cycle and in the bits loaded at its end. These
  are the two cycles in which the pick bits cannot yet show the pop, so no
  pick is spent on a line with nothing left to issue, and the bypass never
  meets an append to a chain that has just emptied.
- Snooped lines are picked in batches. The snoop-first bits keep the lines
  of the current batch, lowest slot first, until every one of them has been
  picked or can no longer issue, and only then take the snooped lines that
  waited meanwhile. A line of a low slot snooped again and again therefore
  cannot hold back one of a higher slot.
- After three picks in a row of snooped or filling lines while another line
  is ready, the round robin takes the next pick. Beside runs of hits the
  table gets one cycle in 8 or 9, and a steady supply of snoops and refetch
  fills would otherwise keep every other line waiting
  (``snoop_trackers_beside_hits``).
- Picks dropped in P2 are counted in simulation
  (``u_line_dir.u_line_chain.p2_drop_count_q``). ``cold_line_stream``
  reports the count.

The ready and pick logic is in amu_issue_pick. The chains, the side chain, P2
and the shadow of E1 to E5 are in amu_line_chain. The tags are in
amu_tag_cam, and the intake, line states, counters, allocation and fetch stay
in amu_line_dir. The pick's four searches, its round-robin update and the
free-slot search are instances of amu_lowest_one, a tree of any-bits with a
top-down enable.

Decode errors and barrier ops share a side chain. A side-chain op takes the
fast path only when that chain is empty, so barrier ops reach the sync engine
in arrival order. Barrier ops ignore their data, so the ingress puts the
barrier number (and a flag for an address of 64 or more) in the operand,
which reaches E2 through the issue or the payload RAM like any operand.

.. list-table:: Timing of a hit on the fast path
   :header-rows: 1
   :widths: 8 10 18 64

   * - cycle
     - stage
     - unit
     - work
   * - 0
     - port
     - ingress
     - flit valid on fab_req, captured in the head register (the FIFO is
       bypassed when empty)
   * - 1
     - I1
     - ingress, line_dir
     - decode from the head register, CAM search of 256 tags, compare with
       the allocation now in I2, pin the line
   * - 2
     - I2
     - line_dir, req_table
     - re-read the line record, allocate the entry, fast-path issue, append
       or start a fetch
   * - 3
     - E1
     - exec
     - read one word bank, payload RAM read for a table-issued op
   * - 4
     - E2
     - exec
     - RAM data and payload arrive, lane forwarding, integer ALU, FP stage 1
   * - 5
     - E3
     - exec, req_table
     - completion with the old value, response flit registered, FP stage 2
   * - 6
     - port / E4
     - req_table, exec
     - fab_rsp valid, FP stage 3
   * - 7
     - E5
     - exec
     - line store write of the op's own lanes (a fill writes all 512 bits),
       line event to the directory
   * - 8
     - retire
     - exec
     - retire register holds the E5 write for the op now in E2

Pipeline rules:

- Every op answers from E3 with its old value and writes in E5, so there is
  one write and one completion per cycle and no write-port rule at issue.
- The RAM returns old data when read and written at one address in the same
  cycle. Forwarding is per 16-bit lane from E3, E4, E5 and the retire
  register, youngest first. A 64-bit op may take its four lanes from four
  places.
- The integer ALU is a single-cycle loop through the forwarding mux (64-bit
  add or compare, select, forward), the critical path of the block.
- An FP add's sum exists only at the end of E4, and it is forwarded from E5
  and the retire register like any result. So no op may issue onto a lane of
  an FP add issued 1 or 2 cycles before it. P2 drops such an op and its line
  stays ready, the fast path appends it to its chain instead, and the pick
  passes over a line whose FP add issued in the last cycle while another line
  is ready. FP adds to one lane run one per three cycles, and other lanes,
  words and lines are not held (``fp_hold_other_line``).
- A fill travels with the head op of its line. That op takes its word from
  the fill buffer and no forward, and in E5 writes all 512 bits whatever it
  did. No other op of the line issues before that write.
- The read port serves the op read in E1 first, then a snoop release read,
  then a victim read. A snoop read therefore waits only for op reads, and
  the snoop hold bounds that wait (Snoop answer order).
- A wait parks, and a write notifies the monitor, at the same stage and in
  program order, so a write right behind a wait always wakes it.
- Nothing in the pipeline waits for a response credit. Completions go to the
  result RAM and the done queue.
- The I1 compare with I2 keeps two back-to-back misses to one line from
  taking two slots. A line matched in I1 or I2 is pinned, and I2 re-reads the
  record because a fill, snoop or eviction may change it in between.
- Head and tail of a chain are updated in one place. An append that meets the
  issue of the last entry makes the new entry the head.
- The link of a new entry behind its chain's tail is decided from flops. A
  request in I2 whose chain is not empty always appends, because the fast
  path needs an empty chain and only a miss stalls. The fast-path decision,
  which the snoop hold reaches late in the cycle, therefore stays off the
  request table's next pointers.
- E5 drives a write enable per bank, decoded from its word and fill flag, as
  well as the lane enables. Before placement each lane enable drives the 32
  mask pins of its bank's two macros and settles late, so the macros' write
  enables do not wait for it.

Hits beside fills and snoops
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A hit to a held line with nothing else outstanding answers in 6 cycles also
while a fill, a snoop or side-chain ops are under way on other lines, or on
the line of the op in P2, as long as it is one of the first 7 hits of a run
on consecutive cycles. These rules give this:

- Every claim on E1 gives way to a hit for up to 7 cycles in a row: the op
  in P2 whatever it is (table op, fill head, forced op, side-chain op) and
  the snoop hold. A hit that takes E1 in the hold reads in the next cycle,
  so the snoop raises the hold again until a hold cycle passes without such
  an op (``SnoopHoldAgain``).
- The tag CAM has a second search port, which serves the snoop lookup. The
  snoop key comes from the snoop capture register and the request key from
  the head register, so neither compare has a key mux. I1 waits in a snoop's
  lookup cycle only when its request is a line op to the snooped line. The
  evictor compares its candidate's tag with both keys.
- The classify forces the head of a held line with ops waiting when no op
  of the line is in flight and none issues in the classify cycle. It judges
  this from the op that does issue, P2's or I2's, not from P2's slot. An op
  of the line that stays in P2 in the classify cycle, because it gave way
  to a hit or the snoop hold stopped issue, is therefore forced. P2 keeps
  it, as it is the head of its chain. The answer still takes P2's op as one
  that may issue, so the snoop waits for it in the drain.

A request to the snooped line waits a cycle in I1, so I2 never holds a
request of the snooped line in the classify cycle, and I2's re-read sees the
close. A request to another line can be in I2 in the classify cycle. The
classify compares slots, so that request does not touch it, and a miss it
allocates cannot be the snooped line. A barrier op or a decode error does
not wait, because it has no line (a barrier op carries its barrier number in
``addr``).

The same-line compare is made a cycle ahead, in amu_ports, so that no 42-bit
compare reaches ``dec_ready_o``, which loads the ingress head register. In
the capture cycle the snoop line is compared with the head register and with
the value the head takes if it is freed (the oldest FIFO entry, or the port
flit when the FIFO is empty). In the lookup cycle the registered pop selects
between the two results. The port flit's compare runs from a chip input into
a flop, which the 20 % input delay of the SDC leaves ample time for.

.. list-table:: Hit timing beside a fill or a snoop, port to response, worst cycles
   :header-rows: 1
   :widths: 76 24

   * - case
     - cycles
   * - a hit to a held line on the port from 4 cycles before C's Grant to 4
       after, 1 to 4 ops waiting on C, 8 lines held (``hit_beside_fill``)
     - 6
   * - every hit of a run of 12 hits on consecutive cycles, the run starting
       from 14 cycles before C's Grant to 3 after (``hit_run_beside_fill``)
     - 11
   * - a hit to a held line on the port from 3 cycles before a Snoop of
       another held line to 8 after, 8 lines held (``hit_beside_snoop``)
     - 6
   * - a single hit from 3 cycles before a Snoop to 8 after, while 12 FP
       adds or ADDs issue from the table on another held line or on the
       snooped line (``hit_beside_snoop_table``, ``hit_beside_snooped_table``)
     - 6
   * - single hits and pairs on consecutive cycles from 3 cycles before a
       Snoop of a dirty line to 8 after, the Snoop from C's Grant to 25 after,
       while 12 ADDs of C issue one per cycle, so the release read meets the
       hold (``hit_beside_snoop_hold``)
     - 6
   * - pairs of hits beside a Snoop of C itself after its GrantAck
       (``hit_pair_beside_snoop``, ``hit_pair_beside_snooped``)
     - 6
   * - a hit behind two barrier waits (default build) or two decode errors
       (base build) beside a Snoop (``hit_behind_side_ops``)
     - 6
   * - every hit of runs of 2 to 7 hits on consecutive cycles from 3 cycles
       before a Snoop to 8 after, beside each of the three cases above
       (``hit_run_beside_snoop``)
     - 6

The tests run on the default and the base build, with response credits
always held. The 8th and later hit of a run of more than 7 meets a claim
that is firm, joins its own chain and answers later (``hit_run_beside_fill``
and the list below).

The other rules still hold:

- Table ops. An op in P2 gives way for at most 17 cycles (7 yields, one
  cycle lost to the hold, 7 more yields, with a side-chain op ahead of
  each run) and then issues. P1 is held while it yields, so during a run
  the table issues about one op in 8 cycles, and a fill head can keep its
  fill buffer and GNT credit for much longer than that. A run takes every
  request cycle, so no miss arrives during it, and a Grant that finds
  every buffer busy waits at the home. The cold-line stream has no hits
  and does not yield.
- Snoops. A snooped line is still picked first, in its batch, and its
  forced op issues before the release. Its forced op and its release read
  wait for cycles that hits leave, so the snoop bound is now set by the
  hits (Budgets).
- Fills. The fill head still issues ahead of every other op of its line,
  passes a close and writes all 512 bits in E5. Only its issue cycle moves.
- Drain. The drain stops request credits, so a run ends within 8 requests,
  and the drain waits only for chains to empty.
- One op per cycle to one line. A stream to one line meets no hit, so its
  issue is unchanged.

The second search port costs 29,031 cells and 3,053 um2 in amu_tag_cam
(``make synth`` of amu_line_dir alone, slow corner, before placement), about
14 % of the line directory. Each tag flop drives two compares. The yield
counter, the turn and the batch add a 3-bit counter, two flags, 256 batch
terms in the pick and no search. The same-line compare takes three compares
of 42 bits in amu_ports. The full-size figures are in Tresco-AMU results,
section Synthesis.

The design misses 6 cycles for the 8th and later hit of a run of more than
7 hits on consecutive cycles while a claim waits. The hit that meets the
claim firm joins its own chain, and its op then waits behind the same run.
In the 12-hit run of ``hit_run_beside_fill``, when C's fill head reaches P2
within the first 5 hits, the hit that meets it after its seventh yield
answers in 9 to 11 cycles. Eight request credits carry a request in every
cycle without end (Tresco-AMU interface specification, Flow control), so a
pipeline that issues one op per cycle cannot serve every hit of such a run
in 6 cycles and still issue the table op.

A limit of 15 yields passed the whole 12-hit run in a trial and left one hit
in 18 of a long run at up to 24 cycles. It also held table ops back under
barrier traffic long enough that ``barrier_setup_held`` missed its wake
allowance by a cycle, and each yield of a snoop's claims lengthens the snoop
bound, so the limit stays at 7.

We rejected these alternatives:

- A second issue into E1 for a table op beside a hit. Two ops in E1 need two
  bank reads, two E5 writes and two completions, and the ALU loop, which is
  the critical path, would take a second set of forwarding sources. A fill
  head writes all 8 banks, so it could never pair with a hit.
- Keeping a snoop's claims firm after one yield, which held the snoop bound
  at 30 cycles. The second hit beside a snoop, and a hit in the hold cycle,
  then answered in 9 cycles.
- Issuing firm ops only in cycles with no hit in I2. Hits can arrive in every
  cycle, so such an op could wait without bound.
- Holding a hit in I2 until a firm op has issued. I1 stalls behind it, and
  every later hit of the run slips a cycle.

Line states
-----------

.. list-table::
   :header-rows: 1
   :widths: 18 48 34

   * - state
     - meaning
     - leaves to
   * - Invalid
     - free slot
     - Fetching on a miss
   * - Fetching
     - ReadUnique outstanding, in backoff, or waiting for a fetch slot
     - Filling on Grant, Invalid on Grant with error
   * - Filling
     - Grant taken and GrantAck sent, data in the fill buffer or the
       pipeline
     - UniqueClean or UniqueDirty at the head op's E5 write
   * - UniqueClean
     - held, data in the line store, same as memory
     - UniqueDirty on a write, Evicting when picked
   * - UniqueDirty
     - held, data in the line store, newer than memory
     - Evicting when picked
   * - Evicting
     - WriteBack or Evict queued or sent, data kept until WbAck
     - Invalid on WbAck, or Fetching when its chain is not empty

Beside the state each record has a pin (matched in I1 or I2), a closed flag
(set by a snoop lookup), a forced flag, a fill-sent flag, a use bit for the
clock sweep, the chain head and tail and a monitor key flag. Ops in flight
are not counted per line. The shadow of E1 to E5 keeps their slots, and the
few readers that need them compare slots.

- A line may issue when it is Filling with its fill not yet issued, or held
  with data in the store, its chain is not empty and no snoop has closed it
  (a closed line only issues the one op the snoop lets through).
- A line is written only while Filling, UniqueClean or UniqueDirty.
- The evictor starts at most one eviction per cycle while Invalid plus
  Evicting lines are fewer than EVICT_LOW_WATER and a writeback id will be
  free for it. It picks by clock sweep a UniqueClean or UniqueDirty line that
  is not pinned, not closed, with an empty chain, no op in flight and no
  monitor key. The line is Evicting from the cycle it is picked, and the
  coherent requester sees the eviction one cycle later. During a drain the
  low water mark is ignored.
- A miss that finds no Invalid slot waits in I2 for the next WbAck.
- A request that hits an Evicting line chains on it, and the WbAck turns the
  slot into a fetch of the same line.
- The tags are held in flops for the CAM. Two copies in RAM serve the reads
  by slot. The evictor reads its candidate's tag when the sweep picks it, and
  every WbAck reads its line's tag a cycle ahead of the refetch. A tag is only
  written when an Invalid slot is allocated, so neither copy is ever stale.
- Only the fill head needs its fill buffer number, so each of the 8 buffers
  keeps the slot it was granted to until its head issues, and P2 finds the
  buffer by comparing slots.

The evictor runs in three cycles:

- Sweep. A window of 8 lines is searched for a candidate, which is held with
  its tag read from the tag copy. A line with its use bit set is passed over
  once and the bit is cleared.
- Check. The held candidate is checked again against the records of this
  cycle, the ops in E1 to E5, the request or snoop in I1 and the slot pinned
  by a snoop in classify. If it passes, the line turns Evicting at the end of
  the cycle, the counts move and the request is loaded into a register.
- Send. The register drives the eviction to the coherent requester.

The register sits after the check, so every rule of the evictor is decided in
the cycle the line record changes, from that cycle's records. Nothing can
take the line between the check and the send, because an Evicting line is
not open for issue, and its chain was empty and not pinned in I2 at the check,
so no op of it waits or is in flight. The pick bits loaded in the check cycle
come from that empty chain. A request that hits the line in the send cycle
chains on it as on any Evicting line. A snoop that looks it up finds it
Evicting and answers at once, from the Evicting-with-WriteBack flag and the
data that stays in the store until WbAck. No monitor key can be set, since
that needs an op of the line. The low-water count takes the line from the
check cycle, as before. The extra cycle therefore only delays the WriteBack
or Evict on the home port.

The register keeps the snoop pin, the candidate check and the record reads
off the writeback queue, whose counters missed the 94 ps setup margin by
about 70 ps. Because a taken line must be accepted, the writeback counts its
free ids and tells the evictor it is ready only when an id is left over after
the request now arriving (two free, or one free and nothing arriving). Two
evictions in a row still go out on consecutive cycles while ids are free. The
request in the register counts as directory work, so both units stay clocked
for it, and the idle and drain status see it as a busy line. The request
carries the tag read at the sweep. The line is held at the check and Evicting
at the send, so no allocation can rewrite that tag in between.

Counts over all lines are counters moved by the events, never sums over the
records:

- Invalid plus Evicting slots, for the evictor's low-water mark. A snoop
  release is decided late in its cycle, so it counts its slot as free at once
  and takes it back a cycle later if a chain left on it made the slot fetch
  again. The count can run one high for a cycle, which can only delay an
  eviction.
- Held lines (UniqueClean and UniqueDirty), for the drain. The idle status
  and the clock gate's work term use the directory's busy bit instead, which
  is registered from the Fetching, Filling and Evicting states.

Line directory area
~~~~~~~~~~~~~~~~~~~

The figures below come from synthesizing the line directory alone from the
same config and SDC (``make synth DESIGN_NAME=amu_line_dir
DESIGN_NICKNAME=amu_line_dir VERILOG_TOP_PARAMS="FP_EN 1"``), before and
after the issue stage change. Each module is mapped on its own, so the
figures are per structure. Before the change the tags and the line records
were one module. Area includes the RAM macros of the tag copies.

.. list-table::
   :header-rows: 1
   :widths: 24 20 10 10 10 10

   * - structure
     - module
     - cells before
     - cells after
     - um2 before
     - um2 after
   * - tag CAM
     - amu_tag_cam
     - 94,548 (both)
     - 68,338
     - 12,789 (both)
     - 9,266
   * - line records, intake, counters
     - amu_line_dir
     -
     - 31,719
     -
     - 3,516
   * - chains and P2
     - amu_line_chain
     - 39,309
     - 32,842
     - 5,071
     - 4,441
   * - ready and pick
     - amu_issue_pick
     - 17,886
     - 16,785
     - 1,670
     - 1,823
   * - evictor
     - amu_evictor and its tag RAM
     - 2,581
     - 3,318
     - 812
     - 876
   * - snoop trackers
     - amu_snoop
     - 15,607
     - 17,345
     - 1,545
     - 1,703
   * - refetch tag RAM
     - amu_ram_1r1w
     - 149
     - 149
     - 563
     - 563
   * - total
     -
     - 170,080
     - 170,496
     - 22,450
     - 22,188

In the full-size ``make synth`` the line directory is 172,549 cells and
meets the clock at the slow corner before placement, worst setup slack
+309.6 ps on 19,709 endpoints.

What was cut:

- The fill buffer number per line (256 x 3 flops and a 256-way read in P2)
  is gone. Only the fill head needs it, so each of the 8 buffers keeps its
  slot and P2 compares slots.
- The five per-line decoders of the ops in E1 to E5 are gone. The evictor
  compares the slots of its window and its candidate, and the failed-line
  cleanup compares the E5 slot with E1 to E4.
- The pin, close and force of a snoop share one decoder, and the tags are
  written through the allocation decoder of the records.
- The free-slot search and the pick searches are trees instead of prefix
  networks, and the round robin needs two searches instead of four, because
  at most one line is deferred behind an FP add.
- The pick bits (768 flops) moved from the chains into the pick module.

The cells hardly moved and the area fell by about 1 %. The tag CAM is most
of the unit. Its 256 tags of 42 bits are flops with a write enable and a
compare each, and mapped alone it takes about six cells per bit, because the
area script prefers NAND and NOR pairs to XOR cells. The architecture keeps
it fully associative in flops. The chains keep a head and a tail per line,
which the pick, P2 and I2 read for different lines in the same cycle, so
they stay in flops with a read multiplexer each. The snoop trackers gained a
chain-bit read per tracker, which keeps the release off the late slot select.

Coherent requester
------------------

- A fetch takes a fetch slot and sends ReadUnique in the same cycle. The slot
  is freed in the cycle its Grant arrives. Lines waiting for a slot are served
  in order. A miss in I2 drives its slot and line on the fetch port whether it
  allocates or not, so only the valid bit waits for the allocation decision
  and the fetch queue's snoop compare starts from flops.
- Grant data goes to one of FILL_BUFS fill buffers (8 by default, one GNT
  credit each), and GrantAck goes out on SRSP. The buffer is freed at the head op's E5 write.
- Retry puts the slot in backoff for RETRY_BACKOFF cycles, then ReadUnique
  goes out again with the same id.
- An eviction takes one of 40 writeback ids in the cycle it reaches the
  coherent requester. A WriteBack goes out after its victim read, and an
  Evict needs none. WbAck frees the id and the line slot.
- A snoop looks up the CAM through its own search port and closes its line. The release
  waits for every op issued up to the close, reads the line if dirty, answers
  and invalidates. A Filling line whose head op has not issued issues it with
  the fill first. A held line with ops waiting and none in flight lets its
  oldest op issue first. Snooped lines are picked ahead of other lines,
  except for the round robin's turn, and hits may take E1 first (Hits beside
  fills and snoops).
- The line is given up in the cycle after its SnpResp is taken, or after its
  read for SnpRespData. The tracker is then in its SENT phase, and the line
  record write is decoded from that phase register, so the answer selection
  never reaches the line states. A SnpResp that gives up its line is not
  taken in a cycle in which a line read is granted, so only one line is
  given up per cycle.
- The tracker in SENT decides from the line's chain whether the line is
  fetched again. That line is closed, so none of its ops issues and the fast
  path never takes a request for it. Its chain after the cycle is therefore
  the chain now or a request in I2 pinning the line, both read from flops,
  and the fast-path decision stays out of the tracker phases.
- The drain stops request credits, wakes every monitor key, answers waits
  that would park with NOT_PARKED, evicts every line once its chain is done,
  and reports done when the ingress holds all 8 credits with an empty FIFO,
  no entry or line is in use and every REQ, WB and SRSP credit is back.
- The peers' receive entries are not known to the unit. Each outbound credit
  counter keeps the largest count it has held since link-up and takes that
  as the peer's full count. The initial grant makes this exact unless we
  spend a credit of a channel before its grant is complete and the channel
  never fills up again before the drain.

Snoop answer order
~~~~~~~~~~~~~~~~~~

The trackers keep their ready answers in age order in ``older_q``. An answer
that becomes ready is younger than every answer already waiting, and answers
that become ready in one cycle are ordered by tracker index. Each cycle the
pick takes the oldest ready answer that can go. A SnpResp needs an SRSP
credit and the flit register, which the flight of a granted read takes in
the cycle after the grant. A SnpResp that gives up its line also needs a
cycle with no snoop read grant. A SnpRespData needs a credit and a free read
register, and it loads its line read when picked.

Two other users share these resources, and neither delays an answer:

- Victim reads of the writeback take the read port only in cycles in which
  no snoop read is loaded and E1 needs no read. A snoop read is refused only
  by op reads. A victim read gives up no line and its data never reaches
  the SRSP flit register, so it does not hold back a SnpResp either.
- A GrantAck is loaded into the SRSP flit register only in a cycle in which
  no answer is picked and no snoop read is in flight. It never takes a cycle
  in which an answer can go. It does spend an SRSP credit, and a cycle left
  without a credit is added to the bound by the specification.

A SnpRespData is not picked while an older SnpResp is ready. This holds for
every SnpResp, whether or not it gives up its line. Without the rule a
younger SnpRespData could load its read in the grant cycle of the read ahead
of it, and its own grant would hold the SnpResp back again. Back-to-back
grants also keep the flit register busy, so a SnpResp that keeps its line
could be held back the same way.

"Older" is the order the pick already uses, so an answer becoming ready now
is younger than one in the ANSWER phase. In the trackers this is one more
term in ``eligible`` of a SnpRespData, which is cleared when another tracker
has ``ready`` set and ``ready_data`` clear and is older by that order. The
read port, the hold and the release are unchanged. A SnpRespData held back
by the rule loads its read late and so sets the issue hold at once, which
costs one issue cycle. The term reads only the ready state and the order,
not this cycle's read grant, so it adds no path from the read port to the
pick. The assertion ``SnoopDataBehindResp`` checks the rule.

With the rule in place only answers ahead of ours can delay it. An answer is
ahead of ours when it is older or was picked before ours became ready. A line
read pending or granted while a SnpResp waits always belongs to an answer
ahead of it, and SnpRespData answers load their reads in age order. The pick
never takes a younger answer in a cycle in which ours can go. A younger
SnpResp taken while ours cannot go needs no read and leaves the flit register
free for the next cycle, but it does spend an SRSP credit. The Tresco-AMU
interface specification (Snoops) adds every cycle without a credit to the
bound, so the figures below count cycles with a credit. Four trackers give
at most three answers ahead, because a tracker that answers and takes a new
snoop becomes ready after ours.

A SnpResp is held back only in a cycle in which an answer ahead is picked, a
read of an answer ahead is granted, or such a read is in flight. A
SnpRespData ahead therefore costs it at most 3 cycles (pick, grant and
flight), and a SnpResp ahead 1. Cycles in which a read ahead is refused the
port cost nothing, because the SnpResp can go in them.

A SnpRespData alone is on SRSP 7 cycles after it is ready when no hit takes
E1: picked at once, the read refused for up to 4 cycles, granted, then 2
cycles to the port. A read that is loaded 3 or more cycles after its answer
became ready sets the issue hold at once. Hits can then take the hold for up
to 8 cycles in a row (a side-chain op and 7 hits), the op in P2 can take one
cycle on its turn, and hits can take 8 more. The read is refused at most
5 + 2 x 7 = 19 cycles in all (``SnoopReadWait``), and a hold that passes with
no reading op in E1 is followed by the grant (``SnoopHeldReadGranted``).
Without hits our read is granted by the latest of:

- 5 cycles after our answer is ready
- 2 cycles after the grant of the last read ahead, since our read then
  loads in that grant cycle
- 3 cycles after the pick of the last SnpResp ahead, since our read then
  loads in the next cycle

The second term gives 2 cycles per SnpRespData ahead. The third is largest
when the SnpResp has the two other answers ahead of it, at most 3 x 2 + 3 = 9
cycles after our answer is ready, which is within the second term's
5 + 2 x 3 = 11 for three answers ahead.

.. list-table:: Ready to SRSP without hits, cycles with an SRSP credit
   :header-rows: 1
   :widths: 22 20 34 24

   * - answer
     - alone
     - added by each answer ahead
     - three answers ahead
   * - SnpRespData
     - 7
     - 2
     - 13
   * - SnpResp
     - 1
     - 3 for a SnpRespData, 1 for a SnpResp
     - 10

The Budgets table takes these figures, and the cycles that hits take, into
the snoop bound.

Coherent requester area
-----------------------

Most of the requester is storage that is written whole and read by one
event at a time, so we build it that way:

- Each fill buffer entry takes a whole line from one Grant beat. The 8
  entries run on their own amu_clock_gate, opened by the beat, instead of
  having 512 enable muxes each.
- The E2 word read and the E5 line read of the fill buffers are one-hot
  AND-OR selects, which map to AO222 cells. The binary index muxes they
  replace were nearly three times larger.
- A fetch slot record (line slot and line address) is written when the slot
  is taken and runs on its own clock gate. So do the line slot of each
  writeback id and each GrantAck queue entry.
- The resend reads its line address with the one-hot first-due vector, and
  the WbAck reads its line slot with the one-hot id decode. A clean Evict and
  victim data never load the WB flit in one cycle, so they share one id
  decoder.
- The eviction queue (40 entries of 57 bits) sits in amu_coh_ram_fifo on one
  fakeregfile_128x64 macro. It would fit the 4,096-bit flop array, but 40
  entries in flops cost more than the macro, so the FIFO is forced onto a
  macro (FORCE_MACRO). An entry on its way from the RAM to the head holds
  back the evictions behind it, which keeps them in order.
- The WB and SRSP flits are valid for one cycle after they are loaded, so
  their 512 data bits have no enable. The data is zero unless a victim line
  arrives, as the interface requires for GrantAck and SnpResp.

No cycle was added between slot allocation, ReadUnique, Grant and slot
release. The 32 fetch slots, 8 fill buffers and 40 writeback ids are kept.

The figures below are cells of amu_coh_req synthesized alone at full size
with syn/config.mk and syn/constraints.sdc
(``make synth DESIGN_NAME=amu_coh_req DESIGN_NICKNAME=amu_coh_req``), before
and after these changes. The flow's own report gives the module totals.
Inside a module, a gate is counted with the flops or output port that its
output reaches, and with control when it reaches more than one structure.

.. list-table:: Coherent requester cells by structure
   :header-rows: 1

   * - structure
     - before
     - after
   * - fetch slot records
     - 5,286
     - 1,649
   * - retry backoff counters
     - 2,536
     - 2,543
   * - fetch slot control (allocation, resend, snoop holds, Grant lookup,
       snoop query)
     - 8,977
     - 6,973
   * - fetch queue (2 macros)
     - 980
     - 1,000
   * - fill buffer data
     - 13,717
     - 4,113
   * - fill buffer reads
     - 14,623
     - 5,580
   * - eviction queue
     - 12,046
     - 820 (1 macro)
   * - writeback ids and WbAck
     - 2,781
     - 1,706
   * - GrantAck queue
     - 1,304
     - 876
   * - flit registers (REQ, WB, SRSP)
     - 3,799
     - 3,158
   * - Grant event and other control
     - 2,209
     - 448
   * - total
     - 68,258
     - 28,866

The flops of the requester fall from 10,857 to 8,695 (``scripts/flop_count.py``),
because the eviction queue left the flops. Its worst setup slack alone at the
slow corner before placement went from 345.8 ps to 453.6 ps. The total before
is within 0.4 % of the 68,513 cells that ``make synth`` gives for
``u_coh_req`` in the whole design. We have not run the full ``make synth``
after these changes.

What is left is mostly the 4,096 flops of the fill buffers and their reads,
which must stay in flops because exec reads them in the same cycle as it
gives the index. The retry backoff keeps one 12-bit counter per slot.

The snoop trackers (amu_snoop, counted in the line directory) are 15,564
cells synthesized alone the same way, nearly all of them in each tracker's
reads of the 256 line records. They are not cut yet. The snoop queue is one
capture register in amu_ports.

FP adder
--------

amu_fp_add adds FP32 and BF16 in one datapath, because a BF16 value is the
upper half of an FP32 value. Only the rounding point differs, so a BF16 sum
is rounded once, at bit 16 of the FP32 fraction.

- Stage 1 (E2, after the forwarding mux): unpack, NaN and infinity flags, both
  exponent differences, swap.
- Stage 2 (E3): a far path with the alignment shift (guard, round and sticky)
  and a 27-bit add or subtract, and a near path for an effective subtract with
  exponents at most 1 apart, which forms both differences and keeps the
  positive one.
- Stage 3 (E4): far path normalize by one bit and round, near path leading
  zero count and normalize with no rounding, then the special cases. The
  rounding increment runs across exponent and fraction together, so it also
  gives subnormal to normal and overflow to infinity.

exec copies the sum across the word (``{2{sum32}}`` or ``{4{sum16}}``) as it
moves from E4 to E5, so the write of the op's own lanes and the forwarding
from E5 see it. An FP add always writes.

Synchronization engine
----------------------

amu_sync holds amu_barrier and amu_wait_monitor. Barrier ops and the compare
of an address wait reach it in E2 as an ``amu_sync_op_t`` and get their
answer in the same cycle. Parks and line writes reach the monitor in E3 as an
``amu_mon_evt_t``, in program order, so a write right behind a wait always
wakes it and a write ahead of it is seen by its compare through forwarding.

- amu_barrier keeps ``BARRIERS`` records in flops and closes each op's
  read-modify-write in E2, so arrivals to one barrier run at one per cycle.
  The records have two write ports, one for the op in E2 and one for the
  held setup.
- Barrier ops are counted as amu_ports takes them in (``req_taken_o``), from
  a register in amu_top, so the count runs one cycle behind the port and the
  engine's clock gate can follow it. A flit dropped for want of a credit is
  never counted. With the engine built a barrier op has no decode error, so
  every counted op passes E2. A second counter drops as ops pass E2, and the
  difference is the number of barrier ops in flight.
- A BAR_CONFIG or BAR_GEN write is taken in its first access cycle, together
  with the number of barrier ops in flight after that cycle's E2. The count
  drops with every later barrier op in E2, and the setup is applied in the
  cycle its last earlier op passes E2, after that op. amu_regs holds PREADY
  low (``hold_o``) from the first access cycle until the barrier unit clears
  ``setup_held_o``, so the APB bus itself keeps a second setup out. A setup
  write therefore takes at least two wait states.
- Register reads come straight from the records, since nothing is pending
  once a setup write has completed.
- Barrier completions and setups set a pending wake per barrier, sent one per
  cycle round robin.
- The monitor has ``min(MONITOR_KEYS, LINES/2)`` keys. A park joins the key of its word
  or barrier, or takes the lowest free key. Whether a wait can park is decided
  in E2 and counts the park now in E3. The quota counts waits from their park
  until their wake is queued.
- A write, the release of the key's line to a snoop, a barrier wake and the
  drain mark a key woken. A walker takes woken keys round robin, frees the
  key as it takes its list, and queues one waiter per cycle.
- Waiters are request table entries linked per key through the chain next
  pointers, last in first out. A parked wait's WOKEN response is written to
  the result RAM when it parks, so a wake only pushes its entry into the done
  queue through a second push port and never needs the RAM's write port.
- Lines with a key are reported to the directory (``keyed_i``) and are never
  evicted.
- The keyed-line vector is kept by its changes. A new address key sets its
  line, and a freed one clears it unless another key still names the line,
  which costs one slot compare per key instead of a slot decoder per key.

Area of the sync engine
~~~~~~~~~~~~~~~~~~~~~~~

``make synth-sync`` synthesizes amu_sync alone at full size (64 barriers, 32
keys, 256 lines, 128 entries) from syn/config.mk and the same SDC, and the
figures below are from its statistics report. The target is under 20,000
cells for the engine, and we miss it.

.. list-table:: Sync engine after synthesis
   :header-rows: 1
   :widths: 30 14 14 42

   * - unit
     - flops
     - cells
     - main structures
   * - amu_barrier
     - 2,279
     - 20,798
     - 64 records of 33 bits, their E2 and APB read ports and two write
       ports, the wake vector, two in-flight counters, the held setup
   * - amu_wait_monitor
     - 1,397
     - 14,656
     - 32 keys of 32 bits (address, list head, waiter count), 256 keyed-line
       bits, key compares for park, wake and the keyed vector, walker
   * - amu_sync in all
     - 3,683
     - 35,654
     - the two units, and the barrier wake register between them (7 flops,
       200 cells)

The barrier unit was also synthesized alone with one structure removed at a
time, to see where its cells go:

.. list-table:: amu_barrier by structure
   :header-rows: 1
   :widths: 44 14 42

   * - structure
     - cells
     - how it was measured
   * - whole unit, synthesized alone
     - 21,235
     - reference for the rows below
   * - APB read port (64 to 1, 33 bits)
     - 4,578
     - removed, the register reads tied to barrier 0
   * - wake vector and its round robin (64 bits)
     - 1,956
     - removed, no wake kept pending
   * - records with the E2 read port, both write ports, counters and held
       setup
     - 14,701
     - the remainder

Against the earlier engine (74,054 cells for 3,923 flops) the held setup
removed the eight-deep queue and its overlay on the register reads, and
keeping the keyed-line vector by its changes took the monitor from 33,346
cells to 14,656.

The barrier records are the structure that cannot reach the target in
flops. The E2 op reads its barrier's record in the cycle it updates it, so
the records need a 64 to 1 read port of 33 bits and a write port per barrier
in every cycle, which with the flops alone is about 14,700 cells, and the
APB read port adds 4,600. Moving the records into the 1R1W register file
would take them out, but its read is registered, so the barrier id would have
to be known in E1. A table-issued op gets its operand from the payload RAM in
E1, so the id would have to be kept in the table's entry records and carried
on the issue, and the APB reads and the setup writes would need a port of
their own beside the op's. We have not made that change.

Power and drain
---------------

The always-on part is small. amu_ports holds link-up, every credit counter
and the front buffers, which are the head register of the ingress FIFO and
the snoop capture register. amu_apb_port completes APB transfers and
registers the read data. With amu_reset_sync and amu_power_ctrl these are
the only instances on ``clk_i``. Every other instance directly under amu_top
runs on the clock of one amu_clock_gate (``g_gate[i].u_clock_gate``). Inside
the coherent requester, each fill buffer, fetch slot, writeback id and
GrantAck queue entry has a further amu_clock_gate of its own on that unit
clock, in place of a load enable on its flops. The one
flop in amu_top itself is the barrier-op count for the sync engine, which is
always on.

amu_power_ctrl gives each unit one enable bit (``unit_en_o``, indexed by
``amu_unit_e``). A unit is enabled in every cycle in which it has work and
for 32 quiet cycles after. Work is taken only from registered state, so it
rises from the front buffer's valid in the cycle after a flit arrives, which
is the cycle its first stage runs. A hit from full idle is answered in 6
cycles and the snoop path gains no cycle. CTRL.IDLE_GATE_EN = 0 holds every
enable on. The quiet counters reset full, so every unit is clocked through
a reset and for 32 cycles after it.

.. list-table:: Gated units
   :header-rows: 1
   :widths: 16 8 22 54

   * - unit
     - enable
     - instances
     - work
   * - ingress back end
     - 0
     - u_ingress
     - request front buffer valid
   * - line directory
     - 1
     - u_line_dir
     - core work (below)
   * - request table
     - 2
     - u_req_table (with u_rsp_send)
     - request front buffer valid, an entry in use that holds no parked
       wait, the directory busy (I2 held, a line Fetching, Filling or
       Evicting), or the sync engine busy
   * - exec
     - 3
     - u_exec (with the FP adder when built)
     - core work
   * - line store
     - 4
     - u_line_store
     - core work
   * - coherent requester
     - 5
     - u_coh_req
     - core work
   * - registers
     - 6
     - u_regs
     - an APB transfer waiting for its access cycle, an error response on
       the port, a protocol error pulse, or the drain about to finish
   * - sync engine
     - 7
     - g_sync.u_sync
     - core work, barrier setups or wakes still to go, a barrier op on the
       request port in the last cycle, an APB transfer, or a drain
   * - always-on part
     - always
     - u_reset_sync, u_ports, u_apb_port, u_power_ctrl
     - clocked in every cycle

Core work is any of: the request front buffer valid, a snoop in the capture
register or in a directory tracker, an entry in use that holds no parked
wait, the directory busy, the
coherent requester not idle (a fetch slot or writeback id in use, a GrantAck
queued, a Grant event or an SRSP flit), or a drain with lines still held.
Parked waits, monitor keys and held lines are not work, because their wake
arrives as traffic. amu_rsp_send counts the entries whose WOKEN response
waits in the result RAM, from the park to the wake, and the table is busy
only while it has more entries in use than that. A wake then starts from
the front buffer like any other input:

- A write to a keyed word, or an arrival that completes a barrier, is a
  request and enables every core unit and the engine.
- A snoop of a keyed line enables the core units, and its release reaches
  the monitor while the snoop tracker keeps them clocked.
- A Grant arrives only for a fetch in flight, which is core work already.
- An APB setup write or drain enables the registers and the engine through
  the pending transfer, and the held setup keeps the engine busy.

A woken key keeps the engine busy until its walker has queued the last
waiter, and the engine's busy enables the request table, so every wake
reaches the done queue on a clocked table. An op leaves exec and the line store at most 3 cycles after its
entry is freed, which the quiet cycles cover. The evictor runs only while
the directory is clocked, so below the low-water mark it can pause once the
last writeback is acknowledged and the quiet cycles have passed, until the
next request or snoop.

A flit, credit or APB transfer that arrives while a unit is gated is never
lost. Credits are counted in amu_ports, a request or snoop waits in its
front buffer and the APB port holds the transfer, and each of them raises
the enable for the next edge. A GNT or RSP beat cannot answer anything
while the coherent requester is gated, so amu_ports counts it as a protocol
error. amu_top checks in simulation that no gated unit sees an input event.

Each outbound credit counter also keeps the largest count it has held since
link-up, which the drain takes as the peer's full count.

Request credit return
~~~~~~~~~~~~~~~~~~~~~

amu_ports registers the pop of the request front buffer in ``pop_q`` and
counts the freed entry from that register, one cycle after the pop. The head
register and the tail still move in the cycle I1 takes the head, so intake
stays at one request per cycle. Only the credit of the freed entry is a cycle
later.

The reason is timing. ``pop`` needs ``head_valid_q`` and ``head_pop_i``, and
``head_pop_i`` is the directory's ``dec_ready_o``, which depends on the I2
stall and so on the line records. In the full-size synthesis the worst
endpoint was ``credits_q``, with 6.5 ps of slack, at the end of a path from a
line state flop of ``u_line_dir`` through the I2 stall, ``dec_ready_o``,
``pop`` and ``freed`` into the counter and ``credit_d``. With ``pop_q`` the
request credit counter and ``fab_req_credit_o`` are fed only by flops of
amu_ports, the tail count of amu_ingress, the drain bit of amu_regs and the
request port inputs. ``pop_q`` is loaded straight from ``pop``. The head
register and the tail moves still follow ``dec_ready_o`` in the same cycle,
as they must for one request per cycle. In ``make synth`` the worst endpoint
of amu_ports is an SRSP credit counter at +152.2 ps, and its head register
keeps at least that much, and the ingress tail more. The home credit
counters form their next count with and without a spend ahead of the
spend, which reaches the SRSP counter late from the snoop answer pick.

The register is in amu_ports on ``clk_i``, not in amu_ingress, so it is
clocked in every cycle and a freed entry cannot be lost when the ingress gate
closes.

.. list-table:: Request credit registers in amu_ports
   :header-rows: 1
   :widths: 20 80

   * - register
     - meaning
   * - ``pop_q``
     - an entry left the head in the last cycle and is not yet in
       ``credits_q``. Reset to 0.
   * - ``credits_q``
     - freed entries whose credit has not been returned. Reset to 8, which
       is the initial grant after link-up.
   * - ``credit_q``
     - drives ``fab_req_credit_o``

The credits the fabric can spend by our count are 8 less ``credits_q``,
``pop_q``, ``credit_q`` and the FIFO occupancy. A pop moves one credit from the
occupancy to ``pop_q``, and the next cycle moves it into ``credits_q``, so the
sum stays exact. The drop check must include ``pop_q``. In the cycle after a
pop the entry is already free but its credit is neither in ``credits_q`` nor
handed out, and without ``pop_q`` the check would take one flit sent without
a credit. It must also include ``credit_q``, because the fabric may spend a
credit only from the cycle after it is on ``fab_req_credit_o``. The GNT, RSP
and SNP counters count a credit as held from the cycle it is driven, so a
beat on those channels is taken only while the held count exceeds the credit
driven in that cycle. ``credits_home_o`` still compares ``credits_q`` alone,
so it cannot rise while ``pop_q`` holds a freed entry.

.. list-table:: Credit of a request that finds the FIFO empty
   :header-rows: 1
   :widths: 12 44 44

   * - cycle
     - before
     - with ``pop_q``
   * - t
     - flit valid on the port, loaded into the head
     - same
   * - t+1
     - I1 takes the head (pop)
     - same
   * - t+2
     - credit on ``fab_req_credit_o``
     - ``pop_q`` set, credit decided
   * - t+3
     - the fabric may send on it
     - credit on ``fab_req_credit_o``
   * - t+4
     -
     - the fabric may send on it

The credit loop, from the pop of an entry to the pop of the request sent on
its credit, grows from 3 to 4 cycles. One request per cycle therefore needs 4
credits in the loop and the fabric has 8, so we keep the count and the FIFO
depth at 8. With I1 popping in every cycle, the credits of the entries
popped in the last three cycles are in the loop (in ``pop_q``, on the credit
wire, or spent on the flit now on the request port). The other 5, against 6
before, are with the fabric or in the FIFO, so the fabric always has a credit
to send on or the FIFO a request to offer.

- ``same_line_stream``: after the first fill every op hits and I1 takes one
  per cycle, so the fabric never runs out of credits and sends in every
  cycle. No cycle is lost, and the stream stays at one op per cycle.
- ``cold_line_stream``: the rate is set by the 32 fetch slots (about 0.516
  per cycle). The backlog waits in the request table and, once the table is
  full, in a full FIFO, so a freed table entry takes the next request from
  the FIFO without waiting for a credit. Intake can run at one per cycle,
  about twice what the fetch slots drain, so the 0.519 we measured does not
  depend on the credit loop.

Nothing else at the port moves:

- Link-up still hands out the 8 initial credits one per cycle from the cycle
  after link-up, because ``credits_q`` resets to 8 and ``pop_q`` to 0. No
  flit can be taken before link-up, so ``pop_q`` is 0 in the first cycles
  after reset.
- The drain gates ``credit_d`` directly, as before, so request credits stop
  as soon after the CTRL write as they did. A freed entry goes through
  ``pop_q`` into ``credits_q`` and is kept there. CREDIT_RETURN flits are
  counted from the port in their own cycle, not through ``pop_q``, so
  DRAIN_DONE waits for the last one as before.
- Outside a drain, a CREDIT_RETURN's own credit can still come back in the
  next cycle.

The port shows a pop one cycle later, so the forward-progress count under
Snoops in the interface specification reads the request credits up to and
including cycle s+2 for a Snoop valid on SNP in cycle s, and the
CREDIT_RETURN flits up to and including s+1. A credit on ``fab_req_credit_o``
in s+2 was decided in s+1 from ``pop_q``, which holds the pop of cycle s, and
from a CREDIT_RETURN taken in s+1. The count is therefore the number of
requests popped by cycle s, the same requests the count selected before,
less the credits ``credits_q`` holds in s+2. That is 0 except during the
initial grant, in a drain, and from a cycle in which a pop and a
CREDIT_RETURN freed two entries until a cycle frees none. The count then
only leaves requests out.

Unit interfaces
---------------

Types are from amu_pkg. Every unit also has ``clk_i`` and ``rst_ni``.

.. list-table:: amu_ingress (parameters FP_EN, SYNC_EN)
   :header-rows: 1
   :widths: 24 8 24 44

   * - port
     - dir
     - type
     - meaning
   * - fab_req_flit_i
     - in
     - amu_req_flit_t
     - port flit, written into the tail
   * - head_valid_i, head_i, head_failed_i
     - in
     - amu_req_flit_t
     - front buffer in amu_ports, the FIFO head
   * - tail_push_i, tail_pop_i
     - in
     - logic
     - tail moves, decided by amu_ports
   * - tail_count_o, tail_head_o, tail_head_failed_o
     - out
     - req_count_t, amu_req_flit_t
     - the 7-entry tail behind the head
   * - dec_valid_o, dec_req_o
     - out
     - amu_dec_req_t
     - decoded FIFO head (CREDIT_RETURN never appears)
   * - fail_line_i
     - in
     - amu_fail_line_t
     - Grant with error, marks queued requests to its line

.. list-table:: amu_line_dir and amu_req_table, as seen by amu_top
   :header-rows: 1
   :widths: 24 8 24 44

   * - port
     - dir
     - type
     - meaning
   * - dec_valid_i, dec_req_i, dec_ready_o
     - in, in, out
     - amu_dec_req_t
     - decoded requests
   * - issue_o
     - out
     - amu_issue_t
     - issue into E1, every valid beat is taken
   * - payload_o
     - out
     - amu_payload_t
     - operands of the table-issued op now in E2
   * - cpl_i
     - in
     - amu_cpl_t
     - completion from E3
   * - line_evt_i
     - in
     - amu_line_evt_t
     - line store write from E5
   * - fetch_o
     - out
     - amu_fetch_req_t
     - start a fetch, always accepted
   * - grant_i
     - in
     - amu_grant_evt_t
     - Grant taken into a fill buffer, or Grant with error, with its line address
   * - evict_o, evict_ready_i
     - out, in
     - amu_evict_req_t
     - start a WriteBack or Evict, registered a cycle after the line turns
       Evicting. Ready means a writeback id stays free for an eviction taken
       now
   * - wb_ack_i
     - in
     - amu_wb_ack_evt_t
     - WbAck for a slot
   * - fab_rsp_valid_o, fab_rsp_flit_o
     - out
     - amu_rsp_flit_t
     - response port
   * - rsp_credit_i, rsp_spend_o
     - in, out
     - logic
     - a response credit is held in amu_ports, and one is spent
   * - err_evt_o
     - out
     - amu_err_evt_t
     - one per error response as it leaves
   * - idle_o
     - out
     - logic
     - no entry in use and no line Fetching, Filling or Evicting

.. list-table:: amu_exec (parameters FP_EN, LINES)
   :header-rows: 1
   :widths: 24 8 24 44

   * - port
     - dir
     - type
     - meaning
   * - issue_i
     - in
     - amu_issue_t
     - enters E1 at the end of the cycle
   * - payload_i
     - in
     - amu_payload_t
     - operands for a table-issued op in E2
   * - cpl_o
     - out
     - amu_cpl_t
     - completion in E3
   * - line_evt_o
     - out
     - amu_line_evt_t
     - line event in E5
   * - ls_rd_*, ls_wr_*
     - out, in
     - slot_t, line data, lane mask
     - line store read (one cycle) and write ports
   * - fill_rd_idx_o, fill_rd_word_o, fill_rd_data_i
     - out, out, in
     - fill_idx_t, word_idx_t, data_t
     - E2 word read from a fill buffer
   * - fill_line_idx_o, fill_line_i
     - out, in
     - fill_idx_t, line_data_t
     - E5 line read from a fill buffer
   * - fill_release_o
     - out
     - amu_fill_release_t
     - fill buffer free at E5
   * - victim_req_i, victim_gnt_o, victim_data_o
     - in, out, out
     - amu_victim_req_t, amu_victim_data_t
     - victim and snoop reads in free read cycles, data one cycle after the
       grant

.. list-table:: amu_coh_req (parameters LINES, FETCH_SLOTS, WB_IDS)
   :header-rows: 1
   :widths: 24 8 24 44

   * - port
     - dir
     - type
     - meaning
   * - link_up_i
     - in
     - logic
     - GNT data beats are written only while high
   * - fetch_i, grant_o, evict_i, evict_ready_o, wb_ack_o
     - both
     - as the directory
     - directory side
   * - fill_rd_*, fill_line_*, fill_release_i
     - both
     - as exec
     - fill buffer reads
   * - victim_req_o, victim_gnt_i, victim_data_i
     - both
     - as exec
     - victim reads
   * - home_req_*, home_wb_*, home_srsp_*
     - out
     - home flits
     - REQ, WB, SRSP channels
   * - req_credit_i, wb_credit_i, srsp_credit_i, and their \*_spend_o
     - in, out
     - logic
     - credits held, counted in amu_ports
   * - home_gnt_valid_i, home_gnt_flit_i, home_rsp_flit_i
     - in
     - home flits
     - GNT and RSP beats
   * - gnt_take_i, rsp_take_i, gnt_used_o
     - in, in, out
     - logic, gnt_count_t
     - beats taken on a credit, and GNT credits committed
   * - snp_lookup_i
     - in
     - amu_snp_lookup_t
     - snoop front buffer in amu_ports
   * - retry_backoff_i
     - in
     - backoff_t
     - from RETRY_BACKOFF, never 0
   * - proto_err_o
     - out
     - logic
     - one pulse per protocol error
   * - idle_o
     - out
     - logic
     - nothing fetching or in writeback

.. list-table:: amu_regs (parameters FP_EN, SYNC_EN), amu_line_store, wrappers
   :header-rows: 1
   :widths: 24 76

   * - unit
     - ports
   * - amu_ports
     - Always-on port logic: link-up, request, response and home credit
       counters, the request front buffer (the ingress FIFO head), the snoop
       capture register, and the protocol errors of beats without a credit or
       while the coherent requester is gated.
   * - amu_power_ctrl
     - gate_en_i and work_i in, unit_en_o out, one bit per ``amu_unit_e``.
   * - amu_clock_gate
     - clk_i, en_i in, clk_o out. ICGx1_ASAP7_75t_R in synthesis, a latch
       open while the clock is low and an AND in simulation.
   * - amu_apb_port
     - APB4 slave. Completes every transfer once the reset has released and
       registers PRDATA and PSLVERR from the bank's rdata_o and mapped_o.
       ready_o and pending_o (a transfer waits for its access cycle) out.
   * - amu_regs
     - APB4 address, control and write data, apb_ready_i, err_evt_i,
       proto_err_i, idle_i, drain_empty_i in. rdata_o, mapped_o,
       retry_backoff_o, drain_o, drain_done_o, idle_gate_en_o, irq_o out.
   * - amu_line_store
     - rd_en_i, rd_slot_i, rd_bank_en_i, rd_data_o (one cycle, old data on a
       same-address write), wr_en_i, wr_bank_en_i, wr_slot_i, wr_lane_en_i,
       wr_data_i. A bank's write enable is wr_en_i with its bank bit, which
       must agree with its lane enables.
   * - amu_ram_1r1w
     - DEPTH, WIDTH, LANE_W. One read port (registered) and one write port
       with a lane mask. Tiles fakeregfile_128x64 macros in synthesis.
   * - amu_reset_sync
     - rst_ni in, rst_no out, released on the second clock edge

Budgets
-------

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - target
     - how we meet it
   * - hit within 6 cycles
     - The fast path above, port to port in 6 cycles with no slack, from idle
       too because a gated unit's enable rises with its first input. No stage
       may grow.
   * - one atomic per cycle to one line
     - Two-stage issue with the head bypass, the single-cycle ALU loop with
       lane forwarding, one entry, one completion and one response per cycle.
       8 request credits cover the 4-cycle request credit loop. FP adds to
       one lane are held to one per 3 cycles by the adder.
   * - 0.5 per cycle to cold lines, home at 60 cycles
     - A fetch slot is busy about 62 cycles (ReadUnique out, 60 at the home,
       Grant in), so 32 slots give 32 / 62 = 0.516 per cycle, 3 % above the
       target. Each fetch needs an eviction. A writeback id is busy about 64
       cycles (victim read, WriteBack out, 60 at the home, WbAck in), so 40
       ids give 40 / 64 = 0.625 per cycle and are not the limit. At 0.516
       evictions per cycle about 0.516 x 64 = 33 lines are Evicting, under
       the 40 of EVICT_LOW_WATER. A cold op needs no RAM read (its word comes
       from the fill buffer), so the read port carries 0.516 victim reads and
       the write port 0.516 fills per cycle. Each home channel runs at about
       half load. No cycle may be added between slot allocation, ReadUnique,
       Grant and slot release.
   * - under 5 % of flop-cycles with no traffic
     - Only the always-on part is clocked when idle: 402 flops in the default
       build, counted from the Yosys elaboration (``scripts/flop_count.py``).
       ``idle_power`` measured 1.030 %, the same with 96 waits parked.
   * - snoop answered within a stated bound
     - We state 256 cycles. Without hits a lone dirty snoop that needs its
       forced op takes 16: lookup 1, classify and force 1, pick and issue 2,
       E1 to E5 5, the read port refused up to 4, read 1, answer on the
       port 2. With hits the snoop's work gets only the cycles they leave.
       A claim gives way for at most 8 cycles in a row (a side-chain op and
       7 hits), so while one waits a free cycle comes at least once in 9.
       Each free cycle serves one claim: the op in P2 issues, or the hold
       wins and the release read is granted in the next cycle. The hold
       wins at most once for each op in P2.

       Up to the issue of our forced op, 9 ops issue from P2: the op there
       when our snoop-first bit is set, 3 forced ops of the batch ahead of
       ours, 2 of trackers used again that finish before that batch has
       gone and join ours ahead of us, 2 round-robin turns and ours. With a
       hold win before each that is 18 free cycles. Then 3 release reads
       ahead of ours and ours need a hold win each, after at most one turn
       of the op in P2, 8 in all. The classify is 2 cycles after the Snoop,
       and the first 18 free cycles fall at most 9 apart after it, 164
       cycles. Our hold starts at most 8 cycles after our forced op issues,
       and the other 8 free cycles follow at most 9 apart, 80. The grant and
       the answer on the port take 3, and SnpResp answers ahead can take the
       flit register for 6 (Snoop answer order). That is 253 cycles.

       An abstract cycle model of the free cycles (four trackers used again
       at once, hits in runs of 8 one free cycle apart, without the
       round-robin turn), searched at random, gave 147 at worst.
       In the CI run of this tree ``snoop_bound`` measured 41 and
       ``snoop_trackers_beside_hits`` 22.

Busy lines are bounded by the 128 entries plus the 40 lines in writeback, so
with 256 lines there is always a line the evictor can take.

Coverage
--------

Every test binary is built with Verilator line and cover-point counters, and
every run of the test list leaves its own data file. ``make coverage`` runs
the test list, merges those files with ``verilator_coverage`` and checks them
(``scripts/coverage.sh``). The annotated sources are left in
``build/coverage/annotated``.

- A line or branch point of ``rtl/`` counts as hit when any instance in any
  build hits it, so the FP_EN and SYNC_EN blocks count in the builds that
  have them. The unit benches of the execute pipeline and the FP adder count
  too.
- Points from the ASSERTIONS label to the end of a module, in
  ``ifndef SYNTHESIS`` blocks and on assertion macro lines are checks, not
  product logic, and are left out. Code that no build elaborates has no
  points.
- Any other exclusion is a line of ``dv/coverage/exclusions.txt`` with its
  reason. An exclusion whose text is not found on exactly one line of its
  file, or that matches no point, fails the target.
- The target fails under 90 % of line or of branch points, on a cover point
  with no hit, on a run without a data file, on a line of a data file it
  cannot parse, and on a run that counted no line of ``rtl/``.

Cover points
~~~~~~~~~~~~

The cover points of the test plan are cover properties in
``dv/tb/amu_tb_cover.sv``, which is bound into the top-level testbench. The
``AMU_COVER`` points inside the RTL are checked the same way. A point counts
in the top-level testbench only, summed over the builds that have it.

- ``SnoopBetweenGrantAndFirstOp``: a snoop closes a Filling line before its
  head op issues.
- ``CasFailWritesNothing``: a failed compare-and-swap on a held line reaches
  E5 and writes no lane.
- ``CasFailOnFillWritesLine``: a failed compare-and-swap as the head op of a
  fill still writes the whole line.
- ``RequestAsGateCloses``, ``RequestBeforeGateCloses``: a request arrives in
  the cycle the ingress gate closes, or in its last open cycle.
- ``SnoopAsGateCloses``: a snoop arrives in the cycle the coherent
  requester's gate closes.
- ``FpAddNan``, ``FpAddInfinity``, ``FpAddOppositeInfinities``: an FP add
  meets a NaN, an infinity, or infinities of opposite sign.
- ``FpAddSubnormal``, ``Bf16AddSubnormal``: an FP add meets a subnormal
  operand, in either format and in BF16.
- ``GenerationWrap``: an arrival takes a barrier generation from 0xFFFF to 0.
- ``GenerationWrapLateArrival``: a barrier wraps with other barrier ops
  between the port and E2, and an arrival to it counts in generation 0
  within 15 cycles.
- ``MonitorKeysRefused``: a wait is answered NOT_PARKED with every monitor
  key in use.

Every queue and credit counter has a point for its full, empty and
back-pressured state. Empty means it drains after holding something. A credit
counter that we hold is full when every credit the peer has shown us is back.

.. list-table::
   :header-rows: 1
   :widths: 22 26 26 26

   * - queue or counter
     - full
     - empty
     - back-pressured
   * - ingress FIFO
     - ``IngressFifoFull``
     - ``IngressFifoEmpties``
     - ``IngressFifoBackPressured``
   * - request credits
     - ``RequestCreditsAllOut``
     - ``RequestCreditsNoneOut``
     - ``RequestCreditsHeldByDrain``
   * - request table
     - ``TableFull``
     - ``TableEmpties``
     - ``TableBackPressured``
   * - done queue
     - ``DoneQueueFull``
     - ``DoneQueueEmpties``
     - ``DoneQueueBackPressured``
   * - response credits
     - ``ResponseCreditsAllBack``
     - ``ResponseCreditsNone``
     - ``DoneQueueBackPressured``
   * - REQ, WB, SRSP credits
     - ``ReqCreditsAllBack``, ``WbCreditsAllBack``, ``SrspCreditsAllBack``
     - ``ReqCreditsNone``, ``WbCreditsNone``, ``SrspCreditsNone``
     - ``ReqCreditsBackPressured``, ``WbCreditsBackPressured``,
       ``SrspCreditsBackPressured``
   * - GNT credits and fill buffers
     - ``GntCreditsAllHeld``, ``FillBuffersFull``
     - ``GntCreditsNone``, ``FillBuffersEmpty``
     - ``GntCreditsWithheld``
   * - GrantAck queue
     - ``AckQueueFull``
     - ``AckQueueEmpties``
     - ``AckQueueBackPressured``
   * - RSP credits
     - ``RspCreditsAllHeld``
     - none
     - none
   * - SNP credits and snoop trackers
     - ``SnpCreditsAllHeld``, ``SnoopTrackersFull``
     - ``SnpCreditsNone``, ``SnoopTrackersEmpty``
     - ``SnpCreditsWithheld``, ``SrspCreditsBackPressured``
   * - fetch slots
     - ``FetchSlotsFull``
     - ``FetchSlotsEmpty``
     - ``FetchSlotsBackPressured``
   * - fetch queue
     - ``FetchQueueSpills``
     - ``FetchQueueEmpties``
     - ``FetchQueueBackPressured``
   * - writeback ids
     - ``WbIdsFull``
     - ``WbIdsEmpty``
     - ``WbIdsBackPressured``
   * - eviction queue
     - ``EvictQueueFull``
     - ``EvictQueueEmpties``
     - ``EvictQueueBackPressured``
   * - held barrier setup
     - ``SetupHeldWaiting``
     - ``SetupReleased``
     - ``SetupHoldsApb``
   * - monitor keys
     - ``MonitorKeysFull``
     - ``MonitorKeysEmpty``
     - ``MonitorKeysRefused``

Two states cannot occur, so they have no point:

- The RSP channel never runs out of credits and never holds one back,
  because every RSP beat is taken in its own cycle and its credit returns in
  the next.
- The fetch queue holds at most LINES - FETCH_SLOTS lines and never fills.
  Its deepest point is a spill past the two head registers into its RAM.
