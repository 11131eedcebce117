Tresco-AMU home node interface specification
============================================

The home node is the point of coherence for the lines that one slice of the
mesh homes. Every request to such a line comes to it, from a core, an
accelerator or Tresco-AMU. It performs the requests to each line one at a
time, keeps a snoop filter that records which nodes hold each line, snoops
those holders, and moves line data between the requesters and memory. It
keeps no data cache. The block is used on its own or with Tresco-AMU, which
is one requester node to it.

The top level is ``amu_hn_top``. It has one clock (``clk_i``, 533 MHz), one
asynchronous active-low reset (``rst_ni``), three inbound and three outbound
mesh channels, three memory channels, APB4 registers and one interrupt. This
document gives everything that can be seen at those ports. The reference
model and the tests are written from it. Sizes are the defaults unless a
parameter is named.

Byte ``b`` of a 64-byte line is bits ``[8b+7:8b]`` of a 512-bit data field,
and bit ``b`` of a 64-bit byte mask enables byte ``b``. A line address is the
42-bit address of a 64-byte line. Node ids are 8 bits, so up to 256 nodes.

Parameters
----------

A build may reduce any size below its default, never raise it. Flit formats
and field widths do not change with the parameters.

.. list-table::
   :header-rows: 1
   :widths: 18 10 30 42

   * - parameter
     - default
     - legal values
     - meaning
   * - ``SF_SETS``
     - 2048
     - power of two, 16 to 2048, at least 2 * ``SF_BANKS``
     - snoop filter sets
   * - ``SF_WAYS``
     - 8
     - 1 to 8
     - snoop filter ways per set
   * - ``SF_BANKS``
     - 8
     - power of two, 2 to 8
     - snoop filter banks
   * - ``REQ_TRACKERS``
     - 64
     - 2 to 64
     - trackers for REQ flits
   * - ``WB_TRACKERS``
     - 16
     - 1 to 16
     - trackers for WB flits
   * - ``BI_TRACKERS``
     - 8
     - 1 to 8
     - trackers for back-invalidations
   * - ``WRITE_SLOTS``
     - 64
     - 2 to 64
     - memory writes outstanding
   * - ``RESERVE_SLOTS``
     - 16
     - 1 to 16
     - entries of the reservation queue

The ``small`` test build uses ``SF_SETS`` 16, ``SF_WAYS`` 2, ``SF_BANKS`` 2,
``REQ_TRACKERS`` 8, ``WB_TRACKERS`` 4, ``BI_TRACKERS`` 2, ``WRITE_SLOTS`` 4
and ``RESERVE_SLOTS`` 4.

The following do not change with the parameters: the inbound credits (REQ 8,
WB 4, SRSP 4, MRSP 4), at most 127 credits held on an outbound channel, four
precise holders per line, groups of 8 nodes in a coarse holder field, and the
register map.

A line maps to set ``line_addr[S-1:0]``, where ``S`` is log2 ``SF_SETS``, and
the set maps to bank ``set[K-1:0]``, where ``K`` is log2 ``SF_BANKS``. Lines
whose addresses agree in their low ``S`` bits compete for the ``SF_WAYS``
ways of one set.

Ports
-----

Every port is synchronous to ``clk_i``. Flit types are the packed structs of
the package ``amu_hn_pkg``, laid out under Flit formats.

.. list-table::
   :header-rows: 1
   :widths: 30 8 20 42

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
     - asynchronous active-low reset, synchronized inside
   * - ``req_valid_i``, ``req_flit_i``, ``req_credit_o``
     - in, in, out
     - ``hn_req_flit_t`` (60)
     - REQ: ReadShared, ReadUnique, ReadOnce
   * - ``wb_valid_i``, ``wb_flit_i``, ``wb_credit_o``
     - in, in, out
     - ``hn_wb_flit_t`` (636)
     - WB: WriteBack, Evict, WriteUnique
   * - ``srsp_valid_i``, ``srsp_flit_i``, ``srsp_credit_o``
     - in, in, out
     - ``hn_srsp_flit_t`` (573)
     - SRSP: GrantAck, SnpResp, SnpRespData
   * - ``snp_valid_o``, ``snp_flit_o``, ``snp_credit_i``
     - out, out, in
     - ``hn_snp_flit_t`` (51)
     - SNP: SnpUnique, SnpShared
   * - ``gnt_valid_o``, ``gnt_flit_o``, ``gnt_credit_i``
     - out, out, in
     - ``hn_gnt_flit_t`` (531)
     - GNT: Grant with data, Grant with error
   * - ``rsp_valid_o``, ``rsp_flit_o``, ``rsp_credit_i``
     - out, out, in
     - ``hn_rsp_flit_t`` (18)
     - RSP: Retry, WbAck, Comp
   * - ``mesh_link_up_o``
     - out
     - 1
     - mesh side link up
   * - ``mrd_valid_o``, ``mrd_flit_o``, ``mrd_credit_i``
     - out, out, in
     - ``hn_mrd_flit_t`` (49)
     - MRD: memory read
   * - ``mwr_valid_o``, ``mwr_flit_o``, ``mwr_credit_i``
     - out, out, in
     - ``hn_mwr_flit_t`` (624)
     - MWR: memory write
   * - ``mrsp_valid_i``, ``mrsp_flit_i``, ``mrsp_credit_o``
     - in, in, out
     - ``hn_mrsp_flit_t`` (521)
     - MRSP: read data, write ack
   * - ``mem_link_up_o``
     - out
     - 1
     - memory side link up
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
     - address not in the map, or not a multiple of 4
   * - ``irq_o``
     - out
     - 1
     - error interrupt, level

PCLK is ``clk_i`` and PRESETn is ``rst_ni``. On the mesh channels the node
field names the requester on inbound flits and the target on outbound ones.
The mesh routes outbound flits by that field and merges the requesters'
inbound flits onto one port per channel.

Flit formats
------------

Fields are listed MSB first, as packed in ``amu_hn_pkg``. Opcode and kind
fields are plain bits on the inbound channels, because an unknown value is
legal there and answered with an error.

.. list-table:: Mesh inbound flits
   :header-rows: 1
   :widths: 22 14 14 8 42

   * - flit
     - field
     - bits
     - width
     - meaning
   * - REQ ``hn_req_flit_t`` (60)
     - ``node``
     - [59:52]
     - 8
     - requester
   * -
     - ``opcode``
     - [51:50]
     - 2
     - 0 ReadShared, 1 ReadUnique, 2 ReadOnce, 3 unknown
   * -
     - ``id``
     - [49:42]
     - 8
     - request id, echoed in the Grant or Retry
   * -
     - ``line_addr``
     - [41:0]
     - 42
     - line address
   * - WB ``hn_wb_flit_t`` (636)
     - ``node``
     - [635:628]
     - 8
     - requester
   * -
     - ``kind``
     - [627:626]
     - 2
     - 0 WriteBack, 1 Evict, 2 WriteUnique, 3 unknown
   * -
     - ``id``
     - [625:618]
     - 8
     - id, echoed in the WbAck or Comp
   * -
     - ``line_addr``
     - [617:576]
     - 42
     - line address
   * -
     - ``mask``
     - [575:512]
     - 64
     - bytes written by a WriteUnique, ignored for the other kinds
   * -
     - ``data``
     - [511:0]
     - 512
     - line data for WriteBack and WriteUnique, ignored for Evict
   * - SRSP ``hn_srsp_flit_t`` (573)
     - ``node``
     - [572:565]
     - 8
     - answering node
   * -
     - ``kind``
     - [564:563]
     - 2
     - 0 GrantAck, 1 SnpResp, 2 SnpRespData, 3 unknown
   * -
     - ``state``
     - [562]
     - 1
     - state the node keeps after a snoop: 0 Invalid, 1 Shared, and 0 for a
       GrantAck
   * -
     - ``id``
     - [561:554]
     - 8
     - request id of the Grant for a GrantAck, ignored otherwise
   * -
     - ``line_addr``
     - [553:512]
     - 42
     - line address, also for a GrantAck
   * -
     - ``data``
     - [511:0]
     - 512
     - line data for SnpRespData, ignored otherwise

.. list-table:: Mesh outbound flits
   :header-rows: 1
   :widths: 22 14 14 8 42

   * - flit
     - field
     - bits
     - width
     - meaning
   * - SNP ``hn_snp_flit_t`` (51)
     - ``node``
     - [50:43]
     - 8
     - snooped node
   * -
     - ``kind``
     - [42]
     - 1
     - 0 SnpUnique, 1 SnpShared
   * -
     - ``line_addr``
     - [41:0]
     - 42
     - line address
   * - GNT ``hn_gnt_flit_t`` (531)
     - ``node``
     - [530:523]
     - 8
     - requester
   * -
     - ``id``
     - [522:515]
     - 8
     - request id
   * -
     - ``state``
     - [514:513]
     - 2
     - granted state: 0 Invalid, 1 Shared, 2 Unique
   * -
     - ``error``
     - [512]
     - 1
     - 1 for a Grant with error (state Invalid, data undefined)
   * -
     - ``data``
     - [511:0]
     - 512
     - line data
   * - RSP ``hn_rsp_flit_t`` (18)
     - ``node``
     - [17:10]
     - 8
     - requester
   * -
     - ``kind``
     - [9:8]
     - 2
     - 0 Retry, 1 WbAck, 2 Comp
   * -
     - ``id``
     - [7:0]
     - 8
     - request id (Retry) or WB id (WbAck, Comp)

.. list-table:: Memory flits
   :header-rows: 1
   :widths: 22 14 14 8 42

   * - flit
     - field
     - bits
     - width
     - meaning
   * - MRD ``hn_mrd_flit_t`` (49)
     - ``tag``
     - [48:42]
     - 7
     - read tag, returned with the read data
   * -
     - ``line_addr``
     - [41:0]
     - 42
     - line address
   * - MWR ``hn_mwr_flit_t`` (624)
     - ``tag``
     - [623:618]
     - 6
     - write slot, returned with the write ack
   * -
     - ``line_addr``
     - [617:576]
     - 42
     - line address
   * -
     - ``mask``
     - [575:512]
     - 64
     - bytes to write, all ones for a whole line
   * -
     - ``data``
     - [511:0]
     - 512
     - line data
   * - MRSP ``hn_mrsp_flit_t`` (521)
     - ``kind``
     - [520]
     - 1
     - 0 read data, 1 write ack
   * -
     - ``tag``
     - [519:513]
     - 7
     - the MRD tag, or the MWR slot zero-extended
   * -
     - ``error``
     - [512]
     - 1
     - 1 for a failed read or write
   * -
     - ``data``
     - [511:0]
     - 512
     - read data, ignored for a write ack

Flow control
------------

Every channel carries at most one flit per cycle and is flow controlled by
credits. A sender asserts valid only while it holds a credit, and each valid
beat spends one. A receiver returns a credit by asserting its credit output
for one cycle, one credit per cycle at most. There is no ready signal.

.. list-table::
   :header-rows: 1
   :widths: 18 12 22 48

   * - channel
     - direction
     - credits after link-up
     - receive buffer
   * - REQ
     - in
     - 8
     - front FIFO, one credit per entry
   * - WB
     - in
     - 4
     - front FIFO, one credit per entry. The head flit waits there until a
       WB tracker is free.
   * - SRSP, MRSP
     - in
     - 4 each
     - front FIFO, one credit per entry
   * - SNP, GNT, RSP, MRD, MWR
     - out
     - the peer's free entries, at most 127
     - held by the peer

We return the credit of an inbound entry when the entry is taken from its
FIFO. On REQ and WB that is when the flit is accepted (see Ordering), so the
requesters see backpressure there while the pipeline or the WB trackers are
busy.

Link-up:

- ``mesh_link_up_o`` and ``mem_link_up_o`` are low in reset and during the
  snoop filter sweep that follows it, and rise together when the sweep has
  ended (see Reset).
- From the cycle after link-up rises we return the full count on each
  inbound channel of that side, one credit per cycle, and then one credit
  per entry taken.
- We hold no credits on our outbound channels after reset. From the cycle
  after it sees link-up rise, each peer returns one credit per free receive
  entry, and then one per entry it frees. A peer never gives us more than
  127 credits on one channel.
- A peer sends nothing and returns no credit while link-up is low, and zeroes
  the credits it holds for sending to us when link-up falls.
- A peer frees its receive entries and returns their credits without
  waiting for any later message from us.

We count the credits that each peer holds for our inbound channels. A flit
that arrives while that count is zero is dropped, even if the FIFO has a free
entry whose credit has not been handed out yet. A dropped flit gets no
answer, returns no credit and sets the PROTOCOL bit of ERR_STATUS.

Snoop filter
------------

The filter has ``SF_SETS`` sets of ``SF_WAYS`` ways (16K entries). Each
entry holds a whole line address as its tag, a state and a holder field. A
line with no entry is held by nobody, and we call it not present.

.. list-table::
   :header-rows: 1
   :widths: 14 26 60

   * - state
     - holders
     - meaning
   * - Invalid
     - none
     - entry free, the line is not present
   * - Shared
     - one or more
     - clean copies, memory is current
   * - Unique
     - exactly one, the owner
     - the owner may have written the line

The holder field is precise for up to four holders, kept as node ids. A
fifth holder makes it coarse, one bit per group of 8 node ids (node ``n`` is
in group ``n/8``, 32 groups). A coarse field stays coarse until the line is
next taken Unique or its entry is freed. Unique is always precise.

The nodes snooped for a holder field are:

- every node of a precise field, whatever NODE_MASK says,
- for a coarse field, every node of each group whose bit is set and whose
  NODE_MASK bit is 1,
- in either case without the requester, where the flow says so.

NODE_MASK marks the caching requesters. A ReadShared or ReadUnique from a
node whose NODE_MASK bit is 0 is refused (see Errors), so such a node never
becomes a holder. Software changes a node's NODE_MASK bit only while that
node holds no line homed here and has no request outstanding.

A ReadShared or ReadUnique of a line that is not present needs a way in its
set. If the set has an Invalid way it takes one. Otherwise a valid way is
taken from another line, the victim, which is back-invalidated (see
Back-invalidation). Which way is taken is not specified, except that the
victim is never a line that has a transaction in progress or waiting. A
lookup that finds no way it may take, or no free BI tracker, waits and
looks up again later.

Flows
-----

Requests to one line are performed one at a time in the order they are
accepted (see Ordering). Each is decided when it looks the line up in the
filter, and the filter is updated then, with the holders the transaction will
leave. The update never depends on a snoop answer.

In the table, A is the requesting node and B another node. "Data from B"
means B's SnpRespData if B answers with data, otherwise memory read after B
has answered. Data from a snoop is also written to memory as a whole line.
"Ends after" gives the last event of the transaction, after which the next
request to the line starts its lookup.

.. list-table::
   :header-rows: 1
   :widths: 11 14 15 15 14 13 18

   * - request
     - filter finds
     - snoops
     - data
     - filter after
     - answer
     - ends after
   * - ReadShared
     - not present
     - none
     - memory
     - Unique, A (takes a way)
     - Grant Unique
     - GrantAck
   * - ReadShared
     - Shared, A not a holder
     - none
     - memory
     - Shared, holders and A
     - Grant Shared
     - GrantAck
   * - ReadShared
     - Shared, A a holder
     - none
     - memory
     - unchanged
     - Grant Shared
     - GrantAck
   * - ReadShared
     - Unique, owner B
     - SnpShared to B
     - from B
     - Shared, A and B
     - Grant Shared
     - GrantAck, and the memory write if B gave data
   * - ReadUnique
     - not present
     - none
     - memory
     - Unique, A (takes a way)
     - Grant Unique
     - GrantAck
   * - ReadUnique
     - Shared
     - SnpUnique to every holder but A (none if A is the only one)
     - memory, read at once
     - Unique, A
     - Grant Unique once every answer is in
     - GrantAck
   * - ReadUnique
     - Unique, owner B
     - SnpUnique to B
     - from B
     - Unique, A
     - Grant Unique
     - GrantAck, and the memory write if B gave data
   * - ReadShared or ReadUnique
     - Unique, owner A
     - none
     - memory
     - unchanged
     - Grant Unique
     - GrantAck
   * - ReadOnce
     - not present, Shared, or Unique with owner A
     - none
     - memory
     - unchanged
     - Grant Invalid
     - Grant
   * - ReadOnce
     - Unique, owner B
     - SnpShared to B
     - from B
     - Shared, B
     - Grant Invalid
     - Grant, and the memory write if B gave data
   * - WriteUnique
     - not present
     - none
     - its own bytes, as a masked write
     - not present
     - Comp
     - memory write
   * - WriteUnique
     - Shared or Unique
     - SnpUnique to every holder, A included
     - its bytes over the SnpRespData of a holder, as a whole line.
       Without such data, its own bytes as a masked write.
     - not present
     - Comp
     - memory write
   * - WriteBack
     - Unique, owner A
     - none
     - its own, as a whole line
     - not present
     - WbAck
     - memory write
   * - WriteBack
     - anything else
     - none
     - dropped as stale
     - unchanged
     - WbAck
     - WbAck
   * - Evict
     - A a holder
     - none
     - none
     - A removed
     - WbAck
     - WbAck
   * - Evict
     - A not a holder, or not present
     - none
     - none
     - unchanged
     - WbAck
     - WbAck
   * - back-invalidation
     - the victim's holders
     - SnpUnique to each
     - from a holder that gives data
     - way reused
     - none
     - every answer, and the memory write if a holder gave data

Holder updates:

- Adding A to a precise field with four other holders makes it coarse, with
  the groups of all five. Adding A to a coarse field sets A's group bit.
- An Evict removes A from a precise field. Removing the last holder frees
  the entry (not present). An Evict leaves a coarse field as it is.
- After a SnpShared the snooped node stays a holder whatever it answered. A
  node listed but holding nothing is snooped again later and answers
  SnpResp with state Invalid.
- A WriteBack dropped as stale is counted in CNT_STALE_WBS.

Answers:

- Every Grant without error carries clean data. Grant Invalid (ReadOnce)
  gives a copy that the requester does not keep as a holder.
- A Grant that depends on snoops is sent once every answer is in and the
  data is in our buffer. With data from a snoop, the memory write and the
  Grant are sent from the same data.
- WbAck is sent once the lookup has decided, because the data is already in
  our buffer. The transaction then goes on to its memory write.
- Comp is sent after the WriteUnique's write is valid on MWR.
- A transaction whose data comes from memory reads it with one MRD. A
  ReadUnique that finds Shared sends its MRD at once, in parallel with its
  snoops. The other flows read memory after the snoop answer, and only if it
  carried no data.

Back-invalidation
~~~~~~~~~~~~~~~~~

When a ReadShared or ReadUnique takes a victim's way, it writes its own entry
at once and goes on with its flow. The victim line gets a BI tracker of its
own, which sends SnpUnique to each of the victim's holders, writes the data
of a holder's SnpRespData to memory, and ends once every answer is in and
that write has been sent. It sends no other answer, and each one is counted
in CNT_BACK_INVALS.

At the ports a back-invalidation shows as SnpUnique flits for a line that no
request in progress explains. The victim line is ordered like any other
transaction, so a request, WriteBack or Evict of that line accepted after the
victim was chosen waits until the back-invalidation ends.

Memory
~~~~~~

- The home node never sends MRD and MWR of one line in the same cycle.
- The memory keeps the order of MRD and MWR flits of one line by the cycle
  they are valid. A read valid after a write of the same line returns that
  write's data. Flits of different lines may be answered in any order.
- The memory answers every MRD with exactly one read data flit with its tag,
  and every MWR with exactly one write ack with its slot.
- An MWR writes only the bytes whose mask bit is 1.
- An MRD tag is a tracker number below ``REQ_TRACKERS`` + ``WB_TRACKERS`` +
  ``BI_TRACKERS``, and at most one read per tag is outstanding.
- A write counts as done when it is valid on MWR. The transaction can end
  and its tracker can serve another line before the ack. Each write takes
  one of ``WRITE_SLOTS`` write slots, from its MWR until its ack, and the
  slot number is the MWR tag. At most ``WRITE_SLOTS`` writes are without an
  ack, each with its own tag. With every slot busy, a write waits. The slot
  keeps the write's line, node, id and opcode for the error capture.

Requesters' obligations
-----------------------

The requester models of the testbench obey these rules, and the tests check
the home node's side of them.

- A requester answers every snoop with exactly one SnpResp or SnpRespData,
  also while its own WriteBack or Evict of the line is outstanding, and
  without waiting for any credit or answer other than an SRSP credit.
- A snoop of a line the node does not hold is answered SnpResp with state
  Invalid.
- An owner may answer SnpShared or SnpUnique with SnpRespData (dirty or
  clean) or with SnpResp. An owner whose copy is dirty, or whose WriteBack
  of the line is outstanding, answers SnpRespData with that data, because
  otherwise the data is lost.
- A Shared holder answers SnpResp only.
- After SnpUnique the node keeps nothing and answers state Invalid. After
  SnpShared it may keep a clean Shared copy, and the state field says
  whether it did.
- At most one REQ per line is outstanding from one node.
- A node sends no request for a line while its own WriteBack or Evict of
  that line is outstanding.
- Every Grant, Grant with error included, is followed by the requester's
  GrantAck with the Grant's line and id. The Grant of a ReadOnce is never
  acknowledged.
- After a Grant with error, the node keeps no copy of the line, including a
  copy it held before the request.
- A clean line may be dropped without telling us. A dirty line is given back
  with WriteBack, and a clean one may be given back with Evict.
- A Retried request may be sent again at any time after its Retry (see
  Retry and reservations).

The home node keeps these rules toward every requester:

- Exactly one Grant, Grant with error or Retry for each accepted REQ flit,
  and exactly one WbAck or Comp for each accepted WB flit.
- No snoop to a node for a line before that node's GrantAck of its Grant for
  the line.
- At most one snoop per node and line outstanding.
- No WbAck for a line while a snoop of that line to the same node is
  unanswered.

Ordering
--------

A REQ or WB flit is accepted when it is taken from its front FIFO. Each FIFO
is taken in arrival order. REQ and WB alternate when both have a flit that
can go, and at most one flit is accepted per cycle. A REQ flit answered
Retry is accepted too, and a WB flit waits in its FIFO while no WB tracker
is free.

Requests to one line are performed in the order of acceptance. Everything
else is unordered. The order of acceptance between REQ and WB is seen at
the ports only where the answer of one flit is valid before the other flit is
valid on its port. Elsewhere a test accepts either order.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - requests meet on
     - outcome
   * - one line
     - Order of acceptance. Each request sees the filter and memory as left
       by every earlier one, and starts its lookup only after the earlier
       one has ended.
   * - different lines
     - Order free. Answers, memory accesses and snoops come in any order.
       The snoops of one transaction are sent at most one per cycle, all of
       them before those of the next transaction, in any order among
       themselves.
   * - a WriteBack of owner A and a request of another node to the line
     - If the WriteBack is accepted first, it writes memory and leaves the
       line not present, and the request reads memory without snooping A.
       If the request is first, A is snooped, answers SnpRespData with the
       WriteBack's data, and the request gets that data. The WriteBack is
       then dropped as stale and answered WbAck after the request ends. The
       requester gets A's data in both orders.
   * - an Evict of A and a request that snoops the line
     - If the Evict is first, A is removed and is not snooped (with a coarse
       field it is snooped and answers SnpResp Invalid). If the request is
       first, A is snooped and answers, and the Evict then removes A if it
       is still listed. The WbAck comes after the request ends.
   * - a WriteBack or Evict of A that overtakes A's GrantAck of the line
     - The flit is accepted and waits behind the Grant's transaction, which
       ends at the GrantAck. It is then A's WriteBack as owner (memory
       write, not present, WbAck) or A's Evict as a holder. No WbAck comes
       before the GrantAck.
   * - a request behind a back-invalidation
     - A request, WriteBack or Evict of the victim line waits until the
       back-invalidation ends. A read then returns the data the holder gave,
       because memory keeps per-line order. A WriteBack of the victim from
       its holder is stale, and the holder must have answered the snoop with
       its data.
   * - a request accepted as its line's transaction ends
     - Served in order like any other. It is never lost.
   * - two lookups of one set
     - Order free. The filter ends as if the lookups were made one at a
       time, and no update is lost. When one Invalid way is left, either may
       take it and the other back-invalidates or waits.
   * - one pool of trackers
     - REQ: Retry and reservations as given below. WB: flits wait in the
       FIFO in arrival order and are never retried. BI: a lookup that needs
       a victim waits for a free BI tracker. Only timing is affected.
   * - write slots, the line buffer, the snoop fan-out
     - Order free, only timing is affected.
   * - a Grant with error for a DECODE or NODE error and requests to its
       line
     - Order free. The refused request makes no lookup and changes no
       filter state.
   * - a NODE_MASK or RESERVE_TIMEOUT write and traffic
     - NODE_MASK as given under Snoop filter. A reservation granted after
       the write's access cycle uses the new time-out, and one granted
       before times out between the old and the new value.

Retry and reservations
----------------------

The WB channel is never retried. A REQ flit that finds no REQ tracker it may
take is answered Retry with its node and id, and is counted in
CNT_RETRIES. The requester may send the request again at any time.

A Retry also puts its node into the reservation queue, unless the node is
already in it or the queue is full. The queue has ``RESERVE_SLOTS`` entries,
and a node keeps its entry while it waits for a reservation and while it
holds one.

- Each REQ tracker freed while a node waits is reserved for the node that
  has waited longest.
- The next REQ of a node that holds a reservation takes the reserved tracker,
  whatever its line or opcode.
- A REQ of any other node takes a tracker only while more trackers are free
  than are reserved. Otherwise it is answered Retry.
- A reservation not taken within RESERVE_TIMEOUT cycles of being granted is
  dropped and counted in CNT_RESERVE_TIMEOUTS. RESERVE_TIMEOUT is 1,024
  after reset, and 0 acts as 1. Whether the tracker then goes to the next
  waiting node or to any node is free.

Nodes receive reservations in the order in which they entered the queue.
The following bounds hold with RESERVE_TIMEOUT of 32 or more and the REQ
FIFO empty. Let ``g`` be the cycle in which the GrantAck valid on SRSP ends
the transaction of a REQ tracker that has no memory write pending.

- If node N has waited longest at ``g``, N's reservation is granted
  by cycle ``g``\ +16. A REQ from N valid on the port in any cycle from
  ``g``\ +16 to ``g`` + RESERVE_TIMEOUT takes a tracker.
- In the same window a REQ from a node that holds no reservation is
  answered Retry if no other REQ tracker is free.
- A node that enters the queue while ``k`` others wait, and sends its REQ
  again no later than RESERVE_TIMEOUT − 16 cycles after each Retry, takes a
  tracker with its first REQ valid 16 or more cycles after the GrantAck
  that frees the ``k``\ +1-th REQ tracker after its entry, or earlier.

Errors
------

Every error sets its sticky bit in ERR_STATUS. The first error while
ERR_CAPTURE0.VALID is 0 is captured with its error bit index, node, id,
opcode and line. When errors of different sources meet in one cycle, the
first source in this list is captured:

#. port (flits without a credit),
#. ingress (DECODE, NODE),
#. tracker (GrantAck that no Grant waits for, MEM_READ),
#. snoop (the other snoop answer errors),
#. memory (MEM_WRITE, write acks of a free slot).

.. list-table::
   :header-rows: 1
   :widths: 24 42 10 24

   * - case
     - outcome
     - bit
     - captured node, id, opcode, line
   * - memory read error (read data with error 1)
     - Grant with error at the point the Grant would have been sent. The
       filter entry is written back as the lookup left it, with the
       requester removed from a precise field. A coarse field is left as it
       is. Snoops already answered stay done, and a victim
       stays back-invalidated. A ReadOnce's Grant with error is not
       acknowledged, the others are.
     - MEM_READ
     - those of the request
   * - memory write error (write ack with error 1)
     - Nothing else changes. The line's memory copy is lost, and software
       treats it as an uncorrected error.
     - MEM_WRITE
     - the line written, and the node, id and opcode of the flit whose
       transaction made the write (opcode 8 for a back-invalidation, whose
       node and id are not specified)
   * - REQ opcode 3
     - Grant with error, no lookup. The GrantAck is still sent.
     - DECODE
     - those of the flit, opcode 3
   * - WB kind 3
     - WbAck, data dropped, no lookup.
     - DECODE
     - those of the flit, opcode 7
   * - ReadShared or ReadUnique from a node whose NODE_MASK bit is 0
     - Grant with error, no lookup, because a coarse field could not snoop
       the node. The GrantAck is still sent.
     - NODE
     - those of the flit
   * - a flit sent without a credit (REQ, WB, SRSP or MRSP)
     - Dropped, no answer, no credit returned.
     - PROTOCOL
     - those of the flit. For MRSP only the bit index is specified.
   * - SnpRespData with state Shared from a node that the lookup found
       Shared
     - Its data is ignored, and it still counts as that node's answer. The
       same answer with state Invalid is no error and is ignored alike,
       because a node whose WriteBack of the line is outstanding must answer
       so, also once a SnpShared has left it listed Shared.
     - PROTOCOL
     - those of the SRSP flit, opcode 0xA
   * - an answer from a node that was not snooped, a second answer once all
       are in, an answer for a line with no snooping transaction, a
       GrantAck that no Grant waits for (that of a ReadOnce included, and
       one whose id is not that of the waiting Grant), SRSP kind 3
     - Dropped, its credit returned, no transaction changes.
     - PROTOCOL
     - those of the SRSP flit, opcode 0xA
   * - a write ack for a slot with no write outstanding
     - Dropped, its credit returned.
     - PROTOCOL
     - bit index only

A Grant with error has state Invalid, error 1 and undefined data. A REQ or WB
flit with an error still takes a tracker, so a REQ with an error can also be
answered Retry. The opcode recorded for REQ flits is their opcode field, for
WB flits 4 plus their kind, for back-invalidations 8 and for SRSP flits 0xA.

With a coarse field, a node that answers one snoop twice before the others
are in is counted as two answers. The transaction may then go on before
another node has answered, and the outcome is not specified. A memory read
data flit whose tag has no read outstanding is not allowed, and its outcome
is not specified.

An APB read sees the sticky bit and the capture when its access cycle comes
16 or more cycles after the flit that caused the error was valid on its port
(for DECODE and NODE, after the answer to it). ``irq_o`` is a register loaded
every cycle with the OR over ERR_STATUS bits whose ERR_IRQ_EN bit is set, so
it follows those registers by one cycle.

Tresco-AMU on the home port
---------------------------

Tresco-AMU connects to these channels by wiring alone. The integrator ties
its node id (``AMU_NODE`` below) and the ReadUnique opcode. With the AMU as
the only peer, credits wire straight across. With other requesters on the
mesh, the mesh routes by node and returns credits per channel.

.. list-table::
   :header-rows: 1
   :widths: 12 30 58

   * - channel
     - home node field
     - driven from
   * - REQ
     - ``node``
     - ``AMU_NODE``
   * -
     - ``opcode``
     - 1 (ReadUnique)
   * -
     - ``id``
     - ``{3'b0, home_req_flit_o.id}``
   * -
     - ``line_addr``
     - ``home_req_flit_o.line_addr``
   * - WB
     - ``node``
     - ``AMU_NODE``
   * -
     - ``kind``
     - ``{1'b0, home_wb_flit_o.kind}`` (0 WriteBack, 1 Evict)
   * -
     - ``id``
     - ``{2'b0, home_wb_flit_o.id}``
   * -
     - ``line_addr``, ``data``
     - the AMU's fields
   * -
     - ``mask``
     - 0
   * - SRSP
     - ``node``
     - ``AMU_NODE``
   * -
     - ``kind``
     - ``home_srsp_flit_o.kind`` (0 GrantAck, 1 SnpResp, 2 SnpRespData)
   * -
     - ``state``
     - 0 (Invalid)
   * -
     - ``id``
     - ``{3'b0, home_srsp_flit_o.id}``
   * -
     - ``line_addr``, ``data``
     - the AMU's fields
   * - GNT
     - AMU ``id``, ``error``, ``data``
     - ``gnt_flit_o.id[4:0]``, ``.error``, ``.data``, for flits with
       ``node`` = ``AMU_NODE``. The state is not used.
   * - RSP
     - AMU ``kind``, ``id``
     - ``rsp_flit_o.kind[0]`` (0 Retry, 1 WbAck), ``rsp_flit_o.id[5:0]``,
       for flits with ``node`` = ``AMU_NODE``. Comp is never sent to it.
   * - SNP
     - AMU ``line_addr``
     - ``snp_flit_o.line_addr`` for flits with ``node`` = ``AMU_NODE``. The
       kind is not used.

The AMU sends only ReadUnique, WriteBack and Evict and treats every snoop as
SnpUnique. It answers a SnpShared with state Invalid, which is allowed. The
home node keeps every rule the AMU's specification asks of its home, given
under Requesters' obligations, and a WriteBack that crosses the AMU's
SnpRespData is dropped as stale and still answered.

The filter can list the AMU for a line it does not hold, after a SnpShared
to it or while a coarse field covers its group. If another node's request to
such a line is ahead of the AMU's next ReadUnique of it, the AMU is snooped
while it is fetching the line. It answers that snoop as a miss, which is
correct, and sets its own PROTOCOL bit, so a system test accepts that bit in
this case.

Neither block has a link-up input, so in a direct connection the two are
reset together.

Registers
---------

APB4 slave, 32-bit, byte addresses. PREADY is low in reset and until the
sweep has ended. After that every transfer completes in its first access
cycle. An address not in the map, or not a multiple of 4, is answered with
PSLVERR, reads 0 and ignores writes. Writes to read-only registers and bits
are ignored without error, and unused bits read 0.

.. list-table:: Register map
   :header-rows: 1
   :widths: 16 28 12 18 26

   * - offset
     - register
     - access
     - reset
     - content
   * - 0x000
     - ID
     - RO
     - 0x484E0001
     - block identifier
   * - 0x004
     - PARAM0
     - RO
     - 0x0008080B
     - filter sizes
   * - 0x008
     - PARAM1
     - RO
     - 0x10081040
     - pool sizes
   * - 0x00C
     - STATUS
     - RO
     - 0x00004001
     - sweep done, busy, write slots
   * - 0x010
     - RESERVE_TIMEOUT
     - RW
     - 0x00000400
     - reservation time-out
   * - 0x020
     - ERR_STATUS
     - RW1C
     - 0x00000000
     - sticky error bits
   * - 0x024
     - ERR_IRQ_EN
     - RW
     - 0x00000000
     - interrupt enables
   * - 0x028
     - ERR_CAPTURE0
     - RO, [31] W1C
     - 0x00000000
     - first error
   * - 0x02C
     - ERR_CAPTURE1
     - RO
     - 0x00000000
     - line of the first error, low
   * - 0x030
     - ERR_CAPTURE2
     - RO
     - 0x00000000
     - line of the first error, high
   * - 0x040 to 0x05C
     - NODE_MASK0 to NODE_MASK7
     - RW
     - 0xFFFFFFFF
     - caching requesters
   * - 0x080 to 0x094
     - CNT_LOOKUPS to CNT_STALE_WBS
     - RO
     - 0x00000000
     - event counters

Reset values of PARAM0, PARAM1 and STATUS are those of the default build.

.. list-table:: PARAM0
   :header-rows: 1
   :widths: 15 85

   * - bits
     - field
   * - [7:0]
     - log2 ``SF_SETS``
   * - [15:8]
     - ``SF_WAYS``
   * - [23:16]
     - ``SF_BANKS``

.. list-table:: PARAM1
   :header-rows: 1
   :widths: 15 85

   * - bits
     - field
   * - [7:0]
     - ``REQ_TRACKERS``
   * - [15:8]
     - ``WB_TRACKERS``
   * - [23:16]
     - ``BI_TRACKERS``
   * - [31:24]
     - ``RESERVE_SLOTS``

.. list-table:: STATUS
   :header-rows: 1
   :widths: 15 85

   * - bits
     - field
   * - [0]
     - SWEEP_DONE, the filter sweep has ended (always 1 when readable)
   * - [1]
     - BUSY, at least one tracker is in use. Taken from registered state,
       so it may follow an event by a cycle.
   * - [15:8]
     - ``WRITE_SLOTS``

.. list-table:: RESERVE_TIMEOUT
   :header-rows: 1
   :widths: 15 85

   * - bits
     - field
   * - [15:0]
     - cycles a reservation is kept, 1,024 after reset, 0 acts as 1

.. list-table:: ERR_STATUS and ERR_IRQ_EN
   :header-rows: 1
   :widths: 15 20 65

   * - bit
     - name
     - set by
   * - [0]
     - PROTOCOL
     - a flit without a credit, an unexpected snoop answer or GrantAck,
       SnpRespData with state Shared from a node found Shared, a write ack
       of a free slot
   * - [1]
     - DECODE
     - REQ opcode 3, WB kind 3
   * - [2]
     - NODE
     - ReadShared or ReadUnique from a node outside NODE_MASK
   * - [3]
     - MEM_READ
     - read data with error
   * - [4]
     - MEM_WRITE
     - write ack with error

An ERR_STATUS bit is cleared by writing 1 to it, and a set in the same cycle
as its clear wins. ERR_IRQ_EN has the same layout and enables ``irq_o`` for
each bit.

.. list-table:: ERR_CAPTURE0
   :header-rows: 1
   :widths: 15 85

   * - bits
     - field
   * - [7:0]
     - node
   * - [15:8]
     - id
   * - [19:16]
     - opcode (0 ReadShared, 1 ReadUnique, 2 ReadOnce, 3 unknown REQ, 4
       WriteBack, 5 Evict, 6 WriteUnique, 7 unknown WB, 8 back-invalidation,
       0xA snoop answer or GrantAck)
   * - [23:20]
     - error bit index, as in ERR_STATUS
   * - [31]
     - VALID. Set with a capture. Writing 1 clears it and re-arms the
       capture.

.. list-table:: ERR_CAPTURE1 and ERR_CAPTURE2
   :header-rows: 1
   :widths: 25 75

   * - register, bits
     - field
   * - ERR_CAPTURE1 [31:0]
     - ``line_addr[31:0]``
   * - ERR_CAPTURE2 [9:0]
     - ``line_addr[41:32]``

The capture fields are meaningful only while VALID is 1. An error in the
cycle of the write that clears VALID is captured. If one error sets more
than one bit, the lowest bit index is captured.

.. list-table:: NODE_MASK0 to NODE_MASK7
   :header-rows: 1
   :widths: 25 75

   * - register, bits
     - field
   * - NODE_MASK\ ``w`` [31:0] at 0x040 + 4\ ``w``
     - bit ``n`` mod 32 of word ``n``/32 is 1 when node ``n`` is a caching
       requester

.. list-table:: Counters
   :header-rows: 1
   :widths: 12 28 60

   * - offset
     - register
     - counts
   * - 0x080
     - CNT_LOOKUPS
     - filter lookups
   * - 0x084
     - CNT_SF_MISSES
     - lookups that did not find their line
   * - 0x088
     - CNT_BACK_INVALS
     - back-invalidations started
   * - 0x08C
     - CNT_RETRIES
     - Retries sent
   * - 0x090
     - CNT_RESERVE_TIMEOUTS
     - reservations dropped on time-out
   * - 0x094
     - CNT_STALE_WBS
     - WriteBacks dropped as stale

Counters are 32 bits, wrap, and are cleared only by reset. A lookup that
waits for a way and is made again, and the lookup that removes the requester
after a memory read error, can count again in CNT_LOOKUPS and CNT_SF_MISSES.
A test compares those two exactly only where neither happens, and then
every REQ flit accepted without an error and not answered Retry, and every
WB flit accepted without an error, makes one lookup.

Reset
-----

While ``rst_ni`` is low, and until the synchronized reset releases on the
second rising edge of ``clk_i`` after ``rst_ni`` rises, every input valid
and credit is ignored. Every valid, credit, link-up, ``irq_o``, PREADY and
PSLVERR output is low.

After the release the filter sweeps every set to Invalid, which takes
``SF_SETS`` / ``SF_BANKS`` cycles (256 at the default sizes). Both link-up
outputs and PREADY stay low until the sweep has ended and rise together. A
test waits for link-up and does not assume its exact cycle. An APB transfer
begun earlier waits and completes in the cycle PREADY rises.

A reset of the home node alone, with the requesters and memory running:

- Both link-up outputs fall. Each peer zeroes the credits it holds for
  sending to us, cancels every transaction with us and sends nothing until
  link-up rises again.
- Requests in flight get no answer. The filter is lost, so the requesters
  must give up every line homed here before the reset (their WriteBacks and
  Evicts answered), or be reset with the home node. Tresco-AMU gives up its
  lines with its drain.
- Memory writes valid on MWR before the reset are the memory's to perform or
  not, and their acks are not sent to us.
- Registers return to their reset values, and the counters are cleared.
- After link-up rises, both sides issue their full initial credits.

Targets
-------

Latencies are counted at the ports, from the cycle one flit is valid to the
cycle the other is valid. Each is measured with every outbound credit
available, the FIFOs empty and nothing else in progress on the line.
Throughputs are measured with 16 requesters, each keeping at most 16
requests outstanding and sending a new one only while none of its own waits
for the REQ port, the waiting requesters taken in turn, and each sending a
Retried request again 4 to 24 cycles after its Retry, with the memory model
at the latencies stated. For each
kind of request, its answers are divided by the cycles they span, over the
2,000 answers of that kind that follow its first 256.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - target
     - measurement
   * - filter miss, REQ to MRD
     - At most 8 cycles, for a ReadShared or ReadUnique of a line that is
       not present, whose set has an Invalid way.
   * - memory data to Grant
     - MRSP read data to GNT, at most 4 cycles.
   * - line handed between owners
     - SnpRespData to GNT, at most 4 cycles.
   * - chained request after the line frees
     - The GrantAck that ends a line's transaction to the first SNP or MRD
       of the next request to the line, at most 8 cycles.
   * - ReadUnique to lines whose sets have a free way
     - 0.75 Grants per cycle, to distinct lines, memory answering after 60
       cycles and each GrantAck sent 8 cycles after its Grant.
   * - ReadUnique and WriteBack together
     - 0.4 ReadUnique and 0.4 WriteBack per cycle at once, to distinct
       lines, memory at 60 cycles. The WriteBacks come from 8 further
       requesters, each with at most 8 outstanding and one waiting.
   * - filter full
     - 0.4 ReadUnique per cycle to distinct lines when every miss
       back-invalidates a clean line held by one node, memory at 60 cycles.
   * - snoop fan-out
     - One SNP per cycle.
   * - clock
     - 533 MHz on ASAP7, with 94 ps kept at every endpoint in ``make
       synth`` at full size.

Decisions from the protocol models
----------------------------------

The findings of the protocol and pipeline models that fix behaviour at the
ports are listed here. *Home node protocol models* gives each one with its
counterexample.

- A ReadOnce transaction ends with its Grant, so the next transaction of the
  line may snoop the same node while that Grant is still on its way. The
  rule of no snoop before the GrantAck covers only Grants that are
  acknowledged. A requester answers such a snoop as for a line it does not
  hold, and the ReadOnce data is the line as it was at the Grant.
- A ReadUnique sent from Shared that gets Grant with error leaves the
  requester Invalid. The filter is written without it, which is safe because
  the transaction holds the line until the GrantAck.
- After ReadShared or ReadOnce on an owner that answers Invalid, the filter
  still names that node. The AMU can then be snooped while it fetches the
  line, as given under Tresco-AMU on the home port.
- The memory write of SnpRespData and the Grant that carries the same data
  may come in either order.
- Two lookups of one set at any spacing end as if made one at a time. This
  includes an update queued in the cycle before the other lookup's read and
  written after it.
- A request whose line's last transaction ends in the request's own
  acceptance cycle is served as a request to a line with no transaction.
- A lookup that starts to wait for a way in the cycle in which a
  transaction of its set ends is woken by that end if the end wakes no older
  lookup.
- A request accepted for a line that a lookup is about to back-invalidate
  waits behind the back-invalidation. A request that is answered Retry never
  keeps a way from being taken.
