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

The mutant table ``mut/mutants.tsv`` holds 30 deliberate one-line test bugs. The
lines were drawn with ``shuf`` by ``mut/draw.sh`` across the units, and each fault was
picked from the fixed operator list in ``mut/operators.py``. ``mut/run.sh`` applies
each one to a copy of the repository and runs the test named in its row there. A
build error or a wall-clock time-out is reported as an error and never counts as a
kill. A survivor whose row is marked equivalent passes only if ``mut/equiv.sh``
completes a Yosys equivalence proof (``equiv_simple`` and ``equiv_induct``) of the
mutated unit against the original. At most two rows may be waived, each with its
reason in the table. ``make mutants-ci`` runs the rows of the units listed in
``mut/ci_units.txt``, and ``.ci/run`` calls it.
