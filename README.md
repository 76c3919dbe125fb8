# Trefoil-NVMe

Trefoil-NVMe is the command and data path of an NVMe controller for one PCIe
physical function, written in SystemVerilog. It serves the admin queue pair
and 128 I/O queue pairs with up to 1,024 commands in flight and 129 MSI-X
vectors, moves data between host memory and a flash buffer of 4 KiB slots,
and hands flash work to a back end. It runs on one clock near 480 MHz, and
every datapath unit sits behind its own clock gate so that an idle instance
draws almost nothing.

```
 AXI4-Lite BAR0 ──► tn_regs ──doorbells──► tn_qtab ◄──── queue ops ───────────┐
 APB firmware  ──►    │   ▲                  │ pending / class                 │
                      │   │ events           ▼                                 │
                      │   └────────────── tn_arb ──grant──► tn_sqf ──tags──► tn_cmd ──► back-end descriptors
                      │                                       │                 │  ▲    ◄── back-end responses
                      ▼                                       │                 ▼  │
                   tn_ctl  (enable, reset, shutdown, FLR)     │              tn_prp│
                   tn_pwr  (clock gates, Q-channel, ASPM)     │                 │  │
                                                              ▼                 ▼  │
  host AXI4 master ◄──────────────────────────────────── tn_hif ◄────────── tn_dma ──► buffer AXI4 master
                                                           ▲  ▲
                                                        tn_cq  tn_irq
```

## Layout

| folder | contents |
| --- | --- |
| rtl/ | the design, one folder per unit, with `.f` file lists (`rtl/tn_top.f` for the whole block) |
| doc/ | `interface.rst` (ports, registers, behaviour), `design.rst` (microarchitecture), `design_review.rst` |
| dv/ | the C++ Verilator testbench, unit testbenches (`dv/unit`), mutants (`dv/mutants`) and test inputs (`dv/tests/cases`) |
| model/ | Murphi models of the queue protocol and the CQ pipeline |
| sw/ | `tn_regs.h`, the register header for host driver and firmware |
| syn/ | Yosys structural checks and synthesis scripts |

## Features

- NVMe queue mechanics: 64-byte SQEs, 16-byte CQEs with phase tag, PRP
  data pointers with lists and chaining, CC.EN, CSTS.RDY, normal and abrupt
  shutdown, controller reset and function level reset under load.
- The admin queue pair and 128 I/O queue pairs of up to 65,536 entries,
  created in hardware by Create I/O SQ and Create I/O CQ. Other admin
  commands go to firmware through a mailbox with data transfer requests,
  which it takes only for tags firmware has popped and not yet completed.
- Shadow doorbells at a 4-byte stride. A doorbell to a queue that does not
  exist, beyond the queue size or past the CQ tail is dropped and raises an
  event to firmware.
- Read, Write, Flush, Write Zeroes and Dataset Management, checked for
  opcode, namespace (32), LBA range, MDTS (2 MiB), PSDT, fused and PRP
  offset, and split into 4 KiB chunks on buffer slots. Flush and Write
  Zeroes are sent on a path of their own, so data commands that wait for
  the buffer do not hold them up.
- 1,024 tags (16 kept for the admin queue), 16 fetches of up to 8 entries
  in flight, 64 host reads of 512 bytes out of order by ID, host writes of
  up to 256 bytes, data, CQE and MSI-X on one write ID in order. Each read
  client has its own beat buffer, so host R is never held by a stalled
  client.
- PRP lists of up to 512 entries per command, read ahead of the data mover.
  A poisoned, UR or CA host read fails only its own command, with Data
  Transfer Error status.
- Round robin and weighted round robin with an urgent class and
  arbitration burst, picked in one cycle in two levels.
- CQ-full parking per CQ, so one full CQ never blocks the others.
- 129 MSI-X vectors with masks, PBA and per-vector coalescing by
  aggregation threshold and time.
- Abort by SQID and CID with fetch sequence numbers, and cancel-one to the
  back end for an aborted command's dispatched chunks.
- One clock gate per datapath unit, an idle timer with ASPM idle hint and
  an AMBA Q-channel with doorbell, FLR and MSI-X wake. The queue tables and
  every other RAM keep their contents while the instance is stopped.

- SGL data pointers on Read, Write and Dataset Management (PSDT 01b and
  10b): Data Block, Segment and Last Segment descriptors, chained
  segments read ahead in reads of up to 512 bytes, data blocks of any
  dword length and address, and an SGL longer than the transfer. This
  feature came after release 1.0 (SGL data pointers, below).

End-to-end protection information, SR-IOV, a controller memory buffer and
the host memory buffer are not supported.

## Running

The test command, which CI runs, is:

```
make lint elab formal coverage mutants test
```

`make lint` runs Verilator `-Wall` and slang (every warning, as errors)
on the release build and on the reduced build (`TN_SMALL`). Each waiver
carries its reason, in `rtl/lint/verilator.vlt` or next to the slang flags
in the Makefile. `make elab` reads the design into Yosys and fails on a
latch outside the clock gate, a combinational loop, or an undriven or
multiply driven net. `make formal` runs the SymbiYosys tasks in
`dv/formal`. `make coverage` builds both test suites with line and branch
coverage and checks the 90% target. `make mutants` runs the mutant rows of
the units listed in `dv/mutants/ci_units.txt`. `make test` runs the unit
and top-level suites and ends with one `N passed, N failed` line.

Every Verilator simulation starts from random state, and the reset reaches
every flop that has one before the first clock edge (Top-level testbench,
Start state and reset). With that start, `make test JOBS=2` passed the
whole unit suite (149 runs) and top-level suite (463 runs). Smoke and
reset_assertions also passed at seeds 1000 to 1199 (400 runs of
`dv/run_tests.py` with a suite file of those seeds), with the port levels
checked while `rst_ni` is low from cycle 0.

A clean `.ci/run` of this release (a fresh clone, the default `JOBS` of
8, an empty HOME and `CI=true`) passed in 33 minutes 27 seconds of wall
time and took 104.0 CPU minutes (6,050 s user, 189 s system), beside two
OpenROAD layouts with the machine at a load of 12 to 18. It ran 25 formal
tasks, 621 tests (149 unit, 472 top-level), 26 mutants and 4 proofs, with
98.9% of lines, 98.6% of branches and 47 of 47 cover points. After it, five
`mix_random` seeds were added to the suite and the coalescing model changed,
and the whole top-level suite passed again on its own (`make -C dv test`,
477 runs). The clean run before this release took 151 CPU minutes and 31.4
minutes alone on an 8-core machine. The aim of 100 CPU minutes is missed by
about 4.

The stages below were measured one at a time (`/usr/bin/time`, `JOBS=3`)
on an earlier tree of this release, beside two layouts at a load of 11 to
12, so they add up to more than the whole run.

| stage | make target | CPU minutes |
| --- | --- | --- |
| lint and elaboration | `lint`, `elab` | 0.3 |
| formal, 25 tasks | `formal` | 17 to 20 |
| top-level coverage build | `coverage`, `test` | 13.0 |
| 11 unit coverage builds and 150 unit runs | `coverage`, `test` | 4.0 |
| 467 top-level runs in the coverage build | `coverage`, `test` | 64.0 |
| mutants, 26 runs and 4 proofs | `mutants` | 20.4 |
| whole CI run, measured | `bash .ci/run` | 104.0 |

Most of the CPU goes into the top-level runs. In the two that were
profiled, about 40% of the time was spent in two functions of the Abort
checker (`tn_abort_chk`), which
walks all 1,024 tags several times in every cycle. Every Verilator build of
a make run compiles through `ccache` when it is installed, with the cache
in `build/ccache`, so CI starts it empty and the unit benches compile the
Verilator runtime once. A mutant copy is verilated as `rtl/`, so only the
model files its fault changed are compiled again.

When `coverage` and `test` are both goals, as in CI, the pass or fail of
every test comes from the coverage-instrumented build. `make test` alone
runs the plain build.

Outside CI, `make model` runs the Murphi models (Debian package `rumur`),
`make synth` synthesizes and times the whole design on ASAP7 (about 30
minutes) and checks its reset from X in Icarus, `make -C syn synth-<unit>`
synthesizes and times one unit alone, and `make pnr` runs the OpenROAD flow
unit by unit, as Synthesis and layout describes under Layout. After `make
synth`, `make gl_test` runs a Write and a Read with PRPs and the same pair
with SGLs through the synthesized netlist in Icarus Verilog, from bring-up
and queue creation to the MSI-X message.

## Measured results

Each figure names the make target that measured it. Host latency is
uniform from 200 to 1,000 cycles in every top-level test.

| figure | measured | target | make target (test) |
| --- | --- | --- | --- |
| host W beats carrying payload, 128 KiB reads at QD 64 | 100.0% of cycles | at least 88% of W beats | `test` (perf_read_128k) |
| host R beats carrying payload, 128 KiB writes | 99.8% of cycles | at least 85% of R beats | `test` (perf_write_128k) |
| cycles per command, 512-byte random reads over 64 queues | 38.2 | one command every 40 cycles, sustained | `test` (perf_rand_512) |
| doorbell to SQE read request, awake, with a tag, a fetch table entry and a host read ID free (four read IDs are kept from data reads) | 13 cycles | within 20 cycles | `test` (db_latency, db_latency_busy, db_latency_under_write) |
| back-end response to CQE write | 10 cycles | within 16 cycles | `test` (cpl_latency) |
| fetch, PRP, DMA clock enables at 20,000 4 KiB reads/s on one queue | 0.07%, 0.04%, 0.72% of cycles | at most 2% of cycles | `test` (low_rate_power) |
| doorbell to a quiesced instance to SQE read | 22 cycles | within 48 cycles | `test` (qchan_wake_latency) |
| SymbiYosys tasks at 4 queues and 16 tags | 25 of 25 pass: 6 proofs for every depth, 8 bounded at 8 to 16 cycles, 11 covers | the first three invariants proved | `formal` |
| RTL line and branch coverage | 98.9%, 98.6% | 90% of lines and branches | `coverage` |
| cover points hit | 47 of 47 | all | `coverage` |
| worst setup slack, slow corner, before placement | +176.1 ps, no failing endpoint | 0 | `synth` |
| cells, area (macros included) | 328,051, 99,545 um2 | | `synth` |
| control outputs unknown after reset from X | 0 of 200 cycles, and no flop with reset or clock gate enable unknown | 0 | `synth` (gl_reset_check) |
| gate-level Write and Read with CQEs and MSI-X | pass, 868 cycles | pass | `gl_test` |
| mutants killed or proved equivalent | 30 of 30 (26 killed, 4 proved), none waived | 30, at most two waived | `mutants` |

The payload figures count payload beats per clock cycle over the middle of
the run, which can never exceed their share of the beats on the channel
(1.000 and 0.998 in the same runs).

The `synth`, `gl_reset_check` and `gl_test` figures come from the final
RTL of this release.

The random top-level tests were also run over new seeds outside CI with
`make sweep`. That sweep ran on the testbench before its reset at time
zero, so its build added Verilator's `--x-initial-edge`, and on the
coalescing model before it compared states by their deadlines. Every failure of mix_random and mix_random_x3 is the
coalescing-model limit listed under Known issues ("more than 4096 states"),
which stops the run, so the rest of those runs was not judged. No run failed
any other check. The failures of mbox_misuse_mix and of
collide_delete_outstanding came from two testbench faults, which are fixed
(the testbench README, Soak tests). With the fixes those 19 runs pass in
the same build.

| test | seeds | runs | passed | failed | make target |
| --- | --- | --- | --- | --- | --- |
| mix_random | 2000 to 2199 | 200 | 188 | 12 | `sweep` |
| mix_random_x3 | 2000 to 2199 | 200 | 189 | 11 | `sweep` |
| errmix_stray_beats | 2000 to 2199 | 200 | 200 | 0 | `sweep` |
| soak_reset | 2000 to 2099 | 100 | 100 | 0 | `sweep` |
| mbox_misuse_mix | 2000 to 2099 | 100 | 89 | 11 | `sweep` |
| the 20 `collide_*` tests | 2000 to 2049 | 1,000 | 992 | 8 | `sweep` |

The 23 failed runs were run again, one at a time with `Vtn_top --test NAME
--seed N`, once the coalescing model compared states by the earliest
deadline still ahead of each owed message. Now 21 pass, and `mix_random`
seed 2146 and `mix_random_x3` seed 2153 still stop at the limit. The rest
of the sweep has not been run again.

Layout runs each unit alone from one `config.mk` and one SDC (`make pnr`,
one `pnr-<unit>` target a unit), with setup and hold slack taken from the
routed parasitics at each corner. These units pass with this release's RTL
and constraints:

| unit | cells | area (um2) | routed nets | DRC | setup WC, BC | hold WC, BC | make target |
| --- | --- | --- | --- | --- | --- | --- | --- |
| tn_arb | 5,543 | 545 | 5,629 | 0 | +51.6, +579.8 ps | +72.8, +27.3 ps | `pnr` (pnr-arb) |
| tn_cq | 39,160 | 11,619 | 38,041 | 0 | +6.8, +450.6 ps | +81.3, +30.9 ps | `pnr` (pnr-cq) |
| tn_ctl | 2,875 | 316 | 2,791 | 0 | +509.7, +662.3 ps | +78.3, +31.2 ps | `pnr` (pnr-ctl) |
| tn_pwr | 661 | 73 | 599 | 0 | +133.6, +325.7 ps | +57.3, +20.8 ps | `pnr` (pnr-pwr) |
| tn_qtab (reduced sizes) | 17,595 | 2,462 | 16,864 | 0 | +244.2, +531.9 ps | +73.5, +27.7 ps | `pnr` (pnr-qtab) |
| tn_regs | 5,411 | 626 | 5,352 | 0 | +640.3, +725.3 ps | +68.5, +24.0 ps | `pnr` (pnr-regs) |
| tn_irq | 26,760 | 4,726 | 26,066 | 0 | +26.5, +598.7 ps | +65.4, +27.7 ps | `pnr` (pnr-irq) |
| tn_cmd part cmd_dec (reduced sizes) | 12,074 | 1,317 | 13,738 | 0 | +377.7, +598.0 ps | +77.2, +29.5 ps | `pnr` (pnr-cmd_dec) |
| tn_cmd part cmd_prep (reduced sizes) | 12,694 | 1,791 | 12,529 | 0 | +431.2, +627.5 ps | +77.7, +29.6 ps | `pnr` (pnr-cmd_prep) |
| tn_cmd part cmd_mbox (reduced sizes) | 24,045 | 2,936 | 23,443 | 0 | +277.3, +559.5 ps | +73.4, +27.6 ps | `pnr` (pnr-cmd_mbox) |
| tn_cmd part cmd_core (reduced sizes) | 27,182 | 4,932 | 27,582 | 0 | +73.0, +477.1 ps | +76.9, +10.8 ps | `pnr` (pnr-cmd_core) |
| tn_prp | 27,654 | 4,667 | 26,845 | 0 | +130.4, +614.9 ps | +84.2, +12.4 ps | `pnr` (pnr-prp) |
| tn_sqf | 24,939 | 7,602 | 24,732 | 0 | +50.5, +618.7 ps | +71.6, +16.2 ps | `pnr` (pnr-sqf) |
| tn_hif part hif_core | 29,876 | 7,988 | 29,332 | 0 | +37.9, +514.7 ps | +79.4, +9.7 ps | `pnr` (pnr-hif_core) |
| tn_hif part hif_wr | 7,293 | 877 | 7,940 | 0 | +423.6, +627.3 ps | +94.0, +41.4 ps | `pnr` (pnr-hif_wr) |
| tn_hif part hif_rbuf | 27,365 | 13,018 | 16,471 | 0 | +445.3, +628.6 ps | +94.3, +27.0 ps | `pnr` (pnr-hif_rbuf) |
| tn_dma part dma_core | 6,677 | 1,955 | 6,493 | 0 | +526.3, +671.0 ps | +91.5, +33.8 ps | `pnr` (pnr-dma_core) |
| tn_dma part dma_h2c | 29,555 | 4,964 | 28,577 | 0 | +330.1, +585.6 ps | +76.4, +7.9 ps | `pnr` (pnr-dma_h2c) |
| tn_dma part dma_c2h | 21,685 | 3,919 | 21,196 | 0 | +223.8, +533.6 ps | +75.6, +6.4 ps | `pnr` (pnr-dma_c2h) |

tn_qtab and tn_cmd are laid out at the reduced sizes (`TN_SMALL`, 4 queues
and 16 tags), because at full size (58,000 and 71,000 cells) they are past
what the flow routes in a few hours on this machine. tn_cmd is laid out in
four parts cut from the unit in Yosys (decode, the mailbox, dispatch
preparation and the rest), as Synthesis and layout describes under Parts
of tn_cmd, and the paths between the parts are timed by `synth`. tn_hif and
tn_dma (about 52,000 cells each) are laid out in three parts each from the
same configuration and SDC: tn_hif as the write side, the read buffer of
tn_dma and the rest, tn_dma as its two movers and the rest (Parts of tn_hif
and tn_dma). `pnr-hif` and `pnr-dma` still lay out the whole unit.
dma_h2c passed at its second attempt, with a hold repair margin of 20 ps
as tn_prp has, and hif_rbuf, the read buffer of tn_dma (40 register
files), at its fourth, at 30% utilization with a 4 um macro halo (Synthesis
and layout, Layout).

This is release 1.0. Every unit passes `make pnr` on its RTL, whole or in
the parts listed above (tn_qtab and tn_cmd at the reduced sizes), `make
synth` times the full design with no failing endpoint, `gl_reset_check` and
`gl_test` pass on its netlist, `.ci/run` passes, and the known issues hold
no data corruption, hang, lost or duplicated completion or protocol
violation at a port. The results above are those of release 1.0.

## SGL data pointers

SGL data pointers came after release 1.0. The SGL walker is a submodule of
tn_prp beside the PRP list walker, tn_cmd sends each SGL record as one piece
of its chunk, and tn_dma keeps the further pieces of a slot-to-host chunk in
a pool of 512 (Interface specification, SGL data pointers and Chunk pieces).
The release 1.0 results above are those of the release 1.0 RTL. The figures
below come from the RTL with SGL.

| figure | measured | target | make target (test) |
| --- | --- | --- | --- |
| host W beats carrying payload, 128 KiB SGL reads at QD 64, one segment of page-sized data blocks | 100.0% of cycles | at least 88% of W beats | `test` (perf_sgl_read_128k) |
| host R beats carrying payload, 128 KiB SGL writes of the same layout | 99.6% of cycles | at least 85% of R beats | `test` (perf_sgl_write_128k) |
| cycles per command, 512-byte random SGL reads over 64 queues, SGL1 a single data block | 38.2 | one command every 40 cycles, sustained | `test` (perf_sgl_rand_512) |
| 4 KiB SGL reads of sixty-four 64-byte data blocks, depth 32 | 10.0 chunks per 10,000 cycles | none | `test` (perf_sgl_small_blocks) |
| unit and top-level runs | 188 and 548 passed, 7 listed as known issues | | `test` |
| PRP figures on the same RTL (128 KiB reads, 128 KiB writes, 512-byte reads) | 100.0%, 99.8%, 38.2 cycles | as above | `test` (perf_read_128k, perf_write_128k, perf_rand_512) |
| RTL line and branch coverage | 98.8%, 98.4% | 90% of lines and branches | `coverage` |
| cover points hit | 59 of 59 (12 new for SGL) | all | `coverage` |
| SymbiYosys tasks | 28 of 28 pass, with `dma_pool_once` (every piece pool entry freed exactly once, bounded at 15 cycles), its cover and `cmd_piece_cover` new | the first three invariants proved | `formal` |
| mutants killed or proved equivalent | 36 of 36 (31 killed, 5 proved), none waived, with m35 to m40 drawn on the SGL lines | at most two waived | `mutants` |
| tn_regs layout (cells, area, nets, DRC, setup WC and BC, hold WC and BC) | 5,375, 627 um2, 5,313, 0, +646.0 and +722.6 ps, +72.8 and +26.5 ps | no violation | `pnr` (pnr-regs) |
| tn_cmd part cmd_dec layout, reduced sizes (the same figures) | 11,852, 1,302 um2, 13,525, 0, +288.5 and +594.1 ps, +74.8 and +29.2 ps | no violation | `pnr` (pnr-cmd_dec) |
| tn_cmd part cmd_prep layout, reduced sizes (the same figures) | 12,898, 1,810 um2, 12,734, 0, +405.8 and +618.5 ps, +80.3 and +30.2 ps | no violation | `pnr` (pnr-cmd_prep) |
| tn_dma part dma_core layout, with the piece pool (the same figures) | 12,612, 6,950 um2, 12,515, 0, +401.4 and +613.7 ps, +89.5 and +13.7 ps | no violation | `pnr` (pnr-dma_core) |
| clean `.ci/run` (fresh clone, `JOBS` 8, empty HOME, `CI=true`), beside one layout | 26 min 3 s wall, 130.3 CPU minutes (7,621 s user, 198 s system) | aim of 100 CPU minutes, missed | `bash .ci/run` |

The synthesis, gate-level and layout figures of the RTL with SGL are
given under After release 1.0.

## After release 1.0

Three faults of units that release 1.0 laid out were fixed after it, and a
fourth, a duplicate completion request on the SGL path of tn_cmd, is open
(Design review, Faults found after release 1.0). tn_pwr no longer counts unit
requests in Q_STOPPED, so a stray response taken there leaves qactive_o low
and the idle time running. Under weighted round robin, tn_qtab now gives
tn_arb a vector of the SQs that wait for their reserve reply, and tn_arb
keeps the turn of their class. The admin SQ stays in that vector while its
own grant holds the last free admin tags, so an admin grant cut by the
queue end no longer lets an I/O SQ in before the admin entries after it.
The admin SQ and the urgent class are served first, and the shares follow
the weights (0.502, 0.249 and 0.249 where the weights give 0.50, 0.25 and
0.25, `test`, wrr_class_shares). The figures below come from that RTL,
which also has SGL.

| figure | measured | target | make target (test) |
| --- | --- | --- | --- |
| cells, area (macros included) | 352,400, 107,919 um2 | | `synth` |
| flops (with reset), register files | 50,301 (15,972), 248 | | `synth` |
| worst setup slack, slow corner, before placement | +137.7 ps register to register, +230.3 ps input to output, no failing endpoint | 0 | `synth` |
| hold slack, slow corner, ideal clock | +41.2 ps | | `synth` |
| control outputs unknown after reset from X | 0 of 200 cycles, and 0 of 15,981 flops with reset and clock-gate enables unknown | 0 | `synth` (gl_reset_check) |
| gate-level Write and Read with PRPs and with SGLs | pass, 1,456 cycles, from flops without reset at 0 and at 1 | pass | `gl_test` |
| unit and top-level runs | 197 and 619 passed, 13 listed as known issues | | `test` |
| 512-byte random reads, 64 queues, under round robin and under weighted round robin (SQ q in class (q - 1) % 4) | 38.2 and 38.4 cycles per command | 40 | `test` (perf_rand_512, perf_wrr_rand_512) |
| weighted round robin shares, one SQ per class, weights giving 0.50, 0.25 and 0.25 | 0.502, 0.249 and 0.249, host paced and with 1,007 commands in flight | | `test` (wrr_class_shares) |
| RTL line and branch coverage, cover points | 98.9%, 98.4%, 59 of 59 | 90% of lines and branches, all | `coverage` |
| SymbiYosys tasks, mutants | 30 of 30 pass, with `arb_hold` (the class hold of tn_arb ends within the reply wait plus 2 cycles, proved for every depth with replies within 8 cycles) and its cover new, 37 of 37 (32 killed, 5 proved), none waived | | `formal`, `mutants` |
| clean `.ci/run` (fresh clone, `JOBS` 8, empty HOME, `CI=true`) on an 8-core machine with nothing else running | 41 min 29 s wall, 241.2 CPU minutes (14,241 s user, 232 s system) | half an hour of wall time and the aim of 100 CPU minutes, both missed (Known issues) | `bash .ci/run` |

The units and parts whose RTL changed since release 1.0 were laid out
again, with setup and hold slack from the routed parasitics at each corner.
The rows of tn_regs, cmd_dec, cmd_prep and dma_core are in the SGL table
above. tn_prp, at 45,000 cells with its SGL walker, is laid out whole. Cut
at the walker, it failed setup in both parts on paths that cross the cut
and come back (-7.2 and -86.4 ps), because each crossing took the 620 ps
port budget. Whole, those paths lie inside one layout and it passes
(Synthesis and layout, Layout after release 1.0). `top_core` lays out the
logic of tn_top itself, its reset synchronizer and the wake and idle terms
between the units, with every unit cut.

| unit or part | cells | area (um2) | routed nets | DRC | setup WC, BC | hold WC, BC | make target |
| --- | --- | --- | --- | --- | --- | --- | --- |
| tn_pwr | 686 | 75 | 622 | 0 | +142.5, +330.7 ps | +58.2, +20.7 ps | `pnr` (pnr-pwr) |
| tn_arb | 6,054 | 599 | 6,254 | 0 | +45.0, +544.6 ps | +72.5, +27.5 ps | `pnr` (pnr-arb) |
| tn_qtab (reduced sizes) | 17,503 | 2,439 | 16,788 | 0 | +170.8, +514.1 ps | +71.0, +27.2 ps | `pnr` (pnr-qtab) |
| tn_cmd part cmd_core (reduced sizes) | 28,503 | 5,085 | 29,005 | 0 | +38.2, +437.1 ps | +76.2, +4.4 ps | `pnr` (pnr-cmd_core) |
| tn_dma part dma_h2c | 32,267 | 5,310 | 31,219 | 0 | +337.4, +574.3 ps | +75.9, +10.9 ps | `pnr` (pnr-dma_h2c) |
| tn_dma part dma_c2h | 21,420 | 3,921 | 20,916 | 0 | +319.7, +573.4 ps | +90.2, +15.3 ps | `pnr` (pnr-dma_c2h) |
| tn_prp | 45,025 | 7,971 | 43,616 | 0 | +26.9, +483.6 ps | +73.6, +24.6 ps | `pnr` (pnr-prp) |
| top_core (tn_top without its units) | 717 | 51 | 1,267 | 0 | +300.9, +567.7 ps | +60.4, +21.4 ps | `pnr` (pnr-top_core) |

The layouts that run after tn_prp in `make pnr` were laid out again on
this RTL, two at a time at 4 threads: tn_cq, tn_irq, hif_core, hif_wr,
dma_core and dma_c2h came out with the same figures as their rows above, to
the last digit (Synthesis and layout, Layout after release 1.0). hif_rbuf,
dma_h2c, tn_regs, tn_ctl, tn_pwr, tn_qtab, tn_arb, tn_sqf and the four
parts of tn_cmd were not laid out again after the last change. Their RTL
and the flow settings they read are unchanged since the runs in their rows.

## Known issues

| issue | reason |
| --- | --- |
| The gate-level top-level test (`make gl_test`) starts every flop without reset and every RAM macro at 0 (or 1), not unknown. | With those flops unknown, the synthesized cone of the DMA read planner's offset turns unknown at its first load although the RTL selects a known value. With the macros unknown, the load of the admin CQ reads an unwritten table entry, and the synthesized cone of the new phase bit, which the RTL sets to 1 whatever was read, turns unknown and reaches the CQE. The test passes from 0 and from 1 alike (Synthesis and layout, Gate-level top-level test). The reset from unknown state is checked by `gl_reset_check`. |
| In tn_irq_coal and tn_cmd_mbox, control state is still computed from storage without a reset, behind a select. Some inputs of tn_sqf (the reserve reply of tn_qtab, the read beats of tn_hif, the tag releases of tn_cq) also come from storage without a reset in those units. | `gl_reset_check` finds every control output and every flop with reset known after reset on this release's netlist, but another synthesis may merge a select into the logic behind it. tn_sqf now resets every field of its own storage that reaches its control state (404 more reset flops). Synthesis and layout (Control state from unwritten storage) lists each case. |
| A queued MSI-X message dropped because its vector was masked, followed by a CQE on the same vector after the unmask, can give one extra message for that vector. | The drop sets the PBA bit and the release after the unmask sends one message as well as the new CQE's. A message is never lost, and the host finds the CQ entries either way. |
| The SQE window (MB_SEL) shows the stored SQE of any tag, also one left from before a reset. | Only firmware reads the window, and the command context RAM is not cleared by a reset. Transfers and completions for such a tag are refused. |
| A firmware transfer request waits in the dispatch queue behind every I/O chunk ahead of it. In `mbox_misuse_mix` seed 1050 a 4-byte transfer waited 118,070 cycles behind a 1.55 MiB Read, whose chunks left at about 11.5 bytes a cycle. The buffer answered reads in 3 to 200 cycles, and tn_dma reads at most 64 beats ahead for a buffer-to-host move, so that move runs below one beat a cycle once the buffer takes more than about 64 cycles. | Firmware transfers share the dispatch queue and the data mover with I/O, and the specification gives no bound for them or for the buffer latency. The test used to fail on its own count of admin commands sent (10 of 20 at seed 1050, and 11 of the 100 seeds from 2000 to 2099). It now runs on, for at most 600,000 more cycles, until it has sent 20. All of those seeds, and 50 and 52, pass in a build with `--x-initial-edge` after at most 270,892 more cycles (seed 2010), and 1050 runs in the suite. |
| With coalescing on, the reference model does not judge a vector that is masked, or has a pending bit or a release owed, when a controller reset or FLR begins, until a whole timer has passed after it can signal again following the clear. | Its messages are then checked by the environment's scoreboard rules only. The specification gives no bound from an immediate CQE or an unmask to its message, so the model holds an immediate message and a release to 139 cycles plus the allowance it gives a coalesced message, and a message lost at a controller reset or FLR is judged only at settle points before and after the reset. |
| While the buffer write channel is held, a Read or Dataset Management command fetched behind a write still waits for the channel to move. Flush and Write Zeroes pass the stalled write on their own path (`dispatch_under_write_hold`). | PRP records of all data commands come from tn_prp in one order, so the chunk sequencer takes data commands in order, and the write chunks ahead wait for tn_dma, whose chunk table stays full while buffer writes are held. |
| Most cross-unit invariants are proved by bounded checks. The MSI-X-after-CQE rule of tn_irq, the reserve bound, the host write order of tn_hif and the tag rules of tn_sqf hold at every depth, the last with at most four fetches open. | The tag-life argument joins the complete tn_sqf proof with tn_cmd, tn_cq and tn_qtab proofs of depth 10 to 16 and holds to 10 cycles, which does not reach a back-end completion or a data move. Another attempt at complete proofs of those three did not close: k-induction over tn_cq stage invariants on its steady path, and PDR on the other two. The Abort rules are proved with the slots free only to depth 10 (`cmd_abort`), which reaches hits at decode and slots that close without a hit but not a hit of the sequencer, so the cancel-one rules and the slot rules of tn_ctl rest on simulation (the Abort checker is bound into every top-level test), and the tag-life task of tn_cmd keeps the slots idle to keep its depth of 16. The tn_sqf harness now lets a grant that was not taken drop, as tn_arb may. Formal proofs (Depths) gives each depth, what it covers and the attempts. |
| A CQE's SQHD covering its own entry rests on a pipeline margin of one cycle. | The fetch-done reaches the queue table two cycles after the last beat and tn_cq reads the head at least two cycles after it takes the completion. A checker bound into every top-level test asserts the rule. |
| One CQ drains one parked entry per pipeline round trip (about 7 cycles). | Drain rate only. Drain-ready CQs take turns. |
| Entries reserved but not yet read when fetch stops (shutdown, reset) are dropped. | They are recovered only by the next controller clear. |
| An Abort slot armed for more than 32,768 fetches can close early. | The fetch sequence number is 16 bits. |
| An Abort matches a command only at decode or before its next chunk, so a command whose chunks are all at the back end is not aborted and the slot closes as not aborted. | Abort is best effort. A cancel-one is sent only for a command that still had chunks to dispatch. |
| A coalescing timer can fire up to 512 ticks late when its expiry is held off for more than 256 ticks past its end. | Stamps are 9 bits. The hold-off is made of the additions to the coalesced message bound (Interface specification, Per-vector interrupt settings), so it takes a very small COAL_TICK or a stalled host write port. |
| Two mutant proofs are not eqy or mcy runs: m07 uses Yosys equivalence passes at the `TN_SMALL` sizes, and m08 and m30 a SymbiYosys miter under the read channel rules. | eqy cuts at every matched flop, and the m07 fault is masked by a second flop (the partition of `irq_valid_o` fails there). eqy takes no assumptions, which m08 and m30 need. |
| A chained SGL costs one host round trip per segment, and the SGL walker follows only the head command's chain while it waits, so lists of tiny data blocks on short chains move slowly and hold up the commands behind them. | The architecture accepts one round trip per segment, but not the lack of overlap between commands. `sgl_block_sizes_unbounded` and `sgl_prp_mix_unbounded` (blocks from 4 bytes, chains every 2 to 64 descriptors) need 2.5 to 4.8 million cycles and fail at the 2,000,000-cycle limit at every suite seed. Every check passed when those runs were given more cycles. `sgl_block_sizes` and `sgl_prp_mix` run the same lists with the segment reads of each list bounded, and pass. The soak tests allow every segment read a round trip at the longest host latency, in the completion bound and in the cycle limit. `mix_random` seeds 2018 and 2105 and `mix_random_x3` seed 1018, each held up by one command of 2,189, 736 or 2,367 segments, pass in 2,213,708, 2,264,985 and 4,435,446 cycles. |
| The read beat buffers of tn_hif take 55 register-file macros (32 KiB for tn_dma alone). | Data reads must cover 1,000 cycles of host latency at full rate with R never held, so tn_dma's buffer holds all 64 reads of 16 beats. |
| Host-to-buffer moves at a PRP1 offset that is not a multiple of 32 bytes run at 0.94 host beats a cycle, against 1.000 aligned (`test`, unit dma/h2c_rate_offset at offsets 4, 12, 20 and 28). | A read that ends inside a chunk shares its last buffer beat with the next read, and each writes its own part, so a 4 KiB chunk at offset 4 takes 136 buffer W beats for 129 host beats. That is still about 14.5 GB/s at 480 MHz. |
| Under weighted round robin the shares follow the weights over many rounds, not within each round. | Entries that tn_sqf could not reserve go back to their class as a refund, and a refund that arrives after the credits were reloaded counts in the next round. A refund to a class with no SQ pending or waiting for its reserve reply is lost at the reload. |
| Under weighted round robin a class whose SQs all wait for their reserve reply holds the arbiter, so a class with one SQ gets at most one grant every six cycles and nothing else is granted in between. | The class keeps its turn until the reply so that the admin SQ and the urgent class go first and the weights set the shares (unit tests `arb/urgent_waits`, `arb/admin_waits`, `arb/weighted_waits` and `arb/weighted_waits_fast`). A grant that took an SQ's last entries also holds the class until its reply. Round robin does not wait. |
| Under weighted round robin an urgent SQ alone with a queue of reads is fetched at its own pace, which can be slower than the instance would go if the other classes were served in between: 52.6 to 53.3 cycles per 512-byte read with one urgent, one high, one medium and one low SQ of 32 entries, burst 1, where the RTL before the hold gave 44.0 to 44.3 by serving the lower classes out of turn (a test run outside the suite). | Strict priority leaves the lower classes nothing while the urgent SQ holds entries. The urgent SQ then uses every fetch table entry, and tn_sqf frees an entry only once every older fetch of the same SQ has its data, so with host latency spread over 200 to 1,000 cycles an entry is held for about 850 cycles. At a fixed latency of 600 cycles the same case gives 38.3. The specification's figure (40 cycles over 64 queues) is met under weighted round robin too (`test`, perf_wrr_rand_512: 38.4). |
| The `hold_` tests of the weighted round robin hold cannot see at the ports whether a reset, a quiescence request or a Delete I/O SQ met an SQ that waited for its reserve reply. | Grants are not seen at the ports, and a wait lasts a few cycles. `hold_reset_sweep` places the event 0 to 24 cycles after the doorbell of an urgent SQ whose grant takes its last entries, with the other classes streaming, and `hold_delete_create` deletes an SQ that is read one entry per grant on a fast host, so many of those events should meet a wait, but no run shows that one did. A quiescence request in that window is always denied, because commands are in flight, so the stop and wake in `hold_reset_sweep` come only once the instance is idle. `hold_cq_full_urgent` and `hold_cq_full_admin` excuse one lower-class read after the CQ is freed, a grant that can be chosen while the fetch table is full, so a design that passed the higher SQ exactly once there would not be caught. |
| `hold_urgent_last_io_tags`, `hold_high_last_io_tags` and `hold_admin_last_tags` judge strict priority without excuse only in the probe that follows the higher SQ's doorbell, which is rung while no lower SQ has an entry unread. Elsewhere they excuse one lower read between two reads of the higher SQ, and a CQE frees its tag in the host's count only 20 cycles after its AW. `hold_high_last_io_tags` also allows two lower reads for every 256 entries of the high SQ. | A grant picked while the higher SQ could not be fetched waits in the grant register until tn_sqf has a free fetch entry, and the specification allows such a fetch. With up to 16 fetches in flight that wait has no bound the host can see. In `hold_admin_last_tags` the admin SQ was read up to 56 cycles after its doorbell's B response for the same reason, which the 20-cycle doorbell figure leaves out because it assumes a free fetch table entry. Weights of 256, 1 and 1 owe the medium and the low class one entry each a round. |
| `hold_admin_straddle_rand` never counts an admin tag as freed within a round, so in a round of more than 16 admin commands (1 to 5 rounds a run) it judges the SQ 1 reads only up to the 16th admin entry. It also takes the SQE reads to reach AR in the order their fetches were chosen, which the design description gives (one read request FIFO in tn_sqf) and the interface specification does not. | Counting tag returns would need the admin CQE writes matched to the firmware's completions within the round. Each round starts with every admin command completed and 200 idle cycles, so every tag is free at its start. |
| The arbitration rule of the interface specification (Ordering, Command arbitration) gives no latency for its exceptions. tn_arb chooses the class a cycle ahead, so in the cycle an SQ of a higher class comes back (a tag freed, a CQ released), a lower class can still be picked. | The assertions and the `hold_` tests allow for it by looking one or two cycles back. Found by reading the RTL. The specification has not been given a figure. |
| The reset-matrix queue-delete tests (`reset_matrix_qdelete_*`) never issue a CQE of the deleted SQ after the OUTSTANDING read that returned 0, so their order check judges nothing. | `collide_delete_outstanding` does on every seed (6 to 8 CQEs judged per run), and its last CQE came at the fourth AW handshake after the read, the bound itself. |
| The unit testbenches of tn_arb, tn_dma, tn_irq and tn_sqf, and the new unit tests of tn_hif, were written together with this release's fixes of those units, after reading their RTL. | The top-level tests at the limits, of faults in combination, of the port rules and of MSI-X against resets were written from the interface specification alone, without reading the RTL. review_desc_waits_rsp and be_desc_over_tags came from a read of the RTL. |
| The coalescing model's state set per vector is bounded in practice, not by construction. | While the host write port is busy in every cycle no deadline passes. A state is dropped when another one covers it (Top-level testbench, Coalescing model), but states that owe different numbers of messages are never merged, and deadlines that differ by a few cycles in opposite directions keep many states apart. `mix_random` seed 2146 (COAL.TIME 1, COAL_TICK 1,000) and `mix_random_x3` seed 2153 (TIME 1, COAL_TICK 4,000), which are not in the suite, still stop with "vector 1 has more than 4096 states", and so do `mix_random_x3` seeds 5090 and 5100 (vector 2) of a later sweep. Their states owe anything from no message to 25 after a busy stretch of tens of thousands of cycles. The other 21 of the 23 sweep runs that stopped there no longer do, and 15 of them are in the suite (`mix_random` seeds 2018, 2088, 2105, 2109, 2119, 2131, 2134, 2139, 2153 and 2160, and `mix_random_x3` seeds 2000, 2018, 2023, 2134 and 2166). All 15 pass. The largest set in the suite (`make test`) is 69, in `coal_mask_random` seed 1. |
| The coalescing model may miss a lost MSI-X message while the host write port stays busy. | A deadline moves on by every busy cycle, so an owed message is not overdue while the port stays busy, and the vector's later messages can take its place in order until the end of the run or a reset clears what is owed. A probe that hid one message from the model, in a copy that is not committed, failed `coal_threshold_time` and `coal_exact_random` seed 1, `mix_random` seeds 7 and 2153 and `mix_random_x3` seed 1018. It passed in `mix_random_x3` seed 2000, where hidden messages 100 to 300 included one of the admin vector, which never coalesces, and that run ends with `rst_ni`. It also passed in `mix_random` seed 7 with message 100 hidden, a coalesced message that may have been explained by another split of its CQEs. The model before the current merge also misses message 100 of `mix_random` seed 7 and messages 100 and 200 of `mix_random_x3` seed 2000, where it then stops at the state limit in the same cycle as without the probe. |
| The specification bounds the host write queue at four writes but does not give its admission rule, and with AWREADY held the queue was seen to take fewer (a third CQE is refused behind two CQEs, a CQE behind two data bursts). | No test can build a full queue from the ports, so `msix_mask_withdraw` builds the wait for the host write queue from two queued releases, which the specification's limit of two waiting messages covers. |
| `errmix_stray_ar_held` cannot tell from the ports whether a stray R beat met a read that the block had granted and not yet shown on AR. | Grants are not seen at the ports. Its figure `ahead_of_ar` counts the strays whose ID came out on AR before AR next went idle, an upper bound on those meetings (6, 6 and 5 of 32 strays on suite seeds 1, 2 and 3 in `test`). `stray_before_ar` and the unit test `hif/ar_stray` make the meeting on purpose with the read whose AR is presented. |
| In retention, tn_top allows tn_irq to stay busy once an MSI-X pin has moved, because tn_irq counts the move as work until the wake, so a tn_irq busy left high by a fault after such a move is not caught. | The other units must be idle and not busy in every retention cycle (UnitsIdleInRetention, UnitsNotBusyInRetention). |
| A clean `.ci/run` takes 41 min 29 s of wall time and 241.2 CPU minutes on an 8-core machine with nothing else running (`bash .ci/run`, After release 1.0). That misses the half hour at which the requirements aim CI and the aim of 100 CPU minutes. On a 2-core machine its CPU alone needs at least 121 minutes of wall time, past the CI limit of two hours. The release 1.0 run took 104.0 CPU minutes. | Two attempts cut repeated builds (one compiler cache for the run, mutant copies verilated as `rtl/` so that unchanged model files keep their objects) and brought it down from 151 to 104, before the SGL tests and the restored sweep seeds added to it again. In the run above the 632 top-level runs of the coverage build took 151 minutes between them (one thread each, eight at a time), the 30 formal tasks 44 CPU minutes and the 37 mutants 14 minutes. In the top-level runs the Abort checker walks all 1,024 tags several times a cycle. Computing its sums only when a hit or an arming needs them is the next step, after which its formal tasks must be run again. |
| An SQ made through the queue table while its CQ does not exist is fetched when rung, and those commands never complete, even once the CQ is made. The SQ is not fetched again until a controller reset. Commands in flight when firmware deletes their CQ are stranded the same way, and an SQ made with a CQID above 128 and then rung stops on the tn_cq assertion ParkCqInRange. | The interface specification lets a CFG write make an SQ whatever its CQID, and says neither whether such an SQ is fetched nor what becomes of completions whose CQ was deleted. `qtab_cfg_create` fails on the first case at every suite seed. The other two were seen in runs outside the suite (seed 1), because the specification gives them no outcome to check. |
| A controller reset or FLR that stops dispatch while the last chunk of an SGL read is part way in makes tn_cmd ask tn_cq twice for that command's completion (Design review, PR-3). `sgl_reset_last_chunk` and `mix_random` seeds 3009 and 3021 fail on the tag-life assertion CplTagOut and are listed. A sweep of seeds 5000 to 5149 outside the suite found six more runs that fail on CplTagOut within 740 cycles of an FLR or CC.EN clear with SGL commands drawn (`mix_random` 5046 and 5090, `mix_random_x3` 5030, 5055, 5124 and 5142). | The closed chunk counts as dispatched, so its drop finishes the command, and the trimming STOP after the drain finishes it again. The second request comes during the reset. In the mutant flow's build of the unchanged RTL, which binds no formal checkers, those six runs pass every host-side check, so there the second request did not reach the host as a second CQE, but that was not traced in general. A bad record that cuts the last chunk of an SGL command looks open to the same race without a reset (found by reasoning). PRP commands never close a chunk. The fix is not made. |
| The buffer write error check of the soak tests counts writes that complete with Internal Error after an abrupt shutdown as hits of its own fault, and then fails with "buffer write error failed N commands, expected one" (`mix_random` seed 5141 and `mix_random_x3` seeds 5045, 5117 and 5141 of a sweep outside the suite, 345 to 1,050 cycles after an abrupt shutdown that came while a buffer write error was open). | A testbench fault, not fixed. The specification gives Internal Error to commands whose host reads an abrupt shutdown stops, and in seed 5141 the seven extra commands were such writes, 203 to 548 cycles after the shutdown (seen with print lines in a copy of the testbench). The other three seeds were not traced. All four fail the same way on the RTL before the admin waiting gate. |
| The coalescing model wants a message of its own for a CQE that fires while an unmask write of its vector is in flight: `mix_random_x3` seed 5113 (outside the suite) stops with "vector 0 has no message by @80128" after two admin CQEs that came between the unmask write's acceptance and its B response. | A testbench fault, not fixed. The model takes the unmask at the write's acceptance, while tn_irq took both CQEs as masked, set the PBA bit and sent one message in the cycle after the B response, as the interface specification's release after an unmask gives. The model lets a CQE join only a release that was already owed. The specification also gives no bound for a message that fires at once, and the model holds those to 139 cycles plus the allowance it gives a coalesced message. |
| After tn_cmd closes a chunk at a reset, its sequencer takes the next job from the dispatch queue and sends that job's SET while dispatch is stopped, and a Flush or Write Zeroes that an Abort matches is even taken off the queue, although the tn_cmd design page says that no job is taken while dispatch is stopped (seen in `mix_random` seeds 3009 and 3021). | No run showed a wrong result from it. The page and the RTL have not been brought together. |
| `wrr_random_classes` can draw settings under which its classes stay backlogged over too few entries to judge the shares, and then stops on its own check ("the classes stayed backlogged over only 220 entries", seed 3004, outside the suite). | A limit of the test's draw of weights and burst (weights 10, 4 and 8, AB 3 there), not of the design. Its priority check passed at that seed. |
| `peers_buf_writes_wait` can run past the cycle limit without a fault: seed 3018, outside the suite, needs 2,273,600 cycles and passes when given more. | The peer tests cut the share of large commands for the host and buffer write freedoms only, not for buffer writes that wait for reads. |
| The soak completion bound could report a command as hung on a CQ that the host polls seldom: it skips a paused CQ and counts from the resumption, but on a two-entry CQ without IEN that is polled every 5,000 cycles one command completes per poll, and a command's allowance grows by only about 256 cycles for each one-block command ahead of it. | Found by reasoning, not seen in a run. More than about 31 one-block commands queued on such a CQ would be needed. Not counting the cycles in which the command's CQ is full would make the bound exact. |
| tn_cmd's clock probably runs while commands only wait in the dispatch queue for a PRP or SGL record, as in a long SGL chain walk (tn_cmd clock enabled in 96% to 98% of the cycles of `mix_random` seed 2105). | Power only. The busy term of the dispatch queue was read in the RTL but not confirmed on a waveform. |
