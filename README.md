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
- `doc/design_review.rst`: faults found in the plan and the tests and proofs that check them.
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
| `make budget` | the port delays of every laid-out unit from the timing of the `make synth` netlist, into `syn/port_budget.txt` (`syn/budget.sh`, outside CI) |
| `make pnr` | OpenROAD-flow-scripts layout of each unit of `tev_top` alone (`UNIT=` selects one or more) with `syn/pnr.mk` and `syn/constraint.sdc` to routing and the final reports, then `syn/pnr_report.sh`, one row per unit (outside CI, from under an hour to several hours a unit) |
| `make pnr-top` | timing of `tev_top` at the slow and fast corners from a timing model of every routed unit of `make pnr` (`PNR_TOP_DIR`) and its own glue logic, with 0.5 ns of wire between units, one row per corner (`syn/top_timing.sh`, outside CI) |
| `make coverage` | every test of `make test` with line coverage and the cover points of the RTL and the testbenches |

`.ci/run` checks the tools of the machine image, installs the Debian packages it
needs when they are missing (ccache among them), and runs `make lint`,
`make coverage` (the test run), `make elab`, `make formal` and `make mutants-ci`. It
prints the wall and CPU time of each target. It needs Verilator 5.052, slang,
Verible, Yosys, SymbiYosys with yices and bitwuzla, eqy, and the IHP SG13G2 SRAM kit in
`$PDK_ROOT`. CI must stay under 100 core-minutes of CPU time (user plus system) and
120 minutes on a two-core machine.

The figures below come from `.ci/run` on a fresh clone of this revision's RTL, tests
and scripts (before the last edits of the layout scripts and documents), with an empty
HOME, on the eight cores of the build machine while four unit layouts, the full
mutant run at low priority and a gate-level build ran beside it (load average 15 to
19). The run passed.

| target | wall time | CPU time |
| --- | --- | --- |
| `make lint` | 9 s | 0.1 core-minutes |
| `make coverage` | 29 minutes | 51.1 core-minutes (270 tests) |
| `make elab` | 9 s | 0.2 core-minutes |
| `make formal` | 3.5 minutes | 3.7 core-minutes |
| `make mutants-ci` | 15 minutes | 31.3 core-minutes (39 rows) |
| total | 47 minutes | 86.5 core-minutes (the rows are rounded) |

That is under the limit of 100 core-minutes, with less margin than before. The CPU
time depends on the load of the machine. The run of the revision before, held to five
cores with one layout beside it and four fewer tests, took 64.1 core-minutes.

The unit testbenches compile their C++ at `-O0`, since most of their
tests run for milliseconds, and Verilator unrolls no loop past 8,000 statements,
which keeps the constant loops of the testbenches, whose bodies hold inlined tasks,
from being copied. Every testbench compiles on two jobs, because Verilator splits the
C++ into as many groups as it has jobs, and the `tb_top` coverage build took 14.3
core-minutes in four groups against 11.0 in two.

CI runs every fourth row of the mutant table (39 of 156) and `make mutants` runs all
of them. The CI share (`mut/run.sh -e 4 -p`) would take the eqy proofs of rows
marked `equivalent (proved)` as given, but holds none, and it takes its waived row
M078 as given and reports it as not run, since a waived row runs every test of its
unit, the top-level ones on an unoptimized `tb_top` among them. `make mutants` runs every row and every proof again. A testbench is built
on the unchanged copy only when a mutant first needs it, and only the tests that
killed a mutant are run there again. Measured with `mut/run.sh -e 4 -p -j 3` on an
earlier revision, these two changes brought the CI share from 33.7 to 21.3
core-minutes.

## Features

- Twelve link receivers with header check against the expected event and the
  aligned bunch counter, idle skipping, resynchronisation on every HEADER, end
  markers, a per-link cap with truncation, a per-event link deadline, CRC-32,
  packing into 64-bit lines through a four-deep line FIFO, stray-word counting, a
  close line (CRC, length and flags) written to line 0 of the first page of every
  section with data, and one ordered close path per link with a record per slot.
- Trigger sequence checker with the trigger inputs registered at the port, L1 and
  L2 windows and timeouts, thirteen violation codes with their actions, per-code
  counters, interrupt and halt mask. Waiting timeout entries are made in rotation over
  the slots, so a timeout waits for at most seven others.
- Eight event slots, an ordered event queue in L1A order, a registered copy bus from
  which every link loads its expected event and the one after it, an accept bus that
  carries each L1-accepted event in the cycle after its accept, and readout or
  discard commands to the builder strictly in order.
- Busy two cycles after the L0 that crosses a threshold, from slot and page counts
  with reserves, L0s judged against busy as it was when they were presented, the
  trigger reaction time, and dead-time counters by cause.
- 512 pages of 256 bytes striped over eight banks of 2048 x 64 bits, a free list of
  eight residue rings with rotating grants, a prefetch queue, four spare pages per
  link, and a next-pointer table.
- Bank arbiters that serve the fullest line FIFO first and hold read bursts. They
  start from the registered bank and write valid of each link's head line, register
  their decisions, and select the write data a cycle later from the line that each
  link presents from registers. The read data of each bank is captured beside its
  macro, four cycles after the read is granted.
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

The figures are of this revision unless a row says otherwise.

| figure | target | measured | make target |
| --- | --- | --- | --- |
| readout utilization, back-to-back events, no backpressure | at least 99 % | 99.97 % | `make test` (`top_target_rdo_util`) |
| page efficiency, sections of 256 B to 2 KiB | at least 88 % | 89.46 % | `make test` (`top_target_page_eff`) |
| busy fraction, Poisson L0 at workload 0.8, 2,000 events | below 10 % | 6.11 % | `make test` (`top_target_dead_time`) |
| the same, reference model on the same trigger sequence | within 1 point of the measurement | 6.01 % (two independent stages: 3.51 %) | `make test` (`top_target_dead_time`) |
| standard-cell area against SRAM macro area | below 40 % | 39.4 % (1.843 mm2 of cells, 4.677 mm2 of macros, 18,093 flops) | `make synth` |
| worst setup slack before placement, slow corner (1.08 V, 125 C) | not negative | +1.225 ns, 0 failing endpoints | `make sta` |
| worst setup slack before placement, fast corner (1.32 V, -40 C) | not negative | +1.955 ns, 0 failing endpoints | `make sta` |
| worst hold slack before placement, slow / fast corner | not negative after layout | -0.759 ns / -0.370 ns, 1,154 / 1,166 failing endpoints, at SRAM inputs under an ideal clock | `make sta` |
| RTL lines hit over every passing test (a line counts when every branch on it is hit) | at least 90 % | 97.1 % (2,642 of 2,722) over 270 tests, all passing | `make coverage` |
| cover points of the test plan hit | all | 228 of 228, none waived | `make coverage` |
| mutants killed or proved equivalent | all, at most two waived | 156 rows: 146 killed, 8 proved equivalent (M162, M180 and five more by eqy, M016 by the Yosys equivalence check of `mut/equiv.sh`), M078 and M119 waived. M180 survived the run and was proved afterwards with its new eqy configuration | `make mutants`, `mut/equiv.sh` |
| proofs of ownership, order, the retire bound and the reserve | every task passes | every task passes (the bounded depths are in `doc/verification.rst`) | `make formal` |
| synthesized netlist from X in Icarus: every control output known after reset and after the fill | pass | pass | `make gls` |
| one top-level test on the synthesized netlist | pass | `top_smoke` and `top_reset_traffic` pass (Verilator, seed 1) | `make gls` |
| layout of each unit: every net routed, no router DRC violation, no negative slack at either corner | every unit | nine units of eleven sign off. `tev_regs` and `tev_mem_arb` have no final layout of this RTL (see Layout) | `make pnr` |
| timing of the assembled block from the routed units, setup and hold at both corners | no negative slack | not met: run on nine routed units, it misses setup between routed units by up to 1.751 ns at the slow corner (see Layout) | `make pnr-top` |

The busy fraction rose from 3.53 % before the close line, because the claim of a link
grew to nine pages with its close line, the page reserve to 108 and the spares to four
a link. `make sta` times the netlist of `tev_top` against the fixed budget of its own
ports in `syn/constraint.sdc`. It runs after a net repair for slew, capacitance and
fanout with wire-load estimates, without placement, and without recovery and removal
checks, because reset nets are buffered only in placement. `doc/design.rst` gives the
area per unit against its budget (Area budget). `make synth`, `make sta` and
`make gls` ran on the RTL of this revision.

`make formal` proves at small sizes that the allocator never grants a page that is
held and never loses one, with the free list in residue rings (k-induction), that
commands leave in L1A order (PDR), that a stored and decided head is freed within a
bound (PDR), and that available pages equal free pages less unused claims and never
go negative (k-induction on `tev_busy`; a bounded check on `tev_ctrl`). The depth of
each bounded proof is in `doc/verification.rst`. `make model` runs the two Murphi
models: no error (472,438 and 3,172 states, the first in 269 s of its 300), run on
this revision. The page model keeps two spares a link
at its small size, and the ownership protocol it checks does not depend on the
number.

### Layout

The block has about 120,000 cells in the `make synth` netlist, about 180,000 after
the placement and clock tree of its one whole-block run, more than a layout run
routes in a few hours. That run stopped in global routing on local congestion. It is therefore laid out unit by unit, as the requirements allow past
40,000 cells: each unit of `tev_top` with its own macros, from one config
(`syn/pnr.mk`) and one SDC (`syn/constraint.sdc`). The link receiver and the
injector lane are laid out once each.

Every port of a unit has separate maximum and minimum delays. The maximum delays come
from `syn/port_budget.txt`, which `make budget` writes from the timing of the whole
block. A path between units is split into the segments of the units it crosses, with
0.5 ns of wire at every crossing, so that its segments and wires add up to at most the
period, also for a handshake whose ready depends on its valid and so crosses three
segments (`doc/design.rst`, Port budget). The earlier table gave each side of a path
its whole slack, so two units that each met their budget could miss together. The
minimum delays are fixed, and the ports of `tev_top` keep a fixed split of the
period. A unit meeting its own budget is not the sign-off of the block. `make pnr-top`
writes a timing model of every routed unit at both corners and times `tev_top` from
them with 0.5 ns on every net between units (`doc/design.rst`, Assembled timing).

The layouts below were made in the order the RTL allowed, and all of them against the
budget table of the previous revision, which gave each side the whole slack of its
port. The split table was written from the final netlist after they had started, and
no unit has been laid out against it yet.

| unit | RTL | cells | die (um) | setup slow (worst / total / failing) | setup fast | hold slow / fast | DRC | state |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `tev_pattern_lane` | unchanged | 816 | 360 x 300 | +4.600 / 0 / 0 | +5.036 / 0 / 0 | +0.221 / +0.173 | 0 | signed off |
| `tev_page_alloc` | unchanged | 3,410 | 800 x 520 | +3.667 / 0 / 0 | +4.722 / 0 / 0 | +0.246 / +0.053 | 0 | signed off |
| `tev_rdo` | unchanged | 1,687 | 258 x 258 | +0.389 / 0 / 0 | +1.638 / 0 / 0 | +0.248 / +0.111 | 0 | signed off |
| `tev_trig_log` | unchanged | 3,784 | 900 x 380 | +3.451 / 0 / 0 | +4.613 / 0 / 0 | +0.248 / +0.111 | 0 | signed off |
| `tev_recovery` | unchanged | 156 | 150 x 150 | +5.643 / 0 / 0 | +6.194 / 0 / 0 | +0.473 / +0.191 | 0 | signed off |
| `tev_desc_store` | unchanged | 4,541 | 1,700 x 420 | +2.721 / 0 / 0 | +5.663 / 0 / 0 | +0.194 / +0.113 | 0 | signed off |
| `tev_builder` | unchanged | 9,402 | 589 x 589 | +2.278 / 0 / 0 | +5.980 / 0 / 0 | +0.198 / +0.122 | 0 | signed off |
| `tev_link_rx` | presented line | 6,213 | 470 x 470 | +0.134 / 0 / 0 | +1.487 / 0 / 0 | +0.241 / +0.153 | 0 | signed off |
| `tev_ctrl` | timeout rotation | 23,546 | 829 x 829 | +0.610 / 0 / 0 | +1.678 / 0 / 0 | +0.286 / +0.120 | 0 | signed off |
| `tev_regs` | split into parts | | 800 x 800 | +0.02 at global routing | | | | detailed routing not finished when this revision was written |
| `tev_mem_arb` | registered decisions | | 3,380 x 1,980 | -0.05 / -0.05 / 1 at global routing | | +0.467 (slow) at global routing | | detailed routing not finished when this revision was written; two attempts missed at global routing (Known issues) |

The seven units whose RTL did not change were laid out again from the committed
scripts and gave the figures above. The link receiver and the control unit are those
of the final RTL. The figures come from `syn/pnr_report.sh` on the layouts of
`make pnr UNIT=<unit>`, and those at global routing from its reports. The layouts of
`tev_regs` and `tev_mem_arb` were still in detailed routing when this revision was
written, so they have no final row.

`make pnr-top` ran on the nine routed units of this list with `tev_regs` and
`tev_mem_arb` timed from their synthesized netlists (`PNR_TOP_SYNTH_UNITS=1`). It
failed, as it must while a unit has no layout. Its worst setup paths are the reset
nets of the routed units, which also drive the unbuffered resets of the synthesized
units, and every hold failure is in or into a synthesized unit. Between routed units
it found what R24 predicts: at the slow corner, the path from `free_count` of the
page allocator through the control unit to `trig_wr_valid` of the descriptor store
misses setup by 1.751 ns, the same path on to `close_ready` of eight links by up to
0.363 ns, and `log` of the control unit into the trigger log by up to 0.438 ns (12
endpoints). These units were laid out against the table before the split, which let
each of them spend the whole slack of these paths.

The SRAM macros block Metal1 to Metal4, so no vertical routing layer crosses them.
The descriptor store and the memory arbiter therefore have their macros placed so
that every macro pin faces one channel of logic, and their ports on the edges of that
channel (`syn/pnr.mk`, `syn/desc_store_macros.tcl`). With the ports above and below
the macros, global routing overflowed where their wires crossed the gaps between
macros. The descriptor store and the memory arbiter also get a hold repair with a
margin of 0.5 ns after global routing (`syn/hold_margin.tcl`), because the routed
clock tree of the descriptor store left its macro inputs up to 0.34 ns less hold slack
than the estimate at global routing, and the arbiter's layout missed hold at the data
inputs of two banks in the same way.

## Release

The identification registers read `TEVB` (ID, 0x5445_5642) and version 1.0 (VERSION,
0x0001_0000), as `doc/interface.rst` and `sw/tev_regs.h` give them. Release 1.0 is
not cut, because the layouts of `tev_mem_arb` and `tev_regs` have not signed off, the
and the timing of the assembled block misses setup between routed units.

| release condition | state |
| --- | --- |
| every feature of the requirements | built |
| no known data corruption or hang | met for a front end that follows the protocol. A header ahead by one (after a front end skipped an event) that comes within three cycles of the close before it can be given up as stray, as the specification states (Known issues) |
| lint, test, coverage, elab, formal and mutants in CI | met: `.ci/run` passes in 86.5 core-minutes against a limit of 100 (Build and test) |
| `make synth` under 40 % with every register stage in | met: 39.4 % |
| every mutant killed or proved equivalent, at most two waived, over every row on the final RTL | met: `make mutants` over all 156 rows killed 146 and proved 7 equivalent, with M078 and M119 waived. M180 survived its tests and was proved equivalent by `mut/equiv.sh` with `mut/eqy/M180.eqy`, run on its own after the full run |
| targets of the requirements | met: readout utilization, page efficiency, busy fraction and logic area |
| synthesized netlist: reset from X in Icarus and one top-level test | met (`make gls`: `gls_reset`, `gls_cells`, `gls_top_smoke` and `gls_top_reset_traffic` pass) |
| `make pnr` of every unit from `syn/pnr.mk` and `syn/constraint.sdc`: every net routed, no router DRC violation, no negative setup or hold slack at the slow and fast corners | not met: nine units sign off, `tev_regs` and `tev_mem_arb` have no final layout of this RTL, and the memory arbiter missed setup at global routing in both attempts (Layout) |
| `make pnr-top`: no negative setup or hold slack at either corner in the assembled block | not met: it needs a layout of every unit, and on nine routed units it misses setup by up to 1.751 ns between units laid out against the budget before the split (Layout) |

## Known issues

| issue | reason |
| --- | --- |
| A link can give up as stray a header ahead by one (its expected event was skipped by the front end) whose HEADER comes within three cycles of the close that made its event the next one (`doc/interface.rst`, Header check). The section of that event is lost for the link, and the event closes without it. | The copy of the event after the expected one is sent on the copy bus after the close that asks for it, and a header is checked with it from the ninth cycle after the close. A front end that follows the protocol never meets this case, because its sections carry the expected event. |
| The top-level model takes a header ahead by one in the window that the specification leaves open as matched, and undoes the match when the link's stray counter shows it given up. The undo is refused, and the test fails, if an event it would touch has been read out or more than 64 words have passed. | The tests that open the case (`top_copy_ahead_window_*`, `top_copy_ahead_count`) hold their L2 accepts until the counter is read. After an undo, the latest-return bound of the undone closes stays in place for 48 cycles. |
| The model predicts the slot of every L0 and the rotation of the timeout entries, and checks every timeout row exactly. Where an L0 is taken while a lower slot is inside its builder return window, the slot of that event is uncertain, and where that leaves more than one timeout that the rotation could enter, the model holds the order open until none of them waits (`top_timeout_rotation_doubt`). Meanwhile it bounds `busy` and the slot and page counts for every allowed order, and it follows the design's order once a log row or the first-violation registers show it. | The return window of a slot is a bound of the specification (Return timing), not a cycle. The model refuses, and the test fails, when a halt clear or counter clear falls between two such entries, or when the order is read more than 65,536 cycles later. |
| The model times the MISSING close of a header ahead by one whose check waits for a missing copy at the earliest check. It returns the unused claim of a close delayed by a waiting check or a link reset from the close, not from the closing word, and it resumes the closes held by a link reset where a test saw the reset end, or at its latest cycle. A check that waits for the closes in front keeps waiting for one cycle after a close that asks for the copy of a new event after the expected one, unless the header matches the new expected event, and the model takes that copy as there from the second cycle after the close. | The specification bounds the copy wait only by the ninth cycle after the close, and every test that meets it passed. The waiting check through deadline closes and after a link reset is tested by `top_check_*`. In those tests the closes in front leave at most seven counted words, so an eighth word comes only when the check of the next cycle opens, and it does not count. The fifth-word limit gives a header up in `top_check_give_up_fifth`. |
| The control-path tests `ctrl_copy_worst` and `ctrl_copy_behind` load the copy bus and the accept bus into the testbench's models of the links. `ctrl_copy_behind` reaches the case that the specification bounds, a link already one event behind the tail at the accept whose expected event comes on the copy bus in the next cycle, 56 times, and holds every link at the tail or one event behind to that bound. | The link tests drive `tev_link_rx` from a model of the controller's buses, and neither they nor the top-level tests count this case for the receiver itself. There it is checked only by the copy assertion in `tev_top` and by the header checks of the sections that follow. |
| The layout of `tev_mem_arb` has not signed off. After the bank and write valid came from registers, global routing showed -0.08 ns of setup at the slow corner, and that layout was stopped there in favour of the registered decisions. With the registered decisions, global routing showed -0.05 ns on one endpoint, a path from `wr_req` through the bank compare and the arbiter to `wr_ready`. The layout of the registered decisions was still in detailed routing when this revision was written (`make pnr UNIT=tev_mem_arb`). | In both layouts the setup paths carry hold repair cells (about 0.6 ns each, 4 to 7 on a path) on the chains from the inputs, because the clock reaches the registers of the arbiter about 1.8 ns after the edge across its 3,380 um die, while the budget lets an input change 0.5 ns after the edge, so every path from an input to a register needs about 1.5 ns of minimum delay. Registering the decisions moved the write data off those chains, but the bank and valid inputs still feed both the decision registers and the ready of the handshake. What is left to try: a clock tree with less insertion delay for the registers of this unit (the tree is balanced with the macros by delay buffers), a hold budget that takes the insertion delay of the launching unit from the assembled timing, or a write ready one cycle after the request, which moves the line FIFO bound of R18. |
| The timing of the assembled block (`make pnr-top`, nine routed units) misses setup at the slow corner between routed units: `free_count` of `tev_page_alloc` through `tev_ctrl` to `trig_wr_valid` of `tev_desc_store` by 1.751 ns and on to `close_ready` of eight links by up to 0.363 ns, and `log` of `tev_ctrl` into `tev_trig_log` by up to 0.438 ns. | These units were laid out against the port budget before the split, which gave each side the whole slack of a path (R24). The split table is committed, and these units are to be laid out again against it, or the paths given a register stage. |
| The port budget of a unit assumes that the units on the other side of its ports are as fast after their own layout as in the synthesized block, less the shares of the split. Every layout of this revision was made against the table of the previous revision, before the split. The assembled timing of `make pnr-top` has not run on all eleven units (Layout). | The budget comes from `make synth` before placement (`doc/design.rst`, Port budget). `make pnr-top`, not the budget, is the sign-off of the block. It has no top-level clock tree: the clock reaches every unit pin at the edge, and skew between units is covered only by the 0.5 ns wire allowance on setup. The models of `write_timing_model` carry one delay per arc, so the check applies the earliest delay of each output, measured beside the model, for hold. |
| `make gls` runs the top-level tests in two-state Verilator on a copy of the cell models, in which the flop and latch primitives are replaced by the modules of `dv/gls/ihp_state_models.sv` and the delayed `$setuphold` nets by the pins. | Verilator 5.052 turns a sequential primitive into blocking assignments, so flops on one clock raced and the free-list fill never finished on the PDK's own models. Icarus cannot compile the top-level testbench (it stops at the named struct default of `tev_pkg`), so only the reset test runs on the PDK's models as they are. `gls_cells` runs the same checks on the cells in both simulators. |
| The top-level model bounds page returns, slot acknowledges and the end of a link or builder reset by windows, and checks `busy` and the dead-time counters against both ends. | The specification fixes these times only as bounds (Return timing, Link reset, Builder reset). The bounds are choices of the specification that held in every run, not measured maxima. |
| The models of the unit testbenches were written together with the RTL of their units. | The top-level reference model is the independent check. |

`dv/known_issues.list` is empty, since no test fails. A listed test that passes fails
the run, so the list stays current.
