# Lipsia

This repository holds two blocks of a data-center spine router. Lipsia-SCH,
the central cell scheduler of the crossbar, is released and is described
first. Lipsia-ITM, the ingress traffic manager of a line card, is in
development and is described in its own section at the end.

# Lipsia-SCH

Lipsia-SCH is the central cell scheduler of a single-stage, bufferless 64 x 64
crossbar. It serves 64 ports with 256-byte cells in four traffic classes. The
block keeps an image of the 16,384 virtual output queues held by the line
cards, learns arrivals from the ingress control links, computes iSLIP
matchings in eight-cycle slots at 480 MHz, sends a grant word to every port
and drives the crossbar configuration. The specification is
[doc/interface.rst](doc/interface.rst), and the design review is
[doc/design_review.rst](doc/design_review.rst).

This is release 1.0. The BUILD_ID register and `sw/lps_regs.h` give version
1.0. The main branch adds repairs to it: a CIOQ2 ring read at *r* = 0 that was
served half a slot late, the reset crossings of the register block, which
change the APB timing around resets and between back-to-back accesses
(specification, sections 12.1 to 12.3), and a registered distribution of the
core reset, which starts slot 0 two `clk` cycles after the release of `rst_n`
(sections 2.2 and 3.1). BUILD_ID reads 1.0.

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
| Class 0 strict priority, deficit weights per output (one set per engine in CIOQ2), reduced first-iteration matrix | Built |
| iSLIP with two tiers, three iterations, diagonal rule, commit validation | Built |
| Grant delay lines, crossbar delay line of 128 rows, R change rule | Built |
| Grant word encoding with CRC-16 and history ring writes | Built |
| IQ64 XOFF | Built |
| CIOQ2 second engine, credits gathered per slot, audits at bring-up, after ambiguous resolutions and from the bank sweep of an input that goes down | Built |
| Registered distribution of the core reset, one copy per unit instance, every unit leaving reset at the same `clk` edge | Built |
| APB4 register file with handshake crossing, each reset reaching the other reset domain only through synchronizers, range check of CTRL.R, byte-lane writes, port registers read in phase 4 of a slot, BUILD_ID with version fields | Built |

A core reset clears the crossbar delay line, so the cells of grants that
departed before the reset find no configuration and are dropped at the
crossbar. This is the specified outcome of a core reset (specification,
section 12.2). The line cards keep every other cell, and the snapshots restore
the image after bring-up.

## Build and test

The flow image provides Verilator 5.052, slang, Yosys with `read_slang`,
SymbiYosys, eqy, Verible and g++. The test command is:

```
make lint elab test coverage formal
```

The make targets are listed in the following table. `synth`, `pnr`, `gls`,
`model` and `eqy-mutants` are not part of the test command.

| Target | What it runs |
|---|---|
| `lint` | Verible format check of every RTL file with the settings in `rtl/lps_format.flags`, then Verilator `-Wall` with the waivers of `rtl/lps_lint.vlt` and slang on the shipped builds of both blocks |
| `elab` | slang undriven checks, then Yosys elaboration with latch, loop and driver checks, on the shipped builds of both blocks. A reset-domain check (`syn/rdc.tcl`) then fails when the combinational D, enable or synchronous-reset cone of a flop reset by `rst_n` or `presetn` holds a flop cleared by the other reset, or the other reset as data, except at the first stage of an `lps_sync`, and lists each case in `$(BUILD)/elab/lps_BUILD_rdc.txt` |
| `test` | Unit tests (CRC, RAM wrappers on their own models and on the fake-macro models, register block, link receiver, VOQ image, matching engine, ITM packer and queue manager), the self-tests of both reference models, the top-level cases of every build of both blocks, the system cases of the scheduler with ITM cards and the mutants |
| `test-top-BUILD` | The top-level cases of one scheduler build (iq8, cioq8, iq64, cioq2) |
| `test-itm-top-BUILD` | The top-level cases of one ITM build (itm_iq8, itm_cioq8, itm_iq, itm_cioq2) |
| `test-itm-sys-BUILD` | The system cases of the 8-port scheduler with one ITM card per port (iq8, cioq8, `dv/itm/sys/README.rst`) |
| `coverage` | Line, branch and cover-point coverage of the iq8 and cioq8 cases and the unit testbenches, and apart from it of the ITM RTL from the itm_iq8 and itm_cioq8 cases (`coverage-itm`, `dv/coverage/README.rst`) |
| `formal` | SymbiYosys proofs of one-to-one matching, count safety and the service bound at 4 ports and 2 classes, the ITM page ownership proof, the ITM departure order proof of one grant per word and the bounded cell order runs, and the same properties as concurrent SVA in Verilator (`dv/formal/README.rst`, `dv/formal/itm/README.rst`) |
| `mutants` | Every row of the mutant table |
| `eqy-mutants` | The eqy proofs of the equivalent mutant rows in the 8-port configurations |
| `model` | The Murphi models of the control link, the image pipeline and the card side of the link (needs Rumur, `apt-get install rumur`) |
| `synth` | ASAP7 synthesis through the OpenROAD flow and slow-corner timing of the scheduler builds (see `syn/README.rst`) |
| `synth-itm` | The same for the two ITM builds |
| `gls` | Pin check of the fake-macro models, synthesis of the iq8 configuration with its RAMs as ASAP7 fake macros, the check of its reset distribution, the check from X after reset in Icarus, and the iq8 cases on the netlist in Verilator (`dv/gls/README.rst`) |
| `pnr` | Layout of the units through the OpenROAD flow at the slow and fast corners, and a summary of every run (`syn/README.rst`) |

`.ci/run` installs what is missing (g++, make, Python, ccache and flock from
Debian), then runs `make -j lint elab` and `make -j test coverage formal` with
one job per core. Independent targets run side by side, each printing its
output in one piece. The top-level cases start first, because the two 64-port
testbench builds form the longest chain. Only one of them is built at a time,
cioq2 before iq64. The mutants start after the other tests, with their eqy
proofs first.

Every C++ compile goes through ccache, whose cache is placed in
`build/ccache` so that it needs no HOME. Verilator compiles each generated
file on its own (`--output-groups 0`) instead of joining them into a few
large ones. A mutant build therefore compiles only the generated files that
its change touches, and takes the others, the testbench and the reference
model from the main builds. No case, mutant, proof or check is left out for
speed, and the C++ compiler flags are unchanged.

The aim is a whole `.ci/run` from a clean clone with an empty HOME in at most
30 minutes on 8 cores and at most 60 minutes on 2 cores. The current tree
(commit fe81df4, whose later commits change documents and comments only) was
timed as listed in the following table, each run from a fresh clone with an
empty HOME and an empty build folder, so an empty compiler cache. Both runs
passed. During the 2-core
run the other six cores carried two layout runs of two and three threads.

| Run | Wall time | CPU time (user and system) |
|---|---|---|
| All 8 cores, machine otherwise nearly idle | 8.6 min | 43 min |
| Pinned to 2 cores (`taskset -c 6,7`) | 21.0 min | 42 min |

The CPU time (user and system) of each scheduler target on the release
tree, before the ingress traffic manager was added, is listed in the
following table. Each target was run with `JOBS=1` from a clean clone with an empty
HOME, two targets at a time and unpinned, with a load average of 7 to 8 on
the same machine. `test-mutants` ran after the other tests, so that it found
their objects in the cache as it does in `.ci/run`.

| Target | CPU time (s) |
|---|---|
| `lint-format`, `lint-iq64`, `lint-cioq2` | 1, 39, 52 |
| `elab-iq64`, `elab-cioq2` | 249, 273, measured before the reset-domain check was added |
| `test-unit-crc`, `test-unit-ram`, `test-unit-ram-macros`, `test-model` | 19, 14, 5, 8 |
| `test-unit-csr`, `test-unit-match`, `test-unit-voq-image` | 113, 154, 73 |
| `test-top-iq8`, `test-top-cioq8` | 82, 137 |
| `test-top-iq64`, `test-top-cioq2` | 413, 594 |
| `test-mutants` | 888 |
| `coverage` | 557 |
| `formal` | 163 |

The targets add up to about 64 CPU minutes. The earlier table added up to 125.
It was taken on older RTL, partly with earlier compiler flags, pinned to two
cores at a load of about 15, and its figures cannot be compared one by one
with these. Measured back to back on the same table of 30 rows,
`test-mutants` took 1,238 CPU seconds before the changes and 898 with the
shared cache and split files. A
build with an empty cache takes longer than one without ccache (75 against
60 s for the iq8 testbench). Within one run only the mutants gain from the
cache, and the cost on the 64-port builds has not been measured. Yosys
elaboration was also tried with the process lowering of `read_slang` turned
off, which skips its constant folding. The driver and loop checks then took
293 s instead of 127 s on IQ64, so it was not kept.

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
| Class shares at one output, quanta 1 and 3, CIOQ2 | 1:3, within 10% | `class_shares_c8` (cioq8) | 1:3.118 (34 and 106 grants) |
| Granted/offered, uniform Bernoulli 95% load, CIOQ2, 20,000 slots after 2,000 of warm-up | no target (IQ64 0.97) | `bernoulli_throughput_c2` (cioq2) | 1.0002 |
| Cells lost or duplicated, 1 in 1,000 words corrupted, CIOQ2 | 0 | `error_run_c2` (cioq2) | 0 of 364,781 |
| Image exact at least 256 slots after the last bad word, CIOQ2 | exact | `error_run_c2` (cioq2) | 589 reads, 0 wrong |
| Throughput with errors against without, CIOQ2 | within 2 points | `error_run_c2` (cioq2) | 1.0021 against 1.0021, 0.00 points lower |
| Longest wait, all 64 inputs to one output at class 0 | 4,096 slots | `all_to_one` (iq64) | 67 slots |

Every case also checks that each matching is one-to-one, that no VOQ is
granted beyond the model's image count, that no cell is lost or duplicated
end to end and that every cell meets its crossbar configuration. CIOQ2 cases
check in every slot that credits, cells in flight and egress occupancy add
up to the capacity. The cases are described in `dv/tb/README.rst`. A CIOQ2
throughput above 1 means that cells left waiting at the start of the
measurement were granted in it.

The coverage and proof figures below were measured by `make coverage` and
`make formal`. They are listed in the following table.

| Figure | Target | Measured |
|---|---|---|
| RTL lines, iq8 and cioq8 cases and unit testbenches, 172 lines excluded with reasons | 90% | 99.9% (1,334 of 1,335), 99.7% (1,331) counting only what changed after reset |
| RTL branches, same runs, 18 branches excluded | 90% | 99.8% (409 of 410), 99.8% after reset |
| Cover points of the test plan | every point | 41 of 41 |
| One-to-one matching, 1 and 2 engines | proved | k-induction, depth 12 cycles |
| Count safety, 1 and 2 engines | proved | k-induction, depth 12 cycles |
| Service bound, 16 matchings, 1 engine | proved | k-induction, depth 20 cycles, from a diagonal-grant lemma proved at depth 12 |
| Service bound, 16 matchings of both engines counted together, 2 engines | proved | k-induction, depth 20 cycles, from a two-engine diagonal-grant lemma proved at depth 12 |

The implementation figures below were measured on the shipped builds at
480 MHz (2,083 ps) and the ASAP7 slow corner. `make synth` runs
`synth-iq64` and `synth-cioq2`. They are listed in the following table.

| Figure | How | Measured |
|---|---|---|
| Flops per matching engine | Yosys `stat` of `lps_match` at 64 ports | 19,201 |
| Verilator lint, C++ size and conversion time | `make lint` | 45 to 65 MB, 30 to 50 s per build |
| IQ64 cells, flops and macros, RTL of commit 3bee30f | `make synth-iq64` | 1,573,051 cells, 123,311 flops, 113 macros |
| IQ64 worst setup slack, slow corner, before placement | `make synth-iq64` | 695 ps, total negative slack 0 |
| IQ64 worst hold or removal slack, ideal clocks and unbuffered reset ports, before placement | `make synth-iq64` | -46 ps (removal at the reset ports) |
| CIOQ2 cells, flops and macros, RTL of commit 3bee30f | `make synth-cioq2` | 2,520,702 cells, 167,519 flops, 132 macros |
| CIOQ2 worst setup slack, slow corner, before placement | `make synth-cioq2` | 695 ps, total negative slack 0 |
| CIOQ2 worst hold or removal slack, ideal clocks and unbuffered reset ports, before placement | `make synth-cioq2` | -46 ps (removal at the reset ports) |
| Recovery of `rst_n` at the root of the reset distribution and of `presetn` at its 49 pins, port delay against an unbuffered net, both builds | `make synth-iq64`, `make synth-cioq2` | 1,424 ps and 1,366 ps |
| Recovery and removal of the reset stages (root to copies, copies to 91,186 reset pins in IQ64 and 130,786 in CIOQ2) through ideal buffer trees of 16 loads, before placement | `make synth-iq64`, `make synth-cioq2` | 1,648 ps and 25 ps in both |
| Paths between `clk` and `pclk` (500 MHz), bounded by one capturing period, both builds | `make synth-iq64`, `make synth-cioq2` | at least 1,347 ps |
| Units laid out at the WC and BC corners, every net routed, no DRC violation, no negative setup, hold, recovery or removal slack, minimum port delay 32 ps, `pclk` at 500 MHz | `make pnr-NAME` | 11 runs on the RTL of commit 7646be7: `link_rx` and `voq_bank` (its fakeregfile_128x64 placed and routed) at full size, `align_iq8` (two fakeregfile_64x64 and one fakeram7_128x64), `grant_tx_cioq8`, `credit_iq8`, `req_iq8`, `req_cioq8`, `match_iq8`, `match_cioq8`, `csr_iq8` and `voq_image_iq8` (56,314 cells, twelve fakeregfile_128x64, 19.0 GB peak) at 8 ports. Smallest setup slack 46 ps (`req_cioq8`, WC), smallest hold slack 5 ps (`align_iq8`, BC), smallest `rst_n` recovery 770 ps (`csr_iq8`, WC) |
| CIOQ2 lps_credit alone, worst setup slack with 625 ps of input delay | `make synth-credit_cioq2` | 453 ps, 337,644 cells |
| Full grant and accept iteration of 64 x 64 ports | `make synth-slice`, slow corner, before placement | 1,327 ps against 2,083 ps, grant half 794 ps |
| iq8 netlist with its RAMs as 15 ASAP7 fake macros, current RTL | `make gls-synth` | 86,800 cells |
| Reset distribution of the iq8 netlist, with `rst_n` loading only the root, the root only the copies and each unit behind one copy | `make gls-reset` | 1 root and 14 copies (the flopless IQ credit unit loses its copy) |
| Control outputs of the iq8 netlist after reset from X, Icarus, with the fake-macro models | `make gls-xcheck` | every one known, and `slot_start`, `tx_valid` and the `xbar_cfg` valid bits as the specification gives them in reset and in 1,200 `clk` and 240 `pclk` cycles after the release |
| iq8 cases on the netlist in Verilator, compared slot by slot with the reference model | `make gls-cases` | 59 of 59 pass, run before the last four iq8 cases were added |
| `make gls` from an empty build folder, before `gls-reset` was part of it | `make gls` | 12 min 12 s wall at a machine load of 7 to 10, 2.2 GB peak |

## Verification

The verification items are listed in the following table.

| Item | Where | State |
|---|---|---|
| Reference model, written from the specification only | `dv/model` | Runs in every top-level case, self-test in `test-model` |
| Top-level testbench with line cards, links with delay and error injection, crossbar, egress buffers, credit check, and a register model that predicts every APB read, CREDIT and PORT_STATUS included during traffic | `dv/tb`, `dv/tests/cases` | 124 cases on four builds (63 iq8, 53 cioq8, 5 iq64, 3 cioq2), no known failures |
| Protocol models of the control link and the image pipeline | `dv/protocol` | `make model`, outside CI. Their counterexamples are cases |
| VOQ image unit testbench with its own model | `dv/unit/voq_image` | In `make test` |
| Register block and link receiver unit testbenches | `dv/unit/csr` | In `make test` |
| CRC-16 and RAM wrapper unit tests | `dv/unit/crc`, `dv/unit/ram` | In `make test` |
| Matching engine unit testbench with its own implementation of the algorithm, at 8 and 64 ports | `dv/unit/match` | In `make test` |
| Formal proofs of request and match at 4 ports and 2 classes, with one and two engines | `dv/formal` | In `make formal` |
| Line, branch and cover-point coverage | `dv/coverage` | In `make coverage` |
| Simulation models of the ASAP7 fake macros, checked against the pins of their LEF and Liberty views, and the RAM wrapper unit test run on them | `dv/gls/macros` | Pin check in `make gls`. Unit test `test-unit-ram-macros` in `make test` |
| Gate-level checks of the iq8 netlist with its RAMs as fake macros | `dv/gls` | `make gls`, outside CI. On the current RTL the check from X in Icarus passes, and the 59 iq8 cases of its last run pass on the netlist in Verilator. The four iq8 cases added since have not been run on the netlist |
| Mutant table of 33 deliberate test bugs on the 8-port builds and unit testbenches | `dv/mutants` | In `make test`. 29 killed, 4 proved equivalent by eqy, none waived. Rows M28 and M37 of `lps_csr` and M79 of `lps_itm_csr`, whose lines are gone, were replaced by the drawn rows M88 to M90. Rows M91 and M92 of the core reset distribution `lps_reset` were drawn later and are killed by `reset_release_p8`. Row M93, a reset value of the measured RTT in `lps_link_rx` that no earlier test showed, is killed by `rtt_reset_status_p8` (`dv/mutants/README.rst`). The table also holds the 30 ITM rows |

## Known issues

The following items are open. Each line gives the reason. None of them is a
loss, duplication or corruption of cells or a hang.

| Item | Reason |
|---|---|
| The 64-port builds are timed before placement only | They are far above the size that the layout flow takes in one run, so `make pnr` lays out the units at full size or at 8 ports (`syn/README.rst`). The worst hold or removal slack of `make synth` (-46 ps, removal at the reset ports) uses ideal clocks and unbuffered port nets and is signed off in the unit layouts |
| `make pnr` has not run through its whole list in one run | The last run completed ten of the eleven units with the release rule met and was stopped in the detailed routing of `voq_image_iq8`, whose router takes 19 GB. `voq_image_iq8` has a passing run of its own on the same unit RTL (`make pnr-voq_image_iq8`). `credit_cioq8` did not finish detailed routing in two attempts on earlier RTL and is left out of the list. The full-size `align` and `grant_tx` did not route and are laid out at 8 ports. The figures are in `syn/README.rst`, section 9 |
| The registered reset distribution is not laid out at full size or routed | Before placement every stage meets one `clk` cycle through ideal trees of 16 loads (1,648 ps recovery, `make synth-iq64`, `make synth-cioq2`). The layout probe of 72 copies with leaves round a 730 um die meets recovery after global routing with 621.2 ps at WC at its worst stage, against 23.5 ps for the same leaves reset from the port (`make pnr-grt-probes`). The routed probes did not finish in two attempts (`syn/README.rst`, section 9.9). The unit layouts time each unit's reset as a port with a 625 ps input delay |
| The service bound is not proved for the deficit order between several weighted classes | The formal configuration has 2 classes, so one weighted class. The bound is proved with one engine and with two (`dv/formal/README.rst`) |
| Some register read fields are left uncompared by the testbench | A case read of SLOT compares bits 15:0 only, so its reserved bits are never checked. While IMG_DATA reads valid 0, its *I* and *N* are not compared with the counts of the previous read. A valid IMG_DATA read of a VOQ whose count changed during the pending read is accepted whatever it holds, and the rotating image probe (`imgport`) compares *I* alone. The reserved bits of PORT_STATUS are compared by the reads during traffic and after core reset, but not by the end-of-case `ports` check (`dv/tb/README.rst`) |
| The gate-level case runs on the iq8 netlist only | cioq8 and the 64-port builds have not been run on a netlist, and both netlist simulations use zero delays (`dv/gls/README.rst`) |

# Lipsia-ITM

Lipsia-ITM is the ingress traffic manager of one line card. It takes packets
at 100 Gb/s, admits or drops each packet whole, packs the packets of each of
its 256 VOQs into 256-byte cells, keeps every cell in DRAM through an AXI4
master port, announces each stored cell to the scheduler with an arrival
record, and sends each granted cell to the crossbar in the slot that the
scheduler expects. It is the line card of the scheduler specification in RTL
and can be used with any scheduler that keeps that link protocol. The
specification is [doc/itm_interface.rst](doc/itm_interface.rst), and its
design review is section 6 of [doc/design_review.rst](doc/design_review.rst).

The block is in development at version 0.1 (BUILD_ID and
`sw/lps_itm_regs.h`). It shares `lps_pkg`, the RAM wrappers, `lps_sync` and
the slot timer with the scheduler and changes none of them.

## ITM block diagram

```
  packets        +--------+   beats   +----------+  cells  +-----------+  AXI4
  ------------->| itm_rx |---------->| itm_pack |-------->| itm_dram  |<------> DRAM
                 +--------+           +----------+         +-----------+
                     | admission          | open, end, close     ^   | write done,
                     v                    v                      |   | landed cells
                 +------------------------------+  locations    |   v
                 | itm_qm: claims, pages, link  |-------------->+ +-----------+
                 | RAM, free list, records      |<--------------- | itm_fetch |
                 +------------------------------+  fetch pointer  | head cache|
                          | records                               +-----------+
                          v                                          | decisions
  grant word     +----------+  grants, announces, snapshot           v
  ------------->| itm_link |-------------------------------->   +--------+  cells
  ingress word <-| delay D  |                                    | itm_tx |-------->
                 +----------+                                    +--------+
  APB4 --------> itm_csr: registers, counters, interrupt
```

## ITM builds

The two shipped builds and the two test configurations of the same RTL are
listed in the following table.

| Build | Outputs | Grants per word | AXI data | Pages | Top | Use |
|---|---|---|---|---|---|---|
| ITM-IQ | 64 | 1 | 512 | 16,384 | `lps_itm_iq_top` | Shipped |
| ITM-CIOQ2 | 64 | 2 | 1,024 | 16,384 | `lps_itm_cioq2_top` | Shipped |
| itm_iq8 | 8 | 1 | 512 | 64 | `lps_itm_test_top` (dv/itm/tb) | Test configuration |
| itm_cioq8 | 8 | 2 | 1,024 | 64 | `lps_itm_test_top` (dv/itm/tb) | Test configuration |

## ITM features

The features of the card and their state are listed in the following table.

| Feature | State |
|---|---|
| Packet input with metadata checks, trimming and aborts, admission in pages with cap, alpha and reserve | Built |
| Byte packing into open cells with segment headers, full and early closes, close-rate bucket, flush sweep | Built |
| Page lists in a link RAM, free list built at enable, tail, fetch and head pointers, arrival record queue | Built |
| AXI4 master with a write buffer, one burst per cell, in-order responses and error handling | Built |
| Grant delay line of 4 to 48 slots, lock on a marker, sequence check after lock, no grants taken while unlocked, loss of lock with a 256-slot withhold | Built |
| Fetch on grant receipt, head cache, departure as cell, late, phantom or read error with header checks | Built |
| APB4 registers with the clock-domain handshake, VOQ status window, 19 counters, packet and byte counters per class, interrupt, register writes during traffic | Built |

## ITM measured results

The figures below were measured by `make test-itm-top-itm_iq8` and
`make test-itm-top-itm_cioq8`. Every ingress word, cell and register read is
compared with the reference model of the card, and every cell is checked
against the crossbar configuration of its slot by the scheduler's
slot-level model. They are listed in the following table.

| Figure | Target | Case | Measured |
|---|---|---|---|
| Payload use, one VOQ of 64-byte packets at line rate | at least 85% | `itm_voq_line_p8`, `_c8` | 93.3% |
| Input held back at line rate, 64-byte packets to one VOQ | never | `itm_voq_line_p8`, `_c8` | 0 cycles |
| Input held back at line rate, 64-byte packets over every VOQ | never | `itm_all_voq_line_p8`, `_c8` | 0 cycles |
| Cells written per slot, 64-byte packets over every VOQ | at most 1 | `itm_all_voq_line_p8`, `_c8` | 0.663, 0.659 |
| One backlogged VOQ drained from DRAM, reads 2 slots inside *D* | 1 cell per slot, no late cell | `itm_drain_p8` | 1.000, 0 late |
| The same on CIOQ2 | 2 cells per slot, no late cell | `itm_drain_c8` | 2.000, 0 late |
| Arrival record after the write response, idle card | within 3 slots | `itm_idle_latency_p8`, `_c8` | at most 2 slots |
| Null cells other than phantoms at *D* = 4 and 48 | none | `itm_delay4_p8`, `itm_delay48_p8` | 0 |
| Two grants to one VOQ in one word | first and second cell | `itm_double_grant_c8` | 1,062 words, 0 late, 0 phantom |
| Admitted packets lost with 1 in 1,000 control words corrupted both ways, random DRAM latency, 12,000 slots | none, every drop an admission drop | `itm_link_noise_p8`, `_c8` | 0 of 1,276 and 0 of 1,175, 0 other drops (15 grant and 12 ingress words corrupted on itm_iq8) |

The ITM cases, 57 on itm_iq8, 59 on itm_cioq8 and 2 on each shipped build, also
check that no admitted packet is lost, duplicated, reordered or corrupted,
that every drop is one the admission rule makes, and the DRAM, link and
register behaviour of the specification. The cases are described in
`dv/itm/tb/README.rst`.

The system cases (`make test-itm-sys`) run the scheduler RTL of iq8 and
cioq8 with one card RTL per port. In the 12 cases without a core reset every
admitted packet of every card was delivered once, in order and intact, every
cell met the crossbar configuration of its slot, every drop was an admission
drop counted by its card, and in cioq8 every credit came back. In
`sys_core_reset_cioq8`, which resets the scheduler twice in mid-traffic,
exactly the cells of grants that departed before each reset found no
configuration and every other cell crossed. Uniform traffic with mixed
sizes gave 0.817 cells per slot and output on cioq8 (`sys_uniform90_mix_cioq8`).
The ITM coverage of `make coverage` (`coverage-itm`) reached 99.8% of the
lines (1,523 of 1,526) and 100% of the branches (544) of the ITM RTL, with
45 of 45 cover points hit.

## ITM verification

The verification items of the card are listed in the following table.

| Item | Where | State |
|---|---|---|
| Reference model of the card, written from the specification only, predicting every ingress word, cell, drop, close and APB read, with register writes during traffic | `dv/itm/model` | Runs in every ITM case, self-test in `test-itm-model` |
| Top-level testbench with a paced packet source, an AXI4 DRAM model with latency tails and errors, the scheduler's slot-level model on the grant side, link faults in both directions and an egress checker | `dv/itm/tb`, `dv/tests/cases/itm_*` | In `make test`. 57 cases on itm_iq8, 59 on itm_cioq8 and 2 on each shipped build |
| System testbench: the scheduler RTL in its iq8 and cioq8 configurations with one card RTL per port, a crossbar and an egress checker per output | `dv/itm/sys`, `dv/tests/cases/sys_*` | In `make test`. 6 cases on iq8 and 7 on cioq8, one of them with core resets of the scheduler in mid-traffic |
| Packer and queue manager testbenches with their own implementations | `dv/itm/unit` | In `make test` |
| Page ownership proof, departure order proof for one grant per word, bounded cell order runs | `dv/formal/itm` | In `make formal` |
| Line, branch and cover-point coverage of the ITM RTL from the cases of both 8-output builds | `dv/coverage` | In `make coverage` |
| Murphi model of the card side of the link | `dv/protocol/itm_link.m` | `make model`, outside CI |
| Mutant table of 30 deliberate test bugs in the ITM units, run against the packer and queue manager testbenches and the itm_iq8 cases | `dv/mutants` | In `make test`. 26 killed, 2 proved equivalent by eqy, 2 waived (M59, M65) |

## ITM known issues

The following items are open. Each line gives the reason.

| Item | Reason |
|---|---|
| ITM-CIOQ2 misses 480 MHz, and ITM-IQ meets it with 29 ps before placement | `make synth-itm_iq` on the current RTL (commit 8826baf) gave a worst setup slack of 29 ps at the slow corner before placement, from the queue manager's page-take register to the address of the packer's cell RAM. `make synth-itm_cioq2` on the RTL of commit 8a988f8, before the queue manager was split, gave -135 ps from the packer's end event to the queue manager's page registers, and has not been run on the current RTL. No placement was run (`syn/README.rst`, section 10). A registered admission decision in the receiver shortens the admission path, at the cost of one more input cycle for every packet of three beats or more, and was not taken |
| One seed-sweep case fails on its target | Known failure `itm_read_limit_sweep2_c8`: the traffic of that seed opens at most 62 reads against the 64 its target asks for |
| The cell order proof of the queue manager and of two grants per word is bounded | `formal-itm-order` checks the queue manager's order for 23 cycles and two grants per word for 21 cycles, which reach only the first page of a VOQ. The induction proof of two grants per word (`make formal-itm-long`, 12 minutes) passes but is outside CI. Longer order runs are in the Verilator harness only (`dv/formal/itm/README.rst`) |
| Two ITM mutant rows are waived | M59 (a reset value overwritten at every start beat) and M65 (a delay line row written in the other phases of its slot) survive their tests and are waived with their reasons in `dv/mutants/known.tsv`. No proof was run for either |
| The reference model takes the write buffer as full from the writes open on AXI | A cell in the buffer whose write has not started on AXI is not seen, so a long AW or W stall could let a held beat fall outside the model's window. No case makes such a stall |
| The APB port of `lps_itm_csr` repeats that of `lps_csr` | Both register blocks hold the same access state machine, request side and synchronizers, with the card's types. A shared module was not made, so a change to one must be made to the other by hand |
| The card builds have not been synthesized with the current register block and constraints | The figures above were taken before the reset crossings of `lps_itm_csr` and before the reset, crossing and `irq` constraints of `syn/README.rst`, section 4. The constraints were read on port-only netlists of both card tops without warnings |
| Not yet built or run | Cases on outputs 8 to 63 of the shipped builds (the testbench's scheduler model has 8 ports), layout and gate-level runs of the card |
