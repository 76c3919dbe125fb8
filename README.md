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
  commands go to firmware through a mailbox with data transfer requests.
- Read, Write, Flush, Write Zeroes and Dataset Management, checked for
  opcode, namespace (32), LBA range, MDTS (2 MiB), PSDT, fused and PRP
  offset, and split into 4 KiB chunks on buffer slots.
- 1,024 tags (16 kept for the admin queue), 16 fetches of up to 8 entries
  in flight, 64 host reads of 512 bytes out of order by ID, host writes of
  up to 256 bytes, data, CQE and MSI-X on one write ID in order.
- Round robin and weighted round robin with an urgent class and
  arbitration burst, picked in one cycle in two levels.
- CQ-full parking per CQ, so one full CQ never blocks the others.
- 129 MSI-X vectors with masks, PBA and per-vector coalescing by
  aggregation threshold and time.
- Abort by SQID and CID with fetch sequence numbers.
- One clock gate per datapath unit, an idle timer with ASPM idle hint and
  an AMBA Q-channel with doorbell, FLR and MSI-X wake.

## Running

The test command, which CI runs, is:

```
make lint elab formal coverage mutants test
```

`make lint` runs Verilator `-Wall` and slang (every warning, as errors,
waivers listed in the Makefile) on the release build and on the reduced
build (`TN_SMALL`). `make elab` reads the design into Yosys and fails on a
latch outside the clock gate, a combinational loop, or an undriven or
multiply driven net. `make formal` runs the SymbiYosys tasks in
`dv/formal`. `make coverage` builds both test suites with line and branch
coverage and checks the 90% target. `make mutants` runs the mutant rows of
the units listed in `dv/mutants/ci_units.txt`. `make test` runs the unit
and top-level suites and ends with one `N passed, N failed` line.

Outside CI, `make model` runs the Murphi models (Debian package `rumur`),
`make synth` synthesizes and times the whole design on ASAP7 (about 50
minutes) and `make pnr` runs the OpenROAD flow unit by unit (see
`syn/README.rst`).

## Measured results

Each figure names the make target that measured it. Host latency is
uniform from 200 to 1,000 cycles in every top-level test.

| figure | measured | target | make target (test) |
| --- | --- | --- | --- |
| host W payload beats per cycle, 128 KiB reads at QD 64 | 1.000 | 0.88 | `test` (perf_read_128k) |
| host R payload beats per cycle, 128 KiB writes | 0.998 | 0.85 | `test` (perf_write_128k) |
| cycles per command, 512-byte random reads over 64 queues | 38.3 | 40 | `test` (perf_rand_512) |
| doorbell to SQE read request, awake | 13 cycles | 20 | `test` (db_latency, db_latency_busy, db_latency_under_write) |
| back-end response to CQE write | 10 cycles | 16 | `test` (cpl_latency) |
| fetch, PRP, DMA clock enables at 20,000 4 KiB reads/s | 0.07%, 0.04%, 0.72% | 2% | `test` (low_rate_power) |
| doorbell to a quiesced instance to SQE read | 22 cycles | 48 | `test` (qchan_wake_latency) |
| RTL line and branch coverage | 97.4%, 96.5% | 90% | `coverage` |
| cover points hit | 25 of 30 | all | `coverage` |
| worst setup slack, slow corner, before placement | -954 ps | 0 | `synth` |
| cells, area | 318,558, 80,110 um2 | | `synth` |

The payload figures count payload beats per clock cycle over the middle of
the run. As a share of all beats on the channel they are above 0.998,
because CQE and MSI-X writes are rare next to the data.

## Known issues

| issue | reason |
| --- | --- |
| Timing is not met before placement: worst setup slack -954 ps, 912 failing endpoints (`make synth`). | The failing paths are set by unbuffered high fanout (the SQE hand-off into decode, and the command-context read address into 64 macros). One synthesis run was made. The RTL has not yet been changed for them and layout has not run for the whole design. |
| `make pnr` has not completed for any unit. | tn_irq passed global routing with positive slack at both corners, and detailed routing did not finish in the time available. The other units were not started. |
| Four cover points are never hit (CtlResetDuringShutdown, TableReadMeetsMessage, RegsPartialStrobe, RegsRbContention). | No test yet drives those cases. RegsDoorbellBackpressure, the fifth miss of the last `make coverage` run, is now hit by the tn_regs unit testbench. |
| The formal properties other than the reserve bound are bounded proofs of depth 10 to 16 on single units with narrowed inputs. | Solver time grows steeply past those depths. Parked-then-drained completions and clock gating are covered only by simulation. |
| A CQE's SQHD covering its own entry rests on pipeline depth, not on an interlock. | The fetch-done reaches the queue table a few cycles after the last beat, and a command needs more cycles than that to complete. No assertion checks it. |
| The PRP walker may still issue list reads for commands it had started after a reset begins. | tn_prp has no dispatch enable. The reset waits for those reads, so nothing is abandoned. |
| A blocked SQ returns to the pending vector whenever any CQ unblocks, and spends a zero-count reserve. | tn_qtab keeps one blocked bit per SQ and clears them all on any CQ change, to avoid a 129-way lookup per SQ. |
| Drain events of several CQs are sent lowest CQ number first, and one CQ drains one entry per pipeline round trip (about 7 cycles). | Fairness and drain rate only. |
| One R routing register serves all three read clients in tn_hif. | An SQE beat that tn_sqf cannot take holds R for the others until tn_cmd takes SQEs again. |
| RAM wrapper address assertions can fire at time zero from some random initial states. | The wrappers have no reset input, so their checks are not disabled before reset takes effect. The suite's seeds do not hit it. |
| Entries reserved but not yet read when fetch stops (shutdown, reset) are dropped. | They are recovered only by the next controller clear. |
| An Abort slot armed for more than 32,768 fetches can close early. | The fetch sequence number is 16 bits. |
| Cancel-one on the back-end port is never sent. | An aborted command lets its dispatched chunks finish. |
| A coalescing timer can fire up to 512 ticks late with a very small COAL_TICK and a stalled host. | Stamps are 9 bits. |
| qreqn_i must be high when reset ends. | A low qreqn_i at reset release is taken as a request and denied. |
