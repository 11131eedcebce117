Tresco-AMU results
==================

These are the figures of Tresco-AMU release 1.0, each from the make target named beside it.

Continuous integration
----------------------

``.ci/run`` runs the test command over both blocks and the system test. One
run on a clean clone of this tree's RTL and tests with an empty HOME, on
eight cores, passed in 22 min 36 s. It ran lint and elab of the six builds, 236
AMU test runs (233 passed, and ``hit_run_beside_fill`` on its two builds and
``snoop_trackers_beside_hits`` on the default build failed as known issues),
100 home node runs (98 passed, 2 known issues), 5 system test runs (all
passed), coverage as below, formal in 527 s, and 61 mutant rows, of
which 52 were caught, 6 proved equivalent, 2 waived and 1 a known
issue. Only documents changed after it.

No run on two cores was made of this tree, and its processor time was not
measured. That of the release tree, spread over two cores, came to about
105 minutes, over the 100 minutes that a two-core machine must stay under,
and this tree adds AMU and home node test runs and deeper snoop proofs, so
the suite must be balanced against that before a landing on such a
machine. The rest of this section gives the runs of the AMU's release tree.

``.ci/run`` installs what it needs and runs the test command on a clean clone with an empty HOME.
Every parallel step takes its job count from the cores the machine has (``nproc``): the simulation
builds share one pool of that many compile jobs, the tests and the mutant rows run that many at once,
and each proof task is a sby run of its own, that many at a time. The targets run one after another,
so the proofs never share the machine with builds, tests or mutants. Both runs below were of this
tree's RTL and tests, on clean clones with an empty HOME, and both passed with 204 test runs passed and
none failed, coverage as below, and all 31 mutants caught or proved equivalent.

.. list-table::
   :header-rows: 1

   * - run
     - other work on the machine
     - formal
     - total
   * - eight cores (``nproc`` gives 8)
     - a layout on four cores throughout, and the two-core run's mutants for the first 12 minutes
     - 371 s
     - 27 min 54 s
   * - held to two cores (``taskset -c 0,1``, so ``nproc`` gives 2)
     - a layout on four other cores throughout, and the eight-core run for the last 12 minutes
     - 814 s
     - 78 min 9 s


Neither run had the machine to itself, so both times are upper bounds for a machine of that size.

The 31 rows of ``dv/mutants.tsv`` fall on 26 lines of control logic (state, handshakes, enables,
pointers, counters and selects) and on 5 lines of datapath (M07, M08, M15, M26 and M27).


Measured results
----------------

Figures from ``make test``, default build, home latency 60 cycles.

.. list-table::
   :header-rows: 1

   * - target
     - required
     - measured
     - test
   * - line-store hit, request to response
     - at most 6 cycles
     - 6 cycles for every opcode, also after 40 and 1,000 idle cycles with every gate closed, and with FP adds to other lines waiting at issue
     - ``hit_latency_opcodes``, ``hit_latency_idle``, ``hit_latency_fp_background``
   * - line-store hit beside a fill or a snoop of another line
     - at most 6 cycles
     - 6 cycles at every offset from 4 cycles before a Grant to 4 after, and from 3 cycles before a Snoop to 8 after
     - ``hit_beside_fill``, ``hit_beside_snoop``
   * - line-store hit beside a snoop while 12 table ops issue, on another line or on the snooped line, at every offset from 3 cycles before the Snoop to 8 after, for 12 or more Snoop placements
     - at most 6 cycles
     - 6 cycles, default and base builds
     - ``hit_beside_snoop_table``, ``hit_beside_snooped_table``
   * - line-store hit, single and in pairs, beside a Snoop of a dirty line while 12 ADDs of another line issue one per cycle, so the release read meets the snoop hold, the Snoop from a Grant to 25 cycles after it and the hits from 3 before it to 8 after
     - at most 6 cycles
     - 6 cycles for all 936 hits on each of the default and base builds
     - ``hit_beside_snoop_hold``
   * - line-store hit, two on consecutive cycles beside a snoop of the line whose ops issue
     - at most 6 cycles
     - 6 cycles, default and base builds
     - ``hit_pair_beside_snoop``, ``hit_pair_beside_snooped``
   * - line-store hit behind two barrier waits (default build) or two decode errors (base build) beside a snoop
     - at most 6 cycles
     - 6 cycles
     - ``hit_behind_side_ops``
   * - every hit of runs of 2 to 7 hits on consecutive cycles beside each of the cases above
     - at most 6 cycles
     - 6 cycles for every hit held to the target, default and base builds
     - ``hit_run_beside_snoop``
   * - line-store hit, in a run of 12 hits on consecutive cycles around a Grant whose line has 6 ops waiting
     - at most 6 cycles
     - 11 cycles worst, 5 of 216 hits late (missed, see the known issues)
     - ``hit_run_beside_fill``
   * - line-store hit, in a run of hits on consecutive cycles while a table op of another line waits in P2
     - at most 6 cycles
     - 6 cycles for the first 7 hits, then 9, 10, 11, 12 and 13 for the 8th to 12th (missed, see the known issues)
     - ``hit_run_behind_table_op``
   * - same-line stream after the first fill
     - 1 per cycle
     - 1.000 per cycle over 1,000 ops
     - ``same_line_stream``
   * - FP adds to one lane
     - 1 per 3 cycles
     - 0.333 per cycle, FP32 and BF16
     - ``same_line_fp_lanes``
   * - FP adds to other lanes of one word, over the words of one line, and beside integer ops
     - 1 per cycle
     - 1.000 per cycle in each stream
     - ``same_line_fp_lanes``
   * - distinct cold lines
     - 0.5 per cycle
     - 0.519 per cycle over 2,304 ops (0.515 after the first 256), no pick dropped in P2
     - ``cold_line_stream``
   * - arrivals to one barrier
     - 1 per cycle
     - 1.000 per cycle over 1,024 arrivals
     - ``barrier_arrival_rate``
   * - clock enables with no traffic
     - under 5 % of flop-cycles
     - 1.030 % with nothing held, and the same with 96 waits parked on 32 keys and 48 lines held
     - ``idle_power``
   * - snoop answered, snoop to answer on the ports
     - the stated 256 cycles
     - 41 cycles worst in a random snoop stream with hits, 18 with four snoops and eight fills competing, 16 against queued GrantAcks, 12 during a drain, 12 with dirty snoops arriving behind a clean one, 22 with four snoop credits in use beside runs of 7 hits
     - ``snoop_bound``, ``close_snoop_contended``, ``snoop_grantack_contention``, ``snoop_during_drain``, ``snoop_answer_order``, ``snoop_progress_boundary``, ``snoop_meets_eviction_placed``, ``snoop_trackers_beside_hits``


``make coverage`` merges the data of every run of the test list over the five builds and the unit
benches. A point of ``rtl/`` counts as hit when any instance in any build hits it. Assertion code is
left out, and no other point is excluded. Verilator counts a line point for each block of statements,
not for each source line.

.. list-table::
   :header-rows: 1

   * - measure
     - required
     - measured (``make coverage``)
   * - line points of ``rtl/``
     - 90 %
     - 100 % (424 of 424)
   * - branch points of ``rtl/``
     - 90 %
     - 100 % (678 of 678)
   * - cover points of the test plan and the RTL
     - every one hit
     - 150 of 150


Every unit is at 100 % of its line and branch points. The last branch to be hit, a register read of a
barrier number past BARRIERS, is reached since the small build has 16 barriers.

``make formal`` proves, on the least build (8 lines, 8 entries, 2 fetch slots, 2 writeback ids, 2 fill
buffers, 2 barriers, 2 keys, both features on), that no response is lost or duplicated (depth 16), that
same-source, same-address order holds (depth 30), that the home sees no line given back or changed that
it did not grant (depth 30), and that a snoop to a Filling line (depth 45) or a held line (depth 51) is
answered within 30 cycles there, where the snoop tasks address one line and no hit meets a snoop, a
tighter figure than the 256 cycles stated. Each is a bounded proof, and Tresco-AMU formal verification
gives why each depth reaches the case and what the proofs leave out. Each task is a sby run of its own
with a time-out of 1,800 s. In the CI run of this tree the target took 527 s, and its longest task
(``snoop_held``) 526 s. It was not run on two cores at these depths. The same four properties run as concurrent assertions in every top-level test.

Every check of the release, on this tree:

.. list-table::
   :header-rows: 1

   * - target
     - required
     - result
   * - ``make lint``
     - Verilator ``-Wall`` and slang with no warning on the four builds
     - pass
   * - ``make test``
     - every test of the list and every unit bench passes
     - 204 passed, 0 failed
   * - ``make elab``
     - no latch, loop, undriven or multiply driven net
     - pass
   * - ``make coverage``
     - 90 % of lines and branches of ``rtl/``, every cover point
     - 100 %, 100 %, 150 of 150
   * - ``make formal``
     - the four port properties at small sizes
     - 9 bounded tasks pass
   * - ``make mutants``
     - every row caught or proved equivalent, at most two waived
     - 28 caught, 3 proved equivalent, none waived
   * - ``make synth``
     - no negative setup slack at full size, and 94 ps kept at every endpoint
     - worst +138.1 ps
   * - ``make pnr``
     - every unit routed with no DRC violation and no negative setup or hold slack at WC and BC
     - 7 of 7 blocks pass
   * - ``make gls``
     - one top-level test on the netlist from unknown state, every control output known
     - pass
   * - ``make model``
     - both models without error within five minutes
     - pass


Synthesis
---------

``make synth`` (ASAP7, default sizes, FP_EN and SYNC_EN 1, hierarchical synthesis, slow corner, before
placement and with ideal clocks) gives 322,626 cells and 28 register-file macros. Flops are counted
from the Yosys elaboration by ``scripts/flop_count.py``, with the RAM macros left out. We keep 94 ps (5 %
of the period) of setup slack at every endpoint as the allowance for clock skew and wire delay, since
the full-size design is not laid out here. Every endpoint keeps it, the worst at +138.1 ps.

.. list-table::
   :header-rows: 1

   * - unit
     - instance
     - cells
     - macros
     - flops
     - worst setup slack (ps)
     - worst path, start to end
   * - line directory, chains and snoop trackers
     - ``u_line_dir``
     - 202,032
     - 4
     - 19,526
     - 282.6
     - snoop tracker phase to a snoop-first pick bit
   * - sync engine
     - ``g_sync``
     - 35,611
     - 0
     - 3,685
     - 572.5
     - ``u_exec`` monitor event register to a keyed-line flag
   * - request table and responses
     - ``u_req_table``
     - 30,647
     - 5
     - 4,248
     - 565.7
     - ``u_line_dir`` P2 head entry to the E1 entry register
   * - coherent requester
     - ``u_coh_req``
     - 28,797
     - 3
     - 8,701
     - 138.1
     - ``u_line_dir`` snoop tracker phase to the GrantAck queue count
   * - execute pipeline and FP adder
     - ``u_exec``
     - 11,787
     - 0
     - 987
     - 338.1
     - monitor event register to a completion register
   * - ingress FIFO and decode
     - ``u_ingress``
     - 8,491
     - 0
     - 1,403
     - 728.9
     - ``u_line_dir`` I2 slot to an ingress FIFO entry
   * - ports (always on)
     - ``u_ports``
     - 2,428
     - 0
     - 316
     - 152.2
     - ``u_line_dir`` snoop tracker phase to the SRSP credit counter
   * - line store
     - ``u_line_store``
     - 1,752
     - 16
     - 8
     - 448.2
     - ``u_exec`` E5 register to a macro write mask pin
   * - top level, with the registers, the APB port, power control and the reset synchronizer
     - ``(top)``
     - 1,081
     - 0
     - 155
     - 749.5
     - ``apb_paddr_i`` to ``apb_prdata_o``
   * - total
     -
     - 322,626
     - 28
     - 39,029
     -
     -

The registers (worst +1021.9 ps), the APB port (+1088.5 ps), power control (+1094.5 ps) and the
reset synchronizer (+1716.2 ps) were flattened into the top level in this run, so their cells are
counted there. The SRSP credit counter forms its next count with and without a spend ahead of the
late spend from the snoop answer pick, which keeps its path at +152.2 ps. Before that the same run
left it at +68.4 ps, under the 94 ps kept.

``syn/sta_synth.tcl`` writes the worst path of each unit, by its start and end point, to
``synth_sta_units.rpt``. Before this margin work the worst endpoints were a request credit counter
in ``u_ports`` (+6.5 ps), the eviction queue counters in ``u_coh_req`` (+21.5 ps) and the line store's
write enables (+34.9 ps). The request credit now returns from a register of the ingress pop, the
eviction request is registered between the line directory and the coherent requester, a miss drives
its fetch address whatever the allocation decides, the request table's links are decided from flops,
E5 drives a write enable per bank, the snoop trackers read a released line's chain from flops, and the
evictor compares the snoop's pinned slot with its candidate at the end of its check. The design notes
and the review table (DR42 to DR44) give each change. The FP adder's stages and the execute loop sit in
``u_exec``. The sync engine alone is 35,654 cells (``make synth-sync``, before the closure changes). The
design notes give the cells of the line directory, the coherent requester and the sync engine by
structure.

Protocol models
---------------

``make model`` runs both rumur models and prints each one's states and run time. It needs Debian's
``rumur`` package, which ``make model`` does not install. Both AMU models finished with no error inside
the five-minute limit, with 4 threads on a machine shared with other runs: the protocol model with
2,850,176 states in 56 s (``make model MODELS="amu_pipeline amu_protocol"`` on an earlier tree, whose
protocol rules this tree keeps) and the pipeline model with 630,304 states in 252 s (``make model
MODELS=amu_pipeline`` on this tree, 277 s on a more loaded machine, so with little margin). The
pipeline model has the snoop's lookup and classify in cycles of their own, forces from the op that
issues in the classify cycle, lets a fast-path hit take E1 from any claim (the op in P2 or the issue
hold) for up to HIT_YIELDS cycles in a row with one counter, and gives the op in P2 its turn against
the hold. It runs at HIT_YIELDS = 2, where its own snoop bound is 27 cycles with one competing line
(26 fails), and 32 at 3 in a scratch run. With the turn switched off no bound holds. It gives up a
snooped line in the cycle after its answer, as the RTL does from the snoop tracker's SENT phase, and
sends an eviction a cycle after its line turns Evicting, from the eviction request register. It
leaves out input values that change nothing, keeps one state of each pair that differs only by a
shift of values and sequence numbers, lets another line's release-read hold start only in the
classify cycle of our snoop and in the cycles in which our forced op meets a firm claim, and leaves
out the batches, the round-robin turn, side-chain ops and the pick into an empty P2 under the hold.
Deliberate bugs applied to scratch copies were reported, and every switch set back to a rule from
before its fix finds its counterexample. Neither model covers the sync engine or power control.
The section Reductions of *Protocol models* gives the details, and what the pipeline model leaves out.

Layout
------

Even at its least sizes the whole top level synthesizes to 59,131 cells (``make gls``, flat), past the
40,000 that the flow lays out in one piece on these machines. The execute datapath, the 8-entry ingress
FIFO, the request table's small arrays (kept in flops below 4,096 bits) and the 561-bit flit registers
do not shrink with the sizes. ``make pnr`` therefore lays out each unit on its own, from the same ``syn/config.mk`` and
``syn/constraints.sdc``, with FP_EN and SYNC_EN at 1 and every datapath at its full width. Each unit takes
its share of these sizes:

.. list-table::
   :header-rows: 1

   * - parameter
     - default
     - layout
   * - ``LINES``
     - 256
     - 8
   * - ``ENTRIES``
     - 128
     - 8
   * - ``FETCH_SLOTS``
     - 32
     - 2
   * - ``WB_IDS``
     - 40
     - 2
   * - ``EVICT_LOW_WATER``
     - 40
     - 4
   * - ``FILL_BUFS``
     - 8
     - 2
   * - ``BARRIERS``
     - 64
     - 2
   * - ``MONITOR_KEYS``
     - 32
     - 2


- The units are synthesized flat. The four always-on units (ports, APB port, power control and reset
  synchronizer) and the registers are laid out together in ``syn/amu_always_on.sv``, a block for layout
  only in which each keeps its own ports. The registers run there behind their own clock gate, enabled
  by the power control, as in the top level.
- The execute unit and the line store are laid out together in ``syn/amu_datapath.sv``, another block for
  layout only, wired as in the top level, so the macros' write address, write enables and lane mask come
  from the execute unit's E5 flops on the same clock tree. Laid out alone, the line store drove its
  macros straight from its ports and missed hold.
- The glue of ``amu_top`` itself (clock gates, the drain register and the unit enables) is not laid out.
- A unit's ports get the top level's port delays, 20 % of the period at most and 5 % at least, at the
  ideal clock edge.
- An input of an inner unit that ``amu_top`` drives from a flop on the same clock tree has its minimum
  input delay referenced to a clock pin inside the unit, a line store macro's in the datapath block and
  a flop's elsewhere, with the maximum delay at the ideal edge on a virtual clock of the same period.
- The inputs that ``amu_top`` wires from its own ports, directly or through the always-on port logic
  without a flop, keep the port delays at the ideal edge, because the peer launches them. They are
  ``fab_req_flit_i`` and ``tail_push_i`` of the ingress, ``home_gnt_valid_i``, ``home_gnt_flit_i``,
  ``gnt_take_i``, ``home_rsp_flit_i`` and ``rsp_take_i`` of the coherent requester, and ``setup_i`` of
  the sync engine, which the registers decode from APB in the same cycle. Every other inner-unit input
  reaches the chip ports only through a flop, as a trace of the flattened top level's combinational
  cones shows. Both rules are in the SDC with their reasons.
- The false path on ``rst_ni`` applies to the top level only, so a unit's reset release is timed.
- The clock pin sits in the middle of the bottom edge with no other pin within 1 um of it
  (``syn/io_pins.tcl``), because with pins on neighbouring tracks the router could not keep the M5
  spacing next to the clock pin's wire.
- Hold is repaired with 20 ps in hand (``HOLD_SLACK_MARGIN``), because the repair after clock tree
  synthesis works from estimated wires.
- The datapath block's core is sized at 30 % utilization, because its eight macros do not tile at 40 %.

A unit passes with every net routed, no router DRC violation, and no negative setup or hold slack at
the slow (WC) and fast (BC) corner at 1,876 ps. ``syn/sta_final.tcl`` times both corners on the extracted
layout, and ``scripts/pnr_report.py`` collects the figures into ``build/pnr_results.md``, failing on a
missing report or a line it does not understand. Cells after layout include buffers and hold cells and
leave out tap and filler cells.

Figures from ``make pnr`` (run as ``make pnr-unit UNIT=name`` for each unit, one at a time, then
``scripts/pnr_report.py`` over the units laid out). Every unit was laid out again for this tree. The line
directory and the always-on block were laid out from this tree's RTL, config and SDC. The other five were
laid out from the tree before the issue-stage change, whose RTL, config and constraints for those units
this tree leaves as they were (the new package constant and the port's snoop-bound check, which is
not synthesized, change none of their netlists).

.. list-table::
   :header-rows: 1

   * - unit
     - cells after synthesis
     - cells + macros after layout
     - nets routed
     - DRC
     - setup WC (ps)
     - hold WC (ps)
     - setup BC (ps)
     - hold BC (ps)
     - area (um2)
     - utilization (%)
     - peak memory (GB)
     - result
   * - datapath
     - 10,995
     - 12,828 + 8
     - 14,258 of 14,258
     - 0
     - 256.9 / 0.0
     - 57.8 / 0.0
     - 819.3 / 0.0
     - 27.9 / 0.0
     - 3,714
     - 31.6
     - 6.4
     - pass
   * - always_on
     - 3,357
     - 5,845 + 0
     - 6,547 of 6,547
     - 0
     - 517.8 / 0.0
     - 23.2 / 0.0
     - 857.6 / 0.0
     - 35.2 / 0.0
     - 612
     - 57.0
     - 2.3
     - pass
   * - ingress
     - 8,376
     - 9,040 + 0
     - 9,405 of 9,405
     - 0
     - 544.8 / 0.0
     - 33.1 / 0.0
     - 928.6 / 0.0
     - 48.4 / 0.0
     - 1,315
     - 42.8
     - 3.8
     - pass
   * - req_table
     - 13,201
     - 13,263 + 0
     - 13,431 of 13,431
     - 0
     - 573.7 / 0.0
     - 73.0 / 0.0
     - 840.4 / 0.0
     - 38.3 / 0.0
     - 1,921
     - 41.7
     - 4.8
     - pass
   * - sync
     - 1,833
     - 2,208 + 0
     - 2,310 of 2,310
     - 0
     - 337.9 / 0.0
     - 28.7 / 0.0
     - 763.9 / 0.0
     - 37.0 / 0.0
     - 252
     - 44.4
     - 1.6
     - pass
   * - line_dir
     - 11,809
     - 13,135 + 0
     - 13,415 of 13,415
     - 0
     - 50.4 / 0.0
     - 67.2 / 0.0
     - 695.2 / 0.0
     - 30.0 / 0.0
     - 1,683
     - 43.5
     - 4.7
     - pass
   * - coh_req
     - 13,237
     - 20,401 + 1
     - 21,791 of 21,791
     - 0
     - 188.8 / 0.0
     - 41.0 / 0.0
     - 782.7 / 0.0
     - 13.3 / 0.0
     - 3,031
     - 50.1
     - 6.3
     - pass


Slack is given as worst slack and total negative slack.

Every unit passed on the run in the table. Earlier runs failed as follows. The request table left two
M5 spacing violations between its clock pin and the neighbouring port pins on its first run, and
routed clean once the clock pin had free tracks beside it. The coherent requester, with its GNT and RSP
inputs at the ideal clock edge, stopped in clock tree synthesis at the flow's cap of hold buffers (20 %
of the instances) on its first run at that edge, with -151.7 ps on its flit registers, and again on the
run before the one in the table, after 3,487 buffers on its fill buffers. The always-on block, once its
registers ran behind their clock gate, stopped at the same cap after 976 buffers on its APB inputs. With the cap raised to 40 % for these two units
(``syn/cts_repair.tcl``), the coherent requester took 3,911 hold buffers and the always-on block 1,053,
and both passed. Before the datapath block, the line store alone missed hold by 102.6 ps after two
attempts, because its macro pins were driven straight from its ports.

Gate-level run
--------------

``make gls`` synthesizes the whole top level at the layout sizes (no layout) and runs
``dv/gls/amu_gls_tb.sv`` on the netlist in Icarus, with the ASAP7 cell models and
``syn/models/fakeregfile_128x64.v``, whose pins match the macro's Liberty view. No flop or RAM word has an
initial value. The bench has its own home model and reference model, including an FP32 adder written
from IEEE 754. Its one test covers:

- a miss with a fill, then hits of every integer opcode, each answered within 6 cycles;
- FP32 adds, and back-to-back ops to one word through the forwarding paths;
- a snoop of the dirty line, whose data must equal the model's line, and the refetch after it;
- barrier arrivals up to a completion and past it;
- an error response, its interrupt and the clearing of its status bit.

It also fails if any valid, credit or link-up output, PREADY, PSLVERR or irq_o is unknown at any cycle
after reset, or high during reset. ``make gls-rtl`` runs the same bench on the RTL in Verilator, because
Icarus cannot read the RTL (it does not take ``inside``). Neither target runs in CI.

.. list-table::
   :header-rows: 1

   * - target
     - result
   * - ``make gls``
     - pass on the netlist of the current RTL (59,131 cells): 33 requests in 377 cycles, every control output known from the first cycle after reset and low in reset
   * - ``make gls-rtl``
     - pass on the current RTL: the same 33 requests in 377 cycles, on random initial state (seed 1)


Known issues
------------

Tests listed in ``dv/known_issues.list`` run in every ``make test`` and are reported, but do not fail it.
Of the AMU's tests, ``hit_run_beside_fill`` and ``snoop_trackers_beside_hits`` are listed there.

.. list-table::
   :header-rows: 1

   * - item
     - reason
   * - layout
     - the whole top level is 59,131 cells at its least sizes (``make gls``), so ``make pnr`` lays it out unit by unit, and every unit passes. The glue of ``amu_top`` (clock gates, the drain register and the unit enables) is not laid out, and a unit's inputs are timed against the SDC's port delays and the inner-unit rule, not against its real neighbours. The line store alone missed hold after two attempts and is laid out only with the execute unit
   * - sync engine area
     - 35,592 cells in ``make synth`` (35,654 alone, ``make synth-sync``), against a target of 20,000. The 64 barrier records stay in flops with two read and two write ports, because the op in E2 reads and writes its record in one cycle. The design notes say what moving them to a register file needs
   * - line directory area
     - 202,531 cells in ``make synth``. The tag CAM alone is about 97,000, with its second search port for the snoop lookup, and the line records most of the rest, since a fully associative search of 256 lines keeps them in flops
   * - snoop bound of 256 cycles
     - hits take the issue slot ahead of a snooped line's forced op and its release read, so the bound is a count of the cycles that runs of up to 7 hits leave, derived in the design notes. An abstract model of those cycles, searched at random, found 147 at worst, and the tests saw 41. A snoop with one issue slot cannot be held to the 32 cycles the design started from while every hit of such a run answers in 6 (design review, D6). The bound is proved only for one line in the snoop windows that fit the formal depths, where no hit meets a snoop. Serving the snoops' work in the order of their arrival, rather than in batches and turns, would cut the count, as the review of the plan found
   * - ops of other lines beside snoops and runs of hits
     - with hits in runs of 7 one free cycle apart and the home spending every snoop credit at once, the snooped lines' forced ops, release reads and refetch fills take most of the cycles the hits leave. The round robin takes every fourth pick, so an op of another line is always issued, but ``snoop_trackers_beside_hits`` saw ops wait up to 483 cycles on the default build, against its limit of 400, and 979 on the base build with seed 1 (37 with the base build's listed seed 2)
   * - hit latency in long runs
     - every claim on E1 gives way to up to 7 hits in a row and is then firm. The 8th and later hit of a longer run joins its chain. ``hit_run_beside_fill`` (a run of 12 hits around a Grant whose line has 6 ops waiting) misses with 11 cycles worst, 5 of its 216 hits late. In ``hit_run_behind_table_op`` the first 7 hits of a run on consecutive cycles answer in 6 cycles and the 8th to 12th in 9 to 13. Eight request credits carry a request every cycle, so a pipeline that issues one op per cycle cannot serve every hit of such a run in 6 cycles and still issue the waiting work
   * - cases seen only in part
     - ``request_no_credit`` cannot see at the ports whether the ingress FIFO has a free entry, except in the link-up cycle and in a drained unit. ``side_chain_meets_p2``, ``hit_run_behind_table_op`` and ``snoop_before_stale_writeback`` infer P2 and the evictor's choice from response and port timing, since they see only the ports. ``snoop_meets_eviction_placed`` starts every round from a reset unit with freshly filled lines, so it does not see an eviction among traffic to other lines, and in none of its rounds is an op performed before the release. In ``snoop_before_stale_writeback`` the competing requester's write always came before the stale WriteBack was dropped, and only the word it writes tells a refetch from a stale copy. The forward-progress count's boundary is pinned by ``snoop_progress_boundary``'s own count from the ports. The reference model's check alone does not see its count moved a cycle, because the unit returns no request credit three cycles after a snoop. ``snoop_during_drain`` and ``snoop_grantack_contention`` check the stated bound and nothing tighter, since the specification states nothing tighter. With a SnpResp held back for queued GrantAcks, or for victim reads, in a copy of the RTL, the test aimed at that case failed on the default build and passed on the small build against the 25-cycle bound stated before hits could take E1 from a snoop's ops, because on the small build at most 4 GrantAcks queue and victim reads are too sparse to push an answer past it. It was not repeated against the present bound, which is far looser. The return of the request credits after link-up is checked only in ``reset_first_cycle``
   * - pipeline model blind spots
     - the pipeline model cannot see the forwarding priority among E3, E4 and E5, nor the tracker's rule that takes P2's op as one that may issue in the classify cycle, since it answers from the cycle after the close at the earliest. Another line's release-read hold falls only in the classify cycle of its snoop, because a hold in any cycle took 460 s, past the limit (it passed with a bound of 19). It catches a P2 op lost after a yield only through a cover that is then not hit. It takes no eviction in any snoop lookup cycle, where the RTL can evict another line, and of the holds on a SnpResp it models only one competing read grant. These rest on the testbench's forwarding and snoop tests and on the ``FirmClaimWins``, ``YieldKeepsP2`` and ``SnoopDataBehindResp`` assertions
   * - drain of a few idle lines
     - the evictor's sweep gives back about one line per 32 cycles when few lines are held (``drain_idle_lines``). No drain time is specified
   * - mutants
     - none is waived. M28, M34 and M35 are proved equivalent with eqy in every ``make mutants`` run (``scripts/mutant_eqy.sh``)



