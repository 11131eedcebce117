Tresco-AMU interface specification
==================================

Tresco-AMU performs atomic operations for one home slice of a coherent mesh.
Cores and accelerators send it integer atomics, FP adds, barrier arrivals and
waits over a credited request port, and it answers each one on a credited
response port. It works on lines it holds Unique in its own line store, and it
gets and gives back ownership over six channels to the home directory. The
block has one clock (``clk_i``, 533 MHz), one asynchronous active-low reset
(``rst_ni``), APB4 registers and one interrupt.

This document gives everything that can be seen at the ports and registers of
``amu_top``. The reference model and the top-level tests are written from it.
Sizes are the defaults unless a parameter is named.

Byte order is little-endian throughout. Byte ``b`` of a 64-byte line is bits
``[8b+7:8b]`` of a 512-bit line field, and 8-byte word ``w`` of the line is
bits ``[64w+63:64w]``. Address bits ``[5:3]`` select the word, and
``addr[47:6]`` is the line address used on the home port.

Parameters
----------

A build may reduce any size below its default, never raise it. Field widths in
the flits do not change with the parameters.

.. list-table::
   :header-rows: 1
   :widths: 20 10 22 48

   * - parameter
     - default
     - legal values
     - meaning
   * - ``FP_EN``
     - 1
     - 0, 1
     - FP add path built
   * - ``SYNC_EN``
     - 1
     - 0, 1
     - barriers and wait monitor built
   * - ``LINES``
     - 256
     - 8 to 256, power of two
     - lines in the line store
   * - ``ENTRIES``
     - 128
     - 8 to 128, power of two
     - request table entries (requests in flight)
   * - ``FETCH_SLOTS``
     - 32
     - 2 to 32, power of two
     - ReadUnique requests outstanding, ids 0 to ``FETCH_SLOTS``-1
   * - ``WB_IDS``
     - 40
     - 2 to 40
     - writebacks outstanding, ids 0 to ``WB_IDS``-1
   * - ``EVICT_LOW_WATER``
     - 40
     - 2 to ``LINES``/2
     - the evictor runs while Invalid plus Evicting lines are fewer than this
   * - ``FILL_BUFS``
     - 8
     - 2 to 8, power of two
     - fill buffers, and the GNT credits handed to the home
   * - ``BARRIERS``
     - 64
     - 2 to 64, power of two
     - barriers, ids 0 to ``BARRIERS``-1
   * - ``MONITOR_KEYS``
     - 32
     - 2 to 32
     - wait monitor keys, before the limit by ``LINES`` below

Fixed sizes: 32 quiet cycles before idle gating. The wait
monitor scales with the build. It has ``min(MONITOR_KEYS, LINES/2)`` keys and
parks at most ``3 * ENTRIES / 4`` waits (32 keys and 96 waits at the default
sizes), so a small build still keeps a quarter of its entries and half of its
lines free for the operations that wake the waiters.

Ports
-----

Every port is synchronous to ``clk_i``. Flit types are the packed structs of the
shared package ``amu_pkg`` and are laid out below.

.. list-table::
   :header-rows: 1
   :widths: 26 6 18 50

   * - port
     - dir
     - type or width
     - meaning
   * - ``clk_i``
     - in
     - 1
     - the one clock
   * - ``rst_ni``
     - in
     - 1
     - asynchronous active-low reset, released inside through a two-flop
       synchronizer
   * - ``fab_req_valid_i``
     - in
     - 1
     - request flit valid
   * - ``fab_req_flit_i``
     - in
     - ``amu_req_flit_t`` (198)
     - request flit
   * - ``fab_req_credit_o``
     - out
     - 1
     - returns one request credit to the fabric
   * - ``fab_rsp_valid_o``
     - out
     - 1
     - response flit valid
   * - ``fab_rsp_flit_o``
     - out
     - ``amu_rsp_flit_t`` (84)
     - response flit
   * - ``fab_rsp_credit_i``
     - in
     - 1
     - returns one response credit to us
   * - ``fab_link_up_o``
     - out
     - 1
     - fabric side link up
   * - ``home_req_valid_o``, ``home_req_flit_o``, ``home_req_credit_i``
     - out, out, in
     - ``amu_home_req_flit_t`` (47)
     - REQ channel: ReadUnique
   * - ``home_wb_valid_o``, ``home_wb_flit_o``, ``home_wb_credit_i``
     - out, out, in
     - ``amu_home_wb_flit_t`` (561)
     - WB channel: WriteBack with data, Evict without
   * - ``home_srsp_valid_o``, ``home_srsp_flit_o``, ``home_srsp_credit_i``
     - out, out, in
     - ``amu_home_srsp_flit_t`` (561)
     - SRSP channel: GrantAck, SnpResp, SnpRespData
   * - ``home_gnt_valid_i``, ``home_gnt_flit_i``, ``home_gnt_credit_o``
     - in, in, out
     - ``amu_home_gnt_flit_t`` (518)
     - GNT channel: Grant with data, or Grant with error
   * - ``home_rsp_valid_i``, ``home_rsp_flit_i``, ``home_rsp_credit_o``
     - in, in, out
     - ``amu_home_rsp_flit_t`` (7)
     - RSP channel: Retry, WbAck
   * - ``home_snp_valid_i``, ``home_snp_flit_i``, ``home_snp_credit_o``
     - in, in, out
     - ``amu_home_snp_flit_t`` (42)
     - SNP channel: Snoop (invalidate)
   * - ``home_link_up_o``
     - out
     - 1
     - home side link up
   * - ``apb_paddr_i``
     - in
     - 12
     - APB4 byte address
   * - ``apb_psel_i``, ``apb_penable_i``, ``apb_pwrite_i``
     - in
     - 1 each
     - APB4 control
   * - ``apb_pwdata_i``
     - in
     - 32
     - write data
   * - ``apb_pstrb_i``
     - in
     - 4
     - ignored, every write is a full word
   * - ``apb_pprot_i``
     - in
     - 3
     - ignored
   * - ``apb_prdata_o``
     - out
     - 32
     - read data
   * - ``apb_pready_o``
     - out
     - 1
     - transfer complete
   * - ``apb_pslverr_o``
     - out
     - 1
     - unmapped address, or a setup write in a build without the sync engine
   * - ``irq_o``
     - out
     - 1
     - error interrupt, level

PCLK is ``clk_i`` and PRESETn is ``rst_ni``.

Flit formats
------------

Fields are listed MSB first, as packed in ``amu_pkg``. Encodings of opcode,
size and status are given under Operations.

.. list-table:: Request flit ``amu_req_flit_t``, 198 bits
   :header-rows: 1
   :widths: 15 15 10 60

   * - field
     - bits
     - width
     - meaning
   * - ``src``
     - [197:190]
     - 8
     - source, echoed in the response
   * - ``txn``
     - [189:182]
     - 8
     - transaction id, echoed in the response
   * - ``opcode``
     - [181:178]
     - 4
     - operation
   * - ``size``
     - [177:176]
     - 2
     - operand size, log2 of its bytes
   * - ``addr``
     - [175:128]
     - 48
     - byte address, or barrier id for barrier ops
   * - ``data``
     - [127:64]
     - 64
     - operand
   * - ``compare``
     - [63:0]
     - 64
     - compare value (CAS), expected value (WAIT_ADDR), generation
       (WAIT_BARRIER)

.. list-table:: Response flit ``amu_rsp_flit_t``, 84 bits
   :header-rows: 1
   :widths: 15 15 10 60

   * - field
     - bits
     - width
     - meaning
   * - ``src``
     - [83:76]
     - 8
     - source of the request
   * - ``txn``
     - [75:68]
     - 8
     - transaction id of the request
   * - ``status``
     - [67:64]
     - 4
     - status code
   * - ``data``
     - [63:0]
     - 64
     - returned value

.. list-table:: Home port flits
   :header-rows: 1
   :widths: 22 16 14 8 40

   * - flit
     - field
     - bits
     - width
     - meaning
   * - REQ ``amu_home_req_flit_t`` (47)
     - ``id``
     - [46:42]
     - 5
     - fetch id
   * -
     - ``line_addr``
     - [41:0]
     - 42
     - line address
   * - WB ``amu_home_wb_flit_t`` (561)
     - ``kind``
     - [560]
     - 1
     - 0 WriteBack, 1 Evict
   * -
     - ``id``
     - [559:554]
     - 6
     - writeback id
   * -
     - ``line_addr``
     - [553:512]
     - 42
     - line address
   * -
     - ``data``
     - [511:0]
     - 512
     - line data for WriteBack, ignored by the home for Evict
   * - SRSP ``amu_home_srsp_flit_t`` (561)
     - ``kind``
     - [560:559]
     - 2
     - 0 GrantAck, 1 SnpResp, 2 SnpRespData (3 is never sent)
   * -
     - ``id``
     - [558:554]
     - 5
     - fetch id of the Grant for GrantAck, 0 for snoop responses
   * -
     - ``line_addr``
     - [553:512]
     - 42
     - line address
   * -
     - ``data``
     - [511:0]
     - 512
     - line data for SnpRespData, 0 otherwise
   * - GNT ``amu_home_gnt_flit_t`` (518)
     - ``id``
     - [517:513]
     - 5
     - fetch id of the ReadUnique
   * -
     - ``error``
     - [512]
     - 1
     - 1 for Grant with error (no ownership, data ignored)
   * -
     - ``data``
     - [511:0]
     - 512
     - line data
   * - RSP ``amu_home_rsp_flit_t`` (7)
     - ``kind``
     - [6]
     - 1
     - 0 Retry, 1 WbAck
   * -
     - ``id``
     - [5:0]
     - 6
     - fetch id (zero-extended) for Retry, writeback id for WbAck
   * - SNP ``amu_home_snp_flit_t`` (42)
     - ``line_addr``
     - [41:0]
     - 42
     - line address

Flow control
------------

Every channel carries at most one flit per cycle and is flow controlled by
credits. A sender asserts valid only while it holds a credit, and each valid
beat spends one. A receiver returns a credit by asserting its credit output
for one cycle, one credit per cycle at most. There is no ready signal, so the
request port accepts a flit in every cycle in which the fabric holds a credit.

A request flit sent without a credit breaks this rule. The unit counts the
credits the fabric holds (credits handed out and not yet spent), and a flit
that arrives while that count is zero is dropped, even if the ingress FIFO
still has a free entry because a freed entry's credit has not been handed
out yet. A dropped flit gets no response, sets the PROTOCOL bit of
ERR_STATUS, returns no credit and is never counted as a barrier op.

The home's channels are counted the same way. A GNT, RSP or SNP beat that
arrives while the home holds no credit for that channel is dropped and sets
the PROTOCOL bit. A dropped Snoop gets no answer.

.. list-table::
   :header-rows: 1
   :widths: 18 12 20 50

   * - channel
     - direction
     - credits after link-up
     - receive buffer
   * - fab_req
     - in
     - 8
     - ingress FIFO, one credit per entry
   * - home_gnt
     - in
     - ``FILL_BUFS``
     - a fill buffer and a GrantAck queue entry per credit. The credit comes
       back once the GrantAck has been sent and the fill has been written, or
       after the GrantAck alone for a Grant with error
   * - home_rsp
     - in
     - 4
     - none, every beat is taken in its own cycle and its credit comes back
       at once
   * - home_snp
     - in
     - 4
     - snoop trackers, one per credit. A tracker and its credit are freed
       after its snoop has been answered
   * - fab_rsp, home_req, home_wb, home_srsp
     - out
     - the peer's free entries, at most 127
     - held by the peer

Link-up:

- ``fab_link_up_o`` and ``home_link_up_o`` are low while the unit is in
  reset. The synchronized reset releases on the second rising edge of
  ``clk_i`` after ``rst_ni`` rises, and both link-up outputs rise on the
  third.
- From the cycle after a link-up output is first seen high, we return our full
  credit count on each inbound channel of that side, one per cycle, and then
  one credit per freed entry.
- The credit for the ingress entry of a request other than CREDIT_RETURN
  that is valid on the port in cycle t is returned in cycle t+3 at the
  earliest. The fabric can send on it in cycle t+4, so 8 request credits are
  enough for one request per cycle.
- We hold no credits on our outbound channels after reset. From the cycle
  after it sees link-up rise, each peer returns one credit per free receive
  entry, one per cycle, and then one per entry it frees. A peer never gives us
  more than 127 credits on one channel.
- A peer frees its receive entries and returns their credits without waiting
  for any later message from us.
- Link-up falls only when ``rst_ni`` is asserted. What the peers then do is
  given under Reset and drain.
- A response waits for a response credit. While responses wait, the request
  table fills and request credits stop coming back, so nothing is dropped.

Operations
----------

Every request flit except CREDIT_RETURN gets exactly one response, with the
``src`` and ``txn`` of the request, unless the unit is reset first. Responses come back in any order.

.. list-table:: Opcodes
   :header-rows: 1
   :widths: 18 7 12 63

   * - opcode
     - value
     - sizes
     - operation on the word ``w`` with old value ``o``, and the response
   * - SWAP
     - 0x0
     - 4B, 8B
     - ``w = data``. OK, ``o``.
   * - CAS
     - 0x1
     - 4B, 8B
     - if ``o == compare`` then ``w = data`` and OK, ``o``. Otherwise nothing
       is written and CMP_FAIL, ``o``.
   * - ADD
     - 0x2
     - 4B, 8B
     - ``w = o + data``, modulo 2\ :sup:`width`. OK, ``o``.
   * - AND, OR, XOR
     - 0x3, 0x4, 0x5
     - 4B, 8B
     - bitwise. OK, ``o``.
   * - SMIN, SMAX
     - 0x6, 0x7
     - 4B, 8B
     - ``w`` = signed minimum or maximum of ``o`` and ``data``. OK, ``o``.
   * - UMIN, UMAX
     - 0x8, 0x9
     - 4B, 8B
     - unsigned minimum or maximum. OK, ``o``.
   * - FADD
     - 0xA
     - 2B (BF16), 4B (FP32)
     - ``w = o + data`` as given under FP add. OK, ``o``.
   * - BARRIER_ARRIVE
     - 0xB
     - ignored
     - arrival at barrier ``addr``. OK, ``data[15:0]`` = generation joined,
       ``data[32]`` = 1 if this arrival completed the barrier.
   * - WAIT_ADDR
     - 0xC
     - 4B, 8B
     - if ``o != compare``, OK with ``o`` at once. If equal, the wait parks
       and is later answered WOKEN with data 0. NOT_PARKED with ``o`` when it
       cannot park.
   * - WAIT_BARRIER
     - 0xD
     - ignored
     - barrier ``addr``, generation ``compare[15:0]``. If the barrier's
       generation differs, OK with the current generation at once. If equal,
       the wait parks and is later answered WOKEN with data 0. NOT_PARKED with
       the current generation when it cannot park.
   * - (unassigned)
     - 0xE
     -
     - ERR_OPCODE.
   * - CREDIT_RETURN
     - 0xF
     - ignored
     - no operation and no response. See below.

.. list-table:: Sizes
   :header-rows: 1
   :widths: 15 15 70

   * - ``size``
     - bytes
     - use
   * - 0
     - 1
     - never legal for an op that takes a size
   * - 1
     - 2
     - BF16 FADD
   * - 2
     - 4
     - 32-bit integer ops, FP32 FADD, 32-bit WAIT_ADDR
   * - 3
     - 8
     - 64-bit integer ops, 64-bit WAIT_ADDR

Operands and results:

- Ops with a size must be naturally aligned (``addr`` a multiple of the
  size). Barrier ops have no alignment.
- The operand is in the low bits of ``data`` and ``compare``, as wide as the
  size. The upper bits are ignored.
- The returned value is zero-extended into the response ``data``. The data of
  an error response, and of a WOKEN response, is 0.
- A 4-byte word occupies bytes ``addr[2]*4`` to ``addr[2]*4+3`` of its 8-byte
  word, and a 2-byte word bytes ``addr[2:1]*2`` and the next one. An op
  changes only its own bytes.
- A write is any op that writes its word: every integer op and FADD, except a
  CAS that fails. A write that stores the value already there is still a
  write. BARRIER_ARRIVE and the waits write no line.
- CREDIT_RETURN spends a request credit like any flit and is dropped at the
  ingress. Outside a drain its credit is returned as usual, so it has no
  effect. During a drain we keep it. Its other fields are ignored.

.. list-table:: Status codes (bit 3 set marks an error)
   :header-rows: 1
   :widths: 24 8 68

   * - status
     - value
     - meaning
   * - OK
     - 0x0
     - performed
   * - CMP_FAIL
     - 0x1
     - CAS compare failed, nothing written
   * - WOKEN
     - 0x2
     - a parked wait was woken
   * - NOT_PARKED
     - 0x3
     - a wait that should park could not
   * - ERR_OPCODE
     - 0x8
     - unassigned opcode
   * - ERR_SIZE
     - 0x9
     - size not legal for the opcode
   * - ERR_ALIGN
     - 0xA
     - address not naturally aligned
   * - ERR_UNSUPPORTED
     - 0xB
     - opcode of a feature not built
   * - ERR_BARRIER
     - 0xC
     - barrier id of ``BARRIERS`` or more, or barrier not enabled
   * - ERR_FETCH
     - 0xD
     - the home answered the line's fetch with an error

FP add
------

FADD adds ``data`` to the word in IEEE 754 binary32 (FP32, 4 bytes) or bfloat16
(BF16, 2 bytes, 8-bit exponent and 7-bit fraction) with round to nearest even.

- Subnormal inputs and results are handled in full. Nothing is flushed to
  zero.
- Infinities behave as in IEEE 754. Overflow rounds to infinity.
- Any NaN input, and the sum of infinities of opposite sign, gives the
  canonical quiet NaN: 0x7FC00000 for FP32 and 0x7FC0 for BF16.
- No exception flags are kept or reported. FADD always answers OK with the old
  value.

The testbench takes expected sums from softfloatpy with round to nearest even.
Any NaN result from softfloatpy is replaced by the canonical NaN before the
comparison. A BF16 sum is formed by widening both operands to FP32 (exact),
adding in FP32 and rounding the sum to BF16 (``f32_to_bf16``). FP32 carries
24 significand bits, more than twice BF16's 8 plus two, so rounding twice
gives the correctly rounded sum.

Barriers and the wait monitor
-----------------------------

Each of the ``BARRIERS`` barriers (64 by default) has an enable, a
participant count of 1 to 256, an arrival count and a 16-bit generation. They
are set up through the barrier registers.

- BARRIER_ARRIVE increments the arrival count. The arrival that brings it to
  the participant count completes the barrier. The count returns to 0, the
  generation increments (0xFFFF wraps to 0x0000) and the barrier's waiters are
  woken.
- Every arrival answers at once with the generation it joined, which is the
  generation before any increment, and the completed flag.
- Arrivals after a completion count toward the next generation.
- A write of BAR_CONFIG sets the enable and the participant count, sets the
  arrival count to 0 and wakes the barrier's waiters. A write of BAR_GEN sets
  the generation, keeps the arrival count and wakes the waiters. Both are
  called setup writes, and each is applied between two barrier ops.

Setup writes are held in order with the barrier ops, one at a time. Let ``t``
be the first access cycle of a setup write (PSEL and PENABLE high). The
earlier barrier ops are the BARRIER_ARRIVE and WAIT_BARRIER flits that the
request port took in, in cycles before ``t``, on any barrier id (ids of
``BARRIERS`` or more included, which are answered ERR_BARRIER). A flit that
was dropped is not one of them.

- The write is applied after every earlier barrier op and before every other
  barrier op, however long the earlier ops wait inside the unit.
- PREADY is low in cycle ``t`` and stays low until the write has been applied.
  The transfer completes no earlier than cycle ``t``\ +2 and no later than the
  later of cycle ``t``\ +2 and the cycle before the response of the last
  earlier barrier op is valid on the response port.
- The earlier ops may wait for request table entries, and so for response
  credits, and the write waits with them.
- Because the transfer is held, no other APB transfer can start until the
  write is applied. A read of BAR_CONFIG, BAR_GEN or BAR_STATUS always returns
  the applied state.
- A setup write while BAR_SELECT names a barrier of ``BARRIERS`` or more is
  held and completes in the same way, and changes nothing.

The wait monitor has 32 keys (as scaled under Parameters). A key is an 8-byte word of a held line
(WAIT_ADDR, the aligned 8-byte word that contains the waited word) or a
barrier id (WAIT_BARRIER). A wait that parks joins the key's waiters, taking a
free key if its word or barrier has none. At most 96 waits are parked at one
time, so the request table always has room for other requests.

A wait that should park is answered NOT_PARKED at once when:

- no key exists for its word or barrier and every key is in use, or
- the park quota of waits is parked, or
- a drain has started.

A key is woken by:

- a write to any byte of its 8-byte word,
- the loss of its line to a snoop,
- completion of its barrier, or a write of that barrier's BAR_CONFIG or BAR_GEN,
- the start of a drain (every key).

Each waiter of a woken key is answered WOKEN with data 0. Waiters are answered
at most one per cycle and in any order. A wake may be spurious. A parked wait
may be answered WOKEN at any time, and software re-checks its condition. A line
that has a key is never evicted.

Ordering and outcomes
---------------------

Requests to one 64-byte line are performed in the order they arrived at the
request port, whatever their source. This is stronger than order per source
and address. The final memory image after a drain equals the sequential
application, in arrival order, of every op to each line, interleaved with the
competing requester's writes only at our ownership boundaries.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - requests meet on
     - outcome
   * - one line, one word, one lane, or different lanes of one word
     - Arrival order. Each op sees the result of every earlier op to its
       line, and its old value is the word just before it in that order. An
       op leaves every other byte of the line as it was.
   * - different lines
     - Order free. Responses come back in any order.
   * - a fill and a hit
     - A request to a line that is being fetched, or being written back,
       waits and is performed after the fill, in arrival order.
   * - a wait and a write to its word
     - Arrival order. A write that arrived before the wait is seen by its
       compare. A write that arrived after a wait that parked wakes it. No
       wake is lost.
   * - a wake and a new wait on the same key
     - A wait that arrives while the key's waiters are being answered either
       is answered with them (a spurious wake) or stays parked for the next
       event. Both are correct.
   * - the park quota or the key table near full
     - Order free near the limit. The testbench must accept NOT_PARKED for a
       wait if, at any cycle from 8 cycles before its arrival to its
       response, every key (32 at the default sizes) named another word or
       barrier with unanswered waiters, or as many waits as the park quota
       (96 at the default sizes) were unanswered. Both limits scale as given
       under Parameters. Otherwise the wait must park.
   * - arrivals and waits on one barrier
     - Arrival order at the request port. A WAIT_BARRIER sees the generation
       after every earlier arrival.
   * - barrier ops on different barriers, barrier ops and line ops
     - Order free.
   * - barrier ops and a setup write of that barrier
     - Exact, as given under Barriers and the wait monitor. An op taken in
       before the first access cycle of the write sees the barrier before
       the write, and every later op sees it after.
   * - a snoop and a hit
     - Given under Snoops. Requests are performed either before the release
       or after the refetch, in arrival order in both cases.
   * - a Grant with error and requests to its line
     - Given under Errors.
   * - the drain start and waits
     - A wait parked before the drain starts is answered WOKEN. A wait valid
       on the port 8 or more cycles after the APB access cycle of the CTRL
       write, and that would park, is answered NOT_PARKED. A wait closer to
       that cycle may get either answer, and if it parks it is woken.
   * - an error response and anything
     - Order free. An error changes no line, barrier or monitor state.
   * - a RETRY_BACKOFF write and a Retry
     - A Retry received 4 or more cycles after the APB access cycle uses the
       new value. Closer than that, either value.

Errors
------

Decode errors are checked in this order, and the first that applies is
answered:

1. ERR_OPCODE for the unassigned opcode 0xE.
2. ERR_UNSUPPORTED for an opcode of a feature not built (FADD when ``FP_EN``
   is 0, BARRIER_ARRIVE, WAIT_ADDR and WAIT_BARRIER when ``SYNC_EN`` is 0).
3. ERR_SIZE for a size not legal for the opcode (integer ops and WAIT_ADDR
   with 1 or 2 bytes, FADD with 1 or 8 bytes).
4. ERR_ALIGN for an address that is not a multiple of the size, in ops that
   take a size.

A barrier op with an ``addr`` of ``BARRIERS`` or more, or naming a barrier
that is not enabled, is answered ERR_BARRIER.

A Grant with error for a line ends its fetch. Let ``g`` be the cycle the Grant
with error is valid on GNT.

- Every request to that line that was valid on the request port before cycle
  ``g`` is answered ERR_FETCH.
- Every request to that line valid on the port after cycle ``g``\ +4 is
  performed normally, which fetches the line again.
- A request in cycles ``g`` to ``g``\ +4 may get either outcome, and the
  testbench accepts both.

Every error response carries data 0 and changes nothing. It sets its sticky
bit in ERR_STATUS, and it is captured in ERR_CAPTURE if no capture is held.
An APB read whose access cycle comes 2 or more cycles after the response is
valid on the port sees the bit and the capture.

Protocol errors are messages from the home that the protocol does not allow
(see Home port). Each sets the PROTOCOL sticky bit, has no capture, and is
otherwise handled as stated there. An APB read whose access cycle comes 5 or
more cycles after the offending flit is valid on its port sees the PROTOCOL
bit.

``irq_o`` is the OR over the bits of ERR_STATUS whose ERR_IRQ_EN bit is set.
It is registered and changes in the same cycle as those registers.

Home port
---------

We hold every line we work on Unique, fetching it from the home with
ReadUnique and giving it back with WriteBack (dirty) or Evict (clean), or on a
Snoop.

.. list-table:: Messages
   :header-rows: 1
   :widths: 8 18 74

   * - channel
     - message
     - rule
   * - REQ
     - ReadUnique
     - Sent on a miss, with a free fetch id. At most ``FETCH_SLOTS``
       outstanding, each id used by one at a time. Never for a line that is
       held, already being fetched, or being given back.
   * - GNT
     - Grant
     - The home's answer to a ReadUnique, with the line. We then hold the
       line Unique and clean.
   * - GNT
     - Grant with error
     - The home's refusal. We hold nothing, and the requests to the line are
       answered as given under Errors.
   * - SRSP
     - GrantAck
     - Sent for every Grant, with or without error, after it is received.
   * - RSP
     - Retry
     - The home cannot serve the ReadUnique now. We send it again with the
       same id and line address no earlier than RETRY_BACKOFF cycles after
       the Retry was valid on RSP (0 acts as 1). Any number of Retries may
       precede the Grant.
   * - WB
     - WriteBack
     - Gives back a dirty line, with its data and a free writeback id.
   * - WB
     - Evict
     - Gives back a clean line, with a free writeback id.
   * - RSP
     - WbAck
     - The home has taken the WriteBack or Evict. The id is free again.
   * - SNP
     - Snoop
     - The home takes the line back (invalidate).
   * - SRSP
     - SnpResp, SnpRespData
     - Our answer to a Snoop, with the line data when the line is dirty.

The home keeps these rules, and the testbench's home model obeys them and
checks ours:

- It answers each ReadUnique with exactly one Grant or Retry.
- It sends no Snoop for a line to us until it has our GrantAck for that line,
  and at most one Snoop per line is outstanding.
- It sends no WbAck for a line while a Snoop of its to us on that line is
  unanswered.
- If our SnpRespData for a line crosses our later WriteBack of the same line,
  the home drops that WriteBack as stale and still answers it with WbAck.
- Grant data is the memory's line. A WriteBack that is not stale, and
  SnpRespData, write the memory.

Messages we accept:

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - message
     - allowed when
     - otherwise
   * - Grant, Grant with error
     - its fetch id has a ReadUnique outstanding (sent, not yet answered)
     - protocol error, flit dropped, credit returned
   * - Retry
     - as for Grant
     - protocol error, flit dropped, credit returned
   * - WbAck
     - its writeback id is outstanding
     - protocol error, flit dropped, credit returned
   * - Snoop
     - always, answered per the snoop cases below
     - a Snoop to a line we are fetching is a protocol error, answered as a
       miss. The line counts as being fetched from the cycle after its
       ReadUnique is valid on REQ until its Grant is received, backoff
       included

Writebacks:

- At most ``WB_IDS`` WriteBacks and Evicts are outstanding, each id used by
  one at a time, and at most one per line.
- The evictor gives back only a line with no monitor key and no request
  waiting or in flight (issued and not yet written to the line store, though
  its response may still wait for a credit). A drain gives back every line
  once its requests are done, and a snoop takes a line back as given under
  Snoops.
- A line is not fetched again until the WbAck of its writeback has arrived.
  Requests that arrive for it meanwhile wait and refetch after the WbAck.

Snoops
~~~~~~

A snoop closes its line when it looks the line up. Requests that arrive after
the close wait and fetch the line again after the release. The release waits
for every op of the line that had issued by the close, then answers and
invalidates the line. The answer is SnpRespData if the line is dirty, and
SnpResp if it is clean.

.. list-table:: Snoop cases
   :header-rows: 1
   :widths: 30 70

   * - our state of the line
     - answer
   * - not held
     - SnpResp at once.
   * - being fetched (ReadUnique valid on REQ before the cycle the Snoop was
       valid on SNP, and not yet answered with a Grant, or in backoff)
     - SnpResp at once, and a protocol error. The fetch goes on.
   * - miss waiting to send its ReadUnique (not yet valid on REQ before the
       Snoop's cycle)
     - SnpResp at once, without a protocol error. The fetch goes on.
   * - Grant received, first op not yet issued
     - The first op issues with the fill. The release follows that op's line
       store write.
   * - Grant received, first op in flight
     - The release follows that op's line store write.
   * - held, ops in flight
     - The release follows every op issued by the close.
   * - held, nothing in flight, ops waiting
     - The oldest waiting op issues first, then the release.
   * - held, nothing waiting
     - Released at once.
   * - being given back (picked for a WriteBack or Evict, no WbAck yet)
     - SnpRespData at once for a WriteBack, SnpResp at once for an Evict. We
       fetch the line again only after the WbAck.

Every monitor key on a released line is woken.

Forward progress is seen at the port as follows. Let the Snoop to line L be
valid on SNP in cycle s. Count the request credits returned from the cycle
link-up rose up to and including cycle s+2, less the initial 8 and less the
CREDIT_RETURN flits sent on a credit up to and including cycle s+1. At least
that many requests had left the ingress queue by cycle s, and these are the
oldest requests in arrival order. A request not counted may still have been
waiting in the ingress queue, where it is looked up after the snoop and
fetches the line again. Take the line ops to L (WAIT_ADDR included) among
the counted requests that arrived 2 or more cycles before the snoop and whose
response was not valid on the port in or before cycle s. If there are any,
the oldest of them is performed before the snoop response, so its effect is
in the snoop data and its old value is from this ownership. Whether a later
request is performed before the release or after the refetch is free. None
of this applies when the snoop finds L being given back, which the home sees
as our WriteBack or Evict of L arriving after it sent the Snoop and before it
grants L to us again. That snoop is answered at once, and the waiting
requests fetch L again after the WbAck.

The snoop bound is 256 cycles, from the cycle a Snoop is valid on SNP to the
cycle its answer is valid on SRSP, while SRSP holds credits. Each cycle in
that span in which we hold no SRSP credit adds one cycle to the bound. Hits
to other lines go ahead of a snooped line's op and of its release (Targets),
and the bound covers hits in runs of up to 7 on consecutive cycles beside
every snoop in progress.

Registers
---------

APB4 slave, 32-bit, byte addresses. Every transfer completes in its first
access cycle with no wait states once the unit is out of reset, except a
setup write (BAR_CONFIG or BAR_GEN with ``SYNC_EN`` = 1), which is held as
given under Barriers and the wait monitor. PREADY is low
while ``rst_ni`` is low and until the synchronized reset has released, so a
transfer begun in reset waits and then completes. An address that is not in
the map, or not a multiple of 4, is answered with PSLVERR, reads 0 and ignores
writes. Writes to read-only registers and reserved bits are ignored, and
reserved bits read 0. PSTRB and PPROT are ignored.

A read returns the register as it stood in the cycle before the transfer
completes. A write other than a setup write acts at the end of its access
cycle, and an error response sets its ERR_STATUS bit at the end of the cycle
in which it is valid on the port.

.. list-table:: Register map
   :header-rows: 1
   :widths: 9 16 8 13 54

   * - offset
     - register
     - access
     - reset
     - fields
   * - 0x000
     - ID
     - RO
     - 0x414D5501
     - block identifier
   * - 0x004
     - FEATURE
     - RO
     - from parameters
     - [0] FP add built (``FP_EN``), [1] sync engine built (``SYNC_EN``)
   * - 0x008
     - CTRL
     - RW
     - 0x00000002
     - [0] DRAIN: a write of 1 starts the drain, and it stays set until
       reset. Writes of 0 are ignored. [1] IDLE_GATE_EN: idle clock gating
       enabled.
   * - 0x00C
     - STATUS
     - RO
     - 0x00000002
     - [0] DRAIN_DONE, [1] IDLE: no request in the unit and no line being
       fetched, filled or given back
   * - 0x010
     - RETRY_BACKOFF
     - RW
     - 0x00000010
     - [11:0] cycles before a Retried ReadUnique is sent again, 0 acts as 1
   * - 0x020
     - ERR_STATUS
     - RW1C
     - 0x00000000
     - sticky error bits: [0] OPCODE, [1] SIZE, [2] ALIGN, [3] UNSUPPORTED,
       [4] BARRIER, [5] FETCH, [6] PROTOCOL
   * - 0x024
     - ERR_IRQ_EN
     - RW
     - 0x00000000
     - [6:0] interrupt enable for each ERR_STATUS bit
   * - 0x028
     - ERR_CAPTURE
     - RO
     - 0x00000000
     - [7:0] src, [15:8] txn, [19:16] opcode, [23:20] status, [31] VALID
   * - 0x040
     - BAR_SELECT
     - RW
     - 0x00000000
     - [5:0] barrier addressed by BAR_CONFIG, BAR_GEN and BAR_STATUS. Every
       6-bit value is kept, including those of ``BARRIERS`` or more
   * - 0x044
     - BAR_CONFIG
     - RW
     - 0x00000000
     - [0] ENABLE, [15:8] participants minus one. A write is a setup write.
   * - 0x048
     - BAR_GEN
     - RW
     - 0x00000000
     - [15:0] generation. A write sets it and wakes the waiters.
   * - 0x04C
     - BAR_STATUS
     - RO
     - 0x00000000
     - [7:0] arrivals so far in the current generation

Register effects:

- ERR_STATUS. A bit is set by an error response of its kind, or by a protocol
  error, and cleared by writing 1 to it. A set in the same cycle as the clear
  wins.
- ERR_CAPTURE. An error response is captured while VALID is 0. The register
  returns to 0 when a write to ERR_STATUS clears every bit that is set, even
  if an error sets a bit in the same cycle, and an error response in that
  same cycle is captured. The opcode field holds the request's opcode
  (0xE for ERR_OPCODE).
- BAR_CONFIG, BAR_GEN and BAR_STATUS read and write the barrier selected by
  BAR_SELECT, and read 0 while BAR_SELECT is ``BARRIERS`` or more. Every
  barrier resets disabled, with one participant, generation 0 and no
  arrivals. A BAR_CONFIG write sets the arrival count to 0 and wakes the
  waiters even if the value does not change. Clearing ENABLE also wakes them,
  and later ops to the barrier get ERR_BARRIER.
- With ``SYNC_EN`` = 0 a write of BAR_CONFIG or BAR_GEN completes in its
  first access cycle with PSLVERR and changes nothing. The four barrier
  registers read 0 without PSLVERR, and writes of BAR_SELECT and BAR_STATUS
  are ignored without PSLVERR.
- STATUS.IDLE is 1 when the ingress FIFO is empty, no request table entry is
  in use, no line is being fetched, filled or given back, and no GrantAck is
  waiting to be sent. It is taken from registered state and may follow these
  events by a cycle. Held lines do not count, and a snoop counts only in the
  cycles its line is read for SnpRespData or its answer is valid on SRSP. A
  parked wait holds its request table entry, so IDLE is 0 while any wait is
  parked.

Power
-----

Most of the time the slice sees no atomics, so every unit except a small
always-on part runs behind its own clock gate.

- The always-on part is the valid and credit logic of every port, a front
  buffer on the request and snoop channels, the APB select decode and the
  power controller.
- A unit's clock is enabled while it has work and for 32 quiet cycles after.
- Parked waits, monitor keys and held lines are not work. A request table
  entry that holds a parked wait keeps no clock enabled, so every gate closes
  32 cycles after the last other activity, however many waits are parked.
- A wake always arrives as traffic, and the traffic enables the units that
  handle it: a request (a write to a keyed word, or an arrival that completes
  a barrier), a snoop of a keyed line, a Grant, or an APB write (a setup write
  or the drain). Every woken wait is answered WOKEN like any other response.
- A unit's enable rises in the cycle its first input arrives, from the front
  buffer's registered valid. Waking adds no cycle, so the hit latency target
  holds from idle.
- A request or snoop that arrives in the cycle a gate closes, or in the
  cycles around it, is held in the front buffer and handled normally. The
  same holds for a Grant and an APB write. No beat and no wake is lost.
- With CTRL.IDLE_GATE_EN = 0 every enable stays on.
- With no traffic, under 5 % of flop-cycles have their clock enabled. This
  holds with parked waits on every key and with lines held.

Reset and drain
---------------

``rst_ni`` resets the whole unit, which has one clock domain. While ``rst_ni``
is low, and until the synchronized reset releases, every input valid and
credit is ignored and no port accepts a transfer. Every valid, credit,
link-up, ``irq_o``, PREADY and PSLVERR output is low.

A reset of the unit alone, with the fabric and the home running:

- Both link-up outputs fall. The peer on each side zeroes the credits it holds
  for sending to us, cancels every transaction with us and sends nothing until
  link-up rises again.
- Requests in flight get no response.
- The home drops our ownership of every line. Dirty data we held is lost, and
  the memory keeps its last written value. Our outstanding ReadUniques,
  WriteBacks and Evicts are cancelled, and every Snoop pending to us is ended
  as a miss.
- Registers, barriers and the monitor return to their reset values. Parked
  waits get no response.
- A setup write that is held when ``rst_ni`` falls is lost. If the APB
  master keeps the transfer open, it is taken after the release as a new
  setup write on the reset barrier state, with no earlier barrier op. Its
  first access cycle ``t`` is the first cycle after the synchronized reset
  has released, and it completes in cycle ``t``\ +2.
- After link-up rises, both sides issue their full initial credits.

The drain lets software reset the unit with nothing lost. It runs as follows:

1. Software writes CTRL.DRAIN = 1. No request credit is valid on the port
   after cycle ``t``\ +1, where ``t`` is the access cycle of the write. We
   wake every monitor key, and from then on answer NOT_PARKED to any wait
   that would park. The drain write cannot start while a setup write is
   held, and a setup write after it is held and applied as usual, since the
   requests already taken in are still performed.
2. The system has the fabric return each request credit it holds with a
   CREDIT_RETURN flit. Requests it sends before that are performed.
3. We perform every accepted request, including those still in the ingress
   FIFO, and write back or evict every held line, whatever
   ``EVICT_LOW_WATER`` says. Snoops are answered as usual.
4. STATUS.DRAIN_DONE sets once all 8 request credits are back with us, the
   ingress FIFO is empty, no request table entry is in use, no line is held,
   being fetched or being given back, no snoop is in progress, and every REQ,
   WB and SRSP credit is back with us. A peer's full count on a channel is
   taken as the most credits we have held on it since link-up. DRAIN_DONE
   stays set until reset.
5. Software resets the unit. No request and no line data is lost. Registers
   and barrier state return to their reset values, so barriers are set up
   again.

A drain ends only with a reset.

Targets
-------

Each target is measured by a top-level test with the home and fabric models
described. Unless stated, response credits are always available and the
fabric sends whenever it holds a request credit.

.. list-table::
   :header-rows: 1
   :widths: 22 56 22

   * - target
     - measurement
     - test
   * - hit within 6 cycles
     - Request valid on the port in cycle 0, response valid in cycle 6 at the
       latest. The line is held, no other request to it is outstanding, a
       response credit is held and no other response is waiting. Every
       opcode, including barrier ops, waits answered at once and error
       responses.
     - ``hit_latency_opcodes``
   * - hit within 6 cycles from idle
     - As above, after 40 and after 1,000 quiet cycles.
     - ``hit_latency_idle``
   * - one atomic per cycle to one line
     - At least 1,000 integer ops to one line after its first fill. Ops
       divided by cycles from the first to the last of their responses is at
       least 0.99.
     - ``same_line_stream``
   * - FP adds on one line
     - FP adds to different lanes of one word, FP adds that rotate over the
       words of one line, and integer ops mixed with FP adds to other lanes:
       one per cycle, measured as above. Each lane takes one FP add per 3
       cycles, so FP adds to one lane run at one per 3 cycles, and two lanes
       used in turn at 2 per 3 cycles.
     - ``same_line_fp_lanes``
   * - 0.5 atomics per cycle to cold lines
     - 2,256 or more ops, each to a line never used before. The home answers
       ReadUnique with Grant after 60 cycles and a WriteBack or Evict with
       WbAck after 60 cycles, never Retries or snoops, and holds REQ 32, WB 40
       and SRSP 8 receive entries. Ops divided by cycles, over the 2,000
       responses that follow the first 256, is at least 0.5.
     - ``cold_line_stream``
   * - barrier arrivals to one barrier
     - 1,024 arrivals to one enabled barrier, sent whenever a request credit
       is held. Arrivals divided by cycles from the first to the last of
       their responses is at least 0.99.
     - ``barrier_arrival_rate``
   * - idle power
     - No traffic. Starting 64 cycles after the last response, over 10,000
       cycles, enabled flop-cycles divided by all flop-cycles is under 5 %.
       Measured with nothing held, and again with lines held and 96 waits
       parked on 32 keys of both kinds.
     - ``idle_power``
   * - snoop bound
     - Snoop to response within the 256 cycles stated under Snoops, for
       every snoop case, and with all four snoop credits in use beside runs
       of 7 hits.
     - ``snoop_bound``, ``snoop_trackers_beside_hits``

Decisions from the protocol models
----------------------------------

The protocol model (this unit, the home and one competing requester) and the
pipeline model (issue to the line store write, with the evictor, the snoop
close and release, and the drain) are written against the rules below:

- The home sends no Snoop for a line before our GrantAck for it, and no WbAck
  for a line while its Snoop to us on that line is unanswered.
- A SnpRespData that crosses our WriteBack of the same line makes the home
  drop the WriteBack as stale, and the WriteBack is still answered with WbAck.
- A Snoop to a line we are fetching is answered as a miss and counted as a
  protocol error.
- The evictor never picks a line that a snoop has closed, and a line is
  Evicting from the cycle the evictor picks it, so a later snoop finds it
  being given back.
- A snooped line whose Grant has arrived but whose first op has not issued
  issues that op with its fill, and is released only after that op's line
  store write.
- When our link-up falls, the peers cancel every transaction with us, the
  home drops our ownership and ends pending snoops as misses, and after the
  rise both sides issue full initial credits.
- A drain wakes every monitor key at its start, and while it runs a wait that
  would park is answered NOT_PARKED.
- A drain completes only when every request credit is back with us through
  CREDIT_RETURN flits and the ingress FIFO is empty.
- 40 writeback ids, so the writeback path carries more than the 0.516 fetches
  per cycle of the cold-line stream.

The models then settled these points, each with the counterexample that
forced it listed in the protocol model notes:

- The evictor never gives back the line that the tag search looks up in the
  same cycle, for a snoop or for a request, because a lookup and a pick of
  the same line in one cycle otherwise lose the writeback.
- A snooped held line with ops waiting and nothing in flight issues exactly
  one op before the release, and no op of that line issues after the close
  otherwise.
- Lines with a snoop waiting issue first, in batches by lowest slot, then
  lines with a fill waiting by lowest slot, and then every other ready line
  in round robin, which also takes every fourth pick while the first two
  groups keep the pick. A stream of fills therefore cannot hold back a
  release, a line snooped again and again cannot hold back another snooped
  line, and neither can hold back the other lines.
  The 256 cycles stated above are derived from the design as built, with at
  most four snoops in progress and hits taking the issue slot beside them.
- The home accepts a WriteBack or Evict that overtakes our GrantAck, may Retry
  any ReadUnique, and treats a ReadUnique from the current owner as an error.
- Every GNT credit stands for a GrantAck queue entry as well as a fill
  buffer, so every Grant taken off GNT can have its GrantAck sent.
- DRAIN_DONE also waits until every REQ, WB and SRSP credit is back with us,
  so that no snoop answer is still on its way when the reset comes.
