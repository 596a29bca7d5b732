Verification
============

The block is tested at two levels. Each hard unit has its own self-checking
testbench with a model inside it, and the top level has a transaction-level reference
model written from the interface specification alone. Every test runs in Verilator
with assertions on, from a random initial state on a fixed seed, under a cycle
watchdog. ``make test`` runs all of them through ``dv/run.sh``, which prints one line
per test and closes with ``N passed, N failed``.

``dv/run.sh`` starts the longest tests first, so that no core is left idle behind
one long run at the end: ``top_target_dead_time`` and ``top_target_page_eff``, then
every test without a time recorded in ``$BUILD_DIR/sim/durations``, then the others
by the time they took in their last run. ``dv/run.sh -n`` lists that order without
building or running anything. The report keeps the order of the test lists.

Test areas
----------

.. list-table::
   :header-rows: 1

   * - area
     - device under test
     - expected values from
   * - ``dv/common``
     - FIFO with plain and gated entries, round-robin arbiter, RAM model, CRC package
     - queue models and CRC vectors computed with zlib
   * - ``dv/link_rx``
     - ``tev_link_rx``
     - a section model of the link rules, page allocator, memory and
       descriptor-store models with random backpressure. The ``link_clock_gate``
       tests compare ``tev_clock_gate``, both forms of ``tev_gated_reg`` and
       the gated form of ``tev_fifo`` with an enable flop and a queue model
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
     - a fragment model built from the test's event set, with its own CRC-32. The
       ``builder_min_*`` tests run it with a one-word readout FIFO and a read-data
       FIFO of one burst
   * - ``dv/regs``
     - ``tev_regs``
     - the register table of the specification typed into the testbench
   * - ``dv/recovery``
     - ``tev_recovery`` with ``tev_regs`` and both reset synchronizers
     - a cycle model of the recovery requests, models of the core units' reset
       outputs and a pattern window responder
   * - ``dv/inject``
     - ``tev_pattern_inj``; one ``tev_pattern_lane`` in front of ``tev_link_rx``
     - a model of the played words from the pattern RAM, and the fault table of the
       specification at the receiver
   * - ``dv/log``
     - ``tev_trig_log``
     - a model of the write, queue and drop rules of the specification
   * - ``dv/top``
     - ``tev_top``
     - the reference model ``tev_ref_model`` and a scoreboard

The unit models of ``dv/link_rx``, ``dv/mem``, ``dv/ctrl``, ``dv/builder`` and
``dv/regs`` were written together with the RTL of those units, from the
specification. They are therefore not independent of the RTL, and the top-level
model is the independent check.

The unit testbenches share their plumbing from ``dv/common``: the clock
(``tev_tb_clock``), the APB master (``tev_tb_apb``), the report package
``tev_tb_report_pkg`` and the watchdog ``tev_tb_watchdog``. The package reads
``+TEST``, ``+TEST_NAME`` and ``+SEED``, seeds ``$urandom``, counts failures and
prints the last line, ``PASS <name>`` or ``FAIL <name>: <first reason>``. A failing
test also ends with a non-zero exit status. A bench calls ``fail`` to stop at the
first failure, or ``error`` to count it and carry on to its end-of-test checks. The
watchdog fails the test after a cycle limit chosen per bench, which
``+WATCHDOG=<cycles>`` overrides. The models and the checks stay in each bench.

Top-level reference model
-------------------------

``tev_ref_model`` sees the inputs of the block (links, trigger, APB, ``rdo_ready`` and
``pause``), and two outputs as time references: the transfers on the readout stream
and ``busy``. It never reads a register or an internal signal of the design. It
predicts:

* every word of every fragment, with lengths, flags, section CRCs, trigger status,
  trailer and fragment CRC;
* ``VIOL_COUNT`` per code, ``LINK_ERR`` per link and kind, ``EVENTS_READ``,
  ``EVENTS_DISCARDED``, ``L0_WHILE_BUSY``, ``RUN_CYCLES`` and the ``VIOLATION``,
  ``LINK_ERROR`` and ``HALT`` bits of ``IRQ_STATUS``;
* ``SLOTS`` and ``PAGES`` at idle, with 464 free pages after every fill;
* the pages of every section with its close line, ``ceil((n + 4) / 128)`` for ``n``
  payload words, and the claim of every event, ``ceil((LINK_CAP + 4) / 128)`` pages a
  link;
* ``PSLVERR`` of every access, from the register table, the lock rule and the
  recovery rule, and the wait states of every register access. The lock of a write
  is judged in its setup phase S from ``RUN_EN`` in S and S - 1 and from
  ``STATUS.RUN_IDLE`` in S, which shows the counts after S - 1. A write whose lock
  depends on return timing fails the test, so the testbench holds a locked write
  until the returns have passed their latest cycle;
* the decision on every L0 and its trigger status bits;
* ``busy`` in every cycle, and the dead-time counters by cause;
* the end of the free-list fill and of a run clear to the cycle, and the window in
  which a link or builder reset ends.

Busy bounds
~~~~~~~~~~~

Trigger messages, register writes, the fill and a run clear set ``busy`` to the cycle
(see Reserves and busy in the specification). The returns of the builder and the
claim returns of section closes are bounded by the table under Return timing. The
model keeps three sets of counts: nominal counts from an idealized builder, and two
bounds in which every return is made at its earliest and at its latest cycle. Each
return window opens and closes on events the model sees: a section close, an event
that becomes complete, the transfer of a given fragment word at the port, the
builder taking the command before it, and the end of a builder reset. From the two
bounds it computes ``busy_low`` and ``busy_high``, and in every cycle:

* the busy port must be high where ``busy_low`` is high and low where ``busy_high``
  is low, otherwise the test fails with the cycle, both sets of causes and the
  recovery request in progress;
* an L0 is decided against the latest returns, and if the earliest returns would
  decide it the other way the L0 is counted as undecidable and the test fails;
* a discard is taken at the latest in the latest of these cycles: 48 cycles after
  its event is complete, the cycle in which the command before it was taken, and the
  end of the last builder reset. Its pages and slot are back ``64 + 20 P`` cycles
  after that;
* each dead-time counter is read against the number of cycles in which its cause
  was high at the earliest and at the latest returns, as held in the first access
  cycle of the read;
* during the fill the page cause may take either value, because the available pages
  grow with the fill in steps the specification leaves open.

An L0 is judged for ``L0_WHILE_BUSY`` and L0_BUSY against the busy port and its own
busy age, as the specification defines them. Because the port is held to the bounds
in every cycle, the count and the reports are exact, with no range.

A link or builder reset ends in a window: not before A + 3 and not after its bound
(64 cycles for a link reset, ``200 + 20 P`` cycles after A + 2 for a builder reset).
A test that reads ``STATUS.RECOVERY_BUSY`` low or sees ``busy`` fall calls
``recovery_over()``, which checks that the end lies in the window and narrows it.
Every ``STATUS`` read during a request is checked against the window.

Other decisions
~~~~~~~~~~~~~~~

The model follows these decisions of the specification exactly, with no range:

* every non-IDLE word that a link discards outside a recognised section is a stray
  word, also after a deadline and during or after a link reset;
* a rejected section cut by a HEADER gets NO_END;
* a data word in the cycle in which a link sees its deadline is not stored, the
  section closes with TIMEOUT and the word is stray, while a HEADER or the second END
  in that cycle wins over the deadline;
* the previous L0 for EVT_SEQUENCE is the last L0 that passed the BAD_TYPE and
  CLUSTER checks, taken or refused;
* a fragment cut by a builder reset counts in ``EVENTS_READ``;
* a played section meets an L2 reject or its link deadline as a front end would, and
  the lane starts its next section only after its last word;
* a header that is under way when a deadline passes belongs to a later event and is
  kept;
* the age of an event counts the ``bc_strobe`` cycles from the cycle of its L0 up to
  the cycle before the one at hand, for the windows and for the timeouts alike;
* an event times out in the first cycle in which its age reaches the timeout, but
  not before the cycle in which its L0 or L1A is acted on, so a zero timeout is found
  in that cycle. The timeout waits for its log entry from two cycles later. Its
  violation is counted and can halt the run in the cycle of the entry, and its slot
  is free only after that cycle. The claim of an L1 timeout found in cycle f comes
  back after cycle f + 2, whenever it is entered;
* an L0 gets the lowest free slot, and the waiting timeouts are entered one in each
  cycle without a message entry, in rotation over the slots from the slot above that
  of the last timeout entry. The model resets the rotation to start at slot 0 on
  ``rst_n`` and in cycle A + 3 of a run clear, when the units are held in reset;
* a header whose check waits for the closes in front of its event holds the words
  after its second header word, and the check opens in the first cycle without such
  a close to come. A HEADER, a fifth payload word to be stored or an eighth word
  other than IDLE or HEADER gives the header up before that, and it is then stray
  with every word after it. A section whose END pair was held closes in the cycle of
  that check, and so does the MISSING close of a held header ahead by one;
* during a link reset no close is made after the RESET close. The deadline closes
  and the closes of events outside the mask resume, one a cycle, in the cycle after
  the reset ends in the model, which is where a test saw it end or its latest
  cycle.

Timeout entries
~~~~~~~~~~~~~~~

The waiting timeouts are entered in rotation over the slots (Log entries), and an L0
gets the lowest free slot (Event sequence). The model keeps the slot of every event
and of every waiting timeout, and the slot of the last timeout entry. In each cycle
without a message entry it enters the waiting timeout of the first slot above that
one. Every log row and the first-violation registers are checked against that
order, and ``check_ring`` also fails if a timeout waited through more than seven
other timeout entries. The slot and page counts, ``busy``, the halt and the
dead-time counters follow from the order exactly.

A slot is known exactly unless its L0 is taken while a lower slot is inside its
return window, where the builder may or may not have returned the slot of a readout
or discard (Return timing). The model then gives the event the lowest slot that is
surely free and keeps every slot the event may hold, and the slot of the last entry
can be in doubt in the same way. When these slots leave more than one waiting
timeout that the rotation could enter, the model enters the one that its own slots
give, and the order is open from that entry on. Until none of the timeouts that were
ready at an open entry waits any longer, every timeout entry is open, because the
design may have entered another of them and still holds the one the model entered.
Only open entries keep bounds in place of exact values:

* the free slots of the busy bounds are widened for every waiting timeout that could
  have been entered in place of an open entry, and the slots of all these timeouts
  count as in doubt for later L0s while the order is open;
* when their codes differ in ``HALT_MASK``, the halt cause is in the upper bound of
  ``busy`` once a waiting timeout that halts could have been entered in place of an
  open entry, and it is left out of the lower bound while every timeout entry since
  the model's halt could have been one that does not halt;
* when a log row or the first-violation registers show that the design entered
  another timeout that was ready at an open entry, the model follows that order. The
  log model keeps the last 65,536 cycles with the ring state before each. It moves
  the halt to the cycle of the design's order, sets the freeze of the entries after
  it again and replays the ring writes and drops from the first entry that changed.
  It then checks ``busy`` of the cycles in between against that halt and narrows
  ``DT_HALT`` and ``DT_TOTAL`` to it. It refuses to follow, and the test fails, if a
  halt clear or a counter clear falls between the two entries or the cycles are no
  longer kept.

A row that holds another timeout than the rotation gives fails the test wherever the
entry is not open. The directed timeout tests check that they made no open entry, and
``top_timeout_rotation_doubt`` makes one on purpose. It holds a fragment of 20
payload words on the stream with ``rdo_ready`` low, so that its slot 0 may be back at
any time, takes two L0s that may hold slot 0 or the next one up, and times both out
in one cycle by an L1 reject of a third event. Both of their entries are open, and
the test checks the rows, the first violation and the counters after the fragment.

The log time stamps are checked exactly against the model's count of the cycles with
``RUN_EN`` set before the cycle of the entry, counted from the first cycle after
reset or from cycle A + 6 of the last run clear (``top_log_run_clear``). The
specification fixes the cycle of every entry, and with the rotation that of every
timeout entry too, so the stamp has no range.

The log takes each entry in the cycle after it is made, and ``STATUS.HALTED`` and the
counter clear one cycle late as well (Trigger-message log, Writing). The log model
makes an entry, with its stamp and its freeze, in the cycle in which the design makes
it, and hands it to the write queue, the drops and the first violation in the next
cycle, after which it takes the counter clear that the main model gave in the cycle
before. ``STATUS.HALTED`` is taken from the halt cause of each cycle, so it stays high
through A + 1 of a halt clear with its access phase in A, as ``busy`` does, and the
entry made in A + 1 is the last one frozen out. ``LOG_ROW_LO`` reads take the RAM in
their A1, which is not delayed. The model records every APB transfer in its A1 with
the value it gives a read of the log window and of ``IRQ_STATUS.LOG_OVERFLOW``: a row
as the RAM holds it before A1, ``LOG_STATUS``, ``LOG_DROPS`` and the first-violation
registers as the log holds them in A2, when it answers, and ``IRQ_STATUS`` as held in
A1. With ``exact_reads`` set, as in the ``top_log_cycle_*`` tests, every such read is
compared with that value, not only once the traffic has stopped. These tests put a
message in every cycle around the edge under test (decisions for no event, kind 5
where the run is to halt) and the transfers at planned cycles, back to back where the
edge needs it, and check the model's own accounting at each edge against the text of
the specification:

* ``top_log_cycle_reads_1`` and ``_2`` read rows from six behind ``WRITE_PTR`` to two
  ahead of it, ``LOG_ROW_HI``, ``LOG_STATUS``, ``LOG_DROPS``, ``IRQ_STATUS`` and
  ``FV_EVT`` in chains of one to four, with gaps of zero to three cycles, while an entry
  arrives in every cycle, so each row read shows which entries were written before its
  cycle and which were dropped;
* ``top_log_cycle_halt`` reads ``LOG_STATUS.FROZEN`` with A1 one cycle before to three
  cycles after ``STATUS.HALTED`` rises, and four cycles before and two after (back to
  back, the closest the APB allows) the A1 of the halt clear, and checks that the two
  entries after the halting one are written and the next one frozen out, and that
  the entry made in A + 1 of the halt clear is frozen out and the next one written;
* ``top_log_cycle_clear`` gives ``CMD.COUNTER_CLEAR`` around single violations made in
  A to A + 3, patterns of violations and entries without violation from A - 1 on, a
  stream of frozen-out entries and single drops with the queue full in A - 4, A + 2
  (the entry that arrives with the clear) and A + 3, and reads the first-violation
  registers, ``LOG_DROPS``, ``LOG_STATUS.OVERFLOW`` and ``IRQ_STATUS.LOG_OVERFLOW``
  from A + 2 on;
* ``top_log_cycle_overflow`` reads ``LOG_STATUS`` and ``IRQ_STATUS`` four cycles after
  the ``LOG_ROW_LO`` read that drops an entry, the earliest a read can follow it,
  ``IRQ_STATUS`` just before the drop, and after a W1C of ``LOG_OVERFLOW`` back to back
  with a second drop.

The text leaves one point to the reading of the model: which cycle a read of a log
register shows. The log takes the access in A1 and answers in A2, and the model gives
the value of A2, so a read with A1 in cycle m sees an entry or a clear whose cycle at
the log is m, and ``LOG_STATUS.FROZEN`` shows the freeze of m + 1. That is the reading
under which a read back to back after a ``CMD.COUNTER_CLEAR`` write, with its A1 in
the cycle of the clear at the log, sees ``LOG_DROPS`` cleared, as Register access says
of every counter.

``top_timeout_same_cycle`` makes two pairs of timeouts fall in one cycle, with claims
and reserves set so that ``busy`` shows their order. The rotation enters the first
pair from slot 0, and in the second pair the older event in slot 0 ahead of the
younger one found with it, because the last entry was that of slot 1.

``top_timeout_halt_split_1`` and ``top_timeout_halt_split_2`` set ``HALT_MASK`` to
L1_TIMEOUT and to L2_TIMEOUT. In each of four rounds an L1-accepted event reaches its
L2 timeout in the cycle in which a younger event reaches its L1 timeout. In two rounds
L0s of one link in every other cycle put one message entry between the two timeout
entries, so the second timeout is frozen out when the halting one comes first, and
in the other two the entries are back to back. The younger event gets a lower slot
than the older one in every second round, by a spare event rejected before its L0.
The pair holds slots 0 and 1, and the last timeout entry before each round is that of
slot 1 (or none, after reset), so the rotation enters the event in slot 0 first. That
is the younger event in the rounds with the spare and the older one in the others.
Each round reads the first violation before the rows, then checks ``LOG_STATUS``,
``LOG_DROPS``, the rows, ``STATUS.HALTED`` and the counters, and ends with a halt
clear and a counter clear. The tests fail unless the halting timeout is entered first
in two of the four rounds. ``top_timeout_first_alternative`` runs two such rounds with
no halt, and the first violation is the L2 timeout in one and the L1 timeout in the
other.

``top_timeout_rotation`` and ``top_timeout_rotation_zero`` fill slots 0 to 7 with L0s
back to back that time out at L1, with ``L1_TIMEOUT`` at 2 bunches and ``L2_TIMEOUT``
at 6, and with both at 0. An L0 in every cycle without a message entry takes the slot
that was entered in that cycle, so every slot has a waiting timeout by its turn and
the lower slots time out back to back. The rotation enters them in the order 0 to 7
over and over, which the tests check in the model. After the first pass six orphan
decisions follow the L0 that takes slot 7, so that it starts to wait while slots 0
to 6 wait, and seven entries of lower slots are made before its own in the eighth
free cycle of its wait. A single event with an L1A in the next cycle comes first. With
``L1_TIMEOUT`` at 0 its timeout is found in the cycle in which the L0 is acted on, the
L1A is an orphan and the stamps of the three entries show that cycle, and otherwise
the event reaches its L2 timeout. A run clear between it and the stream sets the
rotation back to slot 0. Each test checks the log rows with their stamps, the first
violation, ``LOG_STATUS`` and every counter after both parts.

Scoreboard
~~~~~~~~~~

``tev_scoreboard`` compares every word of every fragment with the model's, so every
header field, length, flag, payload word, END word, CRC word and trailer word is
compared. Beside that it reads each complete fragment by its own header alone and
checks the layout of the specification: the constant and reserved fields, a length
within the cap for every link in the mask and zero for the others, each link's END
word after its payload, its CRC word recomputed over the payload sent and two END
words, the pad of an odd length, the word count and the fragment CRC. A fragment with
an abort trailer must be a prefix of the model's fragment followed by a correct
abort trailer with T1 zero. Only the fragment on the stream when a builder reset is
written, or one whose first word is presented by A + 2 of the reset, may end this way
(or one that ``pause`` holds back in those cycles), so an event whose readout had not
started must come whole. Its ``self_test`` task changes one bit of one word of a
model fragment at a time (bits 0, 15 and 31 of every word) and fails if either check
lets the change through. ``top_r22_scoreboard`` runs it on six fragments with empty,
odd, even and page-end lengths and links outside the mask, and then checks that the
number of lengths, END words and CRC words checked equals the sections sent.

What the model does not predict:

* The cycle of each page return and slot acknowledge, which it bounds as above.
* The words of a played section are exact, their cycle is not. Tests place link
  deadlines and L2 rejects of played sections in the middle of the IDLE gaps after
  payload words, so that a start a few cycles off changes no stored length.
* The slot of an L0 taken while a lower slot is inside its return window, and the
  order of timeout entries that depends on such a slot (see Timeout entries).
* Page numbers and banks, which are not visible at the ports. The RTL assertions on
  line FIFO overflow and page ownership cover them in every top-level test.
* A header ahead by one that the link may give up while its copy is still missing
  (Header check). Soon after the close that made its event the one after the
  expected event, the outcome is decided from the stray counter, as described under
  Top-level tests. A header ahead by one into an event that the link closes without a
  section can also be given up while the copy fetched for it is on its way, and so
  can a header ahead by one whose copy arrives in the cycle of its first waiting
  check or that comes right behind a stray header whose check fetched a copy.
  Outside the window of the first case the model does not predict these, and it
  closes the expected event MISSING.
* A section lost outside the conditions of the promise for short sections (Header
  check): a run of five events outside the mask behind a five-word section that the
  next HEADER follows at once, or a HEADER less than six cycles (sixteen with stray
  sections) after its L1A. The model keeps every such section, so a test that goes
  there relies on the copy bus being faster than its bound.

Top-level tests
---------------

Every test compares each fragment with the model, checks ``busy`` against the
model's bounds in every cycle and ends with every counter against it.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
   * - ``top_smoke``, ``top_model_check``
     - one link, then twelve links of edge lengths, and two fragments computed by hand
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
   * - ``top_r18_one_word_end``, ``top_r18_one_word_no_end``
     - eight sections of one payload word back to back on all twelve links in phase
       (cap 124, one page of claim a link), closed by the END pair or by the next
       HEADER, three rounds with one discard
   * - ``top_r19_reserve_edge``
     - at the default configuration, held events leave 204 to 227 available pages.
       Then three L0s ten bunches apart, the second inside the reaction time, with
       the decisions, ``L0_WHILE_BUSY`` and the reports computed by hand
   * - ``top_r21_long_sections``
     - sections of 1010 to 1024 words on every link, faster than the DAQ reads them,
       so the page cause rises and falls with the page returns of the readout
   * - ``top_r22_scoreboard``
     - the scoreboard's self test on six fragments, and the count of the fields it
       checked
   * - ``top_link_timeout_zero``
     - ``LINK_TIMEOUT`` at 0 over six events, each link sending its bunch word 20 to
       18 cycles before the L1A, 2 before to 3 after it, or 40 to 42 after it, so
       that every link has one in the L1A cycle and one in the cycle after it. The
       timing is measured at the ports, every event closes MISSING on every link, and
       every stray section counts LENGTH + 3 stray words, checked after each event
   * - ``top_link_double_advance``
     - a link closes its expected event MISSING with the header of the next one and
       then advances again at once, with 0 to 3 idle words between the sections, and
       a HEADER that closes one section NO_END and the next event MISSING
   * - ``top_link_dead_overdue``
     - two dead links close eight overdue events back to back, their L1As one bunch
       apart, while the other links close short sections in the same cycles
   * - ``top_copy_short_skew_*``
     - six links with sections of 1000 to 1024 words beside six with sections of 0 to 4
       payload words, every HEADER in the cycle after its L1A or right after the END pair
       before it, an L0 in every bunch that has room for it and its L1A in the next
       cycle, 200 events. No link may count a stray word. In these tests and in the
       burst and ahead-by-one tests below, an L0 is sent only with ``busy`` low and two
       slots and two claims free at the model's latest returns, so that the model
       decides it. Here it also waits while a link has more than two long sections
       queued, so that none meets its link deadline
   * - ``top_copy_short_burst_*``
     - sections of 0 to 4 payload words back to back on all twelve links, L1As in bursts
       of two to five in consecutive cycles, and the front ends of six links one to six
       steps late, a step of 8 cycles (about one section) or 60 cycles (several events)
       drawn for each burst, so that the links stand at different queue positions, 1000
       events. A burst also goes out early when two links are about to close a section
       with another one queued. No link may count a stray word
   * - ``top_copy_ahead_by_one_*``
     - the bursts above with four links, two on time and two late, that skip an event
       and send the next event's section at once, 600 events. Every skipped event
       closes MISSING on its link, and no link counts a stray word
   * - ``top_copy_ahead_window_*``, ``top_copy_ahead_count``
     - headers ahead by one inside and just outside the window that the specification
       leaves open (Header check), with the wait ended by a HEADER, an eighth counted
       word or a late END. The design's choice is read from the stray counter
   * - ``top_check_deadline_eighth``, ``top_check_give_up_eighth``,
       ``top_check_give_up_fifth``, ``top_check_end_pair_wait``
     - a header whose check waits while seven events close MISSING on their link
       deadlines, back to back or with one gap, a header checked in the first
       deadline cycle, an eighth word (an END, a dropped control word or a payload
       word past the cap) or a fifth payload word in the last cycles of the wait, a
       fifth payload word in the last counted cycle, which gives the header up, and a
       whole section held by the check
   * - ``top_check_link_reset_closes``
     - seven events that reach their link deadlines during a link reset, whose closes
       resume after it, and a header in the first cycle after the reset whose check
       waits for them and holds four words; the reset is measured in idle first
   * - ``top_check_ahead_link_reset``
     - every link skips an event and sends the header of the next one, and a link
       reset of all links has its access phase in each cycle from the HEADER to two
       cycles after the check, so that the header is dropped, or the check opens the
       section that the reset closes with RESET
   * - ``top_check_ahead_deadline``
     - two events with the same first deadline cycle, and a header ahead by one whose
       check comes one cycle before, in and after it
   * - ``top_check_ahead_stray_count``
     - the stray counter read back to back while a stray header with 62 words streams
       in, first with no event in flight and then ahead by one of an event outside the
       link mask, every read against the model's count as held in its first access
       cycle
   * - ``top_copy_masked_run``, ``top_copy_masked_random_*``
     - sections right behind a run of up to six events outside the link mask, which
       the link closes one a cycle, with the sections of all links back to back at
       their own phases and some links sending the sections outside their mask. The
       fixed case has seven events, LINK_EN ``0x1F0`` for the middle five, and links 9
       and 11 with their last section right behind their first. In the random rounds
       the section in front of a run has twelve payload words. The model must keep
       every section of the mask
   * - ``top_copy_prompt``, ``top_copy_prompt_random_*``
     - every section sent as soon as possible after the L1A of its own event, among
       the L0s and L1As of later events, eight events a round, runs of one to six
       events outside the mask, sections of five words (five to eight in the random
       rounds, with a gap of 0 to 3 cycles after the L1A). Links 0 to 5 of the fixed
       test send a stray section for every event outside their mask and must keep
       every section of their mask with no MISSING, NO_END or TIMEOUT close, and
       links 6 to 11 send nothing for such events and are compared with the model.
       The random rounds choose stray sections or nothing per link and round and must
       have HEADERs in the first cycle after their L1A and runs of five and six
   * - ``top_cut_first_word``, ``top_cut_last_word``
     - a builder reset in every cycle from six before to three after the first word of
       a fragment on an idle stream, and from five before to two after the last word of
       the first of three fragments read out back to back. Each pass starts from
       reset, and a pass without the reset gives the cycles. A fragment whose first
       word left by A + 1 with more words left than can be queued must be cut
   * - ``top_timeout_same_cycle``, ``top_log_run_clear``
     - two pairs of timeouts found in one cycle, with claims and reserves set so that
       ``busy`` shows their order, and log entries and their stamps across a run
       clear
   * - ``top_timeout_halt_split_1``, ``top_timeout_halt_split_2``,
       ``top_timeout_first_alternative``
     - an L2 timeout and an L1 timeout found in one cycle with ``HALT_MASK`` on the L1
       code, on the L2 code and on neither, the younger event in a higher and in a
       lower slot, so that the rotation enters each of them first in some rounds, and
       a message entry between the two timeout entries or none
   * - ``top_timeout_rotation``, ``top_timeout_rotation_zero``
     - all eight slots with waiting L1 timeouts and an L0 in every free cycle that
       takes the slot just entered, so the lower slots time out back to back while
       slot 7 waits, with ``L1_TIMEOUT`` at 2 bunches and ``L2_TIMEOUT`` at 6, and
       with both at 0. Slot 7 waits through seven entries of lower slots. A single
       event with an L1A in the next cycle comes first, and a run clear restarts the
       rotation
   * - ``top_timeout_rotation_doubt``
     - two L1 timeouts found in one cycle whose slots are in doubt behind a fragment
       held on the stream, so that their order is open
   * - ``top_reset_traffic``, ``top_reset_low_at_start``, ``top_link_reset``
     - reset in mid-traffic and from time zero, a link reset with a section open
   * - ``top_trig_errors``, ``top_link_errors``, ``top_regs``
     - every violation code, every link error, the register table, and a locked
       write whose setup phase follows the ``CTRL`` write that clears ``RUN_EN`` back
       to back
   * - ``top_target_*``
     - the dead-time, readout-utilization and page-efficiency targets
   * - ``top_run_clear_*``, ``top_builder_reset_*``, ``top_link_reset_*``,
       ``top_recovery_refused``
     - recovery requests alone, together, under traffic and with the stream held
   * - ``top_inject_*``, ``top_log_*``, ``top_snapshot``
     - the pattern injector, the trigger log and the FSM snapshots, with the builder
       fields of a fragment held on the stream
   * - ``top_log_cycle_*``
     - the cycle in which the log takes an entry, ``STATUS.HALTED`` and the counter
       clear: row reads and drops with an entry in every cycle, ``LOG_STATUS.FROZEN`` at
       both ends of the freeze, a counter clear in the cycle of an entry and around it,
       and the status registers read as early as the APB allows after an overflow
   * - ``top_busy_registers``
     - every busy cause set and cleared by a register write (``CTRL``, ``RESERVE``,
       ``LINK_EN``, a halt and its clear), and the dead-time counters read right after
       a counter clear and later
   * - ``top_reset_first_access``
     - an APB read whose first access cycle is the first cycle after reset
   * - ``top_run_clear_pattern_wait``
     - a pattern-window read held by a run clear, against the longest wait of the
       specification, and the pattern RAM kept through the run clear
   * - ``top_inject_reject_deadline``
     - played sections met by an L2 reject and by their link deadline
   * - ``top_cov_close_bound``
     - every link closing at once, eight events back to back, with closes with and
       without data interleaved, one-word sections closed by the next HEADER every
       four cycles, a round of twelve dead links, while the builder reads
       descriptors for readouts and discard walks
   * - ``top_cov_link_events``
     - every link event on every link, truncation at the 2 KiB and 4 KiB caps, chains
       of 1 to 16 pages
   * - ``top_cov_recovery_edges``
     - link reset, builder reset and run clear in idle, and each request in the cycle
       D in which another one is done (refused) and in D + 1 (taken)
   * - ``top_probe_*``
     - exact-cycle edges: an L0, a link word, an APB access and a readout transfer in
       the last cycle of each reset and the first cycle after it, an L1 reject whose
       slot the next L0 takes, L2 accepts one cycle apart, an L2 reject meeting twelve
       links in planned phases of their sections, a pause that fills all eight slots,
       and words around the first cycle of a link deadline
   * - ``top_limit_*``
     - the event-time registers against the bounds of their definition and at their
       stop at 0xFFFF, ``VIOL_COUNT`` and stray-word counts past 0xFFFF, and the
       code-error count at its stop
   * - ``top_count_clear_edges``
     - counter clears at exact cycles: stray and code-error words around the access
       phase A1 of a ``CMD.COUNTER_CLEAR``, an out-of-sequence L0 in A1 and in
       A1 + 1, and stray words around the end D of a run clear

The timing and the points settled in the specification are tested here:

.. list-table::
   :header-rows: 1

   * - point
     - tests
   * - ``busy`` against its bounds
     - every test, in every cycle. Register writes in ``top_busy_registers``, trigger
       edges in ``top_r12_reaction`` and ``top_corner_reserve_exact``, the builder
       windows under traffic in ``top_random_*``, ``top_corner_daq_pause`` and
       ``top_target_*``
   * - dead-time counters against the model
     - every test through ``check_counters``, and ``top_busy_registers`` right after
       a counter clear
   * - end of the fill
     - ``top_reset_traffic`` (``RUN_EN`` written during the fill, so ``busy`` falls
       in the cycle the fill ends) and every ``STATUS`` poll at the start of a test
   * - run clear D and the pattern window wait
     - ``top_run_clear_*``, ``top_run_clear_pattern_wait``
   * - link and builder reset windows
     - ``top_link_reset_*``, ``top_builder_reset_*``, ``top_r4_builder_reset``,
       ``top_recovery_refused``
   * - a cut fragment in ``EVENTS_READ``
     - ``top_builder_reset_alone``, ``top_builder_reset_daq_stuck``,
       ``top_r4_builder_reset``
   * - builder snapshot fields with a fragment held
     - ``top_snapshot``
   * - an access whose setup phase falls in reset
     - ``top_reset_first_access``
   * - the write lock in the first cycle after ``RUN_EN`` falls
     - ``top_regs``
   * - the close line
     - the pages of every section, and the page-return bound with the CRC word after
       its section, in every test through the model. Sections that end exactly at a
       page end in ``top_corner_reserve_exact`` and ``top_r19_reserve_edge``, and
       just past it in ``top_r7_page_cross``
   * - ``LINK_TIMEOUT`` at 0
     - ``top_link_timeout_zero``
   * - ``L1_TIMEOUT`` and ``L2_TIMEOUT`` at 0
     - ``top_timeout_rotation_zero``
   * - a timeout that waits through seven other timeout entries
     - ``top_timeout_rotation``, ``top_timeout_rotation_zero``

Open cases and copy timing
~~~~~~~~~~~~~~~~~~~~~~~~~~

The specification (Header check) leaves two cases of the header check open. In the
first, a header ahead by one whose HEADER comes within three cycles of the close
that made its event the next one, and whose wait ends before the ninth cycle after
it, can be given up as stray. The second, a header ahead by one into an event that
the link closes without a section, given up before the copy fetched for it arrives,
is not modelled (see Scoreboard). The reference model takes a header of the first
case as matched for the time being and keeps enough of the link's state to undo it.
Once the link is quiet, the test reads the link's stray counter, and if it shows the
header given up, the model undoes what the match did (closes, stored words, page
claims, counts and queue) and replays the later words with the header given up. A
count that fits neither outcome fails the test. The undo is refused, and the test
fails, if an event it would touch has already been read out or more than 64 words
have passed, so the tests that open this case hold their L2 accepts until the
counter is read. Each close carries the close cycle that the specification lists for
its kind, and the waiting check counts its words as the specification does, END
words included.
``top_copy_ahead_window_1`` and ``_2`` send 24 such headers each, with links at five
queue positions closing in one cycle, and a few just outside the window (cover
points ``ahead_by_one_open``, ``ahead_by_one_header_after_window``,
``ahead_by_one_end_after_window`` and ``ahead_by_one_given_up``). The design gave up
one and two of them and matched the others. ``top_copy_ahead_count`` ends the wait
with an eighth counted word inside the window and with a late END behind dropped
control words.

The model then learned the header check that waits for the closes in front of its
event, with its word limits, and the closes held by a link reset (Other decisions).
The four ``top_check_*`` tests place every word with the link driver to the cycle and
check in the model that the closes in front came in the planned cycles. They and 37
other top-level tests whose model paths changed (the header check, deadlines, link
resets and the ahead-by-one cases, with ``top_smoke``, ``top_random_mix_1``,
``top_random_errors_*``, ``top_timeout_same_cycle`` and ``top_trig_errors``) were run
from one build with ``dv/run.sh -j 2``. All of them passed except three of the new
tests. The specification had left open which word and which deadlines a check is
paired with, and the model paired the check made in cycle *t* with the word and the
deadlines of *t*. The specification now pairs it with the word presented in *t - 1*
and the deadlines seen then (Header check), as the design does, and the model
follows. A word therefore counts toward the limits only if the check of the next
cycle still waits. With d the first deadline cycle of the link's expected event, the
three tests now check these cases:

* A header whose second header word comes in d - 1 or d - 2 is compared with the
  expected event before its deadline, so it is stray at once and counted with its
  words (``top_check_deadline_eighth``).
* When the closes in front leave one gap (the last close in d + 8, the check opening
  in d + 9), a second END, an eighth payload word past the cap or a fifth payload
  word in d + 8 goes to the section. The header is not given up, and the section
  opens with its four words and UNEXP_CTRL, TRUNCATED at two words or with five
  words (``top_check_deadline_eighth``, ``top_check_give_up_eighth``). The check in
  d + 2, in the gap, still waits. The close in d + 1 shifts the link's entries, and
  the link takes event 2, now the event after the expected one, into its second
  entry in that cycle and asks for its copy from d + 2, so the word of d + 1 is not
  checked with it. The model keeps a waiting check for exactly one cycle after such
  a close, when the header does not match the new expected event, and takes the
  copy as there in the next cycle. In these rounds the check waits from d + 3 on
  for the closes in front anyway, so the copy's real arrival does not change the
  outcome.
* A header in D, the first cycle after a link reset during which seven events
  reached their deadlines, waits from D + 3 to D + 7 while the closes held by the
  reset are made in D + 1 to D + 7. A fifth payload word in D + 7 is stored with the
  others (``top_check_link_reset_closes``). The cycle D is measured on a reset in
  idle and confirmed by a ``STATUS`` read in D.

Under this rule the seven closes in front leave at most seven counted words, so
none of these rounds gives a header up. ``top_check_give_up_fifth`` was added for
that path. Its fifth payload word comes in the last cycle that counts (d + 6 with
the check opening in d + 8, d + 7 with it opening in d + 9), so the header is given
up and its event closes MISSING. Every round also checks the close cycles in front,
the outcome of the check in the model and ``LINK_ERR`` against the model's stray
count.

A whole section held by a waiting check, with its END pair, was matched and closed
as specified (``top_check_end_pair_wait``). The ports do not show its close cycle,
so the test checks the model's and holds the design to it only through ``busy`` and
the slot of a rejected event.

The other ``top_copy_*`` tests put header checks close to the close or L1A that made
their copy necessary, on purpose, outside the open case, so a late copy that
costs a link its section fails them with a stray count and a fragment the model does
not match. The copy bus cannot be seen at the ports, so the cover group ``cg_copy``
in ``tev_cov`` samples the timing instead.
It counts header checks within four cycles after the link's expected event changed,
by an L1A or by the link's own close, and among the checks after a close those with
another link moved to another event in the last eight cycles, those with four such
links, those with two L1As or more since the close, and ahead-by-one headers. A hit
shows that the window was reached, not that a copy was late.

On the revision that added them, the six burst, skew and ahead-by-one tests and
``top_smoke`` were run from one build with ``dv/run.sh -k '^top_copy_|^top_smoke$'``,
and all seven passed, so none of them has shown the loss. From the same build, the
burst and ahead-by-one tests also passed on seeds 3 to 12, and with 5,000 and 3,000
events on two more seeds each, run by hand and not in the test list.

The random top-level tests were also run on seeds that CI does not use, one run at a
time with the plusargs of ``dv/run.sh``: ``top_random_mix`` and
``top_random_errors`` on seeds 101 to 120, and ``top_rand_init`` (with the Verilator
seed equal to the test seed), ``top_inject_mixed``, ``top_run_clear_traffic``,
``top_copy_short_burst``, ``top_copy_short_skew`` and ``top_copy_ahead_by_one`` on
seeds 101 to 112 and 115 to 120. Seeds 115 to 120 ran from the build with the fix
below. Of these 148 runs, 147 passed. On seed 102,
``top_run_clear_traffic`` expected two orphans after its run clear and found four.
An L0 of its second run came inside the reaction time of the trigger model, was
refused with L0_NO_RES, and its L1A and L2A were orphans. The design counted the
same as the model for every code. The test now counts the orphans of its late
messages before the second run, and seed 102 is in the test list as
``top_run_clear_traffic_s102``. It passed from a new build together with
``top_smoke``, ``top_random_mix_1``, ``top_random_errors_1``, ``top_trig_errors``,
``top_timeout_same_cycle`` and both other seeds of ``top_run_clear_traffic``.

What was run
------------

The last complete run is that of ``.ci/run`` on a fresh clone of the revision before
the rotation of the timeout entries (see below). Its times are in the README (Build
and test). ``make coverage`` ran all 266 tests of ``dv/*/tests.list``, 101 of them
top-level, and every test passed, so ``dv/known_issues.list`` was empty. The run hit 97.0 % of the measured RTL lines
(2,577 of 2,657) and all 228 cover points, none of them waived. ``make formal``
passed every task it runs, and ``make mutants-ci`` killed 35 of its 36 rows and
reported the waived row M078 as not run.

The three target tests fail when their target is missed, so the run shows every
target met. The busy fraction and the readout utilization below, which the README
gives, were measured on this revision by the three target tests alone
(``dv/run.sh -k '^top_target_'``), and they equal those of the close-line revision
before the accept bus. The page efficiency was measured by ``top_target_page_eff``
alone, as described after the table.

.. list-table::
   :header-rows: 1

   * - target
     - measured
     - required
   * - busy fraction at workload 0.8
     - 6.08 % (model 6.01 %, two independent stages 3.51 %)
     - below 10 %, within one point of the model
   * - readout utilization
     - 99.98 %
     - at least 99 %
   * - page efficiency
     - 89.41 %
     - at least 88 %

The page efficiency is the payload of the stored sections over the pages that the
allocator grants while the traffic of the dead-time size mix runs (145 events at
workload 0.8). A section takes its pages from its link's spares, and each one is
replaced by a grant, so from idle to idle the grants are the pages of the sections,
close lines included. Spare and free pages do not count, and every section counts
once, so the figure is not a time average. The test counts the grants and the frees
at the ports of ``tev_page_alloc`` (the gate-level build leaves this out). It
requires ``PAGES`` to read 464 free pages after the drain, the frees to equal the
grants, and the grants to equal ``ceil((n + 4) / 128)`` summed over the lengths in
the fragment headers. It then stores three events of the same mix one at a time and
checks, before their L2 accept, that ``PAGES`` shows exactly the pages that the
formula gives for their sections.

The busy fraction was 3.53 % before the close line. It rose because the claim and
the reserve grew to 108 pages and the spares to four a link.

The rotation of the timeout entries was added to the specification together with
the lowest free slot of an L0 and the cycle in which a zero timeout is found, while
the design still entered the lowest waiting slot first. On that revision of the
design the model with the rotation and the tests named in the run were run with
``dv/run.sh -k 'top_timeout|top_log|top_smoke|top_model_check|^top_trig_errors$|^top_random_errors_1$' -j 3``
and ``top_run_clear_traffic`` from the same build. Every test passed except
``top_timeout_rotation`` and ``top_timeout_rotation_zero``, which are listed in
``dv/known_issues.list``. In both, the design enters slot 0 again while the rotation
gives slot 2 or 3, so slot 7 is never reached while the lower slots keep timing out.
The single event before the stream showed that the design finds a zero timeout in
the cycle in which the L0 is acted on, as specified, and enters it two cycles later.
``top_timeout_rotation_doubt`` passed from a later build with the rotation tests, and
from that build ``top_random_mix_1``, ``top_random_errors_2``,
``top_corner_l2a_not_l1a``, ``top_r12_reaction``, ``top_snapshot`` and
``top_run_clear_traffic_2`` passed too. None of the random tests among them entered
a timeout while another waited, so the open order was reached only by
``top_timeout_rotation_doubt``. No other test was run on this revision.

An earlier run of the top-level suite found ``busy`` rising with a halt in the
second cycle after the halting message, one cycle before the specification of that
time, with ``DT_HALT`` one more. The specification was changed to that timing (Log
entries), and the model with it.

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
out and the choices it makes where the specification is silent. The page model keeps
two spares a link at its small size, and the ownership rules it checks do not depend
on that number. It found that charging a claim when a section starts to fill a page
lets the reserve go negative, and the specification charges it at the refill grant.

On this revision both models report no error. ``model/pages.m`` explores 472,438
states on two threads (rumur ``--threads 2``). That took 95 s in an earlier run and
269 s on the loaded build machine in the latest, against the limit of 300 s that
``make model`` sets. ``model/slots.m`` explores 3,172 states in under a second.

Formal proofs
-------------

``make formal`` runs four SymbiYosys proofs in ``formal/`` at the small
configuration of ``formal/fv_pkg.sv``: two links, two slots and eight pages in two
residues. Each harness drives its unit from free inputs that follow the rules of the
neighbouring units. The harnesses share the models of ``formal/fv_env.sv``: a run
that starts in reset, the registers, and the page allocator as the control path sees
it.

Every proved property is written once, in one of three checkers, and the same text
runs in simulation:

* ``formal/tev_page_alloc_sva.sv`` (page ownership, grants, chain pointers, residue
  rotation) is bound into ``tev_page_alloc`` by ``dv/mem/mem.f`` and runs in every
  ``tb_mem`` test.
* ``formal/tev_ctrl_sva.sv`` (command order, slot ownership, retire time) and
  ``formal/tev_busy_sva.sv`` (page reserve and run idle) are bound into ``tev_ctrl``
  and ``tev_busy`` by ``dv/ctrl/ctrl.f`` and run in every ``tb_ctrl`` test.

Each assertion is a single clocked expression under ``disable iff (!rst_n)``,
because the Yosys frontend takes no implications or sequences. A harness
instantiates the checker itself on the unit's ports and on the internal signals that
a wrapper brings out. Yosys reads the unit with its own assertions ignored, and it
defines ``SYNTHESIS``, which leaves out the bind. The harnesses add only the
contracts of the neighbouring units and the inductive lemmas, which tie the
checker's shadow state to the unit's internal state. The three control-path proofs
share one harness and keep their own group of assertions, chosen by label with
``chformal`` in the ``.sby`` file.

.. list-table::
   :header-rows: 1

   * - proof and task
     - assertions proved
     - engine
     - depth
   * - ``page_alloc`` ``prove``
     - all of ``tev_page_alloc_sva``
     - k-induction (smtbmc, bitwuzla)
     - unbounded (induction length 2)
   * - ``page_alloc`` ``bmc``
     - the same, for a trace when the induction fails; run by hand
       (``sby -f formal/page_alloc.sby bmc``), not by ``make formal``, because the
       unbounded proof above already fails on any violation it could find
     - smtbmc, bitwuzla
     - bounded, 20 cycles
   * - ``ctrl`` ``order``
     - ``tev_ctrl_sva`` less the ``retire`` group
     - abc pdr
     - unbounded
   * - ``ctrl`` ``reserve``
     - all of ``tev_busy_sva``, on ``tev_busy`` inside ``tev_ctrl``
     - abc bmc3
     - bounded, 10 cycles
   * - ``busy`` ``prove``
     - all of ``tev_busy_sva``, on ``tev_busy`` alone
     - k-induction (smtbmc, bitwuzla)
     - unbounded (induction length 2)
   * - ``retire`` ``prove``
     - the ``retire`` group of ``tev_ctrl_sva``: a decided and closed event at the
       queue head is commanded at once, and its slot is free within 8 cycles when
       the builder takes the command and acknowledges it within 4 cycles each
     - abc pdr
     - unbounded
   * - ``cover`` tasks
     - reachability of the proved cases
     - smtbmc, yices
     - 24 (``page_alloc``, ``ctrl``), 16 (``busy``), 30 (``retire``)

The checker counts an event as late when the builder was slower than 4 cycles, and
the retire bound holds only for events that are not late. The ``retire`` harness
proves as a lemma that its builder, which takes each command and acknowledges it
within 4 cycles, is never late, so the bound holds for every event there. The
``busy`` proof assumes of the trigger checker that an L0 comes only with the pages
and an L1 drop only for a slot still waiting for its L1, which the ``order`` proof
shows as ``slot_l0_pages`` and ``slot_drop_waiting``. We kept the ``reserve`` task
bounded. PDR had not finished after 465 s of CPU time, and a bmc3 run aimed at 20
cycles spent 17 s on the eleventh cycle, five times as long as on the ten before
it. We stopped both.

Every task must pass. An undecided or timed-out task fails the target. To see that
each proof can fail, we removed one premise at a time in a copy of ``formal/`` and
reran the task. Each run failed, naming the assertion:

.. list-table::
   :header-rows: 1

   * - premise removed
     - task
     - failed assertion
   * - the builder frees only pages it holds
     - ``page_alloc`` ``bmc``
     - ``free_held_page``, ``list_write_once`` (cycle 12)
   * - an L0 comes only with the pages
     - ``busy``, as a 12-cycle bmc
     - ``reserve_positive`` (cycle 5)
   * - a link advances only over an expected event
     - ``ctrl`` ``order``
     - ``link_order`` (cycle 3)
   * - a link uses no more spares than its claim
     - ``ctrl`` ``reserve``
     - ``reserve_exact``, ``reserve_positive`` (cycle 8)
   * - the builder takes a command within 4 cycles
     - ``retire`` ``prove``
     - the harness lemma on the builder's command wait (cycle 12)

In the CI run of this revision ``make formal`` took 3.3 core-minutes (README, Build
and test). The process times that sby reported per task are listed below from an
earlier revision, when ``make formal`` still ran the ``page_alloc`` ``bmc`` task and
took 7.9 core-minutes with the machine at a load average near 10. They vary with the
load, and the ``retire`` task took 99 s in a second run. The ``bmc`` task repeats, to
a depth of 20, properties that the ``prove`` task proves for every depth, so it was
taken out of the target.

.. list-table::
   :header-rows: 1

   * - proof
     - prove or bmc tasks (s)
     - cover task (s)
   * - ``page_alloc``
     - 19 (prove), 118 (bmc)
     - 8
   * - ``ctrl``
     - 146 (order), 10 (reserve)
     - 7
   * - ``busy``
     - 5
     - 2
   * - ``retire``
     - 204
     - 8

Mutants
-------

The mutant table ``mut/mutants.tsv`` holds deliberate one-line bugs of the RTL.
Each row names the file and line, whether the line is control or data logic, the old
and the new text, and the tests that must catch it. ``mut/run.sh`` applies every row to its
own copy of the repository and never to the product files.

``mut/draw.sh -a 100`` draws the set over every unit of ``rtl/`` and
``rtl/common/``. A unit gets 100 times its share of the lines of logic
(assignments, conditions, case items and function returns), at least three rows,
and at least half of its rows on control lines. Its lines come from ``shuf`` fed
with a stream seeded by the file name, and the fault of each line is picked in the
same way from the fixed operator list of ``mut/operators.py``. Rows the unit
already has count toward its share. A unit with fewer than three lines that take an
operator (``tev_link_rx`` is wiring only) also draws from its loop headers and its
input port connections, where the operator ties the input to ``'0`` or ``'1``. A row
leaves the table only when its line is gone or it does not build, and a later draw
only adds rows.

The tests of a row are those of its unit in ``mut/unit_tests.txt``, the random tests
of the unit's testbench first. ``mut/run.sh`` runs the tests of each mutant one at
a time and stops at the first that fails, which kills the mutant. A testbench is
built on an unchanged copy when a mutant first needs it, which fills the compiler
cache for the mutants. Every test that killed a mutant is then run once on the
unchanged copy, where it must pass, so that no kill comes from a test that fails
without the mutant. A cycle watchdog of the testbench counts as a kill. A build error or a wall-clock time-out
(``MUT_TIMEOUT``, 300 s a test) is an error and never a kill.

A mutant would otherwise rebuild its testbench in full, which takes one to two
minutes of CPU time for a unit testbench and six for ``tb_top``. ``mut/run.sh``
therefore builds with ``-fno-inline -fno-dfg --output-groups 0`` and unoptimized
C++ through ccache. Each module is then its own C++ class in its own files, and the
generated code of the modules a mutant leaves alone does not change, so only the
files of the mutated module are compiled again. A mutant of ``tev_trig_rx`` built
in 8 s of CPU time this way, against 126 s for ``tb_ctrl`` in ``make test``. The
unoptimized code makes the tests run about ten times slower, which costs less than
the optimizer for the short unit tests.

A survivor gets a new test, or is listed as equivalent with its reason in the last
column. A row whose reason starts with ``equivalent:`` passes only if
``mut/equiv.sh`` completes a Yosys equivalence proof (``equiv_simple`` and
``equiv_induct``) of the mutated unit against the original, read in its simulation
form. That proof matches registers by name, so it cannot show a changed reset value
that is overwritten before it is read.

A row marked ``equivalent (proved):`` has its own eqy configuration
``mut/eqy/<id>.eqy``, and ``mut/equiv.sh`` passes it only on an eqy PASS. The
configuration reads the original and the mutated copy of ``rtl/tev.f`` with a small
wrapper from ``mut/eqy/``. The configurations of M063 and M123 match the ports only
and merge all outputs into one partition. No internal net is then a cut point, and
the registers of both designs stay inside one sequential proof (ABC ``pdr`` through
SymbiYosys, after ``scorr`` for the larger unit). The configurations of M077, M097
and M162 match every register by name except the few that decide whether the
mutated value is read, so each output and each other register is its own partition
with those few registers inside.
Where the table names no start values, the flops of the original start unknown
and eqy checks an output bit only where the original's value is known, so every
trace is compared from its first reset on. We
read the simulation form of the RTL (gated registers as enable flops, RAMs as
arrays), because the synthesis form places PDK cells that Yosys reads as black
boxes. An undecided proof fails the row. A row marked ``equivalent (argued):``
gives its argument where no proof has completed. At most two rows may be waived
with any other reason.

.. list-table::
   :header-rows: 1

   * - row
     - compared at
     - rules on the inputs
     - CPU time of ``mut/equiv.sh``
   * - M063
     - ``tev_rr_arb_uses``: the arbiter at widths 4, 8, 12 and 13
     - none
     - 4 s
   * - M097
     - ``tev_link_parse_mec``: the parser behind the expected-event rules, with
       ``adv`` and the state snapshot leaving through an XOR with a free input
     - reset in the first cycle, and three rules of the MEC, which shares
       ``core_rst_n``: the expected event stays valid until ``adv``, the entry
       behind it is valid after ``adv``, and its reject flag does not fall before
       ``adv``. The wrapper maps inputs that break a rule onto inputs that keep it.
     - 312 s
   * - M123
     - ``tev_desc_store_reads``: the descriptor store, with its read data taken
       apart as ``tev_builder`` takes it (the record from every read, section
       records only from reads of groups 1 to 4)
     - reads of groups 0 to 4 only, and every flop and RAM bit at zero at the
       start in both designs. With unknown start values the three RAM models give
       the proof 37,810 flops, and ABC ``scorr`` alone ran past twenty minutes.
     - 180 s
   * - M077
     - ``tev_bld_pack_first_reset``: the packer, with the state snapshot leaving
       through an XOR with a free input
     - reset in the first cycle
     - 348 s
   * - M159
     - ``tev_pkg_claim``: ``claim_of_cap`` alone
     - none
     - 1 s
   * - M162
     - ``tev_regs_apb``: the register block behind an APB4 master
     - reset in the first cycle, and every access phase follows a setup phase and
       lasts until PREADY. The master is not reset with the block, so a setup phase
       may fall in reset.
     - 906 s

In the revision before the close line, each proof was checked against copies with
a visible fault at the same place, and eqy failed every one: a priority mask reset
to ``'b0110``, ``storing`` cleared when a section opens, and a trigger record or a
section descriptor with its bit 0 changed when packed. Without the second MEC rule
the M097 proof failed too. A waiting check then confirmed the event behind a skipped
one while the expected event read as not valid, and the reject flag could fall in
the next cycle. The M123 proof failed when section descriptors were also taken from
reads of group 0, where the ones above the record show. The M077 proof failed on
copies in which the section entry no longer loads ``upper_q``, in the partitions of
``line_pop``, ``out_word_q`` and the next CRC value. The wrappers of M077, M097 and
M123 were brought to the present interfaces in this revision, and these checks were
not run again on them. The M159 proof fails on a copy that casts the cap to one bit
less, and the Yosys equivalence check of M016 fails on the ``tev_trig_rx`` mutant
M146.

The M077 proof matches more than the ports. The section CRC of ``tev_bld_pack``
takes the payload word, which depends on ``upper_q`` also outside a section, so a
proof over the ports alone has to show two CRC-32 updates equal wherever ``upper_q``
agrees. ABC ``pdr`` did not converge on that in 11 minutes on one output of the
whole packer or in 6 minutes on all outputs in one partition. The configuration
therefore matches every register by name except ``state_q`` and ``upper_q``, and
also the next value of ``crc_q``, so that each is a cut point with its own
partition. ``state_q`` and ``upper_q`` stay inside every partition they feed, and
each of those partitions proves from reset that the two ``upper_q`` agree in the
section state. Only the partition of the next CRC value still holds both CRC
updates, with ten flops, and it takes most of the time. That partition and the
partition of ``line_pop`` run without X modelling, where their flops start free and
are reset in the first cycle. With X modelling, the ``line_pop`` partition of the
present packer failed on an X in the mutated copy where the original was known,
and the partitions of the unreset CRC flops fail without it. With ``crc_q`` cut but
its feedback kept inside the partition, ``pdr`` had not converged after two
minutes. The next-value net has a Yosys internal name, which the configuration
renames, so a Yosys that numbers its nets otherwise stops the proof with an error.
The state snapshot port leaves the wrapper through an XOR with a free input, because
a port that carries ``state_q`` unchanged gives the register the port's name and
cuts it.

The M097 proof of all outputs in one partition ran past fifteen minutes on the
present parser, so its configuration now cuts every register but ``storing``, the
parser state, the ``check`` and ``found`` flags, the two flops of the MEC rules and
the first-cycle reset flop. With ``found`` cut, a free ``found`` opened a section
without a valid expected event and the proof failed. ``adv`` leaves the wrapper
through an XOR as well, because the MEC rules read it back and its port would
otherwise cut it.

The M162 proof keeps the refusal flag ``error_q``, the ``ready``, ``forward``,
``write_q`` and ``respond`` flops of the APB decode, and the master's setup flag
inside the proof. It shows that no register read is answered before the first
decode loads the flag.

``make mutants`` runs every row and ``make mutants-ci`` every fourth row of the
table, which is the share that CI runs. ``make mutants-ci`` runs ``mut/run.sh -p``,
which takes the eqy proofs of rows marked ``equivalent (proved):`` as given, because
each proof takes minutes, and reports waived rows as not run, because a waived row
runs every test of its unit, the top-level ones on an unoptimized ``tb_top`` among
them. The present share holds no proved row and one waived row, M078. ``make
mutants`` runs every row and every proof again, and reports a waived row that is
killed as a waiver no longer needed.

The first full draw, on the RTL before the close line, kept 30 earlier rows and
added 110, 140 rows in all. The close line, the copy bus, the counter RAM and the
register stages moved or removed many of their lines, so the set was drawn again
over the RTL of that time with ``mut/draw.sh -a 100 -s tev2``. The draw gave 71 rows
their new line numbers and removed the 11 rows whose line is gone (M006, M026,
M064, M066, M083, M084, M125, M128, M132, M133 and M145). It then drew M149 to M163
in the units below their share (``tev_bld_fetch``, ``tev_counters``,
``tev_desc_store``, ``tev_link_store``, ``tev_mec``, ``tev_pkg`` and ``tev_regs``).
The table was committed before any of these rows ran. Two rows of ``tev_link_rx``
(M103 and M104) then did not build, because the nearest line with their text now
connects an output of ``tev_link_parse``. They left the table, and the same draw run
again added M164 and M165 for that unit. The accept bus then removed the lines of
M018, M108 and M110 (the copy-bus load of an L1 accept in ``tev_mec``), and the draw
over that revision gave the moved lines their new numbers and added M166 to M168 for
``tev_mec``. The check that now decides a header ahead by one in its own cycle
removed the line of M098, which left the table.

The split of the register file moved the thirteen rows of ``tev_regs.sv`` to its parts
with their text unchanged. The registered bank and decisions of the memory arbiter,
the line that a link presents and the rotation of the timeout entries moved rows of
``tev_mem_arb``, ``tev_link_store``, ``tev_link_rx``, ``tev_trig_rx``, ``tev_top``
and ``tev_pkg``. The draw over this revision (``mut/draw.sh -a 100 -s tev3``) gave
them their new numbers, removed none, and added M169 to M174 for the units below
their share (``tev_link_store``, ``tev_regs``, ``tev_regs_access`` and
``tev_regs_config``). ``tev_regs_pkg`` holds only constants and types, so the draw
passes over it. Two more rows each were drawn on the changed files of the arbiter, the
link store and the trigger receiver (M175 to M180, ``mut/draw.sh -n 2 -s tev3``). The
table was committed before any of these rows ran. It holds 156 rows, 87 of them on
control lines, and every unit with a line of logic has at least three. The rows per
unit are:

.. list-table::
   :header-rows: 1

   * - rows
     - units
   * - 14
     - ``tev_link_parse``
   * - 9
     - ``tev_bld_fetch``, ``tev_link_store``, ``tev_trig_rx``
   * - 8
     - ``tev_regs_access``
   * - 7
     - ``tev_mec``
   * - 6
     - ``tev_bld_pack``, ``tev_fifo``
   * - 5
     - ``tev_mem_arb``, ``tev_pattern_lane``, ``tev_trig_log``
   * - 4
     - ``tev_bld_lines``, ``tev_counters``, ``tev_page_alloc``, ``tev_regs_command``
   * - 3
     - every other unit of ``rtl/`` and ``rtl/common/`` (19 units)

On this revision we ran every row of the table with ``mut/run.sh -j 3``, the run of
``make mutants``, after the table was committed. 146 rows were killed, every one by a
test that passes on the unchanged copy. Seven were proved equivalent, M016 by the
Yosys equivalence check of ``tev_trig_rx`` and M063, M077, M097, M123, M159 and M162 by
eqy, whose configuration of M162 names the parts of the register file. M078 and M119
survived as waived. M180 survived its tests. Its line gives ``older`` a default that is
read only when a decision is applied, and a decision needs a candidate whose entry
overwrites it, so its row is marked equivalent. The Yosys check of ``mut/equiv.sh``
matches ``older`` by name and finds the designs unequal there, so ``mut/eqy/M180.eqy``
compares the ports of ``tev_trig_rx`` from a start with every flop at zero. Run on its
own with ``mut/equiv.sh`` after the full run, eqy proved the two equal in 368 s, so
M180 counts as proved equivalent.

On the revision before the accept bus we ran 102 rows of the table of that time with
``mut/run.sh -j 3``. These were the re-numbered rows but M077 (see below), the 17
rows drawn then (M149 to M165), the 15 rows of the CI share on unmoved lines, and
M138 and M140. The first run over all of them was stopped after 33 rows, because
every mutant that passes its unit tests waits for the one ``tb_top`` slot, and a
``tb_top`` build of a mutant took over ten minutes on the shared machine. The other
rows then ran first against the tests of their rows without the top-level ones
(``mut/run.sh -f`` on a copy of the table). Such a run gives the same verdict for
every row that a unit test kills, because the top-level tests come last in every
row. The two rows that had passed their unit tests in the
first run (M076 and M078) and the three rows of ``tev_top`` then ran with their full
test lists, and M016 and M023 ran again once their row had its note or its new
test. The killing tests of the first run were run again on the unchanged RTL with
``dv/run.sh``, and those of the other runs by ``mut/run.sh`` itself.

.. list-table:: Verdicts on the revision before the accept bus
   :header-rows: 1

   * - verdict
     - rows
   * - killed
     - 89 (M164 by the cycle watchdog of ``tb_link_rx``, M023 by the new test
       ``builder_discard_hold``, the others by a failed check or assertion)
   * - equivalent, proved by ``mut/run.sh``
     - M016 (Yosys equivalence of ``tev_trig_rx``), M063, M097 and M123 (eqy)
   * - equivalent, proved by ``mut/equiv.sh`` alone
     - M077, M159 and M162 (eqy)
   * - waived
     - M078, M119
   * - survived
     - M098: it passed its unit tests, and its top-level tests were not run
   * - error
     - M059, M069, M072 and M075: a unit test hung and ran into the 300 s
       wall-clock limit before the cycle watchdog of two million cycles, which is
       not a kill. A second attempt with a 1200 s limit was stopped after six
       minutes to free the machine.
   * - removed
     - M103 and M104, which no longer build, replaced by M164 and M165

M016 changes ``leave_l1``, which feeds only an assertion. M023 removes the count of
the cycles in which the DAQ holds the stream, so a discard behind a readout that is
held in its header words waits for the DAQ. ``builder_discard_hold`` checks the
specification's bound of 48 cycles for that discard and was added to the row. M159
casts the cap to its own width. M162 changes the reset value of ``error_q``, which
no register read sees before the first decode loads it. M078 takes the
asynchronous reset from the next-pointer lock flops of ``tev_builder``, which are
rewritten in every cycle. It is waived with its reason in the table, because no test
or proof shows the difference.

M077 passed its builder tests in the first run, which was stopped before its
top-level tests. Its eqy proof passed when run with ``mut/equiv.sh`` alone.

On this revision ``make mutants`` ran every row of the table and every proof. 134
rows were killed, seven were proved equivalent (M016 by the Yosys equivalence check
of ``mut/equiv.sh``, M063, M077, M097, M123, M159 and M162 by eqy), M078 and M119
stayed waived, and M098 survived the tests that its row named then. With
``link_rx_ahead_skip`` added to its row, ``mut/run.sh M098`` killed it, which makes
135 killed. The CI share then passed in the CI run, with 35 rows killed and M078
not run. The log of the full run is not kept in the repository.

Gate-level simulation
---------------------

``make gls`` runs ``dv/gls/run.sh`` on the netlist of ``make synth`` with the PDK's
cell and SRAM models. Every step passes only when it exits 0 and prints its PASS line
within its time limit.

* ``gls_reset`` starts the netlist from X in Icarus Verilog and checks that every
  control output is known after reset and after the free-list fill.
* ``gls_cells`` (``dv/gls/tb_gls_cells.sv``) checks a chain of flops, the
  asynchronous reset, a register on a gated clock and the clock gate itself, with an
  enable that changes while the clock is high. It runs in Icarus on the PDK's cell
  models and in Verilator on the copy described below.
* ``gls_top_smoke`` and ``gls_top_reset_traffic`` run the top-level testbench with its
  reference model on the netlist in Verilator, on seed 1 only.

Verilator 5.052 turns the PDK's sequential primitives into blocking assignments, so
flops on one clock race and a value can pass two stages in one edge. The script
therefore builds a copy of the cell library in which the flop and latch primitives
are replaced by the modules of ``dv/gls/ihp_state_models.sv``, and it stops if the
netlist uses any other sequential primitive. ``gls_cells`` fails in Verilator on the
unmodified primitives. The Verilator tests are two-state and without delays, so X is
checked at gate level only by ``gls_reset``.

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
* Cover points are the ``cover`` statements of the RTL and the testbenches and every
  bin of the covergroups of the top-level testbench, coverpoint and cross bins alike.
  Verilator 5.052 returns 0 from ``get_coverage()``, so the bins are counted from the
  coverage data file.

The coverage run is also the pass/fail run of the tests. It honours
``dv/known_issues.list`` as ``dv/run.sh`` does, so CI can run ``make coverage`` in
place of ``make test``. The script fails when a test fails, when a measured file has
no data, when an exclusion of lines or of a cover point matches nothing or was hit,
and when a line of the run or of the coverage data cannot be parsed. An exclusion of
a whole file that is not in ``rtl/tev.f`` is not reported. Its last line is
``COVERAGE lines=<pct>% target=90%`` followed by PASS or MISS, and PASS needs 90 % of
the lines and every cover point hit. ``dv/coverage.sh -r`` reports again from the data
of the last run, for example after an exclusion was changed.

Exclusions are kept in ``dv/coverage_waivers.txt``, one a line with its reason. An
entry names a whole file with ``*``, or a piece of source text in double quotes, and
then removes the points that start on every line containing it. A cover point is
excluded by its file and ``bin=<name>``. We exclude only code that cannot run in
simulation:

.. list-table::
   :header-rows: 1

   * - excluded
     - reason
   * - ``tev_ram_sp``, ``tev_ram_1r1w``
     - behavioural SRAM models in simulation, macros in synthesis
   * - ``tev_pkg``, ``tev_crc_pkg``, ``tev_regs_pkg``
     - packages, in which Verilator places no point (``crc32_vectors`` checks the
       CRC functions)
   * - ``ctl_reset_value`` and its loop in ``tev_regs_config``, ``locked_field_mask``
       in ``tev_regs_access``
     - constant functions evaluated at elaboration (``regs_reset_values`` and
       ``regs_locked`` check their values)
   * - ``default`` of the window state case in ``tev_regs_access``
     - an encoding that the state register never holds

No cover point is excluded.

The ``default`` items of the state cases in ``tev_link_parse`` and ``tev_mec`` are
not excluded, because they run before reset from the random initial state.

The per-file figures of the CI run (What was run) are not kept here. The table
below is from a full run on an earlier revision of the RTL with 183 tests, every one
of them passing (``dv/coverage.sh -j 2``), and shows where lines were missed then.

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

Cover points
~~~~~~~~~~~~

The cover points of the test plan are the covergroups in ``dv/top/tev_cov.sv``, an
instance in ``tb_top``, and one ``cover property`` in ``tb_ctrl``. The covergroups
are sampled from the ports and from the state of the reference models
(``tev_ref_model``, ``tev_ref_log``, ``tev_ref_inject``) and the scoreboard, never
from the design. Model state is sampled on the falling edge, after the model has
taken its cycle. Each bin is one point, 227 in all, and with the cover property of
``tb_ctrl`` there are 228:

.. list-table::
   :header-rows: 1

   * - covergroup
     - bins
     - hit when
   * - ``cg_violation``
     - 13
     - ``VIOL_COUNT`` of the model rises for each code 1 to 13
   * - ``cg_link_event``
     - 12 + 8 + 96
     - a ``LINK_ERR`` counter of the model rises, every kind crossed with every link
   * - ``cg_busy_cause``
     - 5
     - ``busy`` is high at the port with the cause set in the model
   * - ``cg_section``
     - 8
     - a section closes with the flag set (every flag of the section table)
   * - ``cg_chain``
     - 17
     - a section with data closes with 1 to 17 pages, its close line included
   * - ``cg_truncation``
     - 2
     - a section is truncated at a cap of 1024 words (2 KiB) and of 2048 words (4 KiB)
   * - ``cg_corner``
     - 5
     - the corner cases of the requirements: a link holds stored data of an event that
       is L2-rejected while its section is open; a section closes with TIMEOUT (no END
       pair); an L0 is taken with the available pages exactly at the claim of
       ``LINK_EN`` plus ``RESERVE.PAGE``; an L2 accept is logged as L2_NOT_L1A;
       ``pause`` has been high for 10,000 cycles (ten L0 intervals of
       ``top_corner_daq_pause``) with a fragment waiting
   * - ``cg_slots``
     - 8
     - a slot is free, waits for L1, acquires, is stored, read out or discarded; all
       eight slots are taken; eight L1-accepted events are in flight
   * - ``cg_pages``
     - 2
     - no free page; the available pages equal ``RESERVE.PAGE``
   * - ``cg_recovery``
     - 3 + 3 + 9
     - a link reset, builder reset or run clear is taken in idle (no event in flight,
       nothing on the stream), in mid-traffic (an event in flight with a section open
       or a readout running), or with its first access cycle in D + 1 of another
       request or in the first cycle after ``rst_n``
   * - ``cg_first_access``
     - 4
     - an APB access has its first access cycle in D + 1 of a link reset, builder reset
       or run clear, or in the first cycle after ``rst_n``
   * - ``cg_inject``
     - 5
     - a lane starts a section with DROP_END, BAD_HEADER, CODE_ERR with payload, IDLE
       words, or a LENGTH beyond the cap
   * - ``cg_log``
     - 5
     - the log drops an entry with its queue full; an entry is frozen out; a
       ``SNAP_STATUS`` read shows FROZEN during a halt; an abort trailer follows a
       builder reset and a run clear
   * - ``cg_closes``
     - 3
     - twelve links close in one cycle; closes with and without data in one cycle;
       eight events in a row are each closed by all twelve links in one cycle
   * - ``cg_close_line``
     - 9
     - twelve one-word sections close in one cycle on their END pairs, and by the
       next HEADER; a section ends exactly at a page end, and one word past it; an
       event closes MISSING with ``LINK_TIMEOUT`` at 0; a link closes again within
       8 cycles of closing its expected event MISSING on an ahead-by-one header; a
       link closes overdue events back to back while another closes a section with
       data; the page cause falls during the readout of a section of 1000 words or
       more; an L0 is taken from the page reserve inside the reaction time
   * - ``cg_copy``
     - 10
     - a header check within four cycles after the link's expected event changed,
       by an L1A or by its own close; among the checks after a close, those with
       another link moved in the last eight cycles, with four such links and with
       two L1As or more since the close; such a check of an ahead-by-one header; an
       ahead-by-one header in the open window, with its HEADER or the end of its
       wait one or two cycles after the window, and given up by the design (see
       Open cases and copy timing)
   * - ``copy_conflict`` in ``tb_ctrl``
     - 1
     - a modelled link can load from the copy bus and the accept bus in one cycle
       (``ctrl_copy_worst``)

The cycle D of a request is seen at the ports only by a ``STATUS`` read in D itself,
in which the reset's own active bit (or ``FILL_DONE`` for a run clear) shows it done
while ``RECOVERY_BUSY`` is still set. ``tev_cov`` keeps the length D - A of each kind
of request taken in idle from such a read, and takes a later request of that kind
from idle to end after the same length. ``top_cov_recovery_edges`` relies on this
and checks it at the ports: it repeats each request from idle and places the next
request in D, where it must be refused, and in D + 1, where it must be taken.

Admission against the descriptor store
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/top/tb_top_admit_tests.svh`` checks the trigger and close records that the
descriptor store keeps and the builder reads back, through the fragments that the
scoreboard compares with the model. Every L0 has a fresh bunch counter, 32-bit orbit
counter, class mask and cluster, and every decision has the counters of its L0 but a
class mask and cluster of its own, so a record taken from the wrong cycle or a stale
record of the slot shows in H0 to H7. All four trigger status bits are used, caps of
2 to 4 words truncate some sections, and some sections have their own flags. Every
L0 is taken, and the model can decide each one (it is sent only with a slot and the
claim surely free). ``top_admit_rate`` (DAQ always ready) and ``top_admit_rate_bp``
(backpressure): 10,000 L0s, most of them one bunch after the one before, the
accepted ones (while fewer than five wait for the port) with sections of 0 to 5
words on every link of a changing ``LINK_EN``, so that all links close together
next to L0s while the builder reads. ``top_admit_reuse``: seven events in flight,
every one read out or discarded, and an L0 planned for the cycle after the builder
acknowledges a slot, learnt from the one-cycle dip of ``busy`` with
``RESERVE.SLOT`` = 1. ``top_admit_recovery`` and ``top_admit_recovery_bp``: the rate
traffic with two builder resets (L0s go on in every bunch through them) and two run
clears, each followed by an L0 presented in cycle D.
