Home node design notes
======================

The home node orders the requests to the lines it homes, keeps a snoop filter
of who holds each line, snoops the holders and moves line data between the
requesters and memory. A REQ or WB flit is taken from its front FIFO, decoded
and given a tracker. The tracker joins its line's chain or starts a lookup in
the banked snoop filter, whose fourth stage decides the whole flow and writes
the new set word. The tracker then carries the flow out through the snoop
unit, the memory unit and a line buffer of its own, and ends once every
answer is in. Everything runs on one 533 MHz clock (1.876 ns) with one
asynchronous active-low reset, synchronized in the top level.

What the ports and registers do is given in the Home node interface
specification. These notes cover how we build it, for the designers who
maintain the RTL.

Block diagram
-------------

::

   REQ ──┐                                                          ┌──► RSP
   WB  ──┼──► amu_hn_ports ──► amu_hn_ingress ──► amu_hn_tracker ───┤
   SRSP ─┤    (credits,        (arbitration,      (records, CAM,    │
   MRSP ─┘     front FIFOs,     decode, Retry,     chains, waits,   │
               link-up)         reservations)      amu_hn_flow)     │
                  │                  │                ▲   │         │
                  │                  │                │   ▼         │
                  │                  │             amu_hn_sf        │
                  │                  │             (8 banks, S1 to S4,
                  │                  │ WB data      write queues)   │
                  │                  ▼                              │
                  │             amu_hn_data ◄───────────────────────┤ buffer reads
                  │             (line buffer, merge) ──► GNT, MWR   │
                  │                  ▲                              │
                  ├──► amu_hn_snoop ─┤ snoop data ◄─────────────────┤ fan-out, answers
                  │    (fan-out queue, answers) ──► SNP             │
                  └──► amu_hn_mem ───┘ read data ◄──────────────────┘ MRD, write slots
                       (write slots, MRSP) ──► MRD

   APB4 ──► amu_hn_regs ──► irq_o

Units
-----

Sizes are those of the default build (``SF_SETS`` 2048, ``SF_WAYS`` 8,
``SF_BANKS`` 8, ``REQ_TRACKERS`` 64, ``WB_TRACKERS`` 16, ``BI_TRACKERS`` 8,
``WRITE_SLOTS`` 64, ``RESERVE_SLOTS`` 16). Tracker numbers run from the REQ
pool (0 to 63) through the WB pool (64 to 79) to the BI pool (80 to 87).
Vectors indexed by tracker are 128 bits wide, and the bits above 87 are zero.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - unit
     - job
     - state it owns, default size
   * - amu_hn_pkg
     - widths, opcodes, states, flit and unit structs, register map
     - none
   * - amu_hn_ports, amu_hn_inbound, amu_hn_credit, amu_hn_fifo
     - link-up, inbound credit counts and front FIFOs, outbound credit
       counters, drop of a flit sent without a credit
     - FIFOs of REQ 8 x 60 bits, WB 4 x 636, SRSP 4 x 573, MRSP 4 x 521,
       five 7-bit credit counters
   * - amu_hn_ingress
     - REQ and WB arbitration, decode and error classification, tracker
       pick, reservation check, Retry, WB data to the line buffer
     - reservation queue of 16 entries, Retry queue of 2 flits, H2
       registers (with one WB line of data)
   * - amu_hn_tracker, amu_hn_cam, amu_hn_chain, amu_hn_lookup_queue,
       amu_hn_wait_queue
     - tracker records, line CAM, pools and per-line chains, lookup start,
       waiting lookups, victim check, BI tracker pick
     - 88 records (opcode, node, id, line), CAM of 88 lines with three
       search ports, chain state and next pointers, 64-entry wait queue
   * - amu_hn_flow and its flow_* units
     - the flow of every tracker after its lookup, senders of fan-outs,
       MRD and RESTORE lookups, line buffer read scheduler, RSP sender, end
       pick, flow errors
     - 12 wait bits per tracker, granted state of 64 REQ trackers, snoop
       parameters of 88 trackers
   * - amu_hn_sf, amu_hn_sf_bank, amu_hn_sf_decide, amu_ram_1rw
     - reset sweep, lookup pipeline S1 to S4, forwarding, flow decision,
       victim choice, new set word
     - 8 banks of 256 sets x 656 bits (16K entries of 82 bits), 24
       fakeram7_256x256 macros, a 4-entry write queue and the last written
       word per bank
   * - amu_hn_snoop, amu_hn_snoop_queue
     - fan-out at one SNP per cycle, SRSP answer matching and counting,
       GrantAck hand-off
     - fan-out queue of 88 entries x 96 bits (2 fakeregfile_128x64
       macros) behind a 2-entry head, answer state of 88 trackers
   * - amu_hn_data
     - line buffer writes (WB, memory, snoop data), WriteUnique merge, the
       read that feeds GNT and MWR
     - 128 lines x 512 bits (8 fakeregfile_128x64 macros), 16 WriteUnique
       masks
   * - amu_hn_mem
     - MRD sender, write slots, MRSP read data and write acks
     - 64 write slots (line, node, id, opcode)
   * - amu_hn_regs
     - APB4 registers, error status and first-error capture, counters,
       interrupt
     - NODE_MASK (256 bits), RESERVE_TIMEOUT, error state, six 32-bit
       counters
   * - amu_hn_rr_pick, amu_hn_lowest_one
     - round-robin pick and lowest-one prefix tree used by the tracker
     - pick pointer
   * - amu_hn_top
     - size checks, reset synchronizer, wiring
     - none

A snoop filter entry is 82 bits: state (2), used bit (1), the whole line
address as its tag (42) and the holder field (37). The holder field is four
pointers of a valid bit and a node, or, when its coarse bit is set, one bit per
group of eight nodes in its low 32 bits. Keeping the whole line as the tag
gives every reduced build the same entry type.

Pipeline
--------

A request that misses the filter in a set with a free way reaches MRD in 7
cycles. The stages below are counted from the cycle the REQ flit is valid on
its port, with every FIFO empty and nothing else on the line.

.. list-table:: REQ to MRD
   :header-rows: 1
   :widths: 8 10 22 60

   * - cycle
     - stage
     - unit
     - work
   * - 0
     - port
     - ports
     - flit valid, pushed into the REQ front FIFO
   * - 1
     - H1
     - ingress, tracker
     - head valid from the FIFO register. Arbitration, pop, decode, free
       tracker pick, reservation check. CAM search of the chain tails,
       compare with the H2 allocation and with the victim now in S4
   * - 2
     - H2
     - ingress, tracker
     - allocation register. Record and CAM line written, chain or start
       decided, a started tracker sets its bit in the lookup queue. The
       popped entry's credit is returned on ``req_credit_o``
   * - 3
     - S1
     - tracker, sf
     - lookup queue offers the tracker, bank queue room and same-set check,
       bank RAM read
   * - 4
     - S2
     - sf
     - RAM data out, registered with the lookup
   * - 5
     - S3
     - sf
     - forwarding from the write queue and last written word, tag compare,
       free way, not-recently-used way, requester's pointer found
   * - 6
     - S4
     - sf, tracker, flow, mem
     - decision and new set word into the bank's write queue, victim
       query. The flow starts, and its MRD goes straight to amu_hn_mem,
       which spends the credit and loads its output register
   * - 7
     - port
     - mem
     - MRD valid

.. list-table:: Memory data and snoop data to GNT
   :header-rows: 1
   :widths: 8 46 46

   * - cycle
     - MRSP read data
     - SnpRespData
   * - 0
     - MRSP valid, pushed into its FIFO
     - SRSP valid, pushed into its FIFO
   * - 1
     - head written to the line buffer, mem_done in the same cycle
     - head popped, CAM search of active trackers, registered
   * - 2
     - data bit set, the read scheduler reads the line buffer and spends
       the GNT credit
     - answer matched and counted, data written to the line buffer,
       snp_done for the last answer
   * - 3
     - GNT valid
     - wait bits cleared, the line buffer is read for GNT and, with a slot
       and credit, MWR
   * - 4
     -
     - GNT valid, MWR valid in the same cycle when the read fed both

A GrantAck that ends a transaction frees the line for the next request in
the chain within the cycle it is matched, so the next request's first SNP or
MRD is valid 7 cycles after the GrantAck.

.. list-table:: GrantAck to the next request's first SNP or MRD
   :header-rows: 1
   :widths: 8 14 78

   * - cycle
     - stage
     - work
   * - 0
     - port
     - GrantAck valid on SRSP
   * - 1
     - snoop
     - head popped, CAM search, registered
   * - 2
     - snoop, flow, chain
     - GrantAck matched, the tracker's last wait, so amu_hn_flow_end ends
       it at once. The chain activates the next tracker, which sets its bit
       in the urgent queue
   * - 3 to 5
     - S1 to S3
     - lookup, ahead of any new request
   * - 6
     - S4
     - decision. MRD straight to amu_hn_mem, or the fan-out straight to the snoop
       unit, which sends a precise field's first target in this cycle
   * - 7
     - port
     - MRD or SNP valid

Pipeline rules:

- One flit is accepted per cycle from REQ and WB together. S1 takes one
  lookup per cycle. Chained trackers, woken waiters and RESTORE lookups go
  ahead of new ones.
- A lookup of the set that S2 holds waits one cycle in S1, and a lookup to a
  bank whose write queue is full waits until it has room. Either adds cycles
  to the figures above.
- A coarse holder field always goes through the fan-out queue, so its first
  SNP is valid one cycle later than a precise field's.
- Memory data, snoop data and WB data share the line buffer's one write port,
  and GNT and MWR share its one read port. A done event (mem_done, snp_done)
  is raised in the cycle of its line buffer write, and the flow reads the line
  from the next cycle. A read in the cycle of the write would return the old
  line.
- Every outbound flit leaves from a register loaded in the cycle its credit
  is spent. For GNT and MWR the spend is the line buffer read
  (``buf_rd.valid && buf_rd.gnt`` or ``.mwr``), and amu_hn_data drives the
  ports in the next cycle from the RAM output and a registered header.

Ports and credits
-----------------

amu_hn_ports holds one amu_hn_inbound per inbound channel and one
amu_hn_credit per outbound channel. Both link-up outputs come from one flop,
set in the cycle after amu_hn_sf reports the end of its sweep and never
cleared until reset.

An inbound channel keeps three counts that always add up to its FIFO depth:
credits the peer holds, credits owed to it, and flits queued. The owed count
starts at the full depth, so once link-up is high the first credits out are
the initial grant, one per cycle. A pop adds to the owed count and is returned
in the next cycle when nothing older is owed. A flit that arrives while the
peer holds no credit is dropped (``drop_o``), even if the FIFO has a free
entry whose credit is still owed.

The FIFO (amu_hn_fifo) is a flop array with a registered count, so a flit
pushed into an empty FIFO is at the head a cycle later. That is the timing a
bypass register would give, so the FIFO has no separate bypass.

An outbound counter is held at zero while link-up is low and counts credits
in and sends out after that. ``X_credit_ok_o`` is the counter being nonzero.
Every producer spends a credit with a one-cycle ``X_send`` and drives its own
output register in the next cycle.

Drops on several channels in one cycle make one PROTOCOL event, which names
the first dropped flit of REQ, WB and SRSP. An MRSP flit has no node or line,
so its event carries only the bit. The event is registered.

Ingress
-------

H1 is kept short because the tracker's CAM searches ``h1_line_o`` in the same
cycle. A REQ head may go while the Retry queue has room, and a WB head may go
while a WB tracker is free. When both may go they alternate
(``prefer_wb_q``). A WB flit that finds no WB tracker stays in its FIFO, and
the WB channel is never retried.

Decode marks REQ opcode 3 and WB kind 3 as DECODE errors, and a ReadShared or
ReadUnique from a node whose NODE_MASK bit is 0 as a NODE error. A flit with
an error still takes a tracker, with ``decode_error`` or ``node_error`` set
in the allocation.

The free vector comes registered from the tracker, so the tracker allocated
in H2 still shows free in H1. The ingress masks it with the H2 allocation
before picking the lowest free REQ and WB tracker.

Reservations:

- A Retry puts its node into the reservation queue unless the node is in it
  already or the queue is full. Entries stay in arrival order, with granted
  ones first.
- When a REQ tracker is freed (at most one per cycle), the oldest waiting
  entry is granted at once and its timer loaded with RESERVE_TIMEOUT (0 acts
  as 1). The check in that cycle already counts the grant.
- A REQ from a node with a reservation takes a tracker and removes its entry.
  Any other REQ takes one only while more REQ trackers are free than are
  reserved. The free count is last cycle's, registered, and corrected by the
  tracker freed now and the one allocated in H2, so no adder tree sits in H1.
- One entry leaves per cycle. A taken reservation goes first, else the
  oldest one that has run out, and a second run-out waits a cycle so every
  drop is counted.

A REQ that may not take a tracker is answered Retry. The Retry flit waits in
a two-entry queue until the RSP sender takes it, and a REQ head is held while
that queue is full, whether or not it would be Retried. This keeps a Retry
decided in H1 from being lost when RSP has no credit.

WB data is registered with the allocation and written into the tracker's
line buffer in H2, always taken by amu_hn_data. A WriteUnique writes only its
masked bytes, a WriteBack writes the whole line, and an Evict or an unknown
kind writes nothing.

Tracker
-------

Pools and records
~~~~~~~~~~~~~~~~~

A tracker is allocated in H2 (REQ and WB pools) or in S4 for a victim (BI
pool). Its record holds opcode, node and id, and the CAM holds its line. Both
are written at allocation and are not reset, because every reader qualifies
them with the allocated bit. A BI tracker gets opcode 8 and node and id 0. The
record does not keep the set, way or snoop count of the line. The victim check
compares lines, and the snoop unit counts answers.

The BI pick is made from the next allocated state and registered
(``bi_avail_o``, ``bi_trk_o``), so a BI tracker taken by a victim in one
cycle is not offered in the next, and one freed in a cycle is offered in the
next.

CAM and chains
~~~~~~~~~~~~~~

The CAM compares all 88 lines on three ports: H1 against chain tails, snoop
answers against active trackers, and the victim query against every allocated
tracker. At most one tail and one active tracker match a line.

Requests to one line form a chain. amu_hn_chain keeps per tracker an
allocated bit, a tail bit, an active bit and a next pointer, and updates
head and tail in one place.

- H1 registers a link target: the H2 allocation if it has the same line
  (the newer tail), else the victim moved to a BI tracker in this cycle, else
  the CAM's tail. The CAM cannot see either of the first two yet.
- In H2 the new tracker links behind that target only if the target is still
  allocated and does not end in this cycle. Otherwise it becomes the line's
  active tracker and starts. A tail that ended in H1 is already free in H2
  and may have been taken again by a victim in H2, so checking the allocated
  bit in H2 stops a request from chaining behind the new BI tracker.
- When an active tracker ends, its next pointer (if it was not the tail)
  becomes active in the same cycle. It enters the lookup queue as urgent, or
  starts its flow if it is an error allocation.
- A victim's BI tracker is allocated, active and the tail of its line from
  S4 on, so a request to the victim line accepted after S4 chains behind it.

Error allocations join their line's chain like any other, so that the
GrantAck of their Grant with error finds them through the CAM and the next
request of the line waits for that GrantAck. When such a tracker becomes
active (at once, or from its chain) it is marked pending, and the lowest
pending one a cycle starts its flow through ``error_start`` instead of a
lookup. It never looks up and never wakes a waiter.

Lookup start and waiting
~~~~~~~~~~~~~~~~~~~~~~~~

amu_hn_lookup_queue has a pending bit per tracker in three sets: new (started
in H2), urgent (chain next or woken waiter) and RESTORE. Urgent and RESTORE
lookups are picked round robin ahead of new ones, which have their own round
robin. A pick that the filter does not take is offered again unchanged in
the next cycle.

A lookup whose result is ``wait_way`` goes into amu_hn_wait_queue, oldest
first, with its set. Every tracker end that is not an error allocation wakes
at most one waiter, registered a cycle after the end. A BI end wakes the
oldest waiter of any set, and any other end wakes the oldest waiter of the
ended tracker's set. The set is read from the ended tracker's line in the
cycle after the end, which is still intact because a freed tracker is written
again at the end of that cycle at the earliest. A woken waiter becomes urgent
and looks up again.

The filter asks its victim query in the S4 cycle, so an end in that same
cycle is the only end the waiter could miss. The wake is registered and
reaches the queue after the push, so that end wakes the new waiter if no
older waiter of the set takes it. The queue has 64 entries, one per REQ
tracker, and only REQ trackers wait.

Victim check
~~~~~~~~~~~~

S4 asks whether the line of its chosen victim way is busy. The tracker
answers from the CAM over every allocated tracker and from the line in H2. It
leaves out the line in H1, because the H1 link compare already chains such a
request behind the BI tracker. Counting it as well could hang the set. The
lookup would wait for the flit in H1, that flit could be Retried for want of
a tracker, and no end in the set would come to wake the lookup.

Snoop filter
------------

Banks
~~~~~

A set maps to bank ``set[2:0]`` and to address ``set[10:3]`` in it. Each
bank is one amu_ram_1rw of 256 words of 656 bits, a whole set per word, so a
lookup reads every way in one access and an update writes the whole set back.
The wrapper tiles three fakeram7_256x256 macros side by side in synthesis
and keeps a behavioural array in simulation. It has no write mask, which the
whole-set word makes unnecessary.

After reset every bank writes zero (Invalid) to one address per cycle, all
banks together, so the sweep takes ``SF_SETS`` / ``SF_BANKS`` cycles (256).
``sweep_done_o`` then rises, and no lookup is taken before it.

Lookup pipeline
~~~~~~~~~~~~~~~

- S1 takes a lookup when the sweep is done, its bank's write queue has room,
  and S2 does not hold the same set. It reads the bank.
- S2 registers the RAM data beside the lookup.
- S3 replaces the RAM word by a forwarded word when the bank has one for the
  set. It then compares tags, finds the lowest free way and the lowest way
  whose used bit is clear, and matches the requester against the four
  pointers.
- S4 (amu_hn_sf_decide) registers all of that, decides the flow, builds the
  new set word, puts it in the write queue, and drives ``result_o`` for one
  cycle. The result is never held.

Reads go first. A bank writes the oldest queued word in a cycle in which it
has no read. The queue has four entries. S1 reads a bank only while its
queue has room, S4 adds at most one word per cycle, and every cycle without a
read writes one, so the queue never overflows.

Forwarding
~~~~~~~~~~

A lookup must see the newest update of its set made before its S3, wherever
that update is. We keep this to two sources per bank:

- Every word still in the write queue, whenever it was queued. The newest
  one for the set wins.
- Failing that, the last word written to the RAM, kept in a register. It
  equals the RAM word of its set until that set is written again, so it
  never expires.

Between a lookup's read and its S3 the bank can write at most one word,
because the read cycle itself writes nothing, and a word written in the S3
cycle is still counted in the queue. So one register is enough. The same-set
hold in S1 keeps two lookups of one set at least two cycles apart, so the
update made in S4 is already in the queue when the next lookup of the set
reaches S3, and S3 never needs a forward from S4.

Decision
~~~~~~~~

The decision never waits for a snoop answer. The update written in S4 holds
the holders the transaction will leave.

.. list-table::
   :header-rows: 1
   :widths: 16 20 22 14 14 14

   * - op
     - found
     - snoop
     - data
     - answer
     - new entry
   * - ReadShared, ReadUnique
     - miss
     - none
     - memory
     - Grant Unique
     - Unique, A, needs a way
   * - ReadShared, ReadUnique
     - Unique, owner A
     - none
     - memory
     - Grant Unique
     - kept, used set
   * - ReadShared
     - Unique, owner B
     - SnpShared to B
     - owner, else memory
     - Grant Shared
     - Shared, A added
   * - ReadUnique
     - Unique, owner B
     - SnpUnique to B
     - owner, else memory
     - Grant Unique
     - Unique, A
   * - ReadShared
     - Shared
     - none
     - memory
     - Grant Shared
     - Shared, A added
   * - ReadUnique
     - Shared
     - SnpUnique to the holders without A, none when A is the only one
     - memory at once
     - Grant Unique
     - Unique, A
   * - ReadOnce
     - Unique, owner B
     - SnpShared to B
     - owner, else memory
     - Grant Invalid
     - Shared, B
   * - ReadOnce
     - anything else
     - none
     - memory
     - Grant Invalid
     - unchanged
   * - WriteUnique
     - hit
     - SnpUnique to every holder, A included
     - own bytes over owner data, else masked
     - Comp
     - freed
   * - WriteUnique
     - miss
     - none
     - own bytes, masked write
     - Comp
     - none
   * - WriteBack
     - Unique, owner A
     - none
     - own line
     - WbAck
     - freed
   * - WriteBack
     - anything else
     - none
     - dropped, ``stale``
     - WbAck
     - none
   * - Evict, RESTORE
     - A in a precise field
     - none
     - none
     - WbAck (Evict)
     - A removed, freed when empty
   * - Evict, RESTORE
     - anything else
     - none
     - none
     - WbAck (Evict)
     - none

Holder updates:

- A is added in the lowest free pointer. With four pointers in use the field
  turns coarse with the groups of all five nodes, and a coarse field gains
  A's group bit. A that is already a holder leaves the field as it is.
- Removal clears A's pointer. A coarse field is never changed by a removal.
- The result names the snoop targets (the found holders for WriteUnique,
  else the holders without A) and the requester to exclude, which is set for
  everything but WriteUnique. A coarse field is expanded by the snoop unit.
- Entries written Unique, Shared with A added, or kept get their used bit
  set. When every way of the set would then be used, the other ways' used
  bits are cleared.

Victim choice
~~~~~~~~~~~~~

A ReadShared or ReadUnique that misses takes the lowest Invalid way. With no
Invalid way it takes the victim chosen in S3, the lowest way whose used bit
is clear, provided the tracker reports that line not busy and a BI tracker
is free. The new entry is then written in the victim's way, and the result
carries the BI tracker, the victim's line, state and holders. The BI tracker
starts in that cycle. Otherwise the result is ``wait_way``, nothing is
written, and the tracker queues the lookup.

The victim line is queried in S4 from its registered line, because a compare
with every tracker line does not fit in S3 behind the tag compare. Only that
one way is offered, so a lookup whose not-recently-used line is busy waits
even if another way's line is free.

Flows
-----

amu_hn_flow keeps a set of wait bits per tracker. Its start (the lookup
result, a victim, or an error allocation) sets them, events clear them, and
the tracker is done once none is left.

.. list-table::
   :header-rows: 1
   :widths: 16 44 40

   * - bit
     - set by
     - cleared by
   * - snoop_wait
     - a result with snoops, a victim start
     - snp_done
   * - read_later
     - a REQ result whose data may come from the owner
     - snp_done, which sets mem_wait when no data came, or data and
       mwr_owed when it did
   * - mem_wait
     - a result that reads memory at once, or read_later without data
     - mem_done
   * - data
     - mem_done (also with an error), owner data, a REQ error start
     - end
   * - gnt_owed
     - every REQ start
     - the Grant's line buffer read
   * - gnt_error
     - a REQ error start, mem_done with an error
     - end
   * - gack_wait
     - the Grant's read, except for a ReadOnce
     - a matching GrantAck
   * - mwr_owed
     - a WriteUnique or owner WriteBack result, snoop data for a REQ or BI
       tracker
     - the MWR's line buffer read
   * - mwr_masked
     - a WriteUnique result
     - snoop data, end
   * - answer_owed
     - a WriteBack or Evict result, a WB error start, a WriteUnique's MWR
       read
     - the WbAck or Comp sent
   * - restore_wait
     - mem_done with an error
     - the RESTORE lookup passing S4

A Grant may be read once it is owed, its data bit is set and no snoop or
memory wait is left. An MWR may be read once it is owed and no snoop wait is
left. So a Grant that depends on snoops waits for the last answer, and a
Grant and MWR of the same snoop data go out from the same read when both
credits and a write slot are there.

Per flow, this gives:

- ReadShared or ReadUnique on a miss, on Shared or on its own line reads
  memory at S4 and ends at its GrantAck. It is granted 3 cycles after the
  read data, or after the last snoop answer when that comes later (ReadUnique
  on Shared).
- A request on an owner B waits for B's answer. With data, the Grant and the
  MWR are read from the snoop data and the tracker ends after the GrantAck
  and the MWR read. Without data, the snp_done also sends the MRD. A read
  from S4 goes first when both want the MRD sender in one cycle, and the
  other waits as pending.
- A ReadOnce ends with its Grant (and its MWR, if the owner gave data).
- A WriteBack or Evict sends its WbAck once the lookup has decided, because
  its data is already in the buffer. A WriteBack from the owner also owes its
  MWR. A stale WriteBack owes only the WbAck.
- A WriteUnique owes a masked MWR. Holder data clears mwr_masked, so the
  merged line is written whole. The Comp is owed from the MWR read, so it
  leaves after the MWR is valid.
- A BI tracker waits for every answer and owes an MWR only if a holder gave
  data. It sends no answer.
- An error allocation on the REQ pool owes a Grant with error at once and
  waits for its GrantAck. On the WB pool it owes a WbAck.
- A read error sets gnt_error and restore_wait. The Grant with error goes
  out when the Grant would have, and a RESTORE lookup is sent through its own
  sender. RESTORE takes no way and snoops nobody, and removes the requester
  from a precise field. The tracker ends after the GrantAck (none for a
  ReadOnce) and the RESTORE's S4.

Senders
~~~~~~~

Fan-out, MRD and RESTORE requests each go through an amu_hn_flow_send. A
request may go out directly in the cycle it is made. A refused request is
held on the output, and a request that finds the output busy waits as a
pending bit. The held slot refills from the pending bits before a direct
request, so pending requests get every other turn under a stream of direct
ones. When a lookup with snoops and a victim start in one cycle, the
requester's fan-out goes directly and the BI tracker's waits as pending. A
direct victim fan-out takes its line from the result, because the BI record
is written in that cycle.

The line buffer read scheduler (amu_hn_flow_read) takes one read per cycle,
round robin over the trackers that can go. GNT candidates count only while a
GNT credit is held, and MWR candidates only while an MWR credit and a free
write slot are there, so a tracker that cannot go never blocks one that can.
A read that feeds MWR takes the offered write slot in the same cycle
(``slot_take_o``).

amu_hn_flow_rsp sends Retries from the ingress and the WB trackers' WbAck or
Comp on RSP. The two take turns when both wait.

Ends
~~~~

At most one tracker ends per cycle. A GrantAck that clears a tracker's last
wait ends it in the GrantAck's own cycle, because the next request of its
line has a latency target. Other done trackers are picked round robin. A done
tracker passed over in one cycle goes first in the next, and the GrantAck's
tracker then waits a cycle as done.

GrantAck matching
~~~~~~~~~~~~~~~~~

A GrantAck comes from the snoop unit with the CAM result for its line. It
matches when the line has an active tracker that waits for a GrantAck and the
tracker's node and id are the GrantAck's node and id. Any other
GrantAck, that of a ReadOnce included, sets PROTOCOL and changes no tracker.

Snoop unit
----------

Fan-out
~~~~~~~

amu_hn_snoop takes every fan-out request (``fanout_ready_o`` is the queue not
full, and it never is, because each tracker has at most one fan-out). The
fan-out queue holds the tracker, kind, line, targets and excluded node, 96
bits, in an amu_ram_1r1w behind a two-entry head buffer. A push bypasses the
RAM while nothing older is in it or leaving it.

The head's targets are listed per node. A precise field lists its pointers at
positions 0 to 3. A coarse field lists every node of each set group whose
NODE_MASK bit is 1. The excluded node is left out of both. A cursor walks the
list upwards, one SNP per cycle while an SNP credit is held, and the head
leaves after its last target. Every target of one tracker is sent before the
next tracker's.

A precise fan-out that finds the queue empty sends its first target in its
own cycle, so the first SNP is valid in the cycle after S4. It joins the
queue only if targets are left. A coarse field always goes through the queue,
because the 256-node pick is too deep for that path.

A fan-out with no target at all (a coarse field whose nodes are all masked
or excluded) leaves the queue at once and is reported done. A head with
nothing left to send leaves only in a cycle in which no answer ends a
fan-out, so that at most one done is given per cycle.

Answers
~~~~~~~

An SRSP head is popped into a register together with the CAM's answer for
its line (the line's active tracker), and checked in the next stage.

- A GrantAck goes to the flow with the CAM result.
- A SnpResp or SnpRespData is expected when the line's active tracker has a
  fan-out in progress and, for a precise field, the node is one of its sent
  and not yet answered pointers. For a coarse field it is expected when the
  node is in a set group, is marked in NODE_MASK, is not excluded, and the
  tracker has an answer outstanding.
- An expected answer decrements the tracker's outstanding count. The last
  one, once every target is sent, raises ``snp_done`` with ``got_data``.
- SnpRespData writes the line buffer, with the merge flag for a WriteUnique.
  It waits when the buffer gives the write port to memory data. SnpRespData
  from a node that the lookup found Shared is not written and still counts
  as that node's answer, so the fan-out can end. It sets PROTOCOL only with
  state Shared.
- An unexpected answer and an SRSP of kind 3 set PROTOCOL and are dropped.

The filter update never waits for an answer, so the state field of an
answer is used only for that check. With a coarse field a node answering
twice before the rest are in is counted twice. The specification leaves the
outcome of that case open.

Line buffer
-----------

amu_hn_data holds one line per tracker, 128 lines of 512 bits in an
amu_ram_1r1w with byte lanes (eight fakeregfile_128x64 macros). The lines
above 87 are not used.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - port
     - use
   * - write, WB
     - WB data from H2, with its byte enables. Top priority and never held
   * - write, memory
     - MRSP read data for a REQ tracker, whole line
   * - write, snoop
     - SnpRespData, whole line, or the bytes outside the WriteUnique mask
       when merging
   * - read
     - one read per cycle, feeding GNT, MWR or both in the next cycle

Memory and snoop data take turns when both wait, and both wait while WB data
is written. The byte enables of a WB tracker's WB data stay as its
WriteUnique mask until its next WB data (all ones for a WriteBack). That mask
drives the merge write and the mask of a masked MWR, and an unmasked MWR has a
mask of all ones.

A WriteUnique therefore builds its line in place. Its own bytes are written
at H2. Holder data, when it comes, fills only the other bytes, and the MWR
is then a whole line. Without holder data the MWR carries the WriteUnique's
own mask.

The header of each read (node, id, state and error for GNT, slot, line and
mask for MWR) is registered beside the RAM read, so both flits leave from
flops and the RAM output.

Memory unit
-----------

MRD requests come from the flow's MRD sender. ``mrd_ready_o`` is the MRD
credit, and the output register is loaded every cycle, so one read can leave
per cycle. The tag is the tracker.

Each MWR takes a write slot in the cycle of its line buffer read. The slot
keeps the write's line, node, id and opcode until its ack, for the error
capture, because the tracker may end and serve another line before that. The
free slot is picked from flops a cycle ahead (``slot_avail_o``,
``slot_free_o``). Both candidates, with and without the offered slot, are
computed from flops, and a take only selects between them. A slot freed by an
ack is offered from the next cycle.

MRSP heads are handled as follows:

- Read data is written to the tracker's line buffer and popped once the
  buffer takes it. ``mem_done`` is raised in that cycle.
- Read data with an error is popped at once, written nowhere, and raises
  ``mem_done`` with the error.
- A write ack frees its slot. With an error it raises MEM_WRITE with the
  slot's record. An ack for a free slot, or with a tag beyond the slots,
  raises PROTOCOL.

Registers
---------

.. list-table::
   :header-rows: 1
   :widths: 14 24 62

   * - offset
     - register
     - implementation
   * - 0x000
     - ID
     - constant 0x484E0001
   * - 0x004, 0x008
     - PARAM0, PARAM1
     - constants from the build's parameters
   * - 0x00C
     - STATUS
     - sweep done, busy (any tracker allocated, from the registered
       allocated bits), ``WRITE_SLOTS``
   * - 0x010
     - RESERVE_TIMEOUT
     - 16 bits, 1,024 after reset. The ingress sees 1 for a value of 0
   * - 0x020, 0x024
     - ERR_STATUS, ERR_IRQ_EN
     - five sticky bits, write one to clear, and their enables. A new error
       wins over a clear of its bit in the same cycle
   * - 0x028 to 0x030
     - ERR_CAPTURE0 to 2
     - first error: valid, bit index, opcode, id, node, line. Writing 1 to
       bit 31 re-arms it, and an error in that cycle is captured
   * - 0x040 to 0x05C
     - NODE_MASK0 to 7
     - 256 bits, all ones after reset, to the ingress and the snoop unit
   * - 0x080 to 0x094
     - counters
     - six 32-bit counters, wrapping, cleared by reset only

PREADY rises in the cycle after the sweep ends, together with link-up, and
every transfer after that completes in its first access cycle. Read data and
PSLVERR are driven only in an access cycle. PSTRB and PPROT are not used.
``irq_o`` is a register loaded every cycle with the OR of the ERR_STATUS bits
whose ERR_IRQ_EN bit is set.

The five error sources are the ports, the ingress, the tracker (flow), the
snoop unit and the memory unit. Every event sets its bits, and the capture
takes the lowest source with an event, and the lowest bit of that event. The
lookup, miss, back-invalidation and stale WriteBack counts come from S4, the
Retry and reservation time-out counts from the ingress.

In the flow, a read error and a stray GrantAck can meet in a cycle. Each kind
has a one-event slot that holds it until the output is free, and the kinds
take turns. A second event of a kind whose slot is full is dropped, because
its status bit is already on the way and the capture keeps the first error.

Differences from the architecture
---------------------------------

The RTL follows the home node architecture and the rules of the Home node
interface specification. It departs from the architecture in these points:

- Victim choice. The architecture takes the not-recently-used way that no
  tracker holds or waits for. We offer one way only, chosen in S3, and check
  its line in S4 against every allocated tracker and the line in H2. A busy
  line makes the lookup wait even if another way's line is idle. A compare of
  every way against every tracker line does not fit behind the tag compare,
  and the tracker records keep no set or way, so there is no per-way busy
  vector.
- The line in H1. The architecture checks the victim against the lines in H1
  and H2 and also has H1 compare its line with the victim. We keep only the
  H1 compare, which chains the request behind the BI tracker. Home node
  protocol models shows that counting the line in H1 in the victim check can
  hang the set.
- Forwarding. The architecture forwards from a stage ahead and keeps a
  written update in the compare until every earlier reader has passed S3. We
  hold a same-set lookup in S1 for a cycle instead, compare every queued
  update, and keep the last written word per bank with no time limit. The
  write queue has four entries, where the pipeline model used two.
- Failed memory read. The architecture writes the entry back as it found it.
  We send a RESTORE lookup that removes the requester from the entry the
  lookup left, as the specification requires. A coarse field is left as it
  is, which still names every node that may hold the line.
- Error allocations. The architecture does not say whether a DECODE or NODE
  error is ordered with its line. It takes a tracker and joins its line's chain, and starts
  without a lookup when it becomes active. Its GrantAck then finds it through
  the CAM, and the line is not served again before that GrantAck.
- WB credits. The WB FIFO has 4 entries and 4 credits, not
  ``WB_TRACKERS``. Its head waits in the FIFO for a WB tracker, as the
  specification states. Credits equal to ``WB_TRACKERS`` would need a
  16-entry FIFO of 636-bit flits, and nothing is lost or retried either way.
- Retry queue. The ingress holds Retry flits in a two-entry queue and stops
  taking REQ while it is full, so a Retry decided in H1 waits for an RSP
  credit without being lost.
- A tail that ends. Home node protocol models has H1 treat a hit on a tail
  that ends in its own cycle as a miss. We decide it in H2, where a tail
  counts only if it is still allocated and does not end in that cycle. This
  covers the same case and also a tail that ends in H2.

Unit interfaces
---------------

Types are from amu_hn_pkg. Every unit also has ``clk_i`` and ``rst_ni``
(the synchronized reset). Each table lists the signals between two units,
named as in amu_hn_top.

.. list-table:: amu_hn_ports and amu_hn_ingress
   :header-rows: 1
   :widths: 30 14 20 36

   * - signal
     - from
     - type
     - meaning
   * - req_head_valid, req_head
     - ports
     - hn_req_flit_t
     - REQ FIFO head
   * - req_pop
     - ingress
     - logic
     - REQ head accepted (H1)
   * - wb_head_valid, wb_head
     - ports
     - hn_wb_flit_t
     - WB FIFO head
   * - wb_pop
     - ingress
     - logic
     - WB head accepted (H1)

.. list-table:: amu_hn_ingress and amu_hn_tracker
   :header-rows: 1
   :widths: 30 14 20 36

   * - signal
     - from
     - type
     - meaning
   * - trk_free
     - tracker
     - [127:0]
     - free trackers, registered, so an H2 allocation shows busy a cycle
       later
   * - h1_valid, h1_line
     - ingress
     - logic, line_addr_t
     - H1 CAM query, a flit is popped in this cycle
   * - alloc
     - ingress
     - hn_alloc_t
     - H2 allocation, taken every cycle, with the error flags
   * - retry_valid, retry_flit
     - ingress
     - hn_rsp_flit_t
     - head of the Retry queue
   * - retry_ready
     - tracker
     - logic
     - the RSP sender takes the Retry

.. list-table:: amu_hn_ingress and amu_hn_data
   :header-rows: 1
   :widths: 30 14 20 36

   * - signal
     - from
     - type
     - meaning
   * - wb_wr
     - ingress
     - hn_wb_wr_t
     - WB data at H2 with its byte enables, never held

.. list-table:: amu_hn_tracker and amu_hn_sf
   :header-rows: 1
   :widths: 30 14 20 36

   * - signal
     - from
     - type
     - meaning
   * - lookup
     - tracker
     - hn_lookup_t
     - S1 request, held until taken
   * - lookup_ready
     - sf
     - logic
     - sweep done, queue room, not the set in S2
   * - result
     - sf
     - hn_sf_result_t
     - S4 decision, one cycle, never held
   * - bi_avail, bi_trk
     - tracker
     - logic, trk_t
     - a free BI tracker, registered
   * - victim_query_valid, victim_query_line
     - sf
     - logic, line_addr_t
     - S4 asks about its victim line
   * - victim_line_busy
     - tracker
     - logic
     - that line has a tracker or is in H2

.. list-table:: amu_hn_tracker and amu_hn_snoop
   :header-rows: 1
   :widths: 30 14 20 36

   * - signal
     - from
     - type
     - meaning
   * - fanout
     - tracker
     - hn_fanout_t
     - one tracker's snoops: kind, line, targets, excluded node, found
       state, opcode
   * - fanout_ready
     - snoop
     - logic
     - fan-out queue not full
   * - srsp_cam_line
     - snoop
     - line_addr_t
     - line of the SRSP head
   * - srsp_cam
     - tracker
     - hn_cam_result_t
     - that line's active tracker
   * - snp_done
     - snoop
     - hn_snp_done_t
     - every answer of a fan-out is in, and whether data was written
   * - gack
     - snoop
     - hn_gack_t
     - a GrantAck with its CAM result, node, id and line

.. list-table:: amu_hn_tracker and amu_hn_mem
   :header-rows: 1
   :widths: 30 14 20 36

   * - signal
     - from
     - type
     - meaning
   * - mrd_req
     - tracker
     - hn_mrd_req_t
     - memory read of a tracker's line, held until ready
   * - mrd_ready
     - mem
     - logic
     - an MRD credit is held
   * - mem_done
     - mem
     - hn_mem_done_t
     - read data written, or a read error
   * - slot_avail, slot_free
     - mem
     - logic, slot_t
     - the offered free write slot, registered
   * - slot_take
     - tracker
     - hn_slot_take_t
     - slot taken by an MWR read, with line, node, id and opcode

.. list-table:: amu_hn_tracker and amu_hn_data
   :header-rows: 1
   :widths: 30 14 20 36

   * - signal
     - from
     - type
     - meaning
   * - buf_rd
     - tracker
     - hn_buf_rd_t
     - one line buffer read, with the GNT and MWR headers. Its valid with
       ``.gnt`` or ``.mwr`` is the send of that channel

.. list-table:: Writes into amu_hn_data
   :header-rows: 1
   :widths: 30 14 20 36

   * - signal
     - from
     - type
     - meaning
   * - mem_wr
     - mem
     - hn_buf_wr_t
     - read data, held until ready
   * - mem_wr_ready
     - data
     - logic
     - memory data written in this cycle
   * - snp_wr
     - snoop
     - hn_buf_wr_t
     - snoop data with its merge flag, held until ready
   * - snp_wr_ready
     - data
     - logic
     - snoop data written in this cycle

.. list-table:: amu_hn_ports and the other units
   :header-rows: 1
   :widths: 30 14 20 36

   * - signal
     - from
     - type
     - meaning
   * - sweep_done
     - sf
     - logic
     - sweep ended, link-up rises in the next cycle
   * - srsp_head_valid, srsp_head, srsp_pop
     - ports, snoop
     - hn_srsp_flit_t
     - SRSP FIFO head and its pop
   * - mrsp_head_valid, mrsp_head, mrsp_pop
     - ports, mem
     - hn_mrsp_flit_t
     - MRSP FIFO head and its pop
   * - snp_credit_ok, snp_send
     - ports, snoop
     - logic
     - SNP credit held, and its spend
   * - mrd_credit_ok, mrd_send
     - ports, mem
     - logic
     - MRD credit held, and its spend
   * - gnt_credit_ok, mwr_credit_ok
     - ports
     - logic
     - GNT and MWR credit held, to the read scheduler
   * - gnt_send, mwr_send
     - top
     - logic
     - spends, decoded from ``buf_rd``
   * - rsp_credit_ok, rsp_send
     - ports, tracker
     - logic
     - RSP credit held, and its spend

.. list-table:: amu_hn_regs and the other units
   :header-rows: 1
   :widths: 30 14 20 36

   * - signal
     - from
     - type
     - meaning
   * - released
     - reset sync
     - logic
     - reset released
   * - sweep_done, busy
     - sf, tracker
     - logic
     - STATUS bits
   * - node_mask
     - regs
     - node_vec_t
     - to the ingress and the snoop unit
   * - reserve_timeout
     - regs
     - [15:0]
     - to the ingress, never 0
   * - err
     - each unit
     - hn_err_evt_t [5]
     - error events by hn_err_src_e
   * - cnt
     - sf, ingress
     - hn_cnt_evt_t [2]
     - counter events, [0] filter, [1] ingress

.. list-table:: amu_hn_tracker and amu_hn_flow (inside the tracker)
   :header-rows: 1
   :widths: 30 14 20 36

   * - signal
     - from
     - type
     - meaning
   * - rec
     - tracker
     - hn_rec_t [128]
     - opcode, node, id and line of every tracker
   * - result
     - tracker
     - hn_sf_result_t
     - S4 result, without waits and RESTORE results
   * - error_start
     - tracker
     - hn_trk_evt_t
     - an error allocation that has become active
   * - restore, restore_ready
     - flow, tracker
     - hn_trk_evt_t
     - RESTORE lookup request, always taken
   * - restored
     - tracker
     - hn_trk_evt_t
     - that RESTORE lookup has passed S4
   * - end
     - flow
     - hn_trk_evt_t
     - tracker ends in this cycle, at most one

The snoop, memory, line buffer and RSP ports of amu_hn_tracker pass straight
through to amu_hn_flow. The CAM answer for SRSP and ``busy_o`` stay in the
tracker.

Assertions
----------

Each unit checks its own handshakes and invariants with the macros of
amu_assert.svh. The main ones:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - unit
     - checks
   * - amu_hn_top
     - GNT and MWR sends only with a credit and valid in the next cycle, no
       mesh flit before link-up, trackers beyond the pools never free
   * - ports, inbound, credit, fifo
     - credits conserved (held plus owed plus queued equals depth), no
       credit before link-up, link-up stays, no send without a credit, no
       outbound count past 127, FIFO neither overflows nor underflows
   * - ingress
     - one pop per cycle, allocation of a free tracker in its pool, one REQ
       tracker freed per cycle, reservation counts match the queue, queue
       packed with granted entries first, free count exact, Retry flit held
   * - tracker, chain, cam
     - one active tracker per line, chain next on the same line and
       allocated, one tail and one active match per line, lookup only of an
       active tracker and one at a time, wait queue has room and holds each
       tracker once, victims go to the BI pool and were queried in the result
       cycle
   * - flow and flow_*
     - starts on idle trackers, done events only when expected, one Grant per
       REQ tracker and one answer per WB tracker, every REQ tracker granted
       and every WB tracker answered before its end, one end per cycle, no
       end with work left, sender outputs held until taken
   * - sf, sf_bank, sf_decide
     - no lookup during the sweep, one hit way, requester in one pointer,
       result 3 cycles after S1, write queue never overflows, sweep alone on
       the RAM, Unique entries precise with one holder, coarse fields only
       in the group bits, RESTORE snoops nothing and takes no way
   * - snoop, snoop_queue
     - fan-out never refused and only to an idle tracker, excluded node
       never snooped, SNP only after a send, every answer counted before
       done, data write held until ready, queue never overflows
   * - data
     - one write per cycle, merge and masked MWR only for WB trackers, held
       writes stable, WB data only to the WB pool
   * - mem
     - take only of the offered free slot, offered slot free, MRD held until
       ready, read done only with its buffer write
   * - regs
     - APB setup then access, access held until PREADY, PREADY stays, irq_o
       follows the status by one cycle, capture bit index in range

Budgets
-------

The RTL is designed for these targets. Whether they are met is a result of
synthesis and test, and is not given here.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - target
     - what the pipeline gives
   * - REQ to MRD on a miss, at most 8
     - 7 cycles (H1, H2, S1 to S4, output register). No stage may grow.
   * - MRSP to GNT, at most 4
     - 3 cycles (buffer write, buffer read, GNT register)
   * - SnpRespData to GNT, at most 4
     - 4 cycles, one more than memory data for the CAM search of the answer
   * - GrantAck to the next request's first SNP or MRD, at most 8
     - 7 cycles, because the GrantAck end is taken in its own cycle and the
       next tracker's lookup goes ahead of new ones
   * - one SNP per cycle
     - the fan-out head sends one target per cycle and the bypass keeps the
       first SNP of a precise field in the cycle after S4
   * - throughput
     - one acceptance, one lookup, one line buffer read and one end per
       cycle. A tracker is held from H2 to its end with no cycle beyond the
       latencies above, which is what the tracker counts of the
       architecture's budget assume.
