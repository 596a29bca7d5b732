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
make coverage
```

It runs every test of `make test` with coverage on, and it fails when a test fails or
the coverage target is missed. `make test` runs the same tests without coverage.

| target | what it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on `rtl/tev.f`, Verible format check; waivers in `lint/` with reasons |
| `make test` | every test of `dv/*/tests.list` through `dv/run.sh` (Verilator 5.052, assertions on, random initial state on fixed seeds) |
| `make elab` | Yosys `read_slang` of the whole design; fails on a latch, combinational loop, undriven or multiply driven net |
| `make mutants` | every row of `mut/mutants.tsv`, each on a copy of the repository against the tests of its unit (`make mutants-ci`: every fourth row) |
| `make formal` | SymbiYosys proofs in `formal/` at small sizes |
| `make model` | Murphi models in `model/` with rumur (outside CI) |
| `make synth` | OpenROAD-flow-scripts synthesis of `tev_top` with `syn/config.mk` and the area figure (outside CI) |
| `make sta` | pre-placement timing of the `make synth` netlist at the slow and fast corners with OpenROAD (`syn/sta.sh`, outside CI) |
| `make gls` | the `make synth` netlist with the PDK's cell and SRAM models: the reset test from X in Icarus, the cell test `gls_cells` in Icarus and Verilator, then `top_smoke` and `top_reset_traffic` in Verilator (outside CI, about 11 minutes) |
| `make pnr` | OpenROAD-flow-scripts layout of `tev_top` with `syn/pnr.mk` to routing and the final reports, then `syn/pnr_report.sh` (outside CI, hours) |
| `make coverage` | every test of `make test` with line coverage and the cover points of the RTL and the testbenches |

`.ci/run` checks the tools of the machine image, installs the Debian packages it
needs when they are missing (ccache among them), and runs `make lint`,
`make coverage` (the test run), `make elab`, `make formal` and `make mutants-ci`. It
prints the wall and CPU time of each target. It needs Verilator 5.052, slang,
Verible, Yosys, SymbiYosys with yices and bitwuzla, eqy, and the IHP SG13G2 SRAM kit in
`$PDK_ROOT`. CI must stay under 100 core-minutes of CPU time (user plus system) and
120 minutes on a two-core machine. `.ci/run` on a fresh clone of the previous
revision took 106.7 core-minutes on the quiet 8-core build machine. The targets
changed since were measured one at a time on the same machine while other builds
loaded it (load average 14 to 20), with the CPU accounting of `.ci/run` (bash
`times`), so these figures are high and no complete `.ci/run` has been run on this
revision yet. The `tb_top` build ran past the 20-minute build limit of `dv/run.sh`
in both full coverage runs under that load, so `make coverage` now gives its builds
an hour and the top-level tests were not timed:

| target | CPU time, previous revision (quiet) | CPU time, this revision (measured under load) |
| --- | --- | --- |
| `make lint` | 0.2 core-minutes | not measured again (unchanged) |
| `make coverage` | 53.8 core-minutes (220 tests) | unit testbenches and their 147 tests 16.5 core-minutes (20.0 for the previous revision under the same load, `dv/coverage.sh -j 2`), `tb_top` build 21.7 core-minutes (`dv/run.sh -b`), 73 top-level tests not measured |
| `make elab` | 0.2 core-minutes | not measured again (unchanged) |
| `make formal` | 4.1 core-minutes | not measured again (unchanged) |
| `make mutants-ci` | 48.4 core-minutes | 32.8 core-minutes in 38 minutes (`mut/run.sh -e 4 -p -j 1`, 35 rows: 33 killed, 2 equivalent) |

CI runs every fourth row of the mutant table (35 of 140) and `make mutants` runs all
of them. The CI share takes the eqy proofs of its rows marked `equivalent (proved)`
(M077 and M097) as given, and `make mutants` runs every proof again.

## Features

- Twelve link receivers with header check against the expected event and the
  aligned bunch counter, idle skipping, resynchronisation on every HEADER, end
  markers, a per-link cap with truncation, a per-event link deadline, CRC-32,
  packing into 64-bit lines through a four-deep line FIFO, stray-word counting, a
  close line (CRC, length and flags) written to line 0 of the first page of every
  section with data, and one ordered close path per link with a record per slot.
- Trigger sequence checker with the trigger inputs registered at the port, L1 and
  L2 windows and timeouts, thirteen violation codes with their actions, per-code
  counters, interrupt and halt mask.
- Eight event slots, an ordered event queue in L1A order, a registered copy bus from
  which every link loads its expected event and the one after it, and readout or
  discard commands to the builder strictly in order.
- Busy two cycles after the L0 that crosses a threshold, from slot and page counts
  with reserves, L0s judged against busy as it was when they were presented, the
  trigger reaction time, and dead-time counters by cause.
- 512 pages of 256 bytes striped over eight banks of 2048 x 64 bits, a free list of
  eight residue rings with rotating grants, a prefetch queue, four spare pages per
  link, and a next-pointer table.
- Bank arbiters that serve the fullest line FIFO first and hold read bursts, with
  the read data of each bank captured beside its macro.
- Descriptor store in three 64 x 64 macros, holding the trigger record and the close
  record of every section (first page, data bit, flags of a section without data).
- Three-stage event builder that reads the close lines of the next event ahead of
  its header and sends each link's CRC word after its END word, with discard walks
  and page frees, per-link CRC check,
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
  interrupt. Register reads take one wait state, and PRDATA, PREADY and PSLVERR
  leave flops. The link and violation counters and the upper halves of the 32-bit
  counters live in a 256 x 16 macro.
- Clock gates behind a register wrapper on the FIFO entries and wide registers of the
  links, the builder, the memory arbiter, the trigger receiver and the register file,
  so that those flops need no hold multiplexer.

## Measured results

| figure | target | measured | make target |
| --- | --- | --- | --- |
| readout utilization, back-to-back events, no backpressure | at least 99 % | 99.90 % | `make test` (`top_target_rdo_util`) |
| page efficiency, sections of 256 B to 2 KiB | at least 88 % | 89.98 % | `make test` (`top_target_page_eff`) |
| busy fraction, Poisson L0 at workload 0.8, 2,000 events | below 10 % | 3.53 % | `make test` (`top_target_dead_time`) |
| the same, reference model on the same trigger sequence | within 1 point of the measurement | 3.46 % | `make test` (`top_target_dead_time`) |
| the same, two independent stages (for comparison) | none | 2.18 % | `make test` (`top_target_dead_time`) |
| `busy` outside the model's window, every top-level test | never | never | `make test` |
| standard-cell area against SRAM macro area | below 40 % | 45.3 % (2.120 mm2 of cells, 4.677 mm2 of macros, 21,298 flops) | `make synth` |
| worst setup slack before placement, slow corner (1.08 V, 125 C) | not negative | +2.78 ns, 0 failing endpoints | `make sta` |
| worst setup slack before placement, fast corner (1.32 V, -40 C) | not negative | +4.47 ns, 0 failing endpoints | `make sta` |
| worst hold slack before placement, slow / fast corner | not negative after layout | -0.76 ns / -0.29 ns, 1,113 / 1,112 failing endpoints, all at SRAM inputs under an ideal clock | `make sta` |
| RTL lines hit over every test (a line counts when every branch on it is hit) | at least 90 % | 98.3 % (2,307 of 2,348) | `make coverage` |
| cover points of the test plan hit | all | 207 of 207 | `make coverage` |
| mutants killed or proved equivalent | all, at most two waived | 140 rows: 134 killed, 4 proved equivalent from reset with eqy (M063, M077, M097, M123), 2 waived (M011, M119) | `make mutants` |
| proofs of ownership, order, the retire bound and the reserve | every task passes | every task passes (one bounded at 10 cycles) | `make formal` |
| Murphi models of the page protocol and the slot pipeline | no error | no error (472,438 and 3,172 states) | `make model` |
| synthesized netlist from X in Icarus: every control output known after reset and after the fill | pass | pass | `make gls` |
| one top-level test on the synthesized netlist | pass | `top_smoke` and `top_reset_traffic` pass (Verilator, seed 1) | `make gls` |
| layout of the whole block: every net routed, no router DRC violation | all | not reached: global routing ended with 2,859 overflowing edges | `make pnr` |
| worst setup slack after clock-tree synthesis, slow / fast corner | not negative | -1.572 ns (266 failing endpoints, TNS -78.2 ns) / +2.467 ns | `make pnr`, then `syn/pnr_report.sh WORK cts` |
| worst hold slack after clock-tree synthesis and hold repair, slow / fast corner | not negative | +0.237 ns / +0.195 ns, 0 failing endpoints | `make pnr`, then `syn/pnr_report.sh WORK cts` |

`doc/design.rst` gives the area per unit against its budget (Area budget) and the
four synthesis settings that were compared (Synthesis settings). `make sta` times
the synthesized netlist with OpenROAD after a net repair for slew, capacitance and
fanout with wire-load estimates, without placement, and without recovery and removal
checks, because reset nets are buffered only in placement.

`make formal` proves at small sizes that the allocator never grants a page that is
held and never loses one, with the free list in residue rings (k-induction), that
commands leave in L1A order (PDR), that a stored and decided head is freed within a
bound (PDR), and that available pages equal free pages less unused claims and never
go negative (k-induction on `tev_busy`; a bounded check on `tev_ctrl`). The depth of
each bounded proof is in `doc/verification.rst`. `make model` runs the two Murphi
models without errors; the page model includes run clear and the residue rings.

## Release

The identification registers read `TEVB` (ID, 0x5445_5642) and version 1.0 (VERSION,
0x0001_0000), as `doc/interface.rst` and `sw/tev_regs.h` give them. Release 1.0 is
not cut: the layout misses two of its conditions, and the area target is missed.

| release condition | state |
| --- | --- |
| every feature of the requirements | built |
| no known data corruption or hang | none known; every test of `make test` passes |
| lint, test, coverage, elab, formal and mutants in CI | met by `.ci/run`, with its CPU time over the limit (Known issues) |
| every mutant killed or proved equivalent, at most two waived | met by the last run of each row (`make mutants`, run in parts); the CI share of 35 rows ran on this revision |
| targets of the requirements | readout utilization, page efficiency and busy fraction met; logic area missed |
| synthesized netlist: reset from X in Icarus and one top-level test | met (`make gls`) |
| `make pnr` of the whole block (not at reduced sizes) from `syn/pnr.mk` and `syn/constraint.sdc`: every net routed, no router DRC violation | not met: global routing stops on congestion |
| no negative setup or hold slack at the slow and fast corners | not met: -1.572 ns of setup at the slow corner after clock-tree synthesis |

## Known issues

| issue | reason |
| --- | --- |
| Logic area is 45.3 % of the macro area against a target below 40 % (`make synth`, hierarchical synthesis with the ABC area script). | The links are the cause: 95,300 um2 each with the injector lane, against a budget of 70,000. Clock gates and a cheaper bunch mapping brought a link to 74,500 um2 with four queued closes with data, but the close bound needs eight (`link_rx_close_burst` makes four overflow), and the eight entries take 21,300 um2 of each link. Everything else is at 0.973 mm2 against 0.95 mm2. The per-unit table and the next candidates are in `doc/design.rst` (Area budget). |
| `make pnr` does not finish. The second attempt (this RTL before the link-reset edge fix, which changes four lines of `tev_link_parse` and adds no flop; 179,700 cells, die 3.73 x 3.73 mm, 54 % utilization) got through floorplan, macro placement, power grid, timing-driven placement, clock tree and hold repair, and global routing then stopped with 2,859 overflowing edges after 30 congestion iterations and 30 more without the clock's routing rule. After clock-tree synthesis the slow corner misses setup by 1.572 ns on 266 endpoints; hold is met at both corners. The first attempt, on the RTL before the area work and with placement that was not timing-driven, reached detailed routing and ended there without an error; after global routing it missed setup by 4.17 ns on 9,877 endpoints. A run of the second attempt without timing-driven placement missed setup by 0.98 ns on 1,197 endpoints after clock-tree repair and was stopped in global routing to leave the machine to the timing-driven run. | The overflow is local: 20.8 % of the routing resource is used on average, and 1,708 of the 2,020 congested regions lie in one area of 1.0 x 0.5 mm, on nets of the descriptor-store read bus (`desc_rsp`), the builder, the trigger log and the pattern injector, mostly on Metal2. Spreading the cells there (a lower placement density, or the descriptor-store macros placed beside the builder) is the next step. The failing setup endpoints fall in four groups: the read capture of `tev_mem_arb` (51 endpoints, down to -1.57 ns), where an event-memory macro's read data, 9.0 ns after the clock at the slow corner, goes through the bank read multiplexer across the die, and a capture flop beside each bank macro would cost back the 448 flops the area work saved; the clock-gate enables of the links (35, -1.11 ns); the APB response (2, -1.06 ns); and the pending counts of the counter macro in `tev_counters` (144, -0.73 ns). Each needs a register stage in the RTL. The figures come from `syn/pnr_report.sh WORK cts` on the layout of `make pnr`. |
| `make gls` runs the top-level tests in two-state Verilator on a copy of the cell models, in which the flop and latch primitives are replaced by the modules of `dv/gls/ihp_state_models.sv` and the delayed `$setuphold` nets by the pins. | Verilator 5.052 turns a sequential primitive into blocking assignments, so flops on one clock raced and the free-list fill never finished on the PDK's own models. Icarus cannot compile the top-level testbench (it stops at the named struct default of `tev_pkg`), so only the reset test runs on the PDK's models as they are. `gls_cells` runs the same checks on the cells in both simulators. |
| The descriptor store addresses section rows as `slot << log2(LinksPerMacro) + index`, which overlaps the trigger rows when the link count makes `LinksPerMacro` other than a power of two. | The block has twelve links (four per macro), so its addresses are correct; other link counts are not supported. |
| The top-level model bounds page returns, slot acknowledges and the end of a link or builder reset by windows, and checks `busy` and the dead-time counters against both ends. | The specification fixes these times only as bounds (Return timing, Link reset, Builder reset). The bounds are choices of the specification that held in every run, not measured maxima. |
| The unit testbenches use models written by the unit's own designer. | The top-level reference model is the independent check. |
| CI took 106.7 core-minutes on the quiet build machine (37 minutes on eight cores), and 118.0 in a run beside a gate-level build, against a limit of 100 and an aim of half an hour, and it runs only every fourth mutant. | The two eqy proofs added to the mutant share take about 8.5 core-minutes, and the 16 new top-level tests and the coverage run grew the test time. The `tb_top` builds and the 2,000-event dead-time run take a third of the test time, and coverage adds about a third. The share of each was not broken down further. |

`dv/known_issues.list` is empty: every test of `make test` passes. A listed test that
passes fails the run, so the list stays current.
