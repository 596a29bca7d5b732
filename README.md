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
| `make budget` | the port delays of every laid-out unit from the timing of the `make synth` netlist, into `syn/port_budget.txt` (`syn/budget.sh`, outside CI) |
| `make pnr` | OpenROAD-flow-scripts layout of each unit of `tev_top` alone (`UNIT=` selects one or more) with `syn/pnr.mk` and `syn/constraint.sdc` to routing and the final reports, then `syn/pnr_report.sh`, one row per unit (outside CI, up to an hour a unit) |
| `make coverage` | every test of `make test` with line coverage and the cover points of the RTL and the testbenches |

`.ci/run` checks the tools of the machine image, installs the Debian packages it
needs when they are missing (ccache among them), and runs `make lint`,
`make coverage` (the test run), `make elab`, `make formal` and `make mutants-ci`. It
prints the wall and CPU time of each target. It needs Verilator 5.052, slang,
Verible, Yosys, SymbiYosys with yices and bitwuzla, eqy, and the IHP SG13G2 SRAM kit in
`$PDK_ROOT`. CI must stay under 100 core-minutes of CPU time (user plus system) and
120 minutes on a two-core machine.

We measured the targets of this revision one at a time in a fresh clone with an
empty HOME, with `/usr/bin/time` around each `make` target and three jobs
(`OMP_NUM_THREADS=3`, which sets what `nproc` reports). The 8-core build machine
was shared with other builds and layout runs, with a load average of 20 to 28, so
the wall times are long and only the CPU times compare. `make formal` was timed
task by task with the same `sby` commands. `make mutants-ci` was not run on this
revision, and its row is the `.ci/run` of the revision before the close-line fixes
on the same machine under a lighter load.

| target | wall time | CPU time | revision |
| --- | --- | --- | --- |
| `make lint` | 80 s | 0.3 core-minutes | this one |
| `make coverage` | 52 minutes | 57.9 core-minutes (236 tests) | this one |
| `make elab` | 75 s | 0.2 core-minutes | this one |
| `make formal` | 24 minutes | 5.5 core-minutes | this one |
| `make mutants-ci` | 19 minutes | 48.3 core-minutes (35 rows) | before the close-line fixes |

The unit testbenches compile their C++ at `-O0`, since most of their tests run for
milliseconds, and Verilator unrolls no loop past 8,000 statements. That keeps the
constant loops of the testbenches, whose bodies hold inlined tasks, from being
copied, while every loop of the RTL is unrolled as before. Built one at a time, the
coverage builds of the 19 unit testbenches took 9.5 core-minutes, against 18.3
core-minutes at `-O1` with the default unrolling, three at a time, in a coverage run
of the revision before (`tb_ctrl` fell from 3.9 to 1.0 core-minutes). The C++ of the
`tb_top` coverage build shrank from 112 MB to 85 MB. That build took 25.3
core-minutes before the change on the same machine, and it was not timed on its
own after it.

With the mutant figure of the earlier revision the sum is 112 core-minutes, so CI
is over its limit until `make mutants-ci` is measured again on this revision and
found below 36 core-minutes. The mutant builds use the same unrolling limit, but no
figure has been taken for them.

CI runs every fourth row of the mutant table and `make mutants` runs all of them.
The CI share takes the eqy proofs of its rows marked `equivalent (proved)` as given,
and `make mutants` runs every proof again. Mutant testbenches are built once on the
clean copy, and only the tests that killed a mutant are run there again.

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
  which every link loads its expected event and the one after it, an accept bus that
  carries each L1-accepted event in the cycle after its accept, and readout or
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

The figures are of this revision unless a row says otherwise.

| figure | target | measured | make target |
| --- | --- | --- | --- |
| readout utilization, back-to-back events, no backpressure | at least 99 % | 99.98 % | `make test` (`top_target_rdo_util`) |
| page efficiency, sections of 256 B to 2 KiB | at least 88 % | 89.46 % | `make test` (`top_target_page_eff`) |
| busy fraction, Poisson L0 at workload 0.8, 2,000 events | below 10 % | 6.08 % | `make test` (`top_target_dead_time`) |
| the same, reference model on the same trigger sequence | within 1 point of the measurement | 6.01 % (two independent stages: 3.51 %) | `make test` (`top_target_dead_time`) |
| standard-cell area against SRAM macro area | below 40 % | 38.2 % (1.787 mm2 of cells, 4.677 mm2 of macros, 17,680 flops) | `make synth` |
| worst setup slack before placement, slow corner (1.08 V, 125 C) | not negative | +1.226 ns, 0 failing endpoints | `make sta` |
| worst setup slack before placement, fast corner (1.32 V, -40 C) | not negative | +1.956 ns, 0 failing endpoints | `make sta` |
| worst hold slack before placement, slow / fast corner | not negative after layout | -0.759 ns / -0.370 ns, 1,267 / 1,162 failing endpoints, at SRAM inputs under an ideal clock | `make sta` |
| RTL lines hit over every passing test (a line counts when every branch on it is hit) | at least 90 % | 96.1 % (2,510 of 2,613) over the tests that passed in the `.ci/run` described under Build and test | `make coverage` |
| cover points of the test plan hit | all | 215 of 217 in that run. The two points not hit (`link_timeout_zero`, `overdue_beside_data`) are hit only by two tests that fail as known issues, and are now waived for that reason | `make coverage` |
| mutants killed or proved equivalent | all, at most two waived | CI share of this revision (35 rows): 29 killed, 2 proved equivalent in an earlier revision, 3 on lines that are gone, and M125 survived on a package function that nothing used any more, which was removed after the run. The table was not brought to the present RTL (Known issues) | `make mutants-ci` |
| proofs of ownership, order, the retire bound and the reserve | every task passes | every task passes (the bounded depths are in `doc/verification.rst`) | `make formal` |
| synthesized netlist from X in Icarus: every control output known after reset and after the fill | pass | pass | `make gls` |
| one top-level test on the synthesized netlist | pass | `top_smoke` and `top_reset_traffic` pass (Verilator, seed 1) | `make gls` |
| layout of each unit: every net routed, no router DRC violation, no negative slack at either corner | every unit | `tev_rdo` signs off; four units miss setup; six units not laid out on this RTL (see Layout) | `make pnr` |

The busy fraction rose from 3.53 % before the close line, because the claim of a link
grew to nine pages with its close line, the page reserve to 108 and the spares to four
a link. `make sta` now times the netlist against the port budget of
`syn/constraint.sdc` (Layout below), which is why its setup slack is lower than the
+2.78 ns of the previous revision. It runs after a net repair for slew, capacitance and
fanout with wire-load estimates, without placement, and without recovery and removal
checks, because reset nets are buffered only in placement. `doc/design.rst` gives the
area per unit against its budget (Area budget). `make synth` ran on this revision. `make sta` and `make gls`
ran on the netlist of the revision before the gated FIFO was folded into `tev_fifo`,
which synthesizes to the same cells.

`make formal` proves at small sizes that the allocator never grants a page that is
held and never loses one, with the free list in residue rings (k-induction), that
commands leave in L1A order (PDR), that a stored and decided head is freed within a
bound (PDR), and that available pages equal free pages less unused claims and never
go negative (k-induction on `tev_busy`; a bounded check on `tev_ctrl`). The depth of
each bounded proof is in `doc/verification.rst`. `make model` runs the two Murphi
models: no error (472,438 and 3,172 states), run on this revision; the page model keeps two spares a link at its small size, and the ownership protocol it checks does not depend on the number.

### Layout

The block has about 120,000 cells (`make synth`), more than a layout run routes in a few hours, and its one
whole-block run stopped in global routing on local congestion. It is therefore laid
out unit by unit, as the requirements allow past 40,000 cells: each unit of `tev_top`
with its own macros, from one config (`syn/pnr.mk`) and one SDC
(`syn/constraint.sdc`) that gives every port separate maximum and minimum delays
(`doc/design.rst`, Layout). The link receiver and the injector lane are laid out once
each. These runs used the RTL of the units as it is here, except where the row says
otherwise.

| unit | cells | die (um) | setup slow (worst / total / failing) | setup fast | hold slow / fast | DRC | state |
| --- | --- | --- | --- | --- | --- | --- | --- |
| `tev_rdo` | 1,692 | 258 x 258 | +0.210 / 0 / 0 | +1.562 / 0 / 0 | +0.242 / +0.067 | 0 | signed off (RTL before its FIFO became the gated form of `tev_fifo`, which synthesizes to the same cells) |
| `tev_page_alloc` | 3,608 | 800 x 520 | -4.015 / -103.8 / 27 | -3.116 / -82.2 / 27 | +0.270 / +0.064 | 0 | missed, two attempts |
| `tev_trig_log` | 3,875 | 900 x 380 | -4.618 / -131.0 / 33 | -2.948 / -6.9 / 9 | +0.279 / +0.068 | 0 | missed, one attempt |
| `tev_pattern_lane` | 1,166 | 360 x 300 | -5.334 / -135.5 / 35 | -3.640 / -63.8 / 19 | +0.222 / +0.077 | 0 | missed, one attempt (RTL before the copy bus) |
| `tev_recovery` | 155 | 150 x 150 | -3.524 / -61.3 / 21 | -2.915 / -56.2 / 21 | +0.227 / +0.096 | 0 | missed, two attempts |
| `tev_link_rx`, `tev_mem_arb`, `tev_desc_store`, `tev_builder`, `tev_ctrl`, `tev_regs` | | | | | | | not laid out on this RTL |

Every run routed every net with no DRC violation and met hold. Every setup miss is a
path from an input port to an output port, or from macro read data to an output port,
with no flop on it (for example `next_wr_valid` to `next_wr_ready` in the allocator,
the log macro's read data to `win_rsp`, the requests to the pulses of the recovery
controller). Under a budget that gives the other side of each port its share of the
period such a path cannot meet timing, so each needs a register stage or a shorter
handshake in the RTL. The figures come from `syn/pnr_report.sh` on the layouts of
`make pnr UNIT=<unit>`.

## Release

The identification registers read `TEVB` (ID, 0x5445_5642) and version 1.0 (VERSION,
0x0001_0000), as `doc/interface.rst` and `sw/tev_regs.h` give them. Release 1.0 is
not cut: the layout of the units does not sign off, and a data-loss hazard of the
expected-event copies is known.

| release condition | state |
| --- | --- |
| every feature of the requirements | built |
| no known data corruption or hang | not met: a link can give up a short section as stray while its copy of the expected event is late (Known issues) |
| lint, test, coverage, elab, formal and mutants in CI | not met: the `.ci/run` above failed `make coverage` on three top-level tests, since fixed or listed, and on two stale coverage waivers, since corrected, and its CPU time is over the limit (Known issues) |
| every mutant killed or proved equivalent, at most two waived | not shown for this revision: the table has not been brought to the present RTL (Known issues) |
| targets of the requirements | met: readout utilization, page efficiency, busy fraction and logic area |
| synthesized netlist: reset from X in Icarus and one top-level test | met (`make gls`) |
| `make pnr` of every unit from `syn/pnr.mk` and `syn/constraint.sdc`: every net routed, no router DRC violation, no negative setup or hold slack at the slow and fast corners | not met: one unit of eleven signs off (Layout) |

## Known issues

| issue | reason |
| --- | --- |
| The expected-event copy bus lets a link lack its copy of an event for up to 25 cycles after the event became its expected event or the one after it (`doc/interface.rst`, Header check). A link that sends short sections back to back while other links ask for other events can then give up a section of five or more payload words as stray. | The bus carries one event a cycle and serves links at different queue positions in turn. No test has shown the loss, but the bound does not exclude it. The copy requests after a close need a priority that bounds the wait below the three cycles before the next header check, or the copy must come with the close. |
| The reference model assumes that every copy of an expected event is present when a header is checked. | The specification allows the copy to be up to 25 cycles late, so a test whose headers meet that window could see the design give up a header that the model matches. The top-level tests pass with the design as it is. A model that fails every test whose headers fall inside the window would leave ten top-level tests undecided. |
| `top_link_timeout_zero` fails (listed in `dv/known_issues.list`). | With `LINK_TIMEOUT` at 0 a header whose bunch word comes in the cycle after the L1A opens the section, which closes with TIMEOUT, where the specification's example makes the header stray. Main's RTL before this revision did the same. |
| `top_random_errors_2` fails (listed). | After an L1 timeout with every other slot held, `busy` stays high two cycles past the cycle in which the specification frees the slot (its log entry), and the model frees that slot when the timeout is found instead. Both differ from the specification. |
| `top_link_dead_overdue` fails (listed). | Each round of overdue events starts before the slots of the round before have come back, so the model cannot decide three L0s near the resource edge. The stimulus needs a wait before each round. |
| The model judges a locked register write against `CTRL.RUN_EN` and `STATUS.RUN_IDLE` at the time of the write, while the specification (Register access) judges it in the setup phase with `CTRL.RUN_EN` of that cycle and the one before. | No top-level test writes a locked register in the cycle after the run is stopped, where the two differ. `regs_lock_edge` tests the rule in the register file's own testbench. |
| The mutant table has rows whose recorded line or text no longer matches the RTL, in the units rewritten in this revision, and the eqy wrappers of M077, M097 and M123 in `mut/eqy/` were written for the interfaces before the close line. | `mut/run.sh` reports a row whose text is gone as GONE without failing, and `make mutants-ci` takes the proofs as given. `make mutants`, which proves them again, fails on those wrappers until they are rewritten. The table was not re-anchored and extended over the present RTL in this revision. |
| The units but `tev_rdo` miss setup in their own layout, and six units were not laid out on this RTL. | Each miss is a path from an input port to an output port, or from macro read data to an output port, with no flop (Layout). Each needs a register stage or a shorter handshake in the RTL. |
| `make gls` runs the top-level tests in two-state Verilator on a copy of the cell models, in which the flop and latch primitives are replaced by the modules of `dv/gls/ihp_state_models.sv` and the delayed `$setuphold` nets by the pins. | Verilator 5.052 turns a sequential primitive into blocking assignments, so flops on one clock raced and the free-list fill never finished on the PDK's own models. Icarus cannot compile the top-level testbench (it stops at the named struct default of `tev_pkg`), so only the reset test runs on the PDK's models as they are. `gls_cells` runs the same checks on the cells in both simulators. |
| The top-level model bounds page returns, slot acknowledges and the end of a link or builder reset by windows, and checks `busy` and the dead-time counters against both ends. | The specification fixes these times only as bounds (Return timing, Link reset, Builder reset). The bounds are choices of the specification that held in every run, not measured maxima. |
| The unit testbenches use models written by the unit's own designer. | The top-level reference model is the independent check. |
| `builder_run_clear` fails with "event 0 taken twice" when run with `+SEED=6` (the listed seed passes). | Found by a probe with another seed on the RTL before this revision and not analysed. |
| `.ci/run` took 120.6 core-minutes of CPU time against a limit of 100 (table under Build and test), and it has not run to the end on this exact revision. | `make coverage` took 67.5 core-minutes, of which the coverage build of `tb_top` is about 22 and the 81 top-level tests under coverage most of the rest. The machine was loaded during part of the run. The last test and waiver fixes came after the run and were checked by running the changed tests alone. |

`dv/known_issues.list` holds the three failing top-level tests above. A listed test
that passes fails the run, so the list stays current.
