Home node results
=================

These are the figures of the home node as it stands, each with the make
target that measured it. The home node is not yet at a release. What is left
is listed under Not yet done and in the known issues.

Tests
-----

``make test`` builds the home node's top-level testbench (``dv/hn_tb``) on two
builds and runs ``dv/hn_tests.list`` on them, with assertions on and every
flop starting from a random value. The ``default`` build has the default
sizes. The ``small`` build has 16 sets of 2 ways in 2 banks, 8 REQ, 4 WB and
2 back-invalidation trackers, 4 write slots and 4 reservation slots, so
back-invalidations, Retries and full pools are frequent.

The bench holds a reference model of every line's value and of the holders
that the filter may name, written from *Home node interface specification*.
Its requester models keep small caches and the requesters' obligations, and
one of them keeps Tresco-AMU's rules. The memory model answers after 60
cycles and keeps per-line order. Every run checks that each accepted REQ gets
exactly one Grant, Grant with error or Retry and each WB flit exactly one WbAck
or Comp, that no line has two owners or an owner beside sharers, that every
Grant carries the reference model's data, the AMU's home rules, and the
credits of every channel.

.. list-table::
   :header-rows: 1

   * - group
     - tests
   * - smoke and registers
     - ``hn_smoke``, ``hn_regs``
   * - every row of the flow table
     - ``hn_flow_*`` (12 tests)
   * - every row of the error table
     - ``hn_err_*`` (6 tests), ``hn_random_errors``
   * - the review findings
     - ``hn_owner_snoop_states`` (HR1), ``hn_same_line_back_to_back``,
       ``hn_chain_on_ending_tracker`` and ``hn_writeback_meets_victim``
       (HR2), ``hn_set_spacing`` (HR3), ``hn_full_filter`` (HR4),
       ``hn_write_error_reused_tracker`` (HR5), ``hn_wb_waits_for_tracker``
       (HD1), ``hn_err_mem_read_restore`` (HD2), ``hn_err_shared_data`` (HD3)
   * - the protocol models' counterexamples
     - ``hn_model_*`` (5 tests)
   * - races on one line
     - ``hn_race_*`` (4 tests)
   * - limits
     - ``hn_pools_full``, ``hn_retry_reserve``, ``hn_reserve_timeout``,
       ``hn_write_slots_full``, ``hn_coarse``
   * - reset
     - ``hn_reset_traffic``, ``hn_first_access``
   * - random traffic with back-pressure on every channel
     - ``hn_random`` on 11 seeds over both builds
   * - targets
     - ``hn_perf_*`` (5 tests)

The unit benches run in the same target: ``hn_sf_unit`` (the snoop filter
against its own model of the set contents, with directed same-set lookups at
every spacing from 1 to 6 cycles), ``hn_periph_unit`` (ports, registers, line
buffer and memory unit) and ``hn_tracker_unit`` (the tracker with a model of
the flows).

The system test (``dv/sys_tb``, ``dv/sys_tests.list``) joins ``amu_top`` and
a small ``amu_hn_top`` by the wiring of the specification, with three core
models, a fabric model driving the AMU's atomics on the lines the cores also
use, and memory. It checks every AMU response against the line's order of
ownership, every Grant, every core read and the final memory contents after
the AMU has been drained. The ``evict`` build gives the AMU 16 lines so that
its evictor runs.

Results of the last ``make test``: 91 passed and 2 failed, both known issues, in ``make hn-test`` on this tree. The system test: 5 passed and 0 failed in ``make sys-test``.

Targets
-------

Figures from ``make test``, default build, memory at 60 cycles. Latencies are
counted from the cycle one flit is valid to the cycle the other is valid.

.. list-table::
   :header-rows: 1

   * - target
     - required
     - measured
     - test
   * - REQ to MRD on a filter miss
     - at most 8 cycles
     - 7
     - ``hn_perf_latency``
   * - MRSP to GNT
     - at most 4 cycles
     - 3
     - ``hn_perf_latency``
   * - SnpRespData to GNT
     - at most 4 cycles
     - 4
     - ``hn_perf_latency``
   * - GrantAck to the next chained request's first SNP or MRD
     - at most 8 cycles
     - 7
     - ``hn_perf_latency``
   * - ReadUnique to distinct lines with free ways, GrantAck 8 cycles after
       each Grant
     - 0.75 per cycle
     - 0.801
     - ``hn_perf_read_unique``
   * - ReadUnique and WriteBack to distinct lines at once
     - 0.4 each per cycle
     - 0.402 and 0.450
     - ``hn_perf_read_write``
   * - ReadUnique with the filter full, every miss back-invalidating a clean
       line held by one node
     - 0.4 per cycle
     - 0.493 (REQ to MRD 44.6 cycles on average, 294 at most)
     - ``hn_perf_full_filter``
   * - snoop fan-out
     - 1 SNP per cycle
     - 1.000
     - ``hn_perf_snoop``

The ReadUnique share of the mixed stream clears its target by 0.5 %.

Deliberate test bugs
--------------------

Rows H01 to H30 of ``dv/mutants.tsv`` were drawn with seed 41 across the
home node's units by ``scripts/mutants.sh draw`` and run by ``make mutants``
with the AMU's rows. Six rows had their test changed after the first run to
the test aimed at their case (H05, H13, H17, H20, H28 and H29 name a test of
Retries, chains, read errors, ReadOnce, random traffic and write errors), and
the first run found that the run script did not read the home node's test logs,
which was fixed. Results of the last ``make mutants``: 24 caught by their tests, 3 proved equivalent by eqy, 2 waived and 1 a known issue, in the ``make mutants`` of the ``.ci/run`` on this tree.

- H07, H10 and H23 are proved equivalent by eqy in every run
  (``scripts/mutant_eqy.sh``), each at reduced sizes given in its row.
- H26 and H27 are waived with their reasons in the table.
- H09 is equivalent by reasoning, but eqy did not finish partitioning the
  tracker within ten minutes, and two rows are already waived. It is a known
  issue.

Protocol models
---------------

``make model`` runs the home node's two rumur models beside the AMU's. In the
last run, with four threads on a loaded machine, the protocol model explored
1,581,399 states in 153 to 172 s and the pipeline model 57,742 states in 27 to
30 s, both with no error. *Home node protocol models* gives what each leaves
out and every switch with its counterexample.

Synthesis
---------

``make hn-synth`` synthesizes ``amu_hn_top`` at its default sizes for ASAP7
(``syn/hn_config.mk``, ``syn/hn_constraints.sdc``, hierarchical synthesis as
for the AMU) and times it at the slow corner with ideal clocks before
placement (``syn/hn_sta_synth.tcl``). The target is 94 ps of setup slack at
every endpoint at 1,876 ps. The figures are from one run of the two steps of
``make hn-synth`` on this tree.
Synthesis took about 19 minutes on two cores. Total negative slack is
-1,013,754 ps. The 34 macros are 24 ``fakeram7_256x256`` in the filter banks,
8 ``fakeregfile_128x64`` in the line buffer and 2 in the fan-out queue.

.. list-table::
   :header-rows: 1

   * - unit
     - instance
     - cells
     - macros
     - flops
     - endpoints under 94 ps
     - worst setup slack (ps)
     - worst path, start to end
   * - snoop fan-out and answers
     - ``u_snoop``
     - 41,728
     - 2
     - 6,753
     - 798
     - -483.7
     - ``u_sf/u_decide/victim_query_line_o[25]`` to ``u_snoop/u_queue.ram_count_q[5]``
   * - ports
     - ``u_ports``
     - 38,959
     - 0
     - 7,560
     - 28
     - -434.1
     - ``u_sf/u_decide/victim_query_line_o[25]`` to ``u_ports/u_snp_credit.count_q[6]``
   * - memory
     - ``u_mem``
     - 19,067
     - 0
     - 4,153
     - 4,088
     - -244.0
     - ``u_ports/u_mwr_credit.count_q[1]N`` to ``u_mem/slot_rec_q[55][11]``
   * - trackers and flows
     - ``u_tracker``
     - 185,971
     - 0
     - 14,555
     - 469
     - -182.8
     - ``u_ports/u_mwr_credit.count_q[1]N`` to ``u_tracker/u_flow/gack_wait_q[11]``
   * - line buffer
     - ``u_data``
     - 10,064
     - 8
     - 1,160
     - 571
     - 11.1
     - ``u_ports/u_mwr_credit.count_q[1]N`` to ``u_data/rd_q[62]``
   * - snoop filter
     - ``u_sf``
     - 229,061
     - 24
     - 28,275
     - 24
     - 88.3
     - ``u_tracker/u_lookup_queue/restore_q[21]N`` to ``u_sf/g_bank[1].u_bank/u_ram/g_macro.g_row[0].g_col[0].u_macro/ce_in``
   * - ingress
     - ``u_ingress``
     - 8,933
     - 0
     - 1,331
     - 0
     - 397.8
     - ``u_ports/u_req.u_fifo.rd_ptr_q[0]N`` to ``u_ingress/slot_q[267]``
   * - registers
     - ``u_regs``
     - 4,033
     - 0
     - 542
     - 0
     - 635.9
     - ``u_snoop/answer_trk[0]`` to ``u_regs/capture_q[27]``
   * - top level
     - ``(top)``
     - 7
     - 0
     - 0
     - 0
     - 725.4
     - ``apb_paddr_i[3]`` to ``apb_prdata_o[2]``
   * - reset synchronizer
     - ``u_reset_sync``
     - 3
     - 0
     - 3
     - 0
     - 1709.1
     - ``u_reset_sync.sync_q[0]N`` to ``u_reset_sync.released_o``
   * - total
     -
     - 537,826
     - 34
     - 64,332
     - 5,978
     - -483.7
     -

Each failing group is one cycle of logic that crosses several units:

- The victim line registered in S4 goes to the tracker's CAM, whose answer
  gates the whole lookup result, and in the same cycle the flow picks the
  direct fan-out, muxes its fields by an encoded index and the snoop unit runs
  its bypass into the SNP credit counter. The victim query and the direct
  fan-out cannot both sit behind S4.
- The line-buffer read pick forms its candidates from the GNT and MWR credits
  and the free write slot, picks one of 88 by round robin and updates the slot
  records, every tracker's wait bits and the credit counters in the same
  cycle.
- A registered snoop answer reads its tracker's answer state by a 128-entry
  mux, decides the end of the fan-out, and the flow turns it into a memory read
  in the same cycle.
- The lookup pick, the record mux and the bank's accept and write-queue pop
  follow each other in one cycle.

Not yet done
------------

- ``make coverage`` and ``make formal`` cover the AMU only. The home node's
  benches carry no coverage counters, and its proofs are not written.
- The home node is not laid out and has no gate-level run.
- The full-size design misses 533 MHz (Synthesis above).

Known issues
------------

.. list-table::
   :header-rows: 1

   * - item
     - reason
   * - victim choice
     - A miss whose set is full checks one not-recently-used way. When that
       way's line has a transaction, the miss waits for its end, even when
       another way's line has none. It is never lost, because every
       transaction ends, but it can be served hundreds of cycles late.
       ``hn_model_wake_in_end_cycle`` and ``hn_model_victim_in_h1_retried``
       fail on this and are listed in ``dv/known_issues.list``.
   * - full-size timing
     - -483.7 ps worst at full size and 5,978 endpoints under the 94 ps kept, in ``make hn-synth``. The paths and what makes them long are under Synthesis. No path has been pipelined yet.
   * - H09
     - As under Deliberate test bugs.
   * - coarse answers and NODE_MASK
     - Coarse answers are checked against the current NODE_MASK, so a
       NODE_MASK write during a coarse fan-out can misjudge an answer. The
       specification allows NODE_MASK changes only for nodes that hold
       nothing.
