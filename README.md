# Lipsia-SCH

Lipsia-SCH is the central cell scheduler of a single-stage, bufferless 64 x 64
crossbar. It serves 64 ports with 256-byte cells in four traffic classes. The
block keeps an image of the 16,384 virtual output queues held by the line
cards, learns arrivals from the ingress control links, computes iSLIP
matchings in eight-cycle slots at 480 MHz, sends a grant word to every port
and drives the crossbar configuration. The specification is
[doc/interface.rst](doc/interface.rst), and the design review is
[doc/design_review.rst](doc/design_review.rst).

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

## Builds

The two shipped builds and the two reduced test configurations of the same
RTL are listed in the following table. The test configurations are not
shipped. They run most of the testbench cases, because a 64-port testbench
takes several minutes to build.

| Build | Ports | Engines | Flow control | Top | Use |
|---|---|---|---|---|---|
| IQ64 | 64 | 1 | XOFF | `lps_iq64_top` | Shipped |
| CIOQ2 | 64 | 2 | Credits | `lps_cioq2_top` | Shipped |
| iq8 | 8 | 1 | XOFF | `lps_test_top` (dv/tb) | Test configuration |
| cioq8 | 8 | 2 | Credits | `lps_test_top` (dv/tb) | Test configuration |

## Features

The features of the block, and what of each is built, are listed below.

| Feature | State |
|---|---|
| Ingress link CRC, range and sequence checks, link state machine with marker echo and RTT measurement | Built |
| VOQ image of 64 banks in RAM with nonempty and at-least-two bitmaps, operation queue and window of six operations | Built |
| Class 0 strict priority, deficit weights per output, reduced first-iteration matrix | Built |
| iSLIP with two tiers, three iterations, diagonal rule, commit validation | Built |
| Grant delay lines, crossbar delay line of 128 rows, R change rule | Built |
| Grant word encoding with CRC-16 and history ring writes | Built |
| IQ64 XOFF | Built |
| CIOQ2 second engine, credits gathered per slot, audits | Built. The audit of departed grants of an input that goes down is not built (see known issues) |
| APB4 register file with handshake crossing, range check of CTRL.R | Built |

## Build and test

The flow image provides Verilator 5.052, slang, Yosys with `read_slang`,
Verible and g++. The test command is:

```
make lint elab test
```

The make targets are listed in the following table. `synth` and `model` are
not part of the test command.

| Target | What it runs |
|---|---|
| `lint` | Verilator `-Wall` with the waivers of `rtl/lps_lint.vlt`, and slang, on both shipped builds |
| `elab` | slang undriven checks, then Yosys elaboration with latch, loop and driver checks, on both shipped builds |
| `test` | Unit tests (CRC, RAM wrappers, register block, link receiver, VOQ image), the reference model self-test, the top-level cases of every build and the mutants |
| `test-top-BUILD` | The top-level cases of one build (iq8, cioq8, iq64, cioq2) |
| `mutants` | Every row of the mutant table |
| `model` | The Murphi models of the control link and the image pipeline (needs Rumur, `apt-get install rumur`) |
| `synth` | ASAP7 synthesis through the OpenROAD flow and slow-corner timing (see `syn/README.rst`) |

`.ci/run` installs what is missing (g++, make, Python and ccache from Debian),
then runs `make -j lint elab` and `make test`. Its run times are listed in the
following table. Both runs were made at the same time on one 8-core machine,
each pinned to its own cores. The 2-core run was made one commit before the
6-core one, on the same RTL, cases and mutant rows.

| Cores | Wall time | CPU time |
|---|---|---|
| 2 | 48.7 minutes | 87 minutes |
| 6 | 30.8 minutes | 94 minutes |

A case that fails and is listed in `dv/tests/known_failures.txt` is printed
as a known failure and does not fail `make test`. Every such case is also in
the known-issues table below.

## Measured results

The figures below were measured by `make test`. Every grant word and
crossbar configuration is compared with the reference model in every slot.
They are listed in the following table.

| Figure | Target | Case (build) | Measured |
|---|---|---|---|
| Granted/offered, uniform Bernoulli 95% load, 20,000 slots after 2,000 of warm-up | at least 0.97 | `bernoulli_throughput` (iq64) | 0.9981 |
| Arrival word to grant word, idle switch, port with delay 0 | at most 3 slots | `latency` (iq64) | 3 slots |
| Arrival word to grant word, idle switch, port with delay 63 | 3 + 63 slots | `latency` (iq64) | 66 slots |
| Cells lost or duplicated, 1 in 1,000 words corrupted on every link in both directions | 0 | `error_run` (iq64) | 0 of 364,758 |
| Image equal to true occupancy minus grants in flight, at least 256 slots after an input's last bad word, read through the image port | exact | `error_run` (iq64) | 479 reads, 0 wrong |
| Throughput with errors against the same traffic without | within 2 points | `error_run` (iq64) | 0.9884 against 0.9897, 0.12 points lower |
| Class shares at one output, quanta 1 and 3 | 1:3 | `class_shares` (iq8) | 1:3.000 |
| Granted/offered, uniform Bernoulli 95% load, CIOQ2 | no target | `bernoulli_throughput_c8` (cioq8) | 1.0004 |
| Longest wait, all 64 inputs to one output at class 0 | 4,096 slots | `all_to_one` (iq64) | 67 slots |

Every case also checks that each matching is one-to-one, that no VOQ is
granted beyond the model's image count, that no cell is lost or duplicated
end to end and that every cell meets its crossbar configuration. CIOQ2 cases
check in every slot that credits, cells in flight and egress occupancy add
up to the capacity. The cases are described in `dv/tb/README.rst`.

The implementation figures below were measured on the IQ64 build. They are
listed in the following table.

| Figure | How | Measured |
|---|---|---|
| Flops per matching engine | Yosys `stat` of `lps_match` at 64 ports | 19,201 |
| Verilator lint, C++ size and conversion time | `make lint` | 45 to 65 MB, 30 to 50 s per build |
| Grant and accept iteration, one input's accept side | `make synth-input63`, slow corner, before placement | 934 ps against 2,083 ps |

## Verification

The verification items are listed in the following table.

| Item | Where | State |
|---|---|---|
| Reference model, written from the specification only | `dv/model` | Runs in every top-level case, self-test in `test-model` |
| Top-level testbench with line cards, links with delay and error injection, crossbar, egress buffers and credit check | `dv/tb`, `dv/tests/cases` | 44 cases on four builds, 2 known failures |
| Protocol models of the control link and the image pipeline | `dv/protocol` | `make model`, outside CI. Their counterexamples are cases |
| VOQ image unit testbench with its own model | `dv/unit/voq_image` | In `make test` |
| Register block and link receiver unit testbenches | `dv/unit/csr` | In `make test` |
| CRC-16 and RAM wrapper unit tests | `dv/unit/crc`, `dv/unit/ram` | In `make test` |
| Mutant table of 30 deliberate test bugs on the 8-port builds and unit testbenches | `dv/mutants` | In `make test`. 19 killed, 2 waived as equivalent, 9 survivors listed in `dv/mutants/known.tsv` |

## Known issues

The following items are open. Each line gives the reason.

| Item | Reason |
|---|---|
| CIOQ2 does not audit the departed, unresolved grants of an input that goes down | Reading up to 128 ring positions in the slot of the down does not fit the bank schedule, and the specification does not yet give a ring walk over later slots. Case `window_loss_c8` fails on it |
| CIOQ2 class shares with quanta 1 and 3 measure 1:2.48 | Both engines charge one deficit counter per output and class. The block and the model agree, and the rule for two engines is not settled. Case `class_shares_c8` fails on its target |
| The full IQ64 and CIOQ2 builds and the full grant and accept slice have not been synthesized | ABC did not finish the flat slice in 46 minutes. Five units met timing alone (syn/README.rst). The three named cross-unit paths have not been timed |
| New lps_credit is large | A generic synthesis gives 256,134 cells and 30 logic levels, mostly the per-slot count of returns over 64 inputs. It has not been timed on ASAP7 |
| 9 mutants survive their tests | Listed with the tests tried in `dv/mutants/known.tsv`. Two of them (M21, M38) only write past an array and are equivalent by reading, but no eqy proof has been run. The others show gaps: the image read port, the CSR read-data and ready paths, the CIOQ2 returns of missed grants and audits from ambiguous resolutions, the age check of the newest unresolved position, and one alignment phase |
| CI takes about 31 minutes on 6 cores, above the ten-minute aim for lint, elab and test | Yosys elaboration of each 64-port build takes about 10 minutes, building the two 64-port testbenches several minutes each, and the mutants about 10 minutes |
| Formal proofs, coverage and layout are not run | Not built yet |
| The image read port of lps_voq_image returns a random count in the first three cycles after core reset | Found by the unit sequence `reset-read-puffin`, listed in `dv/unit/voq_image/known_failures.txt`. An APB access reaches the port only after the reset synchronizer of lps_csr, so the block's registers should not see it. That is reasoning, not a test |
| A core reset drops the cells of grants already departed | The crossbar delay line restarts empty, so those cells find no configuration. The specification states it in section 12 |
| The fake RAM macros have no simulation model of their own | The wrappers map to them under `LPS_ASAP7_MACROS`, which only synthesis uses so far |
