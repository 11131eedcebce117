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
                                   (fetch, fill, writeback)    (REQ, WB, SRSP / GNT, RSP, SNP)
  APB4 ──► amu_regs ──► irq_o
```

## Features

| feature | state |
|---|---|
| Integer atomics (swap, CAS, add, and, or, xor, signed and unsigned min and max, 32 and 64 bits) | built and tested at the top level |
| Ownership: ReadUnique, Grant, Grant with error, GrantAck, WriteBack, Evict, WbAck | built and tested at the top level |
| Decode errors, error status, first-error capture and interrupt | built and tested at the top level |
| Retry on the home port, with the configured backoff | built and tested at the top level |
| Snoop handling | not built; the unit returns no snoop credits, so the home cannot snoop it |
| FP32 and BF16 atomic add | not built |
| Barriers and wait-on-address monitor | not built |
| Power control and idle clock gating | not built |
| Drain command | not built |

## Build and test

The test command, also run by `.ci/run`:

```
make lint test elab
```

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on each shipped build; waivers with reasons in `lint/waivers.vlt` |
| `make test` | top-level tests of `dv/tests.list` and the execute pipeline's unit bench, with assertions on |
| `make elab` | Yosys reads the whole design and fails on a latch, loop, undriven or multiply driven net |
| `make model` | rumur protocol models in `model/` (outside CI) |

## Measured results

Figures from `make test`, default build, home latency 60 cycles.

| target | required | measured | test |
|---|---|---|---|
| line-store hit, request to response | at most 6 cycles | 6 cycles, also after 40 and 1,000 idle cycles | `hit_latency_opcodes`, `hit_latency_idle` |
| same-line stream after the first fill | 1 per cycle | 1.000 per cycle over 1,000 ops | `same_line_stream` |
| distinct cold lines | 0.5 per cycle | 0.519 per cycle over 2,304 ops (0.515 after the first 256) | `cold_line_stream` |
| clock enables with no traffic | under 5 % of flop-cycles | not measured, power control not built | none |

## Known issues

Tests listed in `dv/known_issues.list` run in every `make test` and are reported, but do not fail it.

| item | reason |
|---|---|
| `drain` fails | the drain command is not built |
| FP_EN and SYNC_EN default to 0 | the FP adder and the synchronization engine are not built; setting either to 1 stops elaboration |
| snoop handling, power control, barriers, wait monitor, FP add | not built |
| snoop bound, idle-power target | not measured, their logic is not built |
| formal proofs, coverage, mutants | not run in CI yet |
| synthesis timing at 533 MHz | not yet measured |
