Trapani-EVB interface specification
===================================

Trapani-EVB buffers the data of up to eight triggered events from twelve front-end
links in 128 KiB of paged on-chip SRAM and sends every L2-accepted event as one
fragment on a 32-bit readout stream. This document states what is seen at the ports
and registers. It is the reference for the testbench and the reference model, and
where the RTL and this document disagree, this document decides which is fixed.

All numbers are decimal unless written in SystemVerilog notation. A "bunch" is one
``bc_strobe`` cycle. Times given in bunches are counted in ``bc_strobe`` pulses.

Clock, reset and start-up
-------------------------

There is one clock, ``clk``, at 80 MHz. ``bc_strobe`` is high in every other cycle
and marks the 40 MHz bunch rate. Every input is sampled and every output is driven
on the rising edge of ``clk``.

``rst_n`` is asynchronous and active low. It is released inside the block through a
two-stage synchronizer, so the block leaves reset on the second rising edge after
``rst_n`` rises. While the block is in reset:

* ``busy`` is high, ``irq`` is low, ``rdo_valid`` is low;
* ``apb_rsp.pready`` is low, so no APB transfer completes;
* link words and trigger messages are ignored.

After reset the block fills its free-page list, which takes about 540 cycles. Until
the fill is done (``STATUS.FILL_DONE``), link words and trigger messages are ignored
and ``busy`` is held with cause *forced*. APB accesses are served from the first
cycle after reset. Configuration registers return to their reset values on
``rst_n`` and only on ``rst_n``.

Trigger messages are also ignored, without any report, while ``CTRL.RUN_EN`` is
clear. ``busy`` is held with cause *forced* while ``CTRL.RUN_EN`` is clear or
``CTRL.FORCE_BUSY`` is set.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - type
     - meaning
   * - ``clk``
     - in
     - logic
     - 80 MHz core clock
   * - ``rst_n``
     - in
     - logic
     - asynchronous reset, active low
   * - ``bc_strobe``
     - in
     - logic
     - bunch strobe, high every other cycle
   * - ``link_in[12]``
     - in
     - ``link_in_t``
     - ``{valid, ctrl, code_err, data[15:0]}`` per link, one word a cycle, no flow control
   * - ``trig_valid``
     - in
     - logic
     - one trigger message this cycle
   * - ``trig_msg``
     - in
     - ``trig_msg_t``
     - ``{kind[2:0], evt[23:0], bc[11:0], orbit[31:0], classes[99:0], cluster[3:0]}``
   * - ``apb_req``
     - in
     - ``apb_req_t``
     - AMBA APB4 ``PSEL, PENABLE, PWRITE, PADDR[15:0], PWDATA, PSTRB, PPROT``
   * - ``apb_rsp``
     - out
     - ``apb_rsp_t``
     - ``PRDATA, PREADY, PSLVERR``
   * - ``rdo_valid``
     - out
     - logic
     - readout word valid
   * - ``rdo_word``
     - out
     - ``rdo_word_t``
     - ``{data[31:0], first, last}``
   * - ``rdo_ready``
     - in
     - logic
     - DAQ accepts the word
   * - ``pause``
     - in
     - logic
     - DAQ pause, honoured at fragment boundaries
   * - ``busy``
     - out
     - logic
     - to the central trigger, registered
   * - ``irq``
     - out
     - logic
     - level interrupt, registered

The struct types are defined in ``rtl/tev_pkg.sv``. Packed structs list their
fields from the most significant bit down.

Link input
----------

Words
~~~~~

A link word is taken in a cycle where ``valid`` is high. A control word has ``ctrl``
set and its kind in ``data[15:12]``:

.. list-table::
   :header-rows: 1

   * - kind
     - name
     - meaning
   * - 0
     - IDLE
     - skipped anywhere, also between the header words
   * - 1
     - HEADER
     - opens a section, ``data[7:0]`` = event counter bits 23:16, ``data[11:8]`` zero
   * - 2
     - END
     - end marker, two of them close a section
   * - 3 to 15
     - other
     - unexpected control word

A data word has ``ctrl`` clear. ``code_err`` marks a word that the deserializer
received with a code error. The word is still processed as it reads.

A section is the data of one link for one event:

#. a HEADER control word;
#. the first header word, event counter bits 15:0;
#. the second header word, ``{4'h0, bunch counter[11:0]}``;
#. the payload, any number of data words;
#. two END control words.

The canonical END word is ``16'h2000``. Any END kind counts as an end marker.

Expected event
~~~~~~~~~~~~~~

Each link works through the events in L1-accept order, one at a time, independently
of the other links. Its *expected event* is the oldest L1-accepted event that it has
not yet closed. Events are L1-accepted by the trigger input, see below.

The bunch counter that a link must send is ``e = trigger bc + BC_OFFSET[link]``,
reduced once by ``ORBIT_LEN`` if ``e >= ORBIT_LEN``. This follows the bunch-counter
alignment of inputs with different latencies in The Level 0 Trigger Decision Unit
for the LHCb experiment, section I.B.

Header check
~~~~~~~~~~~~

When the second header word arrives, the header is compared with the expected
event:

* Event counter equal to the expected event's: the section of the expected event
  opens. If the bunch counter differs from the aligned value, the data is stored and
  the section gets flag BC_MISMATCH.
* Event counter and aligned bunch counter both equal to those of the event after the
  expected one: the expected event's section closes empty with flag MISSING, and the
  section of the following event opens.
* Anything else, or no expected event: the header is *stray*. Its words are
  discarded up to and including the END pair or up to the next HEADER. The stray
  header counts once as a stray word, and every other discarded word other than
  IDLE counts once. The link keeps waiting for its expected header.

A header never matches if bits 11:8 of the HEADER word or bits 15:12 of the bunch
word are not zero, or if its bunch counter is ``ORBIT_LEN`` or more. A word in the
cycle where a section closes by its second END or by a HEADER wins over a deadline
that passes in the same cycle, so the section gets no TIMEOUT flag.

A HEADER always ends whatever the link is doing. An open section closes with flag
NO_END, and a section that is being consumed (after a cap, a reject or a stray
header) is abandoned. The HEADER is then processed as above. A HEADER whose two
header words are interrupted by a control word other than IDLE is abandoned and
counted as a stray word, and the interrupting word is processed.

Payload and end
~~~~~~~~~~~~~~~

Payload words are stored in order. A stored payload word with ``code_err`` sets flag
CODE_ERR and counts as a code-error word. ``code_err`` on any other word (header,
END, dropped or discarded words) is ignored. A control word other than IDLE, HEADER or END inside the payload is
dropped and sets flag UNEXP_CTRL.

The first END word ends the payload. The next non-IDLE word should be the second
END, and then the section closes. A HEADER there closes the section with flag NO_END.
Any other word there is dropped and sets flag UNEXP_CTRL, and the link keeps waiting
for the second END.

Cap
~~~

``LINK_CAP[link]`` is the largest payload stored, in 16-bit words (1024 words, 2 KiB,
after reset, 2048 words at most). Payload words beyond the cap are dropped, the
section gets flag TRUNCATED, and the link consumes words up to the END pair. A
section of exactly the cap is not truncated.

Timeout
~~~~~~~

Every event gets a link deadline when it is L1-accepted: the L1A time plus
``LINK_TIMEOUT`` bunches. Once the deadline of its expected event has passed, a link
closes the section with what it has stored, with flag TIMEOUT (or MISSING if no
header of that event came), and discards words up to the next HEADER. A dead link
therefore closes its overdue events back to back and holds no event for longer than
one timeout after its L1A.

Reject
~~~~~~

If the expected event is L2-rejected (or its L2 times out) while its section is open,
the link stops storing, consumes words up to the END pair and closes the section
with what it stored before the reject. A rejected event's header is still
recognised, so its data never counts as stray. If the reject is known before the
header arrives, nothing is stored and the section closes with length 0 on its END
pair.

Disabled link
~~~~~~~~~~~~~

The link mask of an event is ``LINK_EN`` at its L0. A link outside the mask closes
that event at once with no section, and its header for that event, if any, is stray.

Section CRC and flags
~~~~~~~~~~~~~~~~~~~~~

The section CRC is CRC-32 of IEEE 802.3 (reflected, polynomial ``32'hEDB88320``,
initial value ``32'hFFFFFFFF``, final exclusive or ``32'hFFFFFFFF``) over the stored
payload words followed by two canonical END words, each 16-bit word taken low byte
first. The two END words are added at the close however the section ends, so a
timeout or a missing END is not mistaken for memory corruption. For example, the CRC
of an empty section is the CRC of the bytes ``00 20 00 20``.

.. list-table:: Section flags
   :header-rows: 1

   * - bit
     - name
     - set when
   * - 0
     - TRUNCATED
     - payload beyond the cap was dropped
   * - 1
     - TIMEOUT
     - closed by the link deadline after its header
   * - 2
     - MISSING
     - no header came (ahead-by-one header, or the deadline)
   * - 3
     - NO_END
     - closed by a HEADER before the END pair
   * - 4
     - BC_MISMATCH
     - header bunch counter differs from the aligned value
   * - 5
     - CODE_ERR
     - a stored word had ``code_err``
   * - 6
     - UNEXP_CTRL
     - an unexpected word was dropped
   * - 7
     - RESET
     - closed by a link reset

Trigger input
-------------

Messages
~~~~~~~~

At most one message is taken per cycle, in a cycle where ``trig_valid`` is high.
There is no backpressure.

.. list-table::
   :header-rows: 1

   * - kind
     - name
   * - 0
     - L0
   * - 1
     - L1 accept (L1A)
   * - 2
     - L1 reject (L1R)
   * - 3
     - L2 accept (L2A)
   * - 4
     - L2 reject (L2R)
   * - 5 to 7
     - illegal

Every message carries its event counter, bunch counter, orbit counter, class mask
and cluster. The cluster must be 1 to 8. A decision refers to its event by the event
counter, and its bunch and orbit counters must equal those of the L0.

Event sequence
~~~~~~~~~~~~~~

An L0 that is taken gets a slot and starts waiting for its L1 decision. An L1A moves
it to the ordered event queue, where the links collect its data, and it then waits
for its L2 decision. An L1R ends it. An L2A makes it a readout, an L2R a discard.
Readouts and discards are executed strictly in queue order, which is L1A order.

Windows and timeouts are counted in bunches from the L0:

* an L1 decision is expected from ``L1_WINDOW.MIN`` to ``L1_WINDOW.MAX`` bunches, and
  an event without one after ``L1_TIMEOUT`` bunches has timed out;
* an L2 decision is expected from ``L2_WINDOW.MIN`` to ``L2_WINDOW.MAX`` bunches, and
  an event without one after ``L2_TIMEOUT`` bunches has timed out.

A decision is compared with every event pending at its level, and the oldest match
is taken. If it is not the oldest pending event, every older pending event at that
level times out at once and is reported, and the decision is applied to its own
event. So one lost decision costs one event. A decision that matches no pending
event at its level is reported as L2_NOT_L1A if it is an L2 decision for an event
still waiting for its L1, as DUPLICATE if its event is in flight past that level,
and as ORPHAN otherwise. A second decision never changes the first. An L2 decision
that arrives before the L1A of its event is therefore lost, and the event is
discarded at its L2 timeout without a fragment.

Violations
~~~~~~~~~~

Every violation is counted per code in ``VIOL_COUNT``, raises ``IRQ_STATUS.VIOLATION``
and, if its bit is set in ``HALT_MASK``, halts the run.

.. list-table::
   :header-rows: 1

   * - code
     - name
     - case
     - action
   * - 1
     - L1_WINDOW
     - L1 decision outside its window
     - applied, trigger status bit 0
   * - 2
     - L2_WINDOW
     - L2 decision outside its window
     - applied, trigger status bit 1
   * - 3
     - L1_TIMEOUT
     - no L1 decision in time
     - event ends as on L1R
   * - 4
     - L2_TIMEOUT
     - no L2 decision in time
     - event discarded as on L2R
   * - 5
     - DUPLICATE
     - second decision of the same level for an event in flight
     - dropped
   * - 6
     - ORPHAN
     - decision for no event in flight
     - dropped
   * - 7
     - L2_NOT_L1A
     - L2 decision for an event still waiting for its L1
     - dropped
   * - 8
     - MISMATCH
     - event counter matches, bunch or orbit counter differs
     - dropped
   * - 9
     - CLUSTER
     - cluster 0 or above 8
     - message dropped
   * - 10
     - EVT_SEQUENCE
     - L0 event counter not the previous L0's plus one (modulo 2^24)
     - L0 taken, trigger status bit 2
   * - 11
     - L0_BUSY
     - L0 while ``busy`` has been high for more than ``REACTION_TIME`` bunches
     - L0 taken if resources allow, trigger status bit 3
   * - 12
     - L0_NO_RES
     - L0 with no free slot or fewer available pages than its claim
     - L0 refused
   * - 13
     - BAD_TYPE
     - kind 5 to 7
     - dropped

A message gets at most one report. An L0 is reported as the first that applies of
L0_NO_RES, L0_BUSY and EVT_SEQUENCE, and a taken L0 still carries both of its trigger
status bits. BAD_TYPE is checked before CLUSTER. A timeout is reported with kind 0
and the counters of the event that timed out, in a later cycle with no other report.

A decision is matched by its event counter, and its bunch and orbit counters are
compared with the matched event only. A MISMATCH changes nothing, and older events
do not time out because of it. An event times out in the first cycle in which its age
in bunches reaches the timeout, and a decision that arrives in that cycle finds it
timed out (an L1 decision is then an ORPHAN, an L2 decision a DUPLICATE). Windows
include both limits. The link deadline is seen by the links from the cycle after the
age since L1A reaches ``LINK_TIMEOUT``.

An L0 that is refused or dropped has no event. Its later decisions are orphans and
its link data is stray. The first L0 after reset or after ``RUN_EN`` rises is never
an EVT_SEQUENCE violation. A halt holds ``busy`` with cause *halt* until software
writes ``CMD.HALT_CLEAR``. Trigger messages are still processed during a halt.

Reserves and busy
-----------------

The claim of a link is ``ceil(LINK_CAP / 128)`` pages, and the claim of an event is
the sum of the claims of the links in its mask. The block keeps the number of free
slots and the number of *available* pages, which is the number of free pages less
the part of the claims of the events in flight that has not yet been used. Every
link holds two spare pages, and a section fills a spare first. A page is taken from
its event's claim when the allocator grants the link a new spare to replace the one
used, not when the section starts to fill it. Charging at first use instead would
count a page that is still owed to a link as available, and the reserve could go
negative. When a section closes, its unused claim is returned. When an event ends at
L1 (reject or timeout), its whole claim is returned.

An L0 is taken when a slot is free and the available pages cover its claim.
``busy`` is the OR of these causes, each visible in ``STATUS.BUSY_CAUSES``:

.. list-table::
   :header-rows: 1

   * - bit
     - cause
     - condition
   * - 0
     - slot
     - free slots fewer than ``1 + RESERVE.SLOT``
   * - 1
     - page
     - available pages fewer than the claim of the present ``LINK_EN`` plus ``RESERVE.PAGE``
   * - 2
     - halt
     - a violation in ``HALT_MASK`` occurred and no halt clear followed
   * - 3
     - forced
     - ``RUN_EN`` clear, ``FORCE_BUSY`` set, or free-list fill not done
   * - 4
     - recovery
     - a builder reset or link reset is in progress

``busy`` is computed from the counts as they will be after this cycle's L0, section
closes, page frees and acknowledges, and is registered, so it is high in the cycle
after the L0 that crosses a threshold. The reserves cover the L0s that the central
trigger can still send after ``busy`` rises. An L0 beyond the reserves is refused, so
no count goes negative.

Event memory
------------

Event memory has 512 pages of 256 bytes (128 words). A section fills pages from line
0, four words per 64-bit line, and uses ``ceil(len / 128)`` pages. A section of
length 0 uses no page. Page ``p``, line ``l`` is stored in bank ``(p + l) mod 8`` at
row ``4p + l/8``, so consecutive lines go to consecutive banks. The allocation order
of pages is not visible at the ports and is free.

Every page is owned by exactly one of: the free list, the allocator's prefetch queue,
a link's two spare pages, an open or stored section, or the builder. Pages return to
the free list when the builder has read them or walked a discarded section.

Fragment format
---------------

A fragment is a sequence of 32-bit words. ``rdo_word.first`` is set on its first word
and ``rdo_word.last`` on its last.

.. list-table:: Header (20 words)
   :header-rows: 1

   * - word
     - contents
   * - H0
     - ``{8'hA5, 4'h1 (format version), 4'h0, 8'd20 (header words), 4'h0, cluster[3:0]}``
   * - H1
     - ``{trigger status[7:0], event counter[23:0]}``
   * - H2
     - ``{4'h0, link mask[11:0], 4'h0, bunch counter[11:0]}``
   * - H3
     - orbit counter
   * - H4 to H7
     - class mask bits 31:0, 63:32, 95:64, and ``{28'h0, bits 99:96}``
   * - H8 to H19
     - link 0 to 11: ``{flags[7:0], 12'h000, length[11:0]}`` if the link is in the
       mask, else zero

The trigger status bits are listed with the violations: bit 0 L1 outside its window,
bit 1 L2 outside its window, bit 2 event counter out of sequence, bit 3 L0 while busy.
The length is the number of payload words stored.

After the header come the sections of the links in the mask, in link order. A
section of length ``n`` is ``ceil(n/2)`` payload words, word ``j`` being
``{payload[2j+1], payload[2j]}`` with ``16'h0000`` as the upper half of the last word
when ``n`` is odd, followed by one END word ``32'h2000_2000``. Then come the section
CRCs of the links in the mask, one word each, in link order, as computed at the
input.

.. list-table:: Trailer (3 words)
   :header-rows: 1

   * - word
     - contents
   * - T0
     - ``{8'h5A, 7'h0, abort, word count[15:0]}``
   * - T1
     - ``{20'h0, CRC mismatch mask[11:0]}``
   * - T2
     - fragment CRC

The word count counts every word of the fragment, trailer included. The CRC mismatch
mask has a bit set for each link whose CRC, recomputed by the builder over the
payload read from memory and two END words, differs from the stored one. The
fragment CRC is the same CRC-32, over every word from H0 to T1, each word taken low
byte first.

Readout stream
--------------

A word is transferred in a cycle where ``rdo_valid`` and ``rdo_ready`` are both high.
Once ``rdo_valid`` is high, it stays high and ``rdo_word`` stays unchanged until the
transfer. ``pause`` is sampled like every input, so it acts from the cycle after
the clock edge at which it is high. While it acts, no fragment starts: the first
word of a fragment is not presented, while a fragment already started, or a first
word already presented, continues to its last word.
Fragments leave in L1A order, one for every L2-accepted event, and nothing for a
rejected one.

Builder reset
-------------

Writing ``CMD.BUILDER_RESET`` resets the builder and the readout interface without
stopping the run. ``STATUS.BUILDER_RESET_ACTIVE`` and busy cause *recovery* are high
until it is done. A discard in progress runs to its end first. If a fragment has
started on the stream, it is closed after the words already queued by a trailer with
the abort bit set, whose word count and fragment CRC cover the words actually sent,
and the rest of that event's pages are returned. The event is not sent again. Events
not yet started stay queued and are sent after the reset. At most one readout is in
progress at any time, so a builder reset touches at most one event.

Link reset
----------

Writing a bit of ``LINK_RESET`` resets that link's receiver without touching the
others. The link discards its input, writes out the lines it holds, closes an open
section with flag RESET and starts over at its next expected header. Its bit in
``STATUS.LINK_RESET_ACTIVE`` and busy cause *recovery* are high until it is done.

Registers
---------

All registers are 32 bits wide at byte addresses on the APB port. ``PREADY`` is high
in the access phase of every transfer (no wait states) once the block is out of reset.
``PSLVERR`` is set, and a write has no effect, for an address that is not listed, a
write with ``PSTRB`` other than ``4'b1111``, a write to a read-only register, and a
write to a locked register while it is locked. ``PPROT`` is ignored. Reads of unused
bits return zero.

*Locked* registers can be written only while ``CTRL.RUN_EN`` is clear and
``STATUS.RUN_IDLE`` is set (every slot free and no claim outstanding), because the
claims of events in flight were computed from them.

.. list-table::
   :header-rows: 1

   * - address
     - name
     - access
     - reset
     - fields
   * - 0x000
     - ID
     - RO
     - 0x5445_5642
     - block identifier
   * - 0x004
     - VERSION
     - RO
     - 0x0001_0000
     - major [31:16], minor [15:0]
   * - 0x008
     - CTRL
     - RW
     - 0
     - [0] RUN_EN, [1] FORCE_BUSY
   * - 0x00C
     - CMD
     - WO
     - 0
     - [0] HALT_CLEAR, [1] BUILDER_RESET, [2] COUNTER_CLEAR (write 1 to act)
   * - 0x010
     - LINK_RESET
     - WO
     - 0
     - [11:0] reset link n (write 1 to act)
   * - 0x014
     - LINK_EN
     - RW
     - 0xFFF
     - [11:0] link mask captured at every L0
   * - 0x018
     - ORBIT_LEN
     - locked
     - 3564
     - [11:0] bunches per orbit
   * - 0x01C
     - L1_WINDOW
     - locked
     - 0x0190_0000
     - [15:0] MIN, [31:16] MAX, bunches after L0
   * - 0x020
     - L1_TIMEOUT
     - locked
     - 520
     - [15:0] bunches after L0
   * - 0x024
     - L2_WINDOW
     - locked
     - 0x0640_0000
     - [15:0] MIN, [31:16] MAX, bunches after L0
   * - 0x028
     - L2_TIMEOUT
     - locked
     - 4000
     - [15:0] bunches after L0
   * - 0x02C
     - LINK_TIMEOUT
     - locked
     - 2000
     - [15:0] bunches after L1A
   * - 0x030
     - REACTION_TIME
     - RW
     - 40
     - [15:0] bunches of busy before an L0 is a violation
   * - 0x034
     - RESERVE
     - RW
     - 0x0060_0001
     - [3:0] SLOT, [25:16] PAGE
   * - 0x038
     - HALT_MASK
     - RW
     - 0
     - [15:0] one bit per violation code
   * - 0x040
     - STATUS
     - RO
     - 0
     - [0] FILL_DONE, [1] RUN_IDLE, [2] HALTED, [3] BUSY, [8:4] BUSY_CAUSES,
       [9] BUILDER_IDLE, [10] BUILDER_RESET_ACTIVE, [27:16] LINK_RESET_ACTIVE
   * - 0x044
     - SLOTS
     - RO
     - 0
     - [3:0] free slots
   * - 0x048
     - PAGES
     - RO
     - 0
     - [9:0] free pages, [31:16] available pages (two's complement)
   * - 0x04C
     - IRQ_STATUS
     - W1C
     - 0
     - [0] VIOLATION, [1] LINK_ERROR, [2] HALT, [3] BUILDER_RESET_DONE,
       [4] LINK_RESET_DONE
   * - 0x050
     - IRQ_ENABLE
     - RW
     - 0
     - same bits as IRQ_STATUS
   * - 0x060
     - DT_TOTAL
     - RO
     - 0
     - cycles with ``busy`` high
   * - 0x064 to 0x074
     - DT_SLOT, DT_PAGE, DT_HALT, DT_FORCED, DT_RECOVERY
     - RO
     - 0
     - cycles with each busy cause
   * - 0x078
     - RUN_CYCLES
     - RO
     - 0
     - cycles with ``RUN_EN`` set
   * - 0x07C
     - L0_WHILE_BUSY
     - RO
     - 0
     - L0 messages received while ``busy`` was high
   * - 0x080
     - ACQ_LAST
     - RO
     - 0
     - cycles from L1A to the last section close, of the event last handed to the builder
   * - 0x084
     - ACQ_MAX
     - RO
     - 0
     - largest ACQ_LAST
   * - 0x088
     - RDO_LAST
     - RO
     - 0
     - cycles from builder command to acknowledge of the last readout
   * - 0x08C
     - RDO_MAX
     - RO
     - 0
     - largest RDO_LAST
   * - 0x090
     - EVENTS_READ
     - RO
     - 0
     - events read out
   * - 0x094
     - EVENTS_DISCARDED
     - RO
     - 0
     - events discarded
   * - 0x100 + 4c
     - VIOL_COUNT[c]
     - RO
     - 0
     - violations of code c (0 to 15), 16 bits, saturating
   * - 0x200 + 4n
     - LINK_CAP[n]
     - locked
     - 1024
     - cap of link n in 16-bit words; a written value outside 1 to 2048 is refused
   * - 0x240 + 4n
     - BC_OFFSET[n]
     - locked
     - 0
     - [11:0] bunch offset of link n
   * - 0x300 + 32n + 4k
     - LINK_ERR[n][k]
     - RO
     - 0
     - link n counter k, 16 bits, saturating: 0 sections, 1 truncated, 2 timeout,
       3 missing, 4 no END, 5 header bunch mismatch, 6 stray words, 7 code-error words

Reads of write-only registers return zero without an error. The command bits of
``CMD`` and ``LINK_RESET`` act in the cycle after the access phase of their write.
``IRQ_STATUS.HALT`` is set when the run halts, and ``BUILDER_RESET_DONE`` and
``LINK_RESET_DONE`` when the corresponding reset finishes.
``IRQ_STATUS.LINK_ERROR`` is set by any link counter other than *sections*. ``irq``
is high while any bit of ``IRQ_STATUS & IRQ_ENABLE`` is set. The 32-bit counters
wrap, and every counter, ACQ and RDO figures included, is cleared by
``CMD.COUNTER_CLEAR``. The dead-time counters count in every cycle, also while the
run is stopped. A counter that is
incremented in the cycle of a clear reads zero after it.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - requests
     - outcome
   * - an APB write of ``CMD.HALT_CLEAR`` and a halting violation in the same cycle
     - the run stays halted
   * - an APB W1C of an ``IRQ_STATUS`` bit and a new event for that bit in the same cycle
     - the bit stays set
   * - an L0 and a section close, page free or acknowledge in the same cycle
     - the L0 sees the counts after them
   * - a link's section close and the L2 reject of its event in the same cycle
     - the section is closed with its data and the event is discarded
   * - twelve links closing sections in the same cycle
     - the closes are recorded in an order that is free; each close takes effect once
   * - a link timeout and the second END in the same cycle
     - the END wins, the section closes without flag TIMEOUT
   * - write grants at one memory bank
     - order is free; no line FIFO overflows (see the design notes for the bound)
