# Trapani-EVB

Trapani-EVB is a twelve-link multi-event derandomizing buffer and local event
builder for a detector readout concentrator chip. It takes 12 x 16-bit front-end
links into 128 KiB of paged on-chip SRAM, holds up to eight events across an
L0/L1/L2 trigger sequence, and sends each L2-accepted event as one fragment on a
32-bit readout stream. It is written in SystemVerilog for IHP SG13G2 at 80 MHz.

```
 link[0..11] -> tev_pattern_inj -> tev_link_rx x12 --lines--> tev_mem_arb (8 banks) --lines--> tev_builder -> tev_rdo -> readout
                 (pattern RAMs)      |      |  ^                                                 |   ^   |
                                     |      |  | pages                                    next/free  |   | descriptors
                                     |      v  |                                                 v   |   v
 trigger --> tev_ctrl <--------------+------ tev_page_alloc (next table, free list) <------------+  tev_desc_store
  (tev_trig_rx,    \____________ commands / acknowledges ____________________________________/
   tev_mec,    \
   tev_busy) --> busy        log entries --> tev_trig_log (log ring)
                   |                               ^
 APB  <-->  tev_regs --> irq ----------------------+ register windows
               |   ^
               v   | status
            tev_recovery --> link reset, builder reset, run clear (core reset), halt clear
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
| `make sta` | pre-placement timing of the `make synth` netlist at the slow and fast corners with OpenROAD (`syn/sta.sh`, outside CI) |
| `make coverage` | line coverage and cover points of the RTL over every test (outside CI) |

`.ci/run` checks the tools it needs, installs missing Debian packages, and runs
`make lint`, `make test`, `make elab` and `make mutants-ci`. It needs Verilator
5.052, slang, Verible, Yosys and the IHP SG13G2 SRAM kit in `$PDK_ROOT`.

## Features

- Twelve link receivers with header check against the expected event and the
  aligned bunch counter, idle skipping, resynchronisation on every HEADER, end
  markers, a per-link cap with truncation, a per-event link deadline, CRC-32,
  packing into 64-bit lines through a four-deep line FIFO, stray-word counting, and
  one ordered close path per link.
- Trigger sequence checker with the trigger inputs registered at the port, L1 and
  L2 windows and timeouts, thirteen violation codes with their actions, per-code
  counters, interrupt and halt mask.
- Eight event slots, an ordered event queue in L1A order, per-link expected events,
  and readout or discard commands to the builder strictly in order.
- Busy two cycles after the L0 that crosses a threshold, from slot and page counts
  with reserves, L0s judged against busy as it was when they were presented, the
  trigger reaction time, and dead-time counters by cause.
- 512 pages of 256 bytes striped over eight banks of 2048 x 64 bits, a free list of
  eight residue rings with rotating grants, a prefetch queue, two spare pages per
  link, and a next-pointer table.
- Bank arbiters that serve the fullest line FIFO first and hold read bursts.
- Descriptor store in three 64 x 64 macros.
- Three-stage event builder with discard walks and page frees, per-link CRC check,
  and a builder reset that returns its pages and slot in a bounded time whatever the
  DAQ does; a readout interface with trailer, fragment CRC, backpressure, pause and
  abort trailers.
- Recovery controller that runs link reset, builder reset, run clear and halt clear
  one at a time. Run clear aborts the stream and reinitializes every unit but the
  register file, the readout interface and the trigger log through a second reset
  synchronizer, then refills the free list.
- Pattern injector with a 256 x 16 pattern RAM per link, which plays the front end
  of every expected event through the real link receiver, memory and builder, with
  idle insertion and faults (no END pair, bad header, code error).
- Trigger-message log of 256 rows in a 256 x 64 macro, with a write queue, drop
  counter, overflow interrupt, freeze on halt, and the first violation kept whole.
- APB4 register file with configuration locked while events are in flight, status,
  counters, FSM snapshots, register windows into the log and pattern RAMs, and the
  interrupt.

## Measured results

| figure | target | measured | make target |
| --- | --- | --- | --- |
| readout utilization, back-to-back events, no backpressure | at least 99 % | 99.97 % | `make test` (`top_target_rdo_util`) |
| page efficiency, sections of 256 B to 2 KiB | at least 88 % | 89.98 % | `make test` (`top_target_page_eff`) |
| busy fraction, Poisson L0 at workload 0.8, 2,000 events | below 10 % | 3.49 % | `make test` (`top_target_dead_time`) |
| the same, reference model on the same trigger sequence | within 1 point of the measurement | 3.46 % | `make test` (`top_target_dead_time`) |
| the same, two independent stages (for comparison) | none | 2.18 % | `make test` (`top_target_dead_time`) |
| standard-cell area against SRAM macro area | below 40 % | 65.4 % (3.04 mm2 of cells, 4.65 mm2 of macros) | `make synth` |
| worst setup slack before placement, slow corner (1.08 V, 125 C) | not negative | -3.75 ns (APB read data only; every other path meets) | `make sta` |
| worst setup slack before placement, fast corner (1.32 V, -40 C) | not negative | +3.70 ns | `make sta` |
| RTL lines hit over every test | at least 90 % | 97.9 % (2,218 of 2,265) | `make coverage` |
| cover points of the test plan hit | all | none exist yet | `make coverage` |

`make sta` times the synthesized netlist with OpenROAD after a net repair for slew,
capacitance and fanout with wire-load estimates, without placement, and without
recovery and removal checks, because reset nets are buffered only in placement.

`make formal` proves at small sizes that the allocator never grants a page that is
held and never loses one, with the free list in residue rings (k-induction), that
commands leave in L1A order (PDR), that a stored and decided head is freed within a
bound (PDR), and that available pages equal free pages less unused claims and never
go negative (k-induction on `tev_busy`; a bounded check on `tev_ctrl`). `make model`
runs the two Murphi models without errors; the page model includes run clear and the
residue rings.

## Known issues

| issue | reason |
| --- | --- |
| Logic area is 65.4 % of the macro area against a target below 40 % (`make synth`). | Of the 3.04 mm2 of cells, 0.97 mm2 are `sg13g2_buf_1` that ABC's `buffer -c` step puts in (about one per flop input and one on many single-load nets; the flow removes them at floorplan, but the target counts them), and 0.98 mm2 are 19,925 flops. Without those buffers the figure would be 44.4 %. The close queues, read-data capture flops and expected-event multiplexers were reduced in the RTL, while the injector, the log and the snapshots added about 1,000 flops. The next candidates are the eight-bank write crossbar, the line FIFOs (3,072 bits that the architecture fixes at four lines per link) and the builder's descriptor copies. |
| Worst setup slack before placement is -3.75 ns at the slow corner (`make sta`), on 37 paths from the registered APB address through the read multiplexer to `apb_rsp.prdata`. | PRDATA must carry the value of the access-phase cycle with no wait state, so the read multiplexer sits between the address flops and the port. Registering PRDATA in the setup phase would return the value of the cycle before; that needs a specification change and new register models. The fast corner meets with +3.70 ns, and every internal path meets at both corners. |
| No cover points are compiled into simulation, so `make coverage` ends with MISS although 97.9 % of RTL lines are hit. | The cover properties exist only in the formal harnesses. The test plan's cover points are still to be written. Coverage is not yet part of CI. |
| `make pnr` and the gate-level test from X in Icarus have not been run. | Planned for the release; the block is over 40,000 cells, so layout goes unit by unit. |
| `DT_TOTAL` is checked against the count of busy-high cycles seen at the `busy` port, within four cycles, not against the model. | The model's `busy` is not cycle-exact where it follows the builder or a register write. |
| `EVENTS_READ` after a builder reset is checked as a range. | The specification does not say whether an event cut by a builder reset counts as read. |
| The top-level model does not time the end of a reset, a run clear or the free-list fill; tests tell it when they see the end at the ports. | Unit tests of the recovery controller and the builder check those times against their bounds. |
| A pattern-window access held off by a run clear is not tested at the top level, and an L2 reject or a deadline that meets a playing injector lane is not modelled. | The APB master of the testbench gives up after 64 cycles; the model's word timing is not exact in those races. |
| The snapshot fields of the three builder stages are checked at the top level only at idle and during the fill. | Their states while events are in flight are not predicted by the transaction-level model. |
| With a two-word readout FIFO, `builder_rst_mid_stream` loses a fragment, so the FIFO stays at eight words (210 more flops). | The cause is not yet found. |
| The bound of four queued closes with data per link is argued, not proved, against the descriptor store's worst service. | An assertion fires if it is ever exceeded. |
| The unit testbenches use models written by the unit's own designer. | The top-level reference model is the independent check. |
| The 96 link counters of 16 bits stay in flops. | A 256 x 16 macro with read-modify-write would save about 12,000 um2 net and add an APB wait state. |
| A CI run took 20 minutes on an 8-core machine (lint, 180 tests, elab, 33 mutants), against an aim of ten minutes. | The 2,000-event dead-time run alone takes about four minutes, and every mutant rebuilds its testbench. |

`dv/known_issues.list` is empty: every test in `make test` passes. A listed test
that passes fails the run, so the list stays current.
