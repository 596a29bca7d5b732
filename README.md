# Trapani-EVB

Trapani-EVB is a twelve-link multi-event derandomizing buffer and local event
builder for a detector readout concentrator chip. It takes 12 x 16-bit front-end
links into 128 KiB of paged on-chip SRAM, holds up to eight events across an
L0/L1/L2 trigger sequence, and sends each L2-accepted event as one fragment on a
32-bit readout stream. It is written in SystemVerilog for IHP SG13G2 at 80 MHz.

```
 link[0..11] --> tev_link_rx x12 --lines--> tev_mem_arb (8 banks) --lines--> tev_builder --> tev_rdo --> readout
                   |      |  ^                                                 |   ^   |
                   |      |  | pages                                    next/free  |   | descriptors
                   |      v  |                                                 v   |   v
 trigger --> tev_ctrl <----+-- tev_page_alloc (next table, free list) <--------+  tev_desc_store
  (tev_trig_rx,    \__________ commands / acknowledges __________________________/
   tev_mec,
   tev_busy) --> busy
                   |
 APB  <-->  tev_regs --> irq
```

## Documents

- `doc/interface.rst`: the specification of ports, encodings, fragment format and
  registers.
- `doc/design.rst`: design notes (units, memory organisation, bounds).
- `doc/design_review.rst`: faults found in the plan and the tests that cover them.
- `doc/verification.rst`: test areas, reference model, protocol models and mutants.
- `sw/tev_regs.h`: register map for software.

## Build and test

The test command is

```
make test
```

| target | what it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on `rtl/tev.f`, Verible format check; waivers in `lint/` with reasons |
| `make test` | every test of `dv/*/tests.list` through `dv/run.sh` (Verilator 5.052, assertions on, random initial state on fixed seeds) |
| `make elab` | Yosys `read_slang` of the whole design; fails on a latch, combinational loop, undriven or multiply driven net |
| `make mutants` | the 30 rows of `mut/mutants.tsv` (`make mutants-ci`: the units in `mut/ci_units.txt`) |
| `make formal` | SymbiYosys proofs in `formal/` at small sizes (outside CI) |
| `make model` | Murphi models in `model/` with rumur (outside CI) |
| `make synth` | OpenROAD-flow-scripts synthesis of `tev_top` with `syn/config.mk` and the area figure (outside CI) |

`.ci/run` checks the tools it needs, installs missing Debian packages, and runs
`make lint`, `make test`, `make elab` and `make mutants-ci`. It needs Verilator
5.052, slang, Verible, Yosys and the IHP SG13G2 SRAM kit in `$PDK_ROOT`.

## Features

- Twelve link receivers with header check against the expected event and the
  aligned bunch counter, idle skipping, resynchronisation on every HEADER, end
  markers, a per-link cap with truncation, a per-event link deadline, CRC-32,
  packing into 64-bit lines through a four-deep line FIFO, and link reset.
- Trigger sequence checker with L1 and L2 windows and timeouts, thirteen violation
  codes with their actions, per-code counters, interrupt and halt mask.
- Eight event slots, an ordered event queue in L1A order, per-link expected events,
  and readout or discard commands to the builder strictly in order.
- Busy from next-state slot and page counts with reserves, the trigger reaction time,
  and dead-time counters by cause.
- 512 pages of 256 bytes striped over eight banks of 2048 x 64 bits, a free-page
  FIFO with a prefetch queue, two spare pages per link, and a next-pointer table.
- Bank arbiters that serve the fullest line FIFO first and hold read bursts.
- Descriptor store in three 64 x 64 macros.
- Three-stage event builder with discard walks and page frees, per-link CRC check,
  builder reset that aborts at most one fragment, and a readout interface with
  trailer, fragment CRC, backpressure and pause.
- APB4 register file with configuration locked while events are in flight, status,
  counters and interrupt.

Not built yet: the recovery controller's run clear (link reset, builder reset and
halt clear are built), the pattern injector, FSM snapshots and the trigger-message
log ring.

## Measured results

| figure | target | measured | make target |
| --- | --- | --- | --- |
| readout utilization, back-to-back events, no backpressure | at least 99 % | see below | `make test` (`top_target_rdo_util`) |
| page efficiency, 256 B to 2 KiB sections | at least 88 % | see below | `make test` (`top_target_page_eff`) |
| dead time, workload 0.8, 2,000 events | below 10 %, within 1 point of the model | see below | `make test` (`top_target_dead_time`) |
| standard-cell area against SRAM macro area | below 40 % | 70.3 % (2.97 mm2 of logic, 4.22 mm2 of macros) | `make synth` |

## Known issues

See below.
