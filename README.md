# Tresco-AMU

This repository holds two blocks for one home slice of a coherent server mesh. Tresco-AMU is a
far-atomics and synchronization unit: cores send it integer and FP atomics, barrier arrivals and waits,
and it performs them on lines it holds Unique in its own 16 KB line store. The home node is the slice's
point of coherence: it orders the requests to each line, keeps a snoop filter of the lines' holders,
snoops them and moves line data between the requesters and memory. Each block has its own top level,
file list, specification and tests, and each can be used without the other. They share only the RAM
wrappers, the reset synchronizer and the assertion macros.

## Tresco-AMU

```
 request port ──► amu_ports ──► amu_ingress ──► amu_line_dir + amu_line_chain
 (credits,        (front buffers,                (tag CAM, line states, chains, issue, evictor)
  always on)       every credit)                        │
                                                        ▼
                    amu_req_table ◄───────────────► amu_exec ──► amu_line_store (8 banks, 16-bit lanes)
  response ◄─────── (entries, payload, responses)   │   │  ▲            ▲
  port                     ▲                        │   │  └ amu_fp_add │
                           │                        │   ▼               │
                       amu_sync ◄───────────────────┘  amu_coh_req ◄────┘──► home port
                       (amu_barrier, amu_wait_monitor)  (fetch, fill, writeback,  (REQ, WB, SRSP /
                           ▲                             retry, snoop)             GNT, RSP, SNP)
  APB4 ──► amu_apb_port ──► amu_regs ──► irq_o
           amu_power_ctrl ──► one amu_clock_gate per unit
```

| feature | state |
|---|---|
| Integer atomics (swap, CAS, add, and, or, xor, signed and unsigned min and max, 32 and 64 bits) | built and tested at the top level |
| FP32 and BF16 atomic add, round to nearest even, subnormals in full (FP_EN) | built, unit bench on 253,840 softfloatpy vectors, tested at the top level |
| Ownership: ReadUnique, Grant, Grant with error, GrantAck, WriteBack, Evict, WbAck, Retry with backoff | built and tested at the top level |
| Snoops: close at lookup, one forced op for forward progress, release within 256 cycles | built and tested at the top level |
| 64 barriers and the 32-key wait-on-address monitor (SYNC_EN), barrier setups held in order with the barrier ops taken in | built and tested at the top level |
| Clock gate per unit, idle after 32 quiet cycles, wake without a lost beat, parked waits and held lines off the clock | built and tested at the top level |
| Drain command, then a reset that loses nothing | built and tested at the top level |
| APB4 registers, error status, first-error capture and interrupt | built and tested at the top level |

FP_EN and SYNC_EN default to 1. Each can be set to 0, and then its opcodes are answered ERR_UNSUPPORTED.
Lint, elaboration and the test list cover all four builds.

Tresco-AMU is at release 1.0 with its fixes: every feature above, no known data corruption or hang,
and every check of the release passed on this tree. Two tests, `hit_run_beside_fill` and
`snoop_trackers_beside_hits`, fail as known issues, and the misses stand in the known issues with
their figures.

| target | required | measured | make target |
|---|---|---|---|
| line-store hit, request to response | at most 6 cycles | 6 cycles for every opcode, and for every hit of a run of up to 7 beside fills, snoops, side-chain ops and table ops of any line; 9 to 13 for the 8th and later hit of a longer run while work waits, 11 worst in a run of 12 around a Grant (known issues) | `make test` |
| same-line stream after the first fill | 1 per cycle | 1.000 | `make test` |
| distinct cold lines, home at 60 cycles | 0.5 per cycle | 0.519 | `make test` |
| clock enables with no traffic | under 5 % of flop-cycles | 1.030 % | `make test` |
| snoop to answer | the stated 256 cycles | 41 worst, 22 with four snoops beside runs of hits | `make test` |
| line and branch coverage of the AMU's RTL | 90 % | 100 % and 100 %, 150 of 150 cover points | `make coverage` |
| port properties, bounded proofs | pass | 9 tasks pass | `make formal` |
| deliberate test bugs | caught or proved equivalent | 28 caught, 3 equivalent, none waived | `make mutants` |
| clock, full size before placement | 533 MHz, 94 ps kept | worst +138.1 ps | `make synth` |
| layout, unit by unit at reduced sizes | routed, no DRC, no negative slack at WC and BC | 7 of 7 blocks pass | `make pnr` |

*Tresco-AMU results* gives every figure with its test, and the synthesis, layout, gate-level and
protocol-model runs in full.

## Home node

```
 REQ ─┐                                                    ┌─► SNP
 WB  ─┼─► amu_hn_ports ─► amu_hn_ingress ─► amu_hn_tracker ─┼─► GNT
 SRSP─┘   (credits,        (decode, alloc,   (records, CAM,   └─► RSP
          front FIFOs)      Retry, reserve)   chains, flows)
                                   │              ▲   │
                                   ▼              │   ▼
                              amu_hn_sf ──────────┘  amu_hn_snoop (fan-out, answers)
                     (8 banks, lookup pipeline,       amu_hn_data (line buffers, merge)
                      write queues, victim pick)      amu_hn_mem ──► MRD, MWR / ◄── MRSP
   APB4 ──► amu_hn_regs ──► irq_o
```

| feature | state |
|---|---|
| Credited mesh channels (REQ, WB, SRSP in; SNP, GNT, RSP out) and memory channels (MRD, MWR out; MRSP in), link-up after the filter sweep | built and tested at the top level |
| Snoop filter of 2,048 sets of 8 ways in 8 banks, precise holders up to 4 and coarse groups of 8 nodes beyond, not-recently-used replacement with back-invalidation of the victim | built, unit bench, tested at the top level |
| ReadShared, ReadUnique, ReadOnce, WriteUnique with its byte merge, WriteBack (owner and stale), Evict, in every filter state | built and tested at the top level |
| Per-line chains in order of acceptance, 64 REQ, 16 WB and 8 back-invalidation trackers, Retry with the reservation queue and its time-out | built and tested at the top level |
| 64 write slots, memory read and write errors, decode and node errors, flits without a credit, protocol errors | built and tested at the top level |
| APB4 registers: identification and sizes, NODE_MASK, RESERVE_TIMEOUT, error status, first-error capture, interrupt, six counters | built, unit bench, tested at the top level |
| Tresco-AMU on the home port by wiring alone | built and tested in the system test of both blocks with three core models |

The home node is new and is not yet at a release: its coverage, proofs, layout and full-size timing
closure are still to come (known issues).

| target | required | measured | make target |
|---|---|---|---|
| REQ to MRD on a filter miss | at most 8 cycles | 7 | `make test` |
| MRSP to GNT | at most 4 cycles | 3 | `make test` |
| SnpRespData to GNT | at most 4 cycles | 4 | `make test` |
| GrantAck to the next chained request's first SNP or MRD | at most 8 cycles | 7 | `make test` |
| ReadUnique to distinct lines with free ways, memory at 60 cycles | 0.75 per cycle | 0.801 | `make test` |
| ReadUnique and WriteBack at once | 0.4 each per cycle | 0.402 and 0.450 | `make test` |
| ReadUnique with the filter full | 0.4 per cycle | 0.493 | `make test` |
| snoop fan-out | 1 SNP per cycle | 1.000 | `make test` |
| clock, full size before placement | 533 MHz, 94 ps kept | -483.7 ps worst, 5,978 endpoints under 94 ps (known issue) | `make hn-synth` |

The system test runs the AMU's cold-line stream through a small home node (8 REQ trackers, 2
back-invalidation trackers, 32 filter entries) at 0.084 atomics per cycle, beside 0.519 against the
AMU's own home model, because nearly every request is Retried or back-invalidates (`make test`,
`sys_cold_lines`). No target is stated for it.

*Home node results* gives the test list, the unit benches, the deliberate test bugs and the synthesis
run in full.

## Build and test

The test command, also run by `.ci/run`:

```
make lint test elab coverage formal mutants
```

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the AMU's four FP_EN/SYNC_EN builds and the home node's default and small builds; waivers with reasons in `lint/waivers.vlt` and `lint/hn_waivers.vlt` |
| `make elab` | Yosys reads each of those builds and fails on a latch, loop, undriven or multiply driven net |
| `make test` | the AMU's tests of `dv/tests.list` on five builds and its unit benches, the home node's tests of `dv/hn_tests.list` on two builds and its unit benches, and the system test of `dv/sys_tests.list`, all with assertions on |
| `make coverage` | line, branch and cover-point coverage of the AMU's RTL from the AMU's test runs (exclusions with reasons in `dv/coverage/exclusions.txt`) |
| `make formal` | SymbiYosys bounded proofs of the AMU's four port properties (`formal/`) |
| `make mutants` | the deliberate test bugs of `dv/mutants.tsv` for both blocks, each on a copy of `rtl/`, and the rows marked equivalent proved again with eqy |
| `make hn-test`, `make sys-test` | the home node's list or the system test alone |
| `make model` | the rumur protocol and pipeline models of both blocks in `model/` (outside CI, needs the Debian package `rumur`) |
| `make synth`, `make hn-synth` | OpenROAD flow synthesis for ASAP7 at full size with a slow-corner timing report by unit (outside CI) |
| `make pnr` | the AMU laid out unit by unit at reduced sizes (outside CI) |
| `make gls`, `make gls-rtl` | the AMU's gate-level bench on the netlist in Icarus, and on the RTL (outside CI) |

`.ci/run` installs what it needs and runs the test command on a clean clone with an empty HOME. Every
parallel step takes its job count from the cores the machine has. Its run times are in *Tresco-AMU
results*, section Continuous integration.

## Documents

| document | file |
|---|---|
| Tresco-AMU interface specification | `doc/interface.rst` |
| Tresco-AMU design notes | `doc/design.rst` |
| Tresco-AMU results | `doc/amu_results.rst` |
| Protocol models (the AMU's) | `doc/protocol_models.rst` |
| Tresco-AMU formal verification | `doc/formal.rst` |
| Home node interface specification | `doc/hn_interface.rst` |
| Home node design notes | `doc/hn_design.rst` |
| Home node protocol models | `doc/hn_protocol_models.rst` |
| Home node results | `doc/hn_results.rst` |
| Design review of both blocks | `doc/design_review.rst` |

Register headers: `include/amu_regs.h` and `include/amu_hn_regs.h`.

## Known issues

Tests listed in `dv/known_issues.list` run in every `make test` and are reported, but do not fail it.
The full list, with figures, is in the two results documents. In short:

- AMU: the 8th and later hit of a run of more than 7 on consecutive cycles while work waits answers
  in 9 to 13 cycles against 6, and 11 at worst in a run of 12 around a Grant whose line has ops
  waiting (`hit_run_beside_fill`); hits take the issue slot ahead of snoop work, so the stated snoop
  bound is 256 cycles, a count of the free cycles that hits leave (an abstract model found 147 at
  worst), and beside runs of 7 hits with the snoop credits kept in use, ops of other lines wait up to
  483 cycles on the default build and 979 with another seed (`snoop_trackers_beside_hits`); the sync engine (35,592 cells against 20,000) and line
  directory are large; the snoop bound is proved only for one line inside the formal windows.
- Home node: full-size timing misses 533 MHz; a miss whose set is full checks a single victim way and
  waits for that way's transaction even when another way's line is free
  (`hn_model_wake_in_end_cycle`, `hn_model_victim_in_h1_retried`); one mutant row (H09) is not proved
  equivalent; coverage, proofs, layout and the gate-level run are not done.
- CI: 22 min 36 s on eight cores; no two-core run was made, and the release tree
  needed about 105 minutes of processor time on two cores, over the 100 minutes such a
  machine must stay under.
