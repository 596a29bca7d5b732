Trapani-EVB design notes
========================

These notes describe how the block is built. What is seen at the ports and registers
is in the interface specification, which decides where the two differ.

The block follows the acquisition and readout split of Multi-Event Buffering and
Local Event Building for the ALICE TRD (chapters 3 and 4). The external SRAM and the
backplanes of that design are replaced by eight on-chip banks and a page allocator.
Least area is the goal, so every store of more than a few hundred bits is an SRAM
macro behind ``tev_ram_sp`` or ``tev_ram_1r1w``.

Units
-----

.. list-table::
   :header-rows: 1

   * - unit
     - job
   * - ``tev_link_rx`` (x12)
     - word classes, header check, resync, cap, timeout, CRC-32, packing into lines,
       4-deep line FIFO, spare pages, chain writes, ordered closes
       (``tev_link_parse``, ``tev_link_store``)
   * - ``tev_ctrl``
     - control path: ``tev_trig_rx`` (sequence checker and violations),
       ``tev_mec`` (slots, ordered event queue, per-link expected event, builder
       commands) and ``tev_busy`` (claims, reserves, busy)
   * - ``tev_page_alloc``
     - next table, free-page rings by residue, prefetch queue, one grant and one free a cycle
   * - ``tev_mem_arb``
     - eight bank arbiters, write priority, read bursts, bank wrappers
   * - ``tev_desc_store``
     - trigger records and section descriptors in three 64 x 64 macros
   * - ``tev_builder``
     - event fetch, line fetch and packer (``tev_bld_fetch``, ``tev_bld_lines``,
       ``tev_bld_pack``), page frees and discard walks
   * - ``tev_rdo``
     - output FIFO, trailer, fragment CRC, pause, abort trailer
   * - ``tev_regs``
     - APB4 registers and counters (``tev_counters``)
   * - ``tev_trig_log``
     - trigger-message log ring, write queue, drop counter, first violation
   * - ``tev_recovery``
     - link reset, builder reset, run clear and halt clear, one at a time
   * - ``tev_pattern_inj``
     - one pattern injector lane per link (``tev_pattern_lane``) with its pattern RAM

Shared pieces are ``tev_pkg`` (the configuration struct ``tev_cfg_t`` and every
interface struct), ``tev_ram_sp``, ``tev_ram_1r1w``, ``tev_fifo``, ``tev_rr_arb``,
``tev_crc_pkg`` and ``tev_reset_sync``. Every unit interface is a valid/ready pair of
structs from ``tev_pkg``, passed as type parameters.

Budgets
-------

.. list-table::
   :header-rows: 1

   * - figure
     - value
     - consequence
   * - link input
     - 12 x 16 bit x 80 MHz
     - up to 3 lines of 64 bits a cycle into memory
   * - readout
     - 32 bit x 80 MHz
     - 0.5 line a cycle out of memory
   * - event memory
     - 8 banks x 2048 x 64 bit
     - 8 accesses a cycle, single port each
   * - macro clock to DOUT
     - 9.0 ns (2048 x 64, slow corner)
     - macro pins driven from flops, DOUT captured in a flop
   * - page
     - 256 B = 32 lines, 512 pages
     - a section of the 4 KiB cap uses at most 16 pages

Area budget
-----------

The area target is standard-cell area under 40 % of the SRAM macro area in
``make synth``. With 4.68 mm2 of macros that leaves 1.87 mm2 of cells. We set the
budget per unit in area, at most 70,000 um2 for each link (receiver and injector
lane) and 0.95 mm2 for everything else. The table gives the budget and the result of
``make synth`` with the settings of ``syn/config.mk`` (hierarchical, ABC area
script), as printed by ``syn/area.sh``. The "before" column is the same synthesis of
the RTL before the area work.

.. list-table::
   :header-rows: 1

   * - unit
     - budget (um2)
     - before (um2)
     - result (um2)
     - flops
   * - one link receiver
     - 70,000 with its lane
     - 90,500
     - 87,720
     - 1,090
   * - one injector lane
     -
     - 7,560
     - 7,600
     - 40
   * - control path (``tev_ctrl``)
     - 0.95 mm2 for all of these
     - 338,600
     - 308,100
     - 1,779
   * - register file with counters
     -
     - 352,000
     - 240,200 and a 256 x 16 macro
     - 2,361
   * - builder
     -
     - 169,200
     - 134,800
     - 1,634
   * - memory arbiter
     -
     - 158,600
     - 157,900
     - 858
   * - trigger log
     -
     - 40,600
     - 40,500
     - 437
   * - page allocator
     -
     - 35,000
     - 35,100
     - 266
   * - descriptor store
     -
     - 31,900
     - 32,200
     - 247
   * - readout interface
     -
     - 38,500
     - 18,300
     - 139
   * - everything but links and lanes
     - 950,000
     - 1,180,000
     - 972,700
     -
   * - whole block
     - 1,790,000 (40 % of the macros is 1,870,000)
     - 2,360,000
     - 2,116,500
     - 21,298

The block is at 45.3 % of the macro area, so the target is missed. The links are the
cause. Clock gates on the line FIFO, the record FIFO and the wide link registers and a
cheaper bunch-counter mapping brought a link to 74,500 um2 with the old queue of
four closes with data, but that queue had to grow to eight entries (see Close
bound), which adds about 14,000 um2 a link. The eight entries take 21,300 um2 of
each link. Outside the links the budget is nearly met, mostly by the counter
macro, the trigger record read from the descriptor macros and a two-word readout
FIFO. The next candidates are the closes with data (a CRC and a length per entry,
which could be written to event memory behind the section instead of queued), the
write crossbar of the memory arbiter (about 85,000 um2) and the per-link expected
event multiplexers of the event controller (about 60,000 um2).

Event memory
------------

Page ``p``, line ``l`` is stored in bank ``(p + l) mod 8`` at row ``4p + l/8``, so a
page is spread across all eight banks and consecutive lines of a link go to
consecutive banks. Keeping a page in one bank would let the free pages near the
reserve sit in one bank, and twelve links writing there would need three lines a
cycle from a port that gives one.

Each bank has its own arbiter. A link presents the head of its line FIFO to one bank
a cycle. The bank grants the link with the fullest FIFO and rotates among equal
levels, and a read burst of the builder keeps the bank only while no FIFO holds three
or more lines. Rotating grants alone are not enough: twelve links in phase whose
first pages share a residue can make one link wait behind all the others at one page
crossing after another, and its backlog grows although no single wait exceeds eleven
cycles. With the fullest FIFO served first, a link that falls behind gains level and
is served ahead of the links it queued behind.

A link completes at most one line every four cycles. A completed line waits in the
assembly register until the four-line FIFO has room, so at full rate a line must be
written within sixteen cycles of completing, and a link whose FIFO holds four lines
must be served within three cycles. An assertion in ``tev_mem_arb`` checks the
second form.

Read data returns four cycles after the read is granted: pin flops, macro, one
capture register and an output register. DOUT of the read bank passes an 8:1
bank-select mux before the capture register. The 9.0 ns clock to DOUT of the 2048 x
64 macro at the slow corner plus the mux and the setup time fits the 12.5 ns cycle, so
one 64-bit capture register serves all eight banks, 448 flops fewer than a capture
register per bank.

Pages
-----

The free list is kept in a one-read one-write macro of 512 entries, split into eight
rings of 64, one for each residue (page mod 8). Each residue has exactly 64 pages, so
a ring never overflows. A ring is a 6-bit head and a 7-bit count, and a page is
pushed at head plus count of the ring of its own residue. Free-list reads rotate
over the rings that hold pages, through an 8-way round-robin arbiter. A four-deep
prefetch queue runs ahead of the reads, so the allocator grants one page a cycle,
round robin over the links that hold fewer than two spare pages. The next table is a
single-port macro shared by the links' chain writes and the builder's next reads
through one round-robin arbiter.

The rings are there because grant order decides where sections start. Line 0 of a
page sits in the bank of its residue, so if the free list returned pages in the order
the builder freed them, a burst of frees of one residue would later start the
sections of all twelve links in one bank. With the rings, consecutive grants come
from different residues whenever more than one residue is free. While every residue
has at least five free pages the reads cycle through all eight residues, so eight
consecutive grants start in eight different banks. The unit test
``mem_residue_refill`` drains the free list, refills it one residue after another and
then runs eight one-line sections back to back on all twelve links. It checks the
rotation rule of the specification on every run of eight grants, a check that a free
list kept as one FIFO fails. The page-ownership proof runs with two residues of four
pages, covers the ring pointers and proves that a read takes the next ring while
every ring holds a page.

After reset the fill writes page ``p`` into ring ``p mod 8`` one page a cycle, and the
links take their first spares from the rings while the fill runs. A run clear holds
the core units in reset, so the allocator refills exactly as after ``rst_n``. The
prefetch queue, the spares and every chain are dropped with the state that held them.
The page model in ``model/pages.m`` includes the rings and the run clear. A copy of it
whose run clear refills the free list while the links keep their spares, and another
that keeps the prefetch queue, both fail the ownership invariant with a page that
has two owners.

A section starts in a spare page, and the link asks for a new spare at once. Two
spares give the refill a page-fill time to arrive even when a section ends just past a
page crossing and the next one follows at once. The claim of a page is charged when
the refill is granted. Charging it when the section starts to fill the page would
count a page still owed to a link as available, which the page-ownership model shows
can take the reserve below zero.

Link receiver
-------------

``tev_link_parse`` classifies words, checks headers against the link's copies of its
expected event and of the event after it, and keeps the section state, flags and CRC. ``tev_link_store`` packs four
words into a line, holds the line FIFO, the current page and the two spares, writes
the chain entry at every page crossing and passes the closes to the descriptor store
in order. A line FIFO entry is its data and a mark for the first line of a section.
The write stage counts the lines of the section, so it knows the line number and
when a page is crossed.

The bunch counter is aligned once, as an event is copied into the link (trigger bunch
counter plus the link's offset, less ``ORBIT_LEN`` once if it reaches it), so the
header word is compared with the copy as it stands and the injector lane sends the
copy. The aligner sits on the copy bus, not behind the header register or the lane.

Header check wait
~~~~~~~~~~~~~~~~~

``tev_mec`` shows a link its expected event and the one behind it, and the link
steps through the queue one event a cycle. Events outside the link's mask queue up
behind an open section, so when the section ends there can be six of them to close
before the next header's own event comes into view. A header that was compared at
its bunch word would then be stray. Instead the check waits. The section opens with
a waiting check, its words go into the line assembly register as usual, and the
store holds that line back until the check is made. A match releases the words. A
failed check drops them (they never left the assembly register, so no page was
taken) and reports the header and its words as stray. Four held words cover the
worst case of six events in front, and the parser pays out counts that arrive
together over the following cycles.

Events that close at once need no copy, so the check compares the header only with
the first event that does not close at once and with the event after it. When the
header matches that next event, the expected one closes MISSING and the match is
remembered for one cycle until the next event is the expected one. Only then is it
known whether the event is in the mask and before its deadline.

Expected events
~~~~~~~~~~~~~~~

The controller no longer selects an expected event for each link. It drives, from its
own flops, the event queue (eight slot numbers and the tail), three per-slot vectors
(the link's bit of each link mask, deadline passed, rejected) and a copy bus that
carries one event a cycle: its queue position, event counter and trigger bunch
counter. Each link keeps its queue position and two copies of 36 bits in gated
registers. Copy j holds the queue position of parity j among the expected event and
the event after it, so a close leaves the next event's copy where it is and frees the
other for the event after that. The link selects its slot and the per-slot bits
locally, and compares a header with both copies. Every path from the controller to a
link starts at a flop and ends in the link after a few gates, and the path from the
queue through the old multiplexer to the parser is gone.

A link tells the controller its position and which copies it lacks. The controller
asks for the expected event's copy only when that event does not close at once, for
the next event's copy unless both close at once, and, while the expected event
closes at once, for the event two positions ahead, which is the next event by the
time it arrives. The bus takes the event of an L1 accept in the cycle after the
accept if a link is at the tail or one event behind it. Otherwise it takes the first
asked-for queue index at or after a rotating pointer, leaving out the index it
already carries.

Wait bound. An asked-for index waits behind at most seven other indices, so it is
picked after at most eight cycles without an L1 accept on the bus. An L1 accept takes
a slot waiting for its L1, and slots enter that state only by L0s, one message a
cycle, so at most ``8 + n`` of ``2n + 8`` consecutive cycles carry an accept. An index
is therefore picked within 24 cycles of being asked for, goes out in the next cycle
and is in the copy at the end of it. A link holds a copy at the latest 25 cycles
after it needs it. ``tev_mec`` asserts the 24 cycles for every index, and the
control-path testbench checks each modelled link's wait.

The wait does not show at the ports in the usual traffic:

* A link needs one new copy for each event it closes, and the copy of its next event
  is asked for in the cycle after the close that makes it next. With no other index
  asked for, it is in the copy two cycles later. The earliest header check after a
  close is three cycles after it (HEADER, event word, bunch word), and it reads the
  next event's copy only for the ahead-by-one rule.
* The expected event's copy was loaded as the next event's copy while the section
  before it was open, and an injector lane plays an event only once the receiver
  holds its copy. A lane's shortest section takes seven cycles, so the HEADER of a
  waiting event still follows two cycles after the close.
* While events close at once one per cycle, the controller sends the copy two
  positions ahead, so the first event that does not close at once is loaded in the
  cycle it becomes expected, and the check opens its section in the same cycle as
  before. The event after it is loaded one cycle later, which delays only an
  ahead-by-one match.
* A waiting check holds words, so a copy that arrives before the fifth payload word
  or the next HEADER changes only the cycle of the verdict. Closes are returned
  within the bounds of the specification (Return timing), 48 cycles after the
  closing word.

The wait shows when a header ahead by one follows within two cycles of the close
that made its event the next one, or arrives while links at different queue
positions ask for different events, and the header's section ends with a HEADER
before the copy arrives. The check then gives the header up as stray. The
specification states this (Header check, Played sections). The link and injector
testbenches check the two-cycle timing with a model of the bus, the link test
``advance_twice`` covers two closes in a row followed at once by a header that needs
the new copy, and ``advance_twice_busy`` the same under a bus that serves other
links in up to two cycles in a row. A top-level assertion (``tev_top``) checks that
every loaded copy equals the event the queue holds at its position, which is what
the old multiplexer gave.

Area. The figures below are the chip areas of the Yosys reports of ``make synth
TOP=tev_ctrl``, ``make synth TOP=tev_link_rx`` and ``make synth TOP=tev_pattern_inj``
before and after the change. ``syn/area.sh`` stops on these reports because they hold
no SRAM macro of the event memory, so the figures are taken from the report lines.
Both link figures were made with the link store of the previous pass, because the
close-line store was being changed at the same time. A link gained 78 flops (two
copies of 36 bits, its position and two loaded bits). The parser lost its bunch
subtractor and the lane its aligner.

.. list-table:: Expected events, area before and after
   :header-rows: 1

   * - unit
     - before (um2)
     - after (um2)
     - flops before
     - flops after
   * - ``tev_mec``
     - 161,448
     - 112,326
     - 676
     - 672
   * - ``tev_link_rx``, one link
     - 87,941
     - 91,776
     - 1,090
     - 1,168
   * - ``tev_pattern_lane``, one lane
     - 7,584
     - 5,947
     - 40
     - 40
   * - MEC, twelve links and twelve lanes
     - 1,307,743
     - 1,285,004
     - 14,236
     - 15,168

Closes
~~~~~~

Every close goes into a record FIFO (slot, flags, mask bit, data bit). A close with
data also puts its length and CRC into a data FIFO, and its first page once its last
line and chain write are done. The record at the head goes to the descriptor store
when it has no data, or when its data entry is done. All closes of a link therefore
keep queue order, and a run of empty sections or masked events never stalls the
link (R10).

Close bound
~~~~~~~~~~~

A link closes its expected event and then moves on to the next entry of the event
queue, so every record it holds names a different slot. A slot stays in ACQUIRE
until the descriptor store has taken the close of every enabled link, so it cannot
come back to a link while that link still holds its record. A link therefore never
holds more than ``NumSlots`` (8) records, and a record FIFO of eight entries can
never overflow.

We size both FIFOs for the case in which every link closes overdue events at once
behind the slowest descriptor store service:

* Each dead link closes its eight overdue events in eight consecutive cycles, so
  the twelve links ask for 96 closes within eight cycles.
* Each of the three descriptor macros takes at most one close a cycle, round robin
  over its four links. A trigger record write at every accepted L0 (up to one every
  second cycle) and a read that has waited four cycles (one in five cycles) go
  first.
* The 32 closes of one macro then need at least 32 cycles, and about 40 with the
  reads (no L0 is accepted while all eight slots are held). A link's eighth close is
  pushed after eight cycles, when at most two of its closes have been taken, so six
  or more records of a link wait at once and a queue of fewer than eight can fill.

A close with data needs a stored word, so two of them are at least four cycles
apart (HEADER, two header words, one payload word, and the next HEADER closes the
section with NO_END). Under the same service a waiting close is taken about once in
eight cycles (four links and an L0 write every second cycle), so closes with data
pile up as fast as records do. The store gives no rate per link that would bound
them lower, so the data FIFO also has ``NumSlots`` entries. With four entries it
overflowed in the unit test ``link_rx_close_burst`` (one-word sections every four
cycles against a store that takes a close after eight cycles of waiting).

Assertions in ``tev_link_store`` check that no record and no close with data is
pushed into a full FIFO, and that data entries never outnumber records. They are on
in every test, among them ``link_rx_close_burst``, ``link_rx_empty_burst``,
``link_rx_back_to_back``, ``top_r10_empty_sections`` and ``top_r10_dead_links``.

The two END words are added to the CRC after the close, in two cycles through the
same 16-bit step as the payload, while the next section is still in its header. This
saves the 32-bit constant append that a close in one cycle would need.

Clock gates
~~~~~~~~~~~

Storage that is written in few cycles and read through a multiplexer is held in
``tev_gated_reg``, one for each group of flops written together. In synthesis it
is a ``tev_clock_gate`` and flops on the gated clock, which removes the write-enable
multiplexer in front of every flop, about 16 um2 a bit against 27 um2 for a gate.
The gated groups are the four lanes of the assembly register, every entry of the
line FIFO and of both close FIFOs (``tev_gated_fifo`` and the data FIFO), the three
header fields of the parser, and the previous page register. The current and first
page registers are reset, so they keep an enable on ``clk``. The PDK has no flop
without reset, so the hierarchical unit synthesis gives every ``tev_gated_reg`` its
own tie cell for the reset pin, about 250 um2 a link.

``tev_clock_gate`` is the PDK's latch-based gate ``sg13g2_lgcp_1`` in synthesis and
a latch that is open while ``clk`` is low, followed by an AND, in simulation. In RTL
simulation ``tev_gated_reg`` is a flop on ``clk`` with an enable instead. Both forms
load at the same edges because every enable comes from logic on ``clk``. We keep the
gated clocks out of RTL simulation because hundreds of them made the top-level tests
run 1.7 times slower in Verilator. The Icarus reset test of ``make gls`` simulates the
PDK's cell model itself. Its Verilator tests use a copy of the cell library in which the
flop and latch primitives are replaced, because Verilator 5.052 turns those primitives
into blocking assignments that race between flops on one clock. The unit
tests ``link_clock_gate`` and ``link_clock_gate_cell`` compare the latch model, both
forms of the register and the gated FIFO with an enable flop and a queue model,
and pulse the enable while ``clk`` is high to check that the latch hides it.

Flops
~~~~~

.. list-table:: Flops of one link receiver
   :header-rows: 1

   * - group
     - flops
   * - input register
     - 19
   * - parser: state, header, length, CRC, flags, check and count state
     - 121
   * - line assembly register
     - 69
   * - line FIFO, 4 x 65 bits and pointers
     - 267
   * - spares and write stage
     - 59
   * - close records, 8 x 13 bits and pointers
     - 114
   * - closes with data, 8 x 53 bits and pointers
     - 441
   * - total
     - 1090

The two close FIFOs take 555 flops, about as many as the old queue of eight full
descriptors (537), because the close bound needs eight entries in both.

.. list-table:: Cell area of one link receiver, ``make synth TOP=tev_link_rx SYNTH_HIERARCHICAL=1 ABC_AREA=1``, clock gates included
   :header-rows: 1

   * - part
     - flops
     - um2
   * - parser (``tev_link_parse``)
     - 140
     - 22,526
   * - store: assembly, spares, write stage, closes with data
     - 569
     - 41,382
   * - line FIFO
     - 267
     - 16,447
   * - close records
     - 114
     - 7,865
   * - total
     - 1090
     - 88,220

This is above the budget of 70,000 um2 for a link receiver with its injector lane
(7,557 um2 with ``TOP=tev_pattern_lane``). The closes with data alone take about
23,000 um2. The line FIFO and the assembly register are the four-line buffer that the memory
arbiter's wait bound relies on, and the CRC, length and header fields are one of
each. We keep these in flops because they are written every cycle by one link and a
shared macro would need twelve write ports. Configuration (cap, bunch offset, orbit
length) is used straight from the register file and not copied.

Descriptor store
----------------

Link ``l`` of slot ``s`` is kept in macro ``l mod 3`` at row ``4s + l/3``, and row ``k``
of the trigger record of slot ``s`` in macro ``k`` at row ``32 + s``. Up to three
closes are written a cycle. The priority at each macro is the trigger-record write,
then a read that has waited four cycles, then link closes, then a new read. Reads are
refused in the cycle after a read, so the response is taken straight from the held
DOUT of the macros without 192 capture flops. In the same way the slot and link of a
done report are read back from the close address held in the pin flops, and only
the claim return is kept, once per macro.

The flops of the memory units, counted by Yosys before mapping, are listed below.
The write-data pins are the only storage over a few hundred bits. They stay in flops
because every macro input is driven from a flop next to its macro, and the line FIFO
heads that feed the banks sit in the link receivers.

.. list-table::
   :header-rows: 1

   * - unit
     - flops
     - largest groups
   * - ``tev_mem_arb``
     - 858
     - macro pins 616 (write data 8 x 64), bank arbiters 96, read return 138
   * - ``tev_page_alloc``
     - 269
     - free-list rings 104, next-table port 45, prefetch queue 43, free-list pins 30
   * - ``tev_desc_store``
     - 253
     - macro pins 216 (write data 3 x 64), close arbiters 12, done reports 18

Builder and readout
-------------------

The builder takes a readout command from the control path only when the readout
interface takes the first header word. Up to then the event has been prepared (its
trigger record read) but line fetch has not started, so a builder reset can drop a
first word still held in the packer's output register and leave the event queued.
From the first word on, the readout interface has an open fragment that it can close
by itself, and that is what keeps the DAQ out of a builder reset.

Trigger record
~~~~~~~~~~~~~~

The trigger record is not copied into the builder. The descriptor store answers a
read from the macro outputs, which hold the last row read until the next read
reaches the macros, two cycles after that read is taken. The event fetch stage
reads the record of the next readout ahead and then makes no other descriptor read
until the packer has the header words that carry it. The packer moves one record
field a cycle, ahead of the header word that needs it, through a single select into
a 32-bit register, so the 5.0 ns outputs of the 64 x 64 macros pass one multiplexer
before a flop.

The section descriptors are read from the sixth header word on, which leaves a gap
of about one cycle before H8 on an idle descriptor store. They are read at once when
the readout interface holds the packer or a builder reset comes, because a discard
behind the readout must not wait for the DAQ. The record rows are then gone, and
the event fetch stage reads the record again before the packer sends the rest of
its words and before it takes a discard. The slot is acknowledged only after the
section descriptors are read, since a readout without links can reach its trailer
before that.

A builder reset acts on all stages in its first cycle:

* the packer withdraws the word it offers and empties the read-data FIFO as lines
  arrive;
* line fetch finishes a burst already offered, then walks the rest of each chain
  through the next table without reading lines, returning every page;
* ``out_abort`` tells the readout interface to close the open fragment after the
  words it holds;
* a discard walk in the event fetch stage runs on to its end, sharing the next-table
  port with line fetch.

The slot is acknowledged when its last page is returned. The readout interface
writes the abort trailer itself: T0 from its word count, a zero T1 and the fragment
CRC that it keeps for every fragment. T1 is zero because the mismatch bits live in
the packer, which a run clear resets together with the rest of the core. A word the
readout interface takes in the cycle of the abort is counted as queued. The recovery
controller raises ``rdo_abort`` in the cycle before the core reset reaches the
builder, so no word of the cut fragment arrives after the abort. ``tev_top`` ORs
``rdo_abort`` with ``out_abort``.

Builder reset bound
~~~~~~~~~~~~~~~~~~~

A chain walk costs one next-pointer read a page. At the top level the builder waits
at most 12 cycles for the round-robin next-table port, the read takes three cycles,
and returning the page and stepping on take two more, 17 cycles in all. The 20
cycles a page of the specification leave a margin. The fixed 200 cycles cover the
four descriptor reads of a discard or of the cut readout (at most eight cycles
each; a discard is not taken while the descriptors of a started readout are unread),
a burst already offered (four lines that can each wait 13 cycles at a bank, plus four cycles of read
latency), the link steps of both walks and the acknowledge.

The tests ``builder_reset_stall_ready`` and ``builder_reset_stall_pause`` give every
port its slowest grant (12 cycles at the next table and at the memory, four at the
descriptor store) and cut a readout of about 180 pages with a discard of the same
size running. The longest reset we saw was 4,173 cycles, against bounds near 7,000.

Flops
~~~~~

.. list-table:: Flops and area of the builder and readout interface (``make synth``
   with ``SYNTH_HIERARCHICAL=1 ABC_AREA=1``, each unit as ``TOP``)
   :header-rows: 1

   * - group
     - flops
   * - section descriptors of the running readout, 12 x 61 bits
     - 732
   * - read-data FIFO, 8 lines of 64 bits, and pointers
     - 522
   * - status, link mask and slot of the prepared readout
     - 23
   * - record field register and its valid flags
     - 35
   * - packer output register and section CRC
     - 66
   * - discard walk, line fetch position, packer sequence and port owners
     - 256
   * - builder total (134,300 um2 with 12 clock gates)
     - 1,634
   * - readout FIFO, 2 x 34 bits, and pointers
     - 72
   * - trailer state, word count, fragment CRC and mismatch mask
     - 67
   * - readout interface total (18,400 um2 with 2 clock gates)
     - 139

The descriptors of each group of three links, each entry of the read-data FIFO and
each entry of the readout FIFO are held in a ``tev_gated_reg``, which is clocked
only when it is written (see Clock gates), so these 1,312 flops have no hold
multiplexer. None of these stores fits a macro better than flops. The descriptors are read by
three consumers in different orders (header words, line fetch and section ends, CRC
words), and a 64 x 64 macro is 50,500 um2 against about 36,000 um2 for the 732
flops. The read-data FIFO would need two 64 x 32 two-port macros of 52,600 um2 each
for 25,000 um2 of flops. Its depth is set by the credits that keep the stream busy:
with six lines ``builder_utilization`` falls from 99.5% to 83%. A re-read of the
stored CRCs from the descriptor store for the CRC words would save 384 flops but
stall the twelve CRC words on four reads of at least three cycles each.

The readout FIFO holds two words, the fewest that pass a word a cycle, because
``tev_fifo`` does not take a word while full. With two words ``top_target_rdo_util``
gives the figure listed in the README. One word halves the rate. The read-data FIFO
keeps eight lines: with seven ``builder_utilization`` falls to 96.8%. Both FIFOs
also run at their smallest legal depths (one word, and one burst of lines) in the
``builder_min_*`` tests, with builder resets, ``rst_n`` in mid-stream, backpressure,
pause and run clear.

Control path
------------

The trigger receiver keeps, for each slot, only what its checks and the links need:
the event, bunch and orbit counters, the L0 time and the queue rank. The trigger
record goes from the port register to the descriptor store in the cycle the L0 is
taken, so the class mask has no copy in the control path and the MEC holds no
record register. The descriptor store takes a record in every cycle once it is out
of reset, and an L0 is refused in a cycle where it is not ready.

A decision is matched on the event counter of every slot. The counters and the age
of the matched entry are then selected by the one-hot match and compared once, so
the bunch, orbit and window compares are not repeated per slot. The timeout flags
are kept in flops and computed a cycle ahead from the present age, against a limit
lowered by one in cycles with a bunch strobe.

The areas below were measured with ``make synth TOP=<unit> SYNTH_HIERARCHICAL=1
ABC_AREA=1``, each unit synthesized alone. They include the unit's arbiters and
FIFOs and leave out its macros.

.. list-table:: Area of the control and memory units
   :header-rows: 1

   * - unit
     - area before (um2)
     - flops before
     - area now (um2)
     - flops now
   * - ``tev_mec``
     - 172,715
     - 860
     - 112,326
     - 672
   * - ``tev_mem_arb``
     - 158,615
     - 858
     - 158,615
     - 858
   * - ``tev_trig_rx``
     - 136,601
     - 792
     - 108,873
     - 792
   * - ``tev_page_alloc``
     - 35,010
     - 266
     - 35,010
     - 266
   * - ``tev_busy``
     - 29,248
     - 121
     - 29,199
     - 121
   * - total
     - 532,189
     - 2,897
     - 444,023
     - 2,709

The budget for these five units is 0.42 mm2, and they are still above it. The MEC
lost its expected-event multiplexer (two 8:1 selections of 36 bits for each of the
twelve links), 49,122 um2 with its logic. The links gained their copies instead, and
the total of the MEC, the twelve links and the twelve injector lanes fell by 22,700
um2 (see Expected events). About 85,000 um2 of the memory arbiter is the write crossbar of
8 banks by 75 bits by 12 links. Neither shrinks without a change of structure. Write
lanes were not built (R17). With the fullest line FIFO first in each lane, a lane
offers its fullest link even while that link's bank is held by the residue wave, so
the other links of the lane wait behind it although their banks are free.

Register file and recovery
--------------------------

The 96 link counters and the 13 violation counters live in a 256 x 16 single-port
macro. Every counter also has a 9-bit pending count of the increments not yet in the
macro, and a sweep adds the pending count of one counter to its word in two cycles, a
read and a write, visiting the counters in turn. Every link can report a stray word
and a code-error word in every cycle, so the pending counts must cover one whole
sweep. An APB read of ``LINK_ERR`` or ``VIOL_COUNT`` takes the macro port in its
setup phase and the pending multiplexer in the next cycle, where the word and its
pending count are added and registered. So these reads keep the timing of every
other register. The sweep then reads its word again, and with back-to-back reads it
advances one counter in three cycles, at most 330 cycles a sweep, which 9 bits
cover.

A counter clear empties the pending counts and restarts the sweep at counter 0.
Words at or past the sweep index have not been written since the clear and count as
zero until the sweep rewrites them, so the clear acts in one cycle and the macro is
never cleared. The same rule covers the undefined macro contents after reset. The
sweep and the read share one pending multiplexer and one saturating adder, and the
counter module carries plain counters in its assertions to check every read.
Violation codes 0, 14 and 15 never occur, so they have no counter.

The table compares the register file with its counters in flops and the address
decoded in the access phase (before) with the present one.

.. list-table:: Register file units, ``make synth`` with ``SYNTH_HIERARCHICAL=1 ABC_AREA=1``
   :header-rows: 1

   * - unit
     - flops before
     - area before (um2)
     - flops
     - area (um2)
   * - ``tev_counters``
     - 2,128
     - 234,946
     - 1,382
     - 149,746 and 28,178 of macro
   * - ``tev_regs`` without the counters
     - 978
     - 116,968
     - 979
     - 90,375
   * - ``tev_trig_log`` without its macro
     - 437
     - 40,628
     - 437
     - 40,494
   * - total with the macro
     - 3,543
     - 392,542
     - 2,798
     - 308,793

Answers from the log and pattern windows go through the same 32 read data flops as
register reads, because the units answer from macro outputs late in the cycle and
PRDATA leaves the block. The snapshot is 144 flops with an enable.

The recovery controller passes the link reset, builder reset and halt clear pulses of
the register file straight to the units, so a request acts in the cycle after its
APB write as before. Its own state is three flops, plus ``core_clear`` and
``rdo_abort`` as flops of their own, because ``core_clear`` feeds the core reset
synchronizer. Completion is seen on the units' ``reset_active`` outputs, which rise
in the cycle after the request, on the release flop of the core reset synchronizer
and on the allocator's ``fill_done``.

Run clear reinitializes the core units through their asynchronous resets. The core
reset synchronizer takes ``core_clear`` as a synchronous clear of its two stages, so
the core reset is asserted from a flop and released through the synchronizer like
the power-on reset. We chose this over a synchronous clear input on every unit
because a clear term in front of each of the 16,000 core flops would cost about one
gate each, over 0.1 mm2, and because a reset reaches every control flop, where a
hand-written clear could miss one (design review R11). The register file, the
recovery controller, the readout interface and the trigger log stay on the power-on
reset. The recovery controller reads the release from the synchronizer's second
stage (``released``) rather than from the reset net, which is a long buffer tree
after placement.

The APB port decodes the address in the setup phase into a 6-bit register code and
a 12-bit word offset. The access phase therefore starts from 18 flops with a small
load, where the 16 address flops used to drive the read multiplexer and every write
enable. Register reads take one wait state, in which the read multiplexer is
registered, so PRDATA leaves a flop. The counter clear of ``CMD`` is registered once
more before it fans out to about 2,000 counter and log flops, and acts one cycle
later. PREADY and PSLVERR come from flops and simple gates on PSEL and PENABLE. A
transfer whose setup phase falls in reset is decoded in its first access cycle
instead, because the decode flops cannot load in reset.

Synthesis settings
------------------

``make synth`` runs the OpenROAD-flow-scripts synthesis with ``syn/config.mk``, and
``make sta`` times its netlist before placement at the slow and fast corners. We
synthesized the same RTL four ways, flat or hierarchical (``SYNTH_HIERARCHICAL``) and
with ABC's speed or area script (``ABC_AREA``), and kept the smallest netlist that has
no failing setup endpoint in ``make sta``. The cell area excludes the 27 SRAM macros
(4.68 mm2 by their LEF sizes), and the ratio is the one the area target is set on.

.. list-table::
   :header-rows: 1

   * - hierarchy
     - ABC script
     - cell area (mm2)
     - ratio to macros
     - worst setup slack slow / fast (ns)
     - failing setup endpoints slow / fast
   * - flat
     - speed
     - 2.695
     - 57.6 %
     - -0.933 / +3.944
     - 63 / 0
   * - flat
     - area
     - 2.889
     - 61.8 %
     - -2.028 / +4.151
     - 867 / 0
   * - hierarchical
     - speed
     - 2.130
     - 45.5 %
     - +2.710 / +4.656
     - 0 / 0
   * - hierarchical
     - area
     - 2.116
     - 45.3 %
     - +2.779 / +4.466
     - 0 / 0

``syn/config.mk`` therefore sets ``SYNTH_HIERARCHICAL = 1`` and ``ABC_AREA = 1``. The
flat netlists are larger mostly because ABC's ``buffer -c`` step puts fanout buffers
on the whole design at once (0.76 mm2 with the speed script, 0.96 mm2 with the area
script, against 0.11 mm2 hierarchical). ``syn/area.sh`` reads both report formats and,
for a hierarchical report, lists the cell area and flops of every unit.

The figures come from ``make sta``, which uses no wire parasitics. Every variant has
about 1,100 failing hold endpoints there, all at SRAM address, data and enable inputs
with their 1 ns hold time under an ideal clock. Clock-tree synthesis and hold repair
in ``make pnr`` remove them: after the clock tree, hold is met at both corners
(``syn/pnr_report.sh WORK cts``). Setup after placement is worse than these figures
show, because the wires across the 3.7 mm die are long. After the clock tree, with
placement parasitics, the slow corner misses setup by up to 1.57 ns on 266 endpoints
in four groups: the read capture of ``tev_mem_arb`` behind the bank read multiplexer,
the clock-gate enables of the links, the APB response and the pending counts of
``tev_counters``. Timing-driven placement (``syn/pnr.mk``) brought the failing
endpoints from 1,197 to 128 at that stage of the flow's own repair, for a worst slack
of -1.57 ns against -0.98 ns. Global routing of that layout ends with local congestion
around the descriptor-store read bus. The README lists the layout figures.
