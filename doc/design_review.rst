Tresco-AMU design review
========================

Each row is a case that broke the architecture, worked through by hand step by
step, with its severity, the fix we took and the test or run that covers it.
DR1 to DR14 were found before design work started and DR15 to DR20 in a second
pass over the fixed architecture. DR21 to DR23 were found by tests, and DR24
to DR31 while the FP adder, the sync engine and power control were designed.
CR1 to CR5 come from the review of the closure changes, DR32 to DR34 were
found while the held barrier setup and parked waits off the clock were built,
and IR1 to IR4 in the review of the issue-stage change before its RTL.
DR36 to DR40 were found in the closure work for the release. DR41 was found
by a test, and HY1 to HY3 in the review of its fix before the RTL. DR42 to
DR44 were found by synthesis with a margin kept for layout, and RA1, RB1 and
RB2 in the review of the credit return and of the DR38 fix before their
RTL. DR45 to DR48 were found after the release, HF1 to HF3 in the review
of the DR46 fix before its RTL, and RV1 to RV7 in the review of the DR48
fix before its RTL. DR49 was found by a test of that fix, and RF1 to RF3
in a review of the DR49 fix after its RTL. DR50 was found after the DR49
fix, RS1 to RS4 in the review of the plan for its fix and RT1 to RT4 in a
second review of the revised plan, both without the RTL. D1 to D6 are
places where the design departs from the architecture those cases were
found against.

Tests are top-level tests unless marked (unit). A test marked not written yet
does not exist, and its rule is already in the Tresco-AMU interface
specification. An assertion named in a row is on in every top-level test of
a build that contains it.

Rows that name the protocol or pipeline model rely on ``make model``. In its
last run neither model found an error, and both finished inside the
five-minute limit of the target, the protocol model with 2,850,176 states in
56 s and the pipeline model with 630,304 states in 252 s, with the yields of
every claim on E1 to hits under one counter, the turn of the op in P2
against the issue hold, the fill heads that yield, the snoop's own CAM port
and its classify cycle modelled.

.. list-table::
   :header-rows: 1
   :widths: 6 34 7 29 24

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - DR1
     - Line L holds only A in its chain. In one cycle issue takes A while B
       appends behind it. The head goes empty with B as tail, and B never
       issues.
     - high
     - Head and tail are updated in one place. An append that meets the issue
       of the last entry becomes the head.
     - ``append_meets_last_issue``. Pipeline model, whose liveness property
       requires that every chained entry can issue. A SymbiYosys property for
       it: not written yet.
   * - DR2
     - A hit to L is in I2 on the fast path as the evictor picks L. The
       WriteBack leaves without the hit's update, and the hit then writes a
       line being given back.
     - high
     - A line matched in I1 or I2 is pinned, and the evictor skips pinned
       lines.
     - ``evict_hits`` (small build, constant eviction, ownership checks
       of the home model on). Assertion ``EvictNotPinned``.
   * - DR3
     - A snoop arrives after Grant and GrantAck but before the fill is
       written. It is answered as a miss, or a fast-path hit reads stale RAM.
     - high
     - Filling state. Only the fill's head op issues until its E5 write, and
       a snoop waits for that write.
     - ``snoop_between_grant_and_first_op``. Protocol model.
   * - DR4
     - BF16 adds to X and X+2 share an 8-byte word. Each writes all 64 bits,
       so the second restores X's old value.
     - high
     - Line store write mask of four 16-bit lanes per word. Ops write their
       own lanes, and hazards and forwarding are per lane.
     - ``exec_unit`` (unit), lanes phase: integer halves of one word and
       adjacent words, and the FP lanes phase. ``fp_int_mix``,
       ``same_line_fp_lanes``.
   * - DR5
     - An op reads the RAM in the cycle an older op writes the same word, and
       the writer has left the pipeline by the reader's E2. Neither the RAM
       nor a forward gives the new value.
     - high
     - Forwarding from E3, E4, E5 and a retire register that holds the write
       made in the cycle of the read.
     - ``exec_unit`` (unit), spacing phase: spacings 1 to 6 for integer
       ops, FP adds at spacings 3 to 6 on one lane. ``fp_int_mix`` at
       distances 1 to 4.
   * - DR6
     - A snoop finds L held with an empty chain. A request to L in I2 a cycle
       later fast-paths and writes after the snoop read the data. The update
       is lost on a line already released.
     - high
     - Every snoop closes its line at its CAM lookup, I2 treats a closed line
       as not held, and the release waits for every op issued up to the
       close.
     - ``snoop_races_hit`` at offsets -3 to +3. Pipeline
       model.
   * - DR7
     - The head op of a fill is a failed CAS or a wait and writes nothing.
       The fill is never written, and later ops read the slot's previous line.
     - high
     - A fill writes all 512 bits whatever its op does.
     - ``fill_first_op_writes_nothing``, and the fill phase of ``exec_unit``
       (unit). ``wait_addr`` covers a wait as the first op. The wait
       refetches a line given back to a snoop, and the XOR that wakes it must
       read the filled word.
   * - DR8
     - The unit is reset alone while the home and fabric run. Peers keep old
       credits and overflow our buffers, the home still thinks we own dirty
       lines, and an APB write in the first cycle after reset is lost.
     - high
     - Link-up outputs per side, peers zero their credits while low. PREADY
       low until the synchronized reset releases. An APB drain before a
       planned reset. The loss without drain is specified.
     - ``reset_mid_traffic``, ``reset_first_cycle``, ``drain``,
       ``drain_reset_first_cycle``, ``regs_fields``. ``reset_first_cycle``
       also checks that the request credits come back one per cycle from the
       cycle after link-up rises, and that the first request after reset
       follows the first credit by one cycle.
   * - DR9
     - Our WriteBack crosses a snoop for L. The home acks the WriteBack before
       the snoop reaches our CAM, a chained request refetches L, and the
       snoop then finds a Fetching line and raises a false protocol error.
     - medium
     - The home sends no WbAck for a line while its snoop to us on that line
       is unanswered.
     - Protocol model. ``snoop_crosses_writeback``.
   * - DR10
     - After 32 quiet cycles the units are gated, and a hit pays the wake on
       top of its 6 cycles. Idle is the common case.
     - medium
     - A unit's enable rises from the front buffer's registered valid in the
       cycle its first input arrives.
     - ``hit_latency_idle`` after 40 and 1,000 quiet cycles, with every gate
       checked closed before each op of the second run. ``idle_gate_races``
       (a hit at every offset from -3 to +3 of a gate closing, within 6
       cycles).
   * - DR11
     - FP ops wrote and answered in E5, so an FP hit took 8 cycles, and
       integer ops held behind FP writes missed 6 cycles too.
     - high
     - Every op answers from E3 with its old value and writes in E5.
     - ``hit_latency_opcodes`` (every opcode, FP add included).
       ``hit_latency_fp_background``.
   * - DR12
     - Mixed FP and integer ops on one line ran at 0.67 to 0.75 per cycle,
       and FP32 adds to neighbouring elements at 0.5.
     - medium
     - One E5 write stage and lane masks. Only FP adds to the same lane wait,
       one per 3 cycles.
     - ``same_line_stream``, ``same_line_fp_lanes``.
   * - DR13
     - One-cycle issue needs a 256-way pick, a head mux, an entry read,
       hazard checks and the chain update, about 2.35 ns against 1.876 ns.
     - high
     - Two-stage issue, P1 picks a line from the registered ready vector and
       P2 reads and advances its head, with a bypass for a line picked twice
       in a row.
     - ``same_line_stream``. ``make synth``, see DR30.
   * - DR14
     - A line stays Evicting about 64 cycles, so the cold stream needs about
       32 lines Evicting. Keeping 8 lines Invalid holds it to about 0.38 per
       cycle.
     - high
     - The evictor runs while Invalid plus Evicting lines are fewer than 40
       and a writeback id is free. Fill buffer of 8 lines (see DR21).
     - ``cold_line_stream``, 2,256 ops or more.
   * - DR15
     - L is dirty with an empty chain. A snoop closes L and waits for the read
       port, and meanwhile the evictor picks L and sends a WriteBack. The
       release invalidates the slot, a miss to M reuses it, and L's WbAck
       then frees M's slot. A request to L can also refetch while the
       WriteBack is outstanding.
     - high
     - The evictor never takes a closed line. A line is Evicting from the
       cycle it is picked, so a later snoop follows the Evicting case. The
       pipeline model includes the evictor.
     - Pipeline model, and the assertion ``EvictNotClosed``. A directed
       test of a snoop meeting an eviction pick: ``snoop_meets_eviction``
       (small build), and ``snoop_meets_eviction_placed``, which places snoops
       on the default build in the 13 cycles after the miss that starts the
       eviction and from 3 cycles before the give-back to 3 after it.
   * - DR16
     - Grant for D arrives while snooped lines hold the top issue priority,
       so D's fill waits in its buffer. The home gets GrantAck and snoops D.
       Nothing of D has issued, so the release waits for nothing and D is
       given back with no op done. The buffered fill could still write a line
       we no longer own.
     - high
     - A snooped Filling line whose head has not issued issues it with the
       fill at top priority, and is released only after that op's E5 write.
     - ``snoop_between_grant_and_first_op`` (up to 4 lines granted back to
       back). Pipeline model.
   * - DR17
     - Reset while ReadUnique for A is outstanding in fetch slot 0. After
       link-up the home sends the old Grant, which lands on slot 0, now
       fetching B, or is unexpected. A snoop pending at the reset leaves the
       other requester waiting, and peers that keep their old credit counts
       leave us unable to send.
     - high
     - When our link-up falls, peers cancel every transaction with us, and the
       home drops our ownership and ends pending snoops as misses. After it
       rises, both sides issue full initial credits.
     - ``reset_mid_traffic`` (fetches outstanding, home model cancels).
       Pending snoop at reset: ``reset_pending_snoop``.
   * - DR18
     - A wait is parked on a word when the drain starts. Intake has stopped,
       so no write can wake it, and its line has a key and is never evicted.
       A barrier waiter hangs the same way. The drain never completes.
     - high
     - Drain start wakes every monitor key, and while draining a wait that
       would park is answered NOT_PARKED.
     - ``drain_parked_waiter``, ``wait_drain``.
   * - DR19
     - The fabric still holds request credits when the drain starts. After
       DRAIN_DONE it spends one on an add, the flit sits in the ingress FIFO,
       and the reset drops it with no response.
     - high
     - The fabric returns every unspent credit with a CREDIT_RETURN flit. The
       drain performs everything in the FIFO and completes only with all
       request credits back and the FIFO empty.
     - ``drain_ingress_credits``.
   * - DR20
     - Every cold fetch needs an eviction that holds a writeback id about 64
       cycles. 32 ids give 32 / 64 = 0.500 per cycle, below the 0.516 of the
       fetch slots, and one more cycle gives 0.492, under the target.
     - medium
     - 40 writeback ids with a 6-bit id on the home port, 40 / 64 = 0.625
       per cycle.
     - ``cold_line_stream``.
   * - D1
     - The architecture gives 32 writeback ids.
     - none
     - We build 40, for DR20.
     - ``cold_line_stream``.
   * - D2
     - The architecture's drain only stops intake.
     - none
     - The drain needs the fabric to return its unspent request credits with
       CREDIT_RETURN flits (opcode 0xF), for DR19.
     - ``credit_return`` (outside a drain the credit comes back).
       ``drain_ingress_credits``.
   * - D3
     - The default build must include FP add and the sync engine.
     - none
     - FP_EN and SYNC_EN default to 1. Lint, elab and test cover all four
       builds.
     - ``decode_errors`` and ``regs`` on the builds without FP add, without
       the sync engine and without either. ``sync_absent`` and
       ``barrier_setup_absent`` on the last two. ``random`` on the first two
       only.
   * - DR21
     - Found by ``cold_line_stream``. A fill buffer stays busy about 11
       cycles from the Grant beat to its credit coming back, so 4 buffers
       allow about 0.36 Grants per cycle. The cold stream measured 0.364.
     - high
     - 8 fill buffers and 8 GNT credits. The stream measures 0.519.
     - ``cold_line_stream``.
   * - DR22
     - Found by ``grant_error`` on the small build. A request to L waits in
       the ingress FIFO because the request table is full. Grant with error
       for L arrives, the line fails and stops matching, and the waiting
       request later refetches L instead of failing.
     - medium
     - The Grant with error marks every request to L still in the ingress
       FIFO, and those are answered ERR_FETCH.
     - ``grant_error`` (small build).
   * - DR23
     - Found by ``random`` and ``snoop_bound``. The forward-progress rule
       counted every request that had reached the port before the snoop. A
       request still in the ingress queue is looked up after the snoop, so it
       fetches the line again and cannot be in the snoop answer.
     - medium
     - The rule counts the requests the unit has taken in, which the port
       shows through the request credits it has returned.
     - ``snoop_forward_progress``, ``snoop_bound``, ``random``.
   * - DR24
     - Barrier ops travel through issue and the pipeline, but no issue field
       carries the address. A barrier op that waits in the side chain leaves
       it with only its payload, so the sync engine does not know which
       barrier it names.
     - high
     - Barrier ops ignore their data, so the ingress puts the barrier number
       and an out-of-range flag in the operand, which every issue carries.
     - ``barrier_basic``, ``sync_random`` (eight barriers).
   * - DR25
     - Two arrivals to barrier B. The first finds E1 taken and joins the side
       chain. The second finds E1 free in I2 and takes the fast path, so it
       joins the generation first and the answers swap.
     - high
     - A side-chain op takes the fast path only while the side chain is
       empty.
     - ``barrier_generation_wrap``, ``sync_random``.
   * - DR26
     - A barrier setup is applied at its APB access cycle. An arrival that
       reached the port 20 cycles earlier still waits in the ingress FIFO
       behind a full table, so it is applied after the setup, against the
       8-cycle window.
     - medium
     - A setup write is held, with PREADY low, until every barrier op taken
       in before its first access cycle has passed E2, and is applied after
       the last of them. One setup is held at a time (CR5).
     - ``barrier_setup_race`` (offsets -12 to +12), ``barrier_setup_held``
       (under a full table).
   * - DR27
     - FP adds stream to one lane of line A beside an integer stream to line
       B. P2 holds A's next add behind the last one, and the pick keeps
       choosing A, so B issues in fewer than half the cycles (0.816 per
       cycle measured).
     - medium
     - P2 drops a held op and its line stays ready, and the pick passes over a
       line whose FP add issued in the last cycle while another line is ready.
     - ``fp_hold_other_line`` (0.999 per cycle).
   * - DR28
     - A peer returns a credit while the unit that counts it is gated, and the
       credit is lost. Later the unit waits forever for a credit the peer
       thinks it has given.
     - high
     - Every credit counter and both front buffers are in the always-on
       amu_ports. A beat that arrives for a gated unit raises its enable for
       the next edge.
     - ``gated_credits``, ``idle_gate_races``, ``power_random``.
   * - DR29
     - The setup order of DR26 counts barrier ops in the cycle they are on the
       port. The sync engine is gated then, because its enable only rises from
       registered state, so the count misses the op and a later setup is
       applied too early.
     - medium
     - The count runs one cycle behind the port from an always-on register,
       which also raises the engine's enable.
     - ``barrier_setup_race`` (order of each setup against arrivals from 12
       cycles before to 12 after its access cycle). Assertion
       ``E2OpTakenAtPort``, which fails when a barrier op reaches E2
       uncounted, under ``idle_gate_races_parked`` (an arrival sent with
       every gate closed) and ``power_random`` (barrier ops with bad ids
       after idle gaps). No test places an op just ahead of a setup write
       while the engine is gated.
   * - DR30
     - Found by ``make synth``. P2 read the picked line's head, then that
       entry's next pointer, compared it with the tail and updated 256 ready
       bits in one cycle, -115.7 ps at the slow corner.
     - high
     - The head entry is registered with the pick, the I2 and P2 slots are
       one-hot, and the snoop answer no longer waits for the issue decision.
       The second attempt missed by 108.2 ps on the snoop release into the
       256 ready bits. After the issue-stage change no path reaches the ready
       bits. The third attempt missed by 1.1 ps at one line state flop, on
       the path from a snoop tracker's phase register through the release.
       The release now leaves from the tracker's registered SENT phase for
       both answer kinds, so the answer choice no longer reaches the line
       records. It costs a clean snoop answer one cycle.
     - ``make synth``, every endpoint met, worst +17.2 ps, and +6.5 ps after
       DR41. ``snoop_bound``
       (18 cycles worst alone) and the formal snoop bound.
   * - DR31
     - Found by ``make synth``. PREADY was the synchronized reset itself, so
       the output port hung on the reset net, which fans out to about 14,500
       flops. Before placement the path timed at -64 ns, and after it PREADY
       would carry the whole reset tree's delay.
     - medium
     - The reset synchronizer builds its last stage twice, and PREADY takes
       the copy, which drives nothing else.
     - ``make synth``. ``regs_fields`` and ``reset_first_cycle`` on the
       default and small builds (PREADY in the first cycle after reset).
   * - CR1
     - Line L is picked every cycle and a snoop closes it in cycle c. The pick
       of c is dropped in P2, but the pick of c+1 was made from a ready
       vector that could not see the close, and the head bypass hands P2 the
       op after the dropped one. That op issues after the close, the dropped
       op is unlinked and never answered, and a released line is written.
     - high
     - P2 reads the picked line's record as well as the event registers. The
       head bypass is taken only when the previous P2 issued, so a dropped op
       is picked again first.
     - ``close_stream_sweep`` (snoop moved a cycle at a time across streams
       of 2, 8 and 48 ops), ``close_fp_hold``. Assertions
       ``DroppedOpStaysHead`` and ``DroppedOpPickedFirst``.
   * - CR2
     - If the line records took events a cycle late, the evictor would evict
       a line closed by a snoop in the cycle before, the release and the
       WbAck would both free the slot, and two misses could share it.
     - high
     - The records take every event in the cycle it happens. Only the bits
       that feed the pick lag them.
     - ``close_small_random``, ``evict_hits`` and ``random`` on the small
       build, with ``SpareCount`` and the ownership properties on.
   * - CR3
     - A Grant arrives and the home snoops the line at once. The fill's head
       op reaches P2 after the close and is dropped, so the line is released
       with no op done.
     - high
     - A fill's head op and the forced op are never dropped for a close, and
       the release waits for them.
     - ``close_after_grant`` (every offset from the first one the protocol
       allows), ``snoop_between_grant_and_first_op``. Assertions
       ``FillHeadNotDropped`` and ``ForcedNotDroppedForClose``.
   * - CR4
     - A ready vector a cycle late picks a line again after its last op or
       fill head was taken, so every fill and every drained chain wastes one
       or two picks, and the cold-line stream falls to 0.5 or lower.
     - high
     - The pick masks a line whose last op, fill head or forced op is in P2,
       in that cycle and the next.
     - ``cold_line_stream`` (0.519 per cycle). The count of P2 drops is
       reported in its log, and the test passes or fails on the rate alone.
   * - CR5
     - A barrier op that decode rejects, or any barrier op in a build without
       the engine, is counted at acceptance and never passes E2. The next
       setup then holds PREADY low for good, which blocks the drain and every
       register. Found in review of the held setup.
     - high
     - Barrier ops are counted only as the port takes them in with the engine
       built, where every barrier opcode decodes without error and reaches E2
       (a bad id is answered in E2). Without the engine a setup write
       completes at once with PSLVERR.
     - ``barrier_setup_error``, ``barrier_setup_absent`` (``nosync``,
       ``base``), ``sync_absent``, ``regs`` on ``nosync`` and ``base``.
   * - DR32
     - A request flit sent without a credit was dropped only when the FIFO
       was full. On a FIFO with room it was taken in, so the credit count
       went past the FIFO depth, and a barrier flit dropped at a full FIFO
       was still counted for the setup order, holding back every later
       setup.
     - high
     - amu_ports takes a flit only while the fabric holds a credit by our
       count. Any other flit is dropped, sets the PROTOCOL error bit and
       returns no credit, and the barrier count is taken from the flits it
       takes in.
     - ``barrier_setup_dropped`` (a flit at a full FIFO). A flit without a
       credit on a FIFO with room: not written yet.
   * - DR33
     - A setup write waits for the barrier ops ahead of it, and those can
       wait for request table entries, which wait for response credits.
       While the fabric withholds response credits the APB bus stays held,
       so a CTRL.DRAIN write or an error status read waits as well.
     - low
     - None in the design. The order of a setup after the ops taken in before
       it needs that wait, and the specification states it.
     - ``barrier_setup_apb_wait`` (accesses queued behind a held setup).
   * - DR34
     - With waits parked every unit stayed clocked (the earlier D4), because
       an entry in use counted as work.
     - medium
     - amu_rsp_send counts entries whose WOKEN response waits in the result
       RAM, and the table is work only while it has more entries in use than
       that. Every wake arrives as traffic and enables the units it needs,
       and the monitor's walker keeps the table clocked through the engine's
       busy.
     - ``idle_power`` (with 96 waits parked on 32 keys and lines held),
       ``idle_gate_races_parked``, ``drain_parked_gated``.
   * - IR1
     - Found in review of the issue-stage change. A one-op chain issues its
       op in P2 in cycle t. If the mask cleared the ready bit only at the load
       at the end of t+1, the pick of t+1 would take the line again, and P2 in
       t+2 would issue the stale head a second time.
     - high
     - The mask gates the load at the end of the P2 cycle itself, and P2 also
       checks that the chain is not empty.
     - ``close_one_entry``, ``append_meets_last_issue``. Assertion
       ``P2LineHasChain``. The pipeline model finds an empty P2 pick when the
       mask is switched off.
   * - IR2
     - Found in review of the issue-stage change. With every pick bit a
       cycle late, the forced op and a fill head would each issue a cycle
       later, and the worst snoop case would grow from 25 to 26 cycles.
     - high
     - The Grant register and a snoop in its classify phase load their own
       line's fill-ready and snoop-first bits in the cycle of the event,
       through one decoder each. The forced op and the fill head keep their
       cycle.
     - ``snoop_bound`` (17 cycles), ``close_snoop_contended`` (19 cycles
       worst seen), ``close_after_grant``. The formal snoop-bound tasks.
       The review also found the bound given as 32 cycles in the targets of
       the interface specification, which now cite the 25 cycles stated
       under Snoops.
   * - IR3
     - Found in review of the issue-stage change. A count of held lines
       cannot give STATUS.IDLE: a held line with no traffic must read idle,
       and an Evicting line with an empty table must read busy.
     - medium
     - The held count feeds only the drain. IDLE and the gates' work keep the
       directory's busy bit, registered from the line states.
     - ``close_idle_status`` (IDLE with held lines, and not IDLE with a
       WriteBack outstanding and the table empty), ``idle_power``, ``drain``,
       ``drain_idle_lines``. Assertion ``HeldCount``.
   * - IR4
     - Found in review of the issue-stage change. A release counted a cycle
       late in the Invalid and Evicting count could start an eviction that
       was not needed when the count sat one below the low-water mark.
     - low
     - The release counts its slot as free in its own cycle and takes it back
       a cycle later if the line refetches.
     - ``SpareCount`` assertion under ``evict_hits`` and ``random`` on the
       small build. No port-level test: the specification leaves the time of
       an eviction free.
   * - DR35
     - Found by the mutant review. M05 was waived on the claim that no port
       or assertion could show it. With the mutant, a paused evictor holds a
       stale candidate whose tag copy still names the old line, and on resume
       it can give back the slot under the wrong address.
     - low
     - The waiver was removed. The existing ``EvictLineIsTag`` assertion
       catches the mutant.
     - ``snoop_crosses_writeback`` (M05 in ``make mutants``).
   * - DR36
     - Found by reading the specification against the RTL. A build with
       FETCH_SLOTS of 48 elaborated without a message. Fetch ids 32 to 47
       then alias ids 0 to 15 in the 5-bit REQ and GNT id field, so a Grant
       can land on the wrong slot. FETCH_SLOTS of 3 and WB_IDS outside 2 to
       40 also passed.
     - low
     - Elaboration stops on FETCH_SLOTS that is not a power of two from 2
       to 32 and on WB_IDS outside 2 to 40, as for the other sizes.
     - Checked by hand with Verilator at FETCH_SLOTS 48 and 3 and WB_IDS 64
       and 1. No make target elaborates an illegal size.
   * - DR37
     - Found while the release moved to the snoop tracker's SENT phase for
       the clock. A clean answer that gives up its line and another
       tracker's line read, granted in the same cycle, would give up two
       lines in one cycle, past the single release port and the slot
       counts.
     - high
     - A clean answer that gives up its line is not taken in a cycle in
       which a line read is granted.
     - ``SnoopOneSent`` assertion in every test, the formal snoop bound.
       No test is known to reach the case.
   * - DR38
     - Found by the pipeline model's notes after the same change. While a
       read grant holds back an older clean answer that gives up its line,
       a younger SnpRespData can be picked, and its grant holds the older
       answer again. The older answer needs a cycle with no read grant and
       a free SRSP register, so answers behind it can delay it, while the
       snoop budget counts only answers ahead of it. With the home's
       tracker reuse time of 7 cycles or more a free pair of cycles always
       comes, so the delay is bounded, but not by the budget's count.
     - medium
     - A SnpRespData is not picked while an older SnpResp is ready,
       whether or not that answer gives up its line, so only answers ahead
       can delay an answer. The design notes (Snoop answer order) derive
       25 cycles for a dirty line and 22 for a clean one from that.
     - ``snoop_answer_order`` (default and small builds), which builds the
       case on purpose with the home's tracker reuse at its least. In its
       rounds with no op ahead of the clean snoop it fails when a younger
       SnpRespData reaches SRSP first. With the rule and the assertion taken
       out of a copy of the RTL this check fails on seeds 1 and 2, while the
       worst answer grows only from 12 to 14 cycles, within the bound.
       Assertion ``SnoopDataBehindResp``, which fails in ``snoop_bound``
       when the rule is taken out of a copy of the RTL. The formal snoop
       tasks cannot reach the case (two snoops are never outstanding
       there), as the formal notes say.
   * - DR39
     - Found by planting faults in the pipeline model. E2 forwarding that
       takes E4 ahead of E3, or E5 ahead of both, gives no error, because
       ops in neighbouring stages alternate which one writes, so E3 and E5
       never both hold a write for the op in E2.
     - low
     - None in the model, whose notes list the gap.
     - ``fp_int_mix`` (distances 1 to 4) and the execute unit bench, which
       check the forwarded value at every distance.
   * - DR40
     - Found while the model was brought to the RTL's release timing. The
       tracker may answer in the cycle of the line's last E5 write, while
       the model waits a cycle, so the model's answers are one cycle late
       and its 15-cycle snoop figure is one short for dirty lines.
     - low
     - None. The model notes say so. The design states 25 cycles.
     - ``snoop_bound`` and the formal snoop bound, on the RTL.
   * - DR41
     - Found by a test. A hit to a held line with an empty chain reaches I2
       while P2 holds an op of another line's chain. The fast path ran only
       when P2 was empty, so the hit joined its own chain and answered in 9
       to 11 cycles under FP traffic to other lines.
     - high
     - The fast path takes E1 from an op in P2 that is not firm, and P2 keeps
       that op for the next cycle. An op yields at most 7 cycles in a row,
       and fill heads, forced ops, side-chain ops, a pick with a fill or a
       snooped line waiting and the snoop's lookup and classify cycles keep
       E1. A hit that meets a firm op still takes 9 cycles or more.
     - ``hit_latency_fp_background`` (6 cycles worst over the hits it holds
       to the target, seeds 1 to 6, default and small builds). Pipeline
       model, with yields of its own op and of other lines' ops. Assertions
       ``YieldLimit``, ``FirmClaimWins``, ``YieldKeepsP2``,
       ``IssueSlotTrue``.
   * - HY1
     - Found in review of the DR41 fix. A yield in a snoop's lookup cycle
       holds the op of the snooped line that would have issued there, so the
       release waits a cycle longer for it.
     - medium
     - No yield in a snoop's lookup or classify cycle.
     - ``snoop_bound``, ``snoop_races_hit``. Assertion ``FirmClaimWins``.
   * - HY2
     - Found in review of the DR41 fix. A barrier op or decode error with the
       side chain empty that meets an op in P2 would still join the side
       chain and answer in 9 cycles.
     - medium
     - The fix already let a side-chain op with the side chain empty take E1
       from an op in P2 like a hit. The design notes now say so.
     - No test sends a barrier op or decode error into I2 while P2 holds an
       op. Assertions ``OneIssue`` and ``FirmClaimWins``.
   * - HY3
     - Found in review of the DR41 fix. A yield holds P1 as well, so a run
       of hits delays every table op, not only the one in P2, and an FP add
       that yields through its lane hazard is never counted as a dropped
       pick.
     - low
     - None needed in the design. The design notes say that a run of hits
       delays table issue by up to 7 cycles and that a yield is not a drop.
     - ``cold_line_stream`` reports the drop count where no hits run.
   * - D4
     - The architecture lays out the whole top level at reduced sizes. At
       the least legal sizes the top level still synthesizes to 59,131
       cells flat, over the 40,000 the flow takes in one piece, because the
       execute datapath, the ingress FIFO, the flit registers and the
       table's arrays do not scale with the size parameters.
     - medium
     - ``make pnr`` lays out unit by unit at the reduced sizes from the one
       config and SDC, which the requirements allow past 40,000 cells. The
       execute unit and the line store share one block, so that the RAM
       macros' write address, enable and mask come from the E5 flops as in
       the top level. An inner-unit input that a flop on the same clock tree
       launches in the top level has its minimum input delay referenced to
       a clock pin inside the unit. An input wired from the chip ports
       without a flop keeps the ideal clock edge (DR47). The glue logic of
       ``amu_top`` (about 1,900 cells) is not laid out. The gate-level run
       uses the whole top level's synthesized netlist.
     - ``make pnr`` (results in the README). Laid out alone, the execute
       unit passed and the line store missed hold by 102.6 ps after two
       attempts. ``make gls`` passes.
   * - D5
     - The architecture's fast path issues from I2 only when the request
       finds E1 free, so a hit that meets a chained op of another line in
       P2 cannot answer within its 6 cycles (DR41).
     - high
     - A fast-path request takes E1 from a P2 op that is not firm, and P2
       keeps that op for the next cycle, as DR41 gives.
     - As for DR41.
   * - D6
     - The architecture lets the forced op of a snooped line issue first, at
       top priority, and answers every snoop within 32 cycles, so a hit that
       meets the forced op in P2 or the snoop hold cannot answer within its
       6 cycles (DR48, DR50). Four snoops to held dirty lines, each with an
       op waiting, beside runs of 7 hits one free cycle apart, leave the
       snoops one cycle in 8. Their four forced ops alone need four such
       cycles, so with one issue slot the last answer comes 35 cycles or
       more after its Snoop, and 32 cycles and the hit target cannot both
       hold.
     - high
     - Every claim on E1 gives way to up to 7 hits in a row (DR50), and the
       stated snoop bound is 256 cycles.
     - As for DR50.
   * - DR42
     - Found by ``make synth`` at full size. The request credit return
       followed the ingress pop in the same cycle, and the pop follows the
       I2 decision, so a 45-gate path ran from a line state flop of the line
       directory to the credit counter in the always-on port, with 6.5 ps
       of setup slack against the 94 ps kept for layout.
     - medium
     - The port registers the pop and returns the credit from that
       register, so the credit loop is 4 cycles. 8 credits still give one
       request per cycle. The specification gives the credit timing.
     - ``same_line_stream`` (1.000 per cycle), ``request_no_credit``,
       ``reset_first_cycle``, ``credit_return``. Assertions
       ``TakenHasCredit``, ``CreditsBounded``. ``make synth``.
   * - DR43
     - Found by ``make synth`` at full size. Paths from the line directory
       into the coherent requester (snoop tracker phase, snoop pin and the
       evictor's pick into the writeback queue counters, and the
       allocation decision into the fetch queue), from the fast-path
       decision into the request table's links, and from the lane enables
       into the line store macros' write enables kept less than the 94 ps
       of setup slack held back for layout.
     - medium
     - The eviction request is registered after the evictor's check, and
       the writeback says it is ready only while an id will be left for
       the request in that register. A miss drives its slot and line on
       the fetch port whatever the allocation decides. The link of a new
       entry is decided from flops. E5 drives a write enable per bank.
     - ``cold_line_stream`` (0.519 per cycle), ``evict_hits``,
       ``snoop_meets_eviction``, the eviction and drain tests on the small
       build, ``exec_unit`` and ``exec_unit_macro`` (unit). ``make synth``.
   * - DR44
     - Found by ``make synth`` after DR43. A snoop tracker in SENT decided
       from the line's chain after the cycle whether the line is fetched
       again, so the fast-path decision reached the tracker phases through
       the append, and eight phase flops missed by up to 27.0 ps.
     - medium
     - The line is closed in SENT, so no op of it issues and the fast path
       never takes a request for it. The tracker reads the chain now or a
       request in I2 pinning the line, both from flops.
     - ``snoop_bound``, ``close_snoop_contended``, ``snoop_forward_progress``
       and assertion ``ReleaseChainNext``, that the chain read from flops
       equals the chain after the cycle on every release. ``make synth``.
   * - RA1
     - Found in review of DR42 before the RTL. With the credit a cycle
       later, a request popped in the cycle its line's Snoop arrives has its
       credit out two cycles after the snoop, so the forward-progress rule
       of the specification, which counted credits up to the cycle after
       the snoop, no longer counted a request that was looked up before it.
     - medium
     - The rule counts credits up to two cycles after the snoop, less the
       CREDIT_RETURN flits up to the cycle after it, which selects at least
       the requests popped by the snoop's cycle. The reference model
       follows it.
     - ``snoop_forward_progress`` (default and small builds) and every
       snoop test, through the reference model. ``snoop_progress_boundary``
       (default and small builds) sweeps the snoop over the credit of the
       first op to the line and fails unless the model carried an op into
       the answer exactly when the test's own count from the ports says one
       is owed. On a copy of the model with its count a cycle early or late
       that cross-check fails. The model's release check alone catches only
       one of those four shifts, because the unit returns no request credit
       three cycles after a snoop.
   * - RB1
     - Found in review of the DR38 fix before the RTL. If victim reads could
       take free read cycles ahead of a snoop read that had not yet waited 4
       cycles, three dirty snoops during a drain could take 34 cycles.
     - medium
     - None needed in the design. A loaded snoop read already goes ahead
       of every victim read, and only op reads refuse it. The design notes
       now state that priority.
     - ``snoop_during_drain`` (three or four dirty snoops with WriteBacks
       going out, default and small builds). Assertion
       ``SnoopHeldReadGranted``.
   * - RB2
     - Found in review of the DR38 fix before the RTL. If a victim read
       counted as a line read for a SnpResp that gives up its line, or a
       GrantAck could take the SRSP register from an answer, a clean answer
       could wait for a whole drain or for every queued GrantAck.
     - medium
     - None needed in the design. A SnpResp waits only for a snoop read's
       grant, and a GrantAck is loaded only when no answer is picked and no
       snoop read is in flight. The design notes now say so.
     - ``snoop_during_drain`` (a clean line snooped while WriteBacks go
       out) and ``snoop_grantack_contention``, default and small builds.
   * - DR45
     - Found after the release. The fabric sends a request flit without a
       credit in the cycle the unit drives a request credit back (the first
       one after link-up, say). The drop check counted that credit as the
       fabric's already, so the flit was taken and answered and its credit
       returned, leaving the fabric 9 credits for 8 entries. GNT, RSP and
       SNP took a beat in their credit's return cycle the same way.
     - medium
     - A credit is the peer's from the cycle after it is driven. The request
       drop check adds the credit on the port, and GNT, RSP and SNP take a
       beat only while their held count exceeds the credit driven in that
       cycle.
     - ``credit_return_cycle_request``, ``credit_return_cycle_snoop``,
       ``credit_return_cycle_grant``, ``credit_return_cycle_rsp``.
       Assertions on each channel's count of spendable credits.
   * - DR46
     - Found after the release. A hit valid as a Grant arrives for another
       line with ops waiting met the fill head firm in P2 and joined its
       chain (9 cycles, and up to 16 in a run of hits). A hit valid in the
       cycle a Snoop of another line arrives waited in I1 while the snoop
       used the CAM (7 cycles).
     - high
     - A fill head yields to hits until a snoop closes its line. The snoop
       lookup has its own CAM search port, and I1 waits only for a line op
       to the snooped line. A run of more than 7 hits still misses (known
       issue).
     - ``hit_beside_fill``, ``hit_beside_snoop``, ``hit_run_beside_fill``
       (known issue, 11 cycles worst). Pipeline model. Assertions
       ``FirmClaimWins``, ``YieldLimit``, ``SnoopSameLineExact``.
   * - HF1
     - Found in review of the DR46 fix before the RTL. With I1 no longer
       held in the lookup cycle, a hit to another line reaches I2 in the
       snoop's classify cycle, where any op in P2 was firm, so it answered
       in 9 cycles where it took 7 before.
     - medium
     - In the classify cycle only an op of the snooped line is firm,
       found by comparing P2's slot with the classify slot.
     - ``hit_beside_snoop`` (6 cycles at every offset). The op of the
       snooped line was still firm in the classify cycle, which DR48
       changes.
   * - HF2
     - Found in review of the DR46 fix before the RTL. The same-line compare
       of the snoop key with the ingress head fed ``dec_ready_o`` and cost
       it 78 ps, and ``dec_ready_o`` loads the ingress head register, which
       keeps only a few ps over the 94 ps kept for layout at full size.
     - medium
     - The compare is made in the capture cycle in the port logic against
       every value the head can take next, and the registered pop selects
       in the lookup cycle.
     - ``make synth`` at full size. Assertion ``SnoopSameLineExact``.
   * - HF3
     - Found in review of the DR46 fix before the RTL. A barrier op carries
       its barrier number in the line field, so it waited in I1 behind a
       Snoop of line address 0.
     - low
     - I1 waits only for a line op.
     - No test sends a barrier op beside a Snoop of line 0. Assertion
       ``NoFetchOfLookedUpLine`` checks the wait of a line op.
   * - DR47
     - Found after the release. The SDC referenced the minimum input delay
       of every inner-unit input to a clock pin inside the unit, but the
       GNT and RSP flits and their take signals into the coherent
       requester, the request flit and its push into the ingress, and the
       barrier setup decoded from APB into the sync engine come from chip
       ports without a flop, and the peer launches them at the ideal edge.
       At the fast corner a fill buffer could take the next cycle's GNT
       beat. The always-on layout block also clocked the registers without
       the clock gate they have in the top level.
     - high
     - Those inputs keep the port delays at the ideal edge. The always-on
       block gates the registers as the top level does. Both units then
       need more hold buffers than the flow's default cap, which is raised
       for them.
     - ``make pnr`` of the ingress, the sync engine, the coherent requester
       and the always-on block.
   * - DR48
     - Found after the release. A single hit whose I2 cycle was a snoop's
       lookup cycle met the op in P2 firm, whatever lines the op and the
       snoop were for, and joined its chain (9 cycles). So did a hit whose
       I2 cycle was the classify cycle of the line of the op in P2, and one
       that met the snooped line's forced op or the pick held for it.
       Twelve FP adds issuing from the table on another line or on the
       snooped line showed it.
     - high
     - The lookup cycle makes no op firm. The forced op, a closed fill head,
       an op of the line being classified and any op while a snoop-first
       bit is set give way to one fast-path op and are then firm. The
       classify forces the line's op that stays in P2. The snoop bound is
       30 cycles. DR49 refines the rule.
     - ``hit_beside_snoop_table``, ``hit_beside_snooped_table``.
       ``hit_pair_beside_snoop`` measures two hits on consecutive cycles.
       Pipeline model. Assertion ``FirmClaimWins``.
   * - DR49
     - Found by ``hit_pair_beside_snoop`` on the first DR48 fix. A hit in a
       snoop's lookup cycle took E1 from the op of the snooped line in P2,
       and that yield counted against the one the op was allowed in the
       classify cycle, so a second hit on the next cycle took 9 cycles.
     - medium
     - The classify cycle makes no op firm, and an op on a snoop's path
       counts only the yields it made while on it. An op of the classified
       line that gives way is forced and joins the path in the next cycle.
     - ``hit_pair_beside_snoop`` (6 cycles on the default build). Assertion
       ``FirmClaimWins``.
   * - RF1
     - Found in review of the DR49 fix, after its RTL. The formal snoop
       proofs still had the depths of the 25-cycle bound, the same fault
       as RV3.
     - high
     - As for RV3.
     - ``make formal``.
   * - RF2
     - Found in review of the DR49 fix, after its RTL. The pipeline model
       did not yet have the classify cycle, the force from the op that
       issues or the yield counted on the path.
     - medium
     - The model follows the rules as for RV4.
     - ``make model``.
   * - RF3
     - Found in review of the DR49 fix, after its RTL. The snoop bound
       text said that an op of the snooped line kept in P2 through the
       classify cycle is forced, which holds only with nothing of its line
       in flight.
     - low
     - The text names the condition and the drop otherwise.
     - ``snoop_races_hit``, ``snoop_forward_progress``.
   * - DR50
     - Found after the DR49 fix, with 12 ADDs of line C issuing one per
       cycle beside a Snoop of a dirty line V. A hit in the snoop hold cycle
       did not take the fast path. A second hit on consecutive cycles met
       the snooped line's forced op firm after its one yield. A hit behind
       two barrier waits met the first of them firm in P2, because the hold
       had pushed it into the side chain and side-chain ops were always
       firm. Each hit joined its chain and answered in 9 cycles, on the
       default and base builds.
     - high
     - One counter for the issue stage counts the cycles in a row in which
       a hit took E1 from a claim, the op in P2 of any kind or the snoop
       hold, and the claim is firm at 7. A hit in the hold makes the snoop
       raise it again. A side-chain op takes E1 from P2 only as the first,
       uncounted yield of a run. The hold and the op in P2 take the free
       cycles in turn (RS1), snooped lines are picked in batches (RS1), and
       P1 fills an empty P2 under the hold (RT1). The snoop bound is 256
       cycles (D6).
     - ``hit_beside_snoop_hold``, ``hit_pair_beside_snooped``,
       ``hit_behind_side_ops``, ``hit_run_beside_snoop``, each failing before
       the fix on both builds. ``snoop_trackers_beside_hits``,
       ``snoop_bound``. Assertions ``FirmClaimWins``, ``YieldLimit``,
       ``SideOpFirstYield``, ``HoldIssueOnTurn``, ``SnoopReadWait``,
       ``SnoopHeldReadGranted``. Cover point ``SnoopedLineWaitsBatch``.
       Pipeline model.
   * - RS1
     - Found in review of the DR50 plan. With hits leaving one cycle in 8,
       release reads of snoop trackers used again and again could take
       every such cycle through the hold, so the op in P2, and the pick of
       a snooped line behind it, waited without bound. Picking snooped
       lines by lowest slot starved a higher slot the same way.
     - high
     - The hold wins a free cycle against an op in P2 at most once for that
       op. Snooped lines are picked in batches.
     - ``snoop_trackers_beside_hits``. Pipeline model. Cover points
       ``P2TurnInHold``, ``SnoopedLineWaitsBatch``.
   * - RS2
     - Found in review of the DR50 plan. Its bound of about 91 cycles left
       out reads ahead at 8 cycles each and trackers used again.
     - medium
     - The bound is derived again in the design notes (Budgets).
     - Abstract cycle model of the free cycles, searched at random (147
       cycles at worst against the stated 256).
   * - RS3
     - Found in review of the DR50 plan. No planned check had more than one
       snoop beside a stream of hits, and the formal snoop tasks have one
       line, so no hit.
     - medium
     - A directed test of four trackers used again beside runs of hits. The
       formal tasks stay at one line, which the formal notes state.
     - ``snoop_trackers_beside_hits``.
   * - RS4
     - Found in review of the DR50 plan. A barrier op in the hold reads
       nothing, yet raised the hold again, and the read-wait assertion and
       the answer-order figures assumed 4 cycles.
     - low
     - Only an op that reads raises the hold again. ``SnoopReadWait``
       allows 5 + 2 x 7 cycles, and the notes give the figures with hits.
     - Assertions ``SnoopReadWait``, ``SnoopHeldReadGranted``.
   * - RT1
     - Found in the second review. With P2 empty the hold also stopped the
       pick, so a standing hold of used-again trackers kept a snooped
       line's forced op out of P2 for good.
     - high
     - P1 picks into an empty P2 under the hold as well.
     - ``snoop_trackers_beside_hits``. Cover point ``P2TurnInHold``.
   * - RT2
     - Found in the second review. Read as written, a barrier op after
       every 6 hits cleared the yield counter, so the op in P2 never became
       firm.
     - medium
     - A side-chain op takes E1 from P2 only while the counter is at 0 and
       not in two cycles in a row.
     - ``side_chain_meets_p2``. Assertion ``SideOpFirstYield``.
   * - RT3
     - Found in the second review. A fill head issued on its turn raised the
       hold again though it reads nothing.
     - low
     - Only an op from P2 that reads raises the hold again.
     - Assertion ``SnoopHeldReadGranted``.
   * - RT4
     - Found in the second review. The revised plan's bound was still too
       low: each read ahead costs two free cycles under the turn.
     - medium
     - As for RS2.
     - As for RS2.
   * - RV1
     - Found in review of the DR48 fix before the RTL. The notes forced
       only an op of the classified line that gave way to a hit. With the
       snoop hold in the classify cycle the op stays in P2 without a yield,
       is not forced, and is dropped for the close in the next cycle, so
       the line is released with none of its waiting ops done.
     - high
     - The classify forces the head whenever no op of the line is in flight
       and none issues in its cycle, judged from the op that issues, so an
       op kept in P2 by a yield or by the hold is forced.
     - Pipeline model, with the hold in the classify cycle reachable.
       Assertion ``ForceOnlyWhenExpected``, cover point
       ``SnoopForcesYieldedOp``.
   * - RV2
     - Found in review of the DR48 fix before the RTL. The notes said both
       that P2 drops its op under the snoop hold and that it keeps it, and
       not whether a hold ends a run of yields. Under the dropping reading
       a forced op dropped by three holds answers 33 cycles after its
       Snoop.
     - medium
     - The notes say that P2 keeps its op and its yield count under the
       hold, as the design does.
     - Assertion ``YieldKeepsP2``. Pipeline model.
   * - RV3
     - Found in review of the DR48 fix before the RTL. The formal depths of
       the snoop proofs were sized for a 25-cycle deadline, so at 30 cycles
       they would check no Snoop and still pass. One sentence of the
       specification still gave 25 cycles.
     - medium
     - The depths are raised to check the same Snoop cycles, and the
       specification gives 30 cycles throughout.
     - ``make formal`` (``snoop_fill``, ``snoop_held``).
   * - RV4
     - Found in review of the DR48 fix before the RTL. The pipeline model
       kept the old firm rule and folded the classify into the lookup, so
       it could not show what a yield in the classify cycle breaks.
     - medium
     - The model has a classify cycle of its own, the one-yield rule and a
       hold that keeps P2 and its count.
     - ``make model``.
   * - RV5
     - Found in review of the DR48 fix before the RTL. The notes said an op
       on a snoop's path is firm only after a hit in the cycle before. The
       yield can also go to a barrier op or decode error, or come before a
       snoop hold, and a lone hit after it then takes 9 cycles.
     - low
     - The notes list both among the remaining misses.
     - ``hit_pair_beside_snoop`` for the pair of hits. The barrier op and
       the hold cases are not tested.
   * - RV6
     - Found in review of the DR48 fix before the RTL. The notes gave the
       head bypass for a line picked in two consecutive cycles. After a
       yield the line is picked again when its held op issues, which is not
       the next cycle, and that reading would issue the op twice.
     - low
     - The notes give the design's rule: a line picked in the cycle its P2
       op issues takes the entry after that op.
     - Assertion ``P2HeadIsLineHead``. ``hit_run_behind_table_op``.
   * - RV7
     - Found in review of the DR48 fix before the RTL. The specification's
       hit target does not name the cases the design still misses.
     - low
     - None in the specification, whose target is the customer's. The
       misses are in the known issues.
     - None.

Home node
---------

HR1 to HR5 come from the review of the home node architecture, each with the
case that broke it. HD1 to HD3 are places where the home node interface
specification departs from that architecture or completes it, and their fix
column gives the decision and its reason. HM rows are findings of the home
node's protocol and pipeline models that changed a rule (*Home node protocol
models* lists every finding), and HS1 is a finding of the system test that
joins Tresco-AMU and the home node. The tests named here are built
with the home node's testbench. A test marked not
written yet does not exist, and its rule is already in the home node
interface specification. Rows that name a model rely on the home node's
protocol or pipeline model under ``make model``.

.. list-table::
   :header-rows: 1
   :widths: 6 34 7 29 24

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - HR1
     - L is Unique at B and A sends ReadShared. The filter is written at A's
       lookup, before B answers. If it records Shared A and B while A is
       granted Unique and B answers Invalid, A writes unseen and a later
       ReadShared reads stale memory. If it records Unique A while B keeps
       Shared, a later ReadUnique never snoops B. ReadOnce of an owned line
       fails the same way.
     - high
     - The update never depends on an answer. ReadShared on owner B records
       Shared A and B and grants Shared, and ReadOnce on owner B records
       Shared B. SnpRespData from a node is judged by the state the lookup
       found.
     - ``hn_owner_snoop_states``. ``make model`` (protocol model).
   * - HR2
     - Two ReadUniques to L in consecutive cycles both miss the CAM in H1,
       because the first is still being allocated in H2, and L gets two
       owners. A request whose CAM hit ends in the same cycle chains behind
       a tracker that is gone, and L hangs. A WriteBack of V in H1 while S4
       picks V as victim becomes active beside the BI tracker and is
       dropped as stale.
     - high
     - H1 also compares its line with the line in H2 and with the victim S4
       moves in that cycle. A request that chains on a tracker ending in the
       same cycle becomes the active tracker itself. The victim check covers
       the lines in H1 and H2.
     - ``hn_same_line_back_to_back``, ``hn_chain_on_ending_tracker``,
       ``hn_writeback_meets_victim``. ``make model`` (pipeline model).
   * - HR3
     - T1 queues an update of set s at S4. T2, for another line of set s,
       reads the bank a cycle later. The update is written to the RAM while
       T2 is in S2, so T2 finds it neither in the write queue nor in its RAM
       data, and T2's whole-set write puts the old set back. T1's line
       leaves the filter while its requester holds it Unique.
     - high
     - A lookup takes the newest update made after its own RAM read,
       wherever that update is. A written update stays in the forwarding
       compare until every lookup that read the bank before it has passed
       S3.
     - ``hn_set_spacing`` (one set at spacings of 1 to 6 cycles, holders
       checked against the reference model). ``make model`` (pipeline
       model).
   * - HR4
     - With the filter full every miss back-invalidates. Four BI trackers
       of about 12 cycles give 0.33 misses per cycle, SRSP carries two flits
       per miss so 0.5 is its ceiling, and waiting lookups that all look up
       again at each BI end flood S1 and starve WB lookups.
     - high
     - Eight BI trackers. Waiting lookups queue, and one is woken, oldest
       first, for each BI end or end of a tracker of its set. The targets
       are 0.75 per cycle for sets with a free way and 0.4 with the filter
       full.
     - ``hn_full_filter``, which reports the rate and the REQ to MRD
       latency.
   * - HR5
     - A WriteBack's tracker ends when MWR takes the write, and then serves
       another line. The write ack comes back about 60 cycles later with an
       error and the tracker's tag, and the capture names the line that
       tracker now holds.
     - medium
     - Every write takes one of 64 write slots, which tags it and keeps its
       line, node, id and opcode until the ack.
     - ``hn_write_error_reused_tracker``, which checks the captured line
       and ``irq_o``.
   * - HD1
     - The architecture gives the WB channel ``WB_TRACKERS`` credits, so
       that every WB flit has a tracker on arrival. That needs a 16-entry
       front FIFO of 636-bit flits.
     - none
     - 4 WB credits, one per FIFO entry, and the head flit waits in the FIFO
       until a WB tracker is free. Nothing is lost or retried either way,
       and the FIFO is a quarter of the size.
     - Not written yet: WriteBacks from several nodes while every WB tracker
       is busy, checking that each is answered once and that no WB credit
       is overrun.
   * - HD2
     - After a memory read error the architecture writes the filter entry
       back as it found it. That state no longer exists once a victim has
       been back-invalidated or holders have been snooped.
     - medium
     - The entry is written back as the lookup left it, with the requester
       removed. The requester keeps no copy after a Grant with error, so
       this never drops a node that may hold the line.
     - Not written yet: a memory read error on a ReadUnique that snooped
       holders and on one that took a victim's way, followed by requests
       from other nodes checked against the reference model.
   * - HD3
     - The architecture drops SnpRespData from a node found Shared as a
       protocol error and changes no tracker. The transaction then waits
       for that node's answer for ever.
     - medium
     - PROTOCOL is set and the data is ignored, but the flit counts as that
       node's answer, so the transaction goes on as if the node had answered
       SnpResp.
     - Not written yet: a Shared holder that answers SnpUnique with
       SnpRespData, checking PROTOCOL, the Grant data and the end of the
       transaction.
   * - HM1
     - A ReadOnce transaction ends with its Grant, and the next transaction
       of the line snoops the same node while that Grant is still on its
       way. A rule of no snoop before the GrantAck that covered every Grant
       would make that GrantAck-less Grant block the line for ever.
     - medium
     - The rule covers only acknowledged Grants. A requester answers a
       snoop that overtakes its ReadOnce Grant as for a line it does not
       hold.
     - ``hn_model_grant_ack_holds_line``. ``make model`` (protocol model).
   * - HM3
     - ReadShared or ReadOnce on owner AMU leave the AMU in the entry after
       it answered Invalid (HR1). A later snoop of the line can reach the
       AMU while its own ReadUnique of the line is outstanding or Retried,
       and the AMU's specification counts that as a protocol error.
     - low
     - None in the home node, which cannot drop the AMU without an update
       that depends on the answer. The AMU answers the snoop as a miss and
       nothing is lost. The Tresco-AMU home port section of the home node
       specification says that the AMU's PROTOCOL bit can be set this way,
       and the system test accepts it.
     - ``hn_model_stale_amu_snoop``. ``make model`` (protocol model).
   * - HM6
     - An update queued in S4 in the cycle before another lookup of the set
       reads the bank is still in the write queue at that read and is
       written after it. The architecture's rule takes only updates made
       after the read, so the lookup would decide on the old set.
     - high
     - A lookup takes the newest update of its set that is still queued,
       whenever it was made, then one written since its read. A lookup of
       the set in S2 holds a new lookup of the same set at S1 for a cycle.
     - ``hn_set_spacing`` (spacing 4 with the bank otherwise idle),
       ``hn_sf_unit``. ``make model`` (pipeline model).
   * - HM7
     - The BI tracker of L ends in the H1 cycle of a request to L, and S4
       takes the freed BI tracker for another victim in the H2 cycle. A
       request that linked to its recorded tail would chain behind a
       tracker of another line.
     - high
     - H2 links only to a tail that is still allocated and not ending. A
       tail that ended in the H1 cycle leaves the line free and the request
       starts itself.
     - ``hn_model_bi_reuse_under_chain``. ``make model`` (pipeline model).
   * - HM8
     - A lookup decides to wait for a way in the cycle in which the last
       tracker of its set ends. That end finds the waiting queue empty, and
       the lookup waits for an end that never comes.
     - high
     - The end's wake is registered and reaches the queue after the push,
       so it wakes that lookup if no older one waits.
     - ``hn_model_wake_in_end_cycle``. ``make model`` (pipeline model).
   * - HM9
     - Every tracker works on L0 and the set holds L1 with no transaction.
       The architecture counts the line in H1 in the victim check, so a
       miss of L0 waits because a request to L1 is in H1. That request is
       Retried, no tracker of the set is left to end, and L0 waits for
       good.
     - high
     - The victim check covers the trackers' lines and the line in H2. A
       request in H1 for the victim chains behind its BI tracker through
       the H1 compare.
     - ``hn_model_victim_in_h1_retried``. ``make model`` (pipeline model).
   * - HS1
     - The AMU's WriteBack of L waits at the home node behind other
       requests. A core's ReadShared snoops the AMU, which answers
       SnpRespData as for a line being given back, and the filter lists the
       AMU as Shared (HR1). A later SnpUnique reaches the AMU before its
       WbAck, the AMU again answers SnpRespData, and the home node flags
       SnpRespData from a node found Shared as PROTOCOL.
     - medium
     - SnpRespData with state Invalid from a node found Shared is ignored
       without an error, and only state Shared sets PROTOCOL. Telling the
       case apart by the node's WriteBack at the home node would still flag
       a node whose WriteBack waits in the mesh for a WB credit, or whose
       WbAck is still on its way.
     - ``hn_snoop_data_while_writeback_waits``, ``hn_random_wb_data``,
       ``hn_err_snoop_data_near_writeback``, ``hn_err_shared_data``,
       ``sys_shared_lines`` on the system test's evict build. ``make model``
       (protocol model).
