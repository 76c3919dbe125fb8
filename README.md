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

## Running

The test command, which CI runs, is:

```
make lint elab test
```

`make lint` runs Verilator `-Wall` and slang on the release build and on
the reduced build (`TN_SMALL`). `make elab` reads the design into Yosys and
fails on a latch outside the clock gate, a combinational loop, or an
undriven or multiply driven net. `make test` runs the unit and top-level
suites and ends with one `N passed, N failed` line. `make model` runs the
Murphi models (needs the `rumur` package) and is not part of CI.
