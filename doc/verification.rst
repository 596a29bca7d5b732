Verification
============

The block is verified at two levels. Each hard unit has its own self-checking
testbench with a model inside it, and the top level has a transaction-level reference
model written from the interface specification alone. Every test runs in Verilator
with assertions on, from a random initial state on a fixed seed, under a cycle
watchdog. ``make test`` runs all of them through ``dv/run.sh``, which prints one line
per test and closes with ``N passed, N failed``.

Test areas
----------

.. list-table::
   :header-rows: 1

   * - area
     - device under test
     - expected values from
   * - ``dv/common``
     - FIFO, round-robin arbiter, RAM model, CRC package
     - queue models and CRC vectors computed with zlib
   * - ``dv/link_rx``
     - ``tev_link_rx``
     - a section model of the link rules, page allocator, memory and
       descriptor-store models with random backpressure
   * - ``dv/mem``
     - ``tev_mem_arb`` with ``tev_page_alloc``; ``tev_desc_store``
     - line scoreboard keyed by page and line, a page-ownership map, link write
       stages with a line FIFO that fails on overflow
   * - ``dv/ctrl``
     - ``tev_ctrl``
     - a cycle model of the trigger checker, slots and busy, compared every cycle,
       and hand-written report and command lists
   * - ``dv/builder``
     - ``tev_builder`` with ``tev_rdo``
     - a fragment model built from the test's event set, with its own CRC-32
   * - ``dv/regs``
     - ``tev_regs``
     - the register table of the specification typed into the testbench
   * - ``dv/top``
     - ``tev_top``
     - the reference model ``tev_ref_model`` and a scoreboard

The unit models of ``dv/link_rx``, ``dv/mem``, ``dv/ctrl``, ``dv/builder`` and
``dv/regs`` were written by the designers of those units, from the specification.
They are therefore not independent of the RTL, and the top-level model is the
independent check.

Top-level reference model
-------------------------

``tev_ref_model`` sees only the inputs of the block (links, trigger, completed APB
writes, ``rdo_ready`` and ``pause``) and never reads a value from the design. It
predicts:

* every word of every fragment, with lengths, flags, section CRCs, trigger status,
  trailer and fragment CRC;
* ``VIOL_COUNT`` per code, ``LINK_ERR`` per link and kind, ``EVENTS_DISCARDED`` and
  the ``VIOLATION``, ``LINK_ERROR`` and ``HALT`` bits of ``IRQ_STATUS``;
* ``SLOTS`` and ``PAGES`` at idle, with 488 free pages after every fill;
* ``PSLVERR`` of every access, from the register table, the lock rule and the
  recovery rule;
* the decision on every L0 and its trigger status bits.

Trigger messages act in the cycle after they are presented. An L0 is taken against
the counts after the cycle in which it is presented, ``busy`` follows from those
counts less the L0, and the L0 is judged against ``busy`` and its age as they were in
the cycle of presentation. Where ``busy`` comes from trigger messages, as in
``top_r12_reaction``, the model is exact to the cycle.

The model follows these decisions of the specification exactly, with no range:

* every non-IDLE word that a link discards outside a recognised section is a stray
  word, also after a deadline and during or after a link reset;
* a rejected section cut by a HEADER gets NO_END;
* a data word in the cycle in which a link sees its deadline is not stored, the
  section closes with TIMEOUT and the word is stray, while a HEADER or the second END
  in that cycle wins over the deadline;
* the previous L0 for EVT_SEQUENCE is the last L0 that passed the BAD_TYPE and
  CLUSTER checks, taken or refused.

The model also keeps a header that is under way when a deadline passes, because that
header belongs to a later event. The specification does not state this case yet.

What the model does not predict:

* Builder timing. An idealized builder sends one word a cycle while ``rdo_ready`` is
  high, 12 cycles after its event is complete, and walks a discard in 3 cycles a
  page. Page frees and slot releases are therefore only approximately timed, and so
  is ``busy`` after them. An L0 whose decision could change within 64 cycles of such
  a free, or whose L0_BUSY report could change because it meets such a ``busy`` edge,
  is counted as undecidable and fails the test. ``L0_WHILE_BUSY`` is checked exactly
  except for L0s within eight cycles of such an edge.
* The fill time. The model starts when the testbench reads ``STATUS.FILL_DONE``.
* The length of a builder reset or link reset, which tests wait out.
* ``DT_TOTAL``, which is compared with the ``busy`` cycles counted at the port
  (within four cycles), and ``EVENTS_READ`` after a builder reset, where an aborted
  event may or may not count.
* Page numbers and banks, which are not visible at the ports. The RTL assertions on
  line FIFO overflow and page ownership cover them in every top-level test.

Top-level tests
---------------

Every test compares each fragment with the model and ends with every counter
against it.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
   * - ``top_smoke``, ``top_model_check``
     - one link, then twelve links of edge lengths; two fragments computed by hand
   * - ``top_random_mix_*``, ``top_random_errors_*``, ``top_rand_init``
     - random traffic with backpressure and pauses, link and trigger errors, random
       initial state
   * - ``top_corner_*``
     - the corner cases of the requirements
   * - ``top_r1_page_drain``, ``top_r2_one_line``, ``top_r4_builder_reset``,
       ``top_r6_dead_link``, ``top_r7_page_cross``
     - the cases of the design review
   * - ``top_r10_empty_sections``
     - eight events of empty sections back to back on all twelve links, three rounds
   * - ``top_r10_dead_links``
     - eleven dead links beside one healthy link under random traffic
   * - ``top_r12_reaction``
     - L0s one cycle either side of the reaction-time edge and of ``busy`` falling,
       with the reports and ``L0_WHILE_BUSY`` computed by hand
   * - ``top_link_dataless_header``
     - 4 to 6 events outside the mask of a link, or 4 to 8 overdue events, then its
       next header 0 to 8 idle cycles after the last close, every combination
   * - ``top_link_ahead_masked``
     - an ahead-by-one header of an event outside the link mask, before and after the
       expected section
   * - ``top_residue_worst``
     - every free page drained with whole-page sections and returned by the readout,
       then one-line sections at full rate on all twelve links
   * - ``top_reset_traffic``, ``top_reset_low_at_start``, ``top_link_reset``
     - reset in mid-traffic and from time zero, a link reset with a section open
   * - ``top_trig_errors``, ``top_link_errors``, ``top_regs``
     - every violation code, every link error, the register table
   * - ``top_target_*``
     - the dead-time, readout-utilization and page-efficiency targets
   * - ``top_run_clear_*``, ``top_builder_reset_*``, ``top_link_reset_*``,
       ``top_recovery_refused``
     - recovery requests alone, together, under traffic and with the stream held
   * - ``top_inject_*``, ``top_log_*``, ``top_snapshot``
     - the pattern injector, the trigger log and the FSM snapshots

What was run
------------

The whole top-level suite was run with ``dv/run.sh -k '^top_'`` (51 tests). 49
passed and two failed, and both failures stand in ``dv/known_issues.list``:

.. list-table::
   :header-rows: 1

   * - test
     - seen
   * - ``top_link_ahead_masked``
     - the header of an event outside the link mask is taken as ahead-by-one, so the
       expected section closes as MISSING
   * - ``top_r12_reaction``
     - ``busy`` falls in the third cycle after an L1 reject that frees a slot, one
       cycle later than the registered trigger port implies, so an L0 in the second
       cycle is reported as L0_BUSY

The targets measured in that run:

.. list-table::
   :header-rows: 1

   * - target
     - measured
     - required
   * - dead time at workload 0.8
     - 3.49 % (model 3.46 %, two independent stages 2.18 %)
     - below 10 %, within one point of the model
   * - readout utilization
     - 99.97 %
     - at least 99 %
   * - page efficiency
     - 89.98 %
     - at least 88 %

The unit areas, the mutants, the formal proofs and coverage were not part of this
run.

Bus-functional models
---------------------

The top-level testbench drives the block through these models:

* a link driver per link with configurable section sizes, idle gaps, code errors,
  lost END pairs, wrong headers, stray headers, slips and a dead link;
* a trigger generator with Poisson L0s on bunch strobes, L1 and L2 accept ratios and
  latencies, protocol errors on demand, and a loop that stops L0s once it has seen
  ``busy`` for the reaction time;
* a DAQ sink with random backpressure and pauses of several event times;
* an APB master that checks ``PSLVERR``.

Protocol models
---------------

``make model`` runs two Murphi models with rumur (outside CI). ``model/slots.m``
covers the trigger messages and the slot lifecycle at two slots and two links, and
``model/pages.m`` covers page ownership through the allocator, the spares, the next
table and the builder at eight pages and two links. Each file lists what it leaves
out and what its writer had to decide. The page model found that charging a claim
when a section starts to fill a page lets the reserve go negative, and the
specification charges it at the refill grant.

Mutants
-------

The mutant table ``mut/mutants.tsv`` holds deliberate one-line test bugs: the first
draw of 30 across the units, less the rows whose lines were later rewritten (M008,
M009, M022, M027), and seven rows drawn later for the recovery controller, the
injector lane and the trigger log (M032 to M038), 33 rows in all. The lines were
drawn with ``shuf`` by ``mut/draw.sh``, and each fault was picked from the fixed
operator list in ``mut/operators.py``. A row whose line moved keeps its text and
follows it (M007 now stands at the same statement further down its file). ``mut/run.sh`` applies
each one to a copy of the repository and runs the test named in its row there. A
build error or a wall-clock time-out is reported as an error and never counts as a
kill. A survivor whose row is marked equivalent passes only if ``mut/equiv.sh``
completes a Yosys equivalence proof (``equiv_simple`` and ``equiv_induct``) of the
mutated unit against the original. At most two rows may be waived, each with its
reason in the table. ``make mutants-ci`` runs the rows of the units listed in
``mut/ci_units.txt``, and ``.ci/run`` calls it. The last CI run before this landing
gave 30 killed, one proved equivalent (M013) and two survivors, M011 and M020, the
two waived reset-value rows.

Coverage
--------

``make coverage`` runs ``dv/coverage.sh``. It copies ``rtl/``, ``dv/`` and
``formal/`` into ``$(BUILD)/coverage`` and runs every test of ``dv/*/tests.list``
there through ``dv/run.sh``, built with ``--coverage-line --coverage-user``. Each test
writes its own data file, and only the tests that pass contribute. The points are
merged over instances and testbenches before they are counted, so a line is covered
whichever unit or top-level test reached it.

We count as follows:

* A coverage point is a statement block, an ``if`` or ``else`` arm or a ``case`` item
  of procedural code in a module. Verilator places no point on continuous
  assignments, instance connections, the terms of an expression or anything in a
  package, so these are not measured.
* A line is covered when every point on it was hit at least once. A line holding an
  ``if`` whose ``else`` arm never ran is missed, so the figure covers lines and
  branches together.
* The total is taken over the files of ``rtl/tev.f`` less the exclusions.
  Testbenches and formal checkers are not counted.
* Cover points are the ``cover`` statements of the RTL and the testbenches.

The script fails when a test fails, when a measured file has no data and when an
exclusion matches no line or was hit. Its last line is
``COVERAGE lines=<pct>% target=90%`` followed by PASS or MISS, and PASS needs 90 % of
the lines and every cover point hit. ``dv/coverage.sh -r`` reports again from the data
of the last run, for example after an exclusion was changed.

Exclusions are kept in ``dv/coverage_waivers.txt``, one a line with its reason. An
entry names a whole file with ``*``, or a piece of source text in double quotes, and
then removes the points that start on every line containing it. We exclude only code
that cannot run in simulation:

.. list-table::
   :header-rows: 1

   * - excluded
     - reason
   * - ``tev_ram_sp``, ``tev_ram_1r1w``
     - behavioural SRAM models in simulation, macros in synthesis
   * - ``tev_pkg``, ``tev_crc_pkg``, ``tev_link_rx``
     - packages and a structural module, with no point to measure
   * - property declarations in ``tev_counters``
     - assertion code, instrumented as a block that never runs
   * - ``ctl_reset_value`` and ``locked_field_mask`` in ``tev_regs``
     - constant functions evaluated at elaboration
   * - ``default`` of the window state case in ``tev_regs``
     - an encoding that the state register never holds

The ``default`` items of the state cases in ``tev_link_parse`` and ``tev_mec`` are
not excluded, because they run before reset from the random initial state.

Results of the full run, with 175 passing tests (two failing tests and the three
known issues left out):

.. list-table::
   :header-rows: 1

   * - file
     - lines hit
     - lines
     - percent
   * - ``tev_link_parse``
     - 264
     - 295
     - 89.5
   * - ``tev_mem_arb``
     - 83
     - 86
     - 96.5
   * - ``tev_link_store``
     - 102
     - 105
     - 97.1
   * - ``tev_bld_pack``
     - 136
     - 139
     - 97.8
   * - ``tev_trig_rx``
     - 184
     - 188
     - 97.9
   * - ``tev_mec``
     - 212
     - 215
     - 98.6
   * - the other 18 files
     - 1237
     - 1237
     - 100
   * - total
     - 2218
     - 2265
     - 97.9

The lines missed in ``tev_link_parse`` and ``tev_link_store`` are the drop of a
rejected section that holds data, the header check abandoning a section, a section
reaching its cap while its header check waits, code errors in held words and
unexpected control words outside a section. In ``tev_trig_rx`` and ``tev_mec`` they
are the false arms of ``ranks_ok``, ``prefix_ok`` and ``decided_prefix_ok``, which
feed assertions and run only when one fails. They stay counted, because an exclusion
on their line would also remove the ``else`` arm that does run.

No ``cover`` statement is compiled into any simulation, so the cover-point figure is
0 of 0. The cover properties of ``formal/`` are checked by the ``cover`` tasks of
``make formal`` instead.
