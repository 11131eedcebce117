# Tresco-AMU

Tresco-AMU is a far-atomics unit for one home slice of a coherent mesh. Cores send it atomic operations
over a credited request port. It holds the lines it works on Unique in its own 16 KB line store, obtains
and returns ownership from the home directory over a second port, and answers on a credited response port.

```
 request port ──► amu_ingress ──► amu_line_dir (tag CAM, line states, chains, evictor)
 (credits)                              │
                                        ▼
                 amu_req_table ◄──► amu_exec ──► amu_line_store (8 banks, 16-bit lane masks)
  response ◄──── (entries, issue,       │                ▲
  port            responses)            ▼                │
                                   amu_coh_req ◄─────────┘──► home port
                                   (fetch, fill, writeback,    (REQ, WB, SRSP / GNT, RSP, SNP)
                                    retry, snoop)
  APB4 ──► amu_regs ──► irq_o
```

## Features

| feature | state |
|---|---|
| Integer atomics (swap, CAS, add, and, or, xor, signed and unsigned min and max, 32 and 64 bits) | built and tested at the top level |
| Ownership: ReadUnique, Grant, Grant with error, GrantAck, WriteBack, Evict, WbAck | built and tested at the top level |
| Decode errors, error status, first-error capture and interrupt | built and tested at the top level |
| Retry on the home port, with the configured backoff | built and tested at the top level |
| Snoops: close at lookup, one forced op for forward progress, release within 25 cycles | built and tested at the top level |
| FP32 and BF16 atomic add | not built |
| Barriers and wait-on-address monitor | not built |
| Power control and idle clock gating | not built |
| Drain command | not built |

## Build and test

The test command, also run by `.ci/run`:

```
make lint test elab mutants
```

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on each shipped build; waivers with reasons in `lint/waivers.vlt` |
| `make test` | top-level tests of `dv/tests.list` and the execute pipeline's unit bench, with assertions on |
| `make elab` | Yosys reads the whole design and fails on a latch, loop, undriven or multiply driven net |
| `make mutants` | runs the deliberate test bugs of `dv/mutants.tsv`, each on a copy of `rtl/` |
| `make model` | rumur protocol and pipeline models in `model/` (outside CI) |
| `make synth` | OpenROAD flow synthesis for ASAP7 and a slow-corner timing report (outside CI) |

## Measured results

Figures from `make test`, default build, home latency 60 cycles.

| target | required | measured | test |
|---|---|---|---|
| line-store hit, request to response | at most 6 cycles | 6 cycles, also after 40 and 1,000 idle cycles | `hit_latency_opcodes`, `hit_latency_idle` |
| same-line stream after the first fill | 1 per cycle | 1.000 per cycle over 1,000 ops | `same_line_stream` |
| distinct cold lines | 0.5 per cycle | 0.519 per cycle over 2,304 ops (0.515 after the first 256) | `cold_line_stream` |
| snoop answered, snoop to answer on the ports | the stated 25 cycles | 18 cycles worst seen | `snoop_bound` |
| clock enables with no traffic | under 5 % of flop-cycles | not measured, power control not built | none |

`make synth` (full size, FP add and the sync engine not yet in the design) gives 294,501 cells and 23
register-file macros. At the slow corner, before placement and with ideal clocks, the worst setup slack is
-115.7 ps against the 1,876 ps clock. Every failing endpoint is in the issue stage of `amu_line_dir`: the
path from the picked slot through its head entry, the request table's next pointer and the tail compare
to the 256 ready bits. `make model` runs both models clean: 2,850,176 states for the protocol model and
446,516 for the pipeline model, each under five minutes.

## Known issues

Tests listed in `dv/known_issues.list` run in every `make test` and are reported, but do not fail it.

| item | reason |
|---|---|
| `drain` fails | the drain command is not built |
| FP_EN and SYNC_EN default to 0 | the FP adder and the synchronization engine are not built; setting either to 1 stops elaboration, so only the build without both is linted and tested |
| power control, barriers, wait monitor, FP add | not built |
| idle-power target | not measured, power control is not built |
| 533 MHz at the slow corner | missed by 115.7 ps on the issue path (`make synth`); the head entry and its next pointer must be read a stage earlier |
| layout | not run: the full design is far over the 40,000 cells the flow takes in one piece, and even the small build synthesizes to about 98,000 cells |
| mutants M18 and M21 survive | M18 only adds payload RAM reads on the fast path, which no port shows. M21 changes the issue stage only in a cycle where the snoop hold meets a valid P2 op, which no test has reached and which is not yet shown equivalent. M12 is waived as equivalent (`dv/mutants.tsv`) |
| formal proofs, coverage | not run in CI yet |
| snoop bound of 25 cycles | derived for the design, not shown to be reached; the tests saw 18 |
