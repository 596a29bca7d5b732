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

``tev_link_parse`` classifies words, checks headers against the expected event from
``tev_mec`` and keeps the section state, flags and CRC. ``tev_link_store`` packs four
words into a line, holds the line FIFO, the current page and the two spares, writes
the chain entry at every page crossing and passes the closes to the descriptor store
in order. A line FIFO entry is its data and a mark for the first line of a section.
The write stage counts the lines of the section, so it knows the line number and
when a page is crossed.

The bunch check is done as ``header bc - offset``, plus ``ORBIT_LEN`` on a borrow,
compared with the trigger bunch counter. This is the same rule as the forward one of
the specification for every trigger bunch counter below ``ORBIT_LEN`` and needs one
subtractor.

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

The check compares the header with the event behind the one being closed, and the
match is remembered for one cycle until that event is the expected one. Only then is
it known whether the event is in the mask and before its deadline.

Closes
~~~~~~

Every close goes into a record FIFO of eight entries (slot, flags, mask bit, data
bit), one for each slot, so it can never fill. A close with data also puts its
length, CRC and, once its last line and chain write are done, its first page into a
FIFO of four entries. The record at the head goes to the descriptor store when it
has no data, or when its data entry is done. All closes of a link therefore keep
queue order, and a run of empty sections or masked events never stalls the link
(R10).

Four data entries are enough while closes with data cannot pile up faster than the
store takes them. A close with data needs a stored word, so two of them are at least
four cycles apart, the last line is written within sixteen cycles of the close, and
the descriptor store serves a link within four of its macro's close cycles. The
assertion on the data FIFO checks the bound in every test. The unit test
``back_to_back`` runs sections of zero to four words against a store that makes a
close wait up to six cycles. A store that makes sections of one word wait longer
would need more entries.

The two END words are added to the CRC after the close, in two cycles through the
same 16-bit step as the payload, while the next section is still in its header. This
saves the 32-bit constant append that a close in one cycle would need.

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
   * - closes with data, 4 x 53 bits and pointers
     - 224
   * - total
     - 873

The old close queue of eight full descriptors took 537 flops a link, now 338. The
line FIFO and the assembly register are the four-line buffer that the memory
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
four descriptor reads of a discard (at most eight cycles each), a burst already
offered (four lines that can each wait 13 cycles at a bank, plus four cycles of read
latency), the link steps of both walks and the acknowledge.

The tests ``builder_reset_stall_ready`` and ``builder_reset_stall_pause`` give every
port its slowest grant (12 cycles at the next table and at the memory, four at the
descriptor store) and cut a readout of about 180 pages with a discard of the same
size running. The longest reset we saw was 4,173 cycles, against bounds near 7,000.

Flops
~~~~~

.. list-table:: Flops of the builder and readout interface (Yosys, before mapping)
   :header-rows: 1

   * - group
     - flops
   * - section descriptors of the running readout, 12 x 61 bits
     - 732
   * - read-data FIFO, 8 lines of 64 bits, and pointers
     - 522
   * - trigger record, status, link mask and slot of the prepared readout
     - 195
   * - packer output register and section CRC
     - 66
   * - discard walk, line fetch position, packer sequence and port owners
     - 263
   * - builder total
     - 1,778
   * - readout FIFO, 8 x 34 bits, and pointers
     - 282
   * - trailer state, word count, fragment CRC and mismatch mask
     - 65
   * - readout interface total
     - 347

None of these stores fits a macro better than flops. The descriptors are read by
three consumers in different orders (header words, line fetch and section ends, CRC
words), and a 64 x 64 macro is 50,500 um2 against about 36,000 um2 for the 732
flops. The read-data FIFO would need two 64 x 32 two-port macros of 52,600 um2 each
for 25,000 um2 of flops. Its depth is set by the credits that keep the stream busy:
with six lines the unit utilization test falls from 99.5% to 83%. A re-read of the
stored CRCs from the descriptor store for the CRC words would save 384 flops but
stall the twelve CRC words on four reads of at least three cycles each.

The readout FIFO could hold two words, since a two-entry FIFO passes a word a cycle
and the unit utilization test gives 99.53% with two entries as with eight. It stays
at eight because ``builder_rst_mid_stream`` (power-on reset in mid-stream) loses a
fragment with two entries, and the cause is not yet found.

Register file and recovery
--------------------------

The register file keeps its counters in flops. We considered moving the 96 link
counters into a single-port macro with read-modify-write. Every link can report a
stray word and a code-error word in every cycle, so each counter then needs a pending
count in flops that covers one sweep of the macro (8 bits for 96 counters at two
cycles each). That keeps half of the 1,536 counter flops, adds an adder per row and
an APB wait state, and the macro itself (28,100 um2 for 256 x 16, 50,500 um2 for
64 x 64) costs about as much as the 768 flops saved. Violation codes 0, 14 and 15
never occur, so they have no counter.

Answers from the log and pattern windows are registered before PRDATA (33 flops),
because the units answer from macro outputs late in the cycle and PRDATA leaves the
block. The snapshot is 144 flops with an enable.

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

The APB port decodes a transfer from registers loaded in its setup phase, so PRDATA,
PREADY and PSLVERR come from flops and simple gates on PSEL and PENABLE, and no path
runs from the APB inputs through the address decode to the outputs. Reads return the
value of their access-phase cycle as before.
