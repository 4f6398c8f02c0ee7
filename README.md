# Lipsia-SCH

Lipsia-SCH is the central cell scheduler of a single-stage, bufferless 64 x 64
crossbar. It serves 64 ports with 256-byte cells in four traffic classes. The
block keeps an image of the 16,384 virtual output queues held by the line
cards, learns arrivals from the ingress control links, computes iSLIP
matchings in eight-cycle slots at 480 MHz, sends a grant word to every port
and drives the crossbar configuration. The specification is
[doc/interface.rst](doc/interface.rst).

## Block diagram

```
               rx_word[64]                                  tx_word[64]
                   |                                            ^
                   v                                            |
            +-------------+  ops   +---------------+  ring  +--------------+
            | lps_link_rx |------->| lps_voq_image |<-------| lps_grant_tx |
            |  x 64       |        | banks, ring,  |        +--------------+
            +-------------+        | bitmaps       |               ^
               |  link state       +---------------+               | records
               v                          | nonempty        +--------------+
            +------------+  class_ok  +---------+  requests +------------+  |
            | lps_credit |----------->| lps_req |---------->| lps_match  |--+-> lps_align
            +------------+            +---------+           | iSLIP x E  |  commit   |
                                                            +------------+           v
            +---------+                                                        xbar_cfg
   APB4 --->| lps_csr |---> controls and status of every unit
            +---------+
```

## Features

The features of the block, and what of each is built, are listed below.

| Feature | State |
|---|---|
| Ingress link CRC, range and sequence checks, link state machine with marker echo and RTT measurement | Built |
| VOQ image of 64 banks in RAM with nonempty and at-least-two bitmaps, operation queue and window | Built |
| Class 0 strict priority, deficit weights per output, reduced first-iteration matrix | Built |
| iSLIP with two tiers, three iterations, diagonal rule, commit validation | Built |
| Grant delay lines, crossbar delay line of 128 rows, R change rule | Built |
| Grant word encoding with CRC-16 and history ring writes | Built |
| IQ64 XOFF | Built |
| APB4 register file with handshake crossing | Built |
| CIOQ2 second engine, credits and audits | Elaborates, not tested |

## Build and test

The flow image provides Verilator 5.052, slang, Yosys with `read_slang`,
Verible and g++. The test command is:

```
make lint elab test
```

The make targets are listed in the following table.

| Target | What it runs |
|---|---|
| `lint` | Verilator `-Wall` with the waivers of `rtl/lps_lint.vlt`, and slang, on both builds |
| `elab` | slang undriven checks, then Yosys elaboration with latch, loop and driver checks, on both builds |
| `test` | Unit tests and the top-level Verilator harness with the reference model |

## Measured results

The figures below were measured by `make test` (target `test-top`) on the
IQ64 build, with every grant word and crossbar configuration compared against
the reference model in every slot. They are listed in the following table.

| Figure | Case | Target | Measured |
|---|---|---|---|
| Granted/offered, uniform Bernoulli 95% load, 20,000 slots after 2,000 of warm-up | `bernoulli_throughput` | at least 0.97 | 0.9981 |
| Arrival word to grant word, idle switch, port with delay 0 | `latency` | at most 3 slots | 3 slots |
| Arrival word to grant word, idle switch, port with delay 63 | `latency` | 3 + 63 slots | 66 slots |
| Class shares at one output, quanta 1 and 3 | `class_shares` | 1:3 | 1:2.96 |
| Cells lost or duplicated, 1 in 1,000 words corrupted on every link in both directions, with drops, duplicates, stale words and loss runs | `link_faults` | 0 | 0 |

The error-run figures of the requirements (image exact within 256 slots of
the last error, throughput within 2 points of the error-free run) are not
measured yet.

Every case also checks that each matching is one-to-one, that no VOQ is
granted beyond the model's image count, that no cell is lost or duplicated
end to end and that every cell meets its crossbar configuration. The cases
are described in `dv/tb/README.rst`.

## Verification

The verification items are listed in the following table.

| Item | Where | State |
|---|---|---|
| Reference model, written from the specification only | `dv/model` | Runs in every top-level case, self-test in `test-model` |
| Top-level harness with line cards, links with delay and error injection, crossbar and egress buffers | `dv/tb`, `dv/tests/cases` | 13 cases pass |
| CRC-16 against a table-driven reference and the worked examples | `dv/unit/crc` | Passes |
| RAM wrappers against a reference array | `dv/unit/ram` | Passes |
| Mutant table of 30 deliberate test bugs | `dv/mutants` | Drawn and committed, not run |

## Known issues

The following items are open. Each line gives the reason.

| Item | Reason |
|---|---|
| CIOQ2 engine B, credits and audits are not tested | The build elaborates and lints. The image serves 5 window operations per slot in CIOQ2 instead of the 6 that the specification gives, because two commits and six operations do not fit the bank schedule. The specification is to be settled with the CIOQ2 work. |
| CIOQ2 audits for an input that goes down are not started | lps_credit cannot see which grants the input has in flight, and lps_voq_image does not yet report them as ambiguous. |
| CIOQ2 credit logic and the engine-B grant path are long | A generic synthesis of lps_credit gives about 356,000 two-input gates and 55 logic levels, mostly the count of missed returns per output and class over 64 inputs. At delay 0 the engine-B grant runs combinationally from validation to the grant word register in one cycle. |
| CTRL.R is stored as written from 0 to 127 | The specification gives 1 to 64. R = 0 would break the engine-B crossbar line. |
| Mutants are not run and not in CI | Every mutant needs its own harness build of about 15 minutes, so 30 mutants do not fit the CI time. `make mutants` runs them. |
| CI time is above the ten-minute aim | `.ci/run` took 28 minutes on an 8-core machine. Verilator takes about 7 minutes to lint each 64-port build and about 10 to build the harness, because the 64 x 64 x 4 bit matrices expand into about 200 MB of C++. |
| lps_match uses about 55,700 flops per engine | The plan estimated about 25,000. The grants are stored split by pointer for the accept cycle. |
| Synthesis, layout, coverage and formal proofs are not run | Not built yet. |
| Error-run targets (image exact within 256 slots, throughput within 2 points) are not measured | The harness injects the errors, but the two figures are not computed yet. |
| Design review rows 3 to 10 and cases 14 and 15 have no test yet | See `doc/design_review.rst`. |
| A core reset drops the cells of grants already departed | The crossbar delay line restarts empty, so those cells find no configuration (639 cells in case `core_reset`). The specification states it in section 12. |
| The fake RAM macros have no simulation model of their own | The wrappers map to them under `LPS_ASAP7_MACROS`, which only synthesis uses so far. |
