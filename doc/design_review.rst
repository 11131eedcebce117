Tresco-AMU design review
========================

Each row is a case that broke the architecture, worked through by hand step by
step, with its severity, the fix we took and the test or run that covers it.
DR1 to DR14 were found before design work started and DR15 to DR20 in a second
pass over the fixed architecture. D1 to D3 are places where the design departs
from the architecture those cases were found against.

Tests are top-level tests unless marked (unit). A test marked not written yet
covers a part that is not built, and its rule is already in the Tresco-AMU
interface specification.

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
     - ``append_meets_last_issue``. Formal property that every chained entry
       issues: not written yet.
   * - DR2
     - A hit to L is in I2 on the fast path as the evictor picks L. The
       WriteBack leaves without the hit's update, and the hit then writes a
       line being given back.
     - high
     - A line matched in I1 or I2 is pinned, and the evictor skips pinned
       lines.
     - ``evict_hits`` (small build, constant eviction, ownership checks
       of the home model on).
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
       adjacent words. FP lanes: not written yet.
   * - DR5
     - An op reads the RAM in the cycle an older op writes the same word, and
       the writer has left the pipeline by the reader's E2. Neither the RAM
       nor a forward gives the new value.
     - high
     - Forwarding from E3, E4, E5 and a retire register that holds the write
       made in the cycle of the read.
     - ``exec_unit`` (unit), spacing phase: spacings 1 to 6 for integer
       ops. FP spacings: not written yet.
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
       (unit). A wait as the first op: not written yet.
   * - DR8
     - The unit is reset alone while the home and fabric run. Peers keep old
       credits and overflow our buffers, the home still thinks we own dirty
       lines, and an APB write in the first cycle after reset is lost.
     - high
     - Link-up outputs per side, peers zero their credits while low. PREADY
       low until the synchronized reset releases. An APB drain before a
       planned reset. The loss without drain is specified.
     - ``reset_mid_traffic``, ``reset_first_cycle``. ``drain`` is written
       and fails, because the drain is not built.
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
     - ``hit_latency_idle`` after 40 and 1,000 quiet cycles. With gating
       built: not written yet.
   * - DR11
     - FP ops wrote and answered in E5, so an FP hit took 8 cycles, and
       integer ops held behind FP writes missed 6 cycles too.
     - high
     - Every op answers from E3 with its old value and writes in E5.
     - ``hit_latency_opcodes`` (integer and error responses).
       ``hit_latency_fp_background``: not written yet.
   * - DR12
     - Mixed FP and integer ops on one line ran at 0.67 to 0.75 per cycle,
       and FP32 adds to neighbouring elements at 0.5.
     - medium
     - One E5 write stage and lane masks. Only FP adds to the same lane wait,
       one per 3 cycles.
     - ``same_line_stream``. ``same_line_fp_lanes``: not written yet.
   * - DR13
     - One-cycle issue needs a 256-way pick, a head mux, an entry read,
       hazard checks and the chain update, about 2.35 ns against 1.876 ns.
     - high
     - Two-stage issue, P1 picks a line from the registered ready vector and
       P2 reads and advances its head, with a bypass for a line picked twice
       in a row.
     - ``same_line_stream``. Timing of the issue path in ``make synth``: not
       run yet.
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
       test of a snoop meeting an eviction pick: not written yet.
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
       Pending snoop at reset: not written yet.
   * - DR18
     - A wait is parked on a word when the drain starts. Intake has stopped,
       so no write can wake it, and its line has a key and is never evicted.
       A barrier waiter hangs the same way. The drain never completes.
     - high
     - Drain start wakes every monitor key, and while draining a wait that
       would park is answered NOT_PARKED.
     - ``drain_parked_waiter``: not written yet.
   * - DR19
     - The fabric still holds request credits when the drain starts. After
       DRAIN_DONE it spends one on an add, the flit sits in the ingress FIFO,
       and the reset drops it with no response.
     - high
     - The fabric returns every unspent credit with a CREDIT_RETURN flit. The
       drain performs everything in the FIFO and completes only with all
       request credits back and the FIFO empty.
     - ``drain_unspent_credits``: not written yet.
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
       ``drain_unspent_credits``: not written yet.
   * - D3
     - The default build must include FP add and the sync engine.
     - none
     - FP_EN and SYNC_EN default to 0 in amu_top until amu_fp_add and
       amu_sync land, so the default build claims no feature it lacks.
     - ``decode_errors`` and ``regs`` in the build without either. The
       other three builds: not run yet.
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
